#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "cases.h"
#include "hsr_model.h"
#include "registers.h"
#include "signals.h"

namespace tb {

// APB4 PORT WITH STROBES AND PAUSES
template <class Top>
class ApbPort {
 public:
  struct Operation {
    enum Kind { kWrite, kRead, kPause } kind = kRead;
    uint32_t address = 0, data = 0, mask = 0xffffffff;
    uint8_t strobe = 0xf;
    bool check = false, expect_error = false;
    long cycles = 0;
    std::string what;
    std::function<void(uint32_t)> done;
  };

  ApbPort(Top& top, const std::string& name, std::function<void(const std::string&)> error)
      : top_(top), name_(name), error_(std::move(error)) {}

  void write(uint32_t address, uint32_t data, const std::string& what = "", uint8_t strobe = 0xf,
             bool expect_error = false) {
    Operation op;
    op.kind = Operation::kWrite;
    op.address = address;
    op.data = data;
    op.strobe = strobe;
    op.expect_error = expect_error;
    op.what = what;
    queue_.push_back(op);
  }

  // done runs at the edge that ends the write's access cycle
  void write_then(uint32_t address, uint32_t data, const std::string& what, std::function<void()> done) {
    write(address, data, what);
    queue_.back().done = [done](uint32_t) { done(); };
  }

  void expect(uint32_t address, uint32_t data, uint32_t mask, const std::string& what) {
    Operation op;
    op.address = address;
    op.data = data;
    op.mask = mask;
    op.check = true;
    op.what = what;
    queue_.push_back(op);
  }

  void expect_error(uint32_t address, const std::string& what) {
    Operation op;
    op.address = address;
    op.check = true;
    op.expect_error = true;
    op.what = what;
    queue_.push_back(op);
  }

  void read(uint32_t address, std::function<void(uint32_t)> done) {
    Operation op;
    op.address = address;
    op.done = std::move(done);
    queue_.push_back(op);
  }

  void pause(long cycles) {
    Operation op;
    op.kind = Operation::kPause;
    op.cycles = cycles;
    queue_.push_back(op);
  }

  void program(const hsr::Config& config) {
    for (const auto& [address, value] : register_writes(config)) write(address, value);
  }

  void read_back(const hsr::Config& config) {
    for (const auto& [address, value] : register_writes(config))
      expect(address, value, 0xffffffff, "staging copy");
  }

  bool idle() const { return queue_.empty() && phase_ == 0; }
  size_t queued() const { return queue_.size(); }
  bool in_setup() const { return phase_ == 1; }   // after drive()
  bool in_access() const { return phase_ == 2; }  // after drive()
  bool reading() const { return phase_ == 2 && !queue_.empty() && queue_.front().kind == Operation::kRead; }

  void drive() {
    while (phase_ == 0 && !queue_.empty() && queue_.front().kind == Operation::kPause &&
           queue_.front().cycles <= 0)
      queue_.pop_front();
    if (phase_ == 0 && !queue_.empty() && queue_.front().kind != Operation::kPause) phase_ = 1;
    top_.psel = phase_ != 0;
    top_.penable = phase_ == 2;
    top_.pprot = 0;
    if (phase_ != 0) {
      const Operation& op = queue_.front();
      top_.pwrite = op.kind == Operation::kWrite;
      top_.paddr = op.address;
      top_.pwdata = op.kind == Operation::kWrite ? op.data : 0;
      top_.pstrb = op.kind == Operation::kWrite ? op.strobe : 0;
    } else {
      top_.pwrite = 0;
      top_.paddr = 0;
      top_.pwdata = 0;
      top_.pstrb = 0;
    }
  }

  // prdata must be zero outside the access cycle of a read.
  void check_idle_data(bool on) { check_idle_data_ = on; }

  // Called with the inputs settled, before the rising edge.
  void sample() {
    completes_ = phase_ == 2 && top_.pready;
    const bool read_access = phase_ == 2 && queue_.front().kind == Operation::kRead;
    if (check_idle_data_ && !read_access && top_.prdata != 0 && !idle_data_reported_) {
      idle_data_reported_ = true;
      error_(name_ + " prdata nonzero outside the access cycle of a read");
    }
    if (!completes_) return;
    const Operation& op = queue_.front();
    if (bool(top_.pslverr) != op.expect_error) error_(message(op, "pslverr " + std::to_string(int(top_.pslverr))));
    if (op.kind == Operation::kRead && op.check && (uint32_t(top_.prdata) & op.mask) != (op.data & op.mask)) {
      char text[96];
      snprintf(text, sizeof text, "read 0x%08x, expected 0x%08x (mask 0x%08x)", uint32_t(top_.prdata), op.data,
               op.mask);
      error_(message(op, text));
    }
    read_data_ = uint32_t(top_.prdata);
  }

