// Tisdale-CJT event generator

#include "tcj_evgen.h"

#include <algorithm>
#include <cmath>

namespace tcjm {

namespace {

// Energy deposits in GeV with the H/E code and EM bit of the largest one
class Deposits {
 public:
  explicit Deposits(const Build& build)
      : n_eta_(build.n_eta), n_phi_(build.n_phi), energy_(build.n_towers(), 0.0),
        largest_(build.n_towers(), 0.0), hoe_(build.n_towers(), 0), em_(build.n_towers(), 0) {}

  void add(int eta, int phi, double gev, int hoe, int em) {
    if (eta < 0 || eta >= n_eta_ || gev <= 0.0) return;
    const int index = eta * n_phi_ + ((phi % n_phi_) + n_phi_) % n_phi_;
    energy_[index] += gev;
    if (gev > largest_[index]) {
      largest_[index] = gev;
      hoe_[index] = static_cast<uint8_t>(hoe & 7);
      em_[index] = static_cast<uint8_t>(em & 1);
    }
  }

  std::vector<RawTower> towers(bool saturate_all) const {
    std::vector<RawTower> out(energy_.size());
    for (size_t i = 0; i < energy_.size(); ++i) {
      const double counts = std::round(energy_[i] / 0.5);
      out[i].et = saturate_all ? 511 : static_cast<uint16_t>(std::min(510.0, counts));
      out[i].hoe = hoe_[i];
      out[i].em = em_[i];
    }
    return out;
  }

 private:
  int n_eta_, n_phi_;
  std::vector<double> energy_, largest_;
  std::vector<uint8_t> hoe_, em_;
};

double uniform(std::mt19937_64& rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

int uniform_int(std::mt19937_64& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

// Spread energy over a window with random weights
void spread(Deposits& deposits, std::mt19937_64& rng, int eta, int phi, int half_eta, int half_phi,
            double gev, double falloff, int hoe_low, int hoe_high, int em) {
  std::vector<double> weight;
  double total = 0.0;
  for (int de = -half_eta; de <= half_eta; ++de) {
    for (int dp = -half_phi; dp <= half_phi; ++dp) {
      const double r = std::sqrt(static_cast<double>(de * de + dp * dp));
      const double w = std::exp(-r / falloff) * uniform(rng, 0.5, 1.5);
      weight.push_back(w);
      total += w;
    }
  }
  size_t k = 0;
  for (int de = -half_eta; de <= half_eta; ++de) {
    for (int dp = -half_phi; dp <= half_phi; ++dp) {
      deposits.add(eta + de, phi + dp, gev * weight[k++] / total, uniform_int(rng, hoe_low, hoe_high),
                   em);
    }
  }
}

}  // namespace

std::vector<RawTower> generate_event(const Build& b, const GenConfig& config, std::mt19937_64& rng) {
  Deposits deposits(b);

  // Add pile-up noise
  if (config.pileup_mean_gev > 0.0) {
    std::exponential_distribution<double> noise(1.0 / config.pileup_mean_gev);
    for (int eta = 0; eta < b.n_eta; ++eta) {
      for (int phi = 0; phi < b.n_phi; ++phi) {
        deposits.add(eta, phi, noise(rng), uniform_int(rng, 0, 7), uniform_int(rng, 0, 3) == 0);
      }
    }
  }

  const double low = std::max(1.0, config.jet_et_min);
  const double high = std::max(low, config.jet_et_max);

  // Add jets
  for (int n = 0; n < config.n_jets; ++n) {
    const int eta = uniform_int(rng, 0, b.n_eta - 1), phi = uniform_int(rng, 0, b.n_phi - 1);
    spread(deposits, rng, eta, phi, 4, 4, uniform(rng, low, high), 0.9, 1, 7, 0);
  }

  // Add electromagnetic showers, mostly in one tower
  for (int n = 0; n < config.n_eg; ++n) {
    const int eta = uniform_int(rng, 0, b.n_eta - 1), phi = uniform_int(rng, 0, b.n_phi - 1);
    const double gev = uniform(rng, low, std::min(high, 120.0));
    const double core = uniform(rng, 0.80, 0.92);
    const double brem = uniform(rng, 0.0, 1.0 - core);
    deposits.add(eta, phi, gev * core, uniform_int(rng, 0, 1), 1);
    deposits.add(eta, phi + (uniform_int(rng, 0, 1) ? 1 : -1), gev * brem, uniform_int(rng, 0, 2), 1);
    deposits.add(eta + (uniform_int(rng, 0, 1) ? 1 : -1), phi, gev * (1.0 - core - brem),
                 uniform_int(rng, 0, 2), 1);
  }

  // Add taus over three by five towers
  for (int n = 0; n < config.n_tau; ++n) {
    const int eta = uniform_int(rng, 0, b.n_eta - 1), phi = uniform_int(rng, 0, b.n_phi - 1);
    const double gev = uniform(rng, low, std::min(high, 150.0));
    const double core = uniform(rng, 0.4, 0.7);
    deposits.add(eta, phi, gev * core, uniform_int(rng, 2, 7), 0);
    spread(deposits, rng, eta, phi, 1, 2, gev * (1.0 - core), 0.7, 2, 7, 0);
  }

  return deposits.towers(config.saturate_all);
}

}  // namespace tcjm
