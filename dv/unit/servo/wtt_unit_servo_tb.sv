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

  wtt_ref_servo                model;

  // ===========================================================================
  // Monitors
  // ===========================================================================

  longint                      cycle;
  int                          n_errors;
  int                          n_checks;
  int unsigned                 loads_seen;
  bit                          count_loads;
  int unsigned                 steps_seen;
  wtt_step_t                   step_seen;
  bit                          step_open;
  logic         [DacWidth-1:0] dac_prev;

  string                       history     [$];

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
  endtask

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
      model.freq_update(ddmtd_result[port].freq);
    end
    finish_event("freq update");
  endtask

  task automatic ev_record(bit coarse, bit old_epoch, bit wide, longint offset);
    wtt_xrec_t r;
    longint    sec;
    guard_timer();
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
    model.record(r, epoch, cycle + 1);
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
    c.step_thresh = 32'h0010_0000;
    c.freq_lock_run = 8'd3;
    c.phase_lock_run = 8'd16;
    c.unlock_run = 8'd4;
    c.step_run = 8'd4;
    c.missed_run = 8'd8;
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
        if (model.state == SERVO_STEP) natural_record();
        else natural_freq();
        guard++;
      end
      if (model.state != SERVO_PHASE) error("directed: PHASE not reached again");
      repeat (4) ev_freq(0, i == 0 ? -64'sd2147483648 : 64'sd2147483647);
    end

    // Unlock run counted across exchanges in between
    guard = 0;
    while (model.state != SERVO_PHASE && guard < 60) begin
      if (model.state == SERVO_STEP) natural_record();
      else natural_freq();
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
      if (model.state == SERVO_STEP) natural_record();
      else natural_freq();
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

    // Unlock run counted from STEP into PHASE (FREQ_LOCK kept through both)
    guard = 0;
    while (model.state != SERVO_STEP && guard < 60) begin
      natural_freq();
      guard++;
    end
    plant_error = plant_freq() - 9 * PpmUnits;
    repeat (2) ev_freq(0, 9 * PpmUnits);
    ev_record(1'b0, 1'b0, 1'b0, 64'sd100);
    repeat (2) ev_freq(0, 9 * PpmUnits);
    if (model.state != SERVO_FREQ) error("directed: unlock from STEP into PHASE not reached");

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

  task automatic acquire(int unsigned sync_log2, real start_ppm, int unsigned bound);
    int unsigned    per_interval;
    int unsigned    first_record;
    int unsigned    records;
    int unsigned    coarse;
    int unsigned    steps0;
    int unsigned    updates;
    bit             locked_freq;
    wtt_servo_cfg_t c;

    per_interval = 1 << (sync_log2 - 15);
    c = reset_cfg();
    c.phase_kp.shift = 5'(3 + sync_log2 - 17);
    c.phase_ki.shift = 5'(7 + sync_log2 - 17);
    set_cfg(c);
    noise_offset = 400;
    plant_error  = longint'(-start_ppm * real'(PpmUnits));
    acq_offset   = real'(rand_signed(64'sd100_000_000_000));
    $display("servo: acquisition at S = %0d from %.2f ppm, %0d updates per interval, bound %0d",
             sync_log2, start_ppm, per_interval, bound);

    set_enable(1'b1);
    roles = {ROLE_MASTER, ROLE_SLAVE};
    ev_levels("roles");
    set_freq_valid(0, 1'b1);
    set_link(0, 1'b1);

    first_record = $urandom_range(per_interval - 1, 0);
    records = 0;
    coarse = 0;
    updates = 0;
    locked_freq = 1'b0;
    steps0 = steps_seen;
    while (!model.phase_lock && records <= 330 && n_errors == 0) begin
      longint y;
      y = plant_freq();
      acq_offset = acq_offset - real'(y) * AcqLsbPerUpdate;
      natural_freq();
      updates++;
      if (!locked_freq && model.freq_lock) begin
        locked_freq = 1'b1;
        $display("servo: FREQ_LOCK after %0d updates, word %05h", updates, dac_word);
      end
      if (locked_freq && (model.state == SERVO_FREQ || status.state == SERVO_FREQ)) begin
        error("acquisition: FREQ entered again after FREQ_LOCK");
      end
      if (updates % per_interval == first_record) begin
        bit is_coarse;
        is_coarse = wtt_ref_servo::magnitude(plant_freq()) > AcqCoarseLimit;
        acq_last_offset = longint'(acq_offset) + rand_signed(noise_offset);
        if (locked_freq) begin
          records++;
          if (is_coarse) coarse++;
        end
        ev_record(is_coarse, 1'b0, 1'b0, acq_last_offset);
      end
    end
    $display("servo: S = %0d from %.2f ppm: PHASE_LOCK %0b after %0d records since FREQ_LOCK %s",
             sync_log2, start_ppm, model.phase_lock, records,
             $sformatf("(%0d coarse, %0d steps, bound %0d), word %05h", coarse,
                       steps_seen - steps0, bound, dac_word));
    if (!model.phase_lock || status.phase_lock != 1'b1) begin
      error($sformatf("acquisition: no PHASE_LOCK within %0d records", records));
    end else if (records > bound || records > 300) begin
      error($sformatf("acquisition: PHASE_LOCK after %0d records (bound %0d)", records, bound));
    end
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
    if ($value$plusargs("ACQUIRE=%d", acq_log2)) begin
      if (!$value$plusargs("PPM=%f", acq_ppm)) acq_ppm = 20.0;
      if (!$value$plusargs("PHASE_BOUND=%d", acq_bound)) acq_bound = 300;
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
    random_events(count);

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
    $write("servo: rules taken:");
    for (int i = 0; i < COV_COUNT; i++) begin
      rule = cov_e'(i);
      $write(" %s=%0d", rule.name(), model.cov[i]);
    end
    $write("\n");
    if (missing != 0) error($sformatf("%0d rules never exercised", missing));
    if (n_errors == 0) $display("PASS unit-servo seed %0d", seed);
    else $display("FAIL unit-servo seed %0d: %0d errors", seed, n_errors);
    $finish;
  end

endmodule
