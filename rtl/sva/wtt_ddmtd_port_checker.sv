// =============================================================================
// wtt_ddmtd_port_checker.sv : DDMTD window and message assertions
// =============================================================================

module wtt_ddmtd_port_checker (
    input logic       dmtd_clk,
    input logic       dmtd_rst_n,
    input logic       run_q,
    input logic [2:0] avg_log2_q,
    input logic [7:0] count_q,
    input logic       port_result_valid,
    input logic       port_result_ready,
    input logic       port_result_freq_valid,
    input logic       port_result_phase_valid,
    input logic       port_result_freq_update
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  a_count_in_window :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n)
    run_q |-> count_q < (8'd1 << avg_log2_q));

  // a message stays offered until the crossing takes it
  a_message_held :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n)
    port_result_valid && !port_result_ready |=> port_result_valid);

  a_message_phase_needs_freq :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n)
    port_result_valid && port_result_freq_update && port_result_phase_valid
    |-> port_result_freq_valid);

  a_phase_message_clears :
  assert property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n)
    port_result_valid && !port_result_freq_update |-> !port_result_phase_valid);

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_ddmtd_port wtt_ddmtd_port_checker u_ddmtd_port_checker (
    .dmtd_clk               (dmtd_clk),
    .dmtd_rst_n             (dmtd_rst_n),
    .run_q                  (run_q),
    .avg_log2_q             (avg_log2_q),
    .count_q                (count_q),
    .port_result_valid      (port_result_valid),
    .port_result_ready      (port_result_ready),
    .port_result_freq_valid (port_result_freq_valid),
    .port_result_phase_valid(port_result_phase_valid),
    .port_result_freq_update(port_result_freq_update)
);
