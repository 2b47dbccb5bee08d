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

  // BEAT REQUESTS
  logic [     BEATS_W-1:0] beats_left;
  logic [CHUNK_KEEP_W-1:0] last_keep;
  logic                    cur_bank;
  logic                    cur_user;
  logic                    cur_frame_end;
  logic                    cur_last_slice;
  logic [    HEIGHT_W-1:0] cur_line;
  logic [       OCC_W-1:0] occupancy;  // output FIFO and the beat on its way
  logic                    request;
  logic                    granted;
  logic                    grant_last;
  logic                    out_pop;

  assign request = busy && (occupancy < OCC_W'(OUT_DEPTH));
  assign granted = request && beat_gnt[slice];
  assign grant_last = granted && (beats_left == BEATS_W'(1));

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
    end else if (granted) begin
      beats_left <= beats_left - 1'b1;
      cur_user   <= 1'b0;
    end
  end

  // RETURN
  logic                                ret_valid;
  logic      [            SLICE_W-1:0] ret_slice;
  logic                                ret_frame_end;
  logic                                ret_bank;
  logic                                ret_user;
  logic                                ret_last;
  logic      [       CHUNK_KEEP_W-1:0] ret_keep;
  out_beat_t                           ret_beat;
  out_beat_t                           out_beat;
  logic                                out_full;
  logic                                out_empty;
  logic      [$clog2(OUT_DEPTH+1)-1:0] out_count;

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

  assign ret_beat = '{
          frame_end: ret_frame_end,
          bank: ret_bank,
          user: ret_user,
          last: ret_last,
          keep: ret_keep,
          data: beat_data[ret_slice]
      };

  hsr_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ret_valid),
      .push_data(ret_beat),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_beat),
      .empty    (out_empty),
      .count    (out_count)
  );

  // CHUNK STREAM
  assign m_axis_tvalid = !out_empty;
  assign m_axis_tdata = out_beat.data;
  assign m_axis_tkeep = out_beat.keep;
  assign m_axis_tlast = out_beat.last;
  assign m_axis_tuser = out_beat.user;
  assign out_pop = m_axis_tvalid && m_axis_tready;

  // FRAME END
  logic frame_end_sent;

  assign frame_end_sent = out_pop && out_beat.frame_end;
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
        end else if ((frame_end_sent && (out_beat.bank == 1'(b)))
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
      bank_release[0] <= (frame_end_sent && !out_beat.bank) || (close && !open_bank);
      bank_release[1] <= (frame_end_sent && out_beat.bank) || (close && open_bank);
      frame_done      <= frame_end_sent || close;
    end
  end

  logic unused_out;
  assign unused_out = out_full | (|out_count) | (|beat_valid);

endmodule
