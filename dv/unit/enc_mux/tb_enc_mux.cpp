#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_enc_mux.h"
#include "verilated.h"

namespace {

constexpr int kSubstreams = 3;
constexpr int kWordBits = 48;
constexpr int kElemBits = 80;
constexpr int kCoderLatency = 3;  // substream coder pipeline between the core and the FIFOs

// Lmax per substream for the formats of the bitstream note.
constexpr int kFormats[][kSubstreams] = {
    {54, 54, 54}, {63, 61, 61}, {73, 71, 71}, {63, 56, 56}, {73, 66, 66},
};

struct Group {
  std::array<int, kSubstreams> len{};
  std::array<std::vector<uint8_t>, kSubstreams> bits;
  bool line_first = false;
  bool line_last = false;
  bool row_first = false;
  bool frame_first = false;
  int parity = 0;
};

struct Line {
  std::vector<Group> groups;
  std::vector<uint64_t> words;  // expected mux words in request order
  bool row_first = false;
  bool frame_first = false;
  int parity = 0;
};

// REFERENCE REQUEST MODEL
// Before each group, for s = 0, 1, 2 in that order, a word of substream s is
// requested while its fill is below Lmax_s, and the fill grows by 48. After the
// group the fill shrinks by the element length. A word is the next 48 bits of
// the substream, zero past its end.
std::vector<uint64_t> RequestWords(const std::vector<Group>& groups, const int* lmax) {
  std::array<std::vector<uint8_t>, kSubstreams> stream;
  for (const Group& g : groups) {
    for (int s = 0; s < kSubstreams; s++) {
      stream[s].insert(stream[s].end(), g.bits[s].begin(), g.bits[s].end());
    }
  }
  std::vector<uint64_t> words;
  std::array<int, kSubstreams> fill{};
  std::array<size_t, kSubstreams> next{};
  for (const Group& g : groups) {
    for (int s = 0; s < kSubstreams; s++) {
      while (fill[s] < lmax[s]) {
        uint64_t word = 0;
        for (int bit = 0; bit < kWordBits; bit++) {
          size_t index = next[s] + bit;
          int value = index < stream[s].size() ? stream[s][index] : 0;
          word = (word << 1) | static_cast<uint64_t>(value);
        }
        words.push_back(word);
        next[s] += kWordBits;
        fill[s] += kWordBits;
      }
    }
    for (int s = 0; s < kSubstreams; s++) fill[s] -= g.len[s];
  }
  return words;
}

// STIMULUS
class Stimulus {
 public:
  Stimulus(uint32_t seed, const int* bank0, const int* bank1) : rng_(seed) {
    std::memcpy(lmax_[0], bank0, sizeof(lmax_[0]));
    std::memcpy(lmax_[1], bank1, sizeof(lmax_[1]));
  }

  int Uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  Line MakeLine() {
    Line line;
    if (lines_left_in_frame_ == 0) {
      lines_left_in_frame_ = Uniform(1, 4);
      row_height_ = Uniform(1, 3);
      row_line_ = 0;
      parity_ = frame_count_ & 1;
      frame_count_++;
      line.frame_first = true;
    }
    line.parity = parity_;
    line.row_first = row_line_ == 0;
    row_line_ = (row_line_ + 1) % row_height_;
    lines_left_in_frame_--;

    // A line of one group would start and end its chunk in the same cycle, which the rate buffer
    // does not take. The product's lines hold at least 96 groups.
    int pick = Uniform(0, 19);
    int groups = pick == 0 ? Uniform(2, 5) : pick < 4 ? 64 : Uniform(64, 427);
    int style = Uniform(0, 9);
    const int* lmax = lmax_[line.parity];
    for (int n = 0; n < groups; n++) {
      Group g;
      for (int s = 0; s < kSubstreams; s++) {
        int len;
        if (style == 0) {
          len = lmax[s];
        } else if (style == 1) {
          len = 1;
        } else if (style == 2) {
          len = (n % 7 == 0) ? lmax[s] : Uniform(1, 3);
        } else {
          int kind = Uniform(0, 9);
          len = kind < 4 ? Uniform(1, 8) : kind < 7 ? Uniform(9, 30) : kind < 9 ? Uniform(31, lmax[s]) : lmax[s];
        }
        g.len[s] = len;
        for (int bit = 0; bit < len; bit++) g.bits[s].push_back(static_cast<uint8_t>(Uniform(0, 1)));
      }
      g.line_first = n == 0;
      g.line_last = n == groups - 1;
      g.row_first = line.row_first;
      g.frame_first = line.frame_first && n == 0;
      g.parity = line.parity;
      line.groups.push_back(std::move(g));
    }
    line.words = RequestWords(line.groups, lmax);
    return line;
  }