  void commit() {
    if (phase_ == 0 && !queue_.empty() && queue_.front().kind == Operation::kPause) {
      --queue_.front().cycles;
      return;
    }
    if (completes_) {
      Operation op = queue_.front();
      queue_.pop_front();
      phase_ = 0;
      wait_cycles_ = 0;
      if (op.done) op.done(read_data_);
    } else if (phase_ == 1) {
      phase_ = 2;
    } else if (phase_ == 2 && ++wait_cycles_ > 64) {
      error_(message(queue_.front(), "no pready within 64 cycles"));
      wait_cycles_ = 0;
    }
  }

 private:
  std::string message(const Operation& op, const std::string& text) const {
    char where[64];
    snprintf(where, sizeof where, "%s APB %s 0x%03x", name_.c_str(),
             op.kind == Operation::kWrite ? "write" : "read", op.address);
    return std::string(where) + (op.what.empty() ? "" : " (" + op.what + ")") + ": " + text;
  }

  Top& top_;
  std::string name_;
  std::function<void(const std::string&)> error_;
  std::deque<Operation> queue_;
  int phase_ = 0;  // 0 idle, 1 setup, 2 access
  bool completes_ = false, check_idle_data_ = false, idle_data_reported_ = false;
  uint32_t read_data_ = 0;
  int wait_cycles_ = 0;
};

// LINK CLOCK
#ifdef HSR_ENC_LINK_CLK
inline constexpr bool kEncoderLinkClock = true;
#else
inline constexpr bool kEncoderLinkClock = false;
#endif
#ifdef HSR_DEC_LINK_CLK
inline constexpr bool kDecoderLinkClock = true;
#else
inline constexpr bool kDecoderLinkClock = false;
#endif
inline constexpr bool kTwoClocks = kEncoderLinkClock || kDecoderLinkClock;

// Times are in units of the time base, with clk at kCorePeriod.
struct ClockPlan {
  static constexpr long kCorePeriod = 10000;
  long link_period = kCorePeriod;  // mean period of link_clk
  long phase = 0;                  // first link_clk edge after the first clk edge
  long wander = 0;                 // amplitude of the slow phase drift
  long wander_edges = 4096;        // link_clk edges from the middle of the drift to a peak

  double ratio() const { return double(kCorePeriod) / double(link_period); }
};

// Rising edges of the next event, either clock or both at once.
struct Edges {
  bool core = true, link = true;
};

// PORTS, CLOCK AND ERRORS OF BOTH TOP-LEVEL BENCHES
template <class Enc, class Dec>
class BenchCore {
 public:
  const std::vector<std::string>& errors() const { return errors_; }
  const std::string& first_data_error() const { return first_data_error_; }
  void stop_at_first_error() { error_limit_ = 1; }

 protected:
  static constexpr int kMaxErrors = 8;
  static constexpr int kBeatPixels = 36;

  BenchCore(Enc& enc, Dec& dec, const hsr::Build& build, const TestCase& test, VerilatedContext* context,
            uint32_t random_seed)
      : enc_(enc), dec_(dec), build_(build), test_(test), context_(context), random_(random_seed),
        enc_apb_(enc, "encoder", [this](const std::string& text) { fail(text); }),
        dec_apb_(dec, "decoder", [this](const std::string& text) { fail(text); }) {}

  // CLOCK AND RESET
  void idle_inputs() {
    enc_.s_axis_tvalid = 0;
    enc_.s_axis_tuser = 0;
    enc_.s_axis_tlast = 0;
    enc_.m_axis_tready = 0;
    dec_.s_axis_tvalid = 0;
    dec_.s_axis_tuser = 0;
    dec_.s_axis_tlast = 0;
    dec_.s_axis_tkeep = 0;
    dec_.m_axis_tready = 0;
    enc_apb_.drive();
    dec_apb_.drive();
  }

  // With link_clk locked to clk both rise together, as the one clock of a top without link_clk.
  void set_clock(int level) {
    if (context_) context_->timeInc(5);
    enc_.clk = level;
    dec_.clk = level;
    set_link_clock(level);
    enc_.eval();
    dec_.eval();
  }

  void set_link_clock(int level) {
    if constexpr (kEncoderLinkClock) enc_.link_clk = level;
    if constexpr (kDecoderLinkClock) dec_.link_clk = level;
  }

  // VERSION of a block, release 2.0 where the top has link_clk
  template <class Top>
  static constexpr uint32_t version(const Top&) {
    return (std::is_same_v<Top, Enc> ? kEncoderLinkClock : kDecoderLinkClock) ? kLinkClockVersion : kVersionValue;
  }

