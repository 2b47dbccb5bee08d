// Assertions of the balance FIFO.
module hsr_enc_balance_chk
  import hsr_pkg::*;
#(
    parameter int unsigned DEPTH    = 192,
    parameter int unsigned PREFETCH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       elem_valid,
    input logic [     ELEM_LEN_W-1:0] elem_len,
    input logic [$clog2(DEPTH+1)-1:0] ram_count,
    input logic                       wr_en,
    input logic [                1:0] rd_count,
    input logic [  $clog2(DEPTH)-1:0] wr_ptr,
    input logic [  $clog2(DEPTH)-1:0] rd_ptr,
    input logic [  $clog2(DEPTH)-1:0] rd_ptr_step,
    input logic [                7:0] bits_after_write,
    input logic                       flush_after_write,
    input logic [                1:0] word_ready,
    input logic [                1:0] word_pop,
    input logic                       line_done,
    input logic                       zero_mode,
    input logic                       popped_last,
    input logic [                2:0] count_after_pop,
    input logic [                1:0] landing,
    input logic [                2:0] prefetch_count,
    input logic [                1:0] prefetch_pop,
    input logic [       PREFETCH-1:0] head_slot,
    input logic [       PREFETCH-1:0] land_slot
);

  // OCCUPANCY
  ram_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(ram_count) < DEPTH);

  ram_read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rd_count) <= 32'(ram_count));

  reads_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count <= 2);

  ram_read_not_written_address :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_en |-> (rd_count == 0 || rd_ptr != wr_ptr)
                             && (rd_count < 2 || rd_ptr_step != wr_ptr));

  ram_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ram_count) <= DEPTH);

  prefetch_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_after_pop) + 32'(landing) <= PREFETCH);

  prefetch_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(prefetch_pop) <= prefetch_count);

  // The held words run from the head slot, and a landing word takes the slot after them.
  logic [PREFETCH-1:0] chk_land_slot;

  always_comb begin
    chk_land_slot = head_slot;
    for (int step = 0; step < PREFETCH; step++) begin
      if (step < 32'(prefetch_count))
        chk_land_slot = {chk_land_slot[PREFETCH-2:0], chk_land_slot[PREFETCH-1]};
    end
  end

  prefetch_slots :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      head_slot
  ) && land_slot == chk_land_slot);

  // ELEMENTS
  element_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) elem_valid |-> elem_len != 0);

  element_fits_accumulator :
  assert property (@(posedge clk) disable iff (!rst_n)
                   elem_valid |-> (32'(bits_after_write) < MUX_WORD_W) && !flush_after_write);

  // WORDS
  pop_within_ready :
  assert property (@(posedge clk) disable iff (!rst_n) word_pop <= word_ready);

  line_data_taken_at_line_end :
  assert property (@(posedge clk) disable iff (!rst_n) line_done |-> zero_mode || popped_last);

endmodule

bind hsr_enc_balance hsr_enc_balance_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .elem_valid       (elem_valid),
    .elem_len         (elem_len),
    .ram_count        (ram_count),
    .wr_en            (wr_en),
    .rd_count         (rd_count),
    .wr_ptr           (wr_ptr),
    .rd_ptr           (rd_ptr),
    .rd_ptr_step      (rd_ptr_step),
    .bits_after_write (8'(bits_after_write)),
    .flush_after_write(flush_after_write),
    .word_ready       (word_ready),
    .word_pop         (word_pop),
    .line_done        (line_done),
    .zero_mode        (zero_mode),
    .popped_last      (popped_last),
    .count_after_pop  (3'(count_after_pop)),
    .landing          (landing),
    .prefetch_count   (3'(prefetch_count)),
    .prefetch_pop     (prefetch_pop),
    .head_slot        (head_slot),
    .land_slot        (land_slot)
);
