// =============================================================================
// wtt_ddmtd_channel_checker.sv : deglitcher and edge tagger assertions
// =============================================================================

module wtt_ddmtd_channel_checker #(
    parameter int unsigned Log2N    = 14,
    parameter int unsigned TagWidth = 20
) (
    input logic                dmtd_clk,
    input logic                dmtd_rst_n,
    input logic [         1:0] state_q,
    input logic                sample_sync,
    input logic                finish_q,
    input logic [TagWidth-1:0] since_edge_q,
    input logic                channel_all_edge_valid,
    input logic                channel_all_period_ok,
    input logic [TagWidth-1:0] channel_all_edge_period
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  // the tagger fires only from the window state
  a_finish_from_window :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n) finish_q |-> $past(
      state_q
  ) == 2'd2 && state_q == 2'd3);

  a_window_entered_high :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n) state_q == 2'd2 && $past(
      state_q
  ) == 2'd1 |-> $past(
      sample_sync
  ));

  a_period_ok_range :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n)
    channel_all_edge_valid && channel_all_period_ok
    |-> channel_all_edge_period >= TagWidth'(1 << (Log2N - 1)));

  // edges are at least a deglitch window apart
  a_edge_spacing :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n) channel_all_edge_valid |-> $past(
      since_edge_q
  ) >= TagWidth'(1 << (Log2N - 3)));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_ddmtd_channel wtt_ddmtd_channel_checker #(
    .Log2N   (Log2N),
    .TagWidth(TagWidth)
) u_ddmtd_channel_checker (
    .dmtd_clk               (dmtd_clk),
    .dmtd_rst_n             (dmtd_rst_n),
    .state_q                (state_q),
    .sample_sync            (sample_sync),
    .finish_q               (finish_q),
    .since_edge_q           (since_edge_q),
    .channel_all_edge_valid (channel_all_edge_valid),
    .channel_all_period_ok  (channel_all_period_ok),
    .channel_all_edge_period(channel_all_edge_period)
);
