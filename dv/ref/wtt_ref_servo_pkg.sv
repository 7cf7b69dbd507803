// =============================================================================
// wtt_ref_servo_pkg.sv : transaction-level reference model of the servo
// =============================================================================

package wtt_ref_servo_pkg;
  import wtt_pkg::*;

  localparam longint MaxI = (64'sd1 <<< 36) - 1;
  localparam longint ProductLimit = 64'sd1 <<< 36;
  localparam longint ErrorMax = (64'sd1 <<< 31) - 1;
  localparam longint ErrorMin = -(64'sd1 <<< 31);
  localparam longint OffsetMin = 64'sh8000_0000_0000_0000;
  localparam int unsigned CounterMax = 255;
  localparam int unsigned IntervalMin = 14;
  localparam int unsigned IntervalMax = 24;

  typedef enum int {
    CAUSE_LINK,
    CAUSE_MISSED
  } cause_e;

  // Rules taken, counted for coverage
  typedef enum int {
    COV_FREQ_START,
    COV_FREQ_LOCK,
    COV_STEP_ISSUED,
    COV_STEP_DONE,
    COV_STEP_REFUSED,
    COV_PHASE_DIRECT,
    COV_PHASE_LOCK,
    COV_PHASE_UNLOCK,
    COV_LARGE_HELD,
    COV_STEP_RUN,
    COV_COARSE_MISSED,
    COV_TIMER_MISSED,
    COV_HOLD_LINK,
    COV_HOLD_ROLE,
    COV_HOLD_MISSED,
    COV_CAUSE_TO_LINK,
    COV_LEAVE_TO_STEP,
    COV_LEAVE_TO_FREQ,
    COV_LEAVE_BY_RECORD,
    COV_FREQ_UNLOCK,
    COV_OLD_EPOCH,
    COV_WIDE_OFFSET,
    COV_ANTIWINDUP_HIGH,
    COV_ANTIWINDUP_LOW,
    COV_RAIL_HIGH,
    COV_RAIL_LOW,
    COV_MANUAL_LOAD,
    COV_SERVO_OFF,
    COV_INTERVAL_LEARNED,
    COV_ENTRY_REFUSED,
    COV_BOUND_HELD,
    COV_BOUND_RELEASED,
    COV_AID_STEP,
    COV_RECOVERY_STEP,
    COV_COUNT
  } cov_e;

  // The model class lives in its package file, and its state is read by the
  // testbench through the handle
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class wtt_ref_servo;

    // Inputs held as levels
    wtt_servo_cfg_t                  cfg;
    bit                              servo_en;
    logic             [         3:0] roles;
    logic             [         1:0] link_up;
    logic             [         1:0] freq_valid;
    logic signed      [        31:0] freq_level     [        2];
    logic             [DacWidth-1:0] dac_manual;

    // State
    wtt_servo_state_e                state;
    cause_e                          cause;
    bit                              freq_lock;
    bit                              phase_lock;
    longint                          integ;
    longint                          word;
    bit                              at_bound;
    bit                              bound_positive;
    bit                              recovery;
    int unsigned                     freq_ok;
    int unsigned                     freq_bad;
    int unsigned                     phase_ok;
    int unsigned                     phase_bad;
    int unsigned                     large_run;
    int unsigned                     missed;
    logic signed      [        31:0] freq_error;
    int                              slave_prev;
    bit                              servo_en_prev;

    // Step request
    bit                              step_pending;
    wtt_step_t                       step_req;
    int unsigned                     steps_issued;

    // dac_load pulses expected since reset
    int unsigned                     loads;

    // Missed-exchange timer, in clk cycles
    int unsigned                     interval_log2;
    bit                              have_prev_rec;
    logic             [        15:0] prev_seq;
    longint                          prev_rec_cycle;
    longint                          timer_origin;
    int unsigned                     timer_misses;

    int unsigned                     cov            [COV_COUNT];

    function new();
      cfg = '0;
      reset();
    endfunction

    function void reset();
      servo_en = 1'b0;
      servo_en_prev = 1'b0;
      roles = '0;
      link_up = '0;
      freq_valid = '0;
      freq_level[0] = '0;
      freq_level[1] = '0;
      dac_manual = DacNominal;
      state = SERVO_IDLE;
      cause = CAUSE_LINK;
      freq_lock = 1'b0;
      phase_lock = 1'b0;
      integ = longint'(DacNominal) <<< 16;
      word = integ;
      at_bound = 1'b0;
      bound_positive = 1'b0;
      recovery = 1'b0;
      clear_counters();
      freq_error = '0;
      slave_prev = -1;
      step_pending = 1'b0;
      step_req = '0;
      steps_issued = 0;
      loads = 0;
      interval_log2 = 17;
      have_prev_rec = 1'b0;
      prev_seq = '0;
      prev_rec_cycle = 0;
      timer_origin = 0;
      timer_misses = 0;
    endfunction

    // =========================================================================
    // Helpers
    // =========================================================================

    function void clear_counters();
      freq_ok = 0;
      freq_bad = 0;
      phase_ok = 0;
      phase_bad = 0;
      large_run = 0;
      missed = 0;
    endfunction

    static function int unsigned bump(int unsigned count);
      return count >= CounterMax ? CounterMax : count + 1;
    endfunction

    static function int unsigned run_of(logic [7:0] run);
      return run == 0 ? 1 : int'(run);
    endfunction

    static function longint clamp(longint v, longint lo, longint hi);
      return v < lo ? lo : v > hi ? hi : v;
    endfunction

    static function longint magnitude(longint v);
      return v < 0 ? -v : v;
    endfunction

    function int slave();
      if (roles[1:0] == ROLE_SLAVE) return 0;
      if (roles[3:2] == ROLE_SLAVE) return 1;
      return -1;
    endfunction

    function bit link_ok();
      return slave() >= 0 && link_up[slave()];
    endfunction

    function logic [DacWidth-1:0] dac_word();
      return DacWidth'(word >>> 16);
    endfunction

    function logic [31:0] integrator_status();
      return 32'(integ >>> 4);
    endfunction

    // sign(e) x min(floor(mant x |e| / 2^shift), 2^36)
    static function longint mul(wtt_gain_t g, longint e);
      longint p;
      p = (longint'(g.mant) * magnitude(e)) >>> g.shift;
      if (p > ProductLimit) p = ProductLimit;
      return e < 0 ? -p : p;
    endfunction

    // One loop step from the integrator change d and the proportional term p
    function void loop_step(longint d, longint p);
      longint s;
      s = integ + d + p;
      if (d > 0 && s > MaxI) begin
        integ = integ > clamp(MaxI - p, 0, MaxI) ? integ : clamp(MaxI - p, 0, MaxI);
        cov[COV_ANTIWINDUP_HIGH]++;
      end else if (d < 0 && s < 0) begin
        integ = integ < clamp(-p, 0, MaxI) ? integ : clamp(-p, 0, MaxI);
        cov[COV_ANTIWINDUP_LOW]++;
      end else begin
        integ = clamp(integ + d, 0, MaxI);
      end
      word = clamp(integ + p, 0, MaxI);
      loads++;
      if (dac_word() == '1) cov[COV_RAIL_HIGH]++;
      if (dac_word() == '0) cov[COV_RAIL_LOW]++;
    endfunction

    function void pi_update(wtt_gain_t kp, wtt_gain_t ki, longint e);
      loop_step(mul(ki, e), mul(kp, e));
    endfunction

    // Phase-loop error of an offset, clamped to 32 bits
    static function longint phase_error(longint offset);
      if (offset == OffsetMin) return ErrorMax;
      return clamp(-offset, ErrorMin, ErrorMax);
    endfunction

    // Offset magnitude for the thresholds, offset_wide above every threshold
    static function longint offset_magnitude(wtt_xrec_t rec);
      if (rec.offset_wide || rec.offset == OffsetMin) return 64'sh7FFF_FFFF_FFFF_FFFF;
      return magnitude(longint'(rec.offset));
    endfunction

    function longint bound_term();
      longint b;
      b = longint'(cfg.phase_bound) <<< 16;
      return bound_positive ? b : -b;
    endfunction

    // Phase step, held at the bound with the integrator unchanged
    function void phase_step(longint e);
      longint p0;
      p0 = mul(cfg.phase_kp, e);
      if (magnitude(p0) <= (longint'(cfg.phase_bound) <<< 16)) begin
        if (at_bound) cov[COV_BOUND_RELEASED]++;
        at_bound = 1'b0;
        pi_update(cfg.phase_kp, cfg.phase_ki, e);
      end else begin
        at_bound = 1'b1;
        bound_positive = p0 > 0;
        loop_step(0, bound_term());
        cov[COV_BOUND_HELD]++;
      end
    endfunction

    // Aid error before the clamp to 32 bits
    function longint aid_error(logic signed [31:0] y);
      return longint'(y) + (bound_positive ? longint'(cfg.bound_freq) : -longint'(cfg.bound_freq));
    endfunction

    // Frequency aid while the phase term is held
    function void aid_step(logic signed [31:0] y);
      loop_step(mul(cfg.freq_ki, clamp(aid_error(y), ErrorMin, ErrorMax)), bound_term());
      cov[COV_AID_STEP]++;
    endfunction

    // Frequency loop step in PHASE after a coarse record
    function void recovery_step(logic signed [31:0] y);
      at_bound = 1'b0;
      pi_update('0, cfg.freq_ki, longint'(y));
      cov[COV_RECOVERY_STEP]++;
    endfunction

    function bit entry_allowed();
      return magnitude(longint'(freq_error)) < longint'(cfg.entry_thresh);
    endfunction

    function void enter_holdover(cause_e why);
      state = SERVO_HOLDOVER;
      cause = why;
      freq_lock = 1'b0;
      phase_lock = 1'b0;
      at_bound = 1'b0;
      recovery = 1'b0;
      clear_counters();
      word = integ;
      loads++;
    endfunction

    function void leave_holdover();
      int s;
      s = slave();
      if (s >= 0 && freq_valid[s] && magnitude(
              longint'(freq_level[s])
          ) < longint'(cfg.freq_thresh)) begin
        state = SERVO_STEP;
        freq_lock = 1'b1;
        cov[COV_LEAVE_TO_STEP]++;
      end else begin
        state = SERVO_FREQ;
        freq_lock = 1'b0;
        cov[COV_LEAVE_TO_FREQ]++;
      end
      clear_counters();
    endfunction

    function void enter_phase(longint cycle);
      state = SERVO_PHASE;
      integ = word;
      at_bound = 1'b0;
      recovery = 1'b0;
      timer_origin = cycle;
      timer_misses = 0;
    endfunction

    function void issue_step(wtt_xrec_t rec);
      logic signed [SecWidth:0] sec_neg;
      logic [StepSubsecWidth-1:0] sub;
      sec_neg = -rec.offset_sec;
      sub = StepSubsecWidth'(rec.offset_subsec);
      step_req.absolute = 1'b0;
      step_req.sec = sec_neg[SecWidth-1:0];
      step_req.subsec = -sub;
      step_pending = 1'b1;
      steps_issued++;
      phase_lock = 1'b0;
      cov[COV_STEP_ISSUED]++;
    endfunction

    function void missed_one();
      missed = bump(missed);
      if (cfg.missed_run != 0 && missed >= int'(cfg.missed_run)) begin
        enter_holdover(CAUSE_MISSED);
        cov[COV_HOLD_MISSED]++;
      end
    endfunction

    // =========================================================================
    // Levels: enable, roles, link, frequency valid
    // =========================================================================

    function void apply_levels();
      int s;
      s = slave();
      if (!servo_en) begin
        if (servo_en_prev) begin
          loads++;
          cov[COV_SERVO_OFF]++;
        end
        state = SERVO_IDLE;
        freq_lock = 1'b0;
        phase_lock = 1'b0;
        at_bound = 1'b0;
        recovery = 1'b0;
        clear_counters();
        integ = longint'(dac_manual) <<< 16;
        word  = integ;
      end else begin
        if (state inside {SERVO_FREQ, SERVO_STEP, SERVO_PHASE} && (!link_ok() || s != slave_prev)) begin
          if (link_ok()) cov[COV_HOLD_ROLE]++;
          else cov[COV_HOLD_LINK]++;
          enter_holdover(CAUSE_LINK);
        end else if (state == SERVO_HOLDOVER && cause == CAUSE_MISSED &&
                     (!link_ok() || s != slave_prev)) begin
          cause = CAUSE_LINK;
          cov[COV_CAUSE_TO_LINK]++;
        end
        if (state == SERVO_IDLE && link_ok() && freq_valid[s]) begin
          state = SERVO_FREQ;
          clear_counters();
          cov[COV_FREQ_START]++;
        end
        if (state == SERVO_HOLDOVER && cause == CAUSE_LINK && link_ok() && freq_valid[s]) begin
          leave_holdover();
        end
      end
      servo_en_prev = servo_en;
      slave_prev = s;
    endfunction

    function void manual_load();
      if (!servo_en) begin
        loads++;
        cov[COV_MANUAL_LOAD]++;
      end
    endfunction

    // =========================================================================
    // Missed-exchange timer
    // =========================================================================

    function longint next_miss_cycle();
      return timer_origin + 3 * (longint'(1) <<< (interval_log2 - 1)) +
          longint'(timer_misses) * (longint'(1) <<< interval_log2);
    endfunction

    // Apply timer misses due up to cycle
    function void advance(longint cycle);
      while (state == SERVO_PHASE && next_miss_cycle() <= cycle) begin
        timer_misses++;
        cov[COV_TIMER_MISSED]++;
        missed_one();
      end
    endfunction

    // A timer miss within guard cycles of cycle makes the order uncertain
    function bit miss_near(longint cycle, longint guard);
      longint next;
      if (state != SERVO_PHASE) return 1'b0;
      next = next_miss_cycle();
      return next >= cycle - guard && next <= cycle + guard;
    endfunction

    // =========================================================================
    // Events
    // =========================================================================

    function void unlock_count(logic signed [31:0] y);
      if (magnitude(longint'(y)) > longint'(cfg.freq_unlock_thresh)) freq_bad = bump(freq_bad);
      else freq_bad = 0;
      if (freq_bad >= run_of(cfg.unlock_run)) begin
        freq_lock = 1'b0;
        phase_lock = 1'b0;
        state = SERVO_FREQ;
        at_bound = 1'b0;
        recovery = 1'b0;
        clear_counters();
        integ = word;
        cov[COV_FREQ_UNLOCK]++;
      end
    endfunction

    // Update pulse of the slave port with freq_valid
    function void freq_update(logic signed [31:0] y);
      freq_error = y;
      if (!servo_en) return;
      case (state)
        SERVO_FREQ: begin
          pi_update(cfg.freq_kp, cfg.freq_ki, longint'(y));
          if (magnitude(longint'(y)) < longint'(cfg.freq_thresh)) freq_ok = bump(freq_ok);
          else freq_ok = 0;
          if (freq_ok >= run_of(cfg.freq_lock_run)) begin
            freq_lock = 1'b1;
            state = SERVO_STEP;
            clear_counters();
            cov[COV_FREQ_LOCK]++;
          end
        end
        SERVO_STEP: begin
          pi_update(cfg.freq_kp, cfg.freq_ki, longint'(y));
          unlock_count(y);
        end
        SERVO_PHASE: begin
          if (recovery) recovery_step(y);
          else if (at_bound) aid_step(y);
          unlock_count(y);
        end
        default: ;
      endcase
    endfunction

    function void phase_record(wtt_xrec_t rec, bit is_large);
      longint mag;
      missed   = 0;
      recovery = 1'b0;
      if (is_large) begin
        large_run = bump(large_run);
        cov[COV_LARGE_HELD]++;
        if (large_run >= run_of(cfg.step_run)) begin
          issue_step(rec);
          state = SERVO_STEP;
          at_bound = 1'b0;
          clear_counters();
          cov[COV_STEP_RUN]++;
          return;
        end
      end else begin
        large_run = 0;
        phase_step(phase_error(longint'(rec.offset)));
      end

      // Lock counting
      mag = offset_magnitude(rec);
      if (mag < longint'(cfg.phase_thresh)) phase_ok = bump(phase_ok);
      else phase_ok = 0;
      if (phase_ok >= run_of(cfg.phase_lock_run) && !phase_lock) begin
        phase_lock = 1'b1;
        cov[COV_PHASE_LOCK]++;
      end
      if (phase_lock) begin
        if (mag > longint'(cfg.phase_unlock_thresh)) phase_bad = bump(phase_bad);
        else phase_bad = 0;
        if (phase_bad >= run_of(cfg.unlock_run)) begin
          phase_lock = 1'b0;
          phase_ok   = 0;
          phase_bad  = 0;
          cov[COV_PHASE_UNLOCK]++;
        end
      end
    endfunction

    // Record presented at cycle, with the current epoch of the time base
    function void record(wtt_xrec_t rec, logic [EpochWidth-1:0] epoch, longint cycle);
      bit     valid;
      bit     is_large;
      longint gap;
      longint span;
      int     top;

      // Interval learning and timer restart, for every record
      if (have_prev_rec && rec.seq == prev_seq + 16'd1) begin
        gap  = cycle - prev_rec_cycle;
        span = gap + gap / 2;
        top  = 0;
        for (int i = 0; i < 63; i++) if (span[i]) top = i;
        interval_log2 = top < IntervalMin ? IntervalMin : top > IntervalMax ? IntervalMax : top;
        cov[COV_INTERVAL_LEARNED]++;
      end
      have_prev_rec = 1'b1;
      prev_seq = rec.seq;
      prev_rec_cycle = cycle;
      timer_origin = cycle;
      timer_misses = 0;

      if (!servo_en) return;
      if (rec.local_epoch != epoch) begin
        cov[COV_OLD_EPOCH]++;
        return;
      end
      valid = !rec.coarse;
      is_large = valid && offset_magnitude(rec) > longint'(cfg.step_thresh);
      if (valid && rec.offset_wide) cov[COV_WIDE_OFFSET]++;

      case (state)
        SERVO_STEP: begin
          // Records act only at a small frequency error, judged before a
          // frequency update of the same cycle
          if (valid && !step_pending) begin
            if (!entry_allowed()) begin
              cov[COV_ENTRY_REFUSED]++;
            end else if (is_large) begin
              issue_step(rec);
            end else begin
              enter_phase(cycle);
              cov[COV_PHASE_DIRECT]++;
              phase_record(rec, 1'b0);
            end
          end
        end
        SERVO_PHASE: begin
          if (valid) begin
            phase_record(rec, is_large);
          end else begin
            // Set ahead of the miss, so that a HOLDOVER entry clears it
            recovery = 1'b1;
            cov[COV_COARSE_MISSED]++;
            missed_one();
          end
        end
        SERVO_HOLDOVER: begin
          if (cause == CAUSE_MISSED && valid) begin
            cov[COV_LEAVE_BY_RECORD]++;
            leave_holdover();
          end
        end
        default: ;
      endcase
    endfunction

    function void step_done(longint cycle);
      step_pending = 1'b0;
      enter_phase(cycle);
      clear_counters();
      cov[COV_STEP_DONE]++;
    endfunction

    function void step_refused();
      step_pending = 1'b0;
      cov[COV_STEP_REFUSED]++;
    endfunction

  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
