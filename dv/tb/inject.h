#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "bench_core.h"
#include "cases.h"
#include "hsr_model.h"
#include "hsr_model_errors.h"
#include "registers.h"
#include "signals.h"
#include "stream_errors.h"

namespace tb {

inline ChunkBeat to_chunk_beat(const hsr::StreamBeat& beat) {
  ChunkBeat result;
  for (int i = 0; i < 8; ++i) result.data[i] = beat.data[i];
  result.keep = beat.keep;
  result.last = beat.last;
  result.user = beat.user;
  return result;
}

inline hsr::StreamBeat to_stream_beat(const ChunkBeat& beat) {
  hsr::StreamBeat result;
  for (int i = 0; i < 8; ++i) result.data[i] = beat.data[i];
  result.keep = beat.keep;
  result.last = beat.last;
  result.user = beat.user;
  return result;
}

// EXPECTED DECODER OUTPUT OF ONE FRAME
struct ExpectedOutput {
  hsr::Config config;
  hsr::Frame model;      // decoded with the containment of every slice error
  hsr::Frame reference;  // decoded with damaged chunks taken as they came
  std::map<std::pair<int, int>, std::pair<int, int>> lenient;  // (row, slice) -> (line, last group the fill may start at)
  int full_lines = 0;          // lines that must come out
  bool partial_line = false;   // one more line may come out, cut by fill pixels
  uint32_t slice_errors = 0;   // SLICE_ERR bits of faults in chunks that arrived
  uint32_t crc_errors = 0;     // CRC_ERR bits of CRC failures
  bool open_end = false;       // may end after any whole line, every line exact up to fill pixels
};

// TESTBENCH OF STREAM ERRORS, REGISTERS AND RESETS
// Each block gets its own scripted input. The decoder takes either its own
// script or the encoder's output. Expected outputs come from the model's
// handling of the damaged streams.
template <class Enc, class Dec>
class StreamBench : public BenchCore<Enc, Dec> {
  using Core = BenchCore<Enc, Dec>;
  using Core::build_, Core::chance, Core::check_stable, Core::chunk_held_, Core::chunk_output, Core::context_,
      Core::cycle_, Core::data_error, Core::dec_, Core::dec_apb_, Core::enc_, Core::enc_apb_, Core::error_limit_,
      Core::errors_, Core::fail, Core::idle_inputs, Core::kBeatPixels, Core::kMaxErrors, Core::pixel_held_,
      Core::set_clock, Core::simulator_error, Core::simulator_errors_, Core::test_, Core::tick;

 public:
  StreamBench(Enc& enc, Dec& dec, const hsr::Build& build, const TestCase& test, VerilatedContext* context)
      : Core(enc, dec, build, test, context, test.seed * 7919u + 29) {}

  bool run() {
    try {
      plan_ = plan_stream_test(test_, build_);
      expect();
    } catch (const std::exception& caught) {
      fail(std::string("plan: ") + caught.what());
      return false;
    }
    printf("%s\n", plan_.description.c_str());
    reset();
    start();
    if (plan_.directed == "register_meet") register_meet();
    else if (plan_.directed == "register_access") register_access();
    else if (plan_.directed.rfind("reset_", 0) == 0) block_reset();
    else if (plan_.directed == "slice_error_meet") slice_error_meet();
    else if (plan_.directed == "encoder_done_edges") encoder_done_edges();
    else if (plan_.directed.rfind("decoder_", 0) == 0) decoder_sequence();
    else loop();
    if (errors_.empty()) close_out();
    printf("cycles %ld\n", cycle_);
    return errors_.empty();
  }

 private:
  static constexpr int kClosedEdges = 3;
  static constexpr uint32_t kStatusSliceErrorBit = 1u << 2;
  // UNDERRUN included. It must stay clear, stalls or not: the encoder sends a chunk only once it is
  // complete and the scripts hold whole chunks, so every chunk comes at up to 256 bits a cycle and
  // the decoder's input is never behind its start rule.
  static constexpr uint32_t kStatusAll = 0x7f;

  // EXPECTATIONS
  void expect() {
    const hsr::RepairedInput repaired = hsr::repair_input(build_, plan_.enc_banks, plan_.enc_script);
    enc_status_ = repaired.status;
    std::vector<hsr::Config> sent_configs;
    for (const hsr::RepairedFrame& frame : repaired.frames) {
      if (frame.refusal != 0) {
        enc_refusal_ = frame.refusal;
        continue;
      }
      if (frame.lines == 0) continue;
      std::vector<hsr::StreamBeat> beats = hsr::stream_beats(hsr::repaired_chunks(frame));
      for (const hsr::StreamBeat& beat : beats) enc_expected_.push_back(to_chunk_beat(beat));
      sent_configs.push_back(frame.config);
      enc_status_ |= hsr::kStatusFrameDone;
      ++enc_frames_;
    }
    if (plan_.dec_from_encoder) {
      plan_.dec_banks = sent_configs;
      plan_.dec_script = plan_.dec_stray;
      for (const hsr::StreamBeat& beat : plan_.dec_stray) pipe_.push_back(to_chunk_beat(beat));
      for (const ChunkBeat& beat : enc_expected_) plan_.dec_script.push_back(to_stream_beat(beat));
    }

    const hsr::ReceivedStream received = hsr::receive_stream(build_, plan_.dec_banks, plan_.dec_script);
    dec_status_ = received.status;
    // error bits by boundary check, a cut frame with the next frame
    const bool boundaries = plan_.directed.empty();
    uint32_t slice_err = 0, crc_err = 0;
    for (size_t i = 0; i < received.frames.size(); ++i) {
      const hsr::ReceivedFrame& frame = received.frames[i];
      if (frame.refusal != 0) {
        dec_refusal_ = frame.refusal;
        continue;
      }
      ExpectedOutput out = expected_output(frame);
      slice_err |= out.slice_errors;
      crc_err |= out.crc_errors;
      if (frame.complete) {
        dec_status_ |= hsr::kStatusFrameDone;
        ++dec_frames_;
      }
      if (boundaries && frame.complete && i + 1 < received.frames.size()) {
        boundary_checks_[int(i)] = {outputs_.size(), slice_err, crc_err, false};
        printf("expected after decoder frame %zu, read and cleared before the next frame start: SLICE_ERR 0x%02x, "
               "CRC_ERR 0x%02x\n",
               i, slice_err, crc_err);
        slice_err = crc_err = 0;
      }
      if (out.full_lines > 0 || out.partial_line) outputs_.push_back(std::move(out));
    }
    dec_slice_err_ = slice_err;
    dec_crc_err_ = crc_err;
    if (dec_slice_err_) dec_status_ |= hsr::kStatusSliceError;
    if (dec_crc_err_) dec_status_ |= hsr::kStatusCrcError;
    for (const hsr::StreamBeat& beat : plan_.dec_script) dec_starts_ += beat.user ? 1 : 0;

    printf("expected: encoder STATUS 0x%02x, %d frames, %zu chunk beats; decoder STATUS 0x%02x, SLICE_ERR 0x%02x, "
           "CRC_ERR 0x%02x in the closing reads, %d frames done, %zu frames with output\n",
           enc_status_, enc_frames_, enc_expected_.size(), dec_status_, dec_slice_err_, dec_crc_err_, dec_frames_,
           outputs_.size());
  }

  ExpectedOutput expected_output(const hsr::ReceivedFrame& frame) {
    ExpectedOutput out;
    out.config = frame.config;
    const hsr::Config& config = frame.config;
    const hsr::DecodeResult model = hsr::decode(config, frame.chunks);
    std::vector<hsr::Chunk> taken = frame.chunks;
    for (hsr::Chunk& chunk : taken) chunk.damaged = false;
    const hsr::DecodeResult reference = hsr::decode(config, taken);
    out.model = model.decoded;
    out.reference = reference.decoded;
    const int groups = (config.slice_width + 2) / 3;
    for (const hsr::SliceFault& fault : model.faults) {
      // A damaged chunk is a slice error once its last beat has arrived, also when the frame is
      // abandoned before the slice's next line, where the model places its failing group.
      const bool from_damage = fault.group == 0 && fault.line % config.slice_height != 0 &&
                               (fault.reason == "tlast or tkeep against B(L)" || fault.reason == "CRC mismatch");
      const size_t arrived = size_t(fault.line - (from_damage ? 1 : 0)) * config.slices + fault.slice;
      if (arrived >= frame.chunks.size()) continue;  // never arrived, abandoned with the frame
      out.slice_errors |= 1u << fault.slice;
      printf("model: slice error at line %d slice %d group %d: %s%s\n", fault.line, fault.slice, fault.group,
             fault.reason.c_str(), fault.lenient ? " (fill from any group of the line)" : "");
      if (!fault.lenient) continue;
      int last_group = groups - 1;
      for (const hsr::SliceFault& other : reference.faults)
        if (other.slice == fault.slice && other.line == fault.line) last_group = std::min(last_group, other.group);
      out.lenient[{fault.line / config.slice_height, fault.slice}] = {fault.line, last_group};
    }
    // A CRC failure is a slice error of its own, also where its slice row had already failed.
    for (const hsr::ChunkPlace& place : model.crc_failures) {
      out.crc_errors |= 1u << place.slice;
      printf("model: CRC failure of the chunk of line %d slice %d\n", place.line, place.slice);
    }
    out.slice_errors |= out.crc_errors;
    if (frame.complete) {
      out.full_lines = config.frame_height;
    } else {
      out.full_lines = int(frame.chunks.size()) / config.slices;
      out.partial_line = frame.chunks.size() % config.slices != 0 || frame.cut_beats > 0;
      if (out.full_lines >= config.frame_height) out.partial_line = false;
    }
    return out;
  }

  // RESET AND SET-UP
  // As the main bench: rst_n falls before the first edge, and assertions at that edge are not counted.
  void reset() {
    Core::lower_resets(1);
    tick();
    if (context_ && context_->errorCount() > 0) {
      printf("NOTE: %d assertion failures at the first clock edge of reset are not counted (time-zero state)\n",
             context_->errorCount());
      simulator_errors_ = context_->errorCount();
    }
    for (int i = 1; i < 8; ++i) tick();
    Core::release_resets();
    if (simulator_error()) fail("the RTL reported an error during reset");
  }

  void start() {
    both([&](auto& apb, const std::vector<hsr::Config>& banks) {
      if (!plan_.frame_writes.empty()) {
        program_frame(apb, 0);  // CTRL included
        return;
      }
      if (!banks.empty()) apb.program(banks[0]);
      apb.write(kCtrl, 1, "ENABLE");
    });
    if (plan_.event_beat >= 0) dec_apb_.write(kIrqEnable, kStatusSliceErrorBit, "IRQ_ENABLE of SLICE_ERROR");
  }

  template <class Action>
  void both(Action action) {
    action(enc_apb_, plan_.enc_banks);
    action(dec_apb_, plan_.dec_banks);
  }

