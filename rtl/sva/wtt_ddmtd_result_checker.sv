// =============================================================================
// wtt_ddmtd_result_checker.sv : DDMTD result register assertions
// =============================================================================

module wtt_ddmtd_result_checker (
    input logic clk,
    input logic rst_n,
    input logic dmtd_result_run,
    input logic take_2_q,
    input logic div_busy,
    input logic result_freq_valid,
    input logic result_phase_valid,
    input logic ddmtd_servo_update
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  a_phase_needs_freq :
  assert property (@(posedge clk) disable iff (!rst_n) result_phase_valid |-> result_freq_valid);

  a_update_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ddmtd_servo_update |-> result_freq_valid);

  a_update_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ddmtd_servo_update |=> !ddmtd_servo_update);

  a_invalid_in_dmtd_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !dmtd_result_run |=> !result_freq_valid && !result_phase_valid);

  // windows are far apart, so a divide never starts while one runs
  a_divider_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_2_q |-> !div_busy);

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_ddmtd_result wtt_ddmtd_result_checker u_ddmtd_result_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .dmtd_result_run   (dmtd_result_run),
    .take_2_q          (take_2_q),
    .div_busy          (div_busy),
    .result_freq_valid (ddmtd_all_result.freq_valid),
    .result_phase_valid(ddmtd_all_result.phase_valid),
    .ddmtd_servo_update(ddmtd_servo_update)
);
