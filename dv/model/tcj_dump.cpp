// Tisdale-CJT accuracy dump

#include "tcj_dump.h"

#include <cinttypes>
#include <stdexcept>

namespace tcjm {

void dump_event(std::FILE* file, const Build& b, const Bank& bank, const std::vector<RawTower>& towers,
                const std::vector<std::array<uint64_t, 4>>& frame_seen) {
  if (file == nullptr) throw std::invalid_argument("dump_event needs an open file");
  if (towers.size() != static_cast<size_t>(b.n_towers())) {
    throw std::invalid_argument("dump_event needs N_ETA*N_PHI towers");
  }
  const Thresholds& thr = bank.thr;

  // Write build and thresholds
  std::fprintf(file, "event %d %d %d %d %d %d\n", b.n_eta, b.n_phi, b.jet_win, b.n_jet, b.n_eg,
               b.n_tau);
  std::fprintf(file, "thr %u %u %u %u %u %u %u %u %u %u %u\n", thr.jet_seed_thr, thr.ht_thr,
               thr.eg_seed_thr, thr.eg_clus_thr, thr.eg_hoe_max, thr.eg_shape_en ? 1u : 0u,
               thr.eg_iso_base, thr.eg_iso_slope, thr.tau_clus_thr, thr.tau_iso_base,
               thr.tau_iso_slope);

  // Write one row per eta with gains, parity and mask
  for (int eta = 0; eta < b.n_eta; ++eta) {
    const bool cal_bad = !bank.cal_row_bad.empty() && bank.cal_row_bad.at(eta);
    const bool jet_bad = !bank.jet_row_bad.empty() && bank.jet_row_bad.at(eta);
    std::fprintf(file, "row %d %d %d", eta, cal_bad ? 1 : 0, jet_bad ? 1 : 0);
    for (uint16_t g : bank.cal_gain.at(eta)) std::fprintf(file, " %u", g & 0x3FFu);
    for (uint16_t g : bank.jet_gain.at(eta)) std::fprintf(file, " %u", g & 0x3FFu);
    std::fputc(' ', file);
    for (int phi = 0; phi < b.n_phi; ++phi) {
      const bool dead = !bank.cal_mask.empty() && bank.cal_mask.at(eta).at(phi);
      std::fputc(dead ? '1' : '0', file);
    }
    std::fputc('\n', file);
  }

  // Write towers as tower words, one strip per line
  for (int eta = 0; eta < b.n_eta; ++eta) {
    std::fprintf(file, "tower %d ", eta);
    for (int phi = 0; phi < b.n_phi; ++phi) {
      std::fprintf(file, "%04x", tower_word(towers[eta * b.n_phi + phi]));
    }
    std::fputc('\n', file);
  }

  // Write the frame seen at the output
  for (size_t w = 0; w < frame_seen.size(); ++w) {
    std::fprintf(file, "frame %zu %016" PRIx64 " %016" PRIx64 " %016" PRIx64 " %016" PRIx64 "\n", w,
                 frame_seen[w][0], frame_seen[w][1], frame_seen[w][2], frame_seen[w][3]);
  }
  std::fprintf(file, "end\n");
}

}  // namespace tcjm
