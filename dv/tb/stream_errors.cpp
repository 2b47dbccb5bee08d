#include "stream_errors.h"

#include <algorithm>
#include <map>
#include <random>
#include <stdexcept>

#include "case_helpers.h"
#include "crc_cases.h"
#include "hole_cases.h"
#include "images.h"
#include "registers.h"

namespace tb {

namespace {

// CHUNK SCRIPTS
// Index of the first beat of every chunk in a frame's beats.
std::vector<size_t> chunk_starts(const std::vector<hsr::Chunk>& chunks) {
  std::vector<size_t> starts;
  size_t at = 0;
  for (const hsr::Chunk& chunk : chunks) {
    starts.push_back(at);
    at += size_t(hsr::chunk_beats(chunk.bits));
  }
  return starts;
}

// A bit flip in a field of the first slice row of one slice, chosen so that
// the model finds the slice error it is meant to cause (any error when reason
// is empty, none asked for when require is false, and no error allowed when
// reason is "none").
struct Flip {
  int chunk = -1;
  std::vector<uint32_t> bits;
  std::string found;
};

// A BP offset field is overwritten with a value from 9 to 15, all other fields take single flips.
std::vector<std::vector<uint32_t>> changes_of(const hsr::FieldBits& field, const hsr::Chunk& chunk, int kind,
                                              uint32_t seed) {
  std::vector<std::vector<uint32_t>> changes;
  if (kind != hsr::kFieldBpOffset) {
    for (uint32_t bit : field.bits) changes.push_back({bit});
    return changes;
  }
  const int value = 9 + int(seed % 7);
  std::vector<uint32_t> change;
  for (size_t i = 0; i < field.bits.size(); ++i)
    if (chunk_bit(chunk, field.bits[i]) != (value >> (field.bits.size() - 1 - i) & 1)) change.push_back(field.bits[i]);
  changes.push_back(change);
  return changes;
}

Flip find_flip(const hsr::Config& config, const std::vector<hsr::Chunk>& chunks, int kind, int first_slice,
               uint32_t seed, bool require, const std::string& reason, bool same_group) {
  const hsr::DecodeResult traced = hsr::decode(config, chunks, true);
  std::vector<const hsr::FieldBits*> fields;
  for (int offset = 0; offset < config.slices && fields.empty(); ++offset)
    for (const hsr::FieldBits& field : traced.fields)
      if (field.kind == kind && field.slice == (first_slice + offset) % config.slices &&
          field.line < config.slice_height && !field.bits.empty())
        fields.push_back(&field);
  if (fields.empty()) throw std::runtime_error("no field of the wanted kind in the first slice row");
  const int slice = fields.front()->slice;
  std::mt19937 random(seed);
  std::shuffle(fields.begin(), fields.end(), random);
  int tries = 0;
  for (const hsr::FieldBits* field : fields) {
    const int index = field->line * config.slices + field->slice;
    for (const std::vector<uint32_t>& change : changes_of(*field, chunks[index], kind, seed)) {
      if (++tries > 2000) break;
      std::vector<hsr::Chunk> damaged = chunks;
      for (uint32_t bit : change) flip(damaged[index], bit);
      const hsr::DecodeResult result = hsr::decode(config, damaged);
      const hsr::SliceFault* fault = nullptr;
      for (const hsr::SliceFault& candidate : result.faults)
        if (candidate.slice == slice && candidate.line < config.slice_height) fault = &candidate;
      if (require && reason == "none") {
        if (fault) continue;
      } else if (require) {
        if (!fault || (!reason.empty() && fault->reason != reason) ||
            (same_group && (fault->line != field->line || fault->group != field->group)))
          continue;
      }
      Flip chosen;
      chosen.chunk = index;
      chosen.bits = change;
      char text[200];
      snprintf(text, sizeof text, "%zu bit(s) from bit %u of the chunk of line %d slice %d (group %d field)",
               change.size(), change.empty() ? 0u : change[0], field->line, field->slice, field->group);
      chosen.found = text;
      if (fault) chosen.found += ", model: " + fault->reason + " at line " + std::to_string(fault->line) + " group " +
                                 std::to_string(fault->group);
      else chosen.found += ", model: no slice error";
      return chosen;
    }
  }
  throw std::runtime_error("no bit flip of this field gives the wanted slice error");
}

// A flip in the first slice row, or in the given slice and row.
Flip random_flip(const hsr::Config& config, const std::vector<hsr::Chunk>& chunks, uint32_t seed, int only_slice = -1,
                 int row = 0) {
  std::mt19937 random(seed);
  for (int tries = 0; tries < 600; ++tries) {
    const int line = row * config.slice_height + int(random() % uint32_t(config.slice_height));
    const int slice = only_slice >= 0 ? only_slice : int(random() % uint32_t(config.slices));
    const int index = line * config.slices + slice;
    const uint32_t bit = random() % chunks[index].bits;
    std::vector<hsr::Chunk> damaged = chunks;
    flip(damaged[index], bit);
    const hsr::DecodeResult result = hsr::decode(config, damaged);
    for (const hsr::SliceFault& fault : result.faults)
      if (fault.slice == slice && fault.line / config.slice_height == row) {
        Flip chosen;
        chosen.chunk = index;
        chosen.bits = {bit};
        chosen.found = "bit " + std::to_string(bit) + " of the chunk of line " + std::to_string(line) + " slice " +
                       std::to_string(slice) + ", model: " + fault.reason + " at line " + std::to_string(fault.line) +
                       " group " + std::to_string(fault.group);
        return chosen;
      }
  }
  throw std::runtime_error("no random bit flip gave a slice error");
}

// A flip in the chunk of one line and slice whose first slice error, as the model finds it, is in
// that line at group min_group or later.
Flip line_flip(const hsr::Config& config, const std::vector<hsr::Chunk>& chunks, uint32_t seed, int slice, int line,
               int min_group) {
  std::mt19937 random(seed);
  const int index = line * config.slices + slice;
  for (int tries = 0; tries < 2000; ++tries) {
    const uint32_t bit = random() % chunks[index].bits;
    std::vector<hsr::Chunk> damaged = chunks;
    flip(damaged[index], bit);
    const hsr::DecodeResult result = hsr::decode(config, damaged);
    for (const hsr::SliceFault& fault : result.faults)
      if (fault.slice == slice && fault.line == line && fault.group >= min_group && !fault.lenient) {
        Flip chosen;
        chosen.chunk = index;
        chosen.bits = {bit};
        chosen.found = "bit " + std::to_string(bit) + " of the chunk of line " + std::to_string(line) + " slice " +
                       std::to_string(slice) + ", model: " + fault.reason + " at group " + std::to_string(fault.group);
        return chosen;
      }
  }
  throw std::runtime_error("no bit flip in line " + std::to_string(line) + " gave a slice error from group " +
                           std::to_string(min_group));
}

void drop_tlast(std::vector<hsr::StreamBeat>& beats, size_t first, int count) { beats[first + count - 1].last = false; }

void extra_lane(std::vector<hsr::StreamBeat>& beats, size_t first, int count) {
  hsr::StreamBeat& beat = beats[first + count - 1];
  if (beat.keep == 0xffffffffu) throw std::runtime_error("the last beat is full");
  beat.keep = beat.keep << 1 | 1;
}

// SCENARIOS
constexpr int kMeetErrorFrames = 8;

struct Scenario {
  const TestCase& test;
  const hsr::Build& build;
  StreamPlan plan;

  const hsr::Config& config() const { return test.configs[0]; }
  long gap() const { return frame_gap(config(), build); }

