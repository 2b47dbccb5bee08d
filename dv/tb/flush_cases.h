#pragma once

#include <vector>

#include "cases.h"
#include "hsr_model.h"

namespace tb {

// Cycles from a slice line's last input beat to its chunk's first beat, on three contents at 8 and 18 bpp.
std::vector<TestCase> flush_cases(const hsr::Build& build);

// The longest flush that the mux-word model's line-end run and the encoder's listed stages allow.
int flush_bound(const hsr::Build& build);

}  // namespace tb
