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

}  // namespace tcjtb

#endif
