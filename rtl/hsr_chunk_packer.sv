// Chunk packer: sends the chunks of every line in slice order on the chunk stream.
module hsr_chunk_packer
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned OUT_DEPTH  = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  hsr_cfg_t                                     cfg_bank       [2],
    // rate buffers
    input  logic     [  NUM_SLICES-1:0]                  chunk_valid,
    input  logic     [  NUM_SLICES-1:0][LINE_BITS_W-1:0] chunk_bits,
    input  logic     [  NUM_SLICES-1:0]                  chunk_first,
    input  logic     [  NUM_SLICES-1:0]                  chunk_bank,
    output logic     [  NUM_SLICES-1:0]                  beat_req,
    input  logic     [  NUM_SLICES-1:0]                  beat_gnt,
    input  logic     [  NUM_SLICES-1:0]                  beat_valid,
    input  logic     [  NUM_SLICES-1:0][CHUNK_BUS_W-1:0] beat_data,
    // frame cut short by an early frame start
    input  logic                                         frame_cut,
    input  logic                                         frame_cut_bank,
    input  logic     [    HEIGHT_W-1:0]                  frame_cut_lines,
    // chunk stream
    output logic                                         m_axis_tvalid,
    input  logic                                         m_axis_tready,
    output logic     [ CHUNK_BUS_W-1:0]                  m_axis_tdata,
    output logic     [CHUNK_KEEP_W-1:0]                  m_axis_tkeep,
    output logic                                         m_axis_tlast,
    output logic                                         m_axis_tuser,
    // frame end
    output logic     [             1:0]                  bank_release,
    output logic                                         frame_done
);

  localparam int unsigned SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned BEATS_W = LINE_BITS_W - $clog2(CHUNK_BUS_W) + 1;
  localparam int unsigned LANE_W = $clog2(CHUNK_KEEP_W);
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BIT_IDX_W = $clog2(CHUNK_BUS_W);
  localparam int unsigned SEED_SLICE_W = 4;  // seed = 16 x line + slice
  localparam int unsigned SEED_W = HEIGHT_W + SEED_SLICE_W;
  localparam int unsigned FIELD_SPAN_W = CHUNK_BUS_W + CRC_W;
  localparam int unsigned SELECT_COPIES = 4;
  localparam int unsigned SELECT_PART_W = CHUNK_BUS_W / SELECT_COPIES;

  typedef struct packed {
    logic                    frame_end;
    logic                    bank;
    logic                    user;
    logic                    last;
    logic [CHUNK_KEEP_W-1:0] keep;
    logic [CHUNK_BUS_W-1:0]  data;
  } out_beat_t;

  // FRAME CUT
  // A cut frame ends after the line count that the splitter reports. The report comes
  // after the frame's last line has left the splitter, often after its last chunk has
  // been sent, so the frame is closed once the count is reached and its beats have left.
  // No chunk starts in the meantime.
  logic [            1:0]               cut_valid;
  logic [            1:0][HEIGHT_W-1:0] cut_lines;
  logic                                 open;  // a frame has chunks out and no end yet
  logic                                 open_bank;
  logic [   HEIGHT_W-1:0]               ended_lines;  // lines whose last chunk has started
  logic                                 cut_reached;
  logic                                 close;
  logic                                 close_pending;

  // CHUNK START
  // The line count restarts at the first chunk of slice 0 in a frame, and the
  // frame ends with the chunk of the last slice on its last line.
  logic [    SLICE_W-1:0]               slice;
  logic [   HEIGHT_W-1:0]               line;
  logic                                 busy;
  logic                                 start;
  logic                                 start_bank;
  logic                                 start_first;
  logic [   HEIGHT_W-1:0]               start_line;
  logic [LINE_BITS_W-1:0]               start_bits;
  logic                                 start_last_slice;
  logic                                 start_frame_end;
  logic [    BEATS_W-1:0]               start_beats;
  logic [       LANE_W:0]               start_last_bytes;

  assign cut_reached = open && cut_valid[open_bank] && (ended_lines == cut_lines[open_bank]);
  assign start = !busy && !cut_reached && !close_pending && chunk_valid[slice];
  assign start_bits = chunk_bits[slice];
  assign start_bank = chunk_bank[slice];
  assign start_first = chunk_first[slice] && (slice == '0);
  assign start_line = start_first ? '0 : line;
  assign start_last_slice = (SLICE_CNT_W'(slice) + 1'b1) == cfg_bank[start_bank].slices;
  assign start_frame_end = start_last_slice
                        && ((start_line + 1'b1) == cfg_bank[start_bank].frame_height);
  assign start_beats = BEATS_W'((32'(start_bits) + CHUNK_BUS_W - 1) >> $clog2(CHUNK_BUS_W));
  assign start_last_bytes = (start_bits[$clog2(
      CHUNK_BUS_W
  )-1:3] == '0 && start_bits[2:0] == '0) ?
      (LANE_W + 1)'(CHUNK_KEEP_W) : (LANE_W + 1)'((32'(start_bits[$clog2(
      CHUNK_BUS_W
  )-1:0]) + 7) >> 3);

  // CRC FIELD PLACE
  // The field covers chunk bits B - 32 to B - 1. It starts in the last beat, or in the one
  // before when B - 32 lies in the last 31 bits of a beat.
  logic [BIT_IDX_W-1:0] start_field_offset;
  logic                 start_crc_en;
  logic                 start_straddle;
  logic [  BIT_IDX_W:0] start_field_shift;
  logic [   SEED_W-1:0] start_seed;

  assign start_crc_en = cfg_bank[start_bank].crc_en;
  assign start_field_offset = start_bits[BIT_IDX_W-1:0] - BIT_IDX_W'(CRC_W);
  assign start_straddle = start_field_offset > BIT_IDX_W'(CHUNK_BUS_W - CRC_W);
  assign start_field_shift = {1'b0, start_bits[BIT_IDX_W-1:0] - 1'b1} + 1'b1;
  assign start_seed = {start_line, SEED_SLICE_W'(slice)};

  // BEAT REQUESTS
  logic [     BEATS_W-1:0] beats_left;
  logic [CHUNK_KEEP_W-1:0] last_keep;
  logic                    cur_bank;
  logic                    cur_user;
  logic                    cur_frame_end;
  logic                    cur_last_slice;
  logic [    HEIGHT_W-1:0] cur_line;
  logic                    cur_first_beat;
  logic                    cur_crc_en;
  logic                    cur_straddle;
  logic [   BIT_IDX_W-1:0] cur_field_offset;
  logic [     BIT_IDX_W:0] cur_field_shift;
  logic [      SEED_W-1:0] cur_seed;
  logic                    grant_field;
  logic                    grant_past_field;
  logic [     BIT_IDX_W:0] grant_kept;
  logic [ CHUNK_BUS_W-1:0] grant_kept_bits;
  logic [       OCC_W-1:0] occupancy;  // beats granted and not yet sent
  logic                    request;
  logic                    granted;
  logic                    grant_last;
  logic                    out_pop;

  assign request = busy && (occupancy < OCC_W'(OUT_DEPTH));
  assign granted = request && beat_gnt[slice];
  assign grant_last = granted && (beats_left == BEATS_W'(1));

  // Chunk bits of the beat that enter the CRC: all before the field's beat, the bits below the
  // field in it, none after it. Without the CRC the beat passes whole.
  assign grant_field = cur_crc_en && (beats_left == (cur_straddle ? BEATS_W'(2) : BEATS_W'(1)));
  assign grant_past_field = cur_crc_en && cur_straddle && (beats_left == BEATS_W'(1));
  assign grant_kept = grant_field ? {1'b0, cur_field_offset} :
      grant_past_field ? '0 : (BIT_IDX_W + 1)'(CHUNK_BUS_W);

  // Chunk bit i of a beat is tdata bit 8 x (i / 8) + 7 - (i mod 8). The mask is registered with
  // the grant, so that the returning beat meets only an AND before the CRC's XOR trees.
  always_comb begin
    for (int i = 0; i < CHUNK_BUS_W; i++) begin
      grant_kept_bits[8*(i/8)+7-(i%8)] = (BIT_IDX_W + 1)'(i) < grant_kept;
    end
  end

  always_comb begin
    beat_req = '0;
    beat_req[slice] = request;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice     <= '0;
      line      <= '0;
      busy      <= 1'b0;
      occupancy <= '0;
    end else begin
      if (start) busy <= 1'b1;
      else if (grant_last) busy <= 1'b0;
      if (grant_last) begin
        if (cur_last_slice) begin
          slice <= '0;
          line  <= cur_frame_end ? '0 : cur_line + 1'b1;
        end else begin
          slice <= slice + 1'b1;
          line  <= cur_line;
        end
      end
      occupancy <= occupancy + OCC_W'(granted) - OCC_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beats_left     <= start_beats;
      cur_bank       <= start_bank;
      cur_user       <= start_first;
      cur_frame_end  <= start_frame_end;
      cur_last_slice <= start_last_slice;
      cur_line       <= start_line;
      for (int lane = 0; lane < CHUNK_KEEP_W; lane++) begin
        last_keep[lane] <= (LANE_W + 1)'(lane) < start_last_bytes;
      end
      cur_first_beat   <= 1'b1;
      cur_crc_en       <= start_crc_en;
      cur_straddle     <= start_straddle;
      cur_field_offset <= start_field_offset;
      cur_field_shift  <= start_field_shift;
      cur_seed         <= start_seed;
    end else if (granted) begin
      beats_left     <= beats_left - 1'b1;
      cur_user       <= 1'b0;
      cur_first_beat <= 1'b0;
    end
  end

  // RETURN
  // The beat comes back in the cycle after its grant. The CRC steps over it here, and the beat
  // waits one cycle in the field stage for the result.
  logic                                     ret_valid;
  logic [      SLICE_W-1:0]                 ret_slice;
  logic                                     ret_frame_end;
  logic                                     ret_bank;
  logic                                     ret_user;
  logic                                     ret_last;
  logic [ CHUNK_KEEP_W-1:0]                 ret_keep;
  logic                                     ret_first_beat;
  logic                                     ret_crc_en;
  logic                                     ret_field;
  logic                                     ret_straddle;
  logic [      BIT_IDX_W:0]                 ret_field_shift;
  logic [       SEED_W-1:0]                 ret_seed;
  logic [  CHUNK_BUS_W-1:0]                 ret_data;
  logic [  CHUNK_BUS_W-1:0]                 ret_kept_bits;
  logic [  CHUNK_BUS_W-1:0]                 ret_masked;
  logic [SELECT_COPIES-1:0][NUM_SLICES-1:0] ret_select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ret_valid <= 1'b0;
    else ret_valid <= granted;
  end

  always_ff @(posedge clk) begin
    if (granted) begin
      ret_slice     <= slice;
      ret_frame_end <= cur_frame_end && (beats_left == BEATS_W'(1));
      ret_bank      <= cur_bank;
      ret_user      <= cur_user;
      ret_last      <= beats_left == BEATS_W'(1);
      ret_keep      <= (beats_left == BEATS_W'(1)) ? last_keep : '1;
    end
  end

  // The CRC's operands are taken on every cycle rather than with the grant, because the grant
  // comes late from the rate buffers and would reach a few hundred enables. Only their value
  // in a grant cycle is ever read.
  always_ff @(posedge clk) begin
    ret_first_beat  <= cur_first_beat;
    ret_crc_en      <= cur_crc_en;
    ret_field       <= grant_field;
    ret_straddle    <= cur_straddle;
    ret_kept_bits   <= grant_kept_bits;
    ret_field_shift <= cur_field_shift;
    ret_seed        <= cur_seed;
    ret_select      <= {SELECT_COPIES{NUM_SLICES'(1) << slice}};
  end

  // Each copy of the one-hot slice select drives a quarter of the beat, which keeps the select's
  // fan-out off the path into the CRC's XOR trees.
  always_comb begin
    ret_data = '0;
    for (int part = 0; part < SELECT_COPIES; part++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        ret_data[part*SELECT_PART_W+:SELECT_PART_W] |=
            beat_data[s][part*SELECT_PART_W+:SELECT_PART_W] & {SELECT_PART_W{ret_select[part][s]}};
      end
    end
  end

  assign ret_masked = ret_data & ret_kept_bits;

  // CHUNK CRC
  // Rows of the map that steps the register over one beat of zeros: bit k of the result is the
  // parity of the register bits that row k selects.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] zero_beat_rows();
    logic [CRC_W-1:0][CRC_W-1:0] rows;
    logic [CRC_W-1:0] state;
    rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      state = CRC_W'(1) << j;
      for (int bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin
        state = state[0] ? (state >> 1) ^ CRC_POLY_REFLECTED : state >> 1;
      end
      for (int k = 0; k < CRC_W; k++) rows[k][j] = state[k];
    end
    return rows;
  endfunction

  logic [  CRC_W-1:0] crc_state_in;
  logic [  CRC_W-1:0] crc_state_next;
  logic [  CRC_W-1:0] crc_state_q;
  logic [  CRC_W-1:0] crc_result_q;  // register after the field's beat
  logic               crc_zero_beat_q;  // one zero beat still to step, the field straddles
  logic [BIT_IDX_W:0] crc_field_shift_q;

  assign crc_state_in = ret_first_beat ? ~CRC_W'(ret_seed) : crc_state_q;

  hsr_crc_step u_crc_step (
      .crc_step_state(crc_state_in),
      .crc_step_beat (ret_masked),
      .crc_step_next (crc_state_next)
  );

  always_ff @(posedge clk) begin
    if (ret_valid && ret_crc_en) begin
      crc_state_q <= crc_state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid && ret_field) begin
      crc_result_q      <= crc_state_next;
      crc_zero_beat_q   <= ret_straddle;
      crc_field_shift_q <= ret_field_shift;
    end
  end

  // FIELD STAGE
  // When the field straddles, every bit of the last beat lies in the field, so the beat steps
  // as zeros: a fixed linear map of the register, applied here instead of waiting for the beat.
  localparam logic [CRC_W-1:0][CRC_W-1:0] ZERO_BEAT_ROWS = zero_beat_rows();

  logic                         field_valid;
  logic                         field_high;  // field bits of the last beat
  logic                         field_low;  // field bits of the beat before the last
  out_beat_t                    field_beat;
  logic      [       CRC_W-1:0] crc_zero_stepped;
  logic      [       CRC_W-1:0] crc_final;
  logic      [       CRC_W-1:0] crc_field_reversed;
  logic      [FIELD_SPAN_W-1:0] field_span;
  logic      [ CHUNK_BUS_W-1:0] field_chunk_bits;
  logic      [ CHUNK_BUS_W-1:0] field_tdata;
  out_beat_t                    asm_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) field_valid <= 1'b0;
    else field_valid <= ret_valid;
  end

  always_ff @(posedge clk) begin
    if (ret_valid) begin
      field_high <= ret_crc_en && ret_last;
      field_low <= ret_field && !ret_last;
      field_beat <= '{
          frame_end: ret_frame_end,
          bank: ret_bank,
          user: ret_user,
          last: ret_last,
          keep: ret_keep,
          data: ret_masked
      };
    end
  end

  always_comb begin
    for (int k = 0; k < CRC_W; k++) crc_zero_stepped[k] = ^(crc_result_q & ZERO_BEAT_ROWS[k]);
  end

  assign crc_final = crc_zero_beat_q ? crc_zero_stepped : crc_result_q;

  // Chunk bit B - 32 + j carries r[31 - j], r = ~crc_final. The span holds the last 32 chunk
  // bits of the beat before the last (span bits 0 to 31) and the whole last beat above them,
  // so the field starts at span bit B - 256 x (beats - 1).
  always_comb begin
    for (int j = 0; j < CRC_W; j++) crc_field_reversed[j] = !crc_final[CRC_W-1-j];
  end

  assign field_span = FIELD_SPAN_W'(crc_field_reversed) << crc_field_shift_q;

  always_comb begin
    field_chunk_bits = '0;
    if (field_high) field_chunk_bits = field_span[FIELD_SPAN_W-1:CRC_W];
    if (field_low) field_chunk_bits[CHUNK_BUS_W-1-:CRC_W] = field_span[CRC_W-1:0];
    for (int i = 0; i < CHUNK_BUS_W; i++) begin
      field_tdata[8*(i/8)+7-(i%8)] = field_chunk_bits[i];
    end
  end

  always_comb begin
    asm_beat      = field_beat;
    asm_beat.data = field_beat.data | field_tdata;
  end

  // OUTPUT BUFFER
  // The output register is loaded from the FIFO, or straight from the field stage while the
  // FIFO is empty, so m_axis comes from flops and a free register costs no cycle.
  logic                              out_valid_q;
  logic                              out_last_q;
  logic                              out_user_q;
  logic                              out_frame_end_q;
  logic                              out_bank_q;
  logic      [     CHUNK_KEEP_W-1:0] out_keep_q;
  logic      [      CHUNK_BUS_W-1:0] out_data_q;
  logic                              out_free;
  logic                              out_load;
  logic                              out_bypass;
  out_beat_t                         out_next;
  logic                              fifo_push;
  logic                              fifo_pop;
  out_beat_t                         fifo_head;
  logic                              fifo_full;
  logic                              fifo_empty;
  logic      [$clog2(OUT_DEPTH)-1:0] fifo_count;

  assign out_free   = !out_valid_q || m_axis_tready;
  assign fifo_pop   = out_free && !fifo_empty;
  assign out_bypass = out_free && fifo_empty && field_valid;
  assign fifo_push  = field_valid && !out_bypass;
  assign out_load   = fifo_pop || out_bypass;
  assign out_next   = fifo_empty ? asm_beat : fifo_head;

  hsr_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH - 1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(asm_beat),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q     <= 1'b0;
      out_last_q      <= 1'b0;
      out_user_q      <= 1'b0;
      out_frame_end_q <= 1'b0;
      out_bank_q      <= 1'b0;
    end else if (out_free) begin
      out_valid_q     <= out_load;
      out_last_q      <= out_load && out_next.last;
      out_user_q      <= out_load && out_next.user;
      out_frame_end_q <= out_load && out_next.frame_end;
      out_bank_q      <= out_next.bank;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_keep_q <= out_next.keep;
      out_data_q <= out_next.data;
    end
  end

  // CHUNK STREAM
  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata = out_data_q;
  assign m_axis_tkeep = out_keep_q;
  assign m_axis_tlast = out_last_q;
  assign m_axis_tuser = out_user_q;
  assign out_pop = out_valid_q && m_axis_tready;

  // FRAME END
  logic frame_end_sent;

  assign frame_end_sent = out_pop && out_frame_end_q;
  assign close = close_pending && !busy && (occupancy == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid     <= '0;
      cut_lines     <= '0;
      open          <= 1'b0;
      open_bank     <= 1'b0;
      ended_lines   <= '0;
      close_pending <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (frame_cut && (frame_cut_bank == 1'(b))) begin
          cut_valid[b] <= 1'b1;
          cut_lines[b] <= frame_cut_lines;
        end else if ((frame_end_sent && (out_bank_q == 1'(b)))
                     || (close && (open_bank == 1'(b)))) begin
          cut_valid[b] <= 1'b0;
        end
      end

      if (start) begin
        open      <= !start_frame_end;
        open_bank <= start_bank;
        if (start_first) ended_lines <= HEIGHT_W'(start_last_slice);
        else if (start_last_slice) ended_lines <= ended_lines + 1'b1;
      end else if (close) begin
        open <= 1'b0;
      end

      if (close) close_pending <= 1'b0;
      else if (cut_reached) close_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_release <= '0;
      frame_done   <= 1'b0;
    end else begin
      bank_release[0] <= (frame_end_sent && !out_bank_q) || (close && !open_bank);
      bank_release[1] <= (frame_end_sent && out_bank_q) || (close && open_bank);
      frame_done      <= frame_end_sent || close;
    end
  end

  logic unused_out;
  assign unused_out = fifo_full | (|fifo_count) | (|beat_valid);

endmodule