  // MAIN LOOP
  void loop() {
    long budget = 40000;
    for (const hsr::Config& config : plan_.enc_banks)
      budget += 12L * config.frame_height * (config.slices * config.slice_width / build_.pixels_per_beat + config.slice_width);
    for (const hsr::Config& config : plan_.dec_banks)
      budget += 12L * config.frame_height * (config.slices * config.slice_width / build_.pixels_per_beat + config.slice_width);
    budget += long(plan_.dec_script.size()) * 8 + long(plan_.enc_script.size()) * 8 +
              plan_.frame_gap * (dec_starts_ + 1);
    const long stall_limit = std::max<long>(20000, 3 * plan_.frame_gap);
    last_progress_ = cycle_;
    while (!finished()) {
      if (cycle_ > budget) {
        fail("watchdog: " + std::to_string(budget) + " cycles passed; " + progress());
        return;
      }
      if (int(errors_.size()) >= error_limit_) return;
      if (cycle_ - last_progress_ > stall_limit) {
        fail("no beat moved on any stream for " + std::to_string(stall_limit) + " cycles; " + progress());
        return;
      }
      // A failed run goes on for a while to show more of what follows, then stops.
      if (!errors_.empty() && first_error_cycle_ < 0) first_error_cycle_ = cycle_;
      if (first_error_cycle_ >= 0 && cycle_ > first_error_cycle_ + 20000) return;
      step();
    }
  }

  bool finished() const {
    return enc_next_ >= plan_.enc_script.size() && enc_taken_ >= enc_expected_.size() &&
           dec_next_ >= plan_.dec_script.size() && out_frame_ >= outputs_.size() && enc_apb_.idle() &&
           (dec_apb_.idle() || dec_apb_free_running_);
  }

  std::string progress() const {
    std::ostringstream text;
    text << "encoder input beat " << enc_next_ << " of " << plan_.enc_script.size() << ", encoder output beat "
         << enc_taken_ << " of " << enc_expected_.size() << ", decoder input beat " << dec_next_ << " of "
         << plan_.dec_script.size() << ", decoder output frame " << out_frame_ << " of " << outputs_.size()
         << " line " << out_line_ << " beat " << out_beat_;
    return text.str();
  }

  // One clock cycle. Directed tests can hold the outputs' tready low.
  void step() {
    enc_apb_.drive();
    dec_apb_.drive();
    drive_encoder_input();
    drive_decoder_input();
    if (gate_) gate_();
    enc_.m_axis_tready = enc_ready_ && !hold_enc_output_;
    dec_.m_axis_tready = dec_ready_ && !hold_dec_output_;
    set_clock(0);
    if (before_edge_) before_edge_();
    check_irq();

    enc_apb_.sample();
    dec_apb_.sample();
    const bool source_fire = enc_.s_axis_tvalid && enc_.s_axis_tready;
    const bool link_fire = dec_.s_axis_tvalid && dec_.s_axis_tready;
    enc_output_fire_ = enc_.m_axis_tvalid && enc_.m_axis_tready;
    dec_output_fire_ = dec_.m_axis_tvalid && dec_.m_axis_tready;
    check_stable();
    if (enc_output_fire_) take_chunk_beat();
    if (dec_output_fire_) take_pixel_beat();

    set_clock(1);
    simulator_error();
    enc_apb_.commit();
    dec_apb_.commit();
    if (source_fire) advance_encoder_input();
    if (link_fire) advance_decoder_input();
    if (source_fire || link_fire || enc_output_fire_ || dec_output_fire_) last_progress_ = cycle_;
    schedule_writes();
    choose_ready();
    if (link_started_) link_credit_ += plan_.link_bits;
    ++cycle_;
  }

  void choose_ready() {
    if (!test_.backpressure) {
      enc_ready_ = dec_ready_ = true;
      enc_offer_ = dec_offer_ = true;
      return;
    }
    enc_ready_ = chance(test_.encoder_ready_percent);
    dec_ready_ = chance(test_.decoder_ready_percent);
    enc_offer_ = chance(test_.link_valid_percent);
    dec_offer_ = chance(test_.link_valid_percent);
  }

  // REGISTER WRITES BETWEEN FRAMES
  // A block gets frame f + 1's configuration once it has taken frame f's
  // start, and frame f + 1's start waits for those writes. A refused frame is
  // checked and its CFG_REFUSED cleared in the same way.
  void schedule_writes() {
    schedule(enc_apb_, plan_.enc_banks, enc_started_, enc_starts_taken_, enc_configured_);
    schedule(dec_apb_, plan_.dec_banks, dec_started_, dec_starts_taken_, dec_configured_);
  }

  template <class Apb>
  void schedule(Apb& apb, const std::vector<hsr::Config>& banks, int started, int taken, int& configured) {
    if (started <= configured || configured + 1 >= int(banks.size())) return;
    const hsr::Config& current = banks[configured];
    const uint32_t refusal = current.refusal(build_);
    // A frame-start beat can wait inside the block for its bank, so the refusal is read once the
    // beat after it has moved.
    if (refusal != 0 && taken <= configured) return;
    if (refusal != 0) {
      apb.pause(48);
      apb.expect(kCfgRefusal, refusal, 0x7f, "CFG_REFUSAL of the refused frame");
      apb.expect(kStatus, kCfgRefused, kCfgRefused, "CFG_REFUSED after the refused frame");
      apb.write(kStatus, kCfgRefused, "clear CFG_REFUSED");
      apb.expect(kStatus, 0, kCfgRefused, "CFG_REFUSED cleared");
    }
    ++configured;
    if (!plan_.frame_writes.empty()) program_frame(apb, configured);
    else if (!same_config(banks[configured], banks[configured - 1])) apb.program(banks[configured]);
  }

  template <class Apb>
  void program_frame(Apb& apb, int frame) {
    if (size_t(frame) >= plan_.frame_writes.size()) return;
    for (const auto& [address, value] : plan_.frame_writes[size_t(frame)]) apb.write(address, value, "ahead of frame " + std::to_string(frame));
  }

  // ENCODER INPUT
  void drive_encoder_input() {
    enc_.s_axis_tvalid = 0;
    enc_.s_axis_tuser = 0;
    enc_.s_axis_tlast = 0;
    if (enc_next_ >= plan_.enc_script.size()) return;
    const hsr::PixelBeat& beat = plan_.enc_script[enc_next_];
    if (!enc_presenting_) {
      if (beat.user && !(enc_configured_ >= enc_started_ && enc_apb_.idle())) return;
      if (beat.user && hold_encoder_start_ && hold_encoder_start_()) return;
      if (!enc_offer_) return;
      enc_presenting_ = true;
    }
    for (int i = 0; i < build_.pixels_per_beat; ++i) set_bits(enc_.s_axis_tdata, kBeatPixels * i, kBeatPixels, beat.pixels[i]);
    enc_.s_axis_tvalid = 1;
    enc_.s_axis_tuser = beat.user;
    enc_.s_axis_tlast = beat.last;
  }

  void advance_encoder_input() {
    if (enc_start_pending_) ++enc_starts_taken_;
    enc_start_pending_ = plan_.enc_script[enc_next_].user;
    if (enc_start_pending_) ++enc_started_;
    ++enc_next_;
    enc_presenting_ = false;
  }

  // ENCODER OUTPUT
  void take_chunk_beat() {
    const ChunkBeat got = chunk_output();
    if (plan_.dec_from_encoder) pipe_.push_back(got);
    if (enc_taken_ >= enc_expected_.size()) {
      fail("encoder sent a beat after the last expected chunk");
      return;
    }
    const ChunkBeat& want = enc_expected_[enc_taken_];
    if (!(got == want)) {
      std::ostringstream text;
      text << "encoder output beat " << enc_taken_ << " differs:";
      if (got.keep != want.keep) text << " tkeep 0x" << std::hex << got.keep << " expected 0x" << want.keep << std::dec;
      if (got.last != want.last) text << " tlast " << got.last << " expected " << want.last;
      if (got.user != want.user) text << " tuser " << got.user << " expected " << want.user;
      for (int lane = 0; lane < 32; ++lane)
        if (got.byte(lane) != want.byte(lane)) {
          char mismatch[96];
          snprintf(mismatch, sizeof mismatch, " byte lane %d 0x%02x expected 0x%02x", lane, got.byte(lane), want.byte(lane));
          text << mismatch;
          break;
        }
      data_error(text.str());
    }
    ++enc_taken_;
  }

  // DECODER INPUT
  void drive_decoder_input() {
    dec_.s_axis_tvalid = 0;
    dec_.s_axis_tuser = 0;
    dec_.s_axis_tlast = 0;
    dec_.s_axis_tkeep = 0;
    ChunkBeat beat;
    write_words(dec_.s_axis_tdata, beat.data);
    const bool available = plan_.dec_from_encoder ? !pipe_.empty() : dec_next_ < plan_.dec_script.size();
    if (!available) return;
    beat = plan_.dec_from_encoder ? pipe_.front() : to_chunk_beat(plan_.dec_script[dec_next_]);
    if (!dec_presenting_) {
      if (beat.user && !boundary_checked()) return;
      if (beat.user && !(dec_configured_ >= dec_started_ && (dec_apb_.idle() || dec_apb_free_running_))) return;
      if (beat.user && cycle_ - dec_last_beat_ < plan_.frame_gap) return;
      if (hold_beat_ && hold_beat_(dec_next_)) return;
      if (plan_.link_bits > 0) {
        link_started_ = true;
        if (link_credit_ < plan_.beat_bits.at(dec_next_)) return;
      }
      if (!dec_offer_) return;
      dec_presenting_ = true;
    }
    write_words(dec_.s_axis_tdata, beat.data);
    dec_.s_axis_tvalid = 1;
    dec_.s_axis_tkeep = beat.keep;
    dec_.s_axis_tlast = beat.last;
    dec_.s_axis_tuser = beat.user;
  }

  void advance_decoder_input() {
    if (!plan_.dec_from_encoder && long(dec_next_) == plan_.event_beat) {
      // moved at edge cycle_, bit set at the next edge, irq one edge later
      event_beat_cycle_ = cycle_;
      expect_irq(cycle_ + 2, false, false, "edge that sets SLICE_ERROR, one after the damaged chunk's event beat");
      expect_irq(cycle_ + 3, false, true, "second edge after the damaged chunk's event beat");
      const uint32_t bit = 1u << plan_.event_slice;
      dec_apb_.expect(kSliceErr, bit, bit, "SLICE_ERR after the damaged chunk's event beat");
    }
    if (moved_beat_) moved_beat_(dec_next_);
    if (plan_.link_bits > 0) link_credit_ -= plan_.beat_bits.at(dec_next_);
    const bool user = plan_.dec_from_encoder ? pipe_.front().user : plan_.dec_script[dec_next_].user;
    if (dec_start_pending_) ++dec_starts_taken_;
    dec_start_pending_ = user;
    if (user) ++dec_started_;
    if (plan_.dec_from_encoder) pipe_.pop_front();
    ++dec_next_;
    dec_presenting_ = false;
    dec_last_beat_ = cycle_;
  }

  // BOUNDARY CHECKS
  // The error bits are sticky, so a frame start after a complete frame waits until that frame's
  // bits have been read and cleared. A cut frame's output ends only once the next start has moved,
  // so it is never waited for.
  static constexpr long kSettleCycles = 32;  // after the frame's last chunk beat

