#pragma once

#include <vector>

#include "cases.h"
#include "hsr_model.h"

namespace tb {

// Decoder output held off until the receive buffers refuse the link inside chunks.
std::vector<TestCase> backpressure_cases(const hsr::Build& build);

}  // namespace tb
