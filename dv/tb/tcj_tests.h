// Top-level test table

#ifndef TCJ_TESTS_H
#define TCJ_TESTS_H

#include <map>
#include <string>

#include "tcj_bench.h"

namespace tcjtb {

using TestFunction = void (*)(Bench&);

const std::map<std::string, TestFunction>& test_table();
const std::map<std::string, TestFunction>& spy_test_table();

// Frame checks shared by the test files
bool frame_on_slot(const Bench& b, const Event& e);
void count_objects(const Bench& b, const Event& e, long& expected, long& seen);

// A soft reset write, to place at a chosen edge with Bench::apb_at
ApbRequest soft_reset_request();

}  // namespace tcjtb

#endif