  // rst_n of one block, with its link_rst_n, as the reset of releases 1.1 and 1.2
  template <class Top>
  void set_block_resets(Top& top, int level) {
    top.rst_n = level;
    if constexpr (std::is_same_v<Top, Enc> ? kEncoderLinkClock : kDecoderLinkClock) top.link_rst_n = level;
  }

  void set_link_reset(int level) {
    if constexpr (kEncoderLinkClock) enc_.link_rst_n = level;
    if constexpr (kDecoderLinkClock) dec_.link_rst_n = level;
  }

  void tick() {
    if (!free_clocks_) {
      set_clock(0);
      set_clock(1);
      ++cycle_;
      ++link_cycle_;
      return;
    }
    for (Edges edges; ; ) {
      edges = next_edges();
      fall(edges);
      rise(edges);
      count(edges);
      if (edges.core) return;
    }
  }

  // TWO CLOCKS
  // Starts the free-running clocks from the present time. Both are low.
  void free_clocks(const ClockPlan& plan) {
    clocks_ = plan;
    free_clocks_ = true;
    core_rise_ = now_ + ClockPlan::kCorePeriod;
    core_fall_ = 0;
    link_fall_ = 0;
    link_origin_ = core_rise_ + plan.phase;
    link_rise_ = link_origin_;
    link_edges_ = 0;
    printf("link_clk at %.6f of clk (period %ld, clk %ld), phase %ld, drift %ld over %ld edges\n", plan.ratio(),
           plan.link_period, ClockPlan::kCorePeriod, plan.phase, plan.wander, plan.wander_edges);
  }

  bool free_clocks() const { return free_clocks_; }

  Edges next_edges() const {
    if (!free_clocks_) return Edges();
    Edges edges;
    edges.core = core_rise_ <= link_rise_;
    edges.link = link_rise_ <= core_rise_;
    return edges;
  }

  // Falls due before the edges, then the inputs settle.
  void fall(const Edges& edges) {
    if (!free_clocks_) {
      set_clock(0);
      return;
    }
    const uint64_t edge = std::min(core_rise_, link_rise_);
    for (;;) {
      const bool core = core_fall_ != 0 && core_fall_ < edge && (link_fall_ == 0 || core_fall_ <= link_fall_);
      const bool link = !core && link_fall_ != 0 && link_fall_ < edge;
      if (!core && !link) break;
      move_to(core ? core_fall_ : link_fall_);
      if (core) {
        enc_.clk = 0;
        dec_.clk = 0;
        core_fall_ = 0;
      } else {
        set_link_clock(0);
        link_fall_ = 0;
      }
      enc_.eval();
      dec_.eval();
    }
    enc_.eval();
    dec_.eval();
  }

  void rise(const Edges& edges) {
    if (!free_clocks_) {
      set_clock(1);
      return;
    }
    const uint64_t edge = std::min(core_rise_, link_rise_);
    // a clock still high from its last edge falls with the other's rise
    if (edges.core && core_fall_) {
      enc_.clk = 0;
      dec_.clk = 0;
      core_fall_ = 0;
    }
    if (edges.link && link_fall_) {
      set_link_clock(0);
      link_fall_ = 0;
    }
    move_to(edge);
    if (edges.core) {
      enc_.clk = 1;
      dec_.clk = 1;
      core_fall_ = edge + ClockPlan::kCorePeriod / 2;
      core_rise_ = edge + ClockPlan::kCorePeriod;
    }
    if (edges.link) {
      set_link_clock(1);
      ++link_edges_;
      const uint64_t next = link_edge_time(link_edges_);
      link_fall_ = edge + (next - edge) / 2;
      link_rise_ = next;
    }
    enc_.eval();
    dec_.eval();
  }

  void count(const Edges& edges) {
    if (edges.core) ++cycle_;
    if (edges.link) ++link_cycle_;
  }

  // The phase drifts by a triangle wave of the link edge count, so the mean ratio stays exact.
  uint64_t link_edge_time(long edge) const {
    long drift = 0;
    if (clocks_.wander > 0) {
      const long span = clocks_.wander_edges;
      const long place = edge % (4 * span);
      const long wave = place < span ? place : place < 3 * span ? 2 * span - place : place - 4 * span;
      drift = clocks_.wander * wave / span;
    }
    return first_link_edge() + uint64_t(edge) * clocks_.link_period + drift;
  }

  uint64_t first_link_edge() const { return link_origin_; }

  void move_to(uint64_t time) {
    if (time > now_ && context_) context_->timeInc(time - now_);
    now_ = std::max(now_, time);
  }

