// Tisdale-CJT accuracy dump

#ifndef TCJ_DUMP_H
#define TCJ_DUMP_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "tcj_model.h"

namespace tcjm {

void dump_event(std::FILE*, const Build&, const Bank&, const std::vector<RawTower>&,
                const std::vector<std::array<uint64_t, 4>>& frame_seen);

}  // namespace tcjm

#endif
