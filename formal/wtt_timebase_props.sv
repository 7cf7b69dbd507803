// =============================================================================
// wtt_timebase_props.sv : time base order, range and epoch properties
// =============================================================================

module wtt_timebase_props
  import wtt_pkg::*;
#(
    parameter int unsigned LowWidth    = 32,
    parameter int unsigned AmountWidth = SlewRateWidth + 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input wtt_stamp_t                            tb_all_now,
    input logic                                  tb_all_stepped,
    input logic                                  tb_servo_step_done,
    input logic                                  tb_regs_step_done,
    input logic       [            LowWidth-1:0] run_low_q,
    input logic       [SubsecWidth-LowWidth-1:0] run_high_q,
    input logic                                  run_high_end_q,
    input logic       [            LowWidth-1:0] run_sec_low_q,
    input logic                                  run_sec_carry_q,
    input logic       [         AmountWidth-1:0] slew_rate_q,
    input logic       [         AmountWidth-1:0] slew_amount_q,
    input logic       [            LowWidth-1:0] inc_q,
    input logic       [            LowWidth-1:0] inc_past_end_q
);

  // verilator lint_off SYNCASYNCNET

  localparam longint MaxSlew = 64'd32768;
  localparam logic [SubsecWidth-1:0] Second = SubsecWidth'(LsbPerSec);
  localparam logic [LowWidth-1:0] Period = LowWidth'(PeriodLsb);

  // ===========================================================================
  // Previous output
  // ===========================================================================

  logic                      chk_past_valid_q;
  wtt_stamp_t                chk_past_q;
  longint                    chk_delta;
  logic       [SecWidth-1:0] chk_next_sec;
  logic                      chk_forward;
  logic                      chk_epoch_ok;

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
  assign chk_forward = (chk_delta >= longint'(PeriodLsb) - MaxSlew) &&
      (chk_delta <= longint'(PeriodLsb) + MaxSlew) &&
      ((tb_all_now.value.sec == chk_past_q.value.sec) || (tb_all_now.value.sec == chk_next_sec));
  assign chk_epoch_ok = tb_all_now.epoch == chk_past_q.epoch + EpochWidth'(tb_all_stepped);

  // ===========================================================================
  // Helper invariants of the running counter and the slew
  // ===========================================================================

  logic chk_run_sane;
  logic chk_slew_sane;

  assign chk_run_sane = ({run_high_q, run_low_q} < Second) &&
      (run_high_end_q == (run_high_q == Second[SubsecWidth-1:LowWidth])) &&
      (!run_sec_carry_q || (run_sec_low_q == '0));
  assign chk_slew_sane = (slew_rate_q <= AmountWidth'(MaxSlew)) &&
      (slew_amount_q <= AmountWidth'(MaxSlew)) && (inc_q >= Period - LowWidth'(MaxSlew)) &&
      (inc_q <= Period + LowWidth'(MaxSlew)) && (inc_past_end_q == inc_q - Second[LowWidth-1:0]);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      // forward by one period within the slew, except in a step cycle
      f_forward : assert (!(chk_past_valid_q && !tb_all_stepped) || chk_forward);
      f_ns_range : assert (tb_all_now.value.ns < NsWidth'(NsPerSec));
      // the epoch moves by exactly one on a step and never otherwise
      f_epoch : assert (!chk_past_valid_q || chk_epoch_ok);
      f_done_with_step : assert (tb_all_stepped == (tb_servo_step_done || tb_regs_step_done));
      // helpers
      f_run_sane : assert (chk_run_sane);
      f_slew_sane : assert (chk_slew_sane);
      // reachability
      f_cover_step : cover (tb_all_stepped && chk_past_valid_q);
      f_cover_rollover_after_step :
      cover (!tb_all_stepped && (tb_all_now.value.sec != chk_past_q.value.sec) &&
             (chk_past_q.epoch != '0));
    end
  end
`else
  a_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_past_valid_q && !tb_all_stepped |-> chk_forward);

  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) tb_all_now.value.ns < NsWidth'(NsPerSec));

  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) chk_past_valid_q |-> chk_epoch_ok);

  a_done_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    tb_all_stepped == (tb_servo_step_done || tb_regs_step_done));

  a_run_sane :
  assert property (@(posedge clk) disable iff (!rst_n) chk_run_sane);

  a_slew_sane :
  assert property (@(posedge clk) disable iff (!rst_n) chk_slew_sane);
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_timebase wtt_timebase_props #(
    .LowWidth   (LowWidth),
    .AmountWidth(AmountWidth)
) u_timebase_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .tb_all_now        (tb_all_now),
    .tb_all_stepped    (tb_all_stepped),
    .tb_servo_step_done(tb_servo_step_done),
    .tb_regs_step_done (tb_regs_step_done),
    .run_low_q         (run_low_q),
    .run_high_q        (run_high_q),
    .run_high_end_q    (run_high_end_q),
    .run_sec_low_q     (run_sec_low_q),
    .run_sec_carry_q   (run_sec_carry_q),
    .slew_rate_q       (slew_rate_q),
    .slew_amount_q     (slew_amount_q),
    .inc_q             (inc_q),
    .inc_past_end_q    (inc_past_end_q)
);
