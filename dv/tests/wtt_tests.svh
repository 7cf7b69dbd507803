// =============================================================================
// wtt_tests.svh : top-level tests, selected by +TEST
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

function automatic longint rand_range(longint lo, longint hi);
  return lo + longint'({$urandom, $urandom} % 64'(hi - lo + 1));
endfunction

function automatic real rand_real(real lo, real hi);
  return lo + (hi - lo) * real'($urandom) / 4294967296.0;
endfunction

function automatic bit seq_published(logic [15:0] seq);
  return rec_count_of.exists(int'(seq));
endfunction

task automatic quiet_clocks();
  /*verilator no_inline_task*/
  u_m.u_vcxo.jitter_fs = 0.0;
  u_s.u_vcxo.jitter_fs = 0.0;
  u_m.u_vcxo.start_ppm = 0.0;
  u_s.u_vcxo.start_ppm = 0.0;
endtask

task automatic wait_cycles(longint count);
  /*verilator no_inline_task*/
  repeat (count) @(posedge clk_m);
endtask

// Wait for the next marker to leave (what 7) or arrive (what 6) on a link
task automatic wait_marker(int unsigned id, int unsigned what, longint limit_cycles);
  /*verilator no_inline_task*/
  longint start_count;
  longint start;
  start_count = lk_stat(id, what);
  start = u_m.cycles;
  while (lk_stat(
      id, what
  ) == start_count) begin
    @(posedge clk_m);
    if (u_m.cycles - start > limit_cycles) begin
      fail($sformatf("no marker on link %0d within %0d cycles", id, limit_cycles));
      return;
    end
  end
endtask

task automatic check_count_delta(string name, int unsigned count_old, int unsigned count_new,
                                 int unsigned at_least);
  /*verilator no_inline_task*/
  if (count_new - count_old < at_least) begin
    fail($sformatf(
         "counter %s rose by %0d, expected at least %0d", name, count_new - count_old, at_least));
  end
endtask

task automatic check_traffic(int unsigned id, int unsigned min_frames);
  /*verilator no_inline_task*/
  $display("user stream %0d: %0d frames sent, %0d checked, %0d words, %0d mismatches", id, tr_stat(
           id, 0), tr_stat(id, 1), tr_stat(id, 2), tr_stat(id, 3));
  if (tr_stat(id, 3) != 0)
    fail($sformatf("user stream %0d: %0d mismatching words", id, tr_stat(id, 3)));
  if (tr_stat(id, 1) < min_frames) begin
    fail(
        $sformatf(
        "user stream %0d: %0d frames checked, expected at least %0d", id, tr_stat(id, 1), min_frames
        ));
  end
endtask

// Compare the APB view of the last record with the record seen at the port
task automatic check_apb_record();
  /*verilator no_inline_task*/
  apb_rec_t  a;
  wtt_xrec_t r;
  bit        found;
  u_s.u_apb.tt_read_record(a);
  found = 1'b0;
  for (int i = recs.size() - 1; i >= 0 && i >= recs.size() - 4; i--) begin
    if (recs[i].seq == a.seq) begin
      r = recs[i];
      found = 1'b1;
      break;
    end
  end
  if (!found) begin
    fail($sformatf("APB record seq %0d matches none of the last records", a.seq));
    return;
  end
  expect_true(a.local_epoch == r.local_epoch && a.remote_epoch == r.remote_epoch,
              "APB record epochs differ");
  expect_true(a.coarse == r.coarse && a.offset_wide == r.offset_wide, "APB record flags differ");
  expect_true(a.delay == r.delay && a.offset == r.offset && a.rtt == r.rtt,
              "APB record delay, offset or rtt differ");
  expect_true(
      a.offset_sec == longint'(r.offset_sec) && a.offset_subsec == longint'(r.offset_subsec),
      "APB record offset pair differs");
  expect_true(a.t[0] == r.t1 && a.t[1] == r.t2 && a.t[2] == r.t3 && a.t[3] == r.t4,
              "APB record timestamps differ");
endtask

// ===========================================================================
// exchange_e2e: every record against the reference model and true time
// ===========================================================================

task automatic test_exchange_e2e();
  /*verilator no_inline_task*/
  int unsigned port;
  longint      fiber_ms;
  longint      fiber_sm;
  port = seed % NumPorts;
  watchdog_cycles = 3_000_000;
  // Open loop: within the phase tolerance's frequency range at the full ratio too
  u_s.u_vcxo.start_ppm = rand_real(-0.3, 0.3);
  u_m.u_vcxo.jitter_fs = 5000.0;
  u_s.u_vcxo.jitter_fs = 5000.0;
  fiber_ms = rand_range(64'd45_000_000_000, 64'd52_000_000_000);
  fiber_sm = longint'(real'(fiber_ms) * rand_real(0.98, 1.02));
  $display("port %0d fibers %0d / %0d fs, slave %.3f ppm", port, fiber_ms, fiber_sm,
           u_s.u_vcxo.start_ppm);
  bring_up(port, fiber_ms, fiber_sm);
  tr_set(2 * port, 30, 1'b0);
  tr_set(2 * port + 1, 30, 1'b0);
  wait_phase_valid(port, 400_000);
  wait_truth(8, 600_000);
  check_apb_record();

  // Random alpha and round trips, arithmetic only
  check_truth = 1'b0;
  for (int i = 0; i < 6; i++) begin
    longint tx_lat;
    longint rx_lat;
    longint fiber;
    wait_recs(1, 400_000);
    cal_s[port].alpha = $urandom;
    u_s.u_apb.tt_set_calib(port, cal_s[port].tx_fixed, cal_s[port].rx_fixed, cal_s[port].alpha);
    lk_get(2 * port, tx_lat, rx_lat, fiber);
    lk_set(2 * port, tx_lat, rx_lat, rand_range(0, 64'd60_000_000_000));
    lk_get(2 * port + 1, tx_lat, rx_lat, fiber);
    lk_set(2 * port + 1, tx_lat, rx_lat, rand_range(0, 64'd60_000_000_000));
    fork
      lk_realign(2 * port, 16);
      lk_realign(2 * port + 1, 16);
    join
    wait_link(port, 300_000);
  end
  wait_recs(1, 400_000);
  check_apb_record();
  check_traffic(2 * port, 1);
  check_traffic(2 * port + 1, 1);
endtask

// ===========================================================================
// latency_resets: rx resets on random bitslips, arrival against true time
// ===========================================================================

task automatic test_latency_resets();
  /*verilator no_inline_task*/
  int          resets;
  real         err_min  [2];
  real         err_max  [2];
  bit          seen_slip[2] [20];
  int unsigned last_slip[2];
  int unsigned moved    [2];
  int unsigned slips;
  int unsigned per_direction;
  if (!$value$plusargs("RESETS=%d", resets)) resets = 50;
  watchdog_cycles = 400_000 + longint'(resets) * 150_000;
  quiet_clocks();
  tol_arrival_ps = 10.0;
  tol_offset_ps  = 20.0;
  bring_up(0, 2_000_000_000, 2_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(1, 400_000);
  for (int d = 0; d < 2; d++) begin
    err_min[d] = 1.0e9;
    err_max[d] = -1.0e9;
    moved[d] = 0;
    for (int b = 0; b < 20; b++) seen_slip[d][b] = 1'b0;
  end
  last_slip[0] = truth_slip_s[$];
  last_slip[1] = truth_slip_m[$];
  for (int i = 0; i < resets; i++) begin
    int unsigned dir;
    int unsigned slip;
    int unsigned drawn;
    real         err;
    dir = i % 2;

    // Each reset lands on a random bitslip other than the one before it in
    // its direction, because a reset that relocks on the same bitslip shows
    // nothing of the bitslip correction
    drawn = (last_slip[dir] + 1 + $urandom % 19) % 20;
    fork
      begin
        if (dir == 0) u_s.rx_rst_n[0] = 1'b0;
        else u_m.rx_rst_n[0] = 1'b0;
        wait_cycles(20);
        if (dir == 0) u_s.rx_rst_n[0] = 1'b1;
        else u_m.rx_rst_n[0] = 1'b1;
      end
      lk_realign(dir, 30, int'(drawn));
    join
    wait_link(0, 100_000);
    wait_phase_valid(0, 200_000);
    wait_truth(2, 200_000);
    err = (dir == 0) ? truth_t2_ps[$] : truth_t4_ps[$];
    if (err < err_min[dir]) err_min[dir] = err;
    if (err > err_max[dir]) err_max[dir] = err;
    slip = (dir == 0) ? truth_slip_s[$] : truth_slip_m[$];
    if (slip != drawn) begin
      fail($sformatf("reset %0d: the record's marker arrived on bitslip %0d, not on the new %0d",
                     i, slip, drawn));
    end
    if (slip != last_slip[dir]) moved[dir]++;
    last_slip[dir] = slip;
    seen_slip[dir][slip] = 1'b1;
    $display("reset %0d on the %s rx: bitslip %0d, arrival error %.2f ps", i,
             (dir == 0) ? "slave" : "master", slip, err);
  end
  for (int d = 0; d < 2; d++) begin
    per_direction = (resets + 1 - d) / 2;
    slips = 0;
    for (int b = 0; b < 20; b++) slips += seen_slip[d][b];
    $display("direction %0d: arrival error %.2f to %.2f ps over %0d resets, %0d bitslips", d,
             err_min[d], err_max[d], per_direction, slips);
    if (err_max[d] - err_min[d] > tol_arrival_ps) begin
      fail($sformatf(
           "direction %0d: marker latency varies by %.2f ps across resets",
           d,
           err_max[d] - err_min[d]
           ));
    end
    if (moved[d] != per_direction) begin
      fail($sformatf("direction %0d: %0d of %0d resets landed on a new bitslip", d, moved[d],
                     per_direction));
    end
  end
endtask

// ===========================================================================
// phase_sweep: rx phase over a period and across the wrap (DR-1)
// ===========================================================================

task automatic test_phase_sweep();
  /*verilator no_inline_task*/
  real start_s;
  real start_m;
  real last_s;
  real last_m;
  real turned_s;
  real turned_m;
  int  near_wrap;
  int  near_half;
  int  checked;
  watchdog_cycles = 3_000_000;
  quiet_clocks();

  // The slave runs 2 ppm fast, so both rx phases turn through a whole period in 0.94 ms.
  // Short averaging keeps the phase's age, and so the drift error, near 10 ps.
  u_s.u_vcxo.start_ppm = 2.0;
  ddmtd_avg_log2 = 1;
  tol_arrival_ps = 15.0;
  tol_offset_ps = 30.0;
  bring_up(0, 64'd1_000_000_000, 64'd1_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(1, 400_000);
  start_s = rx_phase(1'b1, lk_stat(0, 8));
  start_m = rx_phase(1'b0, lk_stat(1, 8));
  last_s = start_s;
  last_m = start_m;
  turned_s = 0.0;
  turned_m = 0.0;
  near_wrap = 0;
  near_half = 0;
  checked = 0;
  while (turned_s < 1.05 || turned_m < 1.05) begin
    real phase_s;
    real phase_m;
    real step;
    wait_truth(1, 100_000);
    if (errors != 0) break;
    phase_s = rx_phase(1'b1, lk_stat(0, 8));
    phase_m = rx_phase(1'b0, lk_stat(1, 8));
    step = phase_s - last_s;
    if (step > 0.5) step -= 1.0;
    if (step < -0.5) step += 1.0;
    turned_s += absr(step);
    step = phase_m - last_m;
    if (step > 0.5) step -= 1.0;
    if (step < -0.5) step += 1.0;
    turned_m += absr(step);
    last_s = phase_s;
    last_m = phase_m;
    checked++;
    if (phase_s < 0.03 || phase_s > 0.97 || phase_m < 0.03 || phase_m > 0.97) near_wrap++;
    if (absr(phase_s - 0.5) < 0.03 || absr(phase_m - 0.5) < 0.03) near_half++;
    if (checked % 8 == 0) begin
      $display("phase slave %.4f master %.4f: t2 error %.2f ps, t4 error %.2f ps", phase_s,
               phase_m, truth_t2_ps[$], truth_t4_ps[$]);
    end
  end
  $display("%0d exchanges over the sweep, %0d near the wrap, %0d near half a period", checked,
           near_wrap, near_half);
  if (near_wrap < 2 || near_half < 2) fail("the sweep missed the wrap or the half period");
endtask

// ===========================================================================
// marker_behind_frame: markers wait for maximum-length frames
// ===========================================================================

task automatic test_marker_behind_frame();
  /*verilator no_inline_task*/
  int unsigned moved;
  int unsigned pairs;
  watchdog_cycles = 3_000_000;
  bring_up(0, 64'd5_000_000_000, 64'd5_000_000_000);
  // two IDLE words between frames, the least that lets a message header out
  tr_set(0, 1000, 1'b1, 2);
  tr_set(1, 1000, 1'b1, 2);
  wait_phase_valid(0, 400_000);
  wait_truth(10, 600_000);
  check_traffic(0, 20);
  check_traffic(1, 20);

  // SYNC launches must leave the 2^14-cycle grid when frames hold them
  moved = 0;
  pairs = 0;
  foreach (recs[i]) begin
    longint     fs_a;
    longint     fs_b;
    wtt_stamp_t st;
    if (lk_tx_mark(
            0, int'(KIND_SYNC) * 65536 + int'(recs[i].seq), fs_b, st
        ) && lk_tx_mark(
            0, int'(KIND_SYNC) * 65536 + int'(recs[i].seq) - 1, fs_a, st
        )) begin
      real cyc;
      cyc = real'(fs_b - fs_a) / real'(PeriodFs);
      pairs++;
      if (absr(cyc - 16384.0) > 1.0) moved++;
    end
  end
  $display("%0d of %0d SYNC intervals moved by frames", moved, pairs);
  if (pairs < 5 || moved == 0) fail("markers were never held behind a frame");
endtask

// ===========================================================================
// rollover_exchange: seconds rollover during exchanges, then a wide offset
// ===========================================================================

task automatic test_rollover_exchange();
  /*verilator no_inline_task*/
  bit crossed;
  bit wide;
  watchdog_cycles = 3_000_000;
  bring_up(0, 64'd3_000_000_000, 64'd3_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(2, 400_000);
  // Both nodes jump to 31.5 us before a second boundary right after a SYNC leaves,
  // so the boundary falls between t1 and t2 of the next exchange
  for (int n = 0; n < 2; n++) begin
    longint sub;
    sub = longint'(64'd65_536_000_000_000) - longint'(31_500) * 65536;
    if (n == 0) begin
      u_m.u_apb.wr(RegStepSecLo, 32'd100);
      u_m.u_apb.wr(RegStepSecHi, 32'd0);
      u_m.u_apb.wr(RegStepSubLo, sub[31:0]);
      u_m.u_apb.wr(RegStepSubHi, {17'h0, sub[46:32]});
    end else begin
      u_s.u_apb.wr(RegStepSecLo, 32'd100);
      u_s.u_apb.wr(RegStepSecHi, 32'd0);
      u_s.u_apb.wr(RegStepSubLo, sub[31:0]);
      u_s.u_apb.wr(RegStepSubHi, {17'h0, sub[46:32]});
    end
  end
  wait_marker(0, 7, 40_000);
  fork
    u_m.u_apb.wr(RegStepCmd, 32'h2);
    u_s.u_apb.wr(RegStepCmd, 32'h2);
  join
  wait_truth(10, 600_000);
  crossed = 1'b0;
  foreach (recs[i]) begin
    if (recs[i].t1.sec != recs[i].t4.sec || recs[i].t2.sec != recs[i].t3.sec ||
          recs[i].t1.sec != recs[i].t2.sec)
      crossed = 1'b1;
  end
  if (!crossed) fail("no exchange spanned the second boundary");

  // Slave far ahead: offset outside 64 bits
  u_s.u_apb.tt_step(longint'(1) << 40, 0, 1'b0);
  wait_truth(3, 400_000);
  wide = 1'b0;
  foreach (recs[i]) wide |= recs[i].offset_wide;
  if (!wide) fail("no record with a wide offset");
  check_apb_record();
endtask

// ===========================================================================
// followup_behind_sync: FOLLOW_UP in the fill slots right behind its SYNC (DR-7)
// ===========================================================================

task automatic test_followup_behind_sync();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  int unsigned injected;
  int unsigned recs_before;
  watchdog_cycles = 3_000_000;
  bring_up(0, 2_000_000_000, 2_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(1, 400_000);
  read_counts(1'b1, 0, c0);
  recs_before = recs_seen;
  for (int i = 0; i < 10; i++) begin
    lk_arm(0, 5, KIND_FOLLOW_UP, 1, longint'(cal_m[0].tx_fixed));
    wait_marker(0, 7, 40_000);
    wait_recs(1, 100_000);
  end
  wait_recs(1, 100_000);
  read_counts(1'b1, 0, c1);
  injected = 32'(lk_stat(0, 0));
  $display("follow-ups injected %0d, failed %0d", injected, lk_stat(0, 1));
  if (injected < 8) fail("too few follow-ups placed behind their SYNC");
  if (c1[CountUnknownSeq] != c0[CountUnknownSeq]) fail("follow-ups counted as unknown");
  if (c1[CountTimeout] != c0[CountTimeout]) fail("exchanges timed out");
  if (recs_seen - recs_before < 10) fail("exchanges with early follow-ups did not complete");
endtask

// ===========================================================================
// master_step_frame: master steps while its FOLLOW_UP waits behind frames (DR-4)
// ===========================================================================

task automatic test_master_step_frame();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  watchdog_cycles = 3_000_000;
  bring_up(0, 2_000_000_000, 2_000_000_000);
  // two IDLE words between frames, the least that lets a message header out
  tr_set(0, 1000, 1'b1, 2);
  wait_phase_valid(0, 400_000);
  wait_truth(2, 400_000);
  read_counts(1'b1, 0, c0);
  for (int i = 0; i < 4; i++) begin
    longint amount;
    amount = (i % 2 == 0) ? 64'sd65_536_000_000 : -64'sd65_536_000_000;
    u_m.u_apb.wr(RegStepSecLo, 32'h0);
    u_m.u_apb.wr(RegStepSecHi, 32'h0);
    u_m.u_apb.wr(RegStepSubLo, amount[31:0]);
    u_m.u_apb.wr(RegStepSubHi, {17'h0, amount[46:32]});
    wait_marker(0, 7, 40_000);
    u_m.u_apb.wr(RegStepCmd, 32'h1);
    wait_recs(2, 200_000);
  end
  read_counts(1'b1, 0, c1);
  check_count_delta("epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 1);
  check_traffic(0, 10);
endtask

// ===========================================================================
// slave_step_merger: slave steps around SYNC arrival (DR-4)
// ===========================================================================

task automatic test_slave_step_merger();
  /*verilator no_inline_task*/
  int          steps;
  int unsigned c0      [NumCounts];
  int unsigned c1      [NumCounts];
  int unsigned near;
  longint      lead_fs;
  if (!$value$plusargs("STEPS=%d", steps)) steps = 24;
  watchdog_cycles = 400_000 + longint'(steps) * 60_000;
  bring_up(0, 64'd2_000_000_000, 64'd2_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(2, 400_000);
  read_counts(1'b1, 0, c0);
  near = 0;
  lead_fs = 0;

  // Steps applied from 18 cycles before to 51 cycles after a SYNC's arrival,
  // timed from its departure and the measured step latency
  for (int i = 0; i < steps; i++) begin
    longint           amount;
    longint           tx_fs;
    longint           tx_lat;
    longint           rx_lat;
    longint           fiber;
    longint           arrival;
    longint           issue;
    longint           applied;
    wtt_stamp_t       st;
    logic       [7:0] epoch;
    amount = (i % 2 == 0) ? 64'sd65_536_000 : -64'sd65_536_000;
    u_s.u_apb.wr(RegStepSecLo, 32'h0);
    u_s.u_apb.wr(RegStepSecHi, 32'h0);
    u_s.u_apb.wr(RegStepSubLo, amount[31:0]);
    u_s.u_apb.wr(RegStepSubHi, {17'h0, amount[46:32]});
    wait_marker(0, 7, 40_000);
    void'(lk_tx_mark(0, int'(lk_stat(0, 10)), tx_fs, st));
    lk_get(0, tx_lat, rx_lat, fiber);
    arrival = tx_fs + tx_lat + fiber + CharFs + rx_lat;
    issue   = arrival + longint'(i * 70 / steps - 18) * PeriodFs - lead_fs;
    if (issue > longint'($time)) #(issue - longint'($time));
    issue = longint'($time);
    epoch = now_s.epoch;
    u_s.u_apb.wr(RegStepCmd, 32'h1);
    while (now_s.epoch == epoch && longint'($time) - issue < 64'd10_000_000_000) begin
      @(posedge clk_s);
    end
    applied = longint'($time);
    if (i == 0) lead_fs = applied - issue;
    $display("step %0d applied %0d cycles after the SYNC arrival", i,
             (applied - arrival) / PeriodFs);
    if (applied >= arrival && applied - arrival < 25 * PeriodFs) near++;
    wait_recs(1, 200_000);
  end
  read_counts(1'b1, 0, c1);
  $display("%0d of %0d steps applied within 25 cycles after a SYNC arrival", near, steps);
  if (near < steps / 6) fail("too few steps landed while a SYNC was in the merger");
  check_count_delta("freed", c0[CountFreed], c1[CountFreed], 1);
endtask

// ===========================================================================
// master_reset_midexchange: master clock domain reset in mid-exchange (DR-4)
// ===========================================================================

task automatic test_master_reset_midexchange();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  logic [15:0] cut_seq;
  int unsigned recs_before;
  watchdog_cycles = 3_000_000;
  bring_up(0, 2_000_000_000, 2_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(2, 400_000);
  read_counts(1'b1, 0, c0);
  wait_marker(1, 6, 40_000);
  cut_seq = lk_stat(1, 9) % 65536;
  recs_before = recs_seen;
  u_m.rst_n = 1'b0;
  wait_cycles(40);
  u_m.rst_n = 1'b1;
  repeat (40) @(posedge u_m.pclk);
  configure_node(1'b0, 0);
  wait_link(0, 100_000);

  // The cut exchange gets no DELAY_RESP, so its entry times out. The master
  // sends its first SYNC only 2 x XCHG_TIMEOUT after the reset, so nothing can
  // be published in between.
  wait_cycles(longint'(xchg_timeout_cycles) + 20_000);
  read_counts(1'b1, 0, c1);
  $display("DELAY_REQ %0d cut by the master reset: timeout +%0d, freed +%0d, records +%0d",
           cut_seq, c1[CountTimeout] - c0[CountTimeout], c1[CountFreed] - c0[CountFreed],
           recs_seen - recs_before);
  if (c1[CountTimeout] - c0[CountTimeout] != 1) begin
    fail($sformatf("slave timeout rose by %0d, expected 1", c1[CountTimeout] - c0[CountTimeout]));
  end
  if (c1[CountLinkDown] != c0[CountLinkDown]) fail("the master reset took the slave link down");
  if (recs_seen != recs_before || seq_published(cut_seq)) begin
    fail($sformatf("the exchange %0d cut by the master reset was published", cut_seq));
  end
  wait_truth(4, 600_000);
endtask

// ===========================================================================
// link_drop_midexchange: alignment lost after a SYNC arrives
// ===========================================================================

task automatic test_link_drop_midexchange();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  logic [15:0] dropped_seq;
  watchdog_cycles = 3_000_000;
  bring_up(0, 2_000_000_000, 2_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(2, 400_000);
  read_counts(1'b1, 0, c0);
  wait_marker(0, 6, 40_000);
  dropped_seq = lk_stat(0, 9) % 65536;

  // Entry open, DELAY_REQ on its way back
  wait_cycles(300);
  lk_realign(0, 200);
  wait_link(0, 100_000);
  wait_truth(3, 400_000);
  read_counts(1'b1, 0, c1);
  check_count_delta("link_down", c0[CountLinkDown], c1[CountLinkDown], 1);
  check_count_delta("freed", c0[CountFreed], c1[CountFreed], 1);
  if (seq_published(dropped_seq)) fail("the exchange cut by the link drop was published");
endtask

// ===========================================================================
// Message faults: bad CRC, code errors, unknown sequence, timeout
// ===========================================================================

task automatic fault_setup();
  /*verilator no_inline_task*/
  watchdog_cycles = 3_000_000;
  xchg_timeout_cycles = 32'd40_000;
  bring_up(0, 2_000_000_000, 2_000_000_000);
  wait_phase_valid(0, 400_000);
  wait_truth(1, 400_000);
endtask

// Arm one fault, wait for it to be applied, return the sequence number hit
task automatic fault_once(int unsigned id, int unsigned what, wtt_kind_e kind, int unsigned stat,
                          output logic [15:0] seq);
  /*verilator no_inline_task*/
  longint previous;
  longint start;
  previous = lk_stat(id, stat);
  lk_arm(id, what, kind);
  start = u_m.cycles;
  while (lk_stat(
      id, stat
  ) == previous) begin
    @(posedge clk_m);
    if (u_m.cycles - start > 100_000) begin
      fail("fault never applied");
      break;
    end
  end
  seq = (what == 3) ? lk_stat(id, 10) % 65536 : lk_stat(id, 11) % 65536;
endtask

task automatic test_bad_crc();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  logic [15:0] seq_fu;
  logic [15:0] seq_resp;
  fault_setup();
  read_counts(1'b1, 0, c0);
  fault_once(0, 1, KIND_FOLLOW_UP, 3, seq_fu);
  wait_recs(1, 100_000);
  fault_once(0, 1, KIND_DELAY_RESP, 3, seq_resp);
  wait_cycles(xchg_timeout_cycles + 20_000);
  wait_truth(2, 200_000);
  read_counts(1'b1, 0, c1);
  check_count_delta("msg_bad", c0[CountMsgBad], c1[CountMsgBad], 2);
  check_count_delta("timeout", c0[CountTimeout], c1[CountTimeout], 2);
  if (seq_published(seq_fu) || seq_published(seq_resp)) fail("a damaged exchange was published");
endtask

task automatic test_code_errors();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  int unsigned c2[NumCounts];
  logic [15:0] seq_mark;
  logic [15:0] seq_msg;
  fault_setup();
  read_counts(1'b1, 0, c0);
  fault_once(0, 3, KIND_SYNC, 5, seq_mark);
  wait_recs(1, 100_000);
  fault_once(0, 4, KIND_FOLLOW_UP, 5, seq_msg);
  wait_cycles(xchg_timeout_cycles + 20_000);
  wait_truth(1, 200_000);
  read_counts(1'b1, 0, c1);
  check_count_delta("code_error", c0[CountCodeError], c1[CountCodeError], 2);
  if (c1[CountLinkDown] != c0[CountLinkDown]) fail("two code errors took the link down");
  if (seq_published(seq_mark) || seq_published(seq_msg)) fail("a damaged exchange was published");

  // A burst on fill words reaches the error limit
  lk_arm(0, 6, KIND_SYNC, 6);
  wait_cycles(2_000);
  wait_link(0, 100_000);
  wait_truth(2, 300_000);
  read_counts(1'b1, 0, c2);
  check_count_delta("link_down", c1[CountLinkDown], c2[CountLinkDown], 1);
endtask

task automatic test_unknown_seq();
  /*verilator no_inline_task*/
  int unsigned c0[NumCounts];
  int unsigned c1[NumCounts];
  logic [15:0] seq;
  fault_setup();
  read_counts(1'b1, 0, c0);
  fault_once(0, 2, KIND_DELAY_RESP, 4, seq);
  wait_cycles(xchg_timeout_cycles + 20_000);
  wait_truth(2, 200_000);
  read_counts(1'b1, 0, c1);
  check_count_delta("unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 1);
  check_count_delta("timeout", c0[CountTimeout], c1[CountTimeout], 1);
  if (seq_published(seq)) fail("the exchange without its DELAY_RESP was published");
endtask

task automatic test_exchange_timeout();
  /*verilator no_inline_task*/
  int unsigned        c0      [NumCounts];
  logic        [31:0] value;
  logic        [15:0] seq;
  longint             sync_fs;
  int unsigned        b;
  longint             waited;
  fault_setup();
  read_counts(1'b1, 0, c0);
  fault_once(0, 0, KIND_DELAY_RESP, 2, seq);
  if (!lk_rx_mark(0, int'(KIND_SYNC) * 65536 + int'(seq), sync_fs, b)) begin
    fail("SYNC of the dropped exchange not seen");
  end
  do begin
    u_s.u_apb.read_count(0, CountTimeout, value);
    waited = (longint'($time) - sync_fs) / PeriodFs;
  end while (value == c0[CountTimeout] && waited < 2 * longint'(xchg_timeout_cycles));
  $display("timeout counted %0d slave cycles after the SYNC arrival (limit %0d)", waited,
           xchg_timeout_cycles);
  if (value == c0[CountTimeout]) fail("no timeout counted");
  else if (waited < longint'(xchg_timeout_cycles) - 200 ||
             waited > longint'(xchg_timeout_cycles) + 4000) begin
    fail("timeout counted at the wrong time");
  end
  if (seq_published(seq)) fail("the exchange without its DELAY_RESP was published");
  wait_truth(2, 200_000);
endtask

// ===========================================================================
// both_slave: role register checked as a whole, PSLVERR changes nothing
// ===========================================================================

task automatic test_both_slave();
  /*verilator no_inline_task*/
  logic [31:0] before_roles;
  logic [31:0] value;
  logic [31:0] previous;
  logic        err;
  watchdog_cycles = 200_000;

  // Accesses while the core clock domain is in reset
  u_m.presetn = 1'b1;
  repeat (50) @(posedge u_m.pclk);
  u_m.u_apb.apb_read(RegId, value, err);
  if (!err) fail("read while clk domain in reset completed without PSLVERR");
  u_m.u_apb.apb_write(RegRoles, 32'h1, err);
  if (!err) fail("write while clk domain in reset completed without PSLVERR");

  // First access after the clk reset ends may be refused, later ones are served
  u_m.rst_n = 1'b1;
  u_m.dmtd_rst_n = 1'b1;
  u_m.rx_rst_n = '1;
  @(posedge u_m.pclk);
  u_m.u_apb.apb_read(RegId, value, err);
  if (!err && value != IdValue) fail($sformatf("first read after reset returned %h", value));
  repeat (12) @(posedge u_m.pclk);
  u_m.u_apb.apb_read(RegId, value, err);
  if (err || value != IdValue)
    fail($sformatf("read 12 cycles after reset: %h err %0d", value, err));
  u_m.u_apb.apb_read(RegRoles, value, err);
  if (err || value != 0) fail($sformatf("ROLES after reset %h err %0d", value, err));

  // Valid role pairs
  u_m.u_apb.tt_set_roles(ROLE_MASTER, ROLE_SLAVE, err);
  if (err) fail("MASTER, SLAVE refused");
  u_m.u_apb.rd(RegRoles, previous);
  if (previous[3:0] != {ROLE_SLAVE, ROLE_MASTER}) fail($sformatf("roles read back %h", previous));

  // Both SLAVE
  u_m.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_SLAVE, err);
  if (!err) fail("SLAVE, SLAVE completed without PSLVERR");
  u_m.u_apb.rd(RegRoles, value);
  if (value != previous) fail($sformatf("roles changed to %h by a refused write", value));
  u_m.u_apb.tt_set_role(0, ROLE_SLAVE, err);
  if (!err) fail("read-modify-write to SLAVE, SLAVE completed without PSLVERR");
  u_m.u_apb.rd(RegRoles, value);
  if (value != previous) fail($sformatf("roles changed to %h by a refused write", value));
  u_m.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_DISABLED, err);
  if (err) fail("SLAVE, DISABLED refused");

  // Sync interval range and unmapped addresses
  u_m.u_apb.rd(RegSyncCfg, previous);
  u_m.u_apb.apb_write(RegSyncCfg, 32'd13, err);
  if (!err) fail("SYNC_CFG 13 accepted");
  u_m.u_apb.apb_write(RegSyncCfg, 32'd25, err);
  if (!err) fail("SYNC_CFG 25 accepted");
  u_m.u_apb.rd(RegSyncCfg, value);
  if (value != previous) fail("SYNC_CFG changed by a refused write");
  u_m.u_apb.apb_read(12'hFFC, value, err);
  if (!err) fail("unmapped read completed without PSLVERR");

  // APB reset alone keeps the storage, first access after it completes
  u_m.u_apb.rd(RegRoles, before_roles);
  u_m.presetn = 1'b0;
  repeat (5) @(posedge u_m.pclk);
  u_m.presetn = 1'b1;
  @(posedge u_m.pclk);
  u_m.u_apb.apb_read(RegRoles, value, err);
  if (!err && value != before_roles) fail("first read after presetn returned a wrong value");
  repeat (12) @(posedge u_m.pclk);
  u_m.u_apb.rd(RegRoles, value);
  if (value != before_roles) fail($sformatf("presetn alone changed ROLES to %h", value));

  // Core clock reset alone returns the storage to its defaults
  u_m.rst_n = 1'b0;
  wait_cycles(20);
  u_m.rst_n = 1'b1;
  repeat (12) @(posedge u_m.pclk);
  u_m.u_apb.rd(RegRoles, value);
  if (value != 0) fail($sformatf("ROLES %h after the clk reset", value));
  u_m.u_apb.rd(RegSyncCfg, value);
  if (value != 17) fail($sformatf("SYNC_CFG %0d after the clk reset", value));
endtask

// ===========================================================================
// speed: the two-instance bench over 10 km with traffic
// ===========================================================================

task automatic test_speed();
  /*verilator no_inline_task*/
  longint start;
  watchdog_cycles = 3_000_000;
  u_m.u_vcxo.jitter_fs = 5000.0;
  u_s.u_vcxo.jitter_fs = 5000.0;
  u_s.u_vcxo.start_ppm = 0.3;
  bring_up(0, 64'd49_000_000_000, 64'd49_000_000_000);
  tr_set(0, 30, 1'b0);
  tr_set(1, 30, 1'b0);
  tr_set(2, 30, 1'b0);
  tr_set(3, 30, 1'b0);
  wait_phase_valid(0, 400_000);
  start = u_m.cycles;
  wait_cycles(400_000);
  $display("SPEED cycles %0d", u_m.cycles);
  if (recs_seen < 10) fail("fewer than 10 exchanges in the speed run");
endtask

// ===========================================================================
// random_init: bring-up and exchanges from a random state of every flop
// ===========================================================================

task automatic test_random_init();
  /*verilator no_inline_task*/
  watchdog_cycles = 1_000_000;
  bring_up(0, 64'd1_000_000_000, 64'd1_000_000_000);
  wait_phase_valid(0, 300_000);
  wait_truth(2, 300_000);
endtask

// ===========================================================================
// link_selftest: the link and traffic models against their own contract
// ===========================================================================

task automatic test_link_selftest();
  /*verilator no_inline_task*/
  int unsigned checked;
  watchdog_cycles = 2_000_000;
  quiet_clocks();
  setup_links(0, 2_000_000_000, 64'd3_000_000_000, 1'b1);
  lk_set(2, 20_000_000, 30_000_000, 1_000_000_000);
  release_resets();
  tr_set(0, 300, 1'b0);
  tr_set(1, 1000, 1'b1);
  checked = 0;
  for (int i = 0; i < 6; i++) begin
    wait_cycles(30_000);
    for (int seq = 0; seq < 65536; seq++) begin
      longint      tx_fs;
      longint      rx_fs;
      int unsigned b;
      wtt_stamp_t  st;
      if (lk_tx_mark(
              2, int'(KIND_SYNC) * 65536 + seq, tx_fs, st
          ) && lk_rx_mark(
              2, int'(KIND_SYNC) * 65536 + seq, rx_fs, b
          )) begin
        checked++;
        if (rx_fs - tx_fs != 64'd20_000_000 + 64'd1_000_000_000 + CharFs + 64'd30_000_000) begin
          fail($sformatf("SYNC %0d: reference instant %0d fs after launch", seq, rx_fs - tx_fs));
        end
      end
    end
    lk_realign(2, 10);
    lk_realign(0, 10);
  end
  $display("%0d markers checked", checked);
  if (checked < 20) fail("too few markers through the link model");
  check_traffic(0, 10);
  check_traffic(1, 10);
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

// Each test runs in its own process so that the simulator builds it apart
bit test_started;
bit test_known;

`define WTT_TEST(NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`WTT_TEST(exchange_e2e)
`WTT_TEST(latency_resets)
`WTT_TEST(phase_sweep)
`WTT_TEST(marker_behind_frame)
`WTT_TEST(rollover_exchange)
`WTT_TEST(followup_behind_sync)
`WTT_TEST(master_step_frame)
`WTT_TEST(slave_step_merger)
`WTT_TEST(master_reset_midexchange)
`WTT_TEST(link_drop_midexchange)
`WTT_TEST(bad_crc)
`WTT_TEST(code_errors)
`WTT_TEST(unknown_seq)
`WTT_TEST(exchange_timeout)
`WTT_TEST(both_slave)
`WTT_TEST(speed)
`WTT_TEST(link_selftest)
`WTT_TEST(random_init)

initial begin
  test_started = 1'b0;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "exchange_e2e";
  if (!$value$plusargs("SEED=%d", seed)) seed = 1;
  void'($urandom(seed));
  $display("TEST %s SEED %0d Log2N %0d", test_name, seed, Log2N);
  test_known = 1'b0;
  test_known |= (test_name == "exchange_e2e");
  test_known |= (test_name == "latency_resets");
  test_known |= (test_name == "phase_sweep");
  test_known |= (test_name == "marker_behind_frame");
  test_known |= (test_name == "rollover_exchange");
  test_known |= (test_name == "followup_behind_sync");
  test_known |= (test_name == "master_step_frame");
  test_known |= (test_name == "slave_step_merger");
  test_known |= (test_name == "master_reset_midexchange");
  test_known |= (test_name == "link_drop_midexchange");
  test_known |= (test_name == "bad_crc");
  test_known |= (test_name == "code_errors");
  test_known |= (test_name == "unknown_seq");
  test_known |= (test_name == "exchange_timeout");
  test_known |= (test_name == "both_slave");
  test_known |= (test_name == "speed");
  test_known |= (test_name == "link_selftest");
  test_known |= (test_name == "random_init");
  begin
    bit known_extra;
    run_extra_test(test_name, 1'b0, known_extra);
    test_known |= known_extra;
  end
  begin
    bit known_xchg;
    run_xchg_test(test_name, 1'b0, known_xchg);
    test_known |= known_xchg;
  end
  begin
    bit known_reset;
    run_reset_test(test_name, 1'b0, known_reset);
    test_known |= known_reset;
  end
  begin
    bit known_fault;
    run_fault_test(test_name, 1'b0, known_fault);
    test_known |= known_fault;
  end
  begin
    bit known_marker;
    run_marker_test(test_name, 1'b0, known_marker);
    test_known |= known_marker;
  end
  if (!test_known) begin
    fail($sformatf("unknown test %s", test_name));
    finish_test();
  end

  // Models set their defaults at time 0 first; the nodes drive their resets low after that
  #100;
  wait (u_m.resets_applied && u_s.resets_applied);
  test_started = 1'b1;
end

// ===========================================================================
// Closed-loop and periphery tests
// ===========================================================================

`include "wtt_tests_loop.svh"
`include "wtt_tests_periph.svh"
`include "wtt_tests_extra.svh"

initial begin : extra_tests
  bit known_extra;
  wait (test_started);
  run_extra_test(test_name, 1'b1, known_extra);
  if (known_extra) finish_test();
end

// ===========================================================================
// Exchange protocol tests from the model checks
// ===========================================================================

`include "wtt_tests_xchg.svh"

initial begin : xchg_tests
  bit known_xchg;
  wait (test_started);
  run_xchg_test(test_name, 1'b1, known_xchg);
  if (known_xchg) finish_test();
end

// ===========================================================================
// Reset, reset-window and build-option tests
// ===========================================================================

`include "wtt_tests_reset.svh"

initial begin : reset_tests
  bit known_reset;
  wait (test_started);
  run_reset_test(test_name, 1'b1, known_reset);
  if (known_reset) finish_test();
end

// ===========================================================================
// Directed tests for single faults of the mutant table
// ===========================================================================

`include "wtt_tests_fault.svh"

initial begin : fault_tests
  bit known_fault;
  wait (test_started);
  run_fault_test(test_name, 1'b1, known_fault);
  if (known_fault) finish_test();
end

// ===========================================================================
// Marker protection tests
// ===========================================================================

`include "wtt_tests_marker.svh"

initial begin : marker_tests
  bit known_marker;
  wait (test_started);
  run_marker_test(test_name, 1'b1, known_marker);
  if (known_marker) finish_test();
end