  struct BoundaryCheck {
    size_t output;  // index in outputs_ of the frame
    uint32_t slice_err, crc_err;
    bool queued;
  };

  bool boundary_checked() {
    const auto found = boundary_checks_.find(dec_started_ - 1);
    if (found == boundary_checks_.end() || found->second.queued) return true;
    BoundaryCheck& check = found->second;
    if (out_frame_ <= check.output || cycle_ - dec_last_beat_ < kSettleCycles) return false;
    check.queued = true;
    queue_error_check(check.slice_err, check.crc_err, "after decoder frame " + std::to_string(found->first));
    return false;
  }

  // cleared as in the closing checks
  void queue_error_check(uint32_t slice_err, uint32_t crc_err, const std::string& when) {
    const uint32_t bits = kStatusSliceErrorBit | kCrcError;
    const uint32_t status = (slice_err ? kStatusSliceErrorBit : 0) | (crc_err ? kCrcError : 0);
    printf("decoder error registers read %s at cycle %ld\n", when.c_str(), cycle_);
    dec_apb_.expect(kStatus, status, bits, "SLICE_ERROR and CRC_ERROR " + when);
    dec_apb_.expect(kSliceErr, slice_err, ~0u, "SLICE_ERR " + when);
    dec_apb_.expect(kCrcErr, crc_err, ~0u, "CRC_ERR " + when);
    if (slice_err == 0 && crc_err == 0) return;
    const uint32_t lowest = slice_err & (~slice_err + 1), rest = slice_err & ~lowest;
    dec_apb_.write(kSliceErr, lowest, "clear the lowest SLICE_ERR bit " + when);
    dec_apb_.expect(kSliceErr, rest, ~0u, "SLICE_ERR after clearing one bit " + when);
    dec_apb_.expect(kStatus, status, bits, "SLICE_ERROR is not cleared through SLICE_ERR " + when);
    dec_apb_.write(kStatus, bits, "clear SLICE_ERROR and CRC_ERROR " + when);
    dec_apb_.expect(kStatus, 0, bits, "SLICE_ERROR and CRC_ERROR cleared " + when);
    dec_apb_.expect(kSliceErr, rest, ~0u, "SLICE_ERR is not cleared through STATUS " + when);
    dec_apb_.write(kSliceErr, 0xff, "clear SLICE_ERR " + when);
    dec_apb_.expect(kSliceErr, 0, ~0u, "SLICE_ERR cleared " + when);
    dec_apb_.expect(kCrcErr, crc_err, ~0u, "CRC_ERR is not cleared through STATUS or SLICE_ERR " + when);
    dec_apb_.write(kCrcErr, 0xff, "clear CRC_ERR " + when);
    dec_apb_.expect(kCrcErr, 0, ~0u, "CRC_ERR cleared " + when);
  }

  // DECODER OUTPUT
  // Lines are gathered and judged whole. A frame that was cut by the next
  // frame start must show its full lines and may add one line that ends in
  // fill pixels.
  void take_pixel_beat() {
    const bool user = dec_.m_axis_tuser, last = dec_.m_axis_tlast;
    if (user && out_frame_started_) {
      const ExpectedOutput& current = outputs_[out_frame_];
      if (out_beat_ != 0 || (out_line_ < current.full_lines && !current.open_end))
        data_error("decoder started a new frame after " + std::to_string(out_line_) + " lines and " +
                   std::to_string(out_beat_) + " beats of frame " + std::to_string(out_frame_) + ", expected " +
                   std::to_string(current.full_lines) + " lines");
      next_frame();
    }
    if (out_frame_ >= outputs_.size()) {
      fail("decoder sent a pixel beat after the last expected frame");
      return;
    }
    const ExpectedOutput& frame = outputs_[out_frame_];
    if (!out_frame_started_) {
      if (!user) data_error("decoder frame " + std::to_string(out_frame_) + " began without tuser");
      out_frame_started_ = true;
    }
    const int width = frame.model.width;
    const int beats = width / build_.pixels_per_beat;
    const bool want_last = out_beat_ == beats - 1;
    if (last != want_last) {
      char text[160];
      snprintf(text, sizeof text, "pixel framing at frame %zu line %d beat %d: tlast %d, expected %d", out_frame_,
               out_line_, out_beat_, int(last), int(want_last));
      fail(text);
    }
    if (out_line_ >= frame.full_lines + (frame.partial_line ? 1 : 0)) {
      data_error("decoder sent line " + std::to_string(out_line_) + " of frame " + std::to_string(out_frame_) +
                 ", which ends after " + std::to_string(frame.full_lines) + " lines");
      return;
    }
    for (int i = 0; i < build_.pixels_per_beat; ++i) line_.push_back(get_bits(dec_.m_axis_tdata, kBeatPixels * i, kBeatPixels));
    if (++out_beat_ < beats) return;
    check_line(frame);
    line_.clear();
    out_beat_ = 0;
    ++out_line_;
    if (out_line_ == frame.config.frame_height && frame_out_) frame_out_(out_frame_);
    if (out_line_ == frame.config.frame_height || (frame.full_lines < frame.config.frame_height &&
                                                   out_line_ == frame.full_lines + (frame.partial_line ? 1 : 0)))
      next_frame();
  }

  void next_frame() {
    ++out_frame_;
    out_line_ = 0;
    out_beat_ = 0;
    out_frame_started_ = false;
    line_.clear();
  }

  void check_line(const ExpectedOutput& frame) {
    const hsr::Config& config = frame.config;
    const int width = frame.model.width, y = out_line_;
    const int row = y / config.slice_height;
    auto model = [&](int x) { return frame.model.pix[size_t(y) * width + x]; };
    if (y >= frame.full_lines || frame.open_end) {
      // the cut line: exact up to a point, fill pixels from there
      int x = 0;
      while (x < width && line_[x] == model(x)) ++x;
      for (int rest = x; rest < width; ++rest)
        if (line_[rest] != 0) {
          report_pixel(frame, y, rest, line_[rest], rest == x ? model(rest) : 0, "cut line: exact, then fill pixels");
          return;
        }
      printf("decoder frame %zu cut at line %d, fill from picture x %d\n", out_frame_, y, x);
      return;
    }
    for (int slice = 0; slice < config.slices; ++slice) {
      const int base = slice * config.slice_width;
      const auto found = frame.lenient.find({row, slice});
      if (found != frame.lenient.end() && found->second.first == y) {
        const int last_group = found->second.second;
        int match = 0, zero = config.slice_width;
        while (match < config.slice_width && line_[base + match] == frame.reference.pix[size_t(y) * width + base + match]) ++match;
        while (zero > 0 && line_[base + zero - 1] == 0) --zero;
        const int low = (zero + 2) / 3, high = std::min(match / 3, last_group);
        if (low > high) {
          char text[240];
          snprintf(text, sizeof text,
                   "damaged chunk at frame %zu line %d slice %d: output matches the stream's decode up to x %d and is "
                   "fill from x %d, expected fill from one group (0 .. %d) on",
                   out_frame_, y, slice, match, zero, last_group);
          data_error(text);
        } else {
          printf("decoder frame %zu line %d slice %d: fill from group %d (allowed %d .. %d)\n", out_frame_, y, slice,
                 low, 0, last_group);
        }
        continue;
      }
      for (int x = base; x < base + config.slice_width; ++x)
        if (line_[x] != model(x)) {
          report_pixel(frame, y, x, line_[x], model(x), "");
          break;
        }
    }
  }

  void report_pixel(const ExpectedOutput& frame, int y, int x, uint64_t got, uint64_t want, const std::string& note) {
    if (pixel_errors_++ >= 4) return;
    char text[240];
    snprintf(text, sizeof text, "sample mismatch at frame %zu line %d slice %d x %d: got 0x%09llx expected 0x%09llx%s%s",
             out_frame_, y, x / frame.config.slice_width, x % frame.config.slice_width, (unsigned long long)got,
             (unsigned long long)want, note.empty() ? "" : ", ", note.c_str());
    data_error(text);
  }

  // CLOSING CHECKS
  void close_out() {
    long quiet = 600;
    for (const hsr::Config& config : plan_.dec_banks)
      quiet = std::max<long>(quiet, 3L * (config.slices * config.slice_width / build_.pixels_per_beat + config.slice_width));
    for (long i = 0; i < quiet && errors_.empty(); ++i) step();
    if (!errors_.empty()) return;

    auto closing = [&](auto& apb, uint32_t status, uint32_t mask, int frames, uint32_t refusal, uint32_t slice_err,
                       uint32_t crc_err, uint32_t enable) {
      apb.expect(kStatus, status, mask, "STATUS");
      apb.expect(kFrameCount, uint32_t(frames), ~0u, "FRAME_COUNT");
      apb.expect(kCfgRefusal, refusal, 0x7f, "CFG_REFUSAL");
      apb.expect(kSliceErr, slice_err, ~0u, "SLICE_ERR");
      apb.expect(kCrcErr, crc_err, ~0u, "CRC_ERR");
      apb.expect(kIrqPending, status & enable, mask, enable ? "IRQ_PENDING with SLICE_ERROR enabled" : "IRQ_PENDING with no enable");
      apb.write(kIrqEnable, mask, "IRQ_ENABLE");
      apb.expect(kIrqPending, status, mask, "IRQ_PENDING");
    };
    closing(enc_apb_, enc_status_ & ~cleared_status(plan_.enc_banks), kStatusAll, enc_frames_, enc_refusal_, 0, 0, 0);
    closing(dec_apb_, dec_status_ & ~cleared_status(plan_.dec_banks), kStatusAll, dec_frames_, dec_refusal_,
            dec_slice_err_, dec_crc_err_, plan_.event_beat >= 0 ? kStatusSliceErrorBit : 0);
    if (plan_.event_beat >= 0 && event_beat_cycle_ < 0) fail("the damaged chunk's event beat never moved");
    run_until_idle();
    const bool enc_pending = (enc_status_ & ~cleared_status(plan_.enc_banks)) != 0;
    const bool dec_pending = (dec_status_ & ~cleared_status(plan_.dec_banks)) != 0;
    for (int i = 0; i < 2; ++i) step();
    if (bool(enc_.irq) != enc_pending || bool(dec_.irq) != dec_pending)
      fail("irq does not follow IRQ_PENDING: encoder " + std::to_string(int(enc_.irq)) + ", decoder " +
           std::to_string(int(dec_.irq)));
    // SLICE_ERR clears per bit and apart from SLICE_ERROR, and the reverse
    uint32_t slice_err = dec_slice_err_;
    if (slice_err != 0) {
      const uint32_t lowest = slice_err & (~slice_err + 1);
      slice_err &= ~lowest;
      dec_apb_.write(kSliceErr, lowest, "clear the lowest SLICE_ERR bit");
      dec_apb_.expect(kSliceErr, slice_err, ~0u, "SLICE_ERR after clearing one bit");
      if (dec_status_ & kStatusSliceErrorBit)
        dec_apb_.expect(kStatus, kStatusSliceErrorBit, kStatusSliceErrorBit, "SLICE_ERROR is not cleared through SLICE_ERR");
    }
    enc_apb_.write(kStatus, kStatusAll, "clear STATUS");
    dec_apb_.write(kStatus, kStatusAll, "clear STATUS");
    enc_apb_.expect(kStatus, 0, kStatusAll, "STATUS after clear");
    dec_apb_.expect(kStatus, 0, kStatusAll, "STATUS after clear");
    dec_apb_.expect(kSliceErr, slice_err, ~0u, "SLICE_ERR is not cleared through STATUS");
    dec_apb_.write(kSliceErr, 0xff, "clear SLICE_ERR");
    dec_apb_.expect(kSliceErr, 0, ~0u, "SLICE_ERR after clear");
    dec_apb_.expect(kCrcErr, dec_crc_err_, ~0u, "CRC_ERR is not cleared through STATUS or SLICE_ERR");
    dec_apb_.write(kCrcErr, 0xff, "clear CRC_ERR");
    dec_apb_.expect(kCrcErr, 0, ~0u, "CRC_ERR after clear");
    run_until_idle();
    for (int i = 0; i < 3; ++i) step();
    if (enc_.irq || dec_.irq) fail("irq high after STATUS was cleared");
  }

