// Chunk demultiplexer: hands every chunk of the decoder input to the receive buffer of its slice.
module hsr_chunk_demux
  import hsr_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic clk,
    input logic rst_n,
    input hsr_cfg_t cfg_bank[2],
    input logic stream_open,  // CTRL.ENABLE set and the port out of reset
    // chunk stream
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [CHUNK_BUS_W-1:0] s_axis_tdata,
    input logic [CHUNK_KEEP_W-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic s_axis_tuser,
    // frame start, to hsr_regs
    output logic sof_req,
    input logic sof_ack,
    input logic sof_parity,
    input logic sof_refused,
    // receive buffers, one valid per engine, payload shared
    output logic [NUM_SLICES-1:0] rx_valid,
    input logic [NUM_SLICES-1:0] rx_ready,
    output logic [CHUNK_BUS_W-1:0] rx_data,
    output logic rx_chunk_first,  // first beat of a chunk
    output logic [LINE_BITS_W-1:0] rx_line_bits,  // B(L) of the chunk
    output logic rx_row_first,  // chunk of line 0 of a slice row
    output logic rx_frame_first,  // chunk of the first line of a frame
    output logic rx_parity,  // bank of the frame
    output logic [NUM_SLICES-1:0] rx_damaged,  // pulse, the newest chunk of the buffer is damaged
    // frame abort
    output logic frame_abort,  // pulse, the frame in progress is dropped
    input logic abort_done,  // every unit has dropped it
    // errors and events (pulses)
    output logic [NUM_SLICES-1:0] slice_err,  // tlast or tkeep mismatch
    output logic [NUM_SLICES-1:0] crc_fail,  // chunk CRC mismatch
    output logic sof_early,  // short frame, with frame_abort
    output logic stray_beat  // beat outside a frame
);

  localparam int unsigned BEAT_CNT_W = 8;  // up to 90 beats a chunk
  localparam int unsigned SLICE_IDX_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned WB_W = WIDTH_W + BPP_W;
  localparam int unsigned BEAT_BITS_W = 9;  // 0 to 256 bits of one beat

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_LOAD,
    ST_RUN,
    ST_DROP,
    ST_ABORT  // early frame start held until the old frame is dropped
  } state_e;

  state_e                      state;
  logic                        frame_parity;
  // Only the geometry, rate and CRC fields of the bank are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  hsr_cfg_t                    cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        stream_valid;  // beat offered while the stream is open
  logic                        beat_accept;
  logic                        beat_last;
  logic                        chunk_last_of_line;
  logic                        line_last_of_row;
  logic                        line_last_of_frame;
  logic                        drop_first;
  logic                        running;  // out of reset

  logic     [  BEAT_CNT_W-1:0] beat_count;
  logic     [ SLICE_IDX_W-1:0] slice_index;
  logic     [    HEIGHT_W-1:0] row_line;
  logic     [    HEIGHT_W-1:0] frame_line;

  logic     [             3:0] frac_line;
  logic     [             3:0] frac_next;
  logic     [ LINE_BITS_W-1:0] bits_line;
  logic     [ LINE_BITS_W-1:0] bits_next;
  logic     [  BEAT_CNT_W-1:0] beats_line;
  logic     [CHUNK_KEEP_W-1:0] keep_last;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [ LINE_BITS_W-1:0] bits_line_minus_one;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        err_last;
  logic                        err_keep;
  logic                        framing_seen;  // a beat of the chunk disagreed
  logic                        framing_earlier;  // an earlier beat of this chunk disagreed
  logic                        frame_first_beat;
  logic                        start_early;  // abort, frame start before the frame's last chunk

  // Beat on its way to the receive buffers, with everything the buffer writes for it
  typedef struct packed {
    logic [CHUNK_BUS_W-1:0] data;
    logic [SLICE_IDX_W-1:0] slice;
    logic                   chunk_first;
    logic [LINE_BITS_W-1:0] line_bits;
    logic                   row_first;
    logic                   frame_first;
    logic                   parity;
    logic                   damaged;      // tlast or tkeep against B(L)
    logic                   chunk_last;
    logic                   crc_en;
    logic [CRC_W-1:0]       crc_term;     // step(seed or 0, message bits of the beat)
    logic [CRC_W-1:0]       crc_diff;     // last beat: field against crc_term alone
  } beat_t;

  logic  [BEAT_BITS_W-1:0] last_bits;  // chunk bits of the last beat, 1 to 256
  logic  [BEAT_BITS_W-1:0] last_crc_bits;  // message bits of the last beat
  logic  [BEAT_BITS_W-1:0] prev_crc_bits;  // message bits of the beat before it
  logic  [ BEAT_CNT_W-1:0] beat_count_next;
  logic  [BEAT_BITS_W-1:0] beat_crc_bits;  // chunk bits of the beat below B(L) - 32
  logic  [BEAT_BITS_W-1:0] beat_field_end;  // B(L) - 256 x beat on the last beat, 1 to 256
  logic  [CHUNK_BUS_W-1:0] beat_chunk_order;  // chunk bit i at index i
  logic  [CHUNK_BUS_W-1:0] beat_message;
  logic  [      CRC_W-1:0] beat_crc_message;  // step(0, message bits)
  logic  [      CRC_W-1:0] beat_crc_seed;  // step(~seed, 0)
  logic  [      CRC_W-1:0] beat_crc_term;
  logic  [      CRC_W-1:0] beat_tail;  // chunk bits 224 to 255 of the beat before
  logic  [      CRC_W-1:0] beat_field;  // field bit j at index j
  logic  [      CRC_W-1:0] beat_crc_diff;

  logic                    start_in_frame;  // frame-start beat inside a frame, held
  beat_t                   beat_next;
  beat_t                   beat_s1;  // oldest beat of the input FIFO
  logic                    beat_valid_s1;
  logic                    target_ready_s1;  // buffer of beat_s1 has room
  logic                    beat_take_s1;
  logic                    input_full;
  logic                    input_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [            1:0] input_count;  // read by the checker
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = cfg_bank[frame_parity];

  // FRAME STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      frame_parity <= 1'b0;
      drop_first   <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (stream_valid && s_axis_tuser) begin
            state <= ST_REQUEST;
          end
        end
        ST_REQUEST: begin
          if (sof_ack) begin
            frame_parity <= sof_parity;
            drop_first   <= sof_refused;
            state        <= sof_refused ? ST_DROP : ST_LOAD;
          end
        end
        ST_LOAD: begin
          state <= ST_RUN;
        end
        ST_RUN: begin
          if (start_early) begin
            state <= ST_ABORT;
          end else if (beat_accept && beat_last && chunk_last_of_line && line_last_of_frame) begin
            state <= ST_IDLE;
          end
        end
        ST_ABORT: begin
          if (abort_done) begin
            state <= ST_IDLE;
          end
        end
        ST_DROP: begin
          if (stream_valid && s_axis_tready) begin
            drop_first <= 1'b0;
          end
          if (stream_valid && s_axis_tuser && !drop_first) begin
            state <= ST_REQUEST;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign sof_req = (state == ST_REQUEST);

  // HANDSHAKE
  // While the stream is closed a beat held in the skid stays offered, and the demux neither
  // takes it nor acts on it.
  assign stream_valid = s_axis_tvalid && stream_open;

  // A beat with tuser waits in the idle state until its bank is granted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // A frame start inside a frame is held, and the frame in progress is abandoned. A chunk cut
  // by it is not flagged, because all of its frame is dropped. The abort waits until every beat
  // ahead of it has entered its receive buffer, so the flush drops them there and no buffer sees
  // a beat withdrawn.
  assign start_in_frame = (state == ST_RUN) && stream_valid && s_axis_tuser && !frame_first_beat;
  assign start_early = start_in_frame && input_empty;

  always_comb begin
    s_axis_tready = 1'b0;
    if (stream_open) begin
      case (state)
        ST_IDLE: s_axis_tready = running && !s_axis_tuser;
        ST_RUN:  s_axis_tready = !input_full && !start_in_frame;
        ST_DROP: s_axis_tready = drop_first || !s_axis_tuser;
        default: s_axis_tready = 1'b0;
      endcase
    end
  end

  assign beat_accept = (state == ST_RUN) && stream_valid && !input_full && !start_in_frame;

  // INPUT FIFO
  // Two entries with a registered full flag put flops between the link and the receive
  // buffers in both directions. The buffers write from flops, and their ready reaches the port
  // only through the full flag, a cycle later. Ready falls once the buffer of the oldest beat
  // has refused it and a second beat has arrived, so the FIFO never slows a stream that the
  // buffers take.
  assign beat_next = '{
          data: s_axis_tdata,
          slice: slice_index,
          chunk_first: (beat_count == '0),
          line_bits: bits_line,
          row_first: (row_line == '0),
          frame_first: (frame_line == '0),
          parity: frame_parity,
          damaged: err_last || err_keep,
          chunk_last: beat_last,
          crc_en: cfg.crc_en,
          crc_term: beat_crc_term,
          crc_diff: beat_crc_diff
      };

  // CHUNK CRC, LINK SIDE
  // The CRC is linear, step(state, beat) = step(state, 0) ^ step(0, beat), so everything but the
  // chained state term is formed as the port accepts the beat: the beat's message term, the seed
  // term on a chunk's first beat, and on the last beat the received field against these terms.
  // Behind the input FIFO only the 32-bit state step and the compare remain.

  // Only the last two beats of a chunk can hold bits from B(L) - 32 on. Their counts are
  // registered for the beat that comes next, so the mask starts at flops. The first two beats of
  // a line may see the previous line's beat count, which is harmless because a line has at least
  // six beats.
  always_comb begin
    beat_count_next = beat_count;
    if (state == ST_LOAD) begin
      beat_count_next = '0;
    end else if (beat_accept) begin
      beat_count_next = beat_last ? '0 : beat_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_crc_bits  <= BEAT_BITS_W'(CHUNK_BUS_W);
      beat_field_end <= '0;
    end else begin
      beat_field_end <= last_bits;
      if (beat_count_next == beats_line - 1'b1) begin
        beat_crc_bits <= last_crc_bits;
      end else if (beat_count_next == beats_line - BEAT_CNT_W'(2)) begin
        beat_crc_bits <= prev_crc_bits;
      end else begin
        beat_crc_bits <= BEAT_BITS_W'(CHUNK_BUS_W);
      end
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < CHUNK_BUS_W; bit_index++) begin
      beat_chunk_order[bit_index] = s_axis_tdata[8*(bit_index/8)+7-(bit_index%8)];
      beat_message[8*(bit_index/8)+7-(bit_index%8)] =
          s_axis_tdata[8*(bit_index/8)+7-(bit_index%8)] &&
          (BEAT_BITS_W'(bit_index) < beat_crc_bits);
    end
  end

  hsr_crc_step u_crc_message_step (
      .crc_step_state('0),
      .crc_step_beat (beat_message),
      .crc_step_next (beat_crc_message)
  );

  // Seed 16 x y + s, with y the line's index within the frame
  hsr_crc_step u_crc_seed_step (
      .crc_step_state(~((CRC_W'(frame_line) << 4) | CRC_W'(slice_index))),
      .crc_step_beat ('0),
      .crc_step_next (beat_crc_seed)
  );

  assign beat_crc_term = beat_crc_message ^ ((beat_count == '0) ? beat_crc_seed : '0);

  // The field may straddle the last two beats.
  assign beat_field = CRC_W'({beat_chunk_order, beat_tail} >> beat_field_end);

  // Chunk bit B(L) - 32 + j carries r[31 - j], most significant first.
  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      beat_crc_diff[j] = beat_field[j] ^ beat_crc_term[CRC_W-1-j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_tail <= '0;
    end else if (beat_accept && cfg.crc_en) begin
      beat_tail <= beat_chunk_order[CHUNK_BUS_W-1-:CRC_W];
    end
  end

  hsr_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_input_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_accept),
      .push_data(beat_next),
      .full     (input_full),
      .pop      (beat_take_s1),
      .pop_data (beat_s1),
      .empty    (input_empty),
      .count    (input_count)
  );

  assign beat_valid_s1   = !input_empty;
  assign target_ready_s1 = rx_ready[beat_s1.slice];
  assign beat_take_s1    = beat_valid_s1 && target_ready_s1;

  always_comb begin
    rx_valid = '0;
    rx_valid[beat_s1.slice] = beat_valid_s1;
  end

  assign rx_data            = beat_s1.data;
  assign rx_chunk_first     = beat_s1.chunk_first;
  assign rx_line_bits       = beat_s1.line_bits;
  assign rx_row_first       = beat_s1.row_first;
  assign rx_frame_first     = beat_s1.frame_first;
  assign rx_parity          = beat_s1.parity;

  // CHUNK POSITION
  assign beat_last          = (beat_count == beats_line - 1'b1);
  assign chunk_last_of_line = (32'(slice_index) == 32'(cfg.slices) - 1);
  assign line_last_of_row   = (row_line == cfg.slice_height - 1'b1);
  assign line_last_of_frame = (frame_line == cfg.frame_height - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count       <= '0;
      slice_index      <= '0;
      row_line         <= '0;
      frame_line       <= '0;
      frame_first_beat <= 1'b0;
    end else if (state == ST_LOAD) begin
      beat_count       <= '0;
      slice_index      <= '0;
      row_line         <= '0;
      frame_line       <= '0;
      frame_first_beat <= 1'b1;
    end else if (beat_accept) begin
      frame_first_beat <= 1'b0;
      if (!beat_last) begin
        beat_count <= beat_count + 1'b1;
      end else begin
        beat_count <= '0;
        if (!chunk_last_of_line) begin
          slice_index <= slice_index + 1'b1;
        end else begin
          slice_index <= '0;
          frame_line  <= frame_line + 1'b1;
          row_line    <= line_last_of_row ? '0 : row_line + 1'b1;
        end
      end
    end
  end

  // LINE BUDGET
  // B(L) of the following line is refreshed every cycle in two steps. A line
  // lasts at least six beats, so both steps have settled when it is used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_line <= '0;
      bits_line <= '0;
      frac_next <= '0;
      bits_next <= '0;
    end else begin
      frac_next <= 4'((WB_W + 1)'(frac_line) + (WB_W + 1)'(cfg.width_bpp));
      bits_next <= LINE_BITS_W'(((WB_W + 1)'(frac_next) + (WB_W + 1)'(cfg.width_bpp)) >> 4);
      if (state == ST_LOAD || (beat_accept && beat_last && chunk_last_of_line && line_last_of_row))
      begin
        frac_line <= '0;
        bits_line <= LINE_BITS_W'(cfg.width_bpp >> 4);
      end else if (beat_accept && beat_last && chunk_last_of_line) begin
        frac_line <= frac_next;
        bits_line <= bits_next;
      end
    end
  end

  // Beat count, last-beat lanes and the CRC's bit counts of the last two beats follow bits_line
  // one cycle later.
  assign bits_line_minus_one = bits_line - 1'b1;
  assign last_bits = BEAT_BITS_W'(bits_line_minus_one[7:0]) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_line    <= '0;
      keep_last     <= '0;
      last_crc_bits <= '0;
      prev_crc_bits <= '0;
    end else begin
      beats_line <= BEAT_CNT_W'((bits_line + LINE_BITS_W'(255)) >> 8);
      last_crc_bits <= (last_bits > BEAT_BITS_W'(CRC_W)) ? last_bits - BEAT_BITS_W'(CRC_W) : '0;
      prev_crc_bits <= (last_bits >= BEAT_BITS_W'(CRC_W)) ? BEAT_BITS_W'(CHUNK_BUS_W) :
          last_bits + BEAT_BITS_W'(CHUNK_BUS_W - CRC_W);
      for (int lane = 0; lane < CHUNK_KEEP_W; lane++) begin
        keep_last[lane] <= (lane <= 32'(bits_line_minus_one[7:3]));
      end
    end
  end

  // CHUNK CRC, BUFFER SIDE
  // The CRC steps over each beat as its receive buffer takes it, so a mismatch found on the
  // chunk's last beat marks the chunk damaged through the same flag and at the same time as a
  // framing error of that beat.
  logic [CRC_W-1:0] crc_state;
  logic [CRC_W-1:0] crc_state_shift;  // step(crc_state, 0)
  logic [CRC_W-1:0] crc_chain_s1;  // state term of the beat, zero on a chunk's first beat
  logic [CRC_W-1:0] crc_next_s1;
  logic [CRC_W-1:0] crc_miss_s1;
  logic             crc_framing;  // a beat of the chunk broke framing
  logic             crc_check_s1;
  logic             crc_mismatch_s1;

  hsr_crc_step u_crc_state_step (
      .crc_step_state(crc_state),
      .crc_step_beat ('0),
      .crc_step_next (crc_state_shift)
  );

  assign crc_chain_s1 = beat_s1.chunk_first ? '0 : crc_state_shift;
  assign crc_next_s1  = crc_chain_s1 ^ beat_s1.crc_term;

  // Field bit j against r[31 - j] = ~crc_next_s1[31 - j]
  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      crc_miss_s1[j] = !(beat_s1.crc_diff[j] ^ crc_chain_s1[CRC_W-1-j]);
    end
  end

  assign crc_check_s1 = beat_s1.crc_en && beat_s1.chunk_last && !beat_s1.damaged &&
      !(crc_framing && !beat_s1.chunk_first);
  assign crc_mismatch_s1 = crc_check_s1 && (|crc_miss_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state   <= '0;
      crc_framing <= 1'b0;
    end else if (beat_take_s1 && beat_s1.crc_en) begin
      crc_state   <= crc_next_s1;
      crc_framing <= beat_s1.damaged || (crc_framing && !beat_s1.chunk_first);
    end
  end

  // The short frame is flagged with the abort.
  assign sof_early = frame_abort;

  // FRAMING CHECKS
  // The event is raised in the cycle after the port accepts the beat, as for every status event.
  // The buffer's damaged flag follows in the cycle after the buffer takes the beat, when the
  // beat's chunk is that buffer's newest descriptor.
  assign err_last = (s_axis_tlast != beat_last);
  assign err_keep = (s_axis_tkeep != (beat_last ? keep_last : '1));

  // A damaged chunk is one slice error, raised at its first beat that disagrees. Every such
  // beat still marks the chunk damaged. The flag counts only from the chunk's second beat, so a
  // chunk cut by a frame abort leaves nothing behind.
  assign framing_earlier = framing_seen && (beat_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_seen <= 1'b0;
    end else if (beat_accept) begin
      framing_seen <= err_last || err_keep || framing_earlier;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_err   <= '0;
      crc_fail    <= '0;
      rx_damaged  <= '0;
      frame_abort <= 1'b0;
      stray_beat  <= 1'b0;
    end else begin
      slice_err  <= '0;
      crc_fail   <= '0;
      rx_damaged <= '0;
      if (beat_accept && (err_last || err_keep) && !framing_earlier) begin
        slice_err[slice_index] <= 1'b1;
      end
      if (beat_take_s1 && crc_mismatch_s1) begin
        crc_fail[beat_s1.slice] <= 1'b1;
      end
      if (beat_take_s1 && (beat_s1.damaged || crc_mismatch_s1)) begin
        rx_damaged[beat_s1.slice] <= 1'b1;
      end
      frame_abort <= start_early;
      stray_beat  <= (state == ST_IDLE) && running && stream_valid && !s_axis_tuser;
    end
  end

endmodule
