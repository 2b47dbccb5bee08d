// Input FIFO of one slice engine: a beat in, a pixel out.
module hsr_enc_infifo
  import hsr_pkg::*;
#(
    parameter int unsigned MAX_SLICE_WIDTH = 960,
    parameter int unsigned PIXELS_PER_BEAT = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // beats from the splitter
    input  logic                              beat_push,
    input  hsr_in_pix_t [PIXELS_PER_BEAT-1:0] beat_pix,
    output logic                              beat_full,
    // pixels to the engine core
    output logic                              in_valid,
    output hsr_in_pix_t                       in_pix,
    input  logic                              in_ready
);

  localparam int unsigned DEPTH = MAX_SLICE_WIDTH / PIXELS_PER_BEAT;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SHIFT_COUNT_W = $clog2(PIXELS_PER_BEAT + 1);

  typedef struct packed {
    logic                                    frame_first;
    logic                                    line_first;
    logic                                    line_last;
    logic                                    parity;
    logic [PIXELS_PER_BEAT-1:0][PIXEL_W-1:0] pix;
  } beat_t;

  // WRITE
  // The splitter registers its push, so one beat can be on its way when full is read.
  beat_t               wr_beat;
  logic  [ ADDR_W-1:0] wr_ptr;
  logic  [ ADDR_W-1:0] rd_ptr;
  logic  [COUNT_W-1:0] ram_count;
  logic                rd_en;
  beat_t               rd_beat;

  always_comb begin
    wr_beat.frame_first = beat_pix[0].frame_first;
    wr_beat.line_first  = beat_pix[0].line_first;
    wr_beat.line_last   = beat_pix[PIXELS_PER_BEAT-1].line_last;
    wr_beat.parity      = beat_pix[0].parity;
    for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) wr_beat.pix[pixel] = beat_pix[pixel].pix;
  end

  assign beat_full = ram_count >= COUNT_W'(DEPTH - 1);

  hsr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(beat_t))
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (beat_push),
      .wr_addr(wr_ptr),
      .wr_data(wr_beat),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr),
      .rd_data(rd_beat)
  );

  // READ
  // The RAM output holds one word while the shift register sends the previous one.
  hsr_in_pix_t [PIXELS_PER_BEAT-1:0] shift;
  logic        [  SHIFT_COUNT_W-1:0] shift_count;
  logic                              word_held;
  logic                              pix_pop;
  logic                              load;

  assign pix_pop = in_valid && in_ready;
  assign load = word_held && ((shift_count == '0) || ((shift_count == SHIFT_COUNT_W'(1)) && pix_pop));
  assign rd_en = (ram_count != '0) && (!word_held || load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      ram_count   <= '0;
      word_held   <= 1'b0;
      shift_count <= '0;
    end else begin
      if (beat_push) wr_ptr <= (wr_ptr == ADDR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (rd_en) rd_ptr <= (rd_ptr == ADDR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      ram_count <= ram_count + COUNT_W'(beat_push) - COUNT_W'(rd_en);
      if (rd_en) word_held <= 1'b1;
      else if (load) word_held <= 1'b0;
      if (load) shift_count <= SHIFT_COUNT_W'(PIXELS_PER_BEAT);
      else if (pix_pop) shift_count <= shift_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int pixel = 0; pixel < PIXELS_PER_BEAT; pixel++) begin
        shift[pixel].pix         <= rd_beat.pix[pixel];
        shift[pixel].frame_first <= (pixel == 0) && rd_beat.frame_first;
        shift[pixel].line_first  <= (pixel == 0) && rd_beat.line_first;
        shift[pixel].line_last   <= (pixel == PIXELS_PER_BEAT - 1) && rd_beat.line_last;
        shift[pixel].parity      <= rd_beat.parity;
      end
    end else if (pix_pop) begin
      for (int pixel = 0; pixel + 1 < PIXELS_PER_BEAT; pixel++) shift[pixel] <= shift[pixel+1];
    end
  end

  assign in_valid = shift_count != '0;
  assign in_pix   = shift[0];

endmodule
