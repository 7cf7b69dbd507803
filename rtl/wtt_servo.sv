// =============================================================================
// wtt_servo.sv : frequency and phase servo with lock, holdover and the
//                 frequency-aided, bounded phase loop
// =============================================================================

module wtt_servo
  import wtt_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  wtt_servo_cfg_t                     regs_servo_cfg,
    input  logic                               regs_servo_en,
    input  logic              [NumPorts*2-1:0] regs_servo_roles,
    input  logic              [  DacWidth-1:0] regs_servo_dac_manual,
    input  logic                               regs_servo_dac_manual_load,
    input  logic              [  NumPorts-1:0] framer_servo_link_up,
    input  wtt_ddmtd_t        [  NumPorts-1:0] ddmtd_servo_result,
    input  logic              [  NumPorts-1:0] ddmtd_servo_update,
    input  logic                               xchg_servo_rec_valid,
    input  wtt_xrec_t                          xchg_servo_rec,
    input  logic              [EpochWidth-1:0] tb_servo_epoch,
    output logic                               servo_tb_step_valid,
    output wtt_step_t                          servo_tb_step,
    input  logic                               tb_servo_step_done,
    input  logic                               tb_servo_step_refused,
    output logic              [  DacWidth-1:0] dac_word,
    output logic                               dac_load,
    output wtt_servo_status_t                  servo_regs_status
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned IntegFracWidth = 16;
  localparam int unsigned IntegWidth = DacWidth + IntegFracWidth;
  localparam int unsigned RunWidth = 8;
  localparam int unsigned HalfWidth = 32;

  localparam logic [IntegWidth-1:0] IntegNominal = {DacNominal, {IntegFracWidth{1'b0}}};
  localparam logic [DacWidth-1:0] DacMax = '1;
  localparam logic [31:0] ErrorMagMax = 32'h8000_0000;

  typedef enum logic [3:0] {
    SEQ_IDLE        = 4'd0,
    SEQ_REC_MAG_LO  = 4'd1,
    SEQ_REC_MAG_HI  = 4'd2,
    SEQ_REC_CMP     = 4'd3,
    SEQ_REC_DECIDE  = 4'd4,
    SEQ_FRQ_MAG     = 4'd5,
    SEQ_FRQ_CMP     = 4'd6,
    SEQ_FRQ_DECIDE  = 4'd7,
    SEQ_HOLD_MAG    = 4'd8,
    SEQ_HOLD_DECIDE = 4'd9,
    SEQ_CALC        = 4'd10,
    SEQ_STEP_LO     = 4'd11,
    SEQ_STEP_HI     = 4'd12,
    SEQ_STEP_WAIT   = 4'd13
  } seq_state_e;

  typedef enum logic {
    CAUSE_LINK   = 1'b0,
    CAUSE_MISSED = 1'b1
  } hold_cause_e;

  // ===========================================================================
  // Servo state and flags
  // ===========================================================================

  wtt_servo_state_e                   state_q;
  hold_cause_e                        cause_q;
  logic                               freq_lock_q;
  logic                               phase_lock_q;
  seq_state_e                         seq_q;
  logic             [ IntegWidth-1:0] integ_q;
  logic             [ IntegWidth-1:0] out_q;
  logic             [   DacWidth-1:0] dac_word_q;
  logic                               dac_load_q;
  logic                               manual_owed_q;
  logic                               servo_en_q;
  logic                               step_pending_q;
  logic                               bound_q;  // phase term held at the bound
  logic                               recover_q;  // coarse record since the last valid one
  logic                               bound_neg_q;  // held at -B

  // ===========================================================================
  // Slave port and event buffers
  // ===========================================================================

  logic                               link_ok;
  logic                               link_lost_q;
  logic                               link_lost_take;
  wtt_ddmtd_t                         slave_ddmtd;
  logic                               slave_update;
  logic                               rec_pending_q;
  logic                               rec_old;
  logic                               rec_coarse;
  logic                               rec_take;
  logic                               work_wide;
  wtt_interval_t                      work_offset;
  logic signed      [     SecWidth:0] work_offset_sec;
  logic             [SubsecWidth-1:0] work_offset_subsec;
  logic                               frq_pending_q;
  wtt_freq_t                          frq_q;
  logic                               frq_take;
  wtt_freq_t                          frq_work_q;
  logic                               frq_neg_q;
  wtt_freq_t                          freq_error_q;

  wtt_servo_input u_input (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_servo_en                 (regs_servo_en),
      .regs_servo_roles              (regs_servo_roles),
      .framer_servo_link_up          (framer_servo_link_up),
      .ddmtd_servo_result            (ddmtd_servo_result),
      .ddmtd_servo_update            (ddmtd_servo_update),
      .xchg_servo_rec_valid          (xchg_servo_rec_valid),
      .xchg_servo_rec                (xchg_servo_rec),
      .tb_servo_epoch                (tb_servo_epoch),
      .link_lost_take                (link_lost_take),
      .rec_take                      (rec_take),
      .frq_take                      (frq_take),
      .input_servo_link_ok           (link_ok),
      .input_servo_link_lost         (link_lost_q),
      .input_servo_slave             (slave_ddmtd),
      .input_servo_slave_update      (slave_update),
      .input_servo_rec_pending       (rec_pending_q),
      .input_servo_rec_old           (rec_old),
      .input_servo_rec_coarse        (rec_coarse),
      .input_servo_work_wide         (work_wide),
      .input_servo_work_offset       (work_offset),
      .input_servo_work_offset_sec   (work_offset_sec),
      .input_servo_work_offset_subsec(work_offset_subsec),
      .input_servo_frq_pending       (frq_pending_q),
      .input_servo_frq               (frq_q),
      .input_servo_freq_error        (freq_error_q)
  );

  // ===========================================================================
  // Missed exchanges
  // ===========================================================================

  logic miss_tick;

  wtt_servo_miss u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .xchg_servo_rec_valid(xchg_servo_rec_valid),
      .xchg_servo_rec_seq  (xchg_servo_rec.seq),
      .servo_miss_run      (state_q == SERVO_PHASE),
      .miss_servo_tick     (miss_tick)
  );

  // ===========================================================================
  // Run counters
  // ===========================================================================

  function automatic logic [RunWidth-1:0] count_up(input logic [RunWidth-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic logic run_reached(input logic [RunWidth-1:0] count,
                                       input logic [RunWidth-1:0] run);
    return (run == '0) ? (count != '0) : (count >= run);
  endfunction

  logic [RunWidth-1:0] freq_ok_q;
  logic [RunWidth-1:0] freq_bad_q;
  logic [RunWidth-1:0] phase_ok_q;
  logic [RunWidth-1:0] phase_bad_q;
  logic [RunWidth-1:0] large_q;
  logic [RunWidth-1:0] missed_q;
  logic                counters_clear;
  logic                missed_by_record;
  logic                missed_reset;
  logic                missed_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_q <= '0;
    end else if (counters_clear || missed_reset) begin
      missed_q <= '0;
    end else if (miss_tick && missed_by_record) begin
      missed_q <= count_up(count_up(missed_q));
    end else if (miss_tick || missed_by_record) begin
      missed_q <= count_up(missed_q);
    end
  end

  assign missed_full = (regs_servo_cfg.missed_run != '0) && (missed_q >= regs_servo_cfg.missed_run);

  // ===========================================================================
  // Magnitudes and threshold compares
  // ===========================================================================

  logic [    HalfWidth:0] mag_low_sum;
  logic [  HalfWidth-1:0] mag_high_sum;
  logic [2*HalfWidth-1:0] mag_q;
  logic                   mag_carry_q;
  logic                   rec_neg;
  logic [  HalfWidth-1:0] frq_mag;
  logic [  HalfWidth-1:0] hold_freq_mag;

  assign rec_neg = work_offset[IntervalWidth-1];
  assign mag_low_sum  = rec_neg ? {1'b0, ~work_offset[HalfWidth-1:0]} + 33'd1
                                : {1'b0, work_offset[HalfWidth-1:0]};
  assign mag_high_sum = rec_neg ? ~work_offset[2*HalfWidth-1:HalfWidth] + HalfWidth'(mag_carry_q)
                                : work_offset[2*HalfWidth-1:HalfWidth];
  assign frq_mag = frq_work_q[FreqWidth-1] ? ~frq_work_q + 1'b1 : frq_work_q;
  assign hold_freq_mag = slave_ddmtd.freq[FreqWidth-1] ? ~slave_ddmtd.freq + 1'b1
                                                       : slave_ddmtd.freq;

  // ===========================================================================
  // PHASE entry: abs(FREQ_ERROR) < ENTRY_THRESH when the record arrives
  // ===========================================================================

  // freq_error_mag_q is abs(FREQ_ERROR) in every cycle: it is loaded with the
  // FREQ_ERROR register. A record is judged in its arrival cycle against the
  // registered value, so a frequency update of the same cycle is not seen.
  // The flag travels with the record into the work buffer as the record does.
  logic [HalfWidth-1:0] freq_error_mag_q;
  logic                 rec_entry_q;
  logic                 work_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_error_mag_q <= '0;
    end else if (slave_update) begin
      freq_error_mag_q <= hold_freq_mag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_entry_q  <= 1'b0;
      work_entry_q <= 1'b0;
    end else begin
      if (xchg_servo_rec_valid) begin
        rec_entry_q <= freq_error_mag_q < regs_servo_cfg.entry_thresh;
      end
      if (rec_take && regs_servo_en) begin
        work_entry_q <= rec_entry_q;
      end
    end
  end

  // ===========================================================================
  // Aid error e = clamp(y + h x BOUND_FREQ, -2^31, 2^31 - 1)
  // ===========================================================================

  // SEQ_FRQ_MAG: the low 32 bits and the carry, one 32-bit add. SEQ_FRQ_CMP:
  // the two bits above from the carry, the clamp and the magnitude, one
  // 32-bit increment.
  logic                 aid_sel;
  logic [  HalfWidth:0] aid_sum;
  logic [  HalfWidth:0] aid_sum_q;
  logic [          1:0] aid_top;
  logic                 aid_high;
  logic                 aid_low;
  logic                 aid_neg;
  logic [HalfWidth-1:0] aid_mag;

  assign aid_sel = (state_q == SERVO_PHASE) && bound_q && !recover_q;
  assign aid_sum = {1'b0, frq_work_q}
                 + {1'b0, bound_neg_q ? ~regs_servo_cfg.bound_freq : regs_servo_cfg.bound_freq}
                 + (HalfWidth + 1)'(bound_neg_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aid_sum_q <= '0;
    end else if (seq_q == SEQ_FRQ_MAG) begin
      aid_sum_q <= aid_sum;
    end
  end

  // bits 33:32 of the 34-bit sum of sext(y) and +-BOUND_FREQ
  assign aid_top  = {frq_neg_q, frq_neg_q} + {bound_neg_q, bound_neg_q} + 2'(aid_sum_q[HalfWidth]);
  assign aid_high = !aid_top[1] && ((aid_top[0]) || aid_sum_q[HalfWidth-1]);
  assign aid_low  = aid_top[1] && (!aid_top[0] || !aid_sum_q[HalfWidth-1]);
  assign aid_neg  = aid_top[1];
  always_comb begin
    if (aid_high) begin
      aid_mag = ErrorMagMax - 1'b1;
    end else if (aid_low) begin
      aid_mag = ErrorMagMax;
    end else if (aid_neg) begin
      aid_mag = ~aid_sum_q[HalfWidth-1:0] + 1'b1;
    end else begin
      aid_mag = aid_sum_q[HalfWidth-1:0];
    end
  end

  // compare flags of the operation in progress
  logic                 below_lock_q;
  logic                 above_unlock_q;
  logic                 large_q_flag;
  logic [HalfWidth-1:0] error_mag_q;
  logic                 error_neg_q;
  logic                 hold_valid_q;

  logic [HalfWidth-1:0] mag_high_word;
  logic [HalfWidth-1:0] mag_low_word;
  logic                 mag_wide;

  assign mag_high_word = mag_q[2*HalfWidth-1:HalfWidth];
  assign mag_low_word  = mag_q[HalfWidth-1:0];
  assign mag_wide      = mag_high_word != '0;

  // ===========================================================================
  // PI datapath
  // ===========================================================================

  logic                       calc_flush;
  logic                       calc_start;
  wtt_gain_t                  calc_kp;
  wtt_gain_t                  calc_ki;
  logic      [IntegWidth-1:0] calc_integ;
  logic                       calc_busy;
  logic                       calc_done;
  logic      [IntegWidth-1:0] calc_integ_result;
  logic      [IntegWidth-1:0] calc_out_result;
  logic                       calc_at_bound;
  logic                       calc_bound_neg;
  logic                       calc_phase_q;
  logic                       calc_aid_q;
  logic                       calc_recover_q;
  logic                       calc_unlock_q;

  wtt_servo_calc #(
      .IntegWidth(IntegWidth)
  ) u_calc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .servo_calc_flush    (calc_flush),
      .servo_calc_start    (calc_start),
      .servo_calc_error_neg(error_neg_q),
      .servo_calc_error_mag(error_mag_q),
      .servo_calc_kp       (calc_kp),
      .servo_calc_ki       (calc_ki),
      .servo_calc_integ    (calc_integ),
      .servo_calc_bound_en (calc_phase_q),
      .servo_calc_aid      (calc_aid_q),
      .servo_calc_aid_neg  (bound_neg_q),
      .servo_calc_bound    (regs_servo_cfg.phase_bound),
      .calc_servo_busy     (calc_busy),
      .calc_servo_done     (calc_done),
      .calc_servo_integ    (calc_integ_result),
      .calc_servo_out      (calc_out_result),
      .calc_servo_at_bound (calc_at_bound),
      .calc_servo_bound_neg(calc_bound_neg)
  );

  assign calc_kp    = calc_phase_q ? regs_servo_cfg.phase_kp
                    : calc_recover_q ? '0 : regs_servo_cfg.freq_kp;
  assign calc_ki = calc_phase_q ? regs_servo_cfg.phase_ki : regs_servo_cfg.freq_ki;
  assign calc_flush = !regs_servo_en;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic active_state;
  logic servo_en_fall;
  logic seq_free;

  assign active_state  = (state_q == SERVO_FREQ) || (state_q == SERVO_STEP)
                       || (state_q == SERVO_PHASE);
  assign servo_en_fall = servo_en_q && !regs_servo_en;
  // The cycle of a load is part of its operation, so loads are never adjacent.
  assign seq_free = regs_servo_en && (seq_q == SEQ_IDLE) && !step_pending_q && !dac_load_q;

  // sequencer decisions, one per cycle
  logic go_link_hold;
  logic go_missed_hold;
  logic go_hold_exit;
  logic go_record;
  logic go_freq;
  logic hold_link_seen;

  assign go_link_hold = seq_free && active_state && (link_lost_q || !link_ok);
  assign hold_link_seen = seq_free && (state_q == SERVO_HOLDOVER) && (link_lost_q || !link_ok);
  assign go_missed_hold = seq_free && !go_link_hold && (state_q == SERVO_PHASE) && missed_full;
  assign go_hold_exit   = seq_free && (state_q == SERVO_HOLDOVER) && (cause_q == CAUSE_LINK)
                        && !link_lost_q && link_ok && slave_ddmtd.freq_valid;
  assign go_record      = seq_free && !go_link_hold && !go_missed_hold && !go_hold_exit
                        && rec_pending_q && !xchg_servo_rec_valid;
  assign go_freq        = seq_free && !go_link_hold && !go_missed_hold && !go_hold_exit
                        && !go_record && frq_pending_q && !slave_update;

  assign link_lost_take = seq_free;
  assign rec_take = go_record || !regs_servo_en;
  assign frq_take = go_freq || !regs_servo_en;

  // record classification at the start of its handling
  logic rec_valid;
  assign rec_valid = !rec_old && !rec_coarse;

  assign missed_by_record = go_record && !rec_old && rec_coarse && (state_q == SERVO_PHASE);

  logic                record_decide;
  logic                record_to_phase;
  logic                record_step;
  logic                record_update;
  logic                freq_decide;
  logic                freq_lock_reached;
  logic                freq_unlock_reached;
  logic [RunWidth-1:0] freq_ok_next;
  logic [RunWidth-1:0] freq_bad_next;
  logic [RunWidth-1:0] phase_ok_next;
  logic [RunWidth-1:0] phase_bad_next;
  logic [RunWidth-1:0] large_next;
  logic                below_freq;
  logic                above_freq_unlock;

  assign record_decide = (seq_q == SEQ_REC_DECIDE);
  assign freq_decide   = (seq_q == SEQ_FRQ_DECIDE);

  // record in STEP or PHASE
  // STEP acts only on a record at an allowed entry (abs(FREQ_ERROR) below
  // ENTRY_THRESH when the record arrived): a large one steps, any other
  // enters PHASE as its first phase update. PHASE steps after step_run large
  // records.
  logic record_in_phase;
  logic record_counts;

  assign large_next = large_q_flag ? count_up(large_q) : '0;
  assign record_in_phase = record_decide && (state_q == SERVO_PHASE);
  assign record_step = record_decide && ((state_q == SERVO_STEP) ? work_entry_q && large_q_flag
                                         : large_q_flag && run_reached(
      large_next, regs_servo_cfg.step_run
  ));
  assign record_to_phase = record_decide && (state_q == SERVO_STEP) && work_entry_q
                         && !large_q_flag;
  assign record_update = record_to_phase || (record_in_phase && !large_q_flag);
  assign record_counts = record_to_phase || record_in_phase;
  assign phase_ok_next = below_lock_q ? count_up(record_to_phase ? '0 : phase_ok_q) : '0;
  assign phase_bad_next = above_unlock_q ? count_up(phase_bad_q) : '0;

  // frequency update
  assign freq_ok_next = below_freq ? count_up(freq_ok_q) : '0;
  assign freq_bad_next = above_freq_unlock ? count_up(freq_bad_q) : '0;
  assign freq_lock_reached = freq_decide && (state_q == SERVO_FREQ) && run_reached(
      freq_ok_next, regs_servo_cfg.freq_lock_run
  );
  assign freq_unlock_reached = freq_decide
                             && ((state_q == SERVO_STEP) || (state_q == SERVO_PHASE))
                             && run_reached(
      freq_bad_next, regs_servo_cfg.unlock_run
  );

  // A frequency update in PHASE with the recovery or the bound flag set makes
  // a recovery or an aid step. An unlock it reaches then acts when the step is
  // done, as in STEP.
  logic phase_freq_step;
  logic unlock_phase_now;

  assign phase_freq_step = (state_q == SERVO_PHASE) && (bound_q || recover_q);
  assign unlock_phase_now = freq_unlock_reached && (state_q == SERVO_PHASE) && !phase_freq_step;

  assign counters_clear = !regs_servo_en || go_link_hold || go_missed_hold || go_hold_exit
                        || (seq_q == SEQ_HOLD_DECIDE) || (record_step && state_q == SERVO_PHASE)
                        || freq_lock_reached
                        || (seq_q == SEQ_STEP_WAIT && tb_servo_step_done)
                        || (seq_q == SEQ_CALC && calc_done && calc_unlock_q)
                        || unlock_phase_now;
  assign missed_reset = go_record && rec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_work_q <= '0;
      frq_neg_q  <= 1'b0;
    end else if (go_freq) begin
      frq_work_q <= frq_q;
    end else if (seq_q == SEQ_FRQ_MAG) begin
      frq_neg_q <= frq_work_q[FreqWidth-1];
    end
  end

  // magnitude registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_q       <= '0;
      mag_carry_q <= 1'b0;
    end else if (seq_q == SEQ_REC_MAG_LO) begin
      mag_q[HalfWidth-1:0] <= mag_low_sum[HalfWidth-1:0];
      mag_carry_q          <= mag_low_sum[HalfWidth];
    end else if (seq_q == SEQ_REC_MAG_HI) begin
      mag_q[2*HalfWidth-1:HalfWidth] <= mag_high_sum;
    end else if (seq_q == SEQ_FRQ_MAG) begin
      mag_q <= {{HalfWidth{1'b0}}, frq_mag};
    end else if (seq_q == SEQ_HOLD_MAG) begin
      mag_q <= {{HalfWidth{1'b0}}, hold_freq_mag};
    end
  end

  // compares, one 32-bit compare per flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_lock_q   <= 1'b0;
      above_unlock_q <= 1'b0;
      large_q_flag   <= 1'b0;
      error_mag_q    <= '0;
      error_neg_q    <= 1'b0;
    end else if (seq_q == SEQ_REC_CMP) begin
      below_lock_q <= !mag_wide && !work_wide && (mag_low_word < regs_servo_cfg.phase_thresh);
      above_unlock_q <= mag_wide || work_wide
                      || (mag_low_word > regs_servo_cfg.phase_unlock_thresh);
      large_q_flag <= mag_wide || work_wide || (mag_low_word > regs_servo_cfg.step_thresh);
      // error = clamp(-offset) as sign and magnitude
      error_neg_q <= !rec_neg && (mag_q != '0);
      if (mag_wide || mag_low_word > ErrorMagMax) begin
        error_mag_q <= rec_neg ? ErrorMagMax - 1'b1 : ErrorMagMax;
      end else if (rec_neg && mag_low_word == ErrorMagMax) begin
        error_mag_q <= ErrorMagMax - 1'b1;
      end else begin
        error_mag_q <= mag_low_word;
      end
    end else if (seq_q == SEQ_FRQ_CMP) begin
      below_lock_q   <= mag_low_word < regs_servo_cfg.freq_thresh;
      above_unlock_q <= mag_low_word > regs_servo_cfg.freq_unlock_thresh;
      error_neg_q    <= aid_sel ? aid_neg : frq_neg_q;
      error_mag_q    <= aid_sel ? aid_mag : mag_low_word;
    end
  end

  assign below_freq        = below_lock_q;
  assign above_freq_unlock = above_unlock_q;

  // hold exit snapshot of the frequency valid flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (seq_q == SEQ_HOLD_MAG) begin
      hold_valid_q <= slave_ddmtd.freq_valid;
    end
  end

  // datapath start
  assign calc_start = (record_update && !record_step)
                    || (freq_decide && ((state_q == SERVO_FREQ) || (state_q == SERVO_STEP)
                                        || phase_freq_step));
  assign calc_integ = (record_to_phase) ? out_q : integ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_phase_q   <= 1'b0;
      calc_aid_q     <= 1'b0;
      calc_recover_q <= 1'b0;
      calc_unlock_q  <= 1'b0;
    end else if (seq_q == SEQ_REC_CMP) begin
      calc_phase_q   <= 1'b1;
      calc_aid_q     <= 1'b0;
      calc_recover_q <= 1'b0;
      calc_unlock_q  <= 1'b0;
    end else if (seq_q == SEQ_FRQ_CMP) begin
      calc_phase_q   <= 1'b0;
      calc_aid_q     <= aid_sel;
      calc_recover_q <= (state_q == SERVO_PHASE) && recover_q;
      calc_unlock_q  <= 1'b0;
    end else if (freq_decide) begin
      calc_unlock_q <= freq_unlock_reached;
    end
  end

  // sequencer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= SEQ_IDLE;
    end else if (!regs_servo_en && !(seq_q == SEQ_STEP_WAIT && step_pending_q)) begin
      seq_q <= SEQ_IDLE;
    end else begin
      unique case (seq_q)
        SEQ_IDLE: begin
          if (go_hold_exit) begin
            seq_q <= SEQ_HOLD_MAG;
          end else if (go_record && rec_valid) begin
            if ((state_q == SERVO_STEP) || (state_q == SERVO_PHASE)) begin
              seq_q <= SEQ_REC_MAG_LO;
            end else if ((state_q == SERVO_HOLDOVER) && (cause_q == CAUSE_MISSED)
                         && !hold_link_seen) begin
              seq_q <= SEQ_HOLD_MAG;
            end
          end else if (go_freq) begin
            seq_q <= SEQ_FRQ_MAG;
          end
        end
        SEQ_REC_MAG_LO: seq_q <= SEQ_REC_MAG_HI;
        SEQ_REC_MAG_HI: seq_q <= SEQ_REC_CMP;
        SEQ_REC_CMP:    seq_q <= SEQ_REC_DECIDE;
        SEQ_REC_DECIDE: begin
          if (record_step) begin
            seq_q <= SEQ_STEP_LO;
          end else if (record_update) begin
            seq_q <= SEQ_CALC;
          end else begin
            seq_q <= SEQ_IDLE;
          end
        end
        SEQ_FRQ_MAG: seq_q <= SEQ_FRQ_CMP;
        SEQ_FRQ_CMP: seq_q <= SEQ_FRQ_DECIDE;
        SEQ_FRQ_DECIDE: begin
          if (calc_start) begin
            seq_q <= SEQ_CALC;
          end else begin
            seq_q <= SEQ_IDLE;
          end
        end
        SEQ_HOLD_MAG:    seq_q <= SEQ_HOLD_DECIDE;
        SEQ_HOLD_DECIDE: seq_q <= SEQ_IDLE;
        SEQ_CALC: begin
          if (calc_done) begin
            seq_q <= SEQ_IDLE;
          end
        end
        SEQ_STEP_LO: seq_q <= SEQ_STEP_HI;
        SEQ_STEP_HI: seq_q <= SEQ_STEP_WAIT;
        SEQ_STEP_WAIT: begin
          if (tb_servo_step_done || tb_servo_step_refused) begin
            seq_q <= SEQ_IDLE;
          end
        end
        default: seq_q <= SEQ_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Run counter updates
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_ok_q   <= '0;
      freq_bad_q  <= '0;
      phase_ok_q  <= '0;
      phase_bad_q <= '0;
      large_q     <= '0;
    end else if (counters_clear) begin
      freq_ok_q   <= '0;
      freq_bad_q  <= '0;
      phase_ok_q  <= '0;
      phase_bad_q <= '0;
      large_q     <= '0;
    end else begin
      if (freq_decide && state_q == SERVO_FREQ) begin
        freq_ok_q <= freq_ok_next;
      end
      if (freq_decide && (state_q == SERVO_STEP || state_q == SERVO_PHASE)) begin
        freq_bad_q <= freq_bad_next;
      end
      if (record_counts) begin
        large_q    <= record_to_phase ? '0 : large_next;
        phase_ok_q <= phase_ok_next;
        if (phase_lock_q && !record_to_phase) begin
          phase_bad_q <= run_reached(phase_bad_next, regs_servo_cfg.unlock_run) ? '0 :
              phase_bad_next;
        end
        if (phase_lock_q && run_reached(phase_bad_next, regs_servo_cfg.unlock_run)) begin
          phase_ok_q <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // State, flags, integrator and output
  // ===========================================================================

  logic hold_to_step;

  assign hold_to_step = hold_valid_q && (mag_low_word < regs_servo_cfg.freq_thresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SERVO_IDLE;
      cause_q      <= CAUSE_LINK;
      freq_lock_q  <= 1'b0;
      phase_lock_q <= 1'b0;
    end else if (!regs_servo_en) begin
      state_q      <= SERVO_IDLE;
      cause_q      <= CAUSE_LINK;
      freq_lock_q  <= 1'b0;
      phase_lock_q <= 1'b0;
    end else begin
      // link and role loss
      if (go_link_hold) begin
        state_q      <= SERVO_HOLDOVER;
        cause_q      <= CAUSE_LINK;
        freq_lock_q  <= 1'b0;
        phase_lock_q <= 1'b0;
      end else if (go_missed_hold) begin
        state_q      <= SERVO_HOLDOVER;
        cause_q      <= CAUSE_MISSED;
        freq_lock_q  <= 1'b0;
        phase_lock_q <= 1'b0;
      end else if (hold_link_seen) begin
        cause_q <= CAUSE_LINK;
      end

      // first acquisition
      if (seq_free && state_q == SERVO_IDLE && link_ok && slave_ddmtd.freq_valid) begin
        state_q <= SERVO_FREQ;
      end

      // holdover exit
      if (seq_q == SEQ_HOLD_DECIDE) begin
        state_q     <= hold_to_step ? SERVO_STEP : SERVO_FREQ;
        freq_lock_q <= hold_to_step;
      end

      // frequency lock and unlock
      if (freq_lock_reached) begin
        freq_lock_q <= 1'b1;
        state_q     <= SERVO_STEP;
      end
      if (seq_q == SEQ_CALC && calc_done && calc_unlock_q) begin
        freq_lock_q  <= 1'b0;
        phase_lock_q <= 1'b0;
        state_q      <= SERVO_FREQ;
      end
      if (unlock_phase_now) begin
        freq_lock_q  <= 1'b0;
        phase_lock_q <= 1'b0;
        state_q      <= SERVO_FREQ;
      end

      // records
      if (record_to_phase) begin
        state_q <= SERVO_PHASE;
      end
      if (record_step) begin
        state_q      <= SERVO_STEP;
        phase_lock_q <= 1'b0;
      end else if (record_counts) begin
        if (run_reached(phase_ok_next, regs_servo_cfg.phase_lock_run)) begin
          phase_lock_q <= 1'b1;
        end
        if (phase_lock_q && run_reached(phase_bad_next, regs_servo_cfg.unlock_run)) begin
          phase_lock_q <= 1'b0;
        end
      end
      if (seq_q == SEQ_STEP_WAIT && tb_servo_step_done) begin
        state_q <= SERVO_PHASE;
      end
    end
  end

  // integrator and output word
  logic enter_hold;
  logic enter_phase_after_step;
  logic unlock_to_freq_phase;

  assign enter_hold             = go_link_hold || go_missed_hold;
  assign enter_phase_after_step = (seq_q == SEQ_STEP_WAIT) && tb_servo_step_done;
  assign unlock_to_freq_phase   = unlock_phase_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q       <= IntegNominal;
      out_q         <= IntegNominal;
      dac_word_q    <= DacNominal;
      dac_load_q    <= 1'b0;
      manual_owed_q <= 1'b0;
      servo_en_q    <= 1'b0;
    end else begin
      servo_en_q    <= regs_servo_en;
      dac_load_q    <= 1'b0;
      manual_owed_q <= 1'b0;
      if (!regs_servo_en && dac_load_q) begin
        // A manual load right after a load waits one cycle, word included.
        manual_owed_q <= manual_owed_q || regs_servo_dac_manual_load || servo_en_fall;
      end else if (!regs_servo_en) begin
        integ_q    <= {regs_servo_dac_manual, {IntegFracWidth{1'b0}}};
        out_q      <= {regs_servo_dac_manual, {IntegFracWidth{1'b0}}};
        dac_word_q <= regs_servo_dac_manual;
        dac_load_q <= regs_servo_dac_manual_load || servo_en_fall || manual_owed_q;
      end else if (enter_hold) begin
        out_q      <= integ_q;
        dac_word_q <= integ_q[IntegWidth-1:IntegFracWidth];
        dac_load_q <= 1'b1;
      end else if (seq_q == SEQ_CALC && calc_done) begin
        integ_q    <= calc_unlock_q ? calc_out_result : calc_integ_result;
        out_q      <= calc_out_result;
        dac_word_q <= calc_out_result[IntegWidth-1:IntegFracWidth];
        dac_load_q <= 1'b1;
      end else if (enter_phase_after_step || unlock_to_freq_phase || record_to_phase) begin
        integ_q <= out_q;
      end
    end
  end

  // Bound flag: set or cleared by each phase step, kept by an aid step,
  // clear outside PHASE and so on every entry to PHASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q     <= 1'b0;
      bound_neg_q <= 1'b0;
    end else if (!regs_servo_en || (state_q != SERVO_PHASE)) begin
      bound_q     <= 1'b0;
      bound_neg_q <= 1'b0;
    end else if (seq_q == SEQ_CALC && calc_done && calc_phase_q) begin
      bound_q     <= calc_at_bound;
      bound_neg_q <= calc_bound_neg;
    end else if (seq_q == SEQ_CALC && calc_done && !calc_aid_q) begin
      bound_q     <= 1'b0;
      bound_neg_q <= 1'b0;
    end
  end

  // Recovery flag: a coarse record in PHASE means the clocks left the
  // fine-phase range, so frequency updates run the frequency loop until a
  // valid record comes back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_q <= 1'b0;
    end else if (!regs_servo_en || (state_q != SERVO_PHASE)) begin
      recover_q <= 1'b0;
    end else if (missed_by_record) begin
      recover_q <= 1'b1;
    end else if (go_record && rec_valid) begin
      recover_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Step request
  // ===========================================================================

  wtt_servo_step u_step (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .servo_step_low          (seq_q == SEQ_STEP_LO),
      .servo_step_high         (seq_q == SEQ_STEP_HI),
      .servo_step_offset_sec   (work_offset_sec),
      .servo_step_offset_subsec(work_offset_subsec),
      .tb_servo_step_done      (tb_servo_step_done),
      .tb_servo_step_refused   (tb_servo_step_refused),
      .servo_tb_step_valid     (servo_tb_step_valid),
      .servo_tb_step           (servo_tb_step),
      .step_servo_pending      (step_pending_q)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign dac_word                     = dac_word_q;
  assign dac_load                     = dac_load_q;

  assign servo_regs_status.state      = state_q;
  assign servo_regs_status.freq_lock  = freq_lock_q;
  assign servo_regs_status.phase_lock = phase_lock_q;
  assign servo_regs_status.holdover   = state_q == SERVO_HOLDOVER;
  assign servo_regs_status.rail_high  = dac_word_q == DacMax;
  assign servo_regs_status.rail_low   = dac_word_q == '0;
  assign servo_regs_status.at_bound   = bound_q && (state_q == SERVO_PHASE);
  assign servo_regs_status.dac_word   = dac_word_q;
  assign servo_regs_status.integrator = integ_q[IntegWidth-1:IntegWidth-32];
  assign servo_regs_status.freq_error = freq_error_q;

  // record fields the servo does not use
  logic unused_inputs;
  assign unused_inputs = ^{calc_busy, slave_ddmtd, xchg_servo_rec};

endmodule
