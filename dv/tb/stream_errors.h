#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "cases.h"
#include "hsr_model.h"
#include "hsr_model_errors.h"

namespace tb {

// Stimulus of a stream-error test. Each block takes a frame start only once
// the staging copy holds its bank's configuration.
struct StreamPlan {
  std::string description;
  std::string directed;  // a directed sequence of the stream bench, empty for scripted streams

  std::vector<hsr::Config> enc_banks;  // one per frame start of the encoder script
  std::vector<hsr::PixelBeat> enc_script;

  std::vector<hsr::Config> dec_banks;  // one per frame start of the decoder script
  std::vector<hsr::StreamBeat> dec_script;
  bool dec_from_encoder = false;  // the decoder takes the encoder's output instead of its script
  std::vector<hsr::StreamBeat> dec_stray;  // offered to the decoder ahead of the encoder's output
  long frame_gap = 0;             // idle cycles on the decoder input before a frame start

  // The first beat of a damaged chunk in dec_script whose tlast or tkeep disagrees with B(L),
  // whose move is the SLICE_ERROR event of its slice. The decoder's SLICE_ERROR interrupt is
  // enabled from the start and must rise exactly two edges after that beat moves.
  long event_beat = -1;
  int event_slice = 0;

  // Directed decoder sequences
  int link_bits = 0;            // a beat is offered once a link of this many bits a cycle has brought it
  std::vector<int> beat_bits;   // chunk bits of each dec_script beat, with link_bits
  uint32_t irq_enable = 0;      // decoder IRQ_ENABLE from the start, with irq checked in every cycle
  int cut_frame = -1;           // a frame abandoned before any of its lines reached the output

  // Abandoned frames of the abort sweep, every second frame of dec_script from frame 1 on
  struct AbortCut {
    int ready_percent;  // m_axis_tready duty while the frame before it leaves the output
    int hold_line;      // the next start waits for this output line of that frame, -1 not at all
  };
  std::vector<AbortCut> abort_cuts;

  // How the frame start after each frame is offered, in the interrupt edge sequences. A lead from
  // 0 up offers it that many cycles after the frame's last chunk beat (encoder) or beat (decoder)
  // moved, and a negative lead holds the encoder's last chunk beat at the output until -lead edges
  // after the frame start moved.
  std::vector<int> close_leads;

  // Register writes ahead of each frame start, in place of the bank's own
  // configuration, when the bank is not what the staging copy holds.
  std::vector<std::vector<std::pair<uint32_t, uint32_t>>> frame_writes;
};

constexpr int kCloseWhole = 1 << 20;    // a whole frame, whose FRAME_DONE is cleared before the next start
constexpr int kCloseAtOnce = 1 << 21;   // the next start as soon as the bits before it are cleared
constexpr int kCloseStalled = 1 << 22;  // decoder output held until the input has stalled

StreamPlan plan_stream_test(const TestCase& test, const hsr::Build& build);

// Tests of stream errors, refused frames, registers and resets, appended to the test suite.
void add_stream_error_cases(std::vector<TestCase>& tests, const hsr::Build& build);

}  // namespace tb
