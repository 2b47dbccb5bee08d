// Assertions of the decoder front, bound to every hsr_dec_front.
module hsr_dec_front_chk
  import hsr_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            line_parity,
    input logic                                            line_latch,
    input logic                                            chunk_drop,
    input logic       [               3:0]                 group_parities,
    input logic       [               1:0]                 group_rd_index,
    input logic                                            push_parity,
    input logic                                            grp_valid,
    input logic                                            grp_ready,
    input hsr_group_t                                      grp,
    input logic                                            chunk_valid,
    input logic                                            chunk_done,
    input logic                                            beat_req,
    input logic                                            beat_avail,
    input logic                                            next_beat_avail,
    input logic                                            fifo_push,
    input logic                                            push_line_first,
    input logic                                            push_row_first,
    input logic                                            push_error,
    input logic                                            fifo_full,
    input logic       [               2:0]                 fifo_count,
    input logic                                            rc_decide_en,
    input logic                                            rc_decide_ready,
    input logic                                            rc_report_en,
    input logic                                            parse_valid,
    input logic       [NUM_SUBSTREAMS-1:0]                 parse_error,
    input logic       [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] parse_len,
    input logic       [NUM_SUBSTREAMS-1:0][           7:0] funnel_fill,
    input logic                                            refill_en,
    input logic       [NUM_SUBSTREAMS-1:0][   STUFF_W-1:0] stuff_len,
    input logic       [NUM_SUBSTREAMS-1:0][           7:0] funnel_rest,
    input logic       [NUM_SUBSTREAMS-1:0][           1:0] word_need,
    input logic       [               2:0]                 word_first,
    input logic       [               2:0]                 words_total,
    input logic       [NUM_SUBSTREAMS-1:0][ELEM_LEN_W-1:0] lmax,
    input logic                                            commit_state,
    input logic                                            report_cycle_exact,
    input logic                                            past_end_exact,
    input logic       [               4:0]                 words_avail,
    input logic                                            word_wait,
    input logic                                            first_words_wait,
    input logic                                            rc_line_start,
    input logic                                            start_overlap,
    input logic                                            rc_drain,
    input logic                                            record_push,
    input logic                                            record_line_first,
    input logic                                            record_wait,
    input logic                                            start_missed,
    input logic                                            damaged_release,
    input logic                                            aborting,
    input logic                                            abort_reset
);

  // The reset is asynchronous in the design and only disables the properties here.
  /* verilator lint_off SYNCASYNCNET */

  int unsigned word_wait_cycles;

  report_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) report_cycle_exact);

  // The registered end test must be that of the current word and line counts in a commit.
  past_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) past_end_exact);

  // REGISTERED REQUEST MODEL
  // Each funnel registers its fill after the stuffing and its word request; in the commit state
  // they must equal the direct forms.
  for (genvar ss = 0; ss < NUM_SUBSTREAMS; ss++) begin : g_request
    logic [7:0] chk_rest;
    logic [1:0] chk_need;

    always_comb begin
      chk_rest = funnel_fill[ss] - 8'(stuff_len[ss]);
      chk_need = 2'd0;
      if (chk_rest < 8'(lmax[ss])) begin
        chk_need = 2'd1;
        if (chk_rest + 8'(MUX_WORD_W) < 8'(lmax[ss])) chk_need = 2'd2;
      end
    end

    rest_a :
    assert property (@(posedge clk) disable iff (!rst_n) funnel_rest[ss] == chk_rest);

    word_need_a :
    assert property (@(posedge clk) disable iff (!rst_n) commit_state |-> word_need[ss] == chk_need);

    // A refill leaves at least lmax bits, which is why a refill registers no request.
    refill_covers_lmax_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        refill_en |=> funnel_fill[ss] >= 8'(lmax[ss]));
  end

  // The registered word sums must equal those of the registered requests.
  word_sums_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_first == 3'(word_need[0]) + 3'(word_need[1]) &&
      words_total == 3'(word_need[0]) + 3'(word_need[1]) + 3'(word_need[2]));

  // GROUP STREAM
  // A frame abort empties the group FIFO, and the back end drops the frame at the same time.
  grp_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_ready && !abort_reset |=> grp_valid && $stable(
      grp
  ));

  grp_fifo_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full);

  grp_fifo_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'd4);

  // DAMAGED CHUNK
  // The line after a chunk with a wrong tlast or tkeep is fill from its first group, unless it
  // opens a new slice row.
  logic damage_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      damage_pending <= 1'b0;
    end else if (abort_reset) begin
      damage_pending <= 1'b0;
    end else if (damaged_release) begin
      damage_pending <= 1'b1;
    end else if (fifo_push && push_line_first) begin
      damage_pending <= 1'b0;
    end
  end

  damaged_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      damage_pending && fifo_push && push_line_first && !push_row_first |-> push_error);

  // RECEIVE BUFFER
  // In the release cycle the read is the first beat of the next chunk.
  beat_req_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_req |-> (chunk_done ? next_beat_avail : beat_avail));

  chunk_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_done |-> chunk_valid);

  // GROUP RATE
  // Parsed records leave at most three cycles apart, across line starts too, unless the input
  // or the back held the front: the next chunk missing or short of its start rule in the parse
  // cycle of the last group, a wait for words after the line start, a full group FIFO, a
  // slice row in error, or a frame abort. A first commit that waits for the chunk's first beat,
  // which reached the receive buffer too late for its prefetch, waits on the link as well.
  logic [1:0] record_gap;  // cycles since the last parsed record, saturating at 3
  logic record_seen;
  logic record_excused;
  logic late_start;  // from a missed start or an abort up to the first record of the next line
  logic release_unfetched;  // the release in the last cycle found no prefetched beat
  logic line_overlap;  // the line started in the parse cycle of the last one
  logic first_beat_late;  // and its first beat was not prefetched
  logic first_beat_wait;
  logic record_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_unfetched <= 1'b0;
      line_overlap      <= 1'b0;
      first_beat_late   <= 1'b0;
    end else begin
      release_unfetched <= chunk_done && !beat_req;
      if (abort_reset) begin
        line_overlap    <= 1'b0;
        first_beat_late <= 1'b0;
      end else if (rc_line_start) begin
        line_overlap    <= start_overlap;
        first_beat_late <= start_overlap && release_unfetched;
      end
    end
  end

  assign first_beat_wait = first_words_wait && first_beat_late;

  // A line started in overlap waits for words at its first commit only when its first beat
  // missed the prefetch. That beat is then read in the parse cycle and the second in the
  // report, so the wait is a single cycle.
  overlap_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_words_wait && line_overlap |-> first_beat_late);

  first_beat_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat_wait && !aborting |=> !first_words_wait);

  // A wait in the cycle of a push delays the next record. The late start ends with the push of
  // the line's first record.
  assign record_hold = record_wait || start_missed || first_beat_wait ||
      (late_start && !(record_push && record_line_first));

  // The front is back in its reset state within two cycles of the abort.
  abort_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> ##[0:1] abort_reset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_start <= 1'b0;
    end else if (start_missed || abort_reset) begin
      late_start <= 1'b1;
    end else if (record_push && record_line_first) begin
      late_start <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_gap     <= '0;
      record_seen    <= 1'b0;
      record_excused <= 1'b0;
    end else if (record_push) begin
      record_gap     <= 2'd1;
      record_seen    <= 1'b1;
      record_excused <= record_hold;
    end else begin
      if (record_gap != 2'd3) begin
        record_gap <= record_gap + 1'b1;
      end
      record_excused <= record_excused || record_hold;
    end
  end

  group_rate_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_seen && record_gap == 2'd3 && !record_excused && !record_hold |-> record_push);

  // RATE MODEL
  decide_a :
  assert property (@(posedge clk) disable iff (!rst_n) rc_decide_en |-> rc_decide_ready);

  // A dropped line is run to its end in the rate model before the next line.
  line_start_after_drain_a :
  assert property (@(posedge clk) disable iff (!rst_n) rc_line_start |-> !rc_drain);

  report_after_parse_a :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |=> rc_report_en);

  // FUNNELS
  // The element must lie inside the funnel when it is parsed, and the
  // stuffing share inside what is left after the content.
  for (genvar ss = 0; ss < NUM_SUBSTREAMS; ss++) begin : g_fill
    fill_covers_element_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        parse_valid && !(|parse_error) |-> 8'(parse_len[ss]) <= funnel_fill[ss]);

    fill_covers_stuffing_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        refill_en |-> 8'(stuff_len[ss]) <= funnel_fill[ss]);

    fill_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) funnel_fill[ss] <= 8'd128);
  end

  words_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) words_avail <= 5'd16);

  // LINK
  // A wait for words after the start rule means the link fell behind the
  // start rule. It is a warning so that the top-level tests can count it.
  word_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) !word_wait)
  else $warning("hsr_dec_front word wait after line start");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_wait_cycles <= 0;
    end else if (word_wait) begin
      word_wait_cycles <= word_wait_cycles + 1;
    end
  end

  // FRAME ABORT
  // An abort of the frame of the front's line drops that frame's records from the group FIFO
  // and keeps the older ones. The front pushes none of its records meanwhile, and never takes
  // a line from a chunk that the abort drops.
  function automatic logic [2:0] records_of(input logic [3:0] parities, input logic [1:0] head,
                                            input logic [2:0] count, input logic want);
    logic [2:0] total = '0;
    for (int i = 0; i < 4; i++) begin
      if (3'(2'(i - head)) < count && parities[i] == want) total = total + 1'b1;
    end
    return total;
  endfunction

  logic [2:0] older_next;  // records of older frames after this cycle's push and pop

  always_comb begin
    older_next = records_of(group_parities, group_rd_index, fifo_count, !line_parity);
    if (grp_valid && grp_ready && grp.parity != line_parity) older_next = older_next - 1'b1;
    if (fifo_push && push_parity != line_parity) older_next = older_next + 1'b1;
  end

  abort_drops_records_a :
  assert property (@(posedge clk) disable iff (!rst_n) abort_reset |=> records_of(
      group_parities, group_rd_index, fifo_count, $past(line_parity)
  ) == '0);

  abort_keeps_records_a :
  assert property (@(posedge clk) disable iff (!rst_n) abort_reset |=> fifo_count == $past(
      older_next
  ));

  abort_no_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborting && fifo_push |-> push_parity != line_parity);

  abort_no_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_drop |-> !line_latch);