  // Refused frames have CFG_REFUSED cleared once checked, unless another refused frame ends the run.
  uint32_t cleared_status(const std::vector<hsr::Config>& banks) const {
    for (size_t f = 0; f + 1 < banks.size(); ++f)
      if (banks[f].refusal(build_) != 0 && banks.back().refusal(build_) == 0) return kCfgRefused;
    return 0;
  }

  void run_until_idle() {
    Core::drain_apb(4000, [this] { step(); });
  }

  // DIRECTED: REQUESTS THAT MEET
  // Each block's FRAME_DONE event is placed in the access cycle of an APB
  // access: the frame's last output beat is held with tready low until the
  // access reaches its access cycle, then it moves in that cycle.
  struct IrqCheck {
    long cycle;
    bool encoder, level;
    std::string what;
  };

  static constexpr int kMeetFrames = 6;

  struct Meet {
    int frame = 0;
    int state = 0;  // 0 waiting, 1 holding, 4 access queued, 2 beat moved, 3 bit set
    long event = -1;
  };

  // A check of a cycle that has passed is judged from the recorded levels.
  void expect_irq(long cycle, bool encoder, bool level, const std::string& what) {
    irq_checks_.push_back({cycle, encoder, level, what});
    if (cycle <= cycle_ && irq_history_.count(cycle)) judge_irq(irq_checks_.back(), irq_history_[cycle]);
  }

  void check_irq() {
    const int levels = (enc_.irq ? 1 : 0) | (dec_.irq ? 2 : 0);
    if (plan_.event_beat >= 0 && event_beat_cycle_ < 0 && dec_.irq && !early_irq_reported_) {
      early_irq_reported_ = true;
      fail("decoder irq high in cycle " + std::to_string(cycle_) + ", before the damaged chunk's event beat moved");
    }
    if (!irq_checks_.empty()) irq_history_[cycle_] = levels;
    follow_irq();
    watch_irq(levels);
    for (const IrqCheck& check : irq_checks_)
      if (check.cycle == cycle_) judge_irq(check, levels);
  }

  void judge_irq(const IrqCheck& check, int levels) {
    const bool level = (levels >> (check.encoder ? 0 : 1)) & 1;
    if (level != check.level) {
      fail(std::string(check.encoder ? "encoder" : "decoder") + " irq " + std::to_string(int(level)) + " in cycle " +
           std::to_string(check.cycle) + ", expected " + std::to_string(int(check.level)) + " (" + check.what + ")");
      irq_watch_ = {check.cycle, check.encoder ? 1 : 2, levels};
    }
  }

  // After a failed irq check, the next change of that irq is printed.
  void watch_irq(int levels) {
    if (irq_watch_.mask == 0 || ((levels ^ irq_watch_.levels) & irq_watch_.mask) == 0) return;
    printf("irq of the %s changed to %d in cycle %ld, %ld cycles after the failed check\n",
           irq_watch_.mask == 1 ? "encoder" : "decoder", (levels & irq_watch_.mask) ? 1 : 0, cycle_,
           cycle_ - irq_watch_.cycle);
    irq_watch_.mask = 0;
  }

  struct IrqWatch {
    long cycle = 0;
    int mask = 0, levels = 0;
  } irq_watch_;

  // Index of the last beat of encoder frame f in its expected output.
  size_t last_chunk_beat(int frame) const {
    int seen = -1;
    for (size_t i = 0; i < enc_expected_.size(); ++i) {
      if (enc_expected_[i].user) ++seen;
      if (seen == frame && (i + 1 == enc_expected_.size() || enc_expected_[i + 1].user)) return i;
    }
    return enc_expected_.size();
  }

  bool last_pixel_beat_next(int frame) const {
    if (out_frame_ != size_t(frame) || out_frame_ >= outputs_.size()) return false;
    const ExpectedOutput& out = outputs_[out_frame_];
    return out_line_ == out.config.frame_height - 1 && out_beat_ == out.model.width / build_.pixels_per_beat - 1;
  }

  template <class Apb>
  void meet_actions(Apb& apb, bool encoder, int frame, long event) {
    switch (frame) {
      case 0:
        expect_irq(event + 1, encoder, false, "edge that sets FRAME_DONE, one after the last beat");
        expect_irq(event + 2, encoder, true, "second edge after the last beat");
        apb.write(kStatus, kFrameDone, "clear FRAME_DONE");
        apb.read(kStatus, [this, encoder](uint32_t) {
          // the clear's access cycle was two cycles before this read's
          expect_irq(cycle_ - 1, encoder, true, "one cycle after the access cycle of the clearing write");
          expect_irq(cycle_, encoder, false, "two cycles after the access cycle of the clearing write");
        });
        apb.expect(kStatus, 0, kFrameDone, "FRAME_DONE cleared");
        break;
      case 1:
        apb.expect(kStatus, kFrameDone, kFrameDone, "FRAME_DONE after the read that met it");
        break;
      case 2:
        apb.expect(kStatus, kFrameDone, kStatusAll, "event wins over W1C, the other bit cleared");
        apb.write(kIrqEnable, 0, "IRQ_ENABLE off");
        apb.write(kStatus, kFrameDone, "clear FRAME_DONE");
        apb.expect(kStatus, 0, kStatusAll, "STATUS clear");
        break;
      case 3:
        expect_irq(event + 1, encoder, false, "one cycle after IRQ_ENABLE met FRAME_DONE");
        expect_irq(event + 2, encoder, true, "IRQ_ENABLE written in the cycle of FRAME_DONE");
        apb.expect(kIrqPending, kFrameDone, kStatusAll, "IRQ_PENDING after IRQ_ENABLE met FRAME_DONE");
        break;
      case 4:
        apb.expect(kFrameCount, 5, ~0u, "FRAME_COUNT after the read that met it");
        apb.write(kStatus, kFrameDone, "clear FRAME_DONE");
        apb.expect(kIrqPending, 0, kStatusAll, "IRQ_PENDING clear");
        break;
      default:
        apb.expect(kIrqPending, kFrameDone, kStatusAll, "IRQ_PENDING after the read that met it");
        break;
    }
  }

  // The access placed in the event cycle of each frame.
  template <class Apb>
  void meet_access(Apb& apb, bool encoder, int frame) {
    const uint32_t other = encoder ? kExtraLines : kExtraChunks;
    switch (frame) {
      case 1: apb.expect(kStatus, 0, kFrameDone, "read in the cycle of FRAME_DONE returns the old value"); break;
      case 2: apb.write(kStatus, kFrameDone | other, "W1C of FRAME_DONE and another bit in the cycle of FRAME_DONE"); break;
      case 3: apb.write(kIrqEnable, kFrameDone, "IRQ_ENABLE in the cycle of FRAME_DONE"); break;
      case 4: apb.expect(kFrameCount, 4, ~0u, "FRAME_COUNT read in the cycle of FRAME_DONE returns the old value"); break;
      default: apb.expect(kIrqPending, 0, kStatusAll, "IRQ_PENDING read in the cycle of FRAME_DONE returns the old value"); break;
    }
  }

  // The block registers the event once before STATUS, so the bit is set at the
  // edge after the one at which the frame's last beat moves. The access that
  // meets it is in setup as the beat moves and its access cycle ends at the
  // edge that sets the bit. meet.event is that access cycle.
  template <class Apb>
  void meet_gate(Apb& apb, Meet& meet, bool encoder, bool& hold) {
    if (meet.frame >= kMeetFrames) {
      hold = false;
      return;
    }
    const bool next = encoder ? enc_taken_ == last_chunk_beat(meet.frame) : last_pixel_beat_next(meet.frame);
    const bool valid = encoder ? bool(enc_.m_axis_tvalid) : bool(dec_.m_axis_tvalid);
    if (meet.state == 0 && next) meet.state = 1;
    if (meet.state == 1) {
      hold = true;
      if (valid && apb.idle()) {
        // frame 0's IRQ_ENABLE goes ahead of the event
        if (meet.frame == 0) apb.write(kIrqEnable, kFrameDone, "IRQ_ENABLE ahead of FRAME_DONE");
        else meet_access(apb, encoder, meet.frame);
        meet.state = 4;
      }
      return;
    }
    if (meet.state == 4) {
      hold = !(valid && (meet.frame == 0 ? apb.idle() : apb.in_setup()));
      if (!hold) {
        meet.event = cycle_ + 1;
        meet.state = 2;
      }
      return;
    }
    hold = false;
    if (meet.state == 2 && cycle_ == meet.event) {
      if (meet.frame != 0 && !apb.in_access())
        fail(std::string(encoder ? "encoder" : "decoder") + " access of frame " + std::to_string(meet.frame) +
             " missed the cycle of FRAME_DONE");
      meet.state = 3;
      return;
    }
    if (meet.state == 3) {
      meet_actions(apb, encoder, meet.frame, meet.event);
      printf("%s FRAME_DONE of frame %d placed in the access cycle %ld\n", encoder ? "encoder" : "decoder", meet.frame,
             meet.event);
      ++meet.frame;
      meet.state = 0;
    }
  }

  void register_meet() {
    Meet enc_meet, dec_meet;
    enc_apb_.check_idle_data(true);
    dec_apb_.check_idle_data(true);
    gate_ = [&]() {
      meet_gate(enc_apb_, enc_meet, true, hold_enc_output_);
      meet_gate(dec_apb_, dec_meet, false, hold_dec_output_);
    };
    loop();
    for (int i = 0; i < 4; ++i) step();
    gate_ = nullptr;
    hold_enc_output_ = hold_dec_output_ = false;
    if (enc_meet.frame < kMeetFrames || dec_meet.frame < kMeetFrames)
      fail("the FRAME_DONE events were not all placed: encoder " + std::to_string(enc_meet.frame) + ", decoder " +
           std::to_string(dec_meet.frame));
    both([&](auto& apb, const std::vector<hsr::Config>&) { apb.write(kIrqEnable, 0, "IRQ_ENABLE off"); });
    run_until_idle();
    // the closing checks see the bits left by the sequence
    enc_status_ = dec_status_ = kFrameDone;
    enc_frames_ = dec_frames_ = kMeetFrames;
    for (int i = 0; i < 2; ++i) step();
  }

