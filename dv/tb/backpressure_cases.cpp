#include "backpressure_cases.h"

#include <algorithm>
#include <string>

namespace tb {

namespace {

hsr::Config make_config(int bit_depth, bool ycbcr, int bpp_x16, int slices, int width, int height, bool modes) {
  hsr::Config config = hsr::Config::defaults(bit_depth, ycbcr, bpp_x16);
  config.bp_en = modes;
  config.ich_en = modes;
  config.slices = slices;
  config.slice_width = width;
  config.slice_height = height;
  config.frame_height = height;
  return config;
}

TestCase make_test(const std::string& name, const std::string& purpose, uint32_t seed) {
  TestCase test;
  test.name = name;
  test.purpose = purpose;
  test.seed = seed;
  test.backpressure = true;
  test.encoder_ready_percent = 100;
  test.link_valid_percent = 100;
  test.decoder_ready_percent = 100;
  return test;
}

}  // namespace

std::vector<TestCase> backpressure_cases(const hsr::Build& build) {
  const int all = build.num_slices;
  const int beat = build.pixels_per_beat;
  const bool small = all <= 2;
  std::vector<TestCase> tests;

  // LONG HOLDS
  // A hold of 3,000 cycles outlasts the fill of every receive buffer, and a run of 1,000
  // drains about three lines, so the link is refused again on nearly every chunk. A buffer
  // holds four chunks of 9 beats here, so it refuses on its chunk count, about once per chunk
  // after the first seven lines, and the small build needs more lines for its two slices.
  TestCase holds = make_test("dec_backpressure_long_holds",
                             "decoder output held for 3,000 cycles in every 4,000, link always valid: the "
                             "receive buffers refuse the link inside chunks",
                             1101);
  const int holds_height = small ? 48 : 24;
  holds.configs = {make_config(8, false, 128, all, 288, holds_height, false),
                   make_config(8, false, 128, all, 288, holds_height, true)};
  holds.images = {{"text", 1101}, {"ui", 1102}};
  holds.output_hold = 3000;
  holds.output_run = 1000;
  holds.min_input_falls = 50;
  tests.push_back(holds);

  // RANDOM HOLDS
  // On the small build two slices of 1,280 pixels at 16 bpp take 80 beats a chunk, so four
  // chunks exceed a buffer's 256 beats and it refuses on its beat count.
  TestCase random_holds = make_test("dec_backpressure_random_holds",
                                    "decoder output held for 1 to 2,400 cycles after runs of 1 to 800 at 70 % "
                                    "ready, link valid 85 %, 10-bit YCbCr at 16 bpp, then 8-bit RGB at 10 bpp",
                                    1103);
  random_holds.configs = {make_config(10, true, 256, all, small ? build.max_slice_width : 480, small ? 8 : 16, true),
                          make_config(8, false, 160, all, 288, small ? 40 : 16, false)};
  random_holds.images = {{"gradient", 1103}, {"text", 1104}};
  random_holds.output_hold = 2400;
  random_holds.output_run = 800;
  random_holds.output_hold_random = true;
  random_holds.decoder_ready_percent = 70;
  random_holds.link_valid_percent = 85;
  random_holds.min_input_falls = 50;
  tests.push_back(random_holds);

  // RANDOM READY ON LARGE CHUNKS
  // Four chunks at 18 bpp on the widest slices exceed a buffer's 256 beats, so the buffer refuses
  // on its beat count and frees a beat at a time. At 16 bpp and W = 960 four chunks take 240
  // beats, and the large build would refuse only once per chunk.
  // A first hold of 10,000 cycles fills the buffers within frame 0, and the ready share then
  // gives about 0.3 pixels a cycle on either build, a sixth of what two engines decode.
  TestCase sparse = make_test("dec_backpressure_random_ready",
                              "decoder output held for the first 10,000 cycles, then ready in 15 % (small build) "
                              "or 3 % (large) of cycles, 12-bit and 10-bit RGB at 18 bpp on two of the widest "
                              "slices",
                              1105);
  sparse.configs = {make_config(12, false, 288, std::min(2, all), build.max_slice_width, 8, true),
                    make_config(10, false, 288, std::min(2, all), build.max_slice_width, 8, false)};
  sparse.images = {{"text", 1105}, {"text", 1106}};
  sparse.decoder_ready_percent = 30 / beat;
  sparse.output_hold = 10000;
  sparse.output_run = 1000000;
  sparse.min_input_falls = 50;
  tests.push_back(sparse);

  // ABORT BEHIND A FULL INPUT FIFO
  // Chunks of more than 64 beats make the buffers refuse on their beat count and free a beat at a
  // time once the output runs, so the beat behind the one taken is refused again and frame 1's
  // start reaches the demux with its input FIFO full. Buffers that refuse on their chunk count
  // take the rest of a chunk at once and empty the FIFO before the start beat arrives.
  TestCase abort = make_test("dec_backpressure_abort",
                             "8-bit RGB at 18 bpp on two of the widest slices, decoder output held from the "
                             "start; once the demux's input FIFO is full the link ends frame 0 inside a chunk and "
                             "offers frame 1's start, which waits 256 cycles before the output is released and then "
                             "meets a full input FIFO: SHORT_FRAME, frame 0 exact up to the cut line, frame 1 exact",
                             1107);
  const hsr::Config cut = make_config(8, false, 288, std::min(2, all), build.max_slice_width, 16, true);
  abort.configs = {cut, cut};
  abort.images = {{"text", 1107}, {"ui", 1108}};
  abort.decoder_ready_percent = 60;
  abort.cut_under_hold = true;
  tests.push_back(abort);

  return tests;
}

}  // namespace tb