endmodule

bind hsr_dec_front hsr_dec_front_chk u_hsr_dec_front_chk (
    .clk(clk),
    .rst_n(rst_n),
    .line_parity(line_parity),
    .line_latch(line_latch),
    .chunk_drop(chunk_drop),
    .group_parities({
      group_entry[3].parity, group_entry[2].parity, group_entry[1].parity, group_entry[0].parity
    }),
    .group_rd_index(group_rd_index),
    .push_parity(fifo_push_data.parity),
    .grp_valid(grp_valid),
    .grp_ready(grp_ready),
    .grp(grp),
    .chunk_valid(chunk_valid),
    .chunk_done(chunk_done),
    .beat_req(beat_req),
    .beat_avail(beat_avail),
    .next_beat_avail(next_beat_avail),
    .fifo_push(fifo_push),
    .push_line_first(fifo_push_data.line_first),
    .push_row_first(fifo_push_data.row_first),
    .push_error(fifo_push_data.error),
    .fifo_full(fifo_full),
    .fifo_count(fifo_count),
    .rc_decide_en(rc_decide_en),
    .rc_decide_ready(rc_decide_ready),
    .rc_report_en(rc_report_en),
    .parse_valid(state == ST_PARSE),
    .parse_error(parse_error),
    .parse_len(parse_len),
    .funnel_fill(funnel_fill),
    .refill_en(refill_en),
    .stuff_len(stuff_s2),
    .funnel_rest(funnel_rest),
    .word_need(word_need),
    .word_first(word_first_q),
    .words_total(words_total_q),
    .lmax(cfg.lmax),
    .commit_state(state == ST_COMMIT),
    .report_cycle_exact(report_cycle == (state == ST_REPORT)),
    .past_end_exact((state != ST_COMMIT) || (words_past_end_q == words_past_end_at)),
    .words_avail(words_avail),
    .word_wait(word_wait),
    .first_words_wait((state == ST_COMMIT) && line_first_commit && !words_past_end && !words_ready),
    .rc_line_start(rc_line_start),
    .start_overlap(start_overlap),
    .rc_drain(rc_drain),
    .record_push(fifo_push && record_pending),
    .record_line_first(group_ctx.line_first),
    .record_wait       ((state == ST_ERROR) || (state == ST_END) || word_wait ||
                        ((state == ST_COMMIT) && !record_free) || (record_pending && fifo_full) ||
                        rc_drain || aborting ||
                        ((state == ST_COMMIT) && commit_last && !chunk_complete)),
    .damaged_release(commit_next && commit_last && chunk_damaged),
    .aborting(aborting),
    .abort_reset(abort_reset),
    .start_missed((state == ST_PARSE) && group_ctx.line_last && !start_ok)
);
