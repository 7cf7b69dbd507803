// =============================================================================
// wtt_merger_arith_checker.sv : merger arithmetic range assertions
// =============================================================================

module wtt_merger_arith_checker
  import wtt_pkg::*;
#(
    parameter int unsigned AdjWidth   = 22,
    parameter int unsigned NsSumWidth = 31
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         total_valid,
    input logic                         ns_sum_valid,
    input logic signed [  AdjWidth-1:0] total_q,
    input logic signed [NsSumWidth-1:0] ns_sum_q
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam logic signed [NsSumWidth-1:0] NsSumLimit = NsSumWidth'(NsPerSec);

  // The capture latency outweighs every fine phase and correction, so the
  // arrival never lies after the capture and only a borrow can occur.
  a_total_negative :
  assert property (@(posedge clk) disable iff (!rst_n) total_valid |-> total_q < 0);

  a_ns_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ns_sum_valid |-> ns_sum_q < NsSumLimit && ns_sum_q > -NsSumLimit);

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_merger_arith wtt_merger_arith_checker #(
    .AdjWidth  (AdjWidth),
    .NsSumWidth(NsSumWidth)
) u_merger_arith_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .total_valid (valid_q[3]),
    .ns_sum_valid(valid_q[5]),
    .total_q     (total_q),
    .ns_sum_q    (ns_sum_q)
);
