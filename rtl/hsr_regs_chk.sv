// Assertions on the register block, bound into every hsr_regs instance.
module hsr_regs_chk
  import hsr_pkg::*;
  import hsr_regs_pkg::*;
#(
    parameter bit          IS_DECODER = 0,
    parameter int unsigned NUM_SLICES = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    // APB4
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic     [          11:0] paddr,
    input logic                      pready,
    input logic     [          31:0] prdata,
    input logic                      pslverr,
    input logic                      irq,
    // frame start and banks
    input logic                      sof_req,
    input logic                      sof_ack,
    input logic                      sof_parity,
    input logic                      sof_refused,
    input hsr_cfg_t                  cfg_bank       [2],
    input logic     [           1:0] bank_release,
    input logic     [           1:0] bank_busy,
    input logic     [           1:0] bank_load,
    // internal state
    input logic     [  STATUS_W-1:0] status_q,
    input logic     [  STATUS_W-1:0] status_event,
    input logic     [  STATUS_W-1:0] status_clear,
    input logic     [  STATUS_W-1:0] irq_enable_q,
    input logic     [NUM_SLICES-1:0] slice_err_q,
    input logic     [NUM_SLICES-1:0] slice_err_set,
    input logic     [NUM_SLICES-1:0] slice_err_clear,
    input logic     [NUM_SLICES-1:0] crc_err_q,
    input logic     [NUM_SLICES-1:0] crc_err_set,
    input logic     [NUM_SLICES-1:0] crc_err_clear,
    input logic                      frame_done,
    input logic     [          31:0] frame_count_q
);

  // RESET GUARD
  logic reset_recent;  // reset or its first cycle after

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_recent <= 1'b1;
    else reset_recent <= 1'b0;
  end

  // APB COMPLETER
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  a_rdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0)
  else $error("prdata driven outside a read access");

  // Read data comes from registers loaded at the end of the setup cycle, and must still be
  // the register as it stands in the access cycle.
  a_status_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pwrite && (paddr[11:2] == WORD_STATUS) |-> prdata == 32'(status_q))
  else $error("STATUS read returned a value other than the register in its access cycle");

  a_count_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pwrite && (paddr[11:2] == WORD_FRAME_COUNT) |-> prdata == frame_count_q)
  else $error("FRAME_COUNT read returned a value other than the register in its access cycle");

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_recent |-> !pready && !irq)
  else $error("transfer or interrupt in the first cycle after reset");

  // APB REQUESTER
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB access dropped or changed while pready was low");

  // FRAME START HANDSHAKE
  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) sof_ack |-> sof_req)
  else $error("sof_ack without sof_req");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sof_ack |=> !sof_ack)
  else $error("sof_ack longer than one cycle");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) sof_req && !sof_ack |=> sof_req)
  else $error("sof_req dropped before sof_ack");

  a_req_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) sof_ack |=> !sof_req)
  else $error("sof_req still high in the cycle after sof_ack");

  a_accepted_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sof_ack && !sof_refused |-> bank_busy[sof_parity])
  else $error("accepted frame without a busy bank");

  a_refused_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sof_ack && sof_refused |-> !bank_busy[sof_parity])
  else $error("refused frame kept its bank");

  // BANKS
  logic [1:0][$bits(hsr_cfg_t)-1:0] bank_bits;

  assign bank_bits = {cfg_bank[1], cfg_bank[0]};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_no_load_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) bank_load[b] |-> !bank_busy[b])
    else $error("bank %0d loaded while busy", b);

    a_stable_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) bank_busy[b] ##1 bank_busy[b] |-> $stable(
        bank_bits[b]
    ))
    else $error("bank %0d changed while busy", b);

    a_release_of_busy :
    assert property (@(posedge clk) disable iff (!rst_n) bank_release[b] |-> bank_busy[b])
    else $error("release of bank %0d, which is not busy", b);
  end

  // WRITE ONE TO CLEAR
  for (genvar i = 0; i < STATUS_W; i++) begin : g_status
    a_event_sets :
    assert property (@(posedge clk) disable iff (!rst_n) status_event[i] |=> status_q[i])
    else $error("STATUS bit %0d not set by its event", i);

    a_write_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_clear[i] && !status_event[i] |=> !status_q[i])
    else $error("STATUS bit %0d not cleared by a write of one", i);

    a_set_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        status_q[i] && !status_clear[i] |=> status_q[i])
    else $error("STATUS bit %0d cleared without a write", i);

    a_clear_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !status_q[i] && !status_event[i] |=> !status_q[i])
    else $error("STATUS bit %0d set without an event", i);
  end

  // A CRC failure sets SLICE_ERR as well.
  logic [NUM_SLICES-1:0] slice_err_event;

  assign slice_err_event = slice_err_set | crc_err_set;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_err
    if (IS_DECODER) begin : g_decoder
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_n) slice_err_set[s] |=> slice_err_q[s])
      else $error("SLICE_ERR bit %0d not set by its event", s);
    end else begin : g_encoder
      a_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !slice_err_q[s])
      else $error("SLICE_ERR bit %0d set in the encoder", s);
    end

    a_write_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_err_clear[s] && !slice_err_event[s] |=> !slice_err_q[s])
    else $error("SLICE_ERR bit %0d not cleared by a write of one", s);

    a_set_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_err_q[s] && !slice_err_clear[s] |=> slice_err_q[s])
    else $error("SLICE_ERR bit %0d cleared without a write", s);

    a_clear_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !slice_err_q[s] && !slice_err_event[s] |=> !slice_err_q[s])
    else $error("SLICE_ERR bit %0d set without an event", s);
  end

  // CRC ERRORS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_crc_err
    if (IS_DECODER) begin : g_decoder
      a_event_sets :
      assert property (@(posedge clk) disable iff (!rst_n) crc_err_set[s] |=> crc_err_q[s])
      else $error("CRC_ERR bit %0d not set by its event", s);

      a_slice_error_too :
      assert property (@(posedge clk) disable iff (!rst_n)
          crc_err_set[s] |=> slice_err_q[s] && status_q[STATUS_CRC_ERROR] && status_q[2])
      else $error("CRC failure of slice %0d without SLICE_ERR, CRC_ERROR and SLICE_ERROR", s);
    end else begin : g_encoder
      a_zero :
      assert property (@(posedge clk) disable iff (!rst_n) !crc_err_q[s])
      else $error("CRC_ERR bit %0d set in the encoder", s);
    end

    a_write_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        crc_err_clear[s] && !crc_err_set[s] |=> !crc_err_q[s])
    else $error("CRC_ERR bit %0d not cleared by a write of one", s);

    a_set_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        crc_err_q[s] && !crc_err_clear[s] |=> crc_err_q[s])
    else $error("CRC_ERR bit %0d cleared without a write", s);

    a_clear_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !crc_err_q[s] && !crc_err_set[s] |=> !crc_err_q[s])
    else $error("CRC_ERR bit %0d set without an event", s);
  end

  // COUNTER AND INTERRUPT
  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> frame_count_q == $past(
      frame_count_q
  ) + 32'd1)
  else $error("FRAME_COUNT did not advance on frame_done");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_recent |=> irq == $past(
      |(status_q & irq_enable_q)
  ))
  else $error("irq does not follow IRQ_PENDING");

endmodule

bind hsr_regs hsr_regs_chk #(
    .IS_DECODER(IS_DECODER),
    .NUM_SLICES(NUM_SLICES)
) u_regs_chk (.*);