  // DIRECTED: REGISTER ACCESS
  // After the frames, read-only registers, strobes, paddr[1:0] and addresses
  // outside the map, with prdata checked outside the access cycles of reads.
  void register_access() {
    enc_apb_.check_idle_data(true);
    dec_apb_.check_idle_data(true);
    loop();
    both([&](auto& apb, const std::vector<hsr::Config>&) {
      const uint32_t frames = uint32_t(static_cast<const void*>(&apb) == static_cast<const void*>(&enc_apb_)
                                           ? enc_frames_ : dec_frames_);
      apb.write(kId, 0, "ID is read-only");
      apb.write(kVersion, 0, "VERSION is read-only");
      apb.write(kBuild, 0, "BUILD is read-only");
      apb.write(kFrameCount, 0, "FRAME_COUNT is read-only");
      apb.write(kIrqPending, 0x3f, "IRQ_PENDING is read-only");
      apb.expect(kFrameCount, frames, ~0u, "FRAME_COUNT after writes");
      apb.expect(kBuild, build_register(build_), 0x07ff00ff, "BUILD after writes");
      apb.expect(kIrqPending, 0, ~0u, "IRQ_PENDING after writes");
      apb.expect(0x001, apb_id(apb), ~0u, "paddr[1:0] ignored");
      apb.expect(0x007, apb_version(apb), ~0u, "paddr[1:0] ignored");
      apb.write(kStatus, kFrameDone, "W1C with the strobe low", 0x0);
      apb.expect(kStatus, kFrameDone, kFrameDone, "FRAME_DONE kept by a W1C write without strobe");
      apb.write(kIrqEnable, kFrameDone, "IRQ_ENABLE");
      apb.write(kIrqEnable, 0x3f, "IRQ_ENABLE with strobe 0x2", 0x2);
      apb.expect(kIrqEnable, kFrameDone, ~0u, "IRQ_ENABLE unchanged by a write to lane 1");
      apb.write(kRamp, 0x12345678, "RAMP through lane 0 only", 0x1);
      apb.expect(kRamp, 0x78, ~0u, "RAMP_STEP from lane 0");
      apb.write(kGeometry, 0x01230004, "GEOMETRY through lanes 2 and 3", 0xc);
      apb.expect(kGeometry, (0x0123u << 16) | uint32_t(plan_.enc_banks[0].slices), ~0u, "GEOMETRY from lanes 2 and 3");
      for (uint32_t address : {0x00Cu, 0x030u, 0x03Cu, 0x068u, 0x07Cu, 0x0C0u, 0xFFCu}) {
        apb.expect_error(address, "outside the map");
        apb.write(address, 0xffffffff, "outside the map", 0xf, true);
      }
      apb.expect(kId, apb_id(apb), ~0u, "ID");
      apb.expect(kVersion, apb_version(apb), ~0u, "VERSION");
      apb.write(kIrqEnable, 0, "IRQ_ENABLE off");
    });
    run_until_idle();
  }

  template <class Apb>
  uint32_t apb_id(Apb& apb) const {
    return static_cast<const void*>(&apb) == static_cast<const void*>(&enc_apb_) ? kEncoderId : kDecoderId;
  }

  template <class Apb>
  uint32_t apb_version(Apb& apb) const {
    return static_cast<const void*>(&apb) == static_cast<const void*>(&enc_apb_) ? Core::version(enc_)
                                                                                 : Core::version(dec_);
  }

  // DIRECTED: ONE BLOCK RESET IN TRAFFIC
  // The block is reset for four cycles half way through frame 0 while the
  // other block and the source go on. An ID read is set up in the first cycle
  // after the release and every port stays closed up to the third edge.
  static constexpr int kResetCycles = 4;

  void block_reset() {
    const bool encoder = plan_.directed != "reset_decoder_alone";
    const hsr::Config& config = plan_.enc_banks[0];
    const long line_beats = long(config.slices) * config.slice_width / build_.pixels_per_beat;
    long reset_cycle = -1, extra_after_reset = 0;
    bool first_user_after = false;
    before_edge_ = [&]() {
      if (reset_cycle < 0) {
        const bool middle = encoder ? enc_next_ >= size_t(line_beats * (config.frame_height / 2)) && enc_taken_ > 0
                                    : out_frame_ == 0 && out_line_ >= config.frame_height / 2;
        if (!middle) return;
        reset_cycle = cycle_;
        printf("%s reset at cycle %ld, %s\n", encoder ? "encoder" : "decoder", cycle_, progress().c_str());
        set_block_reset(encoder, 0);
        if (encoder) lose_encoder_frame();
        else lose_decoder_frame();
        return;
      }
      const long since = cycle_ - reset_cycle;
      if (since == kResetCycles) set_block_reset(encoder, 1);
      if (since == kResetCycles - 1) {
        // queued here, the read has its setup cycle in the cycle where rst_n rises
        auto read = [&, encoder](uint32_t value) {
          const long edge = cycle_ - reset_cycle - kResetCycles + 1;
          if (value != (encoder ? kEncoderId : kDecoderId)) fail("ID read after the block reset returned a wrong value");
          if (edge <= kClosedEdges || edge > kClosedEdges + 2)
            fail("ID read set up in the first cycle after the block reset completed at edge " + std::to_string(edge) +
                 ", expected " + std::to_string(kClosedEdges + 1) + " or " + std::to_string(kClosedEdges + 2));
          released_read_ = true;
        };
        if (encoder) {
          enc_apb_.read(kId, read);
          queue_reset_values(enc_apb_);
          enc_apb_.program(plan_.enc_banks[1]);
          enc_apb_.write(kCtrl, 1, "ENABLE after the reset");
        } else {
          dec_apb_.read(kId, read);
          queue_reset_values(dec_apb_);
          dec_apb_.program(plan_.dec_banks[1]);
          dec_apb_.write(kCtrl, 1, "ENABLE after the reset");
        }
      }
      if (since >= kResetCycles && since < kResetCycles + kClosedEdges) check_closed(encoder, since - kResetCycles);
      if (since > kResetCycles && !encoder && dec_.s_axis_tvalid && dec_.s_axis_tready && !first_user_after) {
        if (dec_.s_axis_tuser) first_user_after = true;
        else ++extra_after_reset;
      }
    };
    loop();
    before_edge_ = nullptr;
    if (reset_cycle < 0) fail("the block reset was never applied");
    if (!released_read_) fail("the ID read after the block reset did not complete");
    if (!encoder) {
      dec_status_ = kFrameDone | (extra_after_reset ? kExtraChunks : 0);
      printf("decoder took %ld chunk beats of frame 0 after its reset\n", extra_after_reset);
    }
  }

  void set_block_reset(bool encoder, int level) {
    if (encoder) Core::set_block_resets(enc_, level);
    else Core::set_block_resets(dec_, level);
    if (context_) context_->timeInc(1);
    enc_.eval();
    dec_.eval();
  }

  void check_closed(bool encoder, long edge) {
    const int ports[4] = {encoder ? enc_.pready : dec_.pready, encoder ? enc_.s_axis_tready : dec_.s_axis_tready,
                          encoder ? enc_.m_axis_tvalid : dec_.m_axis_tvalid, encoder ? enc_.irq : dec_.irq};
    const char* names[4] = {"pready", "s_axis_tready", "m_axis_tvalid", "irq"};
    for (int i = 0; i < 4; ++i)
      if (ports[i])
        fail(std::string(encoder ? "encoder " : "decoder ") + names[i] + " high before rising edge " +
             std::to_string(edge + 1) + " after the block reset, expected low up to edge 3");
  }

  template <class Apb>
  void queue_reset_values(Apb& apb) {
    apb.expect(kCtrl, 0, ~0u, "CTRL reset value");
    apb.expect(kStatus, 0, ~0u, "STATUS reset value");
    apb.expect(kIrqEnable, 0, ~0u, "IRQ_ENABLE reset value");
    apb.expect(kFrameCount, 0, ~0u, "FRAME_COUNT reset value");
    apb.expect(kSliceErr, 0, ~0u, "SLICE_ERR reset value");
    apb.expect(kCrcErr, 0, ~0u, "CRC_ERR reset value");
    apb.expect(kCfgRefusal, 0, ~0u, "CFG_REFUSAL reset value");
    for (const auto& [address, value] : register_writes(hsr::Config()))
      apb.expect(address, value, ~0u, "reset value of a shadowed register");
  }

  // The encoder loses frame 0 from the reset on. The source goes on with
  // frame 0's beats, which the encoder drops as beats without a frame start.
  void lose_encoder_frame() {
    const size_t sent = enc_taken_;
    const size_t frame1 = last_chunk_beat(0) + 1;
    std::vector<ChunkBeat> expected(enc_expected_.begin(), enc_expected_.begin() + sent);
    expected.insert(expected.end(), enc_expected_.begin() + frame1, enc_expected_.end());
    enc_expected_ = expected;
    chunk_held_ = false;
    std::vector<hsr::PixelBeat> rest;
    for (size_t i = enc_next_; i < plan_.enc_script.size(); ++i) rest.push_back(plan_.enc_script[i]);
    enc_status_ = hsr::repair_input(build_, {plan_.enc_banks[1]}, rest).status | kFrameDone;
    enc_frames_ = 1;
    enc_presenting_ = false;
    if (!plan_.dec_from_encoder) return;

    std::vector<hsr::StreamBeat> script;
    for (const ChunkBeat& beat : enc_expected_) script.push_back(to_stream_beat(beat));
    plan_.dec_script = script;
    const hsr::ReceivedStream received = hsr::receive_stream(build_, plan_.dec_banks, script);
    dec_status_ = received.status | kFrameDone;
    dec_frames_ = 1;
    outputs_.clear();
    for (const hsr::ReceivedFrame& frame : received.frames) {
      ExpectedOutput out = expected_output(frame);
      if (out.full_lines > 0 || out.partial_line) outputs_.push_back(std::move(out));
    }
  }

  // The decoder loses frame 0 from the reset on.
  void lose_decoder_frame() {
    outputs_.erase(outputs_.begin());
    out_frame_ = 0;
    out_line_ = 0;
    out_beat_ = 0;
    out_frame_started_ = false;
    line_.clear();
    pixel_held_ = false;
    dec_frames_ = 1;
  }

