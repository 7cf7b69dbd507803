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
    input logic                              tb_servo_step_refused,
    input logic             [          31:0] cfg_freq_unlock_thresh,
    input logic             [          31:0] cfg_step_thresh,
    input logic             [          31:0] cfg_entry_thresh,
    input logic             [           7:0] cfg_unlock_run,
    input logic                              xchg_servo_rec_valid,
    input logic                              rec_take,
    input wtt_freq_t                         freq_error,
    input logic                              at_bound,
    input logic                              work_wide,
    input wtt_interval_t                     work_offset,
    input wtt_freq_t                         frq_work_q,
    input logic             [           7:0] freq_bad_q,
    input logic                              calc_done,
    input logic             [IntegWidth-1:0] calc_integ_result,
    input logic             [IntegWidth-1:0] calc_out_result,
    input logic             [IntegWidth-1:0] calc_operand_integ,
    input logic                              calc_operand_neg,
    input logic                              calc_operand_prop_neg,
    input logic             [          15:0] calc_operand_bound,
    input logic             [          39:0] calc_delta_mag,
    input logic             [          39:0] calc_prop_mag
);

  localparam int unsigned IntegFracWidth = IntegWidth - DacWidth;
  localparam longint IntegMax = (longint'(1) << IntegWidth) - 1;

  function automatic longint clamp_integ(input longint value);
    return (value < 0) ? 0 : (value > IntegMax) ? IntegMax : value;
  endfunction

  function automatic longint run_of(input logic [7:0] run);
    return (run == '0) ? 1 : longint'(run);
  endfunction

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
  // Entry to PHASE and fall back to FREQ
  // ===========================================================================

  // record offset as the compare saw it, two cycles before the state moves
  logic record_not_large;
  logic freq_above_unlock;

  assign record_not_large = !work_wide && (work_offset != {1'b1, {(IntervalWidth - 1) {1'b0}}})
                          && ((work_offset[IntervalWidth-1] ? -work_offset : work_offset)
                              <= wtt_interval_t'(cfg_step_thresh));

  // entry allowed: abs(FREQ_ERROR) < ENTRY_THRESH in the record's arrival
  // cycle, carried with the record into the work buffer
  logic rec_entry_q;
  logic work_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_entry_q  <= 1'b0;
      work_entry_q <= 1'b0;
    end else begin
      if (xchg_servo_rec_valid) begin
        rec_entry_q <= (freq_error[FreqWidth-1] ? -longint'(signed'(freq_error))
                                                : longint'(freq_error))
                     < longint'(cfg_entry_thresh);
      end
      if (rec_take && regs_servo_en) begin
        work_entry_q <= rec_entry_q;
      end
    end
  end
  assign freq_above_unlock = (frq_work_q[FreqWidth-1] ? -longint'(signed'(frq_work_q))
                                                      : longint'(frq_work_q))
                           > longint'(cfg_freq_unlock_thresh);

  a_phase_from_step :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SERVO_PHASE && $past(
      state_q
  ) != SERVO_PHASE |-> $past(
      state_q
  ) == SERVO_STEP);

  // PHASE starts after a step, or on a record that is not large at an
  // allowed entry
  a_phase_entry_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SERVO_PHASE && $past(
      state_q
  ) == SERVO_STEP |-> $past(
      tb_servo_step_done
  ) || ($past(
      record_not_large, 2
  ) && $past(
      work_entry_q
  )));

  // back to FREQ from PHASE only at the end of a run above FREQ_UNLOCK
  a_phase_to_freq_unlock :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SERVO_FREQ && $past(
      state_q
  ) == SERVO_PHASE |-> $past(
      freq_above_unlock, 2
  ) && longint'($past(
      freq_bad_q
  )) + 1 >= run_of(
      $past(cfg_unlock_run)
  ));

  // ===========================================================================
  // Integrator and DAC word
  // ===========================================================================

  // A loop step moves the integrator from I towards I + dI and no further,
  // and the output is exactly the clamped I' + P, so no sum wraps.
  longint integ_before;
  longint integ_after;
  longint integ_target;
  longint out_expected;

  assign integ_before = longint'(calc_operand_integ);
  assign integ_after  = longint'(calc_integ_result);

  always_comb begin
    if (calc_operand_neg) begin
      integ_target = clamp_integ(integ_before - longint'(calc_delta_mag));
    end else begin
      integ_target = clamp_integ(integ_before + longint'(calc_delta_mag));
    end
    if (calc_operand_prop_neg) begin
      out_expected = clamp_integ(integ_after - longint'(calc_prop_mag));
    end else begin
      out_expected = clamp_integ(integ_after + longint'(calc_prop_mag));
    end
  end

  a_integ_towards_target :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_done |-> (calc_operand_neg ? (integ_after <= integ_before && integ_after >= integ_target)
                                    : (integ_after >= integ_before && integ_after <= integ_target)));

  a_out_clamped_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    calc_done |-> longint'(calc_out_result) == out_expected);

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

  // ===========================================================================
  // Bound of the phase term
  // ===========================================================================

  // In PHASE abs(W - I) <= PHASE_BOUND x 2^16 after every step, except where
  // W sits at a rail. The bound is the one the last step used, so that a
  // PHASE_BOUND written between steps does not count until the next step.
  longint step_bound_q;
  longint word_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_bound_q <= 0;
    end else if (calc_done) begin
      step_bound_q <= longint'(calc_operand_bound) <<< 16;
    end
  end

  assign word_gap = longint'(out_q) - longint'(integ_q);

  a_phase_term_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == SERVO_PHASE && longint'(out_q) != 0 && longint'(out_q) != IntegMax
    |-> (word_gap < 0 ? -word_gap : word_gap) <= step_bound_q);

  a_at_bound_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) at_bound |-> state_q == SERVO_PHASE);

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
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_servo_en         (regs_servo_en),
    .regs_servo_dac_manual (regs_servo_dac_manual),
    .state_q               (state_q),
    .freq_lock_q           (freq_lock_q),
    .phase_lock_q          (phase_lock_q),
    .integ_q               (integ_q),
    .out_q                 (out_q),
    .dac_word              (dac_word),
    .dac_load              (dac_load),
    .step_pending_q        (step_pending_q),
    .servo_tb_step_valid   (servo_tb_step_valid),
    .tb_servo_step_done    (tb_servo_step_done),
    .tb_servo_step_refused (tb_servo_step_refused),
    .cfg_freq_unlock_thresh(regs_servo_cfg.freq_unlock_thresh),
    .cfg_step_thresh       (regs_servo_cfg.step_thresh),
    .cfg_entry_thresh      (regs_servo_cfg.entry_thresh),
    .cfg_unlock_run        (regs_servo_cfg.unlock_run),
    .xchg_servo_rec_valid  (xchg_servo_rec_valid),
    .rec_take              (rec_take),
    .freq_error            (freq_error_q),
    .at_bound              (servo_regs_status.at_bound),
    .work_wide             (work_wide),
    .work_offset           (work_offset),
    .frq_work_q            (frq_work_q),
    .freq_bad_q            (freq_bad_q),
    .calc_done             (calc_done),
    .calc_integ_result     (calc_integ_result),
    .calc_out_result       (calc_out_result),
    .calc_operand_integ    (u_calc.integ_q),
    .calc_operand_neg      (u_calc.neg_q),
    .calc_operand_prop_neg (u_calc.prop_neg_q),
    .calc_operand_bound    (u_calc.bound_q),
    .calc_delta_mag        (u_calc.delta_mag_q),
    .calc_prop_mag         (u_calc.prop_mag_q)
);
