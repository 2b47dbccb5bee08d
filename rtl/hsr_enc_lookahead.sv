// Source pixels to groups: bank latch, colour transform, group assembly with padding, flatness.
module hsr_enc_lookahead
  import hsr_pkg::*;
  import hsr_enc_core_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  hsr_cfg_t       cfg_bank  [2],
    input  logic           stall,
    // source pixels
    input  logic           in_valid,
    input  hsr_in_pix_t    in_pix,
    output logic           in_ready,
    // groups to the decision
    output logic           head_valid,
    output enc_src_group_t head,
    output logic           next_valid,
    output logic           next_flat,
    input  logic           head_pop
);

  localparam int unsigned QUEUE_DEPTH = 3;

  typedef struct packed {
    logic frame_first;
    logic line_first;
    logic line_last;
    logic parity;
  } marks_t;

  // BANK
  logic   frame_parity;
  logic   in_parity;
  logic   pipe_adv;
  marks_t in_marks;

  assign in_parity = in_pix.frame_first ? in_pix.parity : frame_parity;
  assign in_marks = '{
          frame_first: in_pix.frame_first,
          line_first: in_pix.line_first,
          line_last: in_pix.line_last,
          parity: in_parity
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_parity <= 1'b0;
    end else if (pipe_adv && in_valid && in_pix.frame_first) begin
      frame_parity <= in_pix.parity;
    end
  end

  // COLOUR STAGES
  logic      pix_valid_s1;
  logic      pix_valid_s2;
  marks_t    marks_s1;
  marks_t    marks_s2;
  hsr_cpix_t cpix_s2;
  logic      assembly_accept;

  assign pipe_adv = ~stall & (~pix_valid_s2 | assembly_accept);
  assign in_ready = pipe_adv;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_s1 <= 1'b0;
      pix_valid_s2 <= 1'b0;
    end else if (pipe_adv) begin
      pix_valid_s1 <= in_valid;
      pix_valid_s2 <= pix_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      marks_s1 <= in_marks;
      marks_s2 <= marks_s1;
    end
  end

  hsr_color_fwd u_color_fwd (
      .clk  (clk),
      .en   (pipe_adv),
      .depth(cfg_bank[in_parity].depth),
      .ycbcr(cfg_bank[in_parity].ycbcr),
      .pix  (in_pix.pix),
      .cpix (cpix_s2)
  );

  // GROUP ASSEMBLY
  // The last group of a line repeats its last source pixel up to three pixels.
  logic           [PIXEL_CNT_W-1:0] assembly_count;
  hsr_cpix_t      [            1:0] assembly_pix;
  logic                             assembly_line_first;
  logic                             assembly_frame_first;
  logic                             assembly_parity;
  hsr_cpix_t                        assembly_prev_last;  // last pixel of the previous group
  logic                             assembly_complete;
  enc_src_group_t                   assembly_group;
  logic                             flat_free;

  assign assembly_complete = (assembly_count == PIXEL_CNT_W'(2)) | marks_s2.line_last;
  assign assembly_accept   = pix_valid_s2 & (~assembly_complete | flat_free);

  always_comb begin
    assembly_group = '0;
    assembly_group.pix[0] = (assembly_count == '0) ? cpix_s2 : assembly_pix[0];
    assembly_group.pix[1] = (assembly_count == PIXEL_CNT_W'(2)) ? assembly_pix[1] : cpix_s2;
    assembly_group.pix[2] = cpix_s2;
    assembly_group.pixels = assembly_count + 1'b1;
    assembly_group.line_first = (assembly_count == '0) ? marks_s2.line_first : assembly_line_first;
    assembly_group.frame_first = (assembly_count == '0) ? marks_s2.frame_first : assembly_frame_first;
    assembly_group.parity = (assembly_count == '0) ? marks_s2.parity : assembly_parity;
    assembly_group.line_last = marks_s2.line_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_count <= '0;
    end else if (!stall && assembly_accept) begin
      assembly_count <= assembly_complete ? '0 : assembly_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && assembly_accept) begin
      if (assembly_complete) begin
        assembly_prev_last <= cpix_s2;
      end else begin
        assembly_pix[assembly_count[0]] <= cpix_s2;
      end
      if (assembly_count == '0) begin
        assembly_line_first  <= marks_s2.line_first;
        assembly_frame_first <= marks_s2.frame_first;
        assembly_parity      <= marks_s2.parity;
      end
    end
  end

  // FLATNESS
  logic           flat_valid;
  enc_src_group_t flat_group;
  hsr_cpix_t      flat_prev;
  logic           flat_move;
  logic           queue_room;
  logic           flat_result;

  assign flat_free = ~flat_valid | flat_move;
  assign flat_move = flat_valid & queue_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_valid <= 1'b0;
    end else if (!stall) begin
      if (assembly_accept && assembly_complete) flat_valid <= 1'b1;
      else if (flat_move) flat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall && assembly_accept && assembly_complete) begin
      flat_group <= assembly_group;
      flat_prev  <= assembly_prev_last;
    end
  end

  always_comb begin
    logic     [SAMPLE_W-1:0] sample    [4];
    logic     [SAMPLE_W-1:0] high;
    logic     [SAMPLE_W-1:0] low;
    logic     [  LUMA_W-1:0] luma_max;
    logic     [   THR_W-1:0] threshold;
    logic     [         3:0] luma_bits;
    logic     [         2:0] level;
    /* verilator lint_off UNUSEDSIGNAL */
    hsr_cfg_t                cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    cfg = cfg_bank[flat_group.parity];
    luma_bits = comp_bits(cfg.depth, cfg.ycbcr, 0);

    luma_max = flat_prev.c0;
    for (int i = 0; i < GROUP_PIXELS; i++) begin
      if (flat_group.pix[i].c0 > luma_max) luma_max = flat_group.pix[i].c0;
    end
    level = 3'(luma_max >> (luma_bits - 4'd3));
    threshold = cfg.pq_en ? cfg.pq_thr[level] : cfg.flat_th;

    flat_result = ~flat_group.line_first;
    for (int k = 0; k < NUM_COMP; k++) begin
      for (int i = 0; i < GROUP_PIXELS; i++) begin
        case (k)
          0: sample[i] = SAMPLE_W'(flat_group.pix[i].c0);
          1: sample[i] = flat_group.pix[i].c1;
          default: sample[i] = flat_group.pix[i].c2;
        endcase
      end
      case (k)
        0: sample[3] = SAMPLE_W'(flat_prev.c0);
        1: sample[3] = flat_prev.c1;
        default: sample[3] = flat_prev.c2;
      endcase
      high = sample[0];
      low  = sample[0];
      for (int i = 1; i < 4; i++) begin
        if (sample[i] > high) high = sample[i];
        if (sample[i] < low) low = sample[i];
      end
      if ((high - low) > SAMPLE_W'(threshold)) flat_result = 1'b0;
    end
  end

  // GROUP QUEUE
  enc_src_group_t queue_entry[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid;
  enc_src_group_t flat_out;
  logic queue_pop;

  assign queue_pop  = head_pop & ~stall;
  assign queue_room = ~queue_valid[QUEUE_DEPTH-1] | queue_pop;

  always_comb begin
    flat_out      = flat_group;
    flat_out.flat = flat_result;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= '0;
    end else if (!stall) begin
      case ({
        flat_move, queue_pop
      })
        2'b10:   queue_valid <= {queue_valid[QUEUE_DEPTH-2:0], 1'b1};
        2'b01:   queue_valid <= {1'b0, queue_valid[QUEUE_DEPTH-1:1]};
        default: ;
      endcase
    end
  end

  // Entries fill from index 0 and the head is entry 0.
  always_ff @(posedge clk) begin
    if (!stall) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (queue_pop) begin
          if (flat_move && (i == QUEUE_DEPTH - 1 ? 1'b1 : !queue_valid[i+1]) && queue_valid[i]) begin
            queue_entry[i] <= flat_out;
          end else if (i < QUEUE_DEPTH - 1) begin
            queue_entry[i] <= queue_entry[(i+1)%QUEUE_DEPTH];
          end
        end else if (flat_move && !queue_valid[i] && (i == 0 || queue_valid[(i+QUEUE_DEPTH-1)%QUEUE_DEPTH])) begin
          queue_entry[i] <= flat_out;
        end
      end
    end
  end

  assign head_valid = queue_valid[0];
  assign head       = queue_entry[0];
  assign next_valid = queue_valid[1];
  assign next_flat  = queue_entry[1].flat;

endmodule