  // DIRECTED: SLICE ERROR AND W1C IN ONE CYCLE
  // W1C writes of SLICE_ERROR run back to back, so their access cycles end at
  // every second edge, and each frame start moves them by one cycle. With only
  // SLICE_ERROR enabled, irq is high for one cycle after an event that falls
  // between two writes, and for two cycles after one that meets a write and
  // wins. A write that wins leaves no pulse.
  void slice_error_meet() {
    long events = 0;
    for (const ExpectedOutput& out : outputs_)
      for (uint32_t bits = out.slice_errors; bits != 0; bits &= bits - 1) ++events;
    dec_apb_.write(kIrqEnable, kStatusSliceErrorBit, "IRQ_ENABLE of SLICE_ERROR only");
    dec_apb_free_running_ = true;
    bool writing = true;
    int shifted = 0;
    long high = 0;
    std::vector<long> pulses;
    gate_ = [&]() {
      if (!writing) return;
      if (dec_started_ > shifted) {
        dec_apb_.pause(1);
        shifted = dec_started_;
      }
      while (dec_apb_.queued() < 4) dec_apb_.write(kStatus, kStatusSliceErrorBit, "W1C of SLICE_ERROR");
    };
    before_edge_ = [&]() {
      if (dec_.irq) {
        ++high;
      } else if (high > 0) {
        pulses.push_back(high);
        printf("decoder irq pulse of %ld cycles ending at cycle %ld\n", high, cycle_);
        high = 0;
      }
    };
    loop();
    writing = false;
    run_until_idle();
    for (int i = 0; i < 4; ++i) step();
    before_edge_ = nullptr;
    gate_ = nullptr;
    dec_apb_free_running_ = false;
    if (high > 0) pulses.push_back(high);

    long met = 0;
    for (long length : pulses) {
      met += length == 2;
      if (length != 1 && length != 2)
        fail("decoder irq pulse of " + std::to_string(length) + " cycles with W1C writes of SLICE_ERROR every second "
             "edge, expected 1 (event between writes) or 2 (event met a write and won)");
    }
    printf("slice error events %ld, irq pulses %zu, %ld of them after an event that met a W1C write\n", events,
           pulses.size(), met);
    if (long(pulses.size()) != events)
      fail("decoder irq pulsed " + std::to_string(pulses.size()) + " times for " + std::to_string(events) +
           " slice error events; a W1C write that meets the event must not clear it");
    else if (met == 0)
      fail("cover point missed: no slice error event met the access cycle of a W1C write");
    // SLICE_ERR was left alone, so the closing checks still see every slice's bit
    dec_apb_.write(kIrqEnable, 0, "IRQ_ENABLE off");
    dec_apb_.write(kStatus, 0x3f, "clear STATUS");
    run_until_idle();
    dec_status_ = 0;
  }

  // DIRECTED: DECODER SEQUENCES
  // A sequence names each change of the decoder's irq once the event or write that causes it has
  // happened, and irq must hold its level in every other cycle.
  void irq_change(long cycle, bool level, const std::string& why) {
    if (cycle <= cycle_) fail("irq change scheduled for a cycle that has passed: " + why);
    irq_changes_[cycle] = {level, why};
  }

  void follow_irq() {
    const auto found = irq_changes_.find(cycle_);
    if (found != irq_changes_.end()) {
      irq_level_ = found->second.level;
      irq_why_ = found->second.why;
      irq_changes_.erase(found);
    }
    if (!irq_follow_ || irq_follow_failed_ || bool(dec_.irq) == irq_level_) return;
    irq_follow_failed_ = true;
    fail("decoder irq " + std::to_string(int(dec_.irq)) + " in cycle " + std::to_string(cycle_) + ", expected " +
         std::to_string(int(irq_level_)) + " since: " + irq_why_);
    irq_watch_ = {cycle_, 2, dec_.irq ? 2 : 0};
  }

  // FRAME_DONE raises irq two edges after the frame's last pixel beat, and the write that clears it
  // lowers irq at the edge after its access cycle.
  void frame_done_pulse(size_t frame) {
    const std::string name = "frame " + std::to_string(frame);
    irq_change(cycle_ + 3, true, "FRAME_DONE of " + name + ", second edge after its last pixel beat");
    dec_apb_.write_then(kStatus, kFrameDone, "clear FRAME_DONE of " + name, [this, name] {
      irq_change(cycle_ + 2, false, "FRAME_DONE of " + name + " cleared");
    });
  }

  void decoder_sequence() {
    const std::string name = plan_.directed.substr(std::string("decoder_").size());
    if (plan_.irq_enable != 0) {
      dec_apb_.write(kIrqEnable, plan_.irq_enable, "IRQ_ENABLE of the sequence");
      irq_follow_ = true;
    }
    if (name == "short_frame_behind_output") short_frame_behind_output();
    else if (name == "short_frame_behind_output_sweep") short_frame_behind_output_sweep();
    else if (name == "damaged_chunk_once") damaged_chunk_once();
    else if (name == "enable_clear_start_held") enable_clear_start_held();
    else if (name == "slice_err_meets_crc") slice_err_meets_crc();
    else if (name == "back_to_back" || name == "slow_link") frames_in_a_row();
    else if (name == "short_frame_edges") short_frame_edges();
    else fail("unknown decoder sequence " + name);
    run_until_idle();
    for (int i = 0; i < 4; ++i) step();
    irq_follow_ = false;
    dec_apb_free_running_ = false;
    if (plan_.irq_enable != 0) dec_apb_.write(kIrqEnable, 0, "IRQ_ENABLE off");
    run_until_idle();
  }

  // The hooks hold references to the sequence's own state, so they end with it.
  void run_sequence() {
    loop();
    for (int i = 0; i < 4 && errors_.empty(); ++i) step();
    run_until_idle();
    hold_beat_ = nullptr;
    moved_beat_ = nullptr;
    frame_out_ = nullptr;
    gate_ = nullptr;
  }

  // Frame 1 is abandoned while the whole frame 0 still leaves the output, so only frame 1 may be
  // dropped. Frame 2's start waits until 28 of the 72 beats of frame 0's line 0 have left (large
  // build), and the output takes a beat in one cycle of twenty.
  void short_frame_behind_output() {
    const int line_beats = outputs_[0].model.width / build_.pixels_per_beat;
    const int sent = line_beats * 28 / 72;
    outputs_.erase(outputs_.begin() + plan_.cut_frame);
    long start_cycle = -1;
    bool frame_done = false;
    gate_ = [this] { dec_ready_ = chance(5); };
    hold_beat_ = [this, sent](size_t index) {
      return plan_.dec_script[index].user && dec_started_ == 2 && out_frame_ == 0 && out_line_ == 0 &&
             out_beat_ < sent;
    };
    moved_beat_ = [&, this](size_t index) {
      if (!plan_.dec_script[index].user || dec_started_ != 2) return;
      start_cycle = cycle_;
      printf("frame 2 start moved at cycle %ld with frame 0's output at line %d beat %d\n", cycle_, out_line_,
             out_beat_);
      if (out_frame_ != 0 || out_line_ != 0)
        fail("frame 2's start moved after frame 0's line 0 had left the output; the abort no longer meets it");
    };
    frame_out_ = [&, this](size_t frame) {
      if (frame != 0) return;
      frame_done = true;
      dec_apb_.expect(kStatus, kFrameDone | kShortFrame, kStatusAll,
                      "FRAME_DONE of frame 0 and SHORT_FRAME of frame 1 after frame 0's last pixel beat");
      dec_apb_.expect(kFrameCount, 1, ~0u, "FRAME_COUNT after frame 0");
      dec_apb_.expect(kSliceErr, 0, ~0u, "SLICE_ERR after frame 0");
      dec_apb_.write(kStatus, kFrameDone, "clear FRAME_DONE of frame 0");
    };
    run_sequence();
    if (start_cycle < 0) fail("frame 2's start never moved");
    if (errors_.empty() && !frame_done) fail("frame 0 never completed");
  }

  // Frames 2k of the script are whole and frames 2k + 1 are abandoned by the start of frame 2k + 2,
  // which must move while output frame k, the whole frame before the cut, has not all left. The
  // abandoned frames then never reach the output, so they have no expected output and any beat of
  // theirs fails the pixel checks.
  void short_frame_behind_output_sweep() {
    const std::vector<StreamPlan::AbortCut>& cuts = plan_.abort_cuts;
    const size_t whole = cuts.size() + 1;
    std::vector<ExpectedOutput> kept;
    for (ExpectedOutput& out : outputs_)
      if (out.full_lines == out.config.frame_height) kept.push_back(std::move(out));
    outputs_ = std::move(kept);
    if (outputs_.size() != whole) {
      fail("the model gives " + std::to_string(outputs_.size()) + " whole frames, expected " + std::to_string(whole));
      return;
    }

    // abandoning start at script frame 2k + 2
    auto cut_of = [this](size_t index) -> int {
      if (!plan_.dec_script[index].user || dec_started_ < 2 || dec_started_ % 2 != 0) return -1;
      return dec_started_ / 2 - 1;
    };
    std::vector<long> moved(cuts.size(), -1);
    size_t done = 0;
    gate_ = [this, &cuts] { dec_ready_ = chance(out_frame_ < cuts.size() ? cuts[out_frame_].ready_percent : 60); };
    hold_beat_ = [this, &cuts, cut_of](size_t index) {
      const int k = cut_of(index);
      if (k < 0 || cuts[size_t(k)].hold_line < 0) return false;
      return out_frame_ < size_t(k) || (out_frame_ == size_t(k) && out_line_ < cuts[size_t(k)].hold_line);
    };
    moved_beat_ = [&, this](size_t index) {
      const int k = cut_of(index);
      if (k < 0) return;
      moved[size_t(k)] = cycle_;
      printf("frame %d start moved at cycle %ld, output frame %zu of whole frame %d at line %d beat %d\n",
             dec_started_, cycle_, out_frame_, k, out_line_, out_beat_);
      if (out_frame_ > size_t(k))
        fail("cover point missed: frame " + std::to_string(dec_started_) + "'s start moved after the whole frame " +
             "before the cut had left the output");
    };
    frame_out_ = [&, this](size_t frame) {
      ++done;
      const bool cut_behind = frame + 1 < whole;
      if (cut_behind && moved[frame] < 0)
        fail("output frame " + std::to_string(frame) + " ended before the start that abandons the next frame moved");
      const std::string name = "output frame " + std::to_string(frame);
      dec_apb_.expect(kStatus, kFrameDone | (cut_behind ? kShortFrame : 0), kStatusAll,
                      "FRAME_DONE of " + name + (cut_behind ? " and SHORT_FRAME of the frame behind it" : ""));
      dec_apb_.expect(kFrameCount, uint32_t(frame + 1), ~0u, "FRAME_COUNT after " + name);
      dec_apb_.expect(kSliceErr, 0, ~0u, "SLICE_ERR after " + name);
      if (cut_behind) dec_apb_.write(kStatus, kFrameDone | kShortFrame, "clear FRAME_DONE and SHORT_FRAME");
    };
    run_sequence();
    if (errors_.empty() && done != whole)
      fail(std::to_string(done) + " of " + std::to_string(whole) + " whole frames completed");
    dec_status_ &= ~kShortFrame;
  }

