// Tisdale-CJT transaction-level model

#include "tcj_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>
#include <string>

namespace tcjm {

namespace {

int log2_exact(int value, const char* name) {
  int bits = 0;
  while ((1 << bits) < value) ++bits;
  if (value < 1 || (1 << bits) != value) {
    throw std::invalid_argument(std::string(name) + " must be a power of two");
  }
  return bits;
}

int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

// Floor shift, independent of how the compiler shifts negative numbers
int64_t shift_right(int64_t value, int amount) {
  if (value >= 0) return value >> amount;
  return -((-value + (int64_t{1} << amount) - 1) >> amount);
}

int wrap_phi(int phi, int n_phi) { return ((phi % n_phi) + n_phi) % n_phi; }

// Calibrated event, zero outside the eta range
class Grid {
 public:
  Grid(const Build& build) : n_eta_(build.n_eta), n_phi_(build.n_phi), cell_(build.n_towers()) {}

  bool inside(int eta) const { return eta >= 0 && eta < n_eta_; }

  const Calibrated& at(int eta, int phi) const {
    static const Calibrated absent{};
    if (!inside(eta)) return absent;
    return cell_[eta * n_phi_ + wrap_phi(phi, n_phi_)];
  }

  uint32_t et(int eta, int phi) const { return at(eta, phi).et; }
  Calibrated& set(int eta, int phi) { return cell_[eta * n_phi_ + phi]; }

