// =============================================================================
// wtt_exchange_checker.sv : exchange engine top-level assertions
// =============================================================================

module wtt_exchange_checker
  import wtt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic          [ EpochWidth-1:0] now_epoch,
    input logic                            tb_xchg_stepped,
    input logic          [           31:0] regs_xchg_rtt_max,
    input logic          [   NumPorts-1:0] master_req_valid,
    input logic                            slave_req_valid,
    input logic                            slave_req_port_q,
    input logic          [   NumPorts-1:0] xchg_framer_req_valid,
    input wtt_tx_req_t   [   NumPorts-1:0] xchg_framer_req,
    input logic          [   NumPorts-1:0] framer_xchg_req_ready,
    input logic                            slave_take,
    input logic          [ EpochWidth-1:0] slave_local_epoch,
    input logic                            arith_busy,
    input logic                            arith_done,
    input logic                            xchg_all_rec_valid,
    input logic          [ EpochWidth-1:0] rec_local_epoch,
    input wtt_interval_t                   rec_rtt,
    input logic          [SubsecWidth-1:0] rec_offset_subsec
);

  // ===========================================================================
  // Records
  // ===========================================================================

  // Only entries of the current epoch are dispatched, and a record carries
  // that epoch. It is the current one unless a step came after dispatch.
  logic stepped_since_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped_since_take_q <= 1'b0;
    end else if (slave_take) begin
      stepped_since_take_q <= 1'b0;
    end else if (tb_xchg_stepped) begin
      stepped_since_take_q <= 1'b1;
    end
  end

  a_take_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_take |-> slave_local_epoch == now_epoch);

  a_record_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    xchg_all_rec_valid && !stepped_since_take_q && !tb_xchg_stepped
    |-> rec_local_epoch == now_epoch);

  a_record_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) xchg_all_rec_valid |=> !xchg_all_rec_valid);

  a_record_rtt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    xchg_all_rec_valid |-> !rec_rtt[IntervalWidth-1] &&
                           (rec_rtt <= {16'd0, regs_xchg_rtt_max, 16'd0}));

  a_record_subsec :
  assert property (@(posedge clk) disable iff (!rst_n)
    xchg_all_rec_valid |-> rec_offset_subsec < SubsecWidth'(LsbPerSec));

  // ===========================================================================
  // Arithmetic hand-off
  // ===========================================================================

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) slave_take |-> !arith_busy);

  a_done_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) arith_done |-> !arith_busy);

  // ===========================================================================
  // Transmit requests
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic slave_here;

    assign slave_here = slave_req_valid && (slave_req_port_q == 1'(p));

    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) !(master_req_valid[p] && slave_here));

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      xchg_framer_req_valid[p] && !framer_xchg_req_ready[p]
      |=> xchg_framer_req_valid[p] && $stable(
        xchg_framer_req[p]
    ));

    c_request_wait :
    cover property (@(posedge clk) disable iff (!rst_n)
      xchg_framer_req_valid[p] && !framer_xchg_req_ready[p]);
  end

  c_step_record :
  cover property (@(posedge clk) disable iff (!rst_n) tb_xchg_stepped && arith_busy);

endmodule

bind wtt_exchange wtt_exchange_checker u_exchange_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .now_epoch            (tb_xchg_now.epoch),
    .tb_xchg_stepped      (tb_xchg_stepped),
    .regs_xchg_rtt_max    (regs_xchg_rtt_max),
    .master_req_valid     (master_req_valid),
    .slave_req_valid      (slave_req_valid),
    .slave_req_port_q     (slave_req_port_q),
    .xchg_framer_req_valid(xchg_framer_req_valid),
    .xchg_framer_req      (xchg_framer_req),
    .framer_xchg_req_ready(framer_xchg_req_ready),
    .slave_take           (slave_take),
    .slave_local_epoch    (slave_local_epoch),
    .arith_busy           (arith_busy),
    .arith_done           (arith_done),
    .xchg_all_rec_valid   (xchg_all_rec_valid),
    .rec_local_epoch      (xchg_all_rec.local_epoch),
    .rec_rtt              (xchg_all_rec.rtt),
    .rec_offset_subsec    (xchg_all_rec.offset_subsec)
);