  // Beats 1 and 7 of chunk 0 disagree with B(L). Beat 7 waits 300 cycles after beat 6, in which
  // SLICE_ERR and STATUS are written with ones, and must set nothing.
  void damaged_chunk_once() {
    long first_cycle = -1, sixth_cycle = -1;
    bool cleared = false;
    hold_beat_ = [&, this](size_t index) { return index == 7 && (sixth_cycle < 0 || cycle_ < sixth_cycle + 300); };
    moved_beat_ = [&, this](size_t index) {
      if (index == 1) {
        first_cycle = cycle_;
        irq_change(cycle_ + 3, true, "SLICE_ERROR, second edge after beat 1, the chunk's first disagreeing beat");
        dec_apb_.expect(kSliceErr, 1, ~0u, "SLICE_ERR after beat 1");
        dec_apb_.expect(kStatus, kStatusSliceErrorBit, kStatusAll, "STATUS after beat 1");
      } else if (index == 6) {
        sixth_cycle = cycle_;
        dec_apb_.write(kSliceErr, ~0u, "ones to SLICE_ERR");
        dec_apb_.write_then(kStatus, ~0u, "ones to STATUS", [&, this] {
          irq_change(cycle_ + 2, false, "STATUS written with ones");
          cleared = true;
        });
        dec_apb_.expect(kSliceErr, 0, ~0u, "SLICE_ERR cleared before beat 7");
        dec_apb_.expect(kStatus, 0, kStatusAll, "STATUS cleared before beat 7");
      } else if (index == 7) {
        printf("beat 7 moved at cycle %ld, %ld cycles after beat 6\n", cycle_, cycle_ - sixth_cycle);
        if (!cleared) fail("beat 7 moved before the writes that clear SLICE_ERR and STATUS");
        dec_apb_.pause(4);
        dec_apb_.expect(kSliceErr, 0, ~0u, "SLICE_ERR after beat 7, the damaged chunk's second disagreeing beat");
        dec_apb_.expect(kStatus, 0, kStatusAll, "STATUS after beat 7, the damaged chunk's second disagreeing beat");
      }
    };
    frame_out_ = [this](size_t) { irq_change(cycle_ + 3, true, "FRAME_DONE, second edge after the last pixel beat"); };
    run_sequence();
    if (first_cycle < 0 || sixth_cycle < 0) fail("beats 1 and 6 of chunk 0 did not both move");
    dec_slice_err_ = 0;
    dec_status_ &= ~kStatusSliceErrorBit;
  }

  // CTRL = 0 has its setup cycle right after the frame-start beat moved, while the beat waits in the
  // skid register for its bank, and CTRL = 1 follows 30 cycles later.
  void enable_clear_start_held() {
    long clear_cycle = -1, set_cycle = -1;  // access cycles of the two writes
    bool ready = false, reported = false;
    gate_ = [&, this] {
      ready = dec_.s_axis_tready;
      if (clear_cycle >= 0 && set_cycle < 0 && ready && !reported) {
        reported = true;
        fail("s_axis_tready high in cycle " + std::to_string(cycle_) + " while ENABLE is clear");
      }
    };
    moved_beat_ = [&, this](size_t index) {
      if (index != 0) {
        if (set_cycle < 0) fail("beat " + std::to_string(index) + " moved while ENABLE was clear");
        return;
      }
      dec_apb_.write_then(kCtrl, 0, "clear ENABLE while the frame-start beat is held", [&, this] {
        clear_cycle = cycle_;
        printf("CTRL = 0 in access cycle %ld, s_axis_tready %d\n", cycle_, int(ready));
        if (ready) fail("cover point missed: the frame-start beat had left the skid register when ENABLE cleared");
      });
      dec_apb_.pause(28);
      dec_apb_.write_then(kCtrl, 1, "set ENABLE", [&, this] { set_cycle = cycle_; });
    };
    frame_out_ = [this](size_t) { irq_change(cycle_ + 3, true, "FRAME_DONE, second edge after the last pixel beat"); };
    run_sequence();
    if (clear_cycle < 0 || set_cycle != clear_cycle + 30)
      fail("ENABLE writes in access cycles " + std::to_string(clear_cycle) + " and " + std::to_string(set_cycle) +
           ", expected 30 cycles apart");
  }

  // The W1C write of SLICE_ERR[0] has its setup cycle right after chunk 0's last beat moved at edge
  // t, so its access cycle ends at edge t + 2, where the CRC failure sets the bit.
  void slice_err_meets_crc() {
    size_t last = 0;
    while (!plan_.dec_script[last].last) ++last;
    long write_cycle = -1;
    moved_beat_ = [&, this, last](size_t index) {
      if (index != last) return;
      const long t = cycle_;
      if (!dec_apb_.idle()) fail("the decoder's APB port was busy at the chunk's last beat");
      dec_apb_.write_then(kSliceErr, 1, "W1C of SLICE_ERR[0] whose access cycle ends at edge t + 2", [&, this, t] {
        write_cycle = cycle_;
        printf("chunk 0's last beat moved at the end of cycle %ld, W1C of SLICE_ERR[0] in access cycle %ld\n", t,
               cycle_);
        if (cycle_ != t + 2) fail("the W1C write's access cycle ended at edge t + " + std::to_string(cycle_ - t));
      });
      irq_change(t + 4, true, "CRC_ERROR set at edge t + 2, t the edge of the chunk's last beat");
      dec_apb_.expect(kSliceErr, 1, ~0u, "SLICE_ERR[0] after its W1C write met the CRC failure, the event wins");
      dec_apb_.expect(kCrcErr, 1, ~0u, "CRC_ERR[0] after the CRC failure");
      dec_apb_.expect(kStatus, kStatusSliceErrorBit | kCrcError, kStatusAll, "STATUS after the CRC failure");
    };
    run_sequence();
    if (write_cycle < 0) fail("the chunk's last beat or the W1C write never came");
  }

  // Frame starts follow at once. With a paced link the frame starts do not wait for the APB port,
  // whose FRAME_DONE clears would otherwise delay them. A paced link may be slower than START_BITS
  // assumes, and then a line may leave with gaps, so UNDERRUN is expected exactly when m_axis_tvalid
  // fell inside a line while tready was high.
  void frames_in_a_row() {
    long gaps = 0;
    gate_ = [&, this] {
      if (out_frame_started_ && out_beat_ > 0 && dec_ready_ && !dec_.m_axis_tvalid) ++gaps;
    };
    moved_beat_ = [this](size_t index) {
      if (index == 0 && plan_.link_bits > 0) dec_apb_free_running_ = true;
    };
    frame_out_ = [this](size_t frame) { frame_done_pulse(frame); };
    run_sequence();
    dec_status_ &= ~kFrameDone;
    printf("decoder output gaps inside lines: %ld cycles\n", gaps);
    if (gaps > 0 && plan_.link_bits == 0) fail("decoder output gaps inside lines with chunks a beat a cycle");
    if (gaps > 0) dec_status_ |= kUnderrun;
  }

  // DIRECTED: INTERRUPT EDGES OF A FRAME START
  // A beat that moves at edge t is seen in cycle t, a bit set at edge t raises irq at edge t + 1,
  // and irq reads high from cycle t + 2 on. A whole frame sets FRAME_DONE at the next edge after
  // its last chunk beat, and a frame ended early at the later of these edges.
  static constexpr long kDoneAfterLast = 2;   // after the last beat of its last chunk
  static constexpr long kDoneAfterStart = 4;  // after the frame-start beat that ends it

  static std::string close_name(int lead, long beats) {
    if (lead == kCloseWhole) return "whole";
    if (lead == kCloseAtOnce) return "cut after " + std::to_string(beats) + " beats";
    if (lead == kCloseStalled) return "cut behind a stalled input";
    return "ended after line 0, frame start planned " + std::to_string(lead) + " edges after the last chunk beat";
  }

  void encoder_done_edges() {
    const int frames = int(plan_.close_leads.size());
    std::vector<size_t> final_beat(frames);
    std::vector<long> last(frames, -1), closed(frames, -1), beats(frames, 0);  // edges, input beats
    for (int f = 0; f < frames; ++f) final_beat[f] = last_chunk_beat(f);
    int started = -1;
    for (const hsr::PixelBeat& beat : plan_.enc_script) {
      started += beat.user ? 1 : 0;
      ++beats[size_t(started)];
    }
    auto lead = [&](int f) { return plan_.close_leads[size_t(f)]; };
    int waiting = 0, cleared = 0;
    bool high = false, reported = false;
    long rise = -1, fall = -1;  // cycles in which irq is to read high and low
    std::vector<std::string> misses;
    enc_apb_.write(kIrqEnable, kFrameDone, "IRQ_ENABLE of FRAME_DONE only");

    // edges of each frame's last chunk beat and of the frame start after it
    auto update = [&] {
      for (int f = 0; f < frames; ++f)
        if (last[f] < 0 && enc_taken_ > final_beat[f]) last[f] = cycle_ - 1;
      if (enc_started_ >= 2 && closed[enc_started_ - 2] < 0) closed[enc_started_ - 2] = cycle_ - 1;
    };

    auto predicted = [&]() -> long {
      if (waiting >= frames || last[waiting] < 0) return -1;
      if (lead(waiting) == kCloseWhole) return last[waiting] + 1;
      if (closed[waiting] < 0) return -1;
      return std::max(last[waiting] + kDoneAfterLast, closed[waiting] + kDoneAfterStart);
    };

    hold_encoder_start_ = [&] {
      update();
      const int k = enc_started_;
      if (k == 0) return false;
      const int mode = lead(k - 1);
      if (cleared < (mode == kCloseWhole ? k : k - 1) || high || fall >= 0) return true;
      const bool last_next = enc_taken_ == final_beat[k - 1] && enc_.m_axis_tvalid;
      if (mode == kCloseWhole || mode == kCloseAtOnce) return false;
      if (mode < 0) return !last_next;
      if (mode == 0) return !(last_next && enc_ready_ && !hold_enc_output_);
      return last[k - 1] < 0 || cycle_ < last[k - 1] + mode;
    };

    gate_ = [&] {
      update();
      hold_enc_output_ = false;
      for (int f = 0; f < frames; ++f)
        if (lead(f) < 0 && enc_taken_ == final_beat[f])
          hold_enc_output_ = closed[f] < 0 || cycle_ < closed[f] - lead(f);
      const long edge = predicted();
      if (!high && rise < 0 && edge >= 0) rise = edge + 2;
    };

    before_edge_ = [&] {
      const bool level = enc_.irq;
      if (!high && level) {
        if (waiting >= frames) {
          fail("encoder irq rose in cycle " + std::to_string(cycle_) + " after every frame's FRAME_DONE");
          high = true;
          return;
        }
        const int f = waiting;
        const long edge = cycle_ - 1;
        printf("enc_done_edge frame %d (%s): last chunk beat at edge %ld, frame start after it at edge %ld, "
               "irq rose at edge %ld, %ld edges after the last chunk beat, %ld after the frame start\n",
               f, close_name(lead(f), beats[f]).c_str(), last[f], closed[f], edge, edge - last[f],
               closed[f] < 0 ? 0 : edge - closed[f]);
        if (rise != cycle_)
          misses.push_back("frame " + std::to_string(f) + " (" + close_name(lead(f), beats[f]) + ") rose at edge " +
                           std::to_string(edge) + ", expected " +
                           (rise < 0 ? "no rise yet" : "edge " + std::to_string(rise - 1)));
        high = true;
        rise = -1;
        ++waiting;
        enc_apb_.write_then(kStatus, kFrameDone, "clear FRAME_DONE of frame " + std::to_string(f),
                            [&] { fall = cycle_ + 2; });
        return;
      }
      if (high && fall >= 0 && cycle_ >= fall) {
        if (level && !reported)
          fail("encoder irq high in cycle " + std::to_string(cycle_) + " after FRAME_DONE was cleared");
        reported = reported || level;
        high = false;
        fall = -1;
        ++cleared;
        return;
      }
      if (high && !level && !reported) {
        reported = true;
        fail("encoder irq fell in cycle " + std::to_string(cycle_) + " before FRAME_DONE was cleared");
      }
    };

    loop();
    for (int i = 0; i < 64 && (waiting < frames || high); ++i) step();
    enc_apb_.write(kIrqEnable, 0, "IRQ_ENABLE off");
    run_until_idle();
    hold_encoder_start_ = nullptr;
    gate_ = nullptr;
    before_edge_ = nullptr;
    hold_enc_output_ = false;
    enc_status_ &= ~kFrameDone;

    for (int f = 0; f < frames; ++f) {
      const int mode = lead(f);
      if (mode == kCloseWhole || mode == kCloseAtOnce || last[f] < 0 || closed[f] < 0) continue;
      const long distance = closed[f] - last[f];
      if (distance != mode)
        fail("cover point missed: frame " + std::to_string(f) + " ended " + std::to_string(distance) +
             " edges after its last chunk beat, planned " + std::to_string(mode));
    }
    if (waiting < frames)
      fail("encoder irq rose for " + std::to_string(waiting) + " of " + std::to_string(frames) + " frames");
    if (!misses.empty()) {
      std::string text = "FRAME_DONE irq off its edge:";
      for (const std::string& miss : misses) text += " " + miss + ";";
      fail(text);
    }
  }

