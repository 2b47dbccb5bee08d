#pragma once

#include <vector>

#include "cases.h"
#include "hsr_model.h"

namespace tb {

// Cycles from a slice line's last input beat to its chunk's first beat, on three contents at 8 and 18 bpp.
std::vector<TestCase> flush_cases(const hsr::Build& build);

// The flush table of the architecture notes summed for one configuration, all rows but the first
// line's backlog.
int flush_bound(const hsr::Build& build, const hsr::Config& config);

// Cycles that slice 0 stays behind on the frame's first line
int first_line_backlog(const hsr::Build& build);

// Cycles that a chunk's content adds to its flush, none with the release at a fixed deadline
int run_extra_cycles(const hsr::EncodeResult& encoded, int line, int slice);

}  // namespace tb
