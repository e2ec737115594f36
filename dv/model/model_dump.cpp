// Model accuracy dump

#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "tcj_dump.h"
#include "tcj_evgen.h"
#include "tcj_model.h"

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: model_dump EVENTS SEED FILE\n");
    return 2;
  }
  const int events = std::atoi(argv[1]);
  std::mt19937_64 rng(std::strtoull(argv[2], nullptr, 0));
  std::FILE* file = std::fopen(argv[3], "w");
  if (file == nullptr) {
    std::perror(argv[3]);
    return 2;
  }

  // Use gains near unity and the lowest thresholds
  const tcjm::Build build;
  tcjm::Bank bank = tcjm::unity_bank(build);
  std::uniform_int_distribution<int> near_unity(440, 600);
  for (auto& row : bank.cal_gain) {
    for (auto& gain : row) gain = static_cast<uint16_t>(near_unity(rng));
  }
  for (auto& row : bank.jet_gain) {
    for (auto& gain : row) gain = static_cast<uint16_t>(near_unity(rng));
  }
  bank.thr.jet_seed_thr = 0;
  bank.thr.ht_thr = 0;

  tcjm::GenConfig config;
  for (int n = 0; n < events; ++n) {
    tcjm::EventIn in;
    in.tower = tcjm::generate_event(build, config, rng);
    in.bunch = static_cast<uint16_t>(n % 3564);
    const tcjm::EventOut out = tcjm::run_event(build, bank, in);
    tcjm::dump_event(file, build, bank, in.tower, out.frame);
  }
  std::fclose(file);
  std::printf("model_dump: %d events written to %s\n", events, argv[3]);
  return 0;
}