  // The decoder's frame 0 is damaged by edit, frame 1 is clean.
  template <class Edit>
  void decoder_frames(Edit edit) {
    const hsr::Config& c = config();
    std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
    std::vector<hsr::StreamBeat> beats;
    edit(chunks, beats);
    append(plan.dec_script, beats);
    append(plan.dec_script, hsr::stream_beats(chunks_of(test, c, 1)));
    plan.dec_banks = {c, c};
  }

  void field_flip(int kind, const std::string& reason, bool require, bool same_group) {
    const hsr::Config& c = config();
    decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
      const int slice = int(test.seed % uint32_t(c.slices));
      const Flip chosen = find_flip(c, chunks, kind, slice, test.seed, require, reason, same_group);
      for (uint32_t bit : chosen.bits) flip(chunks[chosen.chunk], bit);
      plan.description = "flip " + chosen.found;
      beats = hsr::stream_beats(chunks);
    });
  }

  // At the left edge, every offset from 3 x group + 2 up reads rec(0) for each pixel of the group,
  // so those offsets predict alike. The encoder takes the smallest of them, so the BP offset
  // fields of groups 0 to 2 are rewritten in turn to the others, which gives the decoder every
  // offset where it reaches past x = 0, and the model must decode the same pixels as before.
  void bp_left_edge_offsets() {
    const hsr::Config& c = config();
    decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
      const hsr::DecodeResult clean = hsr::decode(c, chunks, true);
      constexpr int kOffsets = 9;
      std::vector<long> reached(kOffsets + 1, 0);
      long rewritten = 0;
      int turn[3] = {0, 0, 0};  // per group, so that each group starts from its smallest alike offset
      for (const hsr::FieldBits& field : clean.fields) {
        if (field.kind != hsr::kFieldBpOffset || field.group > 2) continue;
        hsr::Chunk& chunk = chunks[field.line * c.slices + field.slice];
        int offset = 1;
        for (size_t i = 0; i < field.bits.size(); ++i)
          offset += chunk_bit(chunk, field.bits[i]) << (field.bits.size() - 1 - i);
        const int alike = 3 * field.group + 2;
        if (offset >= alike) {
          const int wanted = alike + turn[field.group]++ % (kOffsets + 1 - alike);
          for (size_t i = 0; i < field.bits.size(); ++i)
            if (chunk_bit(chunk, field.bits[i]) != ((wanted - 1) >> (field.bits.size() - 1 - i) & 1))
              flip(chunk, field.bits[i]);
          rewritten += wanted != offset;
          offset = wanted;
        }
        if (offset > 3 * field.group) ++reached[offset];
      }
      const hsr::DecodeResult result = hsr::decode(c, chunks);
      if (!result.faults.empty()) throw std::runtime_error("a rewritten BP offset gave a slice error in the model");
      if (result.decoded.pix != clean.decoded.pix)
        throw std::runtime_error("a rewritten BP offset changed the model's decoded pixels");
      // Offset 1 has no alike offset, so only the rewritten ones are required here.
      plan.description = std::to_string(rewritten) + " BP offsets rewritten, BP groups at the left edge per offset:";
      for (int offset = 1; offset <= kOffsets; ++offset) plan.description += " " + std::to_string(reached[offset]);
      for (int offset = 2; offset <= kOffsets; ++offset)
        if (reached[offset] == 0)
          throw std::runtime_error("cover point missed: no BP group at the left edge with offset " +
                                   std::to_string(offset) + " (" + plan.description + ")");
      beats = hsr::stream_beats(chunks);
    });
  }

  // Beat edits go on one chunk of frame 0 in line 0, so that the slice's next
  // line, where the error shows, is in the same slice row. With row_end they go
  // on the last line of the first slice row, which is not the frame's last. The
  // _last_line scenarios put them in the frame's last line. Both are flagged
  // without fill.
  template <class Edit>
  void beat_edit(const std::string& what, Edit edit, int line = 0) {
    const hsr::Config& c = config();
    decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
      beats = hsr::stream_beats(chunks);
      const int slice = int(test.seed % uint32_t(c.slices));
      if (row_end && c.slice_height == c.frame_height) throw std::runtime_error("the frame has one slice row");
      const int index = (row_end ? c.slice_height - 1 : line) * c.slices + slice;
      const size_t first = chunk_starts(chunks)[index];
      const std::vector<hsr::StreamBeat> clean = beats;
      edit(beats, first, hsr::chunk_beats(chunks[index].bits));
      plan.description = what + " on the chunk of line " + std::to_string(index / c.slices) + " slice " +
                         std::to_string(slice);
      // The event comes from the first beat whose tlast or tkeep disagrees with B(L), which is
      // the chunk's first beat for an early tlast.
      if ((index / c.slices + 1) % c.slice_height == 0) {
        size_t beat = first;
        while (beats[beat].last == clean[beat].last && beats[beat].keep == clean[beat].keep) ++beat;
        plan.event_beat = long(beat);
        plan.event_slice = slice;
      }
    });
  }

  // COMBINED ERRORS
  // A damaged chunk in line 0 of one slice, and frame 0 abandoned by the next frame start at the
  // end of line 0, before the slice's next line fails, or inside the chunk of that line.
  void damaged_then_abort(bool mid_chunk) {
    const hsr::Config& c = config();
    decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
      const int slice = int(test.seed % uint32_t(c.slices));
      beats = hsr::stream_beats(chunks);
      const std::vector<size_t> starts = chunk_starts(chunks);
      const int damaged = slice, next = c.slices + slice;
      if (mid_chunk) {
        extra_lane(beats, starts[damaged], hsr::chunk_beats(chunks[damaged].bits));
        if (hsr::chunk_beats(chunks[next].bits) < 2) throw std::runtime_error("the next line's chunk has one beat");
        beats.resize(starts[next] + 1);
        plan.description = "one byte lane too many on the chunk of line 0 slice " + std::to_string(slice) +
                           ", frame 0 ends after the first beat of the slice's chunk in line 1";
      } else {
        drop_tlast(beats, starts[damaged], hsr::chunk_beats(chunks[damaged].bits));
        beats.resize(starts[c.slices]);
        plan.description = "no tlast on the chunk of line 0 slice " + std::to_string(slice) +
                           ", frame 0 ends after line 0";
      }
    });
    plan.frame_gap = gap();
  }

  // A chunk with a syntax error that also has a wrong tlast, or a damaged chunk followed by a
  // syntax error later in the slice's next line. place: 0 both on line 0, 1 damage on line 0 and
  // the syntax error on line 1 from group 1 on, 2 both on the slice row's last line.
  void damaged_with_syntax(int place) {
    const hsr::Config& c = config();
    decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
      const int slice = int(test.seed % uint32_t(c.slices));
      const int damaged_line = place == 2 ? c.slice_height - 1 : 0;
      const int flip_line = place == 1 ? 1 : damaged_line;
      const Flip chosen = line_flip(c, chunks, test.seed, slice, flip_line, place == 1 ? 1 : 0);
      for (uint32_t bit : chosen.bits) flip(chunks[chosen.chunk], bit);
      const int index = damaged_line * c.slices + slice;
      beats = hsr::stream_beats(chunks);
      drop_tlast(beats, chunk_starts(chunks)[index], hsr::chunk_beats(chunks[index].bits));
      plan.description = "flip " + chosen.found + ", and no tlast on the chunk of line " +
                         std::to_string(damaged_line) + " slice " + std::to_string(slice);
    });
  }

  // Each abandoned frame follows a whole one of its own geometry and is cut a few beats in, inside
  // a line or a beat before a line's end. The cuts stay within the first two lines so that the
  // next start can move while the whole frame still leaves the output.
  enum class CutPlace { kFewBeats, kMidLine, kLineEnd };

  struct SweepStep {
    int slices, height, ready_percent;
    CutPlace place;
    int line;
    int hold_line;  // -1 no hold, -2 the frame's middle line, -3 its last line
  };

  void abort_sweep() {
    const std::vector<SweepStep> steps = {
        {1, 8, 5, CutPlace::kFewBeats, 0, -1},   {2, 8, 20, CutPlace::kMidLine, 0, -1},
        {1, 12, 60, CutPlace::kLineEnd, 1, -1},  {1, 16, 5, CutPlace::kLineEnd, 1, -3},
        {2, 16, 20, CutPlace::kMidLine, 1, -3},  {2, 12, 60, CutPlace::kFewBeats, 0, -2},
        {1, 10, 60, CutPlace::kMidLine, 0, -3},  {2, 10, 20, CutPlace::kLineEnd, 1, -1},
        {2, 14, 20, CutPlace::kMidLine, 1, -2},
    };
    int frame = 0;
    std::string places;
    for (const SweepStep& step : steps) {
      hsr::Config c = config();
      c.slices = step.slices;
      c.slice_height = c.frame_height = step.height;
      append(plan.dec_script, hsr::stream_beats(chunks_of(test, c, frame++)));

      const std::vector<hsr::Chunk> chunks = chunks_of(test, c, frame++);
      auto beats_before = [&](int chunk) {
        size_t sum = 0;
        for (int i = 0; i < chunk; ++i) sum += size_t(hsr::chunk_beats(chunks[size_t(i)].bits));
        return sum;
      };
      const int first = step.line * c.slices;
      const size_t first_beats = size_t(hsr::chunk_beats(chunks[size_t(first)].bits));
      size_t kept = 3;
      if (step.place == CutPlace::kMidLine)
        kept = c.slices > 1 ? beats_before(first + 1) + 4 : beats_before(first) + first_beats / 2;
      else if (step.place == CutPlace::kLineEnd)
        kept = beats_before(first + c.slices) - 1;
      std::vector<hsr::StreamBeat> cut = hsr::stream_beats(chunks);
      if (kept >= cut.size()) throw std::runtime_error("the cut lies past the frame's end");
      cut.resize(kept);
      append(plan.dec_script, cut);

      plan.dec_banks.push_back(c);
      plan.dec_banks.push_back(c);
      const int hold = step.hold_line == -2 ? step.height / 2 : step.hold_line == -3 ? step.height - 1 : -1;
      plan.abort_cuts.push_back({step.ready_percent, hold});
      places += (places.empty() ? "" : ", ") + std::to_string(kept);
    }
    hsr::Config last = plan.dec_banks.back();
    append(plan.dec_script, hsr::stream_beats(chunks_of(test, last, frame)));
    plan.dec_banks.push_back(last);
    plan.irq_enable = 0;
    plan.description = "nine whole frames of 8 to 16 lines, each followed by a frame cut after " + places +
                       " beats, and a last whole frame; m_axis_tready at 5, 20 or 60 percent";
  }

  // DIRECTED DECODER SEQUENCES
  // The stream bench runs these with the decoder's irq followed in every cycle.
  void decoder_sequence(const std::string& name) {
    const hsr::Config& c = config();
    plan.directed = "decoder_" + name;
    plan.irq_enable = 0x7f;
    if (name == "short_frame_behind_output") {
      // B ends one beat into its fourth chunk and C's start follows while A still leaves the output
      const std::vector<hsr::Chunk> cut = chunks_of(test, c, 1);
      if (cut.size() < 4) throw std::runtime_error("the frame has fewer than four chunks");
      std::vector<hsr::StreamBeat> beats = hsr::stream_beats({cut[0], cut[1], cut[2], cut[3]});
      beats.resize(beats.size() - size_t(hsr::chunk_beats(cut[3].bits)) + 1);
      append(plan.dec_script, hsr::stream_beats(chunks_of(test, c, 0)));
      append(plan.dec_script, beats);
      append(plan.dec_script, hsr::stream_beats(chunks_of(test, c, 2)));
      plan.dec_banks = {c, c, c};
      plan.cut_frame = 1;
      plan.irq_enable = 0;
      plan.description = "frame 0 whole, frame 1 ends after three chunks and one beat, frame 2 starts while frame "
                         "0's line 0 leaves the output, m_axis_tready high in one cycle of twenty";
    } else if (name == "short_frame_behind_output_sweep") {
      abort_sweep();
    } else if (name == "damaged_chunk_once") {
      std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
      if (hsr::chunk_beats(chunks[0].bits) < 9) throw std::runtime_error("chunk 0 has fewer than nine beats");
      plan.dec_script = hsr::stream_beats(chunks);
      for (size_t beat : {1, 7}) plan.dec_script[beat].keep = 0x0000ffffu;
      plan.dec_banks = {c};
      plan.description = "beats 1 and 7 of chunk 0 with tkeep 0x0000ffff, beat 7 offered 300 cycles after beat 6, "
                         "SLICE_ERR and STATUS written with ones between them";
    } else if (name == "enable_clear_start_held") {
      plan.dec_script = hsr::stream_beats(chunks_of(test, c, 0));
      plan.dec_banks = {c};
      plan.description = "CTRL = 0 while the frame-start beat waits for its bank, CTRL = 1 30 cycles later";
    } else if (name == "slice_err_meets_crc") {
      std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
      const hsr::DecodeResult traced = hsr::decode(c, chunks, true);
      uint32_t end = chunks[0].bits - hsr::kCrcBits;
      for (const hsr::FieldBits& field : traced.fields)
        if (field.kind == hsr::kFieldPadding && field.line == 0 && field.slice == 0 && !field.bits.empty())
          end = std::min(end, field.bits.front());
      std::mt19937 random(test.seed);
      int tries = 0;
      for (;;) {
        if (++tries > 2000) throw std::runtime_error("no flip in chunk 0 that only the CRC finds");
        const uint32_t bit = random() % end;
        std::vector<hsr::Chunk> damaged = chunks;
        flip(damaged[0], bit);
        const hsr::DecodeResult result = hsr::decode(c, damaged);
        if (result.crc_failures.size() != 1 || result.faults.empty()) continue;
        if (std::any_of(result.faults.begin(), result.faults.end(),
                        [](const hsr::SliceFault& fault) { return fault.reason != "CRC mismatch"; }))
          continue;
        chunks = damaged;
        plan.description = "bit " + std::to_string(bit) + " of chunk 0 flipped, which only the CRC finds, and a "
                           "W1C write of SLICE_ERR[0] whose access cycle ends at the edge of the CRC failure";
        break;
      }
      plan.dec_script = hsr::stream_beats(chunks);
      plan.dec_banks = {c};
      plan.irq_enable = hsr::kStatusCrcError;
    } else if (name == "back_to_back") {
      for (size_t f = 0; f < test.configs.size(); ++f) {
        append(plan.dec_script, hsr::stream_beats(chunks_of(test, test.configs[f], int(f))));
        plan.dec_banks.push_back(test.configs[f]);
      }
      plan.description = "frames of different geometry back to back, a beat a cycle";
    } else if (name == "slow_link") {
      constexpr int kFrames = 12;
      for (int f = 0; f < kFrames; ++f) {
        const std::vector<hsr::Chunk> chunks = chunks_of(test, c, f);
        append(plan.dec_script, hsr::stream_beats(chunks));
        for (const hsr::Chunk& chunk : chunks)
          for (uint32_t at = 0; at < chunk.bits; at += 256) plan.beat_bits.push_back(int(std::min(256u, chunk.bits - at)));
        plan.dec_banks.push_back(c);
      }
      plan.link_bits = 9;
      plan.irq_enable = 0x3f;  // UNDERRUN follows the output gaps, checked at the end
      plan.description = std::to_string(kFrames) + " frames, each chunk beat offered once a link of 9 bits a cycle "
                         "has brought it";
    } else {
      throw std::invalid_argument("unknown decoder sequence " + name);
    }
  }

  bool row_end = false;

  void make() {
    const std::string kRowEnd = "_row_end";
    row_end = test.stream.size() > kRowEnd.size() &&
              test.stream.compare(test.stream.size() - kRowEnd.size(), kRowEnd.size(), kRowEnd) == 0;
    const std::string name = row_end ? test.stream.substr(0, test.stream.size() - kRowEnd.size()) : test.stream;
    const hsr::Config& c = config();
    if (name == "field_header") field_flip(hsr::kFieldHeader, "", true, false);
    else if (name == "field_prefix") field_flip(hsr::kFieldPrefix, "", true, false);
    else if (name == "field_suffix") field_flip(hsr::kFieldSuffix, "", false, false);
    else if (name == "field_bp_offset") field_flip(hsr::kFieldBpOffset, "BP offset above 9", true, true);
    else if (name == "bp_left_edge_offsets") bp_left_edge_offsets();
    else if (name == "field_ich_index") field_flip(hsr::kFieldIchIndex, "ICH index to an invalid entry", true, true);
    else if (name == "field_coarse") field_flip(hsr::kFieldCoarse, "coarse code 10", true, true);
    else if (name == "field_stuffing") field_flip(hsr::kFieldStuffing, "none", true, false);
    else if (name == "field_padding") field_flip(hsr::kFieldPadding, "one bit between the last word and B(L)", true, true);
    else if (name == "field_substream_padding")
      field_flip(hsr::kFieldSubstreamPadding, "one bit in a substream's padding", true, true);
    else if (name == "random_flips") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        const Flip chosen = random_flip(c, chunks, test.seed);
        for (uint32_t bit : chosen.bits) flip(chunks[chosen.chunk], bit);
        plan.description = "flip " + chosen.found;
        beats = hsr::stream_beats(chunks);
      });
    } else if (name == "random_flips_all") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        plan.description = "flips in every slice of the first row and in slice 0 of the second:";
        std::vector<std::pair<int, int>> places;
        for (int slice = 0; slice < c.slices; ++slice) places.push_back({slice, 0});
        places.push_back({0, 1});
        for (const auto& [slice, row] : places) {
          const Flip chosen = random_flip(c, chunks, test.seed + uint32_t(17 * slice + row), slice, row);
          for (uint32_t bit : chosen.bits) flip(chunks[chosen.chunk], bit);
          plan.description += " " + chosen.found + ";";
        }
        beats = hsr::stream_beats(chunks);
      });
    } else if (name == "tlast_early" || name == "tlast_early_last_line") {
      beat_edit("tlast on the first beat", [](std::vector<hsr::StreamBeat>& beats, size_t first, int count) {
        if (count < 2) throw std::runtime_error("the chunk has one beat");
        beats[first].last = true;
      }, name == "tlast_early" ? 0 : c.frame_height - 1);
    } else if (name == "tlast_missing" || name == "tlast_missing_last_line") {
      beat_edit("no tlast on the last beat", [](std::vector<hsr::StreamBeat>& beats, size_t first, int count) {
        beats[first + count - 1].last = false;
      }, name == "tlast_missing" ? 0 : c.frame_height - 1);
    } else if (name == "tkeep_extra") {
      beat_edit("one byte lane too many in tkeep", extra_lane);
    } else if (name == "tlast_missing_abort") {
      damaged_then_abort(false);
    } else if (name == "tkeep_extra_abort_mid_chunk") {
      damaged_then_abort(true);
    } else if (name == "syntax_tlast_same_line") {
      damaged_with_syntax(0);
    } else if (name == "syntax_after_tlast") {
      damaged_with_syntax(1);
    } else if (name == "syntax_tlast_row_end") {
      damaged_with_syntax(2);
    } else if (name == "tkeep_hole") {
      // The lane is the chunk's last byte and holds only padding, so the data means the same read or not.
      beat_edit("tkeep clear on the last byte lane of the chunk", [&](std::vector<hsr::StreamBeat>& beats, size_t first,
                                                                     int count) {
        hsr::StreamBeat& beat = beats[first + count - 1];
        int lane = 31;
        while (!(beat.keep >> lane & 1)) --lane;
        if (beat.byte(lane) != 0) throw std::runtime_error("the chunk's last byte is not padding");
        beat.keep &= ~(1u << lane);
      });
    } else if (name == "chunk_missing") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        const int index = c.slices + int(test.seed % uint32_t(c.slices));
        plan.description = "chunk " + std::to_string(index) + " of frame 0 lost on the link";
        std::vector<hsr::Chunk> sent = chunks;
        sent.erase(sent.begin() + index);
        beats = hsr::stream_beats(sent);
      });
      plan.frame_gap = gap();
    } else if (name == "chunk_inserted") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        const int index = c.slices + int(test.seed % uint32_t(c.slices));
        plan.description = "chunk " + std::to_string(index) + " of frame 0 sent twice";
        std::vector<hsr::Chunk> sent = chunks;
        sent.insert(sent.begin() + index, chunks[index]);
        beats = hsr::stream_beats(sent);
      });
      plan.frame_gap = gap();
    } else if (name == "short_frame_line") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        const int lines = c.frame_height / 2 + 1;
        plan.description = "frame 0 ends after " + std::to_string(lines) + " lines and one chunk";
        std::vector<hsr::Chunk> sent(chunks.begin(), chunks.begin() + lines * c.slices + 1);
        beats = hsr::stream_beats(sent);
      });
      plan.frame_gap = gap();
    } else if (name == "short_frame_mid_chunk") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        const int index = c.slices * (c.frame_height / 2);
        plan.description = "frame 0 ends after the first beat of chunk " + std::to_string(index);
        beats = hsr::stream_beats(chunks);
        beats.resize(chunk_starts(chunks)[index] + 1);
      });
      plan.frame_gap = gap();
    } else if (name == "extra_chunks_after") {
      decoder_frames([&](std::vector<hsr::Chunk>& chunks, std::vector<hsr::StreamBeat>& beats) {
        plan.description = "two chunks of frame 0 sent again after its last chunk";
        beats = hsr::stream_beats(chunks);
        std::vector<hsr::StreamBeat> again = hsr::stream_beats({chunks[0], chunks[1 % chunks.size()]});
        again[0].user = false;
        append(beats, again);
      });
    } else if (name == "slice_error_meet") {
      // one flip per frame, so every frame has exactly one slice error event
      plan.directed = name;
      plan.description = "one flip per frame under back-to-back W1C writes of SLICE_ERROR:";
      for (int f = 0; f < kMeetErrorFrames; ++f) {
        std::vector<hsr::Chunk> chunks = chunks_of(test, c, f);
        const Flip chosen = random_flip(c, chunks, test.seed + uint32_t(31 * f));
        for (uint32_t bit : chosen.bits) flip(chunks[chosen.chunk], bit);
        plan.description += " " + chosen.found + ";";
        append(plan.dec_script, hsr::stream_beats(chunks));
      }
      plan.dec_banks.assign(kMeetErrorFrames, c);
      plan.frame_gap = gap();
    } else if (name == "chunks_before_start") {
      plan.description = "chunk beats without a frame start after reset, then two frames";
      std::vector<hsr::Chunk> chunks = chunks_of(test, c, 0);
      std::vector<hsr::StreamBeat> early = hsr::stream_beats({chunks[0], chunks[1 % chunks.size()]});
      early[0].user = false;
      append(plan.dec_script, early);
      append(plan.dec_script, hsr::stream_beats(chunks));
      append(plan.dec_script, hsr::stream_beats(chunks_of(test, c, 1)));
      plan.dec_banks = {c, c};
    } else if (name == "short_frame_behind_output" || name == "short_frame_behind_output_sweep" ||
               name == "damaged_chunk_once" ||
               name == "enable_clear_start_held" || name == "slice_err_meets_crc" || name == "back_to_back" ||
               name == "slow_link") {
      decoder_sequence(name);
    } else if (name == "encoder_done_edges") {
      encoder_done_edges();
    } else if (name == "short_frame_edges") {
      short_frame_edges();
    } else if (name.rfind("enc_", 0) == 0) {
      encoder(name);
    } else if (name == "frame_sequence" || name == "update_hold_edges") {
      frame_sequence();
    } else {
      plan.directed = name;
      plan.description = "directed sequence " + name;
      const int frames = name == "register_meet" ? 6 : 2;
      plan.enc_banks.assign(frames, c);
      plan.dec_from_encoder = name != "reset_encoder_alone_encoder_side";
      if (name == "register_meet") {
        // a stray line and stray chunk beats ahead of frame 0 set EXTRA_LINES and EXTRA_CHUNKS
        auto stray = pixel_lines(build, image_of(test, c, 9));
        stray.resize(1);
        stray[0][0].user = false;
        append(plan.enc_script, stray);
        plan.dec_stray = hsr::stream_beats({chunks_of(test, c, 9)[0]});
        plan.dec_stray[0].user = false;
      }
      for (int f = 0; f < frames; ++f) append(plan.enc_script, pixel_lines(build, image_of(test, c, f)));
      plan.frame_gap = gap();
    }
  }

  // ENCODER INPUT ERRORS
  // Frame 0 carries the error, frame 1 is clean. The decoder takes the encoder's output.
  void encoder(const std::string& name) {
    const hsr::Config& c = config();
    const hsr::Frame image = image_of(test, c, 0);
    auto lines = pixel_lines(build, image);
    auto next = pixel_lines(build, image_of(test, c, 1));
    const int beats = int(lines[0].size());
    const int line = std::min(1, c.frame_height - 1);
    plan.enc_banks = {c, c};
    plan.dec_from_encoder = true;
    plan.frame_gap = gap();
    if (name == "enc_short_line") {
      const int keep = beats / 2 + 1;
      plan.description = "line 1 of frame 0 ends with tlast on beat " + std::to_string(keep - 1);
      lines[line].resize(keep);
      lines[line].back().last = true;
    } else if (name == "enc_long_line") {
      plan.description = "line 1 of frame 0 has no tlast on its last beat, three more beats follow, the last with tlast";
      lines[line].back().last = false;
      for (int i = 0; i < 3; ++i) {
        hsr::PixelBeat extra = lines[line][i];
        extra.last = i == 2;
        lines[line].push_back(extra);
      }
    } else if (name == "enc_long_line_into_start") {
      plan.description = "line 1 of frame 0 has no tlast and runs on without tlast up to frame 1's start";
      lines[line].back().last = false;
      for (int i = 0; i < 5; ++i) {
        hsr::PixelBeat extra = lines[line][i];
        extra.last = false;
        lines[line].push_back(extra);
      }
      lines.resize(line + 1);
    } else if (name == "enc_early_start_mid_line") {
      const int stop = c.frame_height / 2;
      plan.description = "frame 1 starts after " + std::to_string(beats / 2) + " beats of frame 0's line " +
                         std::to_string(stop);
      lines[stop].resize(beats / 2);
      lines.resize(stop + 1);
    } else if (name == "enc_early_start_line_boundary") {
      const int stop = c.frame_height / 2;
      plan.description = "frame 1 starts after " + std::to_string(stop) + " whole lines of frame 0";
      lines.resize(stop);
    } else if (name == "enc_extra_lines") {
      plan.description = "two lines without a frame start before frame 0, one line after it";
      std::vector<std::vector<hsr::PixelBeat>> before = {next[1], next[0]};
      for (auto& l : before)
        for (auto& b : l) b.user = false;
      std::vector<hsr::PixelBeat> script;
      append(script, before);
      append(script, lines);
      append(script, {before[0]});
      append(script, next);
      plan.enc_script = script;
      return;
    } else if (name == "enc_start_with_tlast") {
      plan.description = "frame 1's first beat carries tuser and tlast";
      next[0].resize(1);
      next[0][0].last = true;
    } else if (name == "enc_start_with_tlast_early") {
      const int stop = c.frame_height / 2;
      plan.description = "frame 1's first beat carries tuser and tlast and comes in frame 0's line " +
                         std::to_string(stop);
      lines[stop].resize(beats / 2);
      lines.resize(stop + 1);
      next[0].resize(1);
      next[0][0].last = true;
    } else {
      throw std::invalid_argument("unknown encoder scenario " + name);
    }
    append(plan.enc_script, lines);
    append(plan.enc_script, next);
  }

  // INTERRUPT EDGES OF A FRAME START
  // Encoder frames ended after 1, 72, 100 and 215 beats of line 0, and after line 0 at set
  // distances from their last chunk beat, between two whole frames.
  void encoder_done_edges() {
    const hsr::Config& c = config();
    plan.directed = "encoder_done_edges";
    plan.description = "frames ended after 1, 72, 100 and 215 beats of line 0, and after line 0 with the frame "
                       "start 8, 2, 1 and 0 edges after the last chunk beat and 1, 2 and 3 edges before it";
    const std::vector<int> cuts = {1, 72, 100, 215};
    const std::vector<int> leads = {8, 2, 1, 0, -1, -2, -3};
    plan.close_leads = {kCloseWhole};
    plan.close_leads.insert(plan.close_leads.end(), cuts.size(), kCloseAtOnce);
    plan.close_leads.insert(plan.close_leads.end(), leads.begin(), leads.end());
    plan.close_leads.push_back(kCloseWhole);
    for (size_t f = 0; f < plan.close_leads.size(); ++f) {
      auto lines = pixel_lines(build, image_of(test, c, int(f)));
      if (f >= 1 && f <= cuts.size()) {
        if (size_t(cuts[f - 1]) >= lines[0].size()) throw std::runtime_error("line 0 is too short for the cut");
        lines[0].resize(size_t(cuts[f - 1]));
      }
      if (plan.close_leads[f] != kCloseWhole) lines.resize(1);
      append(plan.enc_script, lines);
    }
    plan.enc_banks.assign(plan.close_leads.size(), c);
  }

  // Decoder frames ended after line 0 and one chunk with 64, 2, 1 and no idle input cycles ahead
  // of the frame start, after the first beat of line 1 with none, and behind beats that wait for
  // room after the output was held, then a whole frame. The bench cuts the stalled frame.
  void short_frame_edges() {
    const hsr::Config& c = config();
    plan.directed = "decoder_short_frame_edges";
    plan.irq_enable = kShortFrame;
    plan.description = "frames ended after line 0 and one chunk with 64, 2, 1 and 0 idle cycles before the frame "
                       "start, after the first beat of line 1 with none, and behind beats that wait for room";
    plan.close_leads = {64, 2, 1, 0, 0, kCloseWhole, kCloseStalled, kCloseWhole};
    const size_t mid_chunk = 4;
    for (size_t f = 0; f < plan.close_leads.size(); ++f) {
      const std::vector<hsr::Chunk> chunks = chunks_of(test, c, int(f));
      std::vector<hsr::StreamBeat> beats = hsr::stream_beats(chunks);
      const int lead = plan.close_leads[f];
      if (f == mid_chunk) beats.resize(chunk_starts(chunks)[size_t(c.slices)] + 1);
      else if (lead == kCloseStalled) beats.resize(chunk_starts(chunks).back());
      else if (lead != kCloseWhole) beats.resize(chunk_starts(chunks)[size_t(c.slices) + 1]);
      append(plan.dec_script, beats);
    }
    plan.dec_banks.assign(plan.close_leads.size(), c);
  }

  // FRAME SEQUENCES
  // The first configuration alternates with each of the others, on both
  // blocks. The encoder gets random pixels of the first geometry for a refused
  // frame, the decoder random chunk beats.
  void frame_sequence() {
    const hsr::Config& good = config();
    std::vector<hsr::Config> frames = {good};
    for (size_t i = 1; i < test.configs.size(); ++i) {
      frames.push_back(test.configs[i]);
      frames.push_back(good);
    }
    plan.description = "frames written right after the previous frame start; refusal reasons";
    if (test.stream == "update_hold_edges") {
      // Staging X under the hold at the first frame, which runs on the reset
      // values; X; refused R; R in staging under the hold, which runs on X.
      const hsr::Config reset_values, refused_config = test.configs[1];
      frames = {reset_values, good, refused_config, good};
      auto writes = [](const hsr::Config& config, uint32_t control) {
        auto list = register_writes(config);
        list.emplace_back(uint32_t(kCtrl), control);
        return list;
      };
      plan.frame_writes = {writes(good, 3), {{uint32_t(kCtrl), 1u}}, register_writes(refused_config),
                           {{uint32_t(kCtrl), 3u}}};
      plan.description = "UPDATE_HOLD at the first frame after reset and after a refused frame; refusal reasons";
    }
    plan.enc_banks = plan.dec_banks = frames;
    std::mt19937 random(test.seed);
    for (size_t f = 0; f < frames.size(); ++f) {
      const uint32_t refusal = frames[f].refusal(build);
      if (refusal == 0) {
        append(plan.enc_script, pixel_lines(build, image_of(test, frames[f], int(f))));
        append(plan.dec_script, hsr::stream_beats(chunks_of(test, frames[f], int(f))));
        continue;
      }
      char text[16];
      snprintf(text, sizeof text, " 0x%02x", refusal);
      plan.description += text;
      hsr::Frame noise = image_of(test, frames[f - 1], int(f));
      for (uint64_t& pixel : noise.pix) pixel = uint64_t(random()) << 4 ^ random();
      append(plan.enc_script, pixel_lines(build, noise));
      const int beats = 3 * hsr::chunk_beats(hsr::line_budget(frames[f - 1], 0)) + 1;
      for (int b = 0; b < beats; ++b) {
        hsr::StreamBeat beat;
        for (uint32_t& word : beat.data) word = random();
        beat.keep = b % 3 == 2 ? 0xffu : 0xffffffffu;
        beat.last = b % 3 == 2;
        beat.user = b == 0;
        plan.dec_script.push_back(beat);
      }
    }
  }
};

}  // namespace

