// =============================================================================
// wtt_servo_checker.sv : servo state, flag and DAC assertions
// =============================================================================

module wtt_servo_checker
  import wtt_pkg::*;
#(
    parameter int unsigned IntegWidth = 36
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              regs_servo_en,
    input logic             [  DacWidth-1:0] regs_servo_dac_manual,
    input wtt_servo_state_e                  state_q,
    input logic                              freq_lock_q,
    input logic                              phase_lock_q,
    input logic             [IntegWidth-1:0] integ_q,
    input logic             [IntegWidth-1:0] out_q,
    input logic             [  DacWidth-1:0] dac_word,
    input logic                              dac_load,
    input logic                              step_pending_q,
    input logic                              servo_tb_step_valid,
    input logic                              tb_servo_step_done,
    input logic                              tb_servo_step_refused
);

  localparam int unsigned IntegFracWidth = IntegWidth - DacWidth;

  // ===========================================================================
  // State and flags
  // ===========================================================================

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {SERVO_IDLE, SERVO_FREQ, SERVO_STEP, SERVO_PHASE, SERVO_HOLDOVER});

  a_idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_servo_en |=> state_q == SERVO_IDLE);

  a_phase_lock_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_lock_q |-> state_q == SERVO_PHASE);

  a_freq_lock_after_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
    freq_lock_q |-> state_q inside {SERVO_STEP, SERVO_PHASE});

  a_locked_past_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {SERVO_STEP, SERVO_PHASE} |-> freq_lock_q);

  // ===========================================================================
  // Integrator and DAC word
  // ===========================================================================

  // the word is the output's integer part, or the integrator's in holdover
  a_word_from_output :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_servo_en && state_q != SERVO_HOLDOVER |-> dac_word == out_q[IntegWidth-1:IntegFracWidth]);

  a_word_in_holdover :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == SERVO_HOLDOVER |-> dac_word == integ_q[IntegWidth-1:IntegFracWidth]
                                  && out_q == integ_q);

  // a manual load waits out a load in progress
  a_word_manual :
  assert property (@(posedge clk) disable iff (!rst_n)
    !regs_servo_en && !dac_load |=> dac_word == $past(
      regs_servo_dac_manual
  ));

  a_word_changes_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) !dac_load |-> $stable(dac_word));

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dac_load |=> !dac_load);

  // checked from the second reset cycle, once the flops have been reset
  a_word_nominal_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> dac_word == DacNominal && !dac_load);

  // ===========================================================================
  // Step handshake
  // ===========================================================================

  a_step_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    servo_tb_step_valid |-> step_pending_q && !$past(
      step_pending_q
  ));

  a_step_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    servo_tb_step_valid |=> !servo_tb_step_valid);

  a_step_answer_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tb_servo_step_done || tb_servo_step_refused) && step_pending_q |=> !step_pending_q);

endmodule

bind wtt_servo wtt_servo_checker #(
    .IntegWidth(IntegWidth)
) u_servo_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_servo_en        (regs_servo_en),
    .regs_servo_dac_manual(regs_servo_dac_manual),
    .state_q              (state_q),
    .freq_lock_q          (freq_lock_q),
    .phase_lock_q         (phase_lock_q),
    .integ_q              (integ_q),
    .out_q                (out_q),
    .dac_word             (dac_word),
    .dac_load             (dac_load),
    .step_pending_q       (step_pending_q),
    .servo_tb_step_valid  (servo_tb_step_valid),
    .tb_servo_step_done   (tb_servo_step_done),
    .tb_servo_step_refused(tb_servo_step_refused)
);
