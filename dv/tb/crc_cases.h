#pragma once

#include <vector>

#include "cases.h"
#include "hsr_model.h"
#include "stream_errors.h"

namespace tb {

// Tests of the chunk CRC, on the normal bench and on the stream bench.
std::vector<TestCase> crc_cases(const hsr::Build& build);

// Stimulus of a stream test whose scenario name starts with crc_.
StreamPlan plan_crc_stream(const TestCase& test, const hsr::Build& build);

// Copies of release tests with CRC_EN = 0 on every frame, named <test>_crc_off.
void add_crc_off_copies(std::vector<TestCase>& tests);

}  // namespace tb
