#pragma once

#include <vector>

#include "cases.h"

namespace tb {

// Tests of the link clock domain, for tops that have link_clk.
std::vector<TestCase> link_cases(const hsr::Build& build);

}  // namespace tb
