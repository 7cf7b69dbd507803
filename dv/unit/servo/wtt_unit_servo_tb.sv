// =============================================================================
// wtt_unit_servo_tb.sv : servo unit test against the reference model
// =============================================================================

module wtt_unit_servo_tb
  import wtt_pkg::*;
  import wtt_ref_servo_pkg::*;
;

  localparam int unsigned Settle = 100;
  localparam longint TimerGuard = 400;
  localparam longint PpmUnits = 1_099_512;  // 1 ppm in 2^-40
  localparam longint CodeUnits = 105;  // reference VCXO, 2^-40 per DAC code

  // ===========================================================================
  // Unit and its inputs
  // ===========================================================================

  logic                               clk;
  // The reset also qualifies the monitors, which sample on the clock
  /* verilator lint_off SYNCASYNCNET */
  logic                               rst_n;
  /* verilator lint_on SYNCASYNCNET */
  wtt_servo_cfg_t                     cfg;
  logic                               servo_en;
  logic              [NumPorts*2-1:0] roles;
  logic              [  DacWidth-1:0] dac_manual;
  logic                               dac_manual_load;
  logic              [  NumPorts-1:0] link_up;
  wtt_ddmtd_t        [  NumPorts-1:0] ddmtd_result;
  logic              [  NumPorts-1:0] ddmtd_update;
  logic                               rec_valid;
  wtt_xrec_t                          rec;
  logic              [EpochWidth-1:0] epoch;
  logic                               step_valid;
  wtt_step_t                          step;
  logic                               step_done;
  logic                               step_refused;
  logic              [  DacWidth-1:0] dac_word;
  logic                               dac_load;
  wtt_servo_status_t                  status;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  wtt_servo u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_servo_cfg            (cfg),
      .regs_servo_en             (servo_en),
      .regs_servo_roles          (roles),
      .regs_servo_dac_manual     (dac_manual),
      .regs_servo_dac_manual_load(dac_manual_load),
      .framer_servo_link_up      (link_up),
      .ddmtd_servo_result        (ddmtd_result),
      .ddmtd_servo_update        (ddmtd_update),
      .xchg_servo_rec_valid      (rec_valid),
      .xchg_servo_rec            (rec),
      .tb_servo_epoch            (epoch),
      .servo_tb_step_valid       (step_valid),
      .servo_tb_step             (step),
      .tb_servo_step_done        (step_done),
      .tb_servo_step_refused     (step_refused),
      .dac_word                  (dac_word),
      .dac_load                  (dac_load),
      .servo_regs_status         (status)
  );


  // ===========================================================================
  // Reference model and the bench's cover counts
  // ===========================================================================

  wtt_ref_servo model;

  // Cases of the bound, aid, entry and recovery rules, counted around the
  // model's steps
  typedef enum int {
    COVB_BOUND_HELD,      // phase step held at the bound
    COVB_BOUND_HELD_NEG,  // ... at -B
    COVB_BOUND_FREE,      // phase step inside the bound with the flag set before
    COVB_AID_STEP,        // aid step
    COVB_AID_CLAMP,       // aid step with e clamped to 32 bits
    COVB_AID_UNLOCK,      // aid step on the update that unlocks
    COVB_ENTRY_REFUSED,   // valid record in STEP without an allowed entry
    COVB_ENTRY_STEP,      // large record at an allowed entry steps
    COVB_ENTRY_OUTSIDE,   // entry without a step on a record outside PHASE_THRESH
    COVB_RECOVERY_STEP,   // recovery step after a coarse record in PHASE
    COVB_COUNT
  } covb_e;

  int unsigned covb      [COVB_COUNT];
  int unsigned cov_before[ COV_COUNT];

  function automatic string covb_name(int i);
    covb_e rule;
    rule = covb_e'(i);
    return rule.name();
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit took(cov_e rule);
    return model.cov[rule] != cov_before[rule];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Record into the model
  function automatic void predict_record(wtt_xrec_t xrec, logic [EpochWidth-1:0] cur_epoch,
                                         longint at);
    wtt_servo_state_e state_before;
    bit               outside;
    cov_before   = model.cov;
    state_before = model.state;
    model.record(xrec, cur_epoch, at);

    if (took(COV_BOUND_HELD)) begin
      covb[COVB_BOUND_HELD]++;
      if (!model.bound_positive) covb[COVB_BOUND_HELD_NEG]++;
    end
    if (took(COV_BOUND_RELEASED)) covb[COVB_BOUND_FREE]++;
    if (took(COV_ENTRY_REFUSED)) covb[COVB_ENTRY_REFUSED]++;
    if (took(COV_STEP_ISSUED) && state_before == SERVO_STEP) covb[COVB_ENTRY_STEP]++;
    outside = wtt_ref_servo::offset_magnitude(xrec) >= longint'(model.cfg.phase_thresh);
    if (took(COV_PHASE_DIRECT) && outside) covb[COVB_ENTRY_OUTSIDE]++;
  endfunction

  // Update of the slave port into the model
  function automatic void predict_freq(logic signed [31:0] y);
    cov_before = model.cov;
    model.freq_update(y);

    if (took(COV_AID_STEP)) begin
      covb[COVB_AID_STEP]++;
      if (model.aid_error(y) > ErrorMax || model.aid_error(y) < ErrorMin) covb[COVB_AID_CLAMP]++;
      if (model.state != SERVO_PHASE) covb[COVB_AID_UNLOCK]++;
    end
    if (took(COV_RECOVERY_STEP)) covb[COVB_RECOVERY_STEP]++;
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================

  longint                     cycle;
  int                         n_errors;
  int                         n_checks;
  int unsigned                loads_seen;
  bit                         count_loads;
  int unsigned                steps_seen;
  wtt_step_t                  step_seen;
  bit                         step_open;
  logic        [DacWidth-1:0] dac_prev;

  string                      history     [$];

  // Latency of each dac_load after the record or update that caused it
  // (Interface Specification, section 13.8: at most 40 cycles), for events
  // met by an idle servo
  localparam longint LoadLatencyMax = 40;
  longint                     cause_cycle;
  bit                         cause_open;
  longint                     load_latency_max;
  longint                     load_latency_last[$];

  // Recent events, printed before the first error after each resynchronization
  task automatic note(string what);
    history.push_back($sformatf(
                      "cycle %0d: %s; model %s fl %0b pl %0b word %05h",
                      cycle,
                      what,
                      model.state.name(),
                      model.freq_lock,
                      model.phase_lock,
                      model.dac_word()
                      ));
    if (history.size() > 60) void'(history.pop_front());
  endtask

  bit need_resync;
  bit need_resync_shown;

  task automatic error(string what);
    n_errors++;
    need_resync = 1'b1;
    if (!need_resync_shown && n_errors <= 25) foreach (history[i]) $display("  %s", history[i]);
    need_resync_shown = 1'b1;
    if (n_errors <= 25) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (count_loads && dac_load) loads_seen <= loads_seen + 1;
      if (dac_load && cause_open) begin
        load_latency_last.push_back(cycle - cause_cycle);
        if (cycle - cause_cycle > load_latency_max) load_latency_max <= cycle - cause_cycle;
      end
      if (count_loads && dac_word != dac_prev && !dac_load) begin
        error($sformatf("dac_word %05h -> %05h without dac_load", dac_prev, dac_word));
      end
      if (step_valid) begin
        if (step_open) error("second step request while one is outstanding");
        steps_seen <= steps_seen + 1;
        step_seen  <= step;
        step_open  <= 1'b1;
      end else if (step_open && step != step_seen) begin
        error("step amount changed while outstanding");
      end
      if (step_done || step_refused) step_open <= 1'b0;
    end
    dac_prev <= dac_word;
  end

  // Unit's state changes and loads go to the history too
  wtt_servo_state_e state_prev;
  always @(posedge clk) begin
    if (rst_n && count_loads && (status.state != state_prev || dac_load)) begin
      note($sformatf("unit state %s%s", status.state.name(), dac_load ? " dac_load" : ""));
    end
    state_prev <= status.state;
  end

  // ===========================================================================
  // Comparison with the model
  // ===========================================================================

  task automatic compare(string where);
    n_checks++;
    if (status.state != model.state) begin
      error($sformatf("%s: state %s, model %s", where, status.state.name(), model.state.name()));
    end
    if (status.freq_lock != model.freq_lock || status.phase_lock != model.phase_lock) begin
      error($sformatf(
            "%s: locks %0b%0b, model %0b%0b",
            where,
            status.freq_lock,
            status.phase_lock,
            model.freq_lock,
            model.phase_lock
            ));
    end
    if (status.holdover != (model.state == SERVO_HOLDOVER))
      error($sformatf("%s: holdover flag", where));
    if (status.at_bound != model.at_bound) begin
      error($sformatf("%s: at_bound %0b, model %0b", where, status.at_bound, model.at_bound));
    end
    if (dac_word != model.dac_word() || status.dac_word != model.dac_word()) begin
      error($sformatf(
            "%s: dac_word %05h (status %05h), model %05h",
            where,
            dac_word,
            status.dac_word,
            model.dac_word()
            ));
    end
    if (status.rail_high != (model.dac_word() == '1) || status.rail_low != (model.dac_word() == '0)) begin
      error($sformatf("%s: rail flags %0b%0b", where, status.rail_high, status.rail_low));
    end
    if (status.integrator != model.integrator_status()) begin
      error($sformatf(
            "%s: integrator %08h, model %08h", where, status.integrator, model.integrator_status()
            ));
    end
    if (status.freq_error != model.freq_error) begin
      error($sformatf("%s: freq_error %0d, model %0d", where, status.freq_error, model.freq_error));
    end
    if (count_loads && loads_seen != model.loads) begin
      error($sformatf("%s: %0d dac_load pulses, model %0d", where, loads_seen, model.loads));
      loads_seen = model.loads;
    end
    if (steps_seen != model.steps_issued) begin
      error($sformatf("%s: %0d step requests, model %0d", where, steps_seen, model.steps_issued));
      steps_seen = model.steps_issued;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  longint        plant_error;  // oscillator frequency error at the nominal word, 2^-40
  longint        plant_offset;  // slave minus master, 2^-16 ns
  longint        noise_freq;
  longint        noise_offset;
  logic   [15:0] seq;
  int            respond_refuse_pct;

  // Acquisition plant: offset in LSB, moved at every frequency update
  real           acq_offset;
  longint        acq_last_offset;

  function automatic longint rand_signed(longint limit);
    longint r;
    if (limit <= 0) return 0;
    r = longint'({$urandom, $urandom} & 64'h3FFF_FFFF_FFFF_FFFF);
    r = r % (2 * limit + 1);
    return r - limit;
  endfunction

  function automatic longint plant_freq();
    return plant_error - CodeUnits * (longint'(dac_word) - longint'(DacNominal));
  endfunction

  // Wait for the unit to settle and compare, answering a step request on the way
  task automatic finish_event(string where);
    int unsigned seen_before;
    seen_before = steps_seen;
    if (model.step_pending) begin
      for (int i = 0; i < Settle && steps_seen == seen_before; i++) @(posedge clk);
      if (steps_seen == seen_before) begin
        error($sformatf("%s: no step request", where));
      end else begin
        @(negedge clk);
        if (step_seen != model.step_req) begin
          error($sformatf(
                "%s: step sec %0d subsec %0d abs %0b, model sec %0d subsec %0d",
                where,
                $signed(
                    step_seen.sec
                ),
                $signed(
                    step_seen.subsec
                ),
                step_seen.absolute,
                $signed(
                    model.step_req.sec
                ),
                $signed(
                    model.step_req.subsec
                )
                ));
        end
        repeat ($urandom_range(12, 1)) @(negedge clk);
        if ($urandom_range(99, 0) < respond_refuse_pct) begin
          step_refused = 1'b1;
          @(negedge clk);
          step_refused = 1'b0;
          model.step_refused();
        end else begin
          step_done = 1'b1;
          epoch = epoch + 8'd1;
          plant_offset = 0;
          acq_offset = acq_offset - real'(acq_last_offset);
          @(negedge clk);
          step_done = 1'b0;
          model.step_done(cycle);
        end
      end
    end
    repeat (Settle) @(negedge clk);
    note(where);
    compare(where);
    cause_open = 1'b0;
  endtask

  // The cycle in which the record or update is presented (its rec_valid or
  // update cycle is the one after this negedge)
  function automatic void mark_cause();
    cause_cycle = cycle;
    cause_open = 1'b1;
    load_latency_last.delete();
  endfunction

  // Keep clear of a timer miss, then apply misses already due
  task automatic guard_timer();
    while (model.miss_near(
        cycle, TimerGuard
    ) || model.miss_near(
        cycle + longint'(Settle) + 40, TimerGuard
    )) begin
      @(negedge clk);
    end
    model.advance(cycle);
  endtask

  task automatic ev_freq(bit port, longint y);
    logic signed [31:0] value;
    guard_timer();
    if (y > 64'sd2147483647) y = 64'sd2147483647;
    if (y < -64'sd2147483648) y = -64'sd2147483648;
    value = 32'(y);
    @(negedge clk);
    if (ddmtd_result[port].freq_valid) begin
      ddmtd_result[port].freq = value;
      model.freq_level[port]  = value;
    end
    ddmtd_update[port] = 1'b1;
    mark_cause();
    @(negedge clk);
    ddmtd_update[port] = 1'b0;
    note($sformatf(
         "freq port %0d y %0d valid %0b freq_bad %0d",
         port,
         value,
         ddmtd_result[port].freq_valid,
         model.freq_bad
         ));
    if (ddmtd_result[port].freq_valid && int'(port) == model.slave()) begin
      predict_freq(ddmtd_result[port].freq);
    end
    finish_event("freq update");
  endtask

  function automatic wtt_xrec_t make_record(bit coarse, bit old_epoch, bit wide, longint offset);
    wtt_xrec_t r;
    longint    sec;
    r = '0;
    r.seq = seq;
    if ($urandom_range(9, 0) == 0) seq = seq + 16'd2;
    else seq = seq + 16'd1;
    r.local_epoch = old_epoch ? epoch - 8'(1 + $urandom_range(3, 0)) : epoch;
    r.remote_epoch = 8'($urandom);
    r.coarse = coarse;
    r.offset_wide = wide;
    r.t1 = wtt_time_t'({$urandom, $urandom, $urandom});
    r.t2 = wtt_time_t'({$urandom, $urandom, $urandom});
    r.rtt = 64'(rand_signed(64'd10_000_000_000));
    r.delay = r.rtt / 2;
    if (wide) begin
      sec = (offset < 0 ? -1 : 1) * longint'($urandom_range(2_000_000_000, 140_800));
      r.offset = sec < 0 ? 64'sh8000_0000_0000_0000 : 64'sh7FFF_FFFF_FFFF_FFFF;
      r.offset_sec = (SecWidth + 1)'(sec);
      r.offset_subsec = SubsecWidth'(longint'($urandom) * 15000 % longint'(LsbPerSec));
    end else begin
      r.offset = offset;
      sec = offset / longint'(LsbPerSec);
      if (sec * longint'(LsbPerSec) > offset) sec = sec - 1;
      r.offset_sec = (SecWidth + 1)'(sec);
      r.offset_subsec = SubsecWidth'(offset - sec * longint'(LsbPerSec));
    end
    return r;
  endfunction

  task automatic ev_record(bit coarse, bit old_epoch, bit wide, longint offset);
    wtt_xrec_t r;
    guard_timer();
    r = make_record(coarse, old_epoch, wide, offset);
    note($sformatf(
         "record seq %0d offset %0d coarse %0b wide %0b epoch %0d/%0d",
         r.seq,
         r.offset,
         coarse,
         wide,
         r.local_epoch,
         epoch
         ));
    @(negedge clk);
    rec = r;
    rec_valid = 1'b1;
    mark_cause();
    predict_record(r, epoch, cycle + 1);
    @(negedge clk);
    rec_valid = 1'b0;
    finish_event("record");
  endtask

  // Level changes are applied to the model once they are stable
  task automatic ev_levels(string what);
    model.servo_en = servo_en;
    model.roles = roles;
    model.link_up = link_up;
    model.freq_valid = {ddmtd_result[1].freq_valid, ddmtd_result[0].freq_valid};
    model.dac_manual = dac_manual;
    model.apply_levels();
    finish_event(what);
  endtask

  task automatic set_link(bit port, bit up);
    guard_timer();
    @(negedge clk);
    link_up[port] = up;
    ev_levels(up ? "link up" : "link down");
  endtask

  task automatic set_freq_valid(bit port, bit valid);
    guard_timer();
    @(negedge clk);
    ddmtd_result[port].freq_valid = valid;
    ev_levels("freq_valid");
  endtask

  task automatic set_roles(logic [3:0] value);
    guard_timer();
    @(negedge clk);
    note($sformatf(
         "roles %04b -> %04b, link %02b, freq_valid %0b%0b",
         roles,
         value,
         link_up,
         ddmtd_result[1].freq_valid,
         ddmtd_result[0].freq_valid
         ));
    roles = value;
    ev_levels("roles");
  endtask

  task automatic set_enable(bit en);
    guard_timer();
    @(negedge clk);
    servo_en = en;
    ev_levels(en ? "servo on" : "servo off");
  endtask

  task automatic manual_word(logic [DacWidth-1:0] value);
    guard_timer();
    @(negedge clk);
    dac_manual = value;
    dac_manual_load = 1'b1;
    @(negedge clk);
    dac_manual_load  = 1'b0;
    model.dac_manual = value;
    model.apply_levels();
    model.manual_load();
    finish_event("manual load");
  endtask

  // Quiet period: timer misses only
  task automatic ev_idle(longint cycles);
    longint end_cycle;
    end_cycle = cycle + cycles;
    while (cycle < end_cycle) begin
      @(negedge clk);
    end
    guard_timer();
    repeat (Settle) @(negedge clk);
    compare("idle");
  endtask

  function automatic logic [7:0] run_above(logic [7:0] run, int unsigned count);
    if (count == 0 || wtt_ref_servo::run_of(run) > count) return run;
    return 8'(count + 1);
  endfunction

  // A run is not shortened below a count in progress: whether reaching it by
  // a write counts is left open, so the write raises it instead.
  task automatic set_cfg(wtt_servo_cfg_t value);
    value.freq_lock_run = run_above(value.freq_lock_run, model.freq_ok);
    value.phase_lock_run = run_above(value.phase_lock_run, model.phase_ok);
    value.unlock_run = run_above(value.unlock_run, model.freq_bad);
    value.unlock_run = run_above(value.unlock_run, model.phase_bad);
    value.step_run = run_above(value.step_run, model.large_run);
    if (value.missed_run != 0) value.missed_run = run_above(value.missed_run, model.missed);
    guard_timer();
    @(negedge clk);
    note($sformatf(
         "cfg was runs %0d %0d %0d %0d missed %0d freq %0d/%0d",
         cfg.freq_lock_run,
         cfg.phase_lock_run,
         cfg.unlock_run,
         cfg.step_run,
         cfg.missed_run,
         cfg.freq_thresh,
         cfg.freq_unlock_thresh
         ));
    cfg = value;
    model.cfg = value;
    note($sformatf(
         "cfg runs %0d %0d %0d %0d missed %0d freq %0d/%0d phase %0d/%0d step %0d",
         value.freq_lock_run,
         value.phase_lock_run,
         value.unlock_run,
         value.step_run,
         value.missed_run,
         value.freq_thresh,
         value.freq_unlock_thresh,
         value.phase_thresh,
         value.phase_unlock_thresh,
         value.step_thresh
         ));
    repeat (4) @(negedge clk);
  endtask

  bit          step_thresh_override = 1'b0;
  logic [31:0] step_thresh_value;

  function automatic wtt_servo_cfg_t reset_cfg();
    wtt_servo_cfg_t c;
    c.freq_kp = '{mant: 16'd0, shift: 5'd0};
    c.freq_ki = '{mant: 16'd28000, shift: 5'd7};
    c.phase_kp = '{mant: 16'd47787, shift: 5'd3};
    c.phase_ki = '{mant: 16'd54613, shift: 5'd7};
    c.freq_thresh = 32'h0010_0000;
    c.freq_unlock_thresh = 32'h0080_0000;
    c.phase_thresh = 32'h0000_0800;
    c.phase_unlock_thresh = 32'h0000_4000;
    c.step_thresh = 32'h0003_0000;
    c.phase_bound = 16'd4096;
    c.bound_freq = 32'd429_497;
    c.entry_thresh = 32'h0004_0000;
    c.freq_lock_run = 8'd3;
    c.phase_lock_run = 8'd16;
    c.unlock_run = 8'd4;
    c.step_run = 8'd4;
    c.missed_run = 8'd8;
    if (step_thresh_override) c.step_thresh = step_thresh_value;
    return c;
  endfunction

  function automatic wtt_gain_t rand_gain(wtt_gain_t nominal);
    wtt_gain_t g;
    case ($urandom_range(
        5, 0
    ))
      0: g = '{mant: 16'($urandom), shift: 5'($urandom)};
      1: g = '{mant: 16'hFFFF, shift: 5'd0};
      2: g = '{mant: 16'd0, shift: 5'd0};
      default: g = nominal;
    endcase
    return g;
  endfunction

  function automatic wtt_servo_cfg_t random_cfg();
    wtt_servo_cfg_t c;
    c = reset_cfg();
    c.freq_kp = rand_gain(c.freq_kp);
    c.freq_ki = rand_gain(c.freq_ki);
    c.phase_kp = rand_gain(c.phase_kp);
    c.phase_ki = rand_gain(c.phase_ki);
    c.freq_lock_run = 8'($urandom_range(4, 0));
    c.phase_lock_run = 8'($urandom_range(6, 0));
    c.unlock_run = 8'($urandom_range(4, 0));
    c.step_run = 8'($urandom_range(4, 0));
    c.missed_run = 8'($urandom_range(5, 0));
    if ($urandom_range(3, 0) == 0) c.freq_thresh = $urandom_range(32'h0100_0000, 0);
    if ($urandom_range(3, 0) == 0) c.phase_thresh = $urandom_range(32'h0001_0000, 0);
    if ($urandom_range(3, 0) == 0) c.step_thresh = $urandom_range(32'h0100_0000, 0);
    // Bound, aid target and entry threshold, with the extremes
    case ($urandom_range(7, 0))
      0: c.phase_bound = 16'($urandom_range(8192, 0));
      1: c.phase_bound = 16'($urandom);
      2: c.phase_bound = 16'd0;
      default: ;
    endcase
    case ($urandom_range(7, 0))
      0: c.bound_freq = $urandom_range(2_000_000, 0);
      1: c.bound_freq = 32'hFFFF_FFFF;
      default: ;
    endcase
    case ($urandom_range(7, 0))
      0: c.entry_thresh = $urandom_range(32'h0100_0000, 0);
      1: c.entry_thresh = 32'hFFFF_FFFF;
      default: ;
    endcase
    // Keep the unlock thresholds above the lock thresholds
    if (c.freq_unlock_thresh < c.freq_thresh) c.freq_unlock_thresh = c.freq_thresh << 2;
    if (c.phase_unlock_thresh < c.phase_thresh) c.phase_unlock_thresh = c.phase_thresh << 2;
    return c;
  endfunction

  // Offset reported by the next exchange, with the plant moved on one interval
  function automatic longint next_offset();
    plant_offset = plant_offset - plant_freq() / 68 + rand_signed(noise_offset);
    if (plant_offset > 64'sd1_000_000_000_000) plant_offset = 64'sd1_000_000_000_000;
    if (plant_offset < -64'sd1_000_000_000_000) plant_offset = -64'sd1_000_000_000_000;
    return plant_offset;
  endfunction

  task automatic natural_freq();
    ev_freq(model.slave() == 1, plant_freq() + rand_signed(noise_freq));
  endtask

  task automatic natural_record();
    ev_record(1'b0, 1'b0, 1'b0, next_offset());
  endtask

  // ===========================================================================
  // Threshold edges, expected states from the servo rules (strict compares)
  // ===========================================================================

  task automatic expect_state(string where, wtt_servo_state_e want, bit want_lock);
    if (status.state != want || status.freq_lock != want_lock) begin
      error($sformatf(
            "%s: state %s lock %0b, rule says %s lock %0b",
            where,
            status.state.name(),
            status.freq_lock,
            want.name(),
            want_lock
            ));
    end
  endtask

  // Link loss, y latched in HOLDOVER, relink: STEP with FREQ_LOCK iff |y| < freq_thresh
  task automatic hold_exit_at(longint y);
    longint mag;
    mag = y < 0 ? -y : y;
    set_link(0, 1'b0);
    expect_state("hold entry", SERVO_HOLDOVER, 1'b0);
    ev_freq(0, y);
    set_link(0, 1'b1);
    if (mag < longint'(cfg.freq_thresh))
      expect_state($sformatf("hold exit y %0d", y), SERVO_STEP, 1'b1);
    else expect_state($sformatf("hold exit y %0d", y), SERVO_FREQ, 1'b0);
  endtask

  task automatic threshold_edges();
    longint thresh;
    longint unlock;
    int     lock_run;
    int     unlock_run;
    thresh = longint'(cfg.freq_thresh);
    unlock = longint'(cfg.freq_unlock_thresh);
    lock_run = int'(wtt_ref_servo::run_of(cfg.freq_lock_run));
    unlock_run = int'(wtt_ref_servo::run_of(cfg.unlock_run));
    // HOLDOVER exit: magnitude of negative and positive errors around freq_thresh
    hold_exit_at(-thresh - 1);
    hold_exit_at(-thresh);
    hold_exit_at(-thresh + 1);
    hold_exit_at(-1);
    hold_exit_at(-thresh + 1);
    hold_exit_at(thresh);
    hold_exit_at(thresh - 1);
    hold_exit_at(-thresh);
    // Lock run: |y| = freq_thresh never counts, freq_thresh - 1 does
    repeat (lock_run + 1) ev_freq(0, -thresh);
    expect_state("lock run at -freq_thresh", SERVO_FREQ, 1'b0);
    repeat (lock_run + 1) ev_freq(0, thresh);
    expect_state("lock run at +freq_thresh", SERVO_FREQ, 1'b0);
    repeat (lock_run) ev_freq(0, -thresh + 1);
    expect_state("lock run at -(freq_thresh - 1)", SERVO_STEP, 1'b1);
    // Unlock run in STEP: |y| = freq_unlock_thresh never counts, one more does
    repeat (unlock_run + 1) ev_freq(0, -unlock);
    expect_state("unlock run at -freq_unlock_thresh", SERVO_STEP, 1'b1);
    repeat (unlock_run + 1) ev_freq(0, unlock);
    expect_state("unlock run at +freq_unlock_thresh", SERVO_STEP, 1'b1);
    repeat (unlock_run) ev_freq(0, -unlock - 1);
    expect_state("unlock run at -(freq_unlock_thresh + 1)", SERVO_FREQ, 1'b0);
    // Back to lock for the sequence that follows
    repeat (lock_run) ev_freq(0, thresh - 1);
    expect_state("lock run at freq_thresh - 1", SERVO_STEP, 1'b1);
  endtask

  // ===========================================================================
  // Directed sequence: each rule of the servo in turn
  // ===========================================================================

  task automatic directed();
    int guard;

    // Manual word while disabled
    manual_word(20'h12345);
    manual_word(20'h80000);

    // FREQ from +20 ppm to FREQ_LOCK
    set_enable(1'b1);
    @(negedge clk);
    roles = {ROLE_MASTER, ROLE_SLAVE};
    ev_levels("roles");
    set_freq_valid(0, 1'b1);
    set_link(0, 1'b1);
    plant_error = 20 * PpmUnits;
    guard = 0;
    while (model.state == SERVO_FREQ && guard < 60) begin
      natural_freq();
      guard++;
    end
    if (!model.freq_lock) error("directed: no FREQ_LOCK from +20 ppm");

    // First exchange large: refused, then done
    respond_refuse_pct = 100;
    ev_record(1'b0, 1'b0, 1'b0, 64'sd65_536_000_000);
    respond_refuse_pct = 0;
    ev_record(1'b0, 1'b0, 1'b0, -64'sd65_536_000_123);
    // Old epoch dropped
    ev_record(1'b0, 1'b1, 1'b0, 64'sd50_000_000);

    // Phase lock
    guard = 0;
    noise_offset = 400;
    while (!model.phase_lock && guard < 400) begin
      natural_record();
      if (guard % 4 == 0) natural_freq();
      guard++;
    end
    if (!model.phase_lock) error("directed: no PHASE_LOCK");

    // Large records held, run broken, then a step run; FREQ_LOCK kept
    repeat (3) ev_record(1'b0, 1'b0, 1'b0, 64'sd200_000_000);
    natural_record();
    repeat (4) ev_record(1'b0, 1'b0, 1'b0, -64'sd200_000_000);
    if (!model.freq_lock || model.phase_lock) error("directed: step run rule not reached");
    ev_record(1'b0, 1'b0, 1'b1, 64'sd1);
    repeat (6) natural_record();

    // Phase unlock by large offsets under the step threshold
    while (!model.phase_lock && guard < 800) begin
      natural_record();
      guard++;
    end
    noise_offset = 1500;
    repeat (4) ev_record(1'b0, 1'b0, 1'b0, 64'sd40_000);

    // Coarse records count as missed: holdover, left by a valid record
    repeat (8) ev_record(1'b1, 1'b0, 1'b0, 64'sd100);
    if (model.state != SERVO_HOLDOVER) error("directed: no holdover by coarse records");
    natural_record();
    repeat (4) natural_record();
    // PHASE again (STEP needs a fresh update at an allowed entry)
    guard = 0;
    while (model.state != SERVO_PHASE && guard < 60) begin
      natural_freq();
      if (model.state == SERVO_STEP) natural_record();
      guard++;
    end

    // Missed exchanges by the timer, after learning the interval
    repeat (3) begin
      ev_idle(16384 - 2 * Settle - 60);
      natural_record();
    end
    ev_idle(9 * 16384);
    if (model.state != SERVO_HOLDOVER) error("directed: no holdover by the timer");
    // Link loss while in missed holdover, then relink
    set_link(0, 1'b0);
    set_link(0, 1'b1);

    // Link loss in PHASE, relink with a small and then with a large frequency error
    repeat (3) natural_record();
    set_link(0, 1'b0);
    natural_freq();
    set_link(0, 1'b1);
    repeat (3) natural_record();
    set_link(0, 1'b0);
    ev_freq(0, 3 * PpmUnits);
    set_link(0, 1'b1);
    guard = 0;
    while (model.state == SERVO_FREQ && guard < 60) begin
      natural_freq();
      guard++;
    end

    // HOLDOVER exit and lock runs at the frequency thresholds
    threshold_edges();

    // Slave role moves to port 1
    repeat (3) natural_record();
    set_freq_valid(1, 1'b1);
    set_link(1, 1'b1);
    set_roles({ROLE_SLAVE, ROLE_MASTER});
    repeat (3) natural_freq();
    set_roles({ROLE_MASTER, ROLE_SLAVE});

    // Frequency unlock in PHASE, by a large error and by the most negative one
    repeat (3) natural_record();
    repeat (4) ev_freq(0, 10 * PpmUnits);
    for (int i = 0; i < 2; i++) begin
      guard = 0;
      while (model.state != SERVO_PHASE && guard < 60) begin
        // a fresh frequency update first: STEP needs an allowed entry
        natural_freq();
        if (model.state == SERVO_STEP) natural_record();
        guard++;
      end
      if (model.state != SERVO_PHASE) error("directed: PHASE not reached again");
      repeat (4) ev_freq(0, i == 0 ? -64'sd2147483648 : 64'sd2147483647);
    end

    // Unlock run counted across exchanges in between
    guard = 0;
    while (model.state != SERVO_PHASE && guard < 60) begin
      natural_freq();
      if (model.state == SERVO_STEP) natural_record();
      guard++;
    end
    repeat (4) begin
      ev_freq(0, 9 * PpmUnits);
      ev_record(1'b0, 1'b0, 1'b0, 64'sd100);
    end
    if (model.state != SERVO_FREQ) error("directed: unlock across records not reached");

    // Unlock run counted across a coarse record and a configuration write
    guard = 0;
    while (model.state != SERVO_PHASE && guard < 60) begin
      natural_freq();
      if (model.state == SERVO_STEP) natural_record();
      guard++;
    end
    ev_freq(0, 9 * PpmUnits);
    ev_record(1'b1, 1'b0, 1'b0, 64'sd100);
    ev_freq(0, 9 * PpmUnits);
    set_cfg(reset_cfg());
    ev_freq(0, 9 * PpmUnits);
    ev_record(1'b0, 1'b1, 1'b0, 64'sd100);
    ev_freq(0, 9 * PpmUnits);
    if (model.state != SERVO_FREQ) error("directed: unlock across a coarse record not reached");

    // Unlock run counted in STEP across a record. The record is ignored: an
    // unlock run keeps abs(y) above ENTRY_THRESH, so it can no longer carry
    // into PHASE by a direct entry (Interface Specification, section 13.3).
    guard = 0;
    while (model.state != SERVO_STEP && guard < 60) begin
      natural_freq();
      guard++;
    end
    plant_error = plant_freq() - 9 * PpmUnits;
    repeat (2) ev_freq(0, 9 * PpmUnits);
    ev_record(1'b0, 1'b0, 1'b0, 64'sd100);
    if (model.state != SERVO_STEP) error("directed: record entered PHASE at y above ENTRY_THRESH");
    repeat (2) ev_freq(0, 9 * PpmUnits);
    if (model.state != SERVO_FREQ) error("directed: unlock across a record in STEP not reached");

    // DAC rails: start beyond the pull range
    plant_error = 70 * PpmUnits;
    repeat (25) natural_freq();
    plant_error = -70 * PpmUnits;
    repeat (40) natural_freq();
    plant_error = 3 * PpmUnits;
    repeat (30) natural_freq();

    // Update pulse without freq_valid is ignored
    set_freq_valid(0, 1'b0);
    ev_freq(0, 5 * PpmUnits);
    set_freq_valid(0, 1'b1);

    // Disable in mid-operation
    set_enable(1'b0);
    manual_word(20'hFFFFF);
    set_enable(1'b1);
  endtask

  // ===========================================================================
  // Directed sequence: bound, aid, entry and STEP rules with exact values
  // ===========================================================================

  // I and W that this sequence expects, kept in a second instance of the
  // reference model that is stepped one loop rule at a time. It sees none of
  // the events, so the model's own handling of them is checked as well.
  wtt_ref_servo expected;

  // Phase step of a record with offset o (not large); returns whether the
  // step is held at the bound
  function automatic bit expect_phase(wtt_servo_cfg_t c, longint o);
    expected.cfg = c;
    expected.phase_step(wtt_ref_servo::phase_error(o));
    return expected.at_bound;
  endfunction

  // Aid step at the bound of sign h
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic expect_aid(wtt_servo_cfg_t c, longint y, int h);
    if (!expected.at_bound || expected.bound_positive != (h > 0)) begin
      error($sformatf("bound: sequence error, aid step without a bound of sign %0d", h));
    end
    expected.cfg = c;
    expected.aid_step(32'(y));
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Frequency loop step in FREQ or STEP
  function automatic void expect_freq(wtt_servo_cfg_t c, longint y);
    expected.cfg = c;
    expected.pi_update(c.freq_kp, c.freq_ki, y);
  endfunction

  task automatic check_exact(string where, wtt_servo_state_e want_state, bit want_bound);
    n_checks++;
    if (longint'(u_dut.integ_q) != expected.integ || longint'(u_dut.out_q) != expected.word) begin
      error($sformatf(
            "bound: %s: I %0d W %0d, the Interface Specification gives I %0d W %0d",
            where,
            longint'(u_dut.integ_q),
            longint'(u_dut.out_q),
            expected.integ,
            expected.word
            ));
    end
    if (status.state != want_state || status.at_bound != want_bound) begin
      error($sformatf(
            "bound: %s: state %s at_bound %0b, the Interface Specification gives %s %0b",
            where,
            status.state.name(),
            status.at_bound,
            want_state.name(),
            want_bound
            ));
    end
    if (dac_word != expected.dac_word()) begin
      error($sformatf("bound: %s: dac_word %05h, W gives %05h", where, dac_word,
                      expected.dac_word()));
    end
  endtask

  // No loop step and no step request since the counts given
  task automatic check_quiet(string where, int unsigned loads0, int unsigned steps0);
    if (loads_seen != loads0 || steps_seen != steps0) begin
      error($sformatf(
            "bound: %s: %0d loads and %0d step requests, the Interface Specification gives none",
            where, loads_seen - loads0, steps_seen - steps0));
    end
  endtask

  // A record and a frequency update of port 0 in the same cycle. The record is
  // judged against FREQ_ERROR before the update and is handled first.
  task automatic ev_record_with_freq(longint offset, longint y);
    wtt_xrec_t r;
    longint    latency_max;
    latency_max = load_latency_max;
    guard_timer();
    r = make_record(1'b0, 1'b0, 1'b0, offset);
    note($sformatf("record seq %0d offset %0d with freq y %0d in its cycle", r.seq, offset, y));
    @(negedge clk);
    rec = r;
    rec_valid = 1'b1;
    ddmtd_result[0].freq = 32'(y);
    model.freq_level[0] = 32'(y);
    ddmtd_update[0] = 1'b1;
    mark_cause();
    predict_record(r, epoch, cycle + 1);
    predict_freq(32'(y));
    @(negedge clk);
    rec_valid = 1'b0;
    ddmtd_update[0] = 1'b0;
    finish_event("record with freq update");
    // the second load waits for the first; the limit is checked on single events
    load_latency_max = latency_max;
  endtask

  task automatic check_latency(string where);
    $display("servo: %s: longest dac_load latency after a single record or update: %0d cycles",
             where, load_latency_max);
    if (load_latency_max > LoadLatencyMax) begin
      error($sformatf("dac_load %0d cycles after its cause, limit %0d", load_latency_max,
                      LoadLatencyMax));
    end
  endtask

  // Word and integrator from DAC_MANUAL, then FREQ to STEP on y = 0
  task automatic bound_start(wtt_servo_cfg_t c);
    set_enable(1'b0);
    set_cfg(c);
    manual_word(DacNominal);
    set_roles({ROLE_MASTER, ROLE_SLAVE});
    set_freq_valid(0, 1'b1);
    set_link(0, 1'b1);
    expected = new();
    expected.dac_manual = DacNominal;
    expected.apply_levels();
    set_enable(1'b1);
    check_exact("enabled", SERVO_FREQ, 1'b0);
    repeat (wtt_ref_servo::run_of(c.freq_lock_run)) begin
      ev_freq(0, 0);
      expect_freq(c, 0);
    end
    check_exact("FREQ_LOCK on y = 0", SERVO_STEP, 1'b0);
  endtask

  task automatic directed_bound();
    wtt_servo_cfg_t c;
    longint         entry;
    longint         b;
    longint         ys[4];
    int unsigned    loads0;
    int unsigned    steps0;
    bit             held;

    $display("servo: bound, aid, entry and STEP rules at cycle %0d", cycle);
    respond_refuse_pct = 0;
    c = reset_cfg();
    entry = longint'(c.entry_thresh);
    b = longint'(c.phase_bound) <<< 16;
    bound_start(c);

    // Entry refused at abs(y) = ENTRY_THRESH, either sign, also for a large record
    ev_freq(0, entry);
    expect_freq(c, entry);
    loads0 = loads_seen;
    steps0 = steps_seen;
    ev_record(1'b0, 1'b0, 1'b0, 1000);
    check_exact("record at y = +ENTRY_THRESH", SERVO_STEP, 1'b0);
    check_quiet("record at y = +ENTRY_THRESH", loads0, steps0);
    ev_freq(0, -entry);
    expect_freq(c, -entry);
    loads0 = loads_seen;
    ev_record(1'b0, 1'b0, 1'b0, -1000);
    ev_record(1'b0, 1'b0, 1'b0, 64'sd65_536_000_000);
    check_exact("records at y = -ENTRY_THRESH", SERVO_STEP, 1'b0);
    check_quiet("records at y = -ENTRY_THRESH", loads0, steps0);

    // Allowed at ENTRY_THRESH - 1: a record above STEP_THRESH steps (refused here)
    ev_freq(0, -(entry - 1));
    expect_freq(c, -(entry - 1));
    respond_refuse_pct = 100;
    ev_record(1'b0, 1'b0, 1'b0, longint'(c.step_thresh) + 1);
    respond_refuse_pct = 0;
    if (steps_seen != steps0 + 1) error("bound: no step on a record above STEP_THRESH");
    check_exact("step refused", SERVO_STEP, 1'b0);

    // A record at STEP_THRESH is not large: PHASE without a step, even though it
    // is far outside PHASE_THRESH, and its phase step is held at -B with I kept
    steps0 = steps_seen;
    expected.enter_phase(cycle);
    held = expect_phase(c, longint'(c.step_thresh));
    if (!held) error("bound: sequence error, entry step not held");
    ev_record(1'b0, 1'b0, 1'b0, longint'(c.step_thresh));
    check_exact("entry at STEP_THRESH held at -B", SERVO_PHASE, 1'b1);
    check_quiet("entry at STEP_THRESH", loads_seen, steps0);
    if (expected.word != expected.integ - b) error("bound: sequence error, W is not I - B");

    // Held again: the integrator does not wind up
    void'(expect_phase(c, 100_000));
    ev_record(1'b0, 1'b0, 1'b0, 100_000);
    check_exact("second step held at -B", SERVO_PHASE, 1'b1);

    // Aid steps at h = -1, dI of either sign against P = -B
    ys = '{0, -300_000, 1_000_000, 250_000};
    foreach (ys[i]) begin
      ev_freq(0, ys[i]);
      expect_aid(c, ys[i], -1);
      check_exact($sformatf("aid step at -B, y %0d", ys[i]), SERVO_PHASE, 1'b1);
    end

    // A phase step inside the bound is the normal step and clears the flag
    held = expect_phase(c, -1000);
    ev_record(1'b0, 1'b0, 1'b0, -1000);
    check_exact("step inside the bound", SERVO_PHASE, 1'b0);

    // With the flag clear a frequency update only counts
    loads0 = loads_seen;
    steps0 = steps_seen;
    ev_freq(0, 500_000);
    check_exact("update with the flag clear", SERVO_PHASE, 1'b0);
    check_quiet("update with the flag clear", loads0, steps0);

    // Held at +B, then an aid step at h = +1
    void'(expect_phase(c, -100_000));
    ev_record(1'b0, 1'b0, 1'b0, -100_000);
    check_exact("step held at +B", SERVO_PHASE, 1'b1);
    ev_freq(0, 100_000);
    expect_aid(c, 100_000, 1);
    check_exact("aid step at +B", SERVO_PHASE, 1'b1);

    // PHASE_BOUND lowered in PHASE with the flag set: the next aid step and the
    // next phase step use the new bound
    c.phase_bound = 16'd1000;
    set_cfg(c);
    check_exact("PHASE_BOUND lowered", SERVO_PHASE, 1'b1);
    ev_freq(0, -200_000);
    expect_aid(c, -200_000, 1);
    check_exact("aid step at the lowered bound", SERVO_PHASE, 1'b1);
    void'(expect_phase(c, -20_000));
    ev_record(1'b0, 1'b0, 1'b0, -20_000);
    check_exact("step held at the lowered bound", SERVO_PHASE, 1'b1);
    // Raised: an offset held before is now inside
    c.phase_bound = 16'hFFFF;
    set_cfg(c);
    held = expect_phase(c, -100_000);
    if (held) error("bound: sequence error, step held at the raised bound");
    ev_record(1'b0, 1'b0, 1'b0, -100_000);
    check_exact("step inside the raised bound", SERVO_PHASE, 1'b0);

    // Aid error clamped to 2^31 - 1, integrator stopped where W meets the upper rail
    c.phase_bound = 16'd4096;
    set_cfg(c);
    void'(expect_phase(c, -100_000));
    ev_record(1'b0, 1'b0, 1'b0, -100_000);
    check_exact("held at +B again", SERVO_PHASE, 1'b1);
    ev_freq(0, ErrorMax);
    expect_aid(c, ErrorMax, 1);
    check_exact("aid step clamped high", SERVO_PHASE, 1'b1);
    if (expected.word != MaxI || !status.rail_high)
      error("bound: aid step at the upper rail not reached");
    ev_freq(0, 0);
    expect_aid(c, 0, 1);
    check_exact("aid step at the upper rail", SERVO_PHASE, 1'b1);

    // Held at -B, aid error clamped to -2^31, integrator stopped at the lower rail
    void'(expect_phase(c, 100_000));
    ev_record(1'b0, 1'b0, 1'b0, 100_000);
    check_exact("held at -B again", SERVO_PHASE, 1'b1);
    ev_freq(0, ErrorMin);
    expect_aid(c, ErrorMin, -1);
    check_exact("aid step clamped low", SERVO_PHASE, 1'b1);
    if (expected.word != 0 || !status.rail_low)
      error("bound: aid step at the lower rail not reached");

    // The unlock run goes on through aid steps; the last one steps, then FREQ
    // with I := W and the flag clear
    for (int i = 1; i < wtt_ref_servo::run_of(c.unlock_run); i++) begin
      ev_freq(0, -10 * PpmUnits);
      expect_aid(c, -10 * PpmUnits, -1);
      if (i + 1 == wtt_ref_servo::run_of(c.unlock_run)) expected.integ = expected.word;
      check_exact($sformatf("aid step %0d above FREQ_UNLOCK", i + 1),
                  (i + 1 == wtt_ref_servo::run_of(c.unlock_run)) ? SERVO_FREQ : SERVO_PHASE,
                  i + 1 != wtt_ref_servo::run_of(c.unlock_run));
    end

    // Same-cycle record and update: the record is judged against the value
    // before the update. Not allowed before, allowed after: ignored.
    bound_start(c);
    ev_freq(0, 5 * entry);
    expect_freq(c, 5 * entry);
    loads0 = loads_seen;
    ev_record_with_freq(-1000, 0);
    expect_freq(c, 0);
    $display("servo: record ignored with an update in its cycle: load after %0d cycles",
             load_latency_last.size() > 0 ? load_latency_last[0] : -1);
    check_exact("record ignored, update of its cycle allowed", SERVO_STEP, 1'b0);
    if (loads_seen != loads0 + 1) error("bound: record with update: not only the update stepped");
    // Allowed before, not after: PHASE, held at -B, then the update's aid step
    expected.enter_phase(cycle);
    void'(expect_phase(c, 100_000));
    ev_record_with_freq(100_000, 5 * entry);
    expect_aid(c, 5 * entry, -1);
    // Both step: the update's aid step waits for the record's phase step
    if (load_latency_last.size() != 2) begin
      error($sformatf("bound: record and update of one cycle made %0d loads, expected 2",
                      load_latency_last.size()));
    end else begin
      $display("servo: record and update of one cycle at the bound: loads after %0d and %0d cycles",
               load_latency_last[0], load_latency_last[1]);
    end
    check_exact("record entered, update of its cycle not allowed", SERVO_PHASE, 1'b1);

    // at_bound falls outside PHASE: link loss with the flag set
    set_link(0, 1'b0);
    expected.enter_holdover(CAUSE_LINK);
    check_exact("HOLDOVER from PHASE at the bound", SERVO_HOLDOVER, 1'b0);
    ev_freq(0, 0);
    set_link(0, 1'b1);
    check_exact("HOLDOVER left to STEP", SERVO_STEP, 1'b0);
    expected.enter_phase(cycle);
    held = expect_phase(c, 1000);
    ev_record(1'b0, 1'b0, 1'b0, 1000);
    check_exact("PHASE entered again with the flag clear", SERVO_PHASE, 1'b0);

    $display("servo: bound part done at cycle %0d, %0d errors", cycle, n_errors);
  endtask

  // The phase term at the bound itself: abs(P0) = B is a normal phase step and
  // B + 1 is held. PHASE_KP = 1 makes P0 = e, and PHASE_BOUND = 1 makes B = 2^16.
  // This runs after the random events so that their draws stay as they were.
  task automatic bound_edge();
    wtt_servo_cfg_t c;
    longint         b;

    $display("servo: phase term at the bound at cycle %0d", cycle);
    respond_refuse_pct = 0;
    c = reset_cfg();
    c.phase_kp = '{mant: 16'd1, shift: 5'd0};
    c.phase_bound = 16'd1;
    b = longint'(c.phase_bound) <<< 16;
    bound_start(c);

    expected.enter_phase(cycle);
    if (expect_phase(c, -b)) error("bound: sequence error, P0 = +B held");
    ev_record(1'b0, 1'b0, 1'b0, -b);
    check_exact("entry at P0 = +B", SERVO_PHASE, 1'b0);

    if (!expect_phase(c, -b - 1)) error("bound: sequence error, P0 = +B + 1 not held");
    ev_record(1'b0, 1'b0, 1'b0, -b - 1);
    check_exact("P0 = +B + 1 held", SERVO_PHASE, 1'b1);

    if (expect_phase(c, b)) error("bound: sequence error, P0 = -B held");
    ev_record(1'b0, 1'b0, 1'b0, b);
    check_exact("P0 = -B after the bound", SERVO_PHASE, 1'b0);

    if (!expect_phase(c, b + 1)) error("bound: sequence error, P0 = -B - 1 not held");
    ev_record(1'b0, 1'b0, 1'b0, b + 1);
    check_exact("P0 = -B - 1 held", SERVO_PHASE, 1'b1);
  endtask

  // Aid error at either clamp with FREQ_KI = 1, so that dI is the clamped
  // error itself. At the reset gain both the clamped and the unclamped error
  // saturate dI and the step ends on the rail either way.
  task automatic aid_clamp_edge();
    wtt_servo_cfg_t c;

    $display("servo: aid error at the clamps at cycle %0d", cycle);
    respond_refuse_pct = 0;
    c = reset_cfg();
    c.freq_ki = '{mant: 16'd1, shift: 5'd0};
    bound_start(c);

    // Upper clamp at +B
    expected.enter_phase(cycle);
    if (!expect_phase(c, -100_000)) error("bound: sequence error, entry not held at +B");
    ev_record(1'b0, 1'b0, 1'b0, -100_000);
    check_exact("entry held at +B, FREQ_KI = 1", SERVO_PHASE, 1'b1);
    ev_freq(0, ErrorMax);
    expect_aid(c, ErrorMax, 1);
    check_exact("aid step clamped high, FREQ_KI = 1", SERVO_PHASE, 1'b1);

    // Lower clamp at -B
    if (!expect_phase(c, 100_000)) error("bound: sequence error, step not held at -B");
    ev_record(1'b0, 1'b0, 1'b0, 100_000);
    check_exact("held at -B, FREQ_KI = 1", SERVO_PHASE, 1'b1);
    ev_freq(0, ErrorMin);
    expect_aid(c, ErrorMin, -1);
    check_exact("aid step clamped low, FREQ_KI = 1", SERVO_PHASE, 1'b1);
  endtask

  // Recovery steps with FREQ_KP set, where a proportional term would move W
  // away from I. The first one also leaves the bound.
  task automatic recovery_with_kp();
    wtt_servo_cfg_t c;

    $display("servo: recovery steps with FREQ_KP set at cycle %0d", cycle);
    respond_refuse_pct = 0;
    c = reset_cfg();
    c.freq_kp = '{mant: 16'd1000, shift: 5'd0};
    bound_start(c);

    expected.enter_phase(cycle);
    if (!expect_phase(c, -100_000)) error("bound: sequence error, entry not held at +B");
    ev_record(1'b0, 1'b0, 1'b0, -100_000);
    check_exact("entry held at +B, FREQ_KP set", SERVO_PHASE, 1'b1);

    // Coarse record, then recovery steps of either sign
    ev_record(1'b1, 1'b0, 1'b0, 64'sd100);
    check_exact("coarse record in PHASE", SERVO_PHASE, 1'b1);
    ev_freq(0, 300_000);
    expected.cfg = c;
    expected.recovery_step(32'sd300_000);
    check_exact("recovery step at y = 300000", SERVO_PHASE, 1'b0);
    ev_freq(0, -200_000);
    expected.recovery_step(-32'sd200_000);
    check_exact("recovery step at y = -200000", SERVO_PHASE, 1'b0);

    // A valid record ends the recovery
    void'(expect_phase(c, 1000));
    ev_record(1'b0, 1'b0, 1'b0, 1000);
    check_exact("phase step after the recovery", SERVO_PHASE, 1'b0);
    ev_freq(0, 300_000);
    check_exact("update after the recovery", SERVO_PHASE, 1'b0);
  endtask

  // ===========================================================================
  // Random sequence
  // ===========================================================================

  task automatic random_events(int count);
    int pick;
    for (int i = 0; i < count; i++) begin
      // After a mismatch both restart from SERVO_EN = 0, so later rules are still checked
      if (need_resync) begin
        need_resync = 1'b0;
        need_resync_shown = 1'b0;
        $display("servo: resynchronizing unit and model through SERVO_EN = 0");
        set_enable(1'b0);
        set_enable(1'b1);
      end
      pick = $urandom_range(999, 0);
      if (pick < 330) natural_freq();
      else if (pick < 640) natural_record();
      else if (pick < 670) ev_record(1'b1, 1'b0, 1'b0, next_offset());
      else if (pick < 690) ev_record(1'b0, 1'b1, 1'b0, next_offset());
      else if (pick < 730)
        ev_record(1'b0, 1'b0, 1'b0, rand_signed(64'sd1 <<< (1 + $urandom_range(40, 0))));
      else if (pick < 740) ev_record(1'b0, 1'b0, 1'b1, rand_signed(1));
      else if (pick < 760)
        ev_freq(1'($urandom_range(1, 0)), rand_signed(64'sd1 <<< $urandom_range(31, 0)));
      else if (pick < 770) ev_freq(0, -64'sd2147483648);
      else if (pick < 790) set_link(1'($urandom_range(1, 0)), $urandom_range(3, 0) != 0);
      else if (pick < 805) set_freq_valid(1'($urandom_range(1, 0)), $urandom_range(3, 0) != 0);
      else if (pick < 815) begin
        case ($urandom_range(
            4, 0
        ))
          0: set_roles({ROLE_MASTER, ROLE_SLAVE});
          1: set_roles({ROLE_SLAVE, ROLE_MASTER});
          2: set_roles({ROLE_DISABLED, ROLE_DISABLED});
          3: set_roles({ROLE_SLAVE, ROLE_DISABLED});
          default: set_roles(4'b1111);
        endcase
      end else if (pick < 822) set_enable(!servo_en || $urandom_range(3, 0) == 0 ? 1'b1 : 1'b0);
      else if (pick < 830) manual_word(20'($urandom));
      else if (pick < 845) ev_idle(longint'($urandom_range(120_000, 1000)));
      else if (pick < 860) set_cfg($urandom_range(1, 0) == 0 ? reset_cfg() : random_cfg());
      else if (pick < 870) plant_error = rand_signed(80 * PpmUnits);
      else if (pick < 880) respond_refuse_pct = $urandom_range(1, 0) == 0 ? 0 : 30;
      else natural_freq();
    end
  endtask

  // ===========================================================================
  // Acquisition at a long sync interval, FREQ to PHASE_LOCK
  // ===========================================================================

  // One frequency update per 2^15 cycles (two beats at N = 2^14), so 2^(S-15)
  // updates per sync interval. Each update moves the offset by y x 1.875 x
  // 2^-9 LSB (2^15 cycles of 1.875 ns at a fractional error of y x 2^-40).
  localparam real AcqLsbPerUpdate = 1.875 / 512.0;
  // Fine phase lost above the DDMTD tolerance at N = 2^14 (255 / (16385 x 16384))
  localparam longint AcqCoarseLimit = 64'd1_044_560;

  // Options of the next acquisition
  bit          acq_start_given;   // start at acq_start_offset, else a draw of up to 1.5 s
  longint      acq_start_offset;  // LSB
  longint      acq_disturb;       // offset jump after the first PHASE_LOCK, LSB, 0 for none
  int unsigned acq_relock_bound;  // records from the jump to PHASE_LOCK again
  bit          acq_trace;

  // Aid steps: the DDMTD-seen difference y (noise-free) is expected to settle
  // at -h x BOUND_FREQ. Steps after the first AidSettle of each time at the
  // bound are averaged.
  localparam int unsigned AidSettle = 10;
  localparam int unsigned AidMinSettled = 20;
  // With the bench's measurement noise (uniform +-300,000 per update) the
  // loop leaves the plant about 80,000 rms around the target, correlated over
  // about 5 updates, so a mean of 80 aid steps scatters by about 20,000 rms:
  // 20 % of the reset BOUND_FREQ is 4 sigma. Without noise the mean is within
  // 2 %.
  real acq_aid_tolerance;

  int unsigned acq_records;
  int unsigned acq_coarse;
  int unsigned acq_coarse_phase;
  bit          acq_locked_freq;
  bit          acq_in_phase;

  task automatic acq_record(int unsigned sync_log2);
    bit is_coarse;
    is_coarse = wtt_ref_servo::magnitude(plant_freq()) > AcqCoarseLimit;
    acq_last_offset = longint'(acq_offset) + rand_signed(noise_offset);
    if (acq_locked_freq) begin
      acq_records++;
      if (is_coarse) acq_coarse++;
      if (is_coarse && acq_in_phase) acq_coarse_phase++;
    end
    ev_record(is_coarse, 1'b0, 1'b0, acq_last_offset);
    if (model.state == SERVO_PHASE) acq_in_phase = 1'b1;
    if (acq_trace) begin
      $display("servo: S %0d record %0d: %s offset %.1f ps y %0d at_bound %0b word %05h", sync_log2,
               acq_records, model.state.name(), real'(acq_last_offset) / 65.536, plant_freq(),
               model.at_bound, dac_word);
    end
  endtask

  task automatic acquire(int unsigned sync_log2, real start_ppm, int unsigned bound);
    int unsigned    per_interval;
    int unsigned    first_record;
    int unsigned    steps0;
    int unsigned    updates;
    int unsigned    lock_records;
    int unsigned    disturb_records;
    int unsigned    disturb_steps;
    int unsigned    record_limit;
    bit             disturbed;
    bit             lock_fell;
    bit             done;
    int unsigned    episode;
    int unsigned    aid_steps;
    int unsigned    aid_settled;
    real            aid_sum;
    longint         y_max_phase;
    int             errors0;
    wtt_servo_cfg_t c;

    // S = 14 has two records per update, longer intervals 2^(S-15) updates per record
    per_interval = sync_log2 >= 15 ? 1 << (sync_log2 - 15) : 1;
    c = reset_cfg();
    c.phase_kp.shift = 5'(3 + sync_log2 - 17);
    c.phase_ki.shift = 5'(7 + sync_log2 - 17);
    if (!step_thresh_override) c.step_thresh = c.step_thresh << (sync_log2 - 14);
    set_cfg(c);
    noise_offset = 400;
    plant_error  = longint'(-start_ppm * real'(PpmUnits));
    acq_offset   = acq_start_given ? real'(acq_start_offset) :
        real'(rand_signed(64'sd100_000_000_000));
    $display("servo: acquisition at S = %0d from %.2f ppm and %.1f ps, %0d updates per interval, bound %0d",
             sync_log2, start_ppm, acq_offset / 65.536, per_interval, bound);

    set_enable(1'b1);
    roles = {ROLE_MASTER, ROLE_SLAVE};
    ev_levels("roles");
    set_freq_valid(0, 1'b1);
    set_link(0, 1'b1);

    first_record = $urandom_range(per_interval - 1, 0);
    acq_records = 0;
    acq_coarse = 0;
    acq_coarse_phase = 0;
    acq_in_phase = 1'b0;
    updates = 0;
    acq_locked_freq = 1'b0;
    steps0 = steps_seen;
    disturbed = 1'b0;
    lock_fell = 1'b0;
    done = 1'b0;
    lock_records = 0;
    disturb_records = 0;
    disturb_steps = 0;
    episode = 0;
    aid_steps = 0;
    aid_settled = 0;
    aid_sum = 0.0;
    y_max_phase = 0;
    record_limit = 330;
    errors0 = n_errors;
    while (!done && acq_records <= record_limit && n_errors == errors0) begin
      longint y;
      if (model.phase_lock && !disturbed) begin
        lock_records = acq_records;
        if (acq_disturb == 0) begin
          done = 1'b1;
          continue;
        end
        disturbed = 1'b1;
        disturb_records = acq_records;
        disturb_steps = steps_seen;
        record_limit = acq_records + acq_relock_bound + 30;
        acq_offset = acq_offset + real'(acq_disturb);
        $display("servo: PHASE_LOCK after %0d records, offset moved by %.1f ps", acq_records,
                 real'(acq_disturb) / 65.536);
      end
      if (disturbed && !model.phase_lock) lock_fell = 1'b1;
      if (disturbed && lock_fell && model.phase_lock) begin
        done = 1'b1;
        continue;
      end
      if (disturbed && model.state != SERVO_PHASE) begin
        error($sformatf("acquisition: %s after the offset jump", model.state.name()));
      end

      y = plant_freq();
      if (sync_log2 < 15) begin
        acq_offset = acq_offset - real'(y) * AcqLsbPerUpdate / 2.0;
        acq_record(sync_log2);
        y = plant_freq();
        acq_offset = acq_offset - real'(y) * AcqLsbPerUpdate / 2.0;
      end else begin
        acq_offset = acq_offset - real'(y) * AcqLsbPerUpdate;
      end

      // aid statistics on the frequency the DDMTD sees before this update
      if (model.state == SERVO_PHASE) begin
        y = plant_freq();
        if (wtt_ref_servo::magnitude(y) > y_max_phase) y_max_phase = wtt_ref_servo::magnitude(y);
      end
      if (model.at_bound) begin
        aid_steps++;
        episode++;
        if (episode > AidSettle) begin
          aid_settled++;
          aid_sum = aid_sum + real'(model.bound_positive ? -plant_freq() : plant_freq());
        end
      end else begin
        episode = 0;
      end

      natural_freq();
      updates++;
      if (!acq_locked_freq && model.freq_lock) begin
        acq_locked_freq = 1'b1;
        $display("servo: FREQ_LOCK after %0d updates, word %05h", updates, dac_word);
      end
      if (acq_locked_freq && (model.state == SERVO_FREQ || status.state == SERVO_FREQ)) begin
        error("acquisition: FREQ entered again after FREQ_LOCK");
      end
      if (sync_log2 < 15 || updates % per_interval == first_record) acq_record(sync_log2);
    end
    if (!disturbed) lock_records = acq_records;
    $display("servo: S = %0d from %.2f ppm: PHASE_LOCK %0b after %0d records since FREQ_LOCK %s",
             sync_log2, start_ppm, model.phase_lock, lock_records,
             $sformatf("(%0d coarse, %0d steps, bound %0d), word %05h", acq_coarse,
                       steps_seen - steps0, bound, dac_word));
    $display("servo: S = %0d: %0d aid steps, %0d coarse records in PHASE, largest y in PHASE %0d (fine-phase limit %0d)",
             sync_log2, aid_steps, acq_coarse_phase, y_max_phase, AcqCoarseLimit);
    if (aid_settled > 0) begin
      $display("servo: S = %0d: DDMTD-seen difference over %0d settled aid steps %.0f, BOUND_FREQ %0d",
               sync_log2, aid_settled, aid_sum / real'(aid_settled), cfg.bound_freq);
    end
    if (!model.phase_lock || status.phase_lock != 1'b1) begin
      error($sformatf("acquisition: no PHASE_LOCK within %0d records", acq_records));
    end else if (lock_records > bound || lock_records > 300) begin
      error($sformatf("acquisition: PHASE_LOCK after %0d records (bound %0d)", lock_records, bound));
    end
    if (disturbed) begin
      $display("servo: S = %0d: PHASE_LOCK again %0d records after the offset jump, %0d steps",
               sync_log2, acq_records - disturb_records, steps_seen - disturb_steps);
      if (!lock_fell || !model.phase_lock || acq_records - disturb_records > acq_relock_bound) begin
        error($sformatf("acquisition: no PHASE_LOCK within %0d records of the offset jump",
                        acq_relock_bound));
      end
      if (steps_seen != disturb_steps) error("acquisition: step after an offset jump below STEP_THRESH");
      if (aid_settled < AidMinSettled) begin
        error($sformatf("acquisition: %0d settled aid steps after the offset jump", aid_settled));
      end
    end
    if (aid_settled >= AidMinSettled) begin
      real mean;
      mean = aid_sum / real'(aid_settled);
      if (mean < (1.0 - acq_aid_tolerance) * real'(cfg.bound_freq) ||
          mean > (1.0 + acq_aid_tolerance) * real'(cfg.bound_freq)) begin
        error($sformatf("acquisition: difference at the bound %.0f, BOUND_FREQ %0d", mean,
                        cfg.bound_freq));
      end
    end
    if (sync_log2 == 14 && acq_coarse_phase != 0) begin
      error($sformatf("acquisition: %0d coarse records in PHASE at S = 14", acq_coarse_phase));
    end
  endtask

  // Closed-loop acquisitions at S = 14, where the bound acts
  task automatic bound_acquisitions();
    // From +20 ppm: a step, PHASE_LOCK, then the offset jumps by 2.5 ns (below
    // STEP_THRESH), which the phase loop removes at the bound with the aid
    set_enable(1'b0);
    manual_word(DacNominal);
    acq_start_given = 1'b0;
    acq_disturb = ($urandom_range(1, 0) == 0 ? -1 : 1) * 64'sd163_840;
    acq_relock_bound = 300;
    acquire(14, 20.0, 300);
    // From +0.5 ppm at an offset of 2 ns: PHASE without a step, at the bound
    set_enable(1'b0);
    manual_word(DacNominal);
    acq_start_given = 1'b1;
    acq_start_offset = ($urandom_range(1, 0) == 0 ? -1 : 1) * 64'sd131_072;
    acq_disturb = 0;
    acquire(14, 0.5, 300);
    // Without measurement noise the difference settles at BOUND_FREQ closely
    set_enable(1'b0);
    manual_word(DacNominal);
    acq_start_given = 1'b0;
    acq_disturb = ($urandom_range(1, 0) == 0 ? -1 : 1) * 64'sd163_840;
    noise_freq = 0;
    acq_aid_tolerance = 0.02;
    acquire(14, -5.0, 300);
    noise_freq = 300_000;
    acq_aid_tolerance = 0.2;
    acq_disturb = 0;
    acq_start_given = 1'b0;
    set_cfg(reset_cfg());
    noise_offset = 1500;
    $display("servo: acquisitions at S = 14 done at cycle %0d, %0d errors", cycle, n_errors);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int   seed;
    int   count;
    int   missing;
    cov_e rule;
    int   acq_log2;
    real  acq_ppm;
    int   acq_bound;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("COUNT=%d", count)) count = 3000;
    void'($urandom(seed));
    model = new();
    n_errors = 0;
    n_checks = 0;
    cycle = 0;
    cause_open = 1'b0;
    cause_cycle = 0;
    load_latency_max = 0;
    loads_seen = 0;
    count_loads = 1'b0;
    steps_seen = 0;
    step_open = 1'b0;
    step_seen = '0;
    plant_error = 0;
    plant_offset = 0;
    noise_freq = 300_000;
    noise_offset = 1500;
    seq = 16'($urandom);
    respond_refuse_pct = 0;

    cfg = reset_cfg();
    model.cfg = cfg;
    servo_en = 1'b0;
    roles = '0;
    dac_manual = DacNominal;
    dac_manual_load = 1'b0;
    link_up = '0;
    ddmtd_result = '0;
    ddmtd_update = '0;
    rec_valid = 1'b0;
    rec = '0;
    epoch = 8'($urandom);
    step_done = 1'b0;
    step_refused = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    count_loads = 1'b1;
    compare("after reset");
    if (dac_word != DacNominal || status.state != SERVO_IDLE) error("reset values");

    need_resync = 1'b0;
    need_resync_shown = 1'b0;
    acq_trace = $test$plusargs("TRACE");
    acq_start_given = 1'b0;
    acq_start_offset = 0;
    acq_disturb = 0;
    acq_aid_tolerance = 0.2;
    acq_relock_bound = 300;
    if ($value$plusargs("ACQUIRE=%d", acq_log2)) begin
      real         start_ps;
      real         disturb_ps;
      int unsigned step_thresh;
      // +PHASE_BOUND is the bound on records to PHASE_LOCK, not the register
      if (!$value$plusargs("PPM=%f", acq_ppm)) acq_ppm = 20.0;
      if (!$value$plusargs("PHASE_BOUND=%d", acq_bound)) acq_bound = 300;
      if ($value$plusargs("START_PS=%f", start_ps)) begin
        acq_start_given  = 1'b1;
        acq_start_offset = longint'(start_ps * 65.536);
      end
      if ($value$plusargs("DISTURB_PS=%f", disturb_ps)) acq_disturb = longint'(disturb_ps * 65.536);
      void'($value$plusargs("RELOCK_BOUND=%d", acq_relock_bound));
      // another STEP_THRESH than the scaled reset value, for diagnosis
      if ($value$plusargs("STEP_THRESH=%d", step_thresh)) begin
        step_thresh_override = 1'b1;
        step_thresh_value = step_thresh;
      end
      acquire(acq_log2, acq_ppm, acq_bound);
      $display("servo: %0d comparisons, %0d steps, %0d dac loads, %0d cycles", n_checks,
               model.steps_issued, model.loads, cycle);
      if (n_errors == 0)
        $display("PASS unit-servo acquisition S %0d ppm %.2f seed %0d", acq_log2, acq_ppm, seed);
      else $display("FAIL unit-servo acquisition seed %0d: %0d errors", seed, n_errors);
      $finish;
    end
    directed();
    $display("servo: directed part done at cycle %0d, %0d errors", cycle, n_errors);
    directed_bound();
    bound_acquisitions();
    random_events(count);
    bound_edge();
    aid_clamp_edge();
    recovery_with_kp();

    // Every rule must have been taken at least once
    missing = 0;
    for (int i = 0; i < COV_COUNT; i++) begin
      rule = cov_e'(i);
      if (model.cov[i] == 0) begin
        $display("servo: rule not exercised: %s", rule.name());
        missing++;
      end
    end
    $display("servo: %0d comparisons, %0d steps, %0d dac loads, %0d cycles", n_checks,
             model.steps_issued, model.loads, cycle);
    check_latency("directed and random");
    $write("servo: rules taken:");
    for (int i = 0; i < COV_COUNT; i++) begin
      rule = cov_e'(i);
      $write(" %s=%0d", rule.name(), model.cov[i]);
    end
    $write("\n");
    $write("servo: bound rules taken:");
    for (int i = 0; i < COVB_COUNT; i++) begin
      $write(" %s=%0d", covb_name(i), covb[i]);
      if (covb[i] == 0) begin
        $display("\nservo: bound rule not exercised: %s", covb_name(i));
        missing++;
      end
    end
    $write("\n");
    if (missing != 0) error($sformatf("%0d rules never exercised", missing));
    if (n_errors == 0) $display("PASS unit-servo seed %0d", seed);
    else $display("FAIL unit-servo seed %0d: %0d errors", seed, n_errors);
    $finish;
  end

endmodule