 private:
  std::mt19937 rng_;
  int lmax_[2][kSubstreams];
  int lines_left_in_frame_ = 0;
  int row_height_ = 1;
  int row_line_ = 0;
  int parity_ = 0;
  int frame_count_ = 0;
};

void SetElement(VlWide<3>& port, const std::vector<uint8_t>& bits) {
  port[0] = port[1] = port[2] = 0;
  for (size_t i = 0; i < bits.size(); i++) {
    if (!bits[i]) continue;
    int position = kElemBits - 1 - static_cast<int>(i);
    port[position / 32] |= 1u << (position % 32);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->commandArgs(argc, argv);

  int line_total = 300;
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+lines=", 7) == 0) line_total = std::atoi(argv[i] + 7);
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = static_cast<uint32_t>(std::strtoul(argv[i] + 6, nullptr, 10));
  }

  std::mt19937 format_rng(seed);
  const int* bank0 = kFormats[format_rng() % 5];
  const int* bank1 = kFormats[format_rng() % 5];
  Stimulus stimulus(seed * 7919u + 1u, bank0, bank1);

  auto top = std::make_unique<Vtb_enc_mux>(context.get());
  top->bank0_lmax0 = bank0[0];
  top->bank0_lmax1 = bank0[1];
  top->bank0_lmax2 = bank0[2];
  top->bank1_lmax0 = bank1[0];
  top->bank1_lmax1 = bank1[1];
  top->bank1_lmax2 = bank1[2];
  top->elem_valid = 0;
  top->word_ready = 1;
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  top->rst_n = 0;  // a falling edge, so the asynchronous reset acts before the first clock
  top->eval();
  for (int i = 0; i < 4; i++) {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }
  top->rst_n = 1;
  top->eval();

  std::deque<Line> expected;
  size_t send_size = 0;
  size_t send_index = 0;
  int lines_made = 0;
  int lines_checked = 0;
  int errors = 0;
  std::array<const Group*, kCoderLatency + 1> pipe{};
  std::deque<Line> in_flight;  // lines whose groups are being sent, kept for their group storage
  int gap = 0;
  int ready_mode = 0;
  int ready_hold = 0;
  long cycles_since_backpressure = 0;
  long pace_stalls = 0;
  long stall_cycles = 0;
  long words_seen = 0;
  bool collecting = false;
  std::vector<uint64_t> got;
  bool got_row_first = false;
  bool got_frame_first = false;
  int got_parity = 0;
  long idle_cycles = 0;
  const long kIdleLimit = 200000;

  for (long cycle = 0; errors == 0; cycle++) {
    // CORE SIDE: one group per three cycles at most, frozen by the stall
    bool stall = top->core_stall;
    if (stall) stall_cycles++;
    if (stall && cycles_since_backpressure > 3000) pace_stalls++;
    const Group* taken = nullptr;
    if (gap > 0) gap--;
    if (!stall && gap == 0) {
      if (send_index == send_size && lines_made < line_total) {
        in_flight.push_back(stimulus.MakeLine());
        expected.push_back(in_flight.back());
        send_size = in_flight.back().groups.size();
        send_index = 0;
        lines_made++;
        if (in_flight.size() > 8) in_flight.pop_front();
      }
      if (send_index < send_size) {
        taken = &in_flight.back().groups[send_index++];
        int pick = stimulus.Uniform(0, 99);
        gap = 3 + (pick < 80 ? 0 : pick < 97 ? stimulus.Uniform(1, 6) : stimulus.Uniform(20, 400));
      }
    }
    for (int stage = kCoderLatency; stage > 0; stage--) pipe[stage] = pipe[stage - 1];
    pipe[0] = taken;
    const Group* element = pipe[kCoderLatency];
    top->elem_valid = element != nullptr;
    if (element) {
      SetElement(top->elem_bits0, element->bits[0]);
      SetElement(top->elem_bits1, element->bits[1]);
      SetElement(top->elem_bits2, element->bits[2]);
      top->elem_len0 = element->len[0];
      top->elem_len1 = element->len[1];
      top->elem_len2 = element->len[2];
      top->elem_line_first = element->line_first;
      top->elem_line_last = element->line_last;
      top->elem_row_first = element->row_first;
      top->elem_frame_first = element->frame_first;
      top->elem_parity = element->parity;
    }

    // RATE BUFFER SIDE: ready with random backpressure
    if (ready_hold == 0) {
      ready_mode = stimulus.Uniform(0, 9);
      ready_hold = stimulus.Uniform(50, 4000);
    }
    ready_hold--;
    bool ready = ready_mode < 5 ? true : ready_mode < 8 ? stimulus.Uniform(0, 3) != 0 : stimulus.Uniform(0, 9) == 0;
    top->word_ready = ready;
    cycles_since_backpressure = ready ? cycles_since_backpressure + 1 : 0;
    top->eval();

    // WORDS OUT
    if (top->chunk_start) {
      if (collecting) {
        std::printf("cycle %ld: chunk start inside a chunk\n", cycle);
        errors++;
      }
      collecting = true;
      got.clear();
      got_row_first = top->chunk_row_first;
      got_frame_first = top->chunk_frame_first;
      got_parity = top->chunk_parity;
    }
    int count = top->word_count;
    if (count > 0 && !collecting) {
      std::printf("cycle %ld: words outside a chunk\n", cycle);
      errors++;
    }
    const uint64_t words_out[] = {top->word_data0, top->word_data1, top->word_data2,
                                  top->word_data3, top->word_data4, top->word_data5};
    for (int word = 0; word < count && word < 6; word++) got.push_back(words_out[word]);
    words_seen += count;
    idle_cycles = (count > 0 || top->chunk_end) ? 0 : idle_cycles + 1;
    if (top->chunk_end) {
      if (!collecting || expected.empty()) {
        std::printf("cycle %ld: chunk end without a chunk\n", cycle);
        errors++;
      } else {
        const Line& want = expected.front();
        if (got != want.words) {
          size_t first = 0;
          while (first < got.size() && first < want.words.size() && got[first] == want.words[first]) first++;
          std::printf("line %d: %zu words, expected %zu, first difference at word %zu\n", lines_checked,
                      got.size(), want.words.size(), first);
          errors++;
        }
        if (got_row_first != want.row_first || got_frame_first != want.frame_first || got_parity != want.parity) {
          std::printf("line %d: chunk markers differ\n", lines_checked);
          errors++;
        }
        expected.pop_front();
        lines_checked++;
      }
      collecting = false;
    }

    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();

    if (context->gotFinish()) {
      std::printf("simulation stopped at cycle %ld\n", cycle);
      errors++;
    }
    if (lines_checked == line_total) break;
    if (idle_cycles > kIdleLimit) {
      std::printf("timeout: %d of %d lines checked\n", lines_checked, line_total);
      errors++;
    }
  }

  top->final();
  std::printf("seed %u, formats %d/%d/%d and %d/%d/%d: %d lines, %ld words, %ld stall cycles, %ld stalls without backpressure\n",
              seed, bank0[0], bank0[1], bank0[2], bank1[0], bank1[1], bank1[2], lines_checked, words_seen,
              stall_cycles, pace_stalls);
  if (pace_stalls != 0) {
    std::printf("FAIL: the model fell behind the coders with the rate buffer ready\n");
    errors++;
  }
  std::printf("%s\n", errors == 0 ? "PASS" : "FAIL");
  return errors == 0 ? 0 : 1;
}