StreamPlan plan_stream_test(const TestCase& test, const hsr::Build& build) {
  if (test.stream.rfind("crc_", 0) == 0) return plan_crc_stream(test, build);
  if (test.stream.rfind("hole_", 0) == 0) return plan_hole_stream(test, build);
  Scenario scenario{test, build, {}};
  scenario.make();
  return scenario.plan;
}

// TEST CASES
void add_stream_error_cases(std::vector<TestCase>& tests, const hsr::Build& build) {
  const int all = build.num_slices;
  const int beat = build.pixels_per_beat;
  const int width = (hsr::kMinSliceWidth + 72) / beat * beat;
  auto add = [&](const std::string& name, const std::string& stream, const std::string& purpose,
                 const hsr::Config& config, const std::string& image, uint32_t seed) -> TestCase& {
    tests.push_back(make_case(name, purpose, config, image, seed));
    tests.back().stream = stream;
    tests.back().measure = false;
    return tests.back();
  };

  // slice errors
  const hsr::Config modes = make_config(8, false, 160, all, width, 2, 4, true);
  const hsr::Config coarse = make_config(8, false, 128, all, hsr::kMinSliceWidth, 2, 4, false);
  add("err_field_header", "field_header", "bit flip in a group header: slice error, fill, next row exact", modes,
      "text", 600);
  add("err_field_prefix", "field_prefix", "bit flip in a size prefix: slice error, fill, next row exact", modes, "ui",
      601);
  // With CRC_EN = 1 every flip is a slice error, so the flips that the syntax cannot see run without it.
  hsr::Config modes_crc_off = modes;
  modes_crc_off.crc_en = false;
  add("err_field_suffix", "field_suffix",
      "bit flip in a residual suffix, which is no syntax error: the damaged stream decoded exactly; CRC_EN = 0, "
      "where the CRC would flag the flip",
      modes_crc_off, "ui", 602);
  add("err_field_bp_offset", "field_bp_offset", "BP offset field of 9 to 15: slice error from that group", modes,
      "text", 603);
  hsr::Config edge = make_config(8, false, 160, all, width, 4, 24, false);
  edge.bp_en = true;
  edge.crc_en = false;
  add("bp_left_edge_offsets", "bp_left_edge_offsets",
      "BP offsets of groups 0 to 2 rewritten to the offsets that predict alike there, every offset at the left "
      "edge: decoded exactly; CRC_EN = 0, where the CRC would flag the rewritten chunks",
      edge, "bp_edge", 640);
  add("err_field_ich_index", "field_ich_index", "ICH index to an invalid entry: slice error from that group", modes,
      "ui", 604);
  add("err_field_coarse", "field_coarse", "coarse code 10: slice error from that group", coarse, "noise", 605);
  // The fullness starts at its lowest legal value, so flat groups carry stuffing from group 0.
  hsr::Config stuffed = make_config(8, false, 288, all, width, 2, 4, true);
  stuffed.crc_en = false;
  stuffed.init_offset = hsr::flush_bound(stuffed) + 18;
  add("err_field_stuffing", "field_stuffing",
      "bit flip in a stuffing share, which the decoder skips unchecked: no slice error, the stream decoded exactly; "
      "CRC_EN = 0, where the CRC would flag the flip",
      stuffed, "flat", 608);
  add("err_field_padding", "field_padding",
      "one bit between a line's last word and B(L): slice error, fill from the line's last group, next row exact",
      modes, "text", 606);
  add("err_field_substream_padding", "field_substream_padding",
      "one bit in a substream's padding behind its last element: slice error, fill from the line's last group, next "
      "row exact",
      modes, "text", 607);
  for (int i = 0; i < 3; ++i)
    add("err_random_flip_" + std::to_string(i), "random_flips",
        "bit flip at a random position that the model finds to be a slice error", modes,
        generated_kinds()[size_t(i) % generated_kinds().size()], 610 + i)
        .backpressure = i == 2;
  add("err_random_flips_all_slices", "random_flips_all",
      "bit flips in every slice of the first slice row and again in the second: SLICE_ERR per slice", modes, "text",
      613);
  add("err_tlast_early", "tlast_early", "tlast on the first beat of a longer chunk: slice error, count by B(L)",
      modes, "ui", 620);
  add("err_tlast_missing", "tlast_missing", "no tlast on a chunk's last beat: slice error, count by B(L)", modes,
      "text", 621);
  add("err_tkeep_extra", "tkeep_extra", "one byte lane too many on a chunk's last beat: slice error, with stalls",
      modes, "ui", 622)
      .backpressure = true;
  add("err_tkeep_hole", "tkeep_hole",
      "a byte lane clear on a full beat: slice error; CRC_EN = 0, because the cleared lane must hold only padding "
      "and with the CRC the last lane holds the field",
      modes_crc_off, "text", 623);
  add("err_tlast_missing_row_end", "tlast_missing_row_end",
      "no tlast on the last beat of a chunk in a slice row's last line: slice error without fill, SLICE_ERR and "
      "the SLICE_ERROR interrupt exactly two edges after the chunk's last beat, next row exact",
      modes, "text", 624);
  add("err_tkeep_extra_row_end", "tkeep_extra_row_end",
      "one byte lane too many on a chunk in a slice row's last line: slice error without fill, interrupt timing as "
      "err_tlast_missing_row_end, with stalls",
      modes, "ui", 625)
      .backpressure = true;
  add("err_tlast_early_last_line", "tlast_early_last_line",
      "tlast on the first beat of a chunk in the frame's last line: slice error without fill, count by B(L)", modes,
      "text", 626);
  add("err_tlast_missing_last_line", "tlast_missing_last_line",
      "no tlast on the last beat of a chunk in the frame's last line: slice error without fill, next frame exact",
      modes, "ui", 627);

  // damaged chunks with a frame abort, other slice heights and syntax errors
  add("err_tlast_missing_abort", "tlast_missing_abort",
      "no tlast on a chunk of line 0, frame start right after line 0: SLICE_ERR for the chunk that arrived, "
      "SHORT_FRAME, nothing of the damage carried into the next frame",
      modes, "text", 690);
  add("err_tkeep_extra_abort_mid_chunk", "tkeep_extra_abort_mid_chunk",
      "one byte lane too many on a chunk of line 0, frame start inside the slice's chunk of line 1: SLICE_ERR, "
      "SHORT_FRAME, whole lines out, next frame exact",
      modes, "ui", 691);
  add("err_tlast_missing_height_3", "tlast_missing",
      "no tlast on a chunk of line 0 in three-line slice rows: fill over lines 1 and 2, next row exact",
      make_config(8, false, 160, all, width, 3, 6, true), "text", 692);
  add("err_tkeep_extra_height_1_row_end", "tkeep_extra_row_end",
      "one byte lane too many in one-line slice rows: every line ends a row, slice error without fill, exact "
      "SLICE_ERROR interrupt timing",
      make_config(8, false, 160, all, width, 1, 4, true), "ui", 693);
  add("err_syntax_tlast_same_line", "syntax_tlast_same_line",
      "a syntax error and a missing tlast on the same chunk of line 0: fill from the syntax error's group",
      modes, "ui", 694);
  add("err_syntax_after_tlast", "syntax_after_tlast",
      "no tlast on a chunk of line 0 and a syntax error later in the slice's line 1: fill from group 0 of line 1",
      modes, "text", 695);
  add("err_syntax_tlast_row_end", "syntax_tlast_row_end",
      "a syntax error and a missing tlast on a chunk of a slice row's last line: fill from the syntax error's group "
      "to the row's end, next row exact",
      modes, "ui", 696);

  // chunk counts
  const hsr::Config count = make_config(8, false, 160, all, width, 2, 4, true);
  add("err_chunk_missing", "chunk_missing",
      "a chunk lost on the link: later chunks shift slice, SHORT_FRAME at the next start, next frame exact", count,
      "ui", 630);
  add("err_chunk_inserted", "chunk_inserted",
      "a chunk sent twice: later chunks shift slice, the last is extra (EXTRA_CHUNKS), next frame exact", count,
      "text", 631);
  add("err_short_frame_line", "short_frame_line",
      "frame start after half the frame and one chunk: SHORT_FRAME, whole lines out, next frame exact", count, "ui",
      632);
  add("err_short_frame_mid_chunk", "short_frame_mid_chunk",
      "frame start in the middle of a chunk: SHORT_FRAME, the cut chunk not flagged", count, "text", 633);
  add("err_extra_chunks", "extra_chunks_after", "chunks after a frame's last chunk: EXTRA_CHUNKS", count, "ui", 634);
  add("err_chunks_before_start", "chunks_before_start", "chunk beats after reset before a frame start: EXTRA_CHUNKS",
      count, "text", 635);

  // encoder input
  const hsr::Config input = make_config(8, false, 160, all, width, 2, 4, true);
  const char* encoder_cases[][2] = {
      {"enc_short_line", "tlast before a line's last beat: SHORT_LINE, the line completed with its last pixel"},
      {"enc_long_line", "no tlast on a line's last beat: LONG_LINE, beats up to the next tlast dropped"},
      {"enc_long_line_into_start", "a line without tlast running into the next frame start: LONG_LINE and EARLY_SOF"},
      {"enc_early_start_mid_line", "frame start in the middle of a line: EARLY_SOF, short frame at the decoder"},
      {"enc_early_start_line_boundary", "frame start after a whole line: EARLY_SOF, short frame at the decoder"},
      {"enc_extra_lines", "lines before the first frame start and after a frame's last line: EXTRA_LINES"},
      {"enc_start_with_tlast", "a frame start with tlast, in time: SHORT_LINE"},
      {"enc_start_with_tlast_early", "a frame start with tlast in the middle of a line: EARLY_SOF and SHORT_LINE"},
  };
  uint32_t seed = 640;
  for (const auto& [stream, purpose] : encoder_cases) add(std::string("err_") + stream, stream, purpose, input, "ui", seed++);
  for (const std::string stream : {"enc_short_line", "enc_early_start_mid_line"})
    add("err_" + stream + "_stalls", stream, "as err_" + stream + ", with random stalls on every stream", input, "text",
        seed++)
        .backpressure = true;

  // refused frames
  const hsr::Config good = make_config(8, false, 128, all, hsr::kMinSliceWidth, 2, 2, false);
  struct Refusal {
    const char* name;
    std::vector<hsr::Config> configs;
  };
  auto with = [&](auto change) {
    hsr::Config config = good;
    change(config);
    return config;
  };
  std::vector<Refusal> refusals = {
      {"slices", {with([](hsr::Config& c) { c.slices = 0; }),
                  with([&](hsr::Config& c) { c.slices = std::min(15, build.num_slices + 1); })}},
      {"width", {with([](hsr::Config& c) { c.slice_width = hsr::kMinSliceWidth - 8; }),
                 with([&](hsr::Config& c) { c.slice_width = build.max_slice_width + beat; })}},
      {"rate", {with([](hsr::Config& c) { c.bpp_x16 = 127; }), with([](hsr::Config& c) { c.bpp_x16 = 289; }),
                with([](hsr::Config& c) { c.bpp_x16 = 100; })}},  // the line no longer fits, still only bit 3
      {"height", {with([](hsr::Config& c) { c.slice_height = 0; }), with([](hsr::Config& c) { c.frame_height = 3; }),
                  with([](hsr::Config& c) { c.frame_height = 0; })}},
      {"depth", {with([](hsr::Config& c) { c.bit_depth = 3; }), with([](hsr::Config& c) {
                   c.init_offset = hsr::flush_bound(c) + 17;  // the 8-bit f
                   c.bit_depth = 3;
                 })}},
      {"rate_model", {with([](hsr::Config& c) { c.init_offset = hsr::flush_bound(c) + 17; }),
                      with([](hsr::Config& c) { c.model_size = c.init_offset + hsr::worst_group(c) - 1; }),
                      with([](hsr::Config& c) { c.model_size = 32768; })}},
      {"several", {with([](hsr::Config& c) {
         c.slices = 0;
         c.bpp_x16 = 300;
         c.bit_depth = 3;
         c.model_size = 40000;
       })}},
  };
  if (beat > 1) refusals.push_back({"width_align", {with([&](hsr::Config& c) { c.slice_width = hsr::kMinSliceWidth + beat / 2 * 2 + 1; })}});
  seed = 660;
  for (const Refusal& refusal : refusals) {
    TestCase& test = add(std::string("err_refused_") + refusal.name, "frame_sequence",
                         std::string("refused frames (") + refusal.name +
                             "): CFG_REFUSED, exact CFG_REFUSAL, frame dropped on both blocks, next frame exact",
                         good, "text", seed++);
    for (const hsr::Config& config : refusal.configs) {
      test.configs.push_back(config);
      test.images.push_back(test.images[0]);
    }
    test.expect_refusal = true;
  }

  // A frame whose registers were written in the cycles right after the previous frame start.
  hsr::Config other = make_config(10, false, 200, std::max(1, all - 1), (hsr::kMinSliceWidth + 16) / beat * beat, 1, 3, true);
  other.qp_base += 1;
  other.flat_th = 5;
  TestCase& after_start = add("err_write_after_start", "frame_sequence",
                              "registers written right after a frame start act from the next frame only, three "
                              "frames of two configurations on both blocks",
                              make_config(8, false, 160, all, width, 2, 4, true), "ui", 670);
  after_start.configs.push_back(other);
  after_start.images.push_back(after_start.images[0]);

  // UPDATE_HOLD before the first accepted frame and after a refused one
  TestCase& hold_edges = add("err_update_hold_edges", "update_hold_edges",
                             "UPDATE_HOLD at the first frame after reset runs the reset values, and after a refused "
                             "frame runs the last accepted frame's settings",
                             make_config(10, false, 200, std::max(1, all - 1), (hsr::kMinSliceWidth + 16) / beat * beat, 2, 4, true), "ui", 675);
  hold_edges.configs.push_back(with([](hsr::Config& c) { c.bpp_x16 = 100; }));
  for (int i = 0; i < 3; ++i) hold_edges.images.push_back(hold_edges.images[0]);

  // registers and resets
  const hsr::Config small = make_config(8, false, 160, all, width, 2, 2, true);
  add("err_register_meet", "register_meet",
      "W1C write, reads and IRQ_ENABLE write in the cycle of a FRAME_DONE event, irq rise and fall timing", small,
      "ui", 680);
  add("err_slice_error_meet", "slice_error_meet",
      "a slice error event in the access cycle of a W1C write of SLICE_ERROR: the event wins, seen on irq; CRC_EN = "
      "0, because a flip that breaks the syntax also fails the CRC and gives a second event",
      modes_crc_off, "text", 685);
  add("err_register_access", "register_access",
      "read-only registers, byte strobes, paddr[1:0], addresses outside the map, prdata outside read accesses",
      small, "text", 684);
  const hsr::Config tall = make_config(8, false, 160, all, width, 2, 6, true);
  add("err_reset_encoder_alone", "reset_encoder_alone",
      "encoder reset alone mid-frame while the source goes on: ports closed, registers at reset, EXTRA_LINES, "
      "SHORT_FRAME at the decoder, APB access and beat in the first open cycle, next frame exact",
      tall, "text", 681);
  add("err_reset_encoder_alone_encoder_side", "reset_encoder_alone_encoder_side",
      "as err_reset_encoder_alone with the decoder idle, so that the encoder's own checks are seen alone", tall,
      "text", 683);
  add("err_reset_decoder_alone", "reset_decoder_alone",
      "decoder reset alone mid-frame: ports closed, registers at reset, EXTRA_CHUNKS, APB access and beat in the "
      "first open cycle, next frame exact",
      tall, "text", 682);

  // directed decoder sequences
  hsr::Config two_slices;
  two_slices.slices = 2;
  two_slices.slice_height = two_slices.frame_height = 4;
  add("err_short_frame_behind_output", "short_frame_behind_output",
      "frame 1 abandoned while frame 0 still leaves the output under m_axis_tready in one cycle of twenty: frame 0 "
      "whole with FRAME_DONE, frame 1 nothing and SHORT_FRAME, frame 2 exact",
      two_slices, "ui", 700);
  add("err_short_frame_behind_output_sweep", "short_frame_behind_output_sweep",
      "nine frames of 8 to 16 lines, 1 or 2 slices, each abandoned a few beats in, inside or at the end of its "
      "line 0 or 1 while the whole frame before it is still decoded or leaves the output, m_axis_tready at 5, 20 "
      "or 60 percent: the whole frames exact with FRAME_DONE, SHORT_FRAME and FRAME_COUNT, nothing of the "
      "abandoned ones, the last frame exact",
      hsr::Config(), "ui", 707);
  hsr::Config one_slice;
  one_slice.slice_height = one_slice.frame_height = 2;
  one_slice.crc_en = false;
  add("err_damaged_chunk_once", "damaged_chunk_once",
      "two beats of one chunk with a wrong tkeep, the bits cleared between them: one slice error, set at the first "
      "beat, irq checked in every cycle; CRC_EN = 0",
      one_slice, "text", 701);
  two_slices.slice_height = two_slices.frame_height = 2;
  add("err_enable_clear_start_held", "enable_clear_start_held",
      "ENABLE cleared while the frame-start beat is held in the skid register and set 30 cycles later: the beat "
      "stays held, the frame exact, irq checked in every cycle",
      two_slices, "text", 702);
  one_slice.crc_en = true;
  add("err_slice_err_meets_crc", "slice_err_meets_crc",
      "a W1C write of SLICE_ERR[0] whose access cycle ends at the edge at which a CRC failure sets it: the event "
      "wins, irq of CRC_ERROR two edges after that edge",
      one_slice, "text", 703);
  hsr::Config next_geometry;
  next_geometry.slices = 2;
  next_geometry.model_size = 508;
  next_geometry.init_offset = 353;
  TestCase& back_to_back = add("dec_front_back_to_back", "back_to_back",
                               "a frame at the reset values and, right behind it, two slices with M - I = X, a "
                               "beat a cycle: every pixel, STATUS bit and irq cycle exact",
                               hsr::Config(), "text", 704);
  back_to_back.configs.push_back(next_geometry);
  back_to_back.images.push_back({"ui", 705});
  if (all >= 4) {
    hsr::Config slow;
    slow.bpp_x16 = 149;
    slow.slices = 4;
    slow.slice_height = slow.frame_height = 2;
    slow.start_bits = 355;
    add("dec_front_slow_link", "slow_link",
        "twelve frames of four slices at 9.3 bpp over a link of 9 bits a cycle with START_BITS 355: every pixel, "
        "STATUS bit and irq cycle exact",
        slow, "noise", 706);
  }

  // interrupt edges of a frame start
  add("err_enc_early_start_done_edge", "encoder_done_edges",
      "FRAME_DONE with only it enabled and the encoder's irq followed in every cycle: frames ended after 1, 72, 100 "
      "and 215 beats and after line 0 with the frame start from 3 edges before to 8 after the last chunk beat set "
      "it at the second edge after that beat and no earlier than the fourth after the frame-start beat, whole "
      "frames at the next edge after their last chunk beat",
      input, "ui", 710);
  add("err_short_frame_edge", "short_frame_edges",
      "SHORT_FRAME with only it enabled and the decoder's irq followed in every cycle: set at the next edge after "
      "the frame-start beat, at the second when the beat before it moved at the edge before, and only after the "
      "output was released when the beats ahead of it wait for room",
      make_config(8, false, 160, all, width, 2, 16, true), "text", 711);

  // Tests that fail on the RTL. Each entry says what the test saw on the small build.
  const std::map<std::string, KnownFailure> known = {};
  mark_known_failures(tests, known);
}

}  // namespace tb
