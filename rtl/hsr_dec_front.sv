// Decoder front of one slice engine: parses the chunks of its slice into group records.
module hsr_dec_front
  import hsr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  hsr_cfg_t                     cfg_bank         [2],
    input  logic                         flush,                 // frame abort
    input  logic                         flush_parity,          // frame to drop
    // head chunk of the receive buffer
    input  logic                         chunk_valid,
    input  logic       [LINE_BITS_W-1:0] chunk_end_bits,        // B(L), less the CRC field
    input  logic                         chunk_row_first,
    input  logic                         chunk_frame_first,
    input  logic                         chunk_parity,
    input  logic                         chunk_parity_q,
    input  logic                         chunk_start_ok,
    input  logic                         chunk_complete,
    input  logic                         chunk_pad_any,
    input  logic       [LINE_BITS_W-1:0] chunk_pad_last,
    input  logic                         chunk_damaged,         // tlast or tkeep against B(L)
    input  logic                         chunk_drop,            // the abort drops the head chunk
    output logic                         chunk_done,
    // beats of the head chunk
    input  logic                         beat_avail,
    input  logic                         next_beat_avail,
    output logic                         beat_req,
    output logic                         beat_fetch,
    input  logic                         beat_valid,
    input  logic       [CHUNK_BUS_W-1:0] beat_data,
    // parsed groups
    output logic                         grp_valid,
    output hsr_group_t                   grp,
    input  logic                         grp_ready,
    // syntax error of this slice (pulse)
    output logic                         slice_err
);

  localparam int unsigned FUNNEL_W = 128;
  localparam int unsigned FILL_W = 8;
  localparam int unsigned WORDS_OUT = 6;
  localparam int unsigned GROUP_FIFO_DEPTH = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,    // clear the funnels for the line start
    ST_COMMIT,  // decide the next group and refill the funnels
    ST_PARSE,
    ST_REPORT,  // report the content, take the stuffing, drop the content bits
    ST_ERROR,   // records of a slice row in error
    ST_END
  } state_e;

  state_e state;
  logic report_cycle;  // state is ST_REPORT, as a flop of its own for the stuffing path
  // The rate model reads its own copy of the bank, so only the line's format fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // LINE STATE
  logic line_parity;
  logic line_row_first;
  logic line_frame_first;
  logic [LINE_BITS_W-1:0] line_bits;
  logic row_error;
  logic [GROUP_IDX_W-1:0] group_index;
  logic line_first_commit;
  logic [LINE_BITS_W-1:0] word_bits;  // bits of the words taken
  logic line_open;  // head chunk of the receive buffer is the line's own
  logic start_ok;
  logic start_idle;
  logic start_overlap;  // next line starts while the last group of this one is parsed
  logic enter_error;
  logic line_latch;
  logic commit_last;

  // Context of the group between commit and record.
  typedef struct packed {
    logic line_first;
    logic line_last;
    logic row_first;
    logic frame_first;
    logic parity;
  } group_ctx_t;

  group_ctx_t group_ctx;

  // PADDING
  logic [LINE_BITS_W-1:0] word_bits_next;
  logic pad_tail;  // a one bit between the last word taken and B(L)
  logic pad_residue;
  logic pad_error;  // the line's last record is an error, held until the next report
  logic pad_pulse;
  logic pad_stop;

  // FRAME ABORT
  logic abort_hold;  // abort seen, a group is still between decision and report
  logic aborting;
  logic abort_reset;
  logic group_keep;  // while aborting, the group between commit and record is an older frame's

  // FUNNELS AND WORDS
  logic [NUM_SUBSTREAMS-1:0][FUNNEL_W-1:0] funnel_head;
  logic [NUM_SUBSTREAMS-1:0][FILL_W-1:0] funnel_fill;
  logic [NUM_SUBSTREAMS-1:0][1:0] word_need;
  logic [NUM_SUBSTREAMS-1:0][1:0] need_next;
  logic [2:0] word_first_q;  // first word of substream 2, word_need[0] + word_need[1]
  logic [2:0] words_total_q;  // sum of word_need
  logic [NUM_SUBSTREAMS-1:0][FILL_W-1:0] funnel_rest;
  logic [NUM_SUBSTREAMS-1:0][1:0][MUX_WORD_W-1:0] funnel_words;
  logic [WORDS_OUT-1:0][MUX_WORD_W-1:0] words;
  logic [4:0] words_avail;
  logic [2:0] words_total;
  logic funnel_clear;
  logic consume_en;
  logic refill_en;

  // PARSE RESULTS
  logic [NUM_SUBSTREAMS-1:0] parse_error;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] parse_len;
  hsr_mode_e mode_s1;
  logic flat_s1;
  logic error_s1;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] content_len_s1;
  logic [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] report_len_s1;
  logic [NUM_SUBSTREAMS-1:0][STUFF_W-1:0] stuff_s2;  // funnel's share, zero at the line start
  logic record_pending;

  // RATE CONTROL
  logic rc_parity;  // bank of the line in the rate model, or of the next chunk between lines
  logic rc_line_start;
  logic rc_decide_ready;
  logic rc_decide_en;
  logic rc_drain;  // finishing the rate model's line after an abort
  logic rc_drain_report;
  logic [GROUP_IDX_W-1:0] rc_drain_index;
  logic rc_decide_flat;
  logic [QP_W-1:0] rc_decide_qp;
  logic rc_decide_coarse;
  logic rc_report_en;
  logic [GROUP_BITS_W-1:0] rc_report_con;
  logic [STUFF_W-1:0] rc_report_stuff;
  logic [NUM_SUBSTREAMS-1:0][STUFF_W-1:0] stuff_share;
  logic stuff_load;

  // COMMIT CONDITIONS
  logic words_past_end;
  logic [7:0] words_past_end_at;
  logic [7:0] words_past_end_q;
  logic words_ready;
  logic record_free;
  logic commit_next;
  logic commit_stop;
  logic parse_failed;  // group just parsed is in error
  logic word_wait;

  // RECORD FIFO
  hsr_group_t record_parsed;
  hsr_group_t record_error;
  hsr_group_t fifo_push_data;
  logic fifo_push;
  logic fifo_full;
  logic fifo_empty;
  logic [$clog2(GROUP_FIFO_DEPTH+1)-1:0] fifo_count;

  assign cfg = cfg_bank[line_parity];

  // LINE START
  // A line starts once min(need, B(L)) bits of its chunk have arrived. The receive buffer
  // decides the rule a cycle ahead, for the chunk that is its head in this cycle.
  assign start_ok = chunk_start_ok;

  // The chunk after the one just released can start in the parse cycle of the last group, two
  // cycles before its first commit, which is the rate model's decision latency. A row in error
  // skips the start rule.
  assign enter_error = (state == ST_IDLE) && chunk_valid && (row_error || pad_pulse) &&
      !chunk_row_first && !aborting && !chunk_drop;
  assign start_idle = (state == ST_IDLE) && start_ok && !rc_drain &&
      !((row_error || pad_pulse) && !chunk_row_first) && !aborting && !chunk_drop;
  assign start_overlap = (state == ST_PARSE) && group_ctx.line_last && start_ok && !aborting &&
      !chunk_drop;

  // A frame abort of the frame of the last line taken returns the front to its reset state once
  // no group is left between the rate model's decision and report, which takes at most the
  // parse cycle of a group. No group is committed meanwhile, so the rate model's queue of
  // groups in flight ends empty. The line taken stays that of the abandoned frame until the
  // reset, and the last group of an older frame's line, parsed while that line started, is kept
  // and pushed. An abort of another frame leaves the front alone.
  assign aborting = (flush && (line_parity == flush_parity)) || abort_hold;
  assign abort_reset = aborting && (state != ST_PARSE);
  assign group_keep = (group_ctx.parity != line_parity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_hold <= 1'b0;
    end else begin
      abort_hold <= aborting && !abort_reset;
    end
  end
  assign line_latch = start_idle || start_overlap || enter_error;

  // CONTROL
  assign words_total = words_total_q;
  assign word_bits_next = word_bits + LINE_BITS_W'(words_total) * LINE_BITS_W'(MUX_WORD_W);
  // The end test is formed for every word count and registered. The word and line counts
  // change at a commit or a line start, at least a cycle before the next commit, so the flops
  // hold the test of the current counts in every commit cycle and the count only picks one.
  for (genvar count = 0; count < 8; count++) begin : g_past_end
    assign words_past_end_at[count] = (17'(word_bits) + 17'(count * MUX_WORD_W)) > 17'(line_bits);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_past_end_q <= '0;
    end else begin
      words_past_end_q <= words_past_end_at;
    end
  end

  assign words_past_end = |(words_past_end_q & (8'd1 << words_total));
  assign words_ready = (words_avail >= 5'(words_total));
  assign record_free = !record_pending || !fifo_full;

  // Leaving the commit state either starts the next group or ends the parsed part of the line
  // on an error (syntax error, words past the chunk's end). The last group of a line is never
  // followed by a commit of the same line.
  assign parse_failed = !line_first_commit && error_s1;
  assign commit_stop = (state == ST_COMMIT) && record_free &&
      (parse_failed || words_past_end || pad_stop) && !aborting;
  // The last commit also waits for the whole chunk, whose padding is then known.
  assign commit_next = (state == ST_COMMIT) && record_free && !commit_stop && words_ready &&
      rc_decide_ready && (chunk_complete || !commit_last) && !aborting;
  assign commit_last = line_first_commit ? (cfg.groups == GROUP_IDX_W'(1)) :
      (group_index == cfg.groups - GROUP_IDX_W'(2));
  // The first commit of a line waits on the fetch pipeline, never on the
  // link, because the start rule already holds more than its six words.
  assign word_wait = (state == ST_COMMIT) && !line_first_commit && !parse_failed &&
      !words_past_end && !words_ready;

  // PADDING CHECK
  // The bits behind the last word taken are checked through the receive buffer's last one bit,
  // and the bits behind the last element in each funnel in its report. A nonzero padding makes
  // the line's last group a slice error, and the rest of the slice row follows it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_tail <= 1'b0;
    end else if (commit_next && commit_last) begin
      pad_tail <= chunk_pad_any && (chunk_pad_last >= word_bits_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_error <= 1'b0;
      pad_pulse <= 1'b0;
    end else if (abort_reset && !group_keep) begin
      pad_error <= 1'b0;
      pad_pulse <= 1'b0;
    end else begin
      pad_pulse <= report_cycle && group_ctx.line_last && !error_s1 && (pad_tail || pad_residue);
      if (report_cycle) begin
        pad_error <= group_ctx.line_last && !error_s1 && (pad_tail || pad_residue);
      end
    end
  end

  // A line already started in the same slice row stops at its first commit.
  assign pad_stop = pad_error && line_first_commit && !line_row_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      line_parity       <= 1'b0;
      line_row_first    <= 1'b0;
      line_frame_first  <= 1'b0;
      line_bits         <= '0;
      line_open         <= 1'b0;
      row_error         <= 1'b0;
      group_index       <= '0;
      line_first_commit <= 1'b0;
      word_bits         <= '0;
      slice_err         <= 1'b0;
    end else begin
      slice_err <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (enter_error) begin
            state <= ST_ERROR;
          end else if (start_idle) begin
            state <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          line_first_commit <= 1'b1;
          state             <= ST_COMMIT;
        end
        ST_COMMIT: begin
          if (commit_stop) begin
            group_index <= line_first_commit ? '0 : group_index + 1'b1;
            state       <= ST_ERROR;
            if (!parse_failed) begin
              row_error <= 1'b1;
            end
            if (!parse_failed && !pad_stop) begin
              slice_err <= 1'b1;
            end
          end else if (commit_next) begin
            line_first_commit <= 1'b0;
            word_bits         <= word_bits + LINE_BITS_W'(words_total) * LINE_BITS_W'(MUX_WORD_W);
            group_index       <= line_first_commit ? '0 : group_index + 1'b1;
            state             <= ST_PARSE;
            // A damaged chunk fails the slice's next line from its first group. The error is
            // cleared again when that line opens a new slice row.
            if (commit_last && chunk_damaged) begin
              row_error <= 1'b1;
            end
          end
        end
        ST_PARSE: begin
          if (|parse_error) begin
            row_error <= 1'b1;
            slice_err <= 1'b1;
          end
          state <= ST_REPORT;
        end
        ST_REPORT: begin
          // The line started in the parse cycle takes the error path if this group failed or
          // its chunk was damaged.
          if (!group_ctx.line_last) begin
            state <= ST_COMMIT;
          end else if (!line_open) begin
            state <= ST_IDLE;
          end else if (row_error) begin
            state <= ST_ERROR;
          end else begin
            line_first_commit <= 1'b1;
            state             <= ST_COMMIT;
          end
        end
        ST_ERROR: begin
          if (!fifo_full && !record_pending) begin
            if (group_index == cfg.groups - 1'b1) begin
              state <= ST_END;
            end else begin
              group_index <= group_index + 1'b1;
            end
          end
        end
        ST_END: begin
          if (chunk_done) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase

      if (chunk_done) begin
        line_open <= 1'b0;
      end

      // The padding error belongs to the row of the line before any line opened since.
      if (pad_pulse) begin
        slice_err <= 1'b1;
        if (!(line_open && line_row_first)) begin
          row_error <= 1'b1;
        end
      end

      // A parse error of the last group belongs to the old row when the new line starts one.
      if (line_latch) begin
        line_parity      <= chunk_parity;
        line_row_first   <= chunk_row_first;
        line_frame_first <= chunk_frame_first;
        line_bits        <= chunk_end_bits;
        line_open        <= 1'b1;
        group_index      <= '0;
        word_bits        <= '0;
        if (chunk_row_first) begin
          row_error <= 1'b0;
        end
      end

      if (abort_reset) begin
        state             <= ST_IDLE;
        line_open         <= 1'b0;
        row_error         <= 1'b0;
        group_index       <= '0;
        line_first_commit <= 1'b0;
        word_bits         <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ctx <= '0;
    end else if (commit_next) begin
      group_ctx <= '{
          line_first: line_first_commit,
          line_last: commit_last,
          row_first: line_row_first,
          frame_first: line_frame_first && line_first_commit,
          parity: line_parity
      };
    end
  end

  // ST_REPORT always follows ST_PARSE and nothing else.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_cycle <= 1'b0;
    end else begin
      report_cycle <= (state == ST_PARSE);
    end
  end

  // A chunk is released with the commit of its last group, which takes its last words, or at
  // the end of a line in error once the rate model has run to the line end. The records carry
  // their own line context, so the next chunk can start behind them.
  assign chunk_done = (commit_next && commit_last) ||
      ((state == ST_END) && record_free && !rc_drain && !aborting);
  assign funnel_clear = (state == ST_LOAD) || (report_cycle && group_ctx.line_last && line_open);
  assign consume_en = report_cycle && !error_s1;
  assign refill_en = commit_next;

  // WORDS
  hsr_dec_wordq #(
      .WORDS_OUT(WORDS_OUT)
  ) u_wordq (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (chunk_done),
      .flush          (aborting || chunk_drop),
      .beat_avail     (beat_avail),
      .next_beat_avail(next_beat_avail),
      .beat_req       (beat_req),
      .beat_fetch     (beat_fetch),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .words          (words),
      .words_avail    (words_avail),
      .pop            (commit_next),
      .pop_count      (words_total)
  );

  // Substream s takes the words after those of substreams 0 .. s-1, at most
  // two each, so the second substream starts at word 0 to 2 and the third at
  // word 0 to 4.
  function automatic logic [1:0][MUX_WORD_W-1:0] word_pair(
      input logic [WORDS_OUT-1:0][MUX_WORD_W-1:0] queue, input logic [2:0] first);
    case (first)
      3'd0:    return {queue[1], queue[0]};
      3'd1:    return {queue[2], queue[1]};
      3'd2:    return {queue[3], queue[2]};
      3'd3:    return {queue[4], queue[3]};
      default: return {queue[5], queue[4]};
    endcase
  endfunction

  always_comb begin
    funnel_words[0] = word_pair(words, 3'd0);
    funnel_words[1] = word_pair(words, 3'(word_need[0]));
    funnel_words[2] = word_pair(words, word_first_q);
  end

  // WORD SUMS
  // The word count of the commit and the first word of substream 2 are registered beside the
  // requests, so that the commit starts at flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_first_q  <= '0;
      words_total_q <= '0;
    end else begin
      word_first_q  <= 3'(need_next[0]) + 3'(need_next[1]);
      words_total_q <= 3'(need_next[0]) + 3'(need_next[1]) + 3'(need_next[2]);
    end
  end

  // FUNNELS
  for (genvar ss = 0; ss < NUM_SUBSTREAMS; ss++) begin : g_funnel
    hsr_dec_funnel #(
        .FUNNEL_W (FUNNEL_W),
        .FILL_W   (FILL_W),
        .SUBSTREAM(ss)
    ) u_funnel (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (funnel_clear),
        .lmax       (cfg.lmax[ss]),
        .consume_en (consume_en),
        .consume_len(content_len_s1[ss]),
        .stuff_load (stuff_load),
        .stuff_total(rc_report_stuff),
        .refill_en  (refill_en),
        .stuff_len  (stuff_s2[ss]),
        .words      (funnel_words[ss]),
        .word_need  (word_need[ss]),
        .need_next  (need_next[ss]),
        .rest       (funnel_rest[ss]),
        .head       (funnel_head[ss]),
        .fill       (funnel_fill[ss])
    );
  end

  // RATE CONTROL
  assign rc_line_start = start_idle || start_overlap;
  assign rc_decide_en = commit_next ||
      (rc_drain && !rc_drain_report && rc_decide_ready && !aborting);
  assign rc_decide_flat = !rc_drain && !line_first_commit && (mode_s1 != MODE_COARSE) && flat_s1;
  // A group in error is still reported, with no content, so that the rate
  // model holds no group between decision and report when the line is dropped.
  assign rc_report_en = report_cycle || (rc_drain && rc_drain_report);
  assign rc_report_con = report_cycle ? GROUP_BITS_W'(report_len_s1[0]) +
      GROUP_BITS_W'(report_len_s1[1]) + GROUP_BITS_W'(report_len_s1[2]) : '0;

  /* verilator lint_off PINCONNECTEMPTY */
  hsr_rate_ctrl u_rate_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_bank     (cfg_bank),
      .cfg_parity   (rc_parity),
      .line_start   (rc_line_start),
      .row_start    (chunk_row_first),
      .decide_ready (rc_decide_ready),
      .decide_en    (rc_decide_en),
      .decide_flat  (rc_decide_flat),
      .decide_qp    (rc_decide_qp),
      .decide_coarse(rc_decide_coarse),
      .prev_qp      (),
      .report_en    (rc_report_en),
      .report_con   (rc_report_con),
      .report_stuff (rc_report_stuff)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rc_parity = line_open ? line_parity : chunk_parity_q;

  // The rate model only starts a line once the last one is complete. A line
  // dropped on an error is therefore run to its end with empty groups.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_drain        <= 1'b0;
      rc_drain_report <= 1'b0;
      rc_drain_index  <= '0;
    end else if (abort_reset) begin
      rc_drain        <= 1'b0;
      rc_drain_report <= 1'b0;
    end else if (commit_stop) begin
      rc_drain        <= 1'b1;
      rc_drain_report <= 1'b0;
      rc_drain_index  <= line_first_commit ? '0 : group_index + 1'b1;
    end else if (rc_drain) begin
      if (rc_drain_report) begin
        rc_drain_report <= 1'b0;
        if (rc_drain_index == cfg.groups - 1'b1) begin
          rc_drain <= 1'b0;
        end else begin
          rc_drain_index <= rc_drain_index + 1'b1;
        end
      end else if (rc_decide_ready) begin
        rc_drain_report <= 1'b1;
      end
    end
  end

  // STUFFING SPLIT
  // Substreams 1 and 2 take floor(u / 3) each and substream 0 the rest, read from a table of
  // the 64 values so that the split adds no arithmetic behind the rate model.
  typedef logic [2**STUFF_W-1:0][NUM_SUBSTREAMS-1:0][STUFF_W-1:0] stuff_table_t;

  function automatic stuff_table_t stuff_split_table();
    for (int total = 0; total < 2 ** STUFF_W; total++) begin
      stuff_split_table[total][0] = STUFF_W'(total - 2 * (total / 3));
      stuff_split_table[total][1] = STUFF_W'(total / 3);
      stuff_split_table[total][2] = STUFF_W'(total / 3);
    end
  endfunction

  localparam stuff_table_t STUFF_SPLIT = stuff_split_table();

  // The funnels take the share with the content drop, or zero at the line start.
  assign stuff_load  = funnel_clear || report_cycle;
  assign stuff_share = (report_cycle && !error_s1) ? STUFF_SPLIT[rc_report_stuff] : '0;

  // PARSE AND RECORDS
  hsr_dec_parse #(
      .FUNNEL_W(FUNNEL_W)
  ) u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_comp_bits  (cfg.comp_bits),
      .clear          (funnel_clear),
      .funnel_head    (funnel_head),
      .decide_en      (commit_next),
      .decide_qp      (rc_decide_qp),
      .decide_coarse  (rc_decide_coarse),
      .parse_en       (state == ST_PARSE),
      .parse_error    (parse_error),
      .parse_len      (parse_len),
      .mode_s1        (mode_s1),
      .flat_s1        (flat_s1),
      .error_s1       (error_s1),
      .content_len_s1 (content_len_s1),
      .report_len_s1  (report_len_s1),
      .report_en      (state == ST_REPORT),
      .stuff_share    (stuff_share),
      .stuff_total    (rc_report_stuff),
      .pad_residue    (pad_residue),
      .ctx_line_first (group_ctx.line_first),
      .ctx_line_last  (group_ctx.line_last),
      .ctx_row_first  (group_ctx.row_first),
      .ctx_frame_first(group_ctx.frame_first),
      .ctx_parity     (group_ctx.parity),
      .pad_error      (pad_error),
      .record         (record_parsed)
  );

  // STUFFING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stuff_s2 <= '0;
    end else if (stuff_load) begin
      stuff_s2 <= funnel_clear ? '0 : stuff_share;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending <= 1'b0;
    end else if (abort_reset && !group_keep) begin
      record_pending <= 1'b0;
    end else if (state == ST_REPORT) begin
      record_pending <= 1'b1;
    end else if (!fifo_full) begin
      record_pending <= 1'b0;
    end
  end

  // RECORDS
  always_comb begin
    record_error             = '0;
    record_error.mode        = MODE_DPCM;
    record_error.line_first  = (group_index == '0);
    record_error.line_last   = (group_index == cfg.groups - 1'b1);
    record_error.row_first   = line_row_first;
    record_error.frame_first = line_frame_first && (group_index == '0);
    record_error.parity      = line_parity;
    record_error.error       = 1'b1;
  end

  assign fifo_push = !fifo_full &&
      (record_pending ? (!aborting || group_keep) : ((state == ST_ERROR) && !aborting));
  assign fifo_push_data = record_pending ? record_parsed : record_error;

  // A frame abort drops the records of the abandoned frame from the group FIFO, so it is built
  // here rather than on hsr_fifo. They are the newest ones, behind any record of an older frame.
  localparam int unsigned GROUP_PTR_W = $clog2(GROUP_FIFO_DEPTH);
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP_FIFO_DEPTH + 1);

  hsr_group_t group_entry[GROUP_FIFO_DEPTH];
  logic [GROUP_PTR_W-1:0] group_wr_index;
  logic [GROUP_PTR_W-1:0] group_rd_index;
  logic fifo_pop;
  logic [GROUP_CNT_W-1:0] group_kept;  // records older than the abandoned frame
  logic [GROUP_CNT_W-1:0] group_count_drop;  // count after the drop, this cycle's moves included

  assign fifo_pop = grp_valid && grp_ready;

  always_comb begin
    group_kept = '0;
    for (int i = 0; i < GROUP_FIFO_DEPTH; i++) begin
      logic [GROUP_PTR_W-1:0] position;  // place in the FIFO, 0 for the head
      position = GROUP_PTR_W'(i) - group_rd_index;
      if ((GROUP_CNT_W'(position) < fifo_count) && (group_entry[i].parity != line_parity)) begin
        group_kept = group_kept + 1'b1;
      end
    end
  end

  assign group_count_drop = group_kept + GROUP_CNT_W'(fifo_push) -
      GROUP_CNT_W'(fifo_pop && (grp.parity != line_parity));
  assign fifo_full = (fifo_count == ($clog2(GROUP_FIFO_DEPTH + 1))'(GROUP_FIFO_DEPTH));
  assign fifo_empty = (fifo_count == '0);
  assign grp = group_entry[group_rd_index];

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      group_entry[group_wr_index] <= fifo_push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_wr_index <= '0;
      group_rd_index <= '0;
      fifo_count     <= '0;
    end else if (abort_reset) begin
      group_rd_index <= group_rd_index + GROUP_PTR_W'(fifo_pop);
      group_wr_index <= group_rd_index + GROUP_PTR_W'(fifo_pop) + GROUP_PTR_W'(group_count_drop);
      fifo_count     <= group_count_drop;
    end else begin
      if (fifo_push) begin
        group_wr_index <= group_wr_index + 1'b1;
      end
      if (fifo_pop) begin
        group_rd_index <= group_rd_index + 1'b1;
      end
      fifo_count <= fifo_count + ($clog2(
          GROUP_FIFO_DEPTH + 1
      ))'(fifo_push) - ($clog2(
          GROUP_FIFO_DEPTH + 1
      ))'(fifo_pop);
    end
  end

  assign grp_valid = !fifo_empty;

endmodule
