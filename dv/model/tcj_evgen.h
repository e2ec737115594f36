// Tisdale-CJT event generator

#ifndef TCJ_EVGEN_H
#define TCJ_EVGEN_H

#include <random>
#include <vector>

#include "tcj_model.h"

namespace tcjm {

struct GenConfig {
  double pileup_mean_gev = 0.5;
  int n_jets = 2, n_eg = 1, n_tau = 1;
  double jet_et_min = 10, jet_et_max = 200;
  bool saturate_all = false;
};

std::vector<RawTower> generate_event(const Build&, const GenConfig&, std::mt19937_64& rng);

}  // namespace tcjm

#endif
