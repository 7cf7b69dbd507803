// =============================================================================
// wtt_timebase_checker.sv : time base assertions
// =============================================================================

module wtt_timebase_checker
  import wtt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input wtt_stamp_t tb_all_now,
    input logic       tb_all_second,
    input logic       tb_all_stepped,
    input logic       tb_servo_step_done,
    input logic       tb_servo_step_refused,
    input logic       tb_regs_step_done,
    input logic       tb_regs_step_refused
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam longint MaxSlew = 64'd32768;

  // ===========================================================================
  // Period to period
  // ===========================================================================

  logic                      chk_past_valid_q;
  wtt_stamp_t                chk_past_q;
  longint                    chk_delta;
  logic       [SecWidth-1:0] chk_next_sec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_past_valid_q <= 1'b0;
      chk_past_q       <= '0;
    end else begin
      chk_past_valid_q <= 1'b1;
      chk_past_q       <= tb_all_now;
    end
  end

  assign chk_next_sec = chk_past_q.value.sec + 1'b1;
  assign chk_delta = longint'({tb_all_now.value.ns, tb_all_now.value.frac}) -
      longint'({chk_past_q.value.ns, chk_past_q.value.frac}) +
      ((tb_all_now.value.sec != chk_past_q.value.sec) ? longint'(LsbPerSec) : 64'sd0);

  // forward by one period plus at most the largest slew, unless stepped
  a_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_past_valid_q && !tb_all_stepped |->
      chk_delta >= longint'(PeriodLsb) - MaxSlew && chk_delta <= longint'(PeriodLsb) + MaxSlew);

  a_seconds_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_past_valid_q && !tb_all_stepped |->
      tb_all_now.value.sec == chk_past_q.value.sec || tb_all_now.value.sec == chk_next_sec);

  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) tb_all_now.value.ns < NsWidth'(NsPerSec));

  a_second_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_past_valid_q && !tb_all_stepped |->
      tb_all_second == (tb_all_now.value.sec != chk_past_q.value.sec));

  a_no_second_on_step :
  assert property (@(posedge clk) disable iff (!rst_n) tb_all_stepped |-> !tb_all_second);

  // ===========================================================================
  // Epoch and step handshakes
  // ===========================================================================

  a_epoch_on_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_past_valid_q && tb_all_stepped |-> tb_all_now.epoch == chk_past_q.epoch + 1'b1);

  a_epoch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_past_valid_q && !tb_all_stepped |-> tb_all_now.epoch == chk_past_q.epoch);

  a_done_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_all_stepped == (tb_servo_step_done || tb_regs_step_done));

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(tb_servo_step_done && tb_regs_step_done));

  a_servo_done_or_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tb_servo_step_done && tb_servo_step_refused));

  a_regs_done_or_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tb_regs_step_done && tb_regs_step_refused));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_timebase wtt_timebase_checker u_timebase_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tb_all_now           (tb_all_now),
    .tb_all_second        (tb_all_second),
    .tb_all_stepped       (tb_all_stepped),
    .tb_servo_step_done   (tb_servo_step_done),
    .tb_servo_step_refused(tb_servo_step_refused),
    .tb_regs_step_done    (tb_regs_step_done),
    .tb_regs_step_refused (tb_regs_step_refused)
);