  // SHORT_FRAME is set at the next edge after the frame-start beat moves, or at the second when the
  // beat before it moved at the edge before. The frame ahead of the stalled one is whole and holds
  // the output until the input stalls, which finds the beat that then waits in the skid buffer.
  // The stalled frame is cut there before its first beat is offered and holds the output again,
  // so that its frame-start beat moves while the beats ahead of it wait for room. Those enter only
  // once the output moves, and the bit must follow them.
  void short_frame_edges() {
    const int frames = int(plan_.close_leads.size());
    auto lead = [&](int f) { return plan_.close_leads[size_t(f)]; };
    auto first_beat = [&](int f) {
      int starts = 0;
      for (size_t i = 0; i < plan_.dec_script.size(); ++i)
        if (plan_.dec_script[i].user && starts++ == f) return i;
      return plan_.dec_script.size();
    };
    const int stalled = int(std::find(plan_.close_leads.begin(), plan_.close_leads.end(), kCloseStalled) -
                            plan_.close_leads.begin());
    if (stalled < 1 || stalled + 1 >= frames || size_t(stalled) >= outputs_.size()) {
      fail("the sequence has no whole frame before and after the stalled one");
      return;
    }
    outputs_[size_t(stalled)].open_end = true;
    std::vector<long> closed(frames, -1), before(frames, -1), rose(frames, -1);
    int waiting = 0, held = -1;  // frame whose start holds the output until the input stalls
    long stalled_cycles = 0, release = -1, stall_beats = -1;
    bool high = false, cut = false;

    // The beat ahead of the frame start that cuts a frame waits until the frame's whole lines have
    // left the output, and the start after a whole frame until all of it has.
    hold_beat_ = [&](size_t index) {
      const int k = dec_started_;
      if (k == stalled && !cut && plan_.dec_script[index].user) {
        if (stall_beats < 1 || size_t(stall_beats) >= first_beat(stalled + 1) - index) {
          fail("cover point missed: the whole frame stalled the input after " + std::to_string(stall_beats) +
               " beats, outside the stalled frame");
          stall_beats = long(first_beat(stalled + 1) - index) - 1;
        }
        plan_.dec_script.erase(plan_.dec_script.begin() + long(index) + stall_beats,
                               plan_.dec_script.begin() + long(first_beat(stalled + 1)));
        cut = true;
        printf("frame %d cut after %ld beats, so that its frame-start beat waits in the skid buffer\n", stalled,
               stall_beats);
      }
      if (index + 1 < plan_.dec_script.size() && plan_.dec_script[index + 1].user && k >= 1 &&
          lead(k - 1) < kCloseWhole) {
        const int f = k - 1;
        if (!(out_frame_ > size_t(f) ||
              (out_frame_ == size_t(f) && out_line_ >= outputs_[size_t(f)].full_lines && out_beat_ == 0)))
          return true;
      }
      if (!plan_.dec_script[index].user || k == 0) return false;
      if (lead(k - 1) == kCloseWhole && out_frame_ < size_t(k)) return true;
      while (waiting < k - 1 && lead(waiting) == kCloseWhole) ++waiting;
      if (waiting < k - 1 || high || irq_level_ || !irq_changes_.empty()) return true;
      const int mode = lead(k - 1) < kCloseWhole ? lead(k - 1) : 0;
      return cycle_ < dec_last_beat_ + 1 + mode;
    };

    moved_beat_ = [&](size_t index) {
      const int k = dec_started_;
      if (!plan_.dec_script[index].user) return;
      if (k == stalled - 1 || k == stalled) {
        held = k;
        stalled_cycles = 0;
      }
      if (k == 0 || lead(k - 1) == kCloseWhole) return;
      const int f = k - 1;
      closed[f] = cycle_;
      before[f] = dec_last_beat_;
      if (f == stalled) return;
      const std::string name = "SHORT_FRAME of frame " + std::to_string(f);
      if (dec_last_beat_ == cycle_ - 1)
        irq_change(cycle_ + 4, true, name + ", second edge after its frame-start beat, right behind the beat before");
      else
        irq_change(cycle_ + 3, true, name + ", next edge after its frame-start beat");
    };

    gate_ = [&] {
      if (held >= 0) {
        stalled_cycles = dec_.s_axis_tvalid && !dec_.s_axis_tready ? stalled_cycles + 1 : 0;
        if (stalled_cycles >= 32) {
          const size_t start = first_beat(held);
          printf("decoder output released at edge %ld, input stalled for 32 cycles at beat %zu of frame %d\n", cycle_,
                 dec_next_ - start, held);
          if (held == stalled - 1) stall_beats = long(dec_next_ - start) - 1;
          else if (!plan_.dec_script[dec_next_ - 1].user)
            fail("cover point missed: the input stalled with a beat other than the frame start in the skid buffer");
          release = cycle_;
          held = -1;
        }
      }
      hold_dec_output_ = held >= 0;
    };

    before_edge_ = [&] {
      if (!dec_.irq) {
        high = false;
        return;
      }
      if (high) return;
      high = true;
      while (waiting < frames && lead(waiting) == kCloseWhole) ++waiting;
      if (waiting >= frames || closed[waiting] < 0) return;  // judged by the irq follow
      const int f = waiting++;
      rose[f] = cycle_ - 1;
      const std::string how = f == stalled ? "stalled input" : std::to_string(lead(f)) + " idle cycles ahead";
      printf("short_frame_edge frame %d (%s): beat before the frame start at edge %ld, frame start at edge "
             "%ld, irq rose at edge %ld, %ld edges after the frame start\n",
             f, how.c_str(), before[f], closed[f], rose[f], rose[f] - closed[f]);
      if (f == stalled) {
        printf("short_frame_edge frame %d: irq rose %ld edges after the output was released\n", f,
               rose[f] - release);
        if (rose[f] <= release)
          fail("SHORT_FRAME behind beats that wait for room raised irq at edge " + std::to_string(rose[f]) +
               ", before the output that makes room was released at edge " + std::to_string(release));
        irq_level_ = true;
        irq_why_ = "SHORT_FRAME behind beats that wait for room";
      }
      dec_apb_.write_then(kStatus, kShortFrame, "clear SHORT_FRAME of frame " + std::to_string(f), [this, f] {
        irq_change(cycle_ + 2, false, "SHORT_FRAME of frame " + std::to_string(f) + " cleared");
      });
    };

    run_sequence();
    for (int i = 0; i < 64 && irq_level_; ++i) step();
    before_edge_ = nullptr;
    hold_dec_output_ = false;
    dec_status_ &= ~kShortFrame;
    while (waiting < frames && lead(waiting) == kCloseWhole) ++waiting;
    if (waiting < frames)
      fail("decoder irq rose for the short frames before frame " + std::to_string(waiting) + " only");
  }

  struct IrqChange {
    bool level = false;
    std::string why;
  };
  std::map<long, IrqChange> irq_changes_;
  bool irq_follow_ = false, irq_level_ = false, irq_follow_failed_ = false;
  std::string irq_why_ = "low from reset";
  std::function<bool(size_t)> hold_beat_;   // holds the decoder input beat of this index
  std::function<void(size_t)> moved_beat_;  // after the decoder input beat of this index moved
  std::function<void(size_t)> frame_out_;   // after the last pixel beat of a whole frame
  std::function<bool()> hold_encoder_start_;  // holds the encoder's frame-start beat
  bool link_started_ = false;
  long link_credit_ = 0;  // link bits brought and not yet taken

  bool dec_apb_free_running_ = false;  // frame starts do not wait for the decoder's APB queue

  std::vector<IrqCheck> irq_checks_;
  std::map<long, int> irq_history_;
  std::function<void()> gate_;
  bool released_read_ = false;

  StreamPlan plan_;
  long first_error_cycle_ = -1, last_progress_ = 0;
  long event_beat_cycle_ = -1;  // cycle at which the plan's event beat moved
  bool early_irq_reported_ = false;

  // expectations
  std::vector<ChunkBeat> enc_expected_;
  uint32_t enc_status_ = 0, enc_refusal_ = 0, dec_status_ = 0, dec_refusal_ = 0, dec_slice_err_ = 0, dec_crc_err_ = 0;
  int enc_frames_ = 0, dec_frames_ = 0;
  std::vector<ExpectedOutput> outputs_;
  long dec_starts_ = 0;
  std::map<int, BoundaryCheck> boundary_checks_;  // by decoder frame, checked before the next frame start

  // stimulus state
  size_t enc_next_ = 0, dec_next_ = 0, enc_taken_ = 0;
  int enc_started_ = 0, dec_started_ = 0, enc_configured_ = 0, dec_configured_ = 0;
  int enc_starts_taken_ = 0, dec_starts_taken_ = 0;  // frame starts followed by another beat
  bool enc_start_pending_ = false, dec_start_pending_ = false;
  bool enc_presenting_ = false, dec_presenting_ = false;
  bool enc_ready_ = true, dec_ready_ = true, enc_offer_ = true, dec_offer_ = true;
  bool hold_enc_output_ = false, hold_dec_output_ = false;  // directed tests hold the outputs' tready low
  bool enc_output_fire_ = false, dec_output_fire_ = false;
  long dec_last_beat_ = -1000000;
  std::deque<ChunkBeat> pipe_;
  std::function<void()> before_edge_;

  // output state
  size_t out_frame_ = 0;
  int out_line_ = 0, out_beat_ = 0;
  bool out_frame_started_ = false;
  std::vector<uint64_t> line_;
  long pixel_errors_ = 0;
};

}  // namespace tb
