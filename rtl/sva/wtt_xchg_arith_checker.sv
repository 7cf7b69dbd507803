// =============================================================================
// wtt_xchg_arith_checker.sv : exchange arithmetic sequencing assertions
// =============================================================================

module wtt_xchg_arith_checker
  import wtt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            engine_arith_start,
    input logic                            arith_engine_busy,
    input logic                            arith_engine_done,
    input wtt_interval_t                   arith_engine_rtt,
    input wtt_interval_t                   arith_engine_delay,
    input wtt_interval_t                   arith_engine_offset,
    input logic signed   [     SecWidth:0] arith_engine_offset_sec,
    input logic          [SubsecWidth-1:0] arith_engine_offset_subsec,
    input logic                            mul_start,
    input logic                            mul_busy,
    input logic                            div_start,
    input logic                            div_busy
);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) arith_engine_done |=> !arith_engine_done);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) arith_engine_done |-> !arith_engine_busy);

  // results held from done until the next start
  a_results_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !arith_engine_busy && !engine_arith_start |=>
      $stable(
      arith_engine_rtt
  ) && $stable(
      arith_engine_delay
  ) && $stable(
      arith_engine_offset
  ) && $stable(
      arith_engine_offset_sec
  ) && $stable(
      arith_engine_offset_subsec
  ));

  a_subsec_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    arith_engine_done |-> arith_engine_offset_subsec < SubsecWidth'(LsbPerSec));

  a_mul_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mul_start |-> !mul_busy && !div_busy);

  a_div_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy && !mul_busy);

endmodule

bind wtt_xchg_arith wtt_xchg_arith_checker u_arith_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .engine_arith_start        (engine_arith_start),
    .arith_engine_busy         (arith_engine_busy),
    .arith_engine_done         (arith_engine_done),
    .arith_engine_rtt          (arith_engine_rtt),
    .arith_engine_delay        (arith_engine_delay),
    .arith_engine_offset       (arith_engine_offset),
    .arith_engine_offset_sec   (arith_engine_offset_sec),
    .arith_engine_offset_subsec(arith_engine_offset_subsec),
    .mul_start                 (mul_start),
    .mul_busy                  (mul_busy),
    .div_start                 (div_start),
    .div_busy                  (div_busy)
);