  // Both rst_n are evaluated high and then low before the first clock edge.
  // time_step moves the simulation time between the two evaluations. The first
  // stays at time zero, because a hierarchical block of a model creates its own
  // model at the first evaluation, and Verilator refuses that at a later time.
  void lower_resets(int time_step) {
    idle_inputs();
    enc_.clk = 0;
    dec_.clk = 0;
    set_link_clock(0);
    for (int level : {1, 0}) {
      enc_.rst_n = level;
      dec_.rst_n = level;
      set_link_reset(level);
      if (context_ && time_step > 0 && level == 0) context_->timeInc(time_step);
      enc_.eval();
      dec_.eval();
    }
  }

  // A slow link_clk gets its own eight edges.
  void release_resets() {
    enc_.rst_n = 1;
    dec_.rst_n = 1;
    set_link_reset(1);
    const long link_start = link_cycle_;
    for (int i = 0; i < 8 || link_cycle_ - link_start < 8; ++i) tick();
  }

  // Assertion failures in the RTL count as errors and do not stop the run, so
  // that the test still reports its result. Only the first is reported, and
  // the run goes on to show whether the data is still right.
  bool simulator_error() {
    if (!context_ || context_->errorCount() == simulator_errors_) return false;
    if (!simulator_error_reported_)
      fail("assertion or $error in the RTL at cycle " + std::to_string(cycle_) + " (simulator message above)");
    simulator_errors_ = context_->errorCount();
    simulator_error_reported_ = true;
    return true;
  }

  bool chance(int percent) { return int(random_() % 100) < percent; }

  // OUTPUT PORTS
  ChunkBeat chunk_output() const {
    ChunkBeat beat;
    read_words(enc_.m_axis_tdata, beat.data);
    beat.keep = uint32_t(enc_.m_axis_tkeep);
    beat.last = enc_.m_axis_tlast;
    beat.user = enc_.m_axis_tuser;
    return beat;
  }

  // Output payloads must hold while stalled.
  void check_stable() {
    check_stable_chunks();
    check_stable_pixels();
  }

  void check_stable_chunks() {
    const ChunkBeat chunk = chunk_output();
    if (chunk_held_ && !(enc_.m_axis_tvalid && chunk == held_chunk_))
      fail("encoder m_axis dropped or changed a stalled beat at cycle " + std::to_string(cycle_));
    chunk_held_ = enc_.m_axis_tvalid && !enc_.m_axis_tready;
    held_chunk_ = chunk;
  }

  void check_stable_pixels() {
    std::vector<uint64_t> pixels(build_.pixels_per_beat);
    for (int i = 0; i < build_.pixels_per_beat; ++i) pixels[i] = get_bits(dec_.m_axis_tdata, kBeatPixels * i, kBeatPixels);
    const int flags = (dec_.m_axis_tuser ? 1 : 0) | (dec_.m_axis_tlast ? 2 : 0);
    if (pixel_held_ && !(dec_.m_axis_tvalid && pixels == held_pixels_ && flags == held_flags_))
      fail("decoder m_axis dropped or changed a stalled beat at cycle " + std::to_string(cycle_));
    pixel_held_ = dec_.m_axis_tvalid && !dec_.m_axis_tready;
    held_pixels_ = pixels;
    held_flags_ = flags;
  }

  // ERRORS
  void data_error(const std::string& text) {
    if (first_data_error_.empty()) first_data_error_ = text;
    fail(text);
  }

  void fail(const std::string& text) {
    if (int(errors_.size()) < kMaxErrors) printf("ERROR cycle %ld: %s\n", cycle_, text.c_str());
    errors_.push_back(text);
  }

  // Steps until both APB queues are empty, at most limit cycles.
  template <class Step>
  void drain_apb(int limit, Step step) {
    for (int i = 0; i < limit && !(enc_apb_.idle() && dec_apb_.idle()); ++i) step();
    if (!(enc_apb_.idle() && dec_apb_.idle())) fail("APB accesses did not finish");
  }

  Enc& enc_;
  Dec& dec_;
  hsr::Build build_;
  TestCase test_;
  VerilatedContext* context_;
  int simulator_errors_ = 0;
  bool simulator_error_reported_ = false;
  std::mt19937 random_;
  ApbPort<Enc> enc_apb_;
  ApbPort<Dec> dec_apb_;
  std::vector<std::string> errors_;
  int error_limit_ = kMaxErrors;  // errors after which the main loop ends
  std::string first_data_error_;
  long cycle_ = 0;
  long link_cycle_ = 0;  // edges of link_clk, or of clk while the clocks are locked

  ClockPlan clocks_;
  bool free_clocks_ = false;
  uint64_t now_ = 0, core_rise_ = 0, core_fall_ = 0, link_rise_ = 0, link_fall_ = 0, link_origin_ = 0;
  long link_edges_ = 0;

  bool chunk_held_ = false, pixel_held_ = false;
  ChunkBeat held_chunk_;
  std::vector<uint64_t> held_pixels_;
  int held_flags_ = 0;
};

}  // namespace tb
