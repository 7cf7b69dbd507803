// =============================================================================
// wtt_tests_loop.svh : closed-loop servo tests on two nodes
// =============================================================================

  // ===========================================================================
  // Servo observation on the slave node
  // ===========================================================================

  localparam longint SysCyclesPerMs = 533_333;
  localparam longint SysIntervalCycles = 16_384;
  // Sync interval of the running test, which steady_state can lengthen
  longint            sys_interval_cycles = SysIntervalCycles;
  // STEP_THRESH reset value, 3 ns
  localparam longint SysStepThresh = 64'd196_608;
  localparam longint SysRailLeftRun = 16;
  localparam longint SysFiber10kmFs = 64'd49_000_000_000;
  localparam real    SysFsPerLsb = 1.0e6 / 65536.0;

  wtt_servo_status_t sys_st;
  assign sys_st = u_s.u_dut.servo_regs_status;

  // Marks, cleared by sys_clear_marks
  longint      sys_link_fs            [NumPorts];
  longint      sys_freq_lock_fs;
  longint      sys_freq_lock_first_fs;
  longint      sys_phase_lock_fs;
  longint      sys_holdover_in_fs;
  longint      sys_holdover_out_fs;
  int unsigned sys_freq_lock_falls;
  int unsigned sys_phase_lock_falls;
  int unsigned sys_holdover_entries;
  int unsigned sys_holdover_exits;
  int unsigned sys_slave_steps;
  int unsigned sys_states_seen;
  int unsigned sys_freq_returns;
  string       sys_state_trail;
  int unsigned sys_dac_loads;
  int unsigned sys_dac_jumps;
  bit          sys_rail_at_freq_lock;
  int          sys_csv;

  // Records that must not move the word in PHASE: large ones, and coarse ones
  // (a run of coarse records, restarted by every valid record)
  bit          sys_watch_hold;
  int unsigned sys_large_recs;
  int unsigned sys_coarse_recs;
  int unsigned sys_hold_moves;
  longint      sys_hold_until;

  // Cycle marks on the slave clock
  longint      sys_last_rec_cyc;
  longint      sys_last_large_cyc;
  longint      sys_step_cyc   [$];
  real         sys_step_amount[$];
  longint      sys_cal_cyc;

  wtt_servo_status_t sys_st_q;
  logic [7:0]        sys_epoch_q;
  logic [19:0]       sys_dac_q;
  wtt_stamp_t        sys_now_q;
  wtt_calib_t        sys_cal_q;

  initial begin
    sys_csv = 0;
    sys_watch_hold = 1'b0;
    sys_st_q = '0;
    sys_epoch_q = '0;
    sys_dac_q = DacNominal;
    sys_now_q = '0;
    sys_cal_q = '0;
    sys_last_rec_cyc = 0;
    sys_last_large_cyc = 0;
    sys_cal_cyc = 0;
    sys_link_fs[0] = 0;
    sys_link_fs[1] = 0;
    sys_clear_marks();
  end

  function automatic void sys_clear_marks();
    sys_freq_lock_fs       = 0;
    sys_freq_lock_first_fs = 0;
    sys_phase_lock_fs      = 0;
    sys_holdover_in_fs     = 0;
    sys_holdover_out_fs    = 0;
    sys_freq_lock_falls    = 0;
    sys_phase_lock_falls   = 0;
    sys_holdover_entries   = 0;
    sys_holdover_exits     = 0;
    sys_slave_steps        = 0;
    sys_states_seen        = 0;
    sys_freq_returns       = 0;
    sys_state_trail        = "";
    sys_dac_loads          = 0;
    sys_dac_jumps          = 0;
    sys_rail_at_freq_lock  = 1'b0;
    sys_large_recs         = 0;
    sys_coarse_recs        = 0;
    sys_hold_moves         = 0;
    sys_hold_until         = 0;
  endfunction

  always @(posedge user_rx_link_up_s[0]) sys_link_fs[0] = longint'($time);
  always @(posedge user_rx_link_up_s[1]) sys_link_fs[1] = longint'($time);

  function automatic longint sys_abs64(longint v);
    return (v < 0) ? -v : v;
  endfunction

  // Record class as the servo sees it
  function automatic bit sys_rec_large(wtt_xrec_t r);
    return !r.coarse && (r.offset_wide || sys_abs64(r.offset) > SysStepThresh);
  endfunction

  // Values are read mid-cycle, where every flop has settled
  always @(negedge clk_s) begin
    wtt_servo_status_t st;
    st = sys_st;
    if (st.freq_lock && !sys_st_q.freq_lock) begin
      sys_freq_lock_fs = longint'($time);
      if (sys_freq_lock_first_fs == 0) begin
        sys_freq_lock_first_fs = longint'($time);
        sys_rail_at_freq_lock  = st.rail_high | st.rail_low;
      end
    end
    if (!st.freq_lock && sys_st_q.freq_lock) sys_freq_lock_falls++;
    if (st.phase_lock && !sys_st_q.phase_lock) sys_phase_lock_fs = longint'($time);
    if (!st.phase_lock && sys_st_q.phase_lock) sys_phase_lock_falls++;
    if (st.state == SERVO_HOLDOVER && sys_st_q.state != SERVO_HOLDOVER) begin
      sys_holdover_entries++;
      sys_holdover_in_fs = longint'($time);
    end
    if (st.state != SERVO_HOLDOVER && sys_st_q.state == SERVO_HOLDOVER) begin
      sys_holdover_exits++;
      sys_holdover_out_fs = longint'($time);
    end
    sys_states_seen |= 1 << int'(st.state);
    if (st.state != sys_st_q.state) begin
      if (sys_state_trail.len() < 200) begin
        sys_state_trail = {sys_state_trail, sys_state_trail.len() == 0 ? "" : " ", st.state.name()};
      end
      if (st.state == SERVO_FREQ && sys_st_q.state != SERVO_IDLE) sys_freq_returns++;
    end
    if (now_s.epoch != sys_epoch_q) begin
      sys_slave_steps++;
      sys_step_cyc.push_back(u_s.cycles);
      sys_step_amount.push_back(real'(to_lsb(now_s.value) - to_lsb(sys_now_q.value)) -
                                real'(PeriodLsb));
      if (sys_step_cyc.size() > 64) begin
        void'(sys_step_cyc.pop_front());
        void'(sys_step_amount.pop_front());
      end
    end
    sys_epoch_q = now_s.epoch;
    sys_now_q = now_s;
    if (u_s.rec_valid) begin
      sys_last_rec_cyc = u_s.cycles;
      if (sys_rec_large(u_s.rec) && u_s.rec.local_epoch == now_s.epoch) begin
        sys_last_large_cyc = u_s.cycles;
      end
    end
    if (u_s.u_dut.regs_all_cfg.calib[0] != sys_cal_q) sys_cal_cyc = u_s.cycles;
    sys_cal_q = u_s.u_dut.regs_all_cfg.calib[0];

    // Word continuity: a load never moves the word by half its range
    if (!u_s.rst_n) sys_dac_q = DacNominal;
    if (u_s.dac_load) begin
      int delta;
      sys_dac_loads++;
      delta = int'(u_s.dac_word) - int'(sys_dac_q);
      if (delta > 262144 || delta < -262144) sys_dac_jumps++;
      sys_dac_q = u_s.dac_word;
      if (u_s.cycles <= sys_hold_until && st.state != SERVO_HOLDOVER) sys_hold_moves++;
    end

    // Records that must leave the word alone
    if (u_s.rec_valid && sys_watch_hold && u_s.rec.local_epoch == now_s.epoch &&
        st.state == SERVO_PHASE) begin
      if (u_s.rec.coarse) begin
        sys_coarse_recs++;
        sys_hold_until = u_s.cycles + 100;
      end else begin
        sys_coarse_recs = 0;
        if (sys_rec_large(u_s.rec)) begin
          sys_large_recs++;
          sys_hold_until = u_s.cycles + 100;
        end
      end
    end
    if (u_s.rec_valid) sys_csv_row("X");
    else if (u_s.dac_load) sys_csv_row("D");
    sys_st_q = st;
  end

  // ===========================================================================
  // Exchange log for the loop model
  // ===========================================================================

  // Columns: kind (X record, D other word load), time_ns, seq, offset (2^-16 ns),
  // true_offset_ps (slave minus master now), freq_error (2^-40), dac_word,
  // servo state, FREQ_LOCK, PHASE_LOCK, coarse
  task automatic sys_csv_open();
    /*verilator no_inline_task*/
    string dir;
    string path;
    if (!$value$plusargs("CSV_DIR=%s", dir)) dir = "build";
    path = $sformatf("%s/%s_%0d.csv", dir, test_name, seed);
    sys_csv = $fopen(path, "w");
    if (sys_csv == 0) begin
      path = $sformatf("%s_%0d.csv", test_name, seed);
      sys_csv = $fopen(path, "w");
    end
    if (sys_csv == 0) begin
      fail("cannot open the exchange log");
      return;
    end
    $display("exchange log %s", path);
    $fdisplay(sys_csv, "kind,time_ns,seq,offset,true_offset_ps,freq_error,dac_word,state,%s",
              "freq_lock,phase_lock,coarse");
  endtask

  function automatic real sys_true_offset_ps();
    return true_offset_lsb(longint'($time) - 64'd20_000_000) / LsbPerPs;
  endfunction

  function automatic void sys_csv_row(string kind);
    if (sys_csv == 0) return;
    $fdisplay(sys_csv, "%s,%.3f,%0d,%0d,%.2f,%0d,%0d,%0d,%0d,%0d,%0d", kind,
              real'($time) / 1.0e6, u_s.rec.seq, u_s.rec.offset, sys_true_offset_ps(),
              sys_st.freq_error, u_s.dac_word, int'(sys_st.state), sys_st.freq_lock,
              sys_st.phase_lock, u_s.rec.coarse);
  endfunction

  // The last line gives the loop model the interval and ratio of the run's end
  task automatic sys_csv_close();
    /*verilator no_inline_task*/
    if (sys_csv != 0) begin
      $fdisplay(sys_csv, "# sync_log2 %0d log2n %0d", $clog2(sys_interval_cycles), Log2N);
      $fclose(sys_csv);
    end
    sys_csv = 0;
  endtask

  // ===========================================================================
  // Bring-up and waits
  // ===========================================================================

  // Phase gains scaled for sync interval 2^s (reset values hold for s = 17)
  task automatic sys_servo_config(int unsigned s);
    /*verilator no_inline_task*/
    u_s.u_apb.wr(RegPhaseKp, {11'h0, 5'(s - 14), 16'd47787});
    u_s.u_apb.wr(RegPhaseKi, {11'h0, 5'(s - 10), 16'd54613});
  endtask

  // Two nodes over a 10 km link with 5 ps jitter; the servo is enabled before
  // the link comes up, so lock times count from the slave port's link-up
  task automatic sys_loop_up(int unsigned port, real slave_ppm, bit servo,
                             longint fiber_fs = SysFiber10kmFs, int unsigned sync_log2 = 14);
    /*verilator no_inline_task*/
    longint fiber_ms;
    longint fiber_sm;
    xport = port;
    check_truth = 1'b0;
    u_m.u_vcxo.jitter_fs = 5000.0;
    u_s.u_vcxo.jitter_fs = 5000.0;
    u_s.u_vcxo.start_ppm = slave_ppm;
    fiber_ms = fiber_fs + rand_range(0, 64'd400_000_000);
    fiber_sm = fiber_ms + rand_range(-64'd40_000_000, 64'd40_000_000);
    $display("port %0d fibers %0d / %0d fs, slave start %.2f ppm, pull range %.1f ppm", port,
             fiber_ms, fiber_sm, slave_ppm, u_s.u_vcxo.pull_limit_ppm);
    setup_links(port, fiber_ms, fiber_sm);
    calib_from_links(port);
    release_resets();
    configure_node(1'b0, port);
    configure_node(1'b1, port);
    if (sync_log2 != 14) begin
      u_m.u_apb.wr(RegSyncCfg, sync_log2);
      u_s.u_apb.wr(RegSyncCfg, sync_log2);
    end
    sys_servo_config(sync_log2);
    sys_interval_cycles = longint'(1) << sync_log2;
    sys_clear_marks();
    if (servo) u_s.u_apb.tt_enable(32'h1);
    wait_link(port, 400_000);
  endtask

  // Restart the whole slave node at a new oscillator error; the receive reset
  // is released last, so the link comes up with the servo already enabled
  task automatic sys_restart_slave(real slave_ppm, int unsigned sync_log2 = 14);
    /*verilator no_inline_task*/
    u_s.rst_n = 1'b0;
    u_s.dmtd_rst_n = 1'b0;
    u_s.presetn = 1'b0;
    u_s.rx_rst_n = '0;
    u_s.u_vcxo.start_ppm = slave_ppm;
    repeat (50) @(posedge clk_s);
    u_s.presetn = 1'b1;
    u_s.rst_n = 1'b1;
    u_s.dmtd_rst_n = 1'b1;
    repeat (40) @(posedge u_s.pclk);
    configure_node(1'b1, xport);
    if (sync_log2 != 14) u_s.u_apb.wr(RegSyncCfg, sync_log2);
    sys_servo_config(sync_log2);
    sys_clear_marks();
    u_s.u_apb.tt_enable(32'h1);
    u_s.rx_rst_n = '1;
    wait_link(xport, 400_000);
  endtask

  // 0 FREQ_LOCK, 1 PHASE_LOCK, 2 HOLDOVER, 3 not HOLDOVER, 4 PHASE_LOCK low,
  // 5 state equal to arg, 6 rail low, 7 no rail, 8 rail high
  function automatic bit sys_cond(int unsigned kind, int unsigned arg);
    case (kind)
      0: return sys_st.freq_lock;
      1: return sys_st.phase_lock;
      2: return sys_st.state == SERVO_HOLDOVER;
      3: return sys_st.state != SERVO_HOLDOVER;
      4: return !sys_st.phase_lock;
      5: return int'(sys_st.state) == int'(arg);
      6: return sys_st.rail_low;
      8: return sys_st.rail_high;
      default: return !sys_st.rail_low && !sys_st.rail_high;
    endcase
  endfunction

  task automatic sys_wait(int unsigned kind, longint limit_cycles, output bit ok,
                          input int unsigned arg = 0);
    /*verilator no_inline_task*/
    longint start;
    start = u_s.cycles;
    ok = 1'b0;
    forever begin
      if (sys_cond(kind, arg)) begin
        ok = 1'b1;
        #1;
        return;
      end
      if (u_s.cycles - start > limit_cycles) return;
      @(negedge clk_s);
    end
  endtask

  function automatic real sys_ms(longint fs);
    return real'(fs) / 1.0e12;
  endfunction

  function automatic real sys_intervals(longint fs);
    return real'(fs) / (real'(sys_interval_cycles) * real'(PeriodFs));
  endfunction

  task automatic sys_status(output logic [31:0] status);
    /*verilator no_inline_task*/
    u_s.u_apb.rd(RegStatus, status);
  endtask

  // Frequency lock within 2 ms of link-up, phase lock within 300 sync
  // intervals after it, with no return to FREQ in between when no_return is set
  task automatic sys_acquire(string label, output bit ok, input bit no_return = 1'b0);
    /*verilator no_inline_task*/
    bit          got;
    logic [31:0] status;
    real         fl_ms;
    real         pl_int;
    int unsigned recs0;
    ok = 1'b0;
    sys_wait(0, 3 * SysCyclesPerMs, got);
    if (!got) begin
      fail($sformatf("%s: no FREQ_LOCK within 3 ms of link-up", label));
      return;
    end
    recs0 = recs_seen;
    fl_ms = sys_ms(sys_freq_lock_first_fs - sys_link_fs[xport]);
    $display("%s: FREQ_LOCK %.3f ms after link-up (limit 2 ms), word %h", label, fl_ms,
             u_s.dac_word);
    if (fl_ms > 2.0) fail($sformatf("%s: FREQ_LOCK %.3f ms after link-up", label, fl_ms));
    sys_status(status);
    if (!status[6] && sys_st.freq_lock) fail($sformatf("%s: STATUS misses FREQ_LOCK", label));
    sys_wait(1, 330 * sys_interval_cycles, got);
    if (!got) begin
      fail($sformatf("%s: no PHASE_LOCK within 330 sync intervals of FREQ_LOCK", label));
      return;
    end
    pl_int = sys_intervals(sys_phase_lock_fs - sys_freq_lock_first_fs);
    $display("%s: PHASE_LOCK %.1f sync intervals (%0d records) after FREQ_LOCK (limit 300)",
             label, pl_int, recs_seen - recs0);
    if (pl_int > 300.0) fail($sformatf("%s: PHASE_LOCK after %.1f intervals", label, pl_int));
    sys_status(status);
    if (!status[7] && sys_st.phase_lock) fail($sformatf("%s: STATUS misses PHASE_LOCK", label));
    $display("%s: states %s, %0d returns to FREQ, %0d steps", label, sys_state_trail,
             sys_freq_returns, sys_slave_steps);
    if (no_return && (sys_freq_returns != 0 || sys_freq_lock_falls != 0)) begin
      fail($sformatf("%s: FREQ entered again %0d times before PHASE_LOCK", label,
                     sys_freq_returns));
    end
    ok = 1'b1;
  endtask

  // Relock after a disturbance: PHASE_LOCK within 300 intervals, then held
  // over two more records when hold is set
  task automatic sys_relock(string label, bit hold = 1'b0);
    /*verilator no_inline_task*/
    bit          got;
    longint      start;
    int unsigned falls;
    start = longint'($time);
    sys_wait(1, 330 * sys_interval_cycles, got);
    if (!got) fail($sformatf("%s: no relock within 330 sync intervals", label));
    else $display("%s: PHASE_LOCK again after %.1f sync intervals", label,
                  sys_intervals(longint'($time) - start));
    if (got && hold) begin
      falls = sys_phase_lock_falls;
      wait_recs(2, 4 * SysIntervalCycles);
      if (sys_phase_lock_falls != falls) fail($sformatf("%s: PHASE_LOCK not held", label));
    end
  endtask

  // Word held while in HOLDOVER and equal to the integrator
  task automatic sys_check_holdover_word(string label, longint span_cycles);
    /*verilator no_inline_task*/
    logic [31:0] word;
    logic [31:0] integ;
    logic [31:0] word2;
    int unsigned loads;
    u_s.u_apb.rd(RegDacWord, word);
    u_s.u_apb.rd(RegIntegrator, integ);
    loads = sys_dac_loads;
    repeat (int'(span_cycles)) @(posedge clk_s);
    u_s.u_apb.rd(RegDacWord, word2);
    if (sys_st.state != SERVO_HOLDOVER) begin
      fail($sformatf("%s: HOLDOVER left before the word was checked", label));
      return;
    end
    if (word[19:0] != integ[31:12]) begin
      fail($sformatf("%s: word %h in HOLDOVER is not the integrator %h", label, word[19:0],
                     integ[31:12]));
    end
    if (word2 != word || sys_dac_loads != loads) begin
      fail($sformatf("%s: word moved in HOLDOVER (%h to %h, %0d loads)", label, word[19:0],
                     word2[19:0], sys_dac_loads - loads));
    end
  endtask

  task automatic sys_link_slip(int unsigned id, output int b, output int par);
    /*verilator no_inline_task*/
    case (id)
      0: begin
        b = int'(g_link[0].u_ms.bitslip);
        par = int'(g_link[0].u_ms.parity);
      end
      1: begin
        b = int'(g_link[0].u_sm.bitslip);
        par = int'(g_link[0].u_sm.parity);
      end
      2: begin
        b = int'(g_link[1].u_ms.bitslip);
        par = int'(g_link[1].u_ms.parity);
      end
      default: begin
        b = int'(g_link[1].u_sm.bitslip);
        par = int'(g_link[1].u_sm.parity);
      end
    endcase
  endtask

  function automatic void sys_check_word_range(string label);
    if (sys_dac_jumps != 0) fail($sformatf("%s: %0d word loads jumped by half the range", label,
                                           sys_dac_jumps));
  endfunction

  // ===========================================================================
  // lock_10km: lock from +20 ppm and from -20 ppm over 10 km (DR-2, DR-3)
  // ===========================================================================

  task automatic test_lock_10km();
    /*verilator no_inline_task*/
    bit  ok;
    real ppm[2];
    int  runs;
    ppm[0] = 20.0;
    ppm[1] = -20.0;
    runs = 2;
    if ($value$plusargs("LOCK_PPM=%f", ppm[0])) runs = 1;
    watchdog_cycles = 20 * SysCyclesPerMs * runs;
    sys_csv_open();
    sys_loop_up(0, ppm[0], 1'b1);
    for (int i = 0; i < runs; i++) begin
      string label;
      label = $sformatf("start %.1f ppm", ppm[i]);
      if (i > 0) sys_restart_slave(ppm[i]);
      sys_acquire(label, ok, 1'b1);
      if (!ok) break;

      // Records of the locked loop pass the true-time checks
      check_truth = 1'b1;
      wait_truth(4, 8 * SysIntervalCycles);
      check_truth = 1'b0;
      $display("%s: true offset %.1f ps, word %h", label, sys_true_offset_ps(), u_s.dac_word);
      sys_check_word_range(label);
    end
    sys_csv_close();
  endtask

  // ===========================================================================
  // lock_full_ratio: whole acquisition at the full DDMTD ratio (DR-2)
  // ===========================================================================

  // +FULL_SYNC_LOG2 sets the sync interval (default 14). A third start near
  // 0 ppm runs only at 14, because one start at 2^17 is over 4 M cycles.
  // +FULL_PPM runs a single start from the given error, and +FULL_STARTS
  // runs only the first starts of the list.
  task automatic test_lock_full_ratio();
    /*verilator no_inline_task*/
    localparam int unsigned MaxStarts = 3;
    localparam int unsigned HeldRecords = 4;
    real         ppm[MaxStarts];
    int unsigned s;
    int unsigned starts;
    int unsigned first_starts;
    if (!$value$plusargs("FULL_SYNC_LOG2=%d", s)) s = 14;
    starts = (s == 14) ? MaxStarts : 2;
    ppm[0] = 20.0;
    ppm[1] = -20.0;
    ppm[2] = real'(rand_range(-500, 500)) / 1000.0;
    if ($value$plusargs("FULL_PPM=%f", ppm[0])) starts = 1;
    if ($value$plusargs("FULL_STARTS=%d", first_starts) && first_starts >= 1 &&
        first_starts < starts) begin
      starts = first_starts;
    end
    watchdog_cycles = longint'(starts) * (4 * SysCyclesPerMs + (340 + longint'(HeldRecords) + 2) *
                                          (longint'(1) << s));
    if (Log2N != 14) begin
      fail($sformatf("lock_full_ratio needs the Log2N 14 build, this one is %0d", Log2N));
      return;
    end
    if (s < 14 || s > 23) begin
      fail($sformatf("FULL_SYNC_LOG2 %0d is outside 14 to 23", s));
      return;
    end
    sys_csv_open();
    sys_loop_up(0, ppm[0], 1'b1, SysFiber10kmFs, s);
    bnd_arm();
    for (int i = 0; i < int'(starts); i++) begin
      string       label;
      bit          got;
      real         fl_ms;
      real         pl_int;
      int unsigned recs0;
      int unsigned records;
      int unsigned falls;
      longint      sets;
      label = $sformatf("S = %0d, start %.3f ppm", s, ppm[i]);
      if (i > 0) sys_restart_slave(ppm[i], s);

      // FREQ_LOCK from link-up
      sys_wait(0, 3 * SysCyclesPerMs, got);
      if (!got) begin
        fail($sformatf("%s: no FREQ_LOCK within 3 ms at the full ratio", label));
        break;
      end
      recs0 = recs_seen;
      fl_ms = sys_ms(sys_freq_lock_first_fs - sys_link_fs[xport]);
      $display("%s: FREQ_LOCK %.3f ms after link-up at N = 16384 (limit 2 ms), word %h", label,
               fl_ms, u_s.dac_word);
      if (fl_ms > 2.0) fail($sformatf("%s: FREQ_LOCK %.3f ms after link-up", label, fl_ms));

      // Step, PHASE and PHASE_LOCK, with the state watched every cycle
      sys_wait(1, 330 * sys_interval_cycles, got);
      records = recs_seen - recs0;
      $display("%s: states %s, %0d returns to FREQ, %0d steps, %0d records since FREQ_LOCK",
               label, sys_state_trail, sys_freq_returns, sys_slave_steps, records);
      if (!got) begin
        fail($sformatf("%s: no PHASE_LOCK within 330 sync intervals of FREQ_LOCK", label));
        break;
      end
      pl_int = sys_intervals(sys_phase_lock_fs - sys_freq_lock_first_fs);
      $display("%s: PHASE_LOCK after %0d records, %.1f sync intervals after FREQ_LOCK %s", label,
               records, pl_int, "(limit 300 exchanges)");
      if (records > 300) fail($sformatf("%s: PHASE_LOCK after %0d records", label, records));
      if (sys_freq_returns != 0 || sys_freq_lock_falls != 0) begin
        fail($sformatf("%s: FREQ entered again %0d times, FREQ_LOCK fell %0d times", label,
                       sys_freq_returns, sys_freq_lock_falls));
      end
      if (sys_holdover_entries != 0) fail($sformatf("%s: HOLDOVER entered", label));
      if (sys_slave_steps > 1) fail($sformatf("%s: %0d steps", label, sys_slave_steps));
      if (sys_state_trail != "SERVO_FREQ SERVO_STEP SERVO_PHASE") begin
        fail($sformatf("%s: state sequence %s", label, sys_state_trail));
      end

      // Lock held over a few more records, bound flag clear
      falls = sys_phase_lock_falls;
      sets = bnd_set_count();
      wait_recs(HeldRecords, (longint'(HeldRecords) + 2) * sys_interval_cycles);
      if (sys_phase_lock_falls != falls || sys_st.state != SERVO_PHASE || sys_freq_returns != 0) begin
        fail($sformatf("%s: lock not held over %0d records (state %s)", label, HeldRecords,
                       sys_st.state.name()));
      end
      if (bnd_set_count() != sets) fail($sformatf("%s: at_bound set in steady state", label));
      bnd_check_steady(label);
      sys_check_word_range("full ratio");
    end
    bnd_report("full ratio");
    sys_csv_close();
  endtask

  // ===========================================================================
  // lock_long_interval: lock at the longest sync interval (DR-3)
  // ===========================================================================

  // Frequency lock is checked at S = 24, where the master's first SYNC is
  // 2^24 cycles away, so the frequency loop cannot lean on an exchange. Phase
  // lock needs 16 records or more, over 2.7 x 10^8 cycles at S = 24 and hours
  // of simulation, so it is checked at the interval of +LOCK_SYNC_LOG2
  // (default 15), the longest that keeps the run within a few minutes.
  task automatic test_lock_long_interval();
    /*verilator no_inline_task*/
    localparam int unsigned LongestLog2 = 24;
    localparam int unsigned HeldRecords = 8;
    localparam real PhaseUnlockPs = 250.0;
    int unsigned s;
    real         ppm;
    bit          got;
    real         fl_ms;
    real         pl_int;
    real         worst;
    longint      start_fs;
    int unsigned recs0;
    int unsigned falls_f;
    int unsigned falls_p;
    int unsigned steps;
    int unsigned entries;
    logic [31:0] status;
    if (!$value$plusargs("LOCK_SYNC_LOG2=%d", s)) s = 15;
    if (!$value$plusargs("LOCK_PPM=%f", ppm)) ppm = 20.0;
    if (s < 14 || s > LongestLog2) begin
      fail($sformatf("LOCK_SYNC_LOG2 %0d is outside 14 to 24", s));
      return;
    end
    watchdog_cycles = 4 * SysCyclesPerMs + (330 + 4 * HeldRecords) * (longint'(1) << s);
    sys_csv_open();

    // Frequency lock with no exchange in sight
    sys_loop_up(0, ppm, 1'b1, SysFiber10kmFs, LongestLog2);
    sys_wait(0, 3 * SysCyclesPerMs, got);
    if (!got) begin
      fail($sformatf("S = %0d: no FREQ_LOCK within 3 ms of link-up", LongestLog2));
      return;
    end
    fl_ms = sys_ms(sys_freq_lock_first_fs - sys_link_fs[0]);
    $display("S = %0d, start %.1f ppm: FREQ_LOCK %.3f ms after link-up (limit 2 ms), %s %0d",
             LongestLog2, ppm, fl_ms, "SYNCs sent", lk_stat(0, 7));
    if (fl_ms > 2.0) begin
      fail($sformatf("S = %0d: FREQ_LOCK %.3f ms after link-up", LongestLog2, fl_ms));
    end
    if (recs_seen != 0 || lk_stat(0, 7) != 0) begin
      fail($sformatf("S = %0d: %0d SYNCs and %0d records before FREQ_LOCK", LongestLog2, lk_stat(
           0, 7), recs_seen));
    end

    // FREQ_LOCK held in STEP while the first exchange is still due
    falls_f = sys_freq_lock_falls;
    repeat (int'(SysCyclesPerMs / 2)) @(posedge clk_s);
    sys_status(status);
    $display("S = %0d: STATUS %h half a millisecond after FREQ_LOCK", LongestLog2, status);
    if (sys_freq_lock_falls != falls_f || !status[6]) begin
      fail("FREQ_LOCK not held before the first exchange");
    end
    if (status[14:12] != 3'(SERVO_STEP)) begin
      fail($sformatf("servo state %0d before the first exchange, expected STEP", status[14:12]));
    end

    // Phase lock at the longest interval that fits
    start_fs = longint'($time);
    recs0 = recs_seen;
    sys_servo_config(s);
    u_m.u_apb.wr(RegSyncCfg, s);
    u_s.u_apb.wr(RegSyncCfg, s);
    sys_interval_cycles = longint'(1) << s;
    sys_wait(1, 330 * sys_interval_cycles, got);
    if (!got) begin
      fail($sformatf("S = %0d: no PHASE_LOCK within 330 sync intervals", s));
      return;
    end
    pl_int = sys_intervals(sys_phase_lock_fs - start_fs);
    $display("S = %0d: PHASE_LOCK %.1f sync intervals (%0d records, %0d steps) %s", s, pl_int,
             recs_seen - recs0, sys_slave_steps, "after the interval was set (limit 300)");
    if (pl_int > 300.0) fail($sformatf("S = %0d: PHASE_LOCK after %.1f intervals", s, pl_int));

    // Lock held, records within the true-time tolerances
    falls_f = sys_freq_lock_falls;
    falls_p = sys_phase_lock_falls;
    steps = sys_slave_steps;
    entries = sys_holdover_entries;
    worst = 0.0;
    check_truth = 1'b1;
    for (int unsigned i = 0; i < HeldRecords; i++) begin
      wait_truth(1, 4 * sys_interval_cycles);
      if (absr(sys_true_offset_ps()) > worst) worst = absr(sys_true_offset_ps());
      if (errors != 0) break;
    end
    check_truth = 1'b0;
    sys_status(status);
    $display("S = %0d: %0d records after PHASE_LOCK, worst true offset %.1f ps, STATUS %h", s,
             HeldRecords, worst, status);
    if (sys_freq_lock_falls != falls_f || sys_phase_lock_falls != falls_p) fail("lock flags fell");
    if (sys_slave_steps != steps) fail("the slave stepped while locked");
    if (sys_holdover_entries != entries) fail("HOLDOVER entered while locked");
    if (status[7:6] != 2'b11 || status[14:12] != 3'(SERVO_PHASE)) begin
      fail($sformatf("STATUS %h after the locked records", status));
    end
    if (worst > PhaseUnlockPs) fail($sformatf("true offset %.1f ps while locked", worst));
    sys_check_word_range("long interval");
    sys_csv_close();
  endtask

  // ===========================================================================
  // steady_state: true offset over 2,000 exchanges after phase lock
  // ===========================================================================

  // Settling, then the true offset of count records at interval 2^s
  task automatic sys_steady_measure(int unsigned count, int unsigned s);
    /*verilator no_inline_task*/
    real         sum;
    real         sum2;
    real         worst;
    real         mean;
    real         sd;
    real         rms;
    int unsigned falls;
    int unsigned steps;

    // Let the integrator settle before measuring
    wait_recs(32, 40 * (longint'(1) << s));
    $display("steady state: measuring %0d exchanges at interval 2^%0d", count, s);
    $fflush();
    void'($system("date +'steady_state measurement start %s.%N s'"));
    sum = 0.0;
    sum2 = 0.0;
    worst = 0.0;
    falls = sys_phase_lock_falls;
    steps = sys_slave_steps;
    for (int unsigned i = 0; i < count; i++) begin
      real x;
      wait_recs(1, 4 * (longint'(1) << s));
      x = sys_true_offset_ps();
      sum += x;
      sum2 += x * x;
      if (absr(x) > worst) worst = absr(x);
      if (errors != 0) break;
    end
    $fflush();
    void'($system("date +'steady_state measurement end %s.%N s'"));
    mean = sum / real'(count);
    rms = $sqrt(sum2 / real'(count));
    sd = $sqrt((sum2 / real'(count)) - mean * mean);
    $display("steady state over %0d exchanges: mean %.2f ps, RMS about the mean %.2f ps, %s %.2f ps, worst %.2f ps",
             count, mean, sd, "RMS about zero", rms, worst);
    if (absr(mean) > 50.0) fail($sformatf("steady-state mean offset %.2f ps (limit 50)", mean));
    if (sd > 15.0) fail($sformatf("steady-state RMS offset %.2f ps (limit 15)", sd));
    if (sys_phase_lock_falls != falls) fail("PHASE_LOCK fell during the measurement");
    if (sys_slave_steps != steps) fail("the slave stepped during the measurement");
    sys_check_word_range("steady state");
  endtask

  task automatic test_steady_state();
    /*verilator no_inline_task*/
    int unsigned count;
    int unsigned s;
    bit          ok;
    if (!$value$plusargs("SS_EXCHANGES=%d", count)) count = 2000;
    if (!$value$plusargs("SS_SYNC_LOG2=%d", s)) s = 14;
    watchdog_cycles = 25 * SysCyclesPerMs + (longint'(count) + 350) * (longint'(1) << s) * 11 / 10;
    sys_csv_open();
    sys_loop_up(0, 3.0, 1'b1);
    if (s != 14) begin
      u_m.u_apb.wr(RegSyncCfg, s);
      u_s.u_apb.wr(RegSyncCfg, s);
      sys_servo_config(s);
      sys_interval_cycles = longint'(1) << s;
    end
    sys_acquire("steady state", ok, 1'b1);
    if (!ok) return;
    sys_steady_measure(count, s);
    sys_csv_close();
  endtask

  // ===========================================================================
  // holdover_relink: link drop, missed exchanges and role change (DR-5)
  // ===========================================================================

  // HOLDOVER by link drop, missed exchanges and role change, each relocked
  task automatic sys_holdover_disturbances();
    /*verilator no_inline_task*/
    bit          got;
    logic [31:0] status;
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    logic [15:0] cut_seq;
    int unsigned exits;
    wait_recs(2, 4 * SysIntervalCycles);

    // Link dropped mid-exchange
    read_counts(1'b1, 0, c0);
    wait_marker(0, 6, 3 * SysIntervalCycles);
    cut_seq = 16'(lk_stat(0, 9) % 65536);
    fork
      lk_realign(0, 30_000);
      begin
        sys_wait(2, 2_000, got);
        if (!got) fail("link drop: no HOLDOVER within 2,000 cycles");
        else begin
          if (sys_st.freq_lock || sys_st.phase_lock) fail("link drop: lock flags stay in HOLDOVER");
          sys_status(status);
          if (!status[8] || status[0]) fail($sformatf("link drop: STATUS %h", status));
          sys_check_holdover_word("link drop", 10_000);
        end
      end
    join
    wait_link(0, 200_000);
    sys_wait(3, 4 * SysIntervalCycles, got);
    if (!got) fail("link drop: HOLDOVER not left after relink");
    read_counts(1'b1, 0, c1);
    check_count_delta("link_down", c0[CountLinkDown], c1[CountLinkDown], 1);
    check_count_delta("freed", c0[CountFreed], c1[CountFreed], 1);
    if (seq_published(cut_seq)) fail("link drop: the cut exchange was published");
    sys_relock("link drop", 1'b1);

    // Missed exchanges with the link up: master role disabled
    begin
      logic   err;
      longint t_write;
      t_write = longint'($time);
      u_m.u_apb.tt_set_roles(ROLE_DISABLED, ROLE_DISABLED, err);
      sys_wait(2, 14 * SysIntervalCycles, got);
      if (!got) fail("master disabled: no HOLDOVER after 14 intervals");
      else begin
        $display("master disabled: HOLDOVER %.1f intervals after the role write",
                 sys_intervals(sys_holdover_in_fs - t_write));
        sys_status(status);
        if (!status[0]) fail("master disabled: the link went down");
        sys_check_holdover_word("master disabled", 5_000);

        // Left only by a valid exchange, although link and frequency are fine
        exits = sys_holdover_exits;
        repeat (int'(6 * SysIntervalCycles)) @(posedge clk_s);
        sys_status(status);
        if (sys_holdover_exits != exits) fail("missed-exchange HOLDOVER left with no exchange");
        if (!status[0] || !status[4]) $display("note: link or frequency not valid (%h)", status);
      end
      u_m.u_apb.tt_set_roles(ROLE_MASTER, ROLE_DISABLED, err);
      sys_wait(3, 8 * SysIntervalCycles, got);
      if (!got) fail("master enabled again: HOLDOVER not left");
      sys_relock("master role restored", 1'b1);
    end

    // Missed exchanges with the link up: master clk domain reset
    u_m.rst_n = 1'b0;
    sys_wait(2, 14 * SysIntervalCycles, got);
    if (!got) fail("master reset: no HOLDOVER after 14 intervals");
    else begin
      sys_status(status);
      if (!status[0]) fail("master reset: the link went down");
      sys_check_holdover_word("master reset", 5_000);
    end
    u_m.rst_n = 1'b1;
    repeat (20) @(posedge u_m.pclk);
    configure_node(1'b0, 0);
    begin
      int unsigned steps;
      steps = sys_slave_steps;
      sys_wait(3, 20 * SysIntervalCycles, got);
      if (!got) fail("master reset: HOLDOVER not left after the master restarted");
      sys_relock("master reset", 1'b1);
      if (sys_slave_steps == steps) fail("master reset: the slave never stepped to the new time");
    end

    // Role change on the slave node
    begin
      logic err;
      int unsigned entries;
      entries = sys_holdover_entries;
      u_s.u_apb.tt_set_roles(ROLE_DISABLED, ROLE_DISABLED, err);
      sys_wait(2, 2_000, got);
      if (!got) fail("role change: no HOLDOVER");
      else sys_check_holdover_word("role change", 10_000);
      u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_DISABLED, err);
      sys_wait(3, 4 * SysIntervalCycles, got);
      if (!got) fail("role restored: HOLDOVER not left");
      sys_relock("role restored", 1'b1);
    end
    sys_check_word_range("holdover");
  endtask

  task automatic test_holdover_relink();
    /*verilator no_inline_task*/
    bit ok;
    watchdog_cycles = 60 * SysCyclesPerMs;
    sys_csv_open();
    sys_loop_up(0, 4.0, 1'b1);
    sys_acquire("initial lock", ok);
    if (!ok) return;
    sys_holdover_disturbances();
    sys_csv_close();
  endtask

  // ===========================================================================
  // master_step_relock: the master steps under a locked slave (DR-6)
  // ===========================================================================

  // Master one second ahead: step after step_run large records, then relock
  task automatic sys_master_step_disturbance();
    /*verilator no_inline_task*/
    int unsigned falls_f;
    int unsigned falls_p;
    int unsigned steps;
    logic [31:0] runs;
    longint      step_sec;
    if (!$value$plusargs("STEP_SEC=%d", step_sec)) step_sec = 1;
    u_s.u_apb.rd(RegRuns, runs);
    falls_f = sys_freq_lock_falls;
    falls_p = sys_phase_lock_falls;
    steps = sys_slave_steps;
    sys_large_recs = 0;
    sys_hold_moves = 0;
    sys_watch_hold = 1'b1;
    u_m.u_apb.tt_step(step_sec, 0, 1'b0);
    while (sys_slave_steps == steps && u_s.cycles < watchdog_cycles) @(posedge clk_s);
    $display("slave stepped after %0d large records (step_run %0d)", sys_large_recs, runs[31:24]);
    if (sys_large_recs != int'(runs[31:24])) begin
      fail($sformatf("slave stepped after %0d large records, step_run is %0d", sys_large_recs,
                     runs[31:24]));
    end
    if (sys_hold_moves != 0) fail($sformatf("%0d word loads after large records", sys_hold_moves));
    repeat (200) @(posedge clk_s);
    sys_watch_hold = 1'b0;
    if (sys_phase_lock_falls == falls_p) fail("PHASE_LOCK did not fall at the slave step");
    sys_relock("after the master step");
    if (sys_freq_lock_falls != falls_f) fail("FREQ_LOCK fell across the master step");
    $display("true offset after relock %.1f ps", sys_true_offset_ps());
    if (absr(sys_true_offset_ps()) > 1000.0) fail("slave time not within 1 ns after relock");
    sys_check_word_range("master step");
  endtask

  task automatic test_master_step_relock();
    /*verilator no_inline_task*/
    bit ok;
    watchdog_cycles = 30 * SysCyclesPerMs;
    sys_csv_open();
    sys_loop_up(0, -6.0, 1'b1);
    sys_acquire("initial lock", ok);
    if (!ok) return;
    sys_master_step_disturbance();
    sys_csv_close();
  endtask

  // ===========================================================================
  // dac_saturation: pull range narrowed to the start error (DR-10)
  // ===========================================================================

  // A start above the pull range drives the word to the lower rail, one below
  // it (high set) to the upper rail
  task automatic test_dac_saturation(bit high = 1'b0);
    /*verilator no_inline_task*/
    bit          got;
    logic [31:0] status;
    logic [31:0] integ;
    logic [31:0] word;
    real         sign;
    string       rail;
    logic [19:0] rail_word;
    logic [ 1:0] rail_bits;
    longint      inside_cyc;
    longint      inside_fs;
    longint      left_cyc;
    longint      left_fs;
    logic [19:0] left_word;
    real         left_offset_ps;
    sign = high ? -1.0 : 1.0;
    rail = high ? "upper" : "lower";
    rail_word = high ? 20'hFFFFF : 20'h0;
    rail_bits = high ? 2'b01 : 2'b10;
    watchdog_cycles = 40 * SysCyclesPerMs;
    u_s.u_vcxo.pull_limit_ppm = 20.0;
    sys_csv_open();

    // Beyond the pull range: the word rides the rail, no lock
    sys_loop_up(0, 22.0 * sign, 1'b1);
    sys_wait(high ? 8 : 6, 4 * SysCyclesPerMs, got);
    if (!got) begin
      fail($sformatf("start beyond the pull range: word never reached the %s rail", rail));
      return;
    end
    $display("%s rail reached %.3f ms after link-up", rail, sys_ms(longint'($time) -
                                                                  sys_link_fs[0]));
    repeat (int'(SysCyclesPerMs)) @(posedge clk_s);
    sys_status(status);
    u_s.u_apb.rd(RegIntegrator, integ);
    u_s.u_apb.rd(RegDacWord, word);
    $display("at the rail: STATUS %h, word %h, integrator %h", status, word, integ);
    if (status[10:9] != rail_bits) begin
      fail($sformatf("rail status wrong at the %s rail: %h", rail, status));
    end
    if (word[19:0] != rail_word) fail($sformatf("word %h at the %s rail", word[19:0], rail));
    if (integ[31:12] != rail_word) begin
      fail($sformatf("integrator %h not held at the %s rail", integ, rail));
    end
    if (sys_freq_lock_first_fs != 0) fail("FREQ_LOCK with the frequency error outside the range");

    // Error just inside: lock judged from the measured error, on the rail
    u_s.u_vcxo.start_ppm = 20.4 * sign;
    sys_wait(0, 3 * SysCyclesPerMs, got);
    if (!got) fail("residual 0.4 ppm on the rail: no FREQ_LOCK");
    else if (!sys_rail_at_freq_lock) fail("word off the rail at FREQ_LOCK, so no lock on the rail");
    else $display("FREQ_LOCK with the word on the rail");
    u_s.u_apb.rd(RegIntegrator, integ);
    if (high ? (integ[31:12] < 20'hFFFFE) : (integ[31:12] > 20'h1)) begin
      fail($sformatf("integrator %h left the %s rail", integ, rail));
    end

    // Back inside the pull range: word leaves the rail once the offset gathered
    // on the rail is worked off (2,000 LSB per interval at 1 ppm), lock returns
    u_s.u_vcxo.start_ppm = 19.0 * sign;
    inside_cyc = u_s.cycles;
    inside_fs = longint'($time);
    sys_wait(5, 300 * SysIntervalCycles, got, int'(SERVO_PHASE));
    if (!got) begin
      fail("error back inside the range: no PHASE");
      return;
    end

    // Count the rail as left only after 16 intervals off it, because a
    // frequency update in STEP can lift the word off the rail for one update.
    // The relock window still starts at the first cycle off the rail.
    left_cyc = 0;
    forever begin
      if (sys_cond(7, 0)) begin
        if (left_cyc == 0) begin
          left_cyc = u_s.cycles;
          left_fs = longint'($time);
          left_word = u_s.dac_word;
          left_offset_ps = sys_true_offset_ps();
        end else if (u_s.cycles - left_cyc >= SysRailLeftRun * SysIntervalCycles) begin
          break;
        end
      end else begin
        if (left_cyc != 0) begin
          $display("word back on the rail after %.1f sync intervals off it", sys_intervals(
              longint'($time) - left_fs));
        end
        left_cyc = 0;
      end
      if (left_cyc == 0 && u_s.cycles - inside_cyc > 300 * SysIntervalCycles) break;
      @(negedge clk_s);
    end
    if (left_cyc == 0) begin
      fail("error back inside the range: word stays on the rail");
      return;
    end
    $display("rail left %.1f sync intervals after the error returned, word %h, offset %.1f ps",
             sys_intervals(left_fs - inside_fs), left_word, left_offset_ps);
    sys_wait(1, 330 * sys_interval_cycles - (u_s.cycles - left_cyc), got);
    if (!got) fail("error back inside the range: no PHASE_LOCK within 330 intervals");
    else $display("PHASE_LOCK %.1f sync intervals after the rail was left", sys_intervals(
        longint'($time) - left_fs));
    sys_status(status);
    if (status[10:9] != 2'b00) fail($sformatf("rail status still set: %h", status));
    sys_check_word_range("saturation");
    sys_csv_close();
  endtask

  // ===========================================================================
  // coarse_holdover: DDMTD reset alone on a locked slave
  // ===========================================================================

  // Coarse records from a DDMTD reset alone, HOLDOVER after MISSED_RUN of them
  task automatic sys_coarse_disturbance();
    /*verilator no_inline_task*/
    bit          got;
    logic [31:0] missed;
    real         worst;
    u_s.u_apb.rd(RegMissedRun, missed);
    sys_coarse_recs = 0;
    sys_hold_moves = 0;
    sys_watch_hold = 1'b1;
    u_s.dmtd_rst_n = 1'b0;
    worst = 0.0;
    for (int i = 0; i < 16 && sys_st.state != SERVO_HOLDOVER; i++) begin
      wait_recs(1, 3 * SysIntervalCycles);
      if (absr(sys_true_offset_ps()) > worst) worst = absr(sys_true_offset_ps());
    end
    sys_wait(2, 2 * SysIntervalCycles, got);
    sys_watch_hold = 1'b0;
    if (!got) fail("coarse records: no HOLDOVER");
    $display("HOLDOVER after %0d coarse records in PHASE (MISSED_RUN %0d)", sys_coarse_recs,
             missed[7:0]);
    if (sys_coarse_recs != 32'(missed[7:0])) fail("HOLDOVER not after MISSED_RUN coarse records");
    if (sys_hold_moves != 0) fail($sformatf("%0d word loads after coarse records", sys_hold_moves));
    for (int i = 0; i < 4; i++) begin
      wait_recs(1, 3 * SysIntervalCycles);
      if (absr(sys_true_offset_ps()) > worst) worst = absr(sys_true_offset_ps());
    end
    if (sys_st.state != SERVO_HOLDOVER) fail("coarse records ended the HOLDOVER");
    $display("worst true offset during coarse records and HOLDOVER %.1f ps", worst);
    if (worst > 250.0) fail($sformatf("offset reached %.1f ps (PHASE_UNLOCK 250 ps)", worst));
    u_s.dmtd_rst_n = 1'b1;
    sys_wait(3, 40 * SysIntervalCycles, got);
    if (!got) fail("DDMTD back: HOLDOVER not left");
    sys_relock("DDMTD back");
    sys_check_word_range("coarse");
  endtask

  task automatic test_coarse_holdover();
    /*verilator no_inline_task*/
    bit ok;
    watchdog_cycles = 30 * SysCyclesPerMs;
    sys_csv_open();
    sys_loop_up(0, 5.0, 1'b1);
    sys_acquire("initial lock", ok);
    if (!ok) return;
    sys_coarse_disturbance();
    sys_csv_close();
  endtask

  // ===========================================================================
  // freq_lock_kept: FREQ_LOCK across the first step and a brief link drop
  // ===========================================================================

  // Master one second ahead, so the first valid record steps the slave
  task automatic sys_first_lock_stepped(output bit ok);
    /*verilator no_inline_task*/
    bit          got;
    int unsigned steps;
    ok = 1'b0;
    u_m.u_apb.tt_step(1, 0, 1'b0);
    sys_wait(0, 3 * SysCyclesPerMs, got);
    if (!got) begin
      fail("no FREQ_LOCK");
      return;
    end
    steps = sys_slave_steps;
    sys_wait(5, 30 * SysIntervalCycles, got, int'(SERVO_PHASE));
    if (!got) fail("PHASE not entered after FREQ_LOCK");
    if (sys_slave_steps == steps) fail("the first valid record did not step the slave");
    if (sys_freq_lock_falls != 0) fail("FREQ_LOCK fell across the first step");
    sys_relock("first lock");
    ok = 1'b1;
  endtask

  // Brief drop, same bitslip, frequency stays below the threshold
  task automatic sys_brief_drop();
    /*verilator no_inline_task*/
    bit got;
    int b;
    int par;
    sys_link_slip(0, b, par);
    sys_states_seen = 0;
    fork
      lk_realign(0, 100, b, par);
      begin
        sys_wait(2, 2_000, got);
        if (!got) fail("brief drop: no HOLDOVER");
      end
    join
    sys_wait(3, 4 * SysIntervalCycles, got);
    if (!got) fail("brief drop: HOLDOVER not left");
    else begin
      repeat (100) @(negedge clk_s);
      if (!sys_st.freq_lock) fail("brief drop: FREQ_LOCK not set on leaving HOLDOVER");
      if ((sys_states_seen & (1 << int'(SERVO_FREQ))) != 0) fail("brief drop: FREQ entered again");
      $display("brief drop: HOLDOVER for %.2f us, FREQ_LOCK back at once",
               real'(sys_holdover_out_fs - sys_holdover_in_fs) / 1.0e9);
    end
    sys_relock("after the brief drop");
    if (sys_freq_lock_falls != 1) fail($sformatf("FREQ_LOCK fell %0d times", sys_freq_lock_falls));
  endtask

  task automatic test_freq_lock_kept();
    /*verilator no_inline_task*/
    bit ok;
    watchdog_cycles = 30 * SysCyclesPerMs;
    sys_csv_open();
    sys_loop_up(0, -8.0, 1'b1);
    sys_first_lock_stepped(ok);
    if (!ok) return;
    sys_brief_drop();
    sys_csv_close();
  endtask

  // ===========================================================================
  // servo_one_lock: the disturbances of the closed-loop tests on one lock
  // ===========================================================================

  // The bring-up of freq_lock_kept locks within a few tens of intervals, so
  // it is shared by the brief drop, a steady-state measurement of
  // +SS_EXCHANGES records (default 50), the coarse records, the master step
  // and the four HOLDOVER causes, each with the checks of its own test.
  task automatic test_servo_one_lock();
    /*verilator no_inline_task*/
    bit          ok;
    int unsigned count;
    if (!$value$plusargs("SS_EXCHANGES=%d", count)) count = 50;
    watchdog_cycles = 60 * SysCyclesPerMs + (longint'(count) + 350) * SysIntervalCycles * 11 / 10;
    sys_csv_open();
    sys_loop_up(0, -8.0, 1'b1);
    sys_first_lock_stepped(ok);
    if (!ok) return;
    sys_brief_drop();
    sys_steady_measure(count, 14);
    sys_coarse_disturbance();
    sys_master_step_disturbance();
    sys_holdover_disturbances();
    sys_csv_close();
  endtask

  // ===========================================================================
  // marker_bit_error: DELAY_REQ number changed, code error on the next K28.5
  // ===========================================================================

  bit                        sys_mbe_arm;
  bit                        sys_mbe_done;
  bit                        sys_mbe_check_valid;
  logic [15:0]               sys_mbe_seq;
  logic [15:0]               sys_mbe_seq_new;
  logic [NumPorts-1:0][15:0] sys_mbe_data;
  logic [NumPorts-1:0][1:0]  sys_mbe_err;

  initial begin
    sys_mbe_arm = 1'b0;
    sys_mbe_done = 1'b0;
    sys_mbe_check_valid = 1'b0;
  end

  // Master receive of port 0: find a DELAY_REQ, flip bit 7 of its number
  // (byte 1) with no code error there, and flag the code error only on the
  // next word's K28.5. The check character (byte 2) is left as sent, or with
  // sys_mbe_check_valid set is changed to match the new number, so that only
  // the rule on the next word can refuse the marker.
  initial begin
    forever begin
      @(posedge rx_clk_m[0]);
      if (!sys_mbe_arm) continue;
      if (pcs_rx_k_m[0] == 2'b01 && pcs_rx_data_m[0] == {TypeDelayReq, CharK28p5}) begin
        // Lane 0: bytes 1 and 2 in the next cycle, next K28.5 in the one after
        @(negedge rx_clk_m[0]);
        #1;
        sys_mbe_seq = {8'h00, pcs_rx_data_m[0][7:0]};
        sys_mbe_seq_new = sys_mbe_seq ^ 16'h0080;
        sys_mbe_data = pcs_rx_data_m;
        sys_mbe_data[0] = sys_mbe_data[0] ^ (sys_mbe_check_valid ? 16'h8080 : 16'h0080);
        force pcs_rx_data_m = sys_mbe_data;
        @(negedge rx_clk_m[0]);
        #1;
        release pcs_rx_data_m;
        #1;
        sys_mbe_err = pcs_rx_code_err_m;
        sys_mbe_err[0] = 2'b01;
        force pcs_rx_code_err_m = sys_mbe_err;
        @(negedge rx_clk_m[0]);
        #1;
        release pcs_rx_code_err_m;
        sys_mbe_arm = 1'b0;
        sys_mbe_done = 1'b1;
      end else if (pcs_rx_k_m[0][1] && pcs_rx_data_m[0][15:8] == CharK28p5) begin
        // Lane 1: type and byte 1 next cycle, then byte 2 and the next K28.5
        @(negedge rx_clk_m[0]);
        #1;
        if (!pcs_rx_k_m[0][0] && pcs_rx_data_m[0][7:0] == TypeDelayReq) begin
          sys_mbe_seq = {8'h00, pcs_rx_data_m[0][15:8]};
          sys_mbe_seq_new = sys_mbe_seq ^ 16'h0080;
          sys_mbe_data = pcs_rx_data_m;
          sys_mbe_data[0] = sys_mbe_data[0] ^ 16'h8000;
          force pcs_rx_data_m = sys_mbe_data;
          @(negedge rx_clk_m[0]);
          #1;
          release pcs_rx_data_m;
          #1;
          if (sys_mbe_check_valid) begin
            sys_mbe_data = pcs_rx_data_m;
            sys_mbe_data[0] = sys_mbe_data[0] ^ 16'h0080;
            force pcs_rx_data_m = sys_mbe_data;
          end
          sys_mbe_err = pcs_rx_code_err_m;
          sys_mbe_err[0] = 2'b10;
          force pcs_rx_code_err_m = sys_mbe_err;
          @(negedge rx_clk_m[0]);
          #1;
          release pcs_rx_data_m;
          release pcs_rx_code_err_m;
          sys_mbe_arm = 1'b0;
          sys_mbe_done = 1'b1;
        end
      end
    end
  end

  task automatic test_marker_bit_error();
    /*verilator no_inline_task*/
    int unsigned cs0[NumCounts];
    int unsigned cs1[NumCounts];
    int unsigned cm0[NumCounts];
    int unsigned cm1[NumCounts];
    logic [31:0] refused0;
    logic [31:0] refused1;
    longint      start;
    logic [15:0] seq16;
    string       check_text;
    watchdog_cycles = 3_000_000;
    xchg_timeout_cycles = 32'd40_000;
    bring_up(0, 2_000_000_000, 2_000_000_000);
    wait_phase_valid(0, 400_000);
    wait_truth(2, 400_000);
    // Three markers refused by their check, then three with a valid check
    // that only the code error on the next word's K28.5 refuses
    for (int attempt = 0; attempt < 6; attempt++) begin
      read_counts(1'b1, 0, cs0);
      read_counts(1'b0, 0, cm0);
      u_m.u_apb.read_count(0, 12, refused0);
      sys_mbe_check_valid = (attempt >= 3);
      sys_mbe_done = 1'b0;
      sys_mbe_arm = 1'b1;
      start = u_m.cycles;
      while (!sys_mbe_done && u_m.cycles - start < 100_000) @(posedge clk_m);
      if (!sys_mbe_done) begin
        fail("no DELAY_REQ seen at the master receive");
        return;
      end

      // The full number of the damaged exchange is that of the last SYNC sent
      // with the same low bits
      seq16 = ref_resp_seq(16'(g_link[0].u_ms.last_sync16), sys_mbe_seq[7:0]);
      if (sys_mbe_check_valid) check_text = "matching it";
      else check_text = "as sent";
      $display("DELAY_REQ %0d received with number %0d, check %s, code error on the next K28.5",
               seq16, sys_mbe_seq_new, check_text);

      // The marker's own characters carry no code error, so the damaged
      // K28.5 behind it refuses it (marker_refused) and counts no code_error,
      // because the IDLE word it starts is no core word
      wait_cycles(longint'(xchg_timeout_cycles) + 20_000);
      wait_truth(2, 200_000);
      read_counts(1'b1, 0, cs1);
      read_counts(1'b0, 0, cm1);
      u_m.u_apb.read_count(0, 12, refused1);
      if (refused1 - refused0 != 1) begin
        fail($sformatf("master marker_refused rose by %0d, expected 1", refused1 - refused0));
      end
      if (cm1[CountCodeError] != cm0[CountCodeError]) begin
        fail($sformatf("master code_error rose by %0d, expected 0",
                       cm1[CountCodeError] - cm0[CountCodeError]));
      end
      if (cm1[CountLinkDown] != cm0[CountLinkDown]) fail("the single error took the link down");
      if (cm1[CountUnknownSeq] != cm0[CountUnknownSeq]) begin
        fail("the master took the changed DELAY_REQ number");
      end
      if (cs1[CountUnknownSeq] != cs0[CountUnknownSeq]) begin
        fail("the slave received a DELAY_RESP for a sequence number it never sent");
      end
      check_count_delta("slave timeout", cs0[CountTimeout], cs1[CountTimeout], 1);
      if (cs1[CountTimeout] - cs0[CountTimeout] > 1) fail("more than one exchange timed out");
      if (seq_published(seq16)) fail("the exchange of the damaged DELAY_REQ was published");
    end
  endtask

  // ===========================================================================
  // Phase-term bound on the slave node
  // ===========================================================================

  // Flag changes reach STATUS within 80 cycles of their cause
  localparam longint      BndFlagDelay = 80;
  // The word is compared with the integrator this long after its load
  localparam longint      BndSpanDelay = 16;
  localparam int unsigned BndReports = 4;
  localparam int unsigned BndHeldRecords = 4;
  localparam int unsigned BndRecordLimit = 300;

  // Registers the expectations are taken from
  bit          bnd_armed;
  longint      bnd_kp_mant;
  int unsigned bnd_kp_shift;
  longint      bnd_bound;
  longint      bnd_step_thresh;
  longint      bnd_phase_thresh;
  int unsigned bnd_phase_lock_run;
  int unsigned bnd_step_run;

  // Flag expected from the last record, due BndFlagDelay cycles after it
  longint      bnd_due_cyc;
  bit          bnd_due_set;
  longint      bnd_due_offset;
  logic [7:0]  bnd_due_epoch;

  // Whole-run checks
  int unsigned bnd_checked;
  int unsigned bnd_checked_set;
  int unsigned bnd_mismatches;
  longint      bnd_high_cycles;
  longint      bnd_outside_run;
  int unsigned bnd_outside_errors;
  longint      bnd_load_cyc;
  int unsigned bnd_span_checked;
  int unsigned bnd_span_errors;
  longint      bnd_span_worst;

  // Window after a disturbance
  bit          bnd_watch;
  int unsigned bnd_fine;
  int unsigned bnd_coarse;
  int unsigned bnd_old;
  int unsigned bnd_inside_run;
  longint      bnd_peak_offset;
  longint      bnd_not_phase_cycles;
  string       bnd_not_phase_state;

  initial begin
    bnd_armed = 1'b0;
    bnd_watch = 1'b0;
    bnd_due_cyc = 0;
    bnd_load_cyc = 0;
    bnd_outside_run = 0;
    bnd_checked = 0;
    bnd_checked_set = 0;
    bnd_mismatches = 0;
    bnd_high_cycles = 0;
    bnd_outside_errors = 0;
    bnd_span_checked = 0;
    bnd_span_errors = 0;
    bnd_span_worst = 0;
    bnd_window_clear();
  end

  function automatic void bnd_window_clear();
    bnd_fine = 0;
    bnd_coarse = 0;
    bnd_old = 0;
    bnd_inside_run = 0;
    bnd_peak_offset = 0;
    bnd_not_phase_cycles = 0;
    bnd_not_phase_state = "";
  endfunction

  // Cycles with the flag set, so that a flag set from reset also counts
  function automatic longint bnd_set_count();
    return bnd_high_cycles;
  endfunction

  function automatic bit bnd_large(wtt_xrec_t r);
    return !r.coarse && (r.offset_wide || sys_abs64(r.offset) > bnd_step_thresh);
  endfunction

  // Phase term of a record against the bound: e = -offset, clamped, and
  // mul(PHASE_KP, e) truncated toward zero
  function automatic bit bnd_held(longint offset);
    longint error;
    longint product;
    error = -offset;
    if (error > 64'sd2147483647) error = 64'sd2147483647;
    if (error < -64'sd2147483648) error = -64'sd2147483648;
    product = (bnd_kp_mant * sys_abs64(error)) >>> bnd_kp_shift;
    if (product > (64'sd1 <<< 36)) product = 64'sd1 <<< 36;
    return product > (bnd_bound <<< 16);
  endfunction

  function automatic void bnd_record(wtt_xrec_t r);
    if (r.local_epoch != now_s.epoch) begin
      if (bnd_watch) bnd_old++;
      return;
    end
    if (r.coarse) begin
      if (bnd_watch) begin
        bnd_coarse++;
        if (bnd_coarse <= BndReports) begin
          $display("coarse record seq %0d at %.3f ms, state %s, true offset %.1f ps", r.seq,
                   real'($time) / 1.0e12, sys_st.state.name(), sys_true_offset_ps());
        end
      end
      return;
    end
    if (bnd_watch) begin
      bnd_fine++;
      if (!r.offset_wide && sys_abs64(r.offset) > bnd_peak_offset) begin
        bnd_peak_offset = sys_abs64(r.offset);
      end
      if (!r.offset_wide && sys_abs64(r.offset) < bnd_phase_thresh) bnd_inside_run++;
      else bnd_inside_run = 0;
    end
    if (!bnd_large(r)) begin
      bnd_due_cyc = u_s.cycles + BndFlagDelay;
      bnd_due_set = bnd_held(r.offset);
      bnd_due_offset = r.offset;
      bnd_due_epoch = now_s.epoch;
    end
  endfunction

  always @(negedge clk_s) begin
    if (bnd_armed && u_s.rst_n) begin
      if (u_s.rec_valid) bnd_record(u_s.rec);

      // Flag after a phase update, for records the phase loop took
      if (bnd_due_cyc != 0 && u_s.cycles >= bnd_due_cyc) begin
        if (sys_st.state == SERVO_PHASE && now_s.epoch == bnd_due_epoch) begin
          bnd_checked++;
          if (bnd_due_set) bnd_checked_set++;
          if (sys_st.at_bound != bnd_due_set) begin
            bnd_mismatches++;
            if (bnd_mismatches <= BndReports) begin
              $display("at_bound %0d after a record with offset %.1f ps, expected %0d (%.3f ms)",
                       sys_st.at_bound, real'(bnd_due_offset) / LsbPerPs, bnd_due_set,
                       real'($time) / 1.0e12);
            end
          end
        end
        bnd_due_cyc = 0;
      end

      // Flag clear outside PHASE
      if (sys_st.at_bound && sys_st.state != SERVO_PHASE) begin
        bnd_outside_run++;
        if (bnd_outside_run == BndFlagDelay) begin
          bnd_outside_errors++;
          $display("at_bound set in %s for %0d cycles (%.3f ms)", sys_st.state.name(),
                   BndFlagDelay, real'($time) / 1.0e12);
        end
      end else begin
        bnd_outside_run = 0;
      end
      if (sys_st.at_bound) bnd_high_cycles++;

      // Output within PHASE_BOUND of the integrator in PHASE, off the rails
      if (u_s.dac_load) bnd_load_cyc = u_s.cycles;
      else if (bnd_load_cyc != 0 && u_s.cycles == bnd_load_cyc + BndSpanDelay) begin
        if (sys_st.state == SERVO_PHASE && u_s.dac_word != '0 && u_s.dac_word != '1) begin
          longint span;
          span = longint'(u_s.dac_word) - (longint'($unsigned(sys_st.integrator)) >>> 12);
          span = sys_abs64(span);
          bnd_span_checked++;
          if (span > bnd_span_worst) bnd_span_worst = span;
          if (span > bnd_bound + 1) begin
            bnd_span_errors++;
            if (bnd_span_errors <= BndReports) begin
              $display("word %h is %0d codes from the integrator %h in PHASE (%.3f ms)",
                       u_s.dac_word, span, sys_st.integrator, real'($time) / 1.0e12);
            end
          end
        end
        bnd_load_cyc = 0;
      end

      if (bnd_watch && sys_st.state != SERVO_PHASE) begin
        if (bnd_not_phase_cycles == 0) bnd_not_phase_state = sys_st.state.name();
        bnd_not_phase_cycles++;
      end
    end
  end

  // Expectations from the slave's registers, after the gains are written
  task automatic bnd_arm();
    /*verilator no_inline_task*/
    logic [31:0] value;
    u_s.u_apb.rd(RegPhaseKp, value);
    bnd_kp_mant = longint'(value[15:0]);
    bnd_kp_shift = int'(value[20:16]);
    u_s.u_apb.rd(RegPhaseBound, value);
    bnd_bound = longint'(value[15:0]);
    u_s.u_apb.rd(RegStepThresh, value);
    bnd_step_thresh = longint'(value);
    u_s.u_apb.rd(RegPhaseThresh, value);
    bnd_phase_thresh = longint'(value);
    u_s.u_apb.rd(RegRuns, value);
    bnd_phase_lock_run = (value[15:8] == 0) ? 1 : int'(value[15:8]);
    bnd_step_run = (value[31:24] == 0) ? 1 : int'(value[31:24]);
    $display("bound %0d codes, STEP_THRESH %.3f ns, PHASE_KP %0d shift %0d, held above %.1f ps",
             bnd_bound, real'(bnd_step_thresh) / 65536.0, bnd_kp_mant, bnd_kp_shift,
             real'((bnd_bound << 16 << bnd_kp_shift) / ((bnd_kp_mant == 0) ? 1 : bnd_kp_mant)) /
             LsbPerPs);
    bnd_armed = 1'b1;
  endtask

  // SERVO_STATE in steady state: PHASE, PHASE_LOCK, at_bound clear
  task automatic bnd_check_steady(string label);
    /*verilator no_inline_task*/
    logic [31:0] state;
    u_s.u_apb.rd(RegServoState, state);
    $display("%s: SERVO_STATE %h in steady state", label, state);
    if (state[2:0] != 3'(SERVO_PHASE) || !state[4]) begin
      fail($sformatf("%s: SERVO_STATE %h, expected PHASE with PHASE_LOCK", label, state));
    end
    if (state[8]) fail($sformatf("%s: SERVO_STATE.at_bound set in steady state", label));
  endtask

  function automatic void bnd_report(string label);
    $display("%s: at_bound checked after %0d records (%0d at the bound), set for %0d cycles, %s %0d",
             label, bnd_checked, bnd_checked_set, bnd_high_cycles,
             "worst word-to-integrator span", bnd_span_worst);
    if (bnd_checked == 0) fail($sformatf("%s: no record was checked against the bound", label));
    if (bnd_mismatches != 0) fail($sformatf("%s: at_bound wrong after %0d records", label,
                                            bnd_mismatches));
    if (bnd_outside_errors != 0) fail($sformatf("%s: at_bound set outside PHASE", label));
    if (bnd_span_errors != 0) begin
      fail($sformatf("%s: word beyond PHASE_BOUND from the integrator after %0d loads", label,
                     bnd_span_errors));
    end
  endfunction

  // Lock at S = 2^14, then a few records with the flag clear
  task automatic bnd_lock_up(real slave_ppm, output bit ok);
    /*verilator no_inline_task*/
    longint sets;
    sys_loop_up(0, slave_ppm, 1'b1);
    bnd_arm();
    sys_acquire("initial lock", ok, 1'b1);
    if (!ok) return;
    sets = bnd_high_cycles;
    wait_recs(BndHeldRecords, (longint'(BndHeldRecords) + 2) * sys_interval_cycles);
    if (bnd_high_cycles != sets) fail("at_bound set in steady state before the disturbance");
    bnd_check_steady("before the disturbance");
  endtask

  // A disturbance that the bound must remove: every record fine, state held
  // in PHASE, no step, HOLDOVER or FREQ, and the offset back inside
  // PHASE_THRESH for phase_lock_run records with PHASE_LOCK set
  task automatic bnd_follow(string label, output bit regained);
    /*verilator no_inline_task*/
    int unsigned taken;
    int unsigned recs0;
    int unsigned steps0;
    int unsigned falls_p0;
    int unsigned falls_f0;
    int unsigned holdovers0;
    int unsigned returns0;
    int unsigned fell_at;
    string       lock_text;
    string       end_text;
    recs0 = recs_seen;
    steps0 = sys_slave_steps;
    falls_p0 = sys_phase_lock_falls;
    falls_f0 = sys_freq_lock_falls;
    holdovers0 = sys_holdover_entries;
    returns0 = sys_freq_returns;
    fell_at = 0;
    taken = 0;
    regained = 1'b0;
    while (recs_seen - recs0 < BndRecordLimit) begin
      taken = recs_seen - recs0;
      wait_recs(1, 4 * sys_interval_cycles);
      if (recs_seen - recs0 == taken) break;
      repeat (int'(BndFlagDelay) + 20) @(negedge clk_s);
      taken = recs_seen - recs0;
      if (fell_at == 0 && sys_phase_lock_falls != falls_p0) fell_at = taken;
      if (bnd_coarse != 0) begin
        fail($sformatf("%s: coarse record among the first %0d after the disturbance", label,
                       taken));
        break;
      end
      if (bnd_not_phase_cycles != 0) begin
        fail($sformatf("%s: left PHASE for %s by record %0d", label, bnd_not_phase_state, taken));
        break;
      end
      if (sys_slave_steps != steps0) begin
        fail($sformatf("%s: the slave stepped by record %0d", label, taken));
        break;
      end
      if (sys_holdover_entries != holdovers0 || sys_freq_returns != returns0 ||
          sys_freq_lock_falls != falls_f0) begin
        fail($sformatf("%s: HOLDOVER or FREQ by record %0d (states %s)", label, taken,
                       sys_state_trail));
        break;
      end
      if (bnd_inside_run >= bnd_phase_lock_run && sys_st.phase_lock) begin
        regained = 1'b1;
        break;
      end
    end
    lock_text = (fell_at == 0) ? "PHASE_LOCK held" : $sformatf("PHASE_LOCK fell at record %0d",
                                                                 fell_at);
    end_text = regained ? "lock and PHASE_THRESH regained" : "not regained";
    $display("%s: %s, %s after %0d exchanges, peak offset %.1f ps, %0d fine and %0d coarse %s",
             label, lock_text, end_text, taken, real'(bnd_peak_offset) / LsbPerPs, bnd_fine,
             bnd_coarse, "records");
    if (!regained && errors == 0) begin
      fail($sformatf("%s: PHASE_LOCK not regained within %0d exchanges", label, BndRecordLimit));
    end
  endtask

  // Lock held and the flag clear over a few more records
  task automatic bnd_hold(string label);
    /*verilator no_inline_task*/
    int unsigned falls;
    longint      sets;
    falls = sys_phase_lock_falls;
    sets = bnd_high_cycles;
    wait_recs(BndHeldRecords, (longint'(BndHeldRecords) + 2) * sys_interval_cycles);
    if (sys_phase_lock_falls != falls) fail($sformatf("%s: PHASE_LOCK not held", label));
    if (bnd_high_cycles != sets) fail($sformatf("%s: at_bound set in steady state", label));
    bnd_check_steady(label);
    $display("%s: true offset %.1f ps", label, sys_true_offset_ps());
  endtask

  // ===========================================================================
  // master_step_bound: master time step under a locked slave
  // ===========================================================================

  // +STEP_PS gives the step in ps. Below STEP_THRESH the bound removes it in
  // PHASE; above it the slave steps once after step_run large records.
  task automatic test_master_step_bound();
    /*verilator no_inline_task*/
    real         step_ps;
    longint      subsec;
    bit          ok;
    bit          regained;
    longint      sets0;
    int unsigned checked_set0;
    string       label;
    if (!$value$plusargs("STEP_PS=%f", step_ps)) step_ps = 2000.0;
    label = $sformatf("master step %.1f ps", step_ps);
    watchdog_cycles = 4 * SysCyclesPerMs + (330 + longint'(BndRecordLimit) + 40) * SysIntervalCycles;
    sys_csv_open();
    bnd_lock_up(4.0, ok);
    if (!ok) begin
      bnd_report(label);
      sys_csv_close();
      return;
    end
    subsec = longint'(step_ps * LsbPerPs);
    sets0 = bnd_high_cycles;
    checked_set0 = bnd_checked_set;
    bnd_window_clear();

    if (sys_abs64(subsec) < bnd_step_thresh) begin
      // Removed at the bound
      $display("%s (%0d LSB), below STEP_THRESH, Log2N %0d", label, subsec, Log2N);
      bnd_watch = 1'b1;
      u_m.u_apb.tt_step(0, subsec, 1'b0);
      bnd_follow(label, regained);
      bnd_watch = 1'b0;
      $display("%s: at_bound set for %0d cycles, %0d records at the bound", label,
               bnd_high_cycles - sets0, bnd_checked_set - checked_set0);
      if (absr(step_ps) >= 2000.0 && bnd_high_cycles == sets0) begin
        fail($sformatf("%s: at_bound never set after the step", label));
      end
      if (regained) bnd_hold(label);
    end else begin
      // Stepped after step_run large records
      int unsigned steps0;
      int unsigned falls_p;
      int unsigned recs1;
      longint      start;
      bit          got;
      $display("%s (%0d LSB), above STEP_THRESH, Log2N %0d", label, subsec, Log2N);
      steps0 = sys_slave_steps;
      falls_p = sys_phase_lock_falls;
      sys_large_recs = 0;
      sys_hold_moves = 0;
      sys_watch_hold = 1'b1;
      bnd_watch = 1'b1;
      u_m.u_apb.tt_step(0, subsec, 1'b0);
      start = u_s.cycles;
      while (sys_slave_steps == steps0 &&
             u_s.cycles - start < (longint'(bnd_step_run) + 8) * sys_interval_cycles) begin
        @(posedge clk_s);
      end
      $display("%s: slave stepped %0d times after %0d large records (step_run %0d)", label,
               sys_slave_steps - steps0, sys_large_recs, bnd_step_run);
      if (sys_slave_steps == steps0) fail($sformatf("%s: the slave never stepped", label));
      else if (sys_large_recs != bnd_step_run) begin
        fail($sformatf("%s: slave stepped after %0d large records", label, sys_large_recs));
      end
      if (sys_hold_moves != 0) fail($sformatf("%0d word loads after large records", sys_hold_moves));
      repeat (200) @(posedge clk_s);
      sys_watch_hold = 1'b0;
      if (sys_phase_lock_falls == falls_p) fail("PHASE_LOCK did not fall at the slave step");
      recs1 = recs_seen;
      sys_wait(1, 330 * sys_interval_cycles, got);
      bnd_watch = 1'b0;
      if (!got) fail($sformatf("%s: no PHASE_LOCK within 330 intervals of the slave step", label));
      else begin
        $display("%s: PHASE_LOCK %0d exchanges after the slave step, %0d coarse records", label,
                 recs_seen - recs1, bnd_coarse);
        if (recs_seen - recs1 > BndRecordLimit) fail($sformatf("%s: relock took %0d exchanges",
                                                               label, recs_seen - recs1));
        bnd_hold(label);
      end
      if (sys_slave_steps - steps0 != 1) begin
        fail($sformatf("%s: the slave stepped %0d times", label, sys_slave_steps - steps0));
      end
    end
    if (sys_holdover_entries != 0) fail($sformatf("%s: HOLDOVER entered", label));
    if (sys_freq_returns != 0 || sys_freq_lock_falls != 0) begin
      fail($sformatf("%s: FREQ entered again (states %s)", label, sys_state_trail));
    end
    bnd_report(label);
    sys_check_word_range(label);
    sys_csv_close();
  endtask

  // ===========================================================================
  // master_freq_change: master oscillator moved under a locked slave
  // ===========================================================================

  // +FREQ_PPM gives the change. The master's servo is off, so its word
  // follows DAC_MANUAL.
  task automatic test_master_freq_change();
    /*verilator no_inline_task*/
    localparam real CodesPerPpm = 524288.0 / 50.0;
    real         ppm;
    bit          ok;
    bit          regained;
    longint      sets0;
    int unsigned checked_set0;
    logic [31:0] manual;
    logic [19:0] word;
    string       label;
    if (!$value$plusargs("FREQ_PPM=%f", ppm)) ppm = 0.5;
    label = $sformatf("master frequency %.2f ppm", ppm);
    watchdog_cycles = 4 * SysCyclesPerMs + (330 + longint'(BndRecordLimit) + 40) * SysIntervalCycles;
    sys_csv_open();
    bnd_lock_up(-3.0, ok);
    if (!ok) begin
      bnd_report(label);
      sys_csv_close();
      return;
    end
    sets0 = bnd_high_cycles;
    checked_set0 = bnd_checked_set;
    bnd_window_clear();
    u_m.u_apb.rd(RegDacManual, manual);
    word = manual[19:0] + 20'(int'(ppm * CodesPerPpm));
    $display("%s: master DAC_MANUAL %h to %h, Log2N %0d", label, manual[19:0], word, Log2N);
    bnd_watch = 1'b1;
    u_m.u_apb.wr(RegDacManual, {12'h0, word});
    repeat (100) @(posedge clk_m);
    $display("%s: master oscillator now %.3f ppm off nominal", label, u_m.u_vcxo.ppm_now);
    if (u_m.u_vcxo.dac_word_latched != word) begin
      fail($sformatf("%s: the master's DAC holds %h, not %h", label, u_m.u_vcxo.dac_word_latched,
                     word));
    end
    bnd_follow(label, regained);
    bnd_watch = 1'b0;
    $display("%s: at_bound set for %0d cycles, %0d records at the bound", label,
             bnd_high_cycles - sets0, bnd_checked_set - checked_set0);
    if (regained) bnd_hold(label);
    if (sys_holdover_entries != 0) fail($sformatf("%s: HOLDOVER entered", label));
    if (sys_freq_returns != 0 || sys_freq_lock_falls != 0) begin
      fail($sformatf("%s: FREQ entered again (states %s)", label, sys_state_trail));
    end
    bnd_report(label);
    sys_check_word_range(label);
    sys_csv_close();
  endtask
