#pragma once

#include <vector>

#include "cases.h"
#include "hsr_model.h"

namespace tb {

// Cycles from a slice line's last input beat to its chunk's first beat, on three contents at 8 and 18 bpp.
std::vector<TestCase> flush_cases(const hsr::Build& build);

// The flush table of the architecture notes summed for one configuration, its worst cases included.
int flush_bound(const hsr::Build& build, const hsr::Config& config);

}  // namespace tb
