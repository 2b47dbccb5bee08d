#pragma once

#include <vector>

#include "cases.h"
#include "hsr_model.h"
#include "stream_errors.h"

namespace tb {

// Tests aimed at decoder lines and branches that the rest of the suite leaves unreached.
std::vector<TestCase> hole_cases(const hsr::Build& build);

// Stimulus of a stream test whose scenario name starts with hole_.
StreamPlan plan_hole_stream(const TestCase& test, const hsr::Build& build);

}  // namespace tb