 private:
  int n_eta_, n_phi_;
  std::vector<Calibrated> cell_;
};

// Sum a window of half-sizes (eta, phi)
uint64_t window_sum(const Grid& grid, int ce, int cp, int half_eta, int half_phi) {
  uint64_t sum = 0;
  for (int de = -half_eta; de <= half_eta; ++de) {
    for (int dp = -half_phi; dp <= half_phi; ++dp) sum += grid.et(ce + de, cp + dp);
  }
  return sum;
}

bool window_saturated(const Grid& grid, int ce, int cp, int half) {
  for (int de = -half; de <= half; ++de) {
    for (int dp = -half; dp <= half; ++dp) {
      if (grid.at(ce + de, cp + dp).sat) return true;
    }
  }
  return false;
}

// Peak test: no tower of the window is above the centre
bool is_peak(const Grid& grid, int ce, int cp, int half, uint32_t threshold) {
  const uint32_t v = grid.et(ce, cp);
  if (v < 1 || v < threshold) return false;
  for (int de = -half; de <= half; ++de) {
    for (int dp = -half; dp <= half; ++dp) {
      if (grid.et(ce + de, cp + dp) > v) return false;
    }
  }
  return true;
}

// Seed flags by tower index, one seed per plateau of linked peaks
std::vector<uint8_t> plateau_seeds(const Build& build, const Grid& grid, int half, uint32_t threshold) {
  const int n_eta = build.n_eta, n_phi = build.n_phi;
  std::vector<uint8_t> peak(build.n_towers(), 0), seen(build.n_towers(), 0), seed(build.n_towers(), 0);
  for (int eta = 0; eta < n_eta; ++eta) {
    for (int phi = 0; phi < n_phi; ++phi) peak[eta * n_phi + phi] = is_peak(grid, eta, phi, half, threshold);
  }

  // Flood each plateau from its first peak in index order, which is its seed
  std::vector<int> stack;
  for (int first = 0; first < build.n_towers(); ++first) {
    if (!peak[first] || seen[first]) continue;
    seed[first] = 1;
    seen[first] = 1;
    stack.assign(1, first);
    while (!stack.empty()) {
      const int index = stack.back();
      stack.pop_back();
      const int ce = index / n_phi, cp = index % n_phi;
      for (int e = std::max(0, ce - half); e <= std::min(n_eta - 1, ce + half); ++e) {
        for (int dp = -half; dp <= half; ++dp) {
          const int next = e * n_phi + wrap_phi(cp + dp, n_phi);
          if (!peak[next] || seen[next]) continue;
          seen[next] = 1;
          stack.push_back(next);
        }
      }
    }
  }
  return seed;
}

uint32_t tower_index(const Build& build, int eta, int phi) {
  return static_cast<uint32_t>(eta * build.n_phi + phi);
}

std::vector<Object> top_list(std::vector<Object> all, int n, int n_phi) {
  std::sort(all.begin(), all.end(),
            [n_phi](const Object& a, const Object& b) { return object_before(a, b, n_phi); });
  all.resize(static_cast<size_t>(n));
  return all;
}

uint16_t object_et(uint64_t energy, bool saturated) {
  if (saturated) return 0xFFFF;
  return static_cast<uint16_t>(std::min<uint64_t>(0xFFFF, (energy + 8) >> 4));
}

void check_bank(const Build& build, const Bank& bank) {
  const size_t n_eta = static_cast<size_t>(build.n_eta);
  if (bank.cal_gain.size() != n_eta || bank.jet_gain.size() != n_eta) {
    throw std::invalid_argument("bank gain tables need one row per eta");
  }
  if (!bank.cal_mask.empty()) {
    if (bank.cal_mask.size() != n_eta) throw std::invalid_argument("cal_mask needs one row per eta");
    for (const auto& row : bank.cal_mask) {
      if (row.size() != static_cast<size_t>(build.n_phi)) {
        throw std::invalid_argument("cal_mask rows need N_PHI entries");
      }
    }
  }
  if (!bank.cal_row_bad.empty() && bank.cal_row_bad.size() != n_eta) {
    throw std::invalid_argument("cal_row_bad needs one entry per eta");
  }
  if (!bank.jet_row_bad.empty() && bank.jet_row_bad.size() != n_eta) {
    throw std::invalid_argument("jet_row_bad needs one entry per eta");
  }
}

bool row_flag(const std::vector<uint8_t>& rows, int eta) {
  return !rows.empty() && rows[static_cast<size_t>(eta)] != 0;
}

}  // namespace

// Build and frame timing
int Build::eta_bits() const { return log2_exact(n_eta, "N_ETA"); }
int Build::phi_bits() const { return log2_exact(n_phi, "N_PHI"); }
int Build::lane_bits() const { return phi_bits() - 2; }

std::vector<int> effective_link_map(const Build& b) {
  std::vector<int> map = b.link_map.empty() ? default_link_map(b).link_map : b.link_map;
  const size_t n_bits = static_cast<size_t>(b.eta_bits() + b.phi_bits());
  if (map.size() != n_bits) throw std::invalid_argument("link map has the wrong number of bits");
  std::vector<int> seen(n_bits, 0);
  for (int index_bit : map) {
    if (index_bit < 0 || static_cast<size_t>(index_bit) >= n_bits || seen[index_bit]++) {
      throw std::invalid_argument("link map is not a bijection");
    }
  }
  return map;
}

Build default_link_map(Build b) {
  const int eta_bits = b.eta_bits(), phi_bits = b.phi_bits(), lane_bits = b.lane_bits();
  std::vector<int> map;

  // Place phi[1:0] on the slot
  map.push_back(0);
  map.push_back(1);

  // Place phi[top:3] and eta[top] on the lane
  for (int k = 3; k < phi_bits; ++k) map.push_back(k);
  map.push_back(phi_bits + eta_bits - 1);

  // Place eta[top-1:0] and phi[2] on the word index
  for (int k = 0; k < eta_bits - 1; ++k) map.push_back(phi_bits + k);
  map.push_back(2);

  if (static_cast<int>(map.size()) != 2 + lane_bits + eta_bits) {
    throw std::logic_error("default link map size");
  }
  b.link_map = map;
  return b;
}

int Build::d_min() const {
  const std::vector<int> map = effective_link_map(*this);
  const int serial_base = 2 + lane_bits();
  int64_t total = 0;
  for (int position = 0; position < static_cast<int>(map.size()); ++position) {
    const int index_bit = map[position];
    const int64_t arrival = position >= serial_base ? int64_t{1} << (position - serial_base) : 0;
    const int64_t processing =
        index_bit >= phi_bits() ? int64_t{1} << (index_bit - phi_bits()) : 0;
    total += std::max<int64_t>(0, arrival - processing);
  }
  return static_cast<int>(total);
}

int Build::frame_words() const { return (n_eg + n_tau + n_jet + 7) / 8 + 1; }

int Build::total_latency() const {
  const int half = (jet_win - 1) / 2;
  return 2 + d_min() + 3 + (half + 15) + 21 + 1;
}

int Build::frame_l() const { return n_eta - 1 + total_latency() - (frame_words() - 1); }

Bank unity_bank(const Build& b) {
  Bank bank;
  std::array<uint16_t, 16> unity;
  unity.fill(512);
  bank.cal_gain.assign(b.n_eta, unity);
  bank.jet_gain.assign(b.n_eta, unity);
  bank.cal_mask.assign(b.n_eta, std::vector<uint8_t>(b.n_phi, 0));
  bank.cal_row_bad.assign(b.n_eta, 0);
  bank.jet_row_bad.assign(b.n_eta, 0);
  return bank;
}

uint32_t Object::word() const {
  if (!valid) return 0;
  return static_cast<uint32_t>(et) | (static_cast<uint32_t>(eta & 0x3F) << 16) |
         (static_cast<uint32_t>(phi & 0x7F) << 22) | (static_cast<uint32_t>(quality & 0x7) << 29);
}

bool object_before(const Object& a, const Object& b, int n_phi) {
  if (a.valid != b.valid) return a.valid;
  if (a.et != b.et) return a.et > b.et;
  return a.eta * n_phi + a.phi < b.eta * n_phi + b.phi;
}

// Calibration arithmetic
int et_bin(uint32_t e) {
  if (e >= 511) return 15;
  if (e < 4) return 0;
  const int lead = bit_length(e) - 1;
  return 2 * lead - 3 + static_cast<int>((e >> (lead - 1)) & 1u);
}

uint32_t calibrate_et(uint32_t e, uint32_t gain) { return (e * gain + 8) >> 4; }

// CORDIC and trigonometric tables
double cordic_gain() {
  double gain = 1.0;
  for (int i = 0; i <= 10; ++i) gain *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  return gain;
}

int cordic_atan(int i) {
  const double pi = std::acos(-1.0);
  return static_cast<int>(std::round(std::atan(std::ldexp(1.0, -i)) * 65536.0 / (2.0 * pi)));
}

int32_t cos_table(const Build& b, int phi) {
  const double pi = std::acos(-1.0);
  const double angle = (phi + 0.5) * 2.0 * pi / b.n_phi;
  return static_cast<int32_t>(std::round(32768.0 * std::cos(angle) / cordic_gain()));
}

int32_t sin_table(const Build& b, int phi) {
  const double pi = std::acos(-1.0);
  const double angle = (phi + 0.5) * 2.0 * pi / b.n_phi;
  return static_cast<int32_t>(std::round(32768.0 * std::sin(angle) / cordic_gain()));
}

Polar cordic(int64_t x_in, int64_t y_in) {
  Polar out;
  const int64_t ax = x_in < 0 ? -x_in : x_in;
  const int64_t ay = y_in < 0 ? -y_in : y_in;
  if (ax == 0 && ay == 0) return out;

  // Normalise to 13 bits
  const int shift = std::max(0, bit_length(static_cast<uint64_t>(std::max(ax, ay))) - 13);
  int64_t x = ax >> shift, y = ay >> shift, z = 0;

  // Rotate towards the x axis
  for (int i = 0; i <= 10; ++i) {
    const int64_t dx = shift_right(y, i), dy = shift_right(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += cordic_atan(i);
    } else {
      x -= dx;
      y += dy;
      z -= cordic_atan(i);
    }
  }
  out.magnitude = x << shift;

  // Unfold the quadrant
  int64_t theta;
  if (x_in >= 0 && y_in >= 0) {
    theta = z;
  } else if (x_in < 0 && y_in >= 0) {
    theta = 32768 - z;
  } else if (x_in < 0) {
    theta = 32768 + z;
  } else {
    theta = 65536 - z;
  }
  const int64_t angle = shift_right(theta + 32, 6);
  out.angle = static_cast<uint16_t>(((angle % 1024) + 1024) % 1024);
  return out;
}

int jet_k(const Build& b, int eta) {
  const int half = (b.jet_win - 1) / 2;
  int rows_window = 0, rows_outer = 0;
  for (int e = eta - half - 1; e <= eta + half + 1; ++e) {
    if (e < 0 || e >= b.n_eta) continue;
    ++rows_outer;
    if (e >= eta - half && e <= eta + half) ++rows_window;
  }
  const int n_jet = b.jet_win * rows_window;
  const int n_annulus = (b.jet_win + 2) * rows_outer - n_jet;
  return (2048 * n_jet + n_annulus) / (2 * n_annulus);
}

// CRC-16
uint16_t crc16_bits(uint16_t crc, uint64_t value, int n_bits) {
  for (int bit = n_bits - 1; bit >= 0; --bit) {
    const unsigned in = static_cast<unsigned>((value >> bit) & 1u);
    const unsigned top = (crc >> 15) & 1u;
    crc = static_cast<uint16_t>(crc << 1);
    if (in ^ top) crc ^= 0x1021;
  }
  return crc;
}

uint16_t crc16_words(const std::vector<uint64_t>& words, uint16_t init) {
  uint16_t crc = init;
  for (uint64_t word : words) crc = crc16_bits(crc, word, 64);
  return crc;
}

// Lane packing
uint16_t tower_word(const RawTower& t) {
  return static_cast<uint16_t>((t.et & 0x1FFu) | ((t.hoe & 0x7u) << 9) | ((t.em & 0x1u) << 12));
}

namespace {

uint32_t position_to_index(const std::vector<int>& map, uint32_t position) {
  uint32_t index = 0;
  for (size_t bit = 0; bit < map.size(); ++bit) index |= ((position >> bit) & 1u) << map[bit];
  return index;
}

}  // namespace

std::vector<std::vector<uint64_t>> pack_lanes(const Build& b, const std::vector<RawTower>& towers) {
  if (towers.size() != static_cast<size_t>(b.n_towers())) {
    throw std::invalid_argument("pack_lanes needs N_ETA*N_PHI towers");
  }
  const std::vector<int> map = effective_link_map(b);
  const int lane_bits = b.lane_bits();
  std::vector<std::vector<uint64_t>> lanes(b.n_lanes(), std::vector<uint64_t>(b.n_eta, 0));
  for (int lane = 0; lane < b.n_lanes(); ++lane) {
    for (int word = 0; word < b.n_eta; ++word) {
      uint64_t data = 0;
      for (int slot = 0; slot < 4; ++slot) {
        const uint32_t position = (static_cast<uint32_t>(word) << (2 + lane_bits)) |
                                  (static_cast<uint32_t>(lane) << 2) | static_cast<uint32_t>(slot);
        data |= static_cast<uint64_t>(tower_word(towers[position_to_index(map, position)]))
                << (16 * slot);
      }
      lanes[lane][word] = data;
    }
  }
  return lanes;
}

std::vector<RawTower> unpack_lanes(const Build& b, const std::vector<std::vector<uint64_t>>& lanes) {
  const std::vector<int> map = effective_link_map(b);
  const int lane_bits = b.lane_bits();
  std::vector<RawTower> towers(b.n_towers());
  for (int lane = 0; lane < b.n_lanes(); ++lane) {
    for (int word = 0; word < b.n_eta; ++word) {
      for (int slot = 0; slot < 4; ++slot) {
        const uint32_t position = (static_cast<uint32_t>(word) << (2 + lane_bits)) |
                                  (static_cast<uint32_t>(lane) << 2) | static_cast<uint32_t>(slot);
        const uint16_t field = static_cast<uint16_t>(lanes.at(lane).at(word) >> (16 * slot));
        RawTower& t = towers[position_to_index(map, position)];
        t.et = field & 0x1FF;
        t.hoe = (field >> 9) & 0x7;
        t.em = (field >> 12) & 0x1;
      }
    }
  }
  return towers;
}

// Playback from the input spy
int spy_events(const Build& b) { return SPY_ROWS / b.n_eta; }

std::vector<std::vector<uint64_t>> played_words(const Build& b, const std::vector<std::vector<uint64_t>>& rows,
                                                int first_row, int event_in_pass) {
  if (static_cast<int>(rows.size()) != b.n_lanes()) throw std::invalid_argument("spy rows need one buffer per lane");
  std::vector<std::vector<uint64_t>> words(b.n_lanes(), std::vector<uint64_t>(b.n_eta, 0));
  for (int lane = 0; lane < b.n_lanes(); ++lane) {
    if (static_cast<int>(rows[lane].size()) != SPY_ROWS) throw std::invalid_argument("a spy buffer has 256 rows");
    for (int word = 0; word < b.n_eta; ++word)
      words[lane][word] = rows[lane][(first_row + event_in_pass * b.n_eta + word) % SPY_ROWS];
  }
  return words;
}

// Played events never carry the lane flags, whatever the lanes did meanwhile
EventIn played_event(const Build& b, const std::vector<std::vector<uint64_t>>& rows, int first_row,
                     int event_in_pass, uint16_t bunch, uint32_t orbit, uint16_t harness_flags) {
  EventIn in;
  in.tower = unpack_lanes(b, played_words(b, rows, first_row, event_in_pass));
  in.bunch = bunch;
  in.orbit = orbit;
  in.flags = static_cast<uint16_t>((harness_flags & ~(FLAG_LANE | FLAG_CRC)) | FLAG_PLAYBACK);
  return in;
}

// Event processing
EventOut run_event(const Build& b, const Bank& bank, const EventIn& in) {
  if (in.tower.size() != static_cast<size_t>(b.n_towers())) {
    throw std::invalid_argument("run_event needs N_ETA*N_PHI towers");
  }
  check_bank(b, bank);
  const Thresholds& thr = bank.thr;
  EventOut out;
  out.flags = in.flags & HARNESS_FLAGS;

  // Calibrate every tower
  Grid grid(b);
  for (int eta = 0; eta < b.n_eta; ++eta) {
    const bool bad_row = row_flag(bank.cal_row_bad, eta);
    if (bad_row) out.flags |= FLAG_CAL_PARITY;
    for (int phi = 0; phi < b.n_phi; ++phi) {
      const RawTower& raw = in.tower[tower_index(b, eta, phi)];
      const bool masked = !bad_row && !bank.cal_mask.empty() && bank.cal_mask[eta][phi] != 0;
      if (masked) continue;
      const uint32_t e = raw.et & 0x1FFu;
      const uint32_t gain = bad_row ? 512u : bank.cal_gain[eta][et_bin(e)] & 0x3FFu;
      Calibrated& c = grid.set(eta, phi);
      c.et = calibrate_et(e, gain);
      c.sat = e == 511;
      c.hoe = raw.hoe & 0x7;
      c.em = raw.em & 0x1;
    }
  }

  // Find jets
  const int half = (b.jet_win - 1) / 2;
  const std::vector<uint8_t> jet_seed = plateau_seeds(b, grid, half, thr.jet_seed_thr);
  for (int eta = 0; eta < b.n_eta; ++eta) {
    const bool bad_row = row_flag(bank.jet_row_bad, eta);
    if (bad_row) out.flags |= FLAG_JET_PARITY;
    for (int phi = 0; phi < b.n_phi; ++phi) {
      if (!jet_seed[tower_index(b, eta, phi)]) continue;
      const int64_t sum = static_cast<int64_t>(window_sum(grid, eta, phi, half, half));
      const int64_t annulus =
          static_cast<int64_t>(window_sum(grid, eta, phi, half + 1, half + 1)) - sum;
      const int64_t pileup = (annulus * jet_k(b, eta)) >> 8;
      const int64_t energy = std::max<int64_t>(0, 4 * sum - pileup);
      const uint32_t whole_gev = static_cast<uint32_t>(std::min<int64_t>(energy >> 8, 511));
      const int64_t gain = bad_row ? 512 : bank.jet_gain[eta][et_bin(whole_gev)] & 0x3FF;
      const bool saturated = window_saturated(grid, eta, phi, half);
      const bool edge = eta - half < 0 || eta + half > b.n_eta - 1;

      Object jet;
      jet.valid = true;
      jet.eta = static_cast<uint8_t>(eta);
      jet.phi = static_cast<uint8_t>(phi);
      jet.et = saturated ? 0xFFFF
                         : static_cast<uint16_t>(std::min<int64_t>(0xFFFF, (energy * gain + 16384) >> 15));
      jet.quality = static_cast<uint8_t>((saturated ? 1 : 0) | (edge ? 2 : 0));
      out.all_jets.push_back(jet);
    }
  }

  // Build e/gamma and tau clusters
  const std::vector<uint8_t> cluster_seed = plateau_seeds(b, grid, 1, thr.eg_seed_thr);
  for (int eta = 0; eta < b.n_eta; ++eta) {
    for (int phi = 0; phi < b.n_phi; ++phi) {
      if (!cluster_seed[tower_index(b, eta, phi)]) continue;
      const Calibrated& seed = grid.at(eta, phi);

      // Collect the e/gamma cluster
      bool eg_in[3][5] = {};
      bool tau_in[3][5] = {};
      for (int de = -1; de <= 1; ++de) {
        for (int dp = -1; dp <= 1; ++dp) {
          const uint32_t u = grid.et(eta + de, phi + dp);
          const bool centre = de == 0 && dp == 0;
          eg_in[de + 1][dp + 2] = centre || u >= thr.eg_clus_thr;
          tau_in[de + 1][dp + 2] = centre || u >= thr.tau_clus_thr;
        }
      }
      for (int side : {-1, 1}) {
        eg_in[1][2 + 2 * side] = grid.et(eta, phi + 2 * side) >= thr.eg_clus_thr && eg_in[1][2 + side];
        for (int de = -1; de <= 1; ++de) {
          tau_in[de + 1][2 + 2 * side] =
              grid.et(eta + de, phi + 2 * side) >= thr.tau_clus_thr && tau_in[de + 1][2 + side];
        }
      }

      // Sum clusters and flag saturation
      uint64_t eg_energy = 0, tau_energy = 0;
      bool eg_sat = false, tau_sat = false;
      for (int de = -1; de <= 1; ++de) {
        for (int dp = -2; dp <= 2; ++dp) {
          const Calibrated& t = grid.at(eta + de, phi + dp);
          if (eg_in[de + 1][dp + 2]) {
            eg_energy += t.et;
            eg_sat = eg_sat || t.sat;
          }
          if (tau_in[de + 1][dp + 2]) {
            tau_energy += t.et;
            tau_sat = tau_sat || t.sat;
          }
        }
      }

      // Isolate against the annuli
      const uint64_t eg_iso = window_sum(grid, eta, phi, 2, 2) - eg_energy;
      const uint64_t tau_iso = window_sum(grid, eta, phi, 2, 3) - tau_energy;
      const bool eg_isolated = eg_iso <= thr.eg_iso_base + ((eg_energy * thr.eg_iso_slope) >> 8);
      const bool tau_isolated =
          tau_iso <= thr.tau_iso_base + ((tau_energy * thr.tau_iso_slope) >> 8);

      Object tau;
      tau.valid = true;
      tau.eta = static_cast<uint8_t>(eta);
      tau.phi = static_cast<uint8_t>(phi);
      tau.et = object_et(tau_energy, tau_sat);
      tau.quality = static_cast<uint8_t>((tau_isolated ? 1 : 0) | (tau_sat ? 4 : 0));
      out.all_tau.push_back(tau);

      const bool passes = seed.hoe <= thr.eg_hoe_max && (!thr.eg_shape_en || seed.em != 0);
      if (!passes) continue;
      Object eg;
      eg.valid = true;
      eg.eta = static_cast<uint8_t>(eta);
      eg.phi = static_cast<uint8_t>(phi);
      eg.et = object_et(eg_energy, eg_sat);
      eg.quality =
          static_cast<uint8_t>((eg_isolated ? 1 : 0) | (seed.em ? 2 : 0) | (eg_sat ? 4 : 0));
      out.all_eg.push_back(eg);
    }
  }

  // Sum total ET and MET
  std::vector<int64_t> cos_by_phi(b.n_phi), sin_by_phi(b.n_phi);
  for (int phi = 0; phi < b.n_phi; ++phi) {
    cos_by_phi[phi] = cos_table(b, phi);
    sin_by_phi[phi] = sin_table(b, phi);
  }
  const uint64_t field24 = (1u << 24) - 1;
  uint64_t total = 0;
  int64_t met_x = 0, met_y = 0;
  bool any_sat = false;
  for (int eta = 0; eta < b.n_eta; ++eta) {
    for (int phi = 0; phi < b.n_phi; ++phi) {
      const Calibrated& t = grid.at(eta, phi);
      total += t.et;
      any_sat = any_sat || t.sat;
      met_x -= static_cast<int64_t>(t.et) * cos_by_phi[phi];
      met_y -= static_cast<int64_t>(t.et) * sin_by_phi[phi];
    }
  }
  out.et_total = static_cast<uint32_t>(std::min(total, field24));
  if (total > field24 || any_sat) out.flags |= FLAG_ET_SAT;
  const Polar met = cordic(met_x, met_y);
  out.met = static_cast<uint16_t>(std::min<int64_t>(0xFFFF, (met.magnitude + (1 << 18)) >> 19));
  out.met_phi = met.angle;

  // Sum HT and MHT over every jet at or above HT_THR
  uint64_t ht = 0;
  int64_t mht_x = 0, mht_y = 0;
  bool jet_sat = false;
  for (const Object& jet : out.all_jets) {
    if (jet.et < thr.ht_thr) continue;
    ht += jet.et;
    jet_sat = jet_sat || (jet.quality & 1);
    mht_x -= static_cast<int64_t>(jet.et) * cos_by_phi[jet.phi];
    mht_y -= static_cast<int64_t>(jet.et) * sin_by_phi[jet.phi];
  }
  out.ht = static_cast<uint32_t>(std::min(ht, field24));
  if (ht > field24 || jet_sat) out.flags |= FLAG_HT_SAT;
  const Polar mht = cordic(mht_x, mht_y);
  out.mht = static_cast<uint16_t>(std::min<int64_t>(0xFFFF, (mht.magnitude + (1 << 14)) >> 15));
  out.mht_phi = mht.angle;

  // Sort the lists
  out.eg = top_list(out.all_eg, b.n_eg, b.n_phi);
  out.tau = top_list(out.all_tau, b.n_tau, b.n_phi);
  out.jet = top_list(out.all_jets, b.n_jet, b.n_phi);

  // Place objects in the frame
  const int n_words = b.frame_words();
  out.frame.assign(n_words, {0, 0, 0, 0});
  std::vector<Object> objects;
  objects.insert(objects.end(), out.eg.begin(), out.eg.end());
  objects.insert(objects.end(), out.tau.begin(), out.tau.end());
  objects.insert(objects.end(), out.jet.begin(), out.jet.end());
  for (size_t o = 0; o < objects.size(); ++o) {
    const size_t q = o % 8;
    out.frame[o / 8][q / 2] |= static_cast<uint64_t>(objects[o].word()) << (32 * (q % 2));
  }

  // Fill the last word
  std::array<uint64_t, 4>& last = out.frame[n_words - 1];
  last[0] = static_cast<uint64_t>(out.et_total) | (static_cast<uint64_t>(out.ht) << 24);
  last[1] = static_cast<uint64_t>(out.met) | (static_cast<uint64_t>(out.met_phi & 0x3FF) << 16) |
            (static_cast<uint64_t>(out.mht) << 26);
  last[2] = static_cast<uint64_t>(out.mht_phi & 0x3FF) |
            (static_cast<uint64_t>(in.bunch & 0xFFF) << 10) | (static_cast<uint64_t>(out.flags) << 22);
  last[3] = static_cast<uint64_t>(in.orbit);

  // Append the lane CRCs
  for (int lane = 0; lane < 4; ++lane) {
    uint16_t crc = 0xFFFF;
    for (int w = 0; w < n_words - 1; ++w) crc = crc16_bits(crc, out.frame[w][lane], 64);
    crc = crc16_bits(crc, last[lane] & 0xFFFFFFFFFFFFull, 48);
    last[lane] |= static_cast<uint64_t>(crc) << 48;
  }
  return out;
}

}  // namespace tcjm
