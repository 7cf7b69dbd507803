// =============================================================================
// wtt_tests_periph.svh : PPS, events, interrupts, resets and collisions
// =============================================================================

  // ===========================================================================
  // Node access by index: 0 master node, 1 slave node
  // ===========================================================================

  task automatic sys_wr(bit node, logic [AddrWidth-1:0] addr, logic [31:0] data);
    /*verilator no_inline_task*/
    if (node) u_s.u_apb.wr(addr, data);
    else u_m.u_apb.wr(addr, data);
  endtask

  task automatic sys_rd(bit node, logic [AddrWidth-1:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    if (node) u_s.u_apb.rd(addr, data);
    else u_m.u_apb.rd(addr, data);
  endtask

  task automatic sys_access(bit node, logic [AddrWidth-1:0] addr, bit write, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    /*verilator no_inline_task*/
    if (node) u_s.u_apb.access(addr, write, wdata, rdata, err);
    else u_m.u_apb.access(addr, write, wdata, rdata, err);
  endtask

  task automatic sys_step(bit node, longint sec, longint subsec, bit absolute);
    /*verilator no_inline_task*/
    if (node) u_s.u_apb.tt_step(sec, subsec, absolute);
    else u_m.u_apb.tt_step(sec, subsec, absolute);
  endtask

  task automatic sys_cycles(bit node, longint count);
    /*verilator no_inline_task*/
    if (node) repeat (int'(count)) @(posedge clk_s);
    else repeat (int'(count)) @(posedge clk_m);
  endtask

  task automatic sys_pclks(bit node, int count);
    /*verilator no_inline_task*/
    if (node) repeat (count) @(posedge u_s.pclk);
    else repeat (count) @(posedge u_m.pclk);
  endtask

  // Single node bring-up without exchanges
  task automatic sys_node_up(real ppm);
    /*verilator no_inline_task*/
    quiet_clocks();
    u_m.u_vcxo.start_ppm = ppm;
    u_s.u_vcxo.start_ppm = -ppm;
    release_resets();
  endtask

  // ===========================================================================
  // pps: edge against the true second boundary, width, enable, steps
  // ===========================================================================

  bit          sys_pps_on;
  bit          sys_pps_en;
  int unsigned sys_pps_width;
  bit          sys_pps_cut;
  longint      sys_pps_expect;
  logic [8:0]  sys_pps_code;
  real         sys_pps_boundary_fs;
  int unsigned sys_pps_rises;
  int unsigned sys_pps_good;
  real         sys_pps_worst_ps;
  longint      sys_pps_high;
  longint      sys_pps_fall_fs;
  wtt_stamp_t  sys_pps_prev;
  longint      sys_pps_prev_fs;
  longint      sys_pps_edge_fs;
  bit          sys_pps_prev_out;
  int unsigned sys_pps_codes_seen;

  initial begin
    sys_pps_on = 1'b0;
    sys_pps_en = 1'b0;
    sys_pps_width = 1;
    sys_pps_cut = 1'b0;
    sys_pps_expect = -1;
    sys_pps_rises = 0;
    sys_pps_good = 0;
    sys_pps_worst_ps = 0.0;
    sys_pps_high = 0;
    sys_pps_fall_fs = 0;
    sys_pps_prev = '0;
    sys_pps_prev_fs = 0;
    sys_pps_edge_fs = 0;
    sys_pps_prev_out = 1'b0;
    sys_pps_codes_seen = 0;
  end

  always @(posedge clk_m) sys_pps_edge_fs = longint'($time);

  // Cycle c is the one that starts at master edge number c (u_m.cycles)
  always @(negedge clk_m) begin
    wtt_stamp_t cur;
    longint     c;
    cur = now_m;
    c = u_m.cycles;
    if (sys_pps_on) begin
      if (u_m.pps_out && !sys_pps_prev_out) begin
        sys_pps_rises++;
        sys_pps_high = 0;
        if (c != sys_pps_expect) begin
          fail($sformatf("PPS rose in cycle %0d with no counted second in the cycle before", c));
        end else begin
          real err_fs;
          if (u_m.pps_delay_code != sys_pps_code) begin
            fail($sformatf("PPS delay code %0d, expected %0d", u_m.pps_delay_code,
                           sys_pps_code));
          end
          err_fs = real'(sys_pps_edge_fs) + real'(u_m.pps_delay_code) * 256.0 * SysFsPerLsb -
              sys_pps_boundary_fs - 245760.0 * SysFsPerLsb;
          if (absr(err_fs) / 1000.0 > sys_pps_worst_ps) sys_pps_worst_ps = absr(err_fs) / 1000.0;
          if (absr(err_fs) > 128.0 * SysFsPerLsb + 10.0) begin
            fail($sformatf("PPS edge after the delay line is %.3f ps from 3.75 ns after the %s",
                           err_fs / 1000.0 + 3750.0, "true second boundary"));
          end
          sys_pps_good++;
          sys_pps_codes_seen |= 1 << (u_m.pps_delay_code / 32);
        end
        sys_pps_expect = -1;
      end else if (c == sys_pps_expect) begin
        fail($sformatf("no PPS in cycle %0d after a counted second", c));
        sys_pps_expect = -1;
      end
      if (u_m.pps_out) sys_pps_high++;
      if (!u_m.pps_out && sys_pps_prev_out) begin
        sys_pps_fall_fs = longint'($time);
        if (!sys_pps_cut && sys_pps_high != ((sys_pps_width == 0) ? 64'd1 : longint'(sys_pps_width))) begin
          fail($sformatf("PPS high for %0d cycles, width %0d", sys_pps_high, sys_pps_width));
        end
      end

      // First value of a new second reached by counting
      if (cur.value.sec != sys_pps_prev.value.sec && cur.epoch == sys_pps_prev.epoch &&
          sys_pps_en) begin
        wide_t x;
        real   prev_lsb;
        real   cur_lsb;
        real   bound_lsb;
        x = subsec_of(cur.value);
        sys_pps_expect = c + 1;
        sys_pps_code = (x <= 123008) ? 9'((122880 + 128 - x) / 256) : 9'd0;
        prev_lsb = real'(to_lsb(sys_pps_prev.value));
        cur_lsb = real'(to_lsb(cur.value));
        bound_lsb = real'(wide_t'(cur.value.sec) * LsbPerSecWide);
        sys_pps_boundary_fs = real'(sys_pps_prev_fs) + (bound_lsb - prev_lsb) /
            (cur_lsb - prev_lsb) * real'(sys_pps_edge_fs - sys_pps_prev_fs);
      end
    end
    sys_pps_prev = cur;
    sys_pps_prev_fs = sys_pps_edge_fs;
    sys_pps_prev_out = u_m.pps_out;
  end

  // Absolute step to n periods and a fraction before a second boundary
  task automatic sys_pps_near(longint sec, longint periods, longint fraction);
    /*verilator no_inline_task*/
    sys_step(1'b0, sec, longint'(LsbPerSec) - periods * longint'(PeriodLsb) - fraction, 1'b1);
  endtask

  task automatic sys_pps_expect_count(string what, int unsigned rises0, int unsigned rises);
    /*verilator no_inline_task*/
    if (sys_pps_rises - rises0 != rises) begin
      fail($sformatf("%s: %0d PPS pulses, expected %0d", what, sys_pps_rises - rises0, rises));
    end
  endtask

  task automatic test_pps();
    /*verilator no_inline_task*/
    int unsigned r0;
    longint      t_write;
    watchdog_cycles = 600_000;
    sys_node_up(2.5);
    sys_pps_on = 1'b1;
    sys_wr(1'b0, RegPpsCfg, 32'd5);
    sys_pps_width = 5;
    sys_wr(1'b0, RegCtrl, 32'h2);
    sys_pps_en = 1'b1;

    // Boundaries at every sub-period position
    for (int i = 0; i < 12; i++) begin
      r0 = sys_pps_rises;
      sys_pps_near(longint'(10 + i), 30, (i == 0) ? 64'd0 : (i == 1) ? longint'(PeriodLsb - 1) :
                   longint'($urandom % PeriodLsb));
      sys_cycles(1'b0, 200);
      sys_pps_expect_count("counted second", r0, 1);
    end

    // Width 0 acts as 1
    sys_wr(1'b0, RegPpsCfg, 32'd0);
    sys_pps_width = 0;
    r0 = sys_pps_rises;
    sys_pps_near(30, 30, 777);
    sys_cycles(1'b0, 200);
    sys_pps_expect_count("width 0", r0, 1);

    // Disabled: no pulse
    sys_wr(1'b0, RegCtrl, 32'h0);
    sys_pps_en = 1'b0;
    r0 = sys_pps_rises;
    sys_pps_near(31, 30, 4321);
    sys_cycles(1'b0, 200);
    sys_pps_expect_count("PPS_EN clear", r0, 0);

    // Clearing PPS_EN ends a running pulse
    sys_wr(1'b0, RegPpsCfg, 32'd3000);
    sys_pps_width = 3000;
    sys_wr(1'b0, RegCtrl, 32'h2);
    sys_pps_en = 1'b1;
    sys_pps_cut = 1'b1;
    r0 = sys_pps_rises;
    sys_pps_near(32, 30, 99);
    sys_cycles(1'b0, 300);
    if (!u_m.pps_out) fail("long PPS pulse not running");
    sys_wr(1'b0, RegCtrl, 32'h0);
    t_write = longint'($time);
    sys_pps_en = 1'b0;
    sys_cycles(1'b0, 3);
    if (u_m.pps_out) fail("PPS still high after PPS_EN was cleared");
    else if (sys_pps_fall_fs > t_write) fail("PPS fell after the PPS_EN write completed");
    sys_pps_expect_count("cut pulse", r0, 1);
    sys_cycles(1'b0, 10);
    sys_pps_cut = 1'b0;
    sys_wr(1'b0, RegPpsCfg, 32'd5);
    sys_pps_width = 5;
    sys_wr(1'b0, RegCtrl, 32'h2);
    sys_pps_en = 1'b1;

    // Steps never make a PPS
    r0 = sys_pps_rises;
    sys_step(1'b0, 40, longint'(LsbPerSec) / 2, 1'b1);
    sys_cycles(1'b0, 100);
    sys_step(1'b0, 41, longint'(LsbPerSec) / 3, 1'b1);
    sys_cycles(1'b0, 100);
    sys_step(1'b0, 42, 0, 1'b1);
    sys_cycles(1'b0, 100);
    sys_step(1'b0, 1, 0, 1'b0);
    sys_cycles(1'b0, 100);
    sys_pps_near(50, 5000, 0);
    sys_cycles(1'b0, 50);
    sys_step(1'b0, 0, 6000 * longint'(PeriodLsb), 1'b0);
    sys_cycles(1'b0, 100);
    sys_step(1'b0, -3, 0, 1'b0);
    sys_cycles(1'b0, 100);
    sys_pps_expect_count("steps", r0, 0);

    // Rollover in the first cycles after a step
    for (int n = 0; n < 3; n++) begin
      r0 = sys_pps_rises;
      sys_pps_near(longint'(60 + n), longint'(n), longint'(1 + 3 * n));
      sys_cycles(1'b0, 100);
      sys_pps_expect_count($sformatf("rollover %0d cycles after a step", n + 1), r0, 1);
    end
    r0 = sys_pps_rises;
    sys_step(1'b0, 70, longint'(LsbPerSec) - 1, 1'b1);
    sys_cycles(1'b0, 100);
    sys_pps_expect_count("step to the last LSB of a second", r0, 1);
    $display("%0d PPS pulses checked, worst edge error %.3f ps", sys_pps_good, sys_pps_worst_ps);
    if (sys_pps_good < 16) fail("too few PPS pulses checked");
  endtask

  // ===========================================================================
  // Events: expected captures and FIFO reads
  // ===========================================================================

  typedef struct {
    longint t_fs;
    bit     rising;
  } sys_ev_t;

  sys_ev_t     sys_ev_pend [2][NumEvents][$];
  int unsigned sys_ev_mode [2][NumEvents];
  bit          sys_ev_en   [2];
  int unsigned sys_ev_checked;

  initial begin
    sys_ev_checked = 0;
    for (int n = 0; n < 2; n++) begin
      sys_ev_en[n] = 1'b0;
      for (int i = 0; i < NumEvents; i++) sys_ev_mode[n][i] = 1;
    end
  end

  function automatic bit sys_ev_level(bit node, int unsigned i);
    return node ? u_s.ev_in[i] : u_m.ev_in[i];
  endfunction

  // Capture of an input change at t_fs: T(k) of the first rising edge after it
  function automatic bit sys_stamp_after(bit node, longint t_fs, output wtt_stamp_t st);
    longint m;
    longint fs;
    st = '0;
    m = node ? u_s.u_true.find_edge(t_fs) : u_m.u_true.find_edge(t_fs);
    if (m < 0) return 1'b0;
    fs = node ? u_s.u_true.edge_fs[18'(m+1)] : u_m.u_true.edge_fs[18'(m+1)];
    return node ? u_s.u_true.stamp_at_edge(fs, st) : u_m.u_true.stamp_at_edge(fs, st);
  endfunction

  // Toggle one input mid-cycle, away from the rising edges
  task automatic sys_ev_toggle(bit node, int unsigned i, bit track = 1'b1);
    /*verilator no_inline_task*/
    bit      level;
    sys_ev_t e;
    if (node) @(negedge clk_s);
    else @(negedge clk_m);
    #(longint'($urandom % 400_000));
    if (node) begin
      u_s.ev_in[i] = !u_s.ev_in[i];
      level = u_s.ev_in[i];
    end else begin
      u_m.ev_in[i] = !u_m.ev_in[i];
      level = u_m.ev_in[i];
    end
    e.t_fs = longint'($time);
    e.rising = level;
    if (track && sys_ev_en[node] && sys_ev_pend[node][i].size() < 8 &&
        (sys_ev_mode[node][i] == 3 || (sys_ev_mode[node][i] == 1 && level) ||
         (sys_ev_mode[node][i] == 2 && !level))) begin
      sys_ev_pend[node][i].push_back(e);
    end
  endtask

  task automatic sys_ev_config(bit node, int unsigned modes[NumEvents], bit enable);
    /*verilator no_inline_task*/
    logic [31:0] cfg;
    cfg = '0;
    for (int i = 0; i < NumEvents; i++) begin
      cfg[2*i+:2] = 2'(modes[i]);
      sys_ev_mode[node][i] = modes[i];
    end
    sys_wr(node, RegEventCfg, cfg);
    sys_wr(node, RegCtrl, enable ? 32'h4 : 32'h0);
    sys_ev_en[node] = enable;
  endtask

  function automatic bit sys_ev_match(bit node, sys_ev_t e, wtt_event_cap_t cap, string what);
    wtt_stamp_t st;
    wide_t      base;
    real        frac;
    real        late;
    if (!sys_stamp_after(node, e.t_fs, st)) begin
      fail($sformatf("%s: edge time %0d fs not in the history", what, e.t_fs));
      return 1'b0;
    end
    if (cap.stamp != st || cap.rising != e.rising) begin
      fail($sformatf("%s: capture %0d epoch %0d rising %0d, expected %0d epoch %0d rising %0d",
                     what, to_lsb(cap.stamp.value), cap.stamp.epoch, cap.rising,
                     to_lsb(st.value), st.epoch, e.rising));
      return 1'b0;
    end

    // 0 to 1 period late against true time at the input edge
    if (node) void'(u_s.u_true.true_at(e.t_fs, base, frac));
    else void'(u_m.u_true.true_at(e.t_fs, base, frac));
    late = real'(to_lsb(cap.stamp.value) - base) - frac;
    if (late < 0.0 || late > real'(PeriodLsb)) begin
      fail($sformatf("%s: capture %.1f ps after the true edge", what, late / LsbPerPs));
    end
    return 1'b1;
  endfunction

  task automatic sys_ev_pop(bit node, int unsigned i, output logic valid,
                            output wtt_event_cap_t cap);
    /*verilator no_inline_task*/
    if (node) u_s.u_apb.tt_pop_event(i, valid, cap);
    else u_m.u_apb.tt_pop_event(i, valid, cap);
  endtask

  // FIFO level, every entry in order, then the pop of the empty FIFO
  task automatic sys_ev_drain(bit node, int unsigned i, string what);
    /*verilator no_inline_task*/
    logic [31:0]    status;
    logic [31:0]    word;
    logic           valid;
    wtt_event_cap_t cap;
    logic [AddrWidth-1:0] base;
    base = RegEventBase + 12'(i) * RegEventStride;
    sys_rd(node, base + EvStatus, status);
    if (status[3:0] != 4'(sys_ev_pend[node][i].size())) begin
      fail($sformatf("%s: input %0d level %0d, expected %0d", what, i, status[3:0],
                     sys_ev_pend[node][i].size()));
    end
    while (sys_ev_pend[node][i].size() != 0) begin
      sys_ev_t e;
      e = sys_ev_pend[node][i].pop_front();
      sys_ev_pop(node, i, valid, cap);
      if (!valid) fail($sformatf("%s: input %0d popped empty with entries left", what, i));
      else if (sys_ev_match(node, e, cap, $sformatf("%s input %0d", what, i))) sys_ev_checked++;
    end
    sys_rd(node, base + EvData0, word);
    if (word != 0) fail($sformatf("%s: input %0d pop of the empty FIFO returned %h", what, i, word));
    for (int j = 1; j <= 3; j++) begin
      sys_rd(node, base + EvData0 + 12'(4 * j), word);
      if (word != 0) begin
        fail($sformatf("%s: input %0d snapshot word %0d is %h after an empty pop", what, i, j,
                       word));
      end
    end
  endtask

  // Toggle an input every cycle around one pop of a full FIFO: the push of the
  // pop cycle is kept, every other push is dropped
  bit          sys_burst_run;
  sys_ev_t     sys_burst[$];

  task automatic sys_ev_push_pop_full(bit node, int unsigned i);
    /*verilator no_inline_task*/
    logic [31:0]          status;
    logic [31:0]          word;
    logic                 valid;
    wtt_event_cap_t       cap;
    logic [AddrWidth-1:0] base;
    sys_ev_t              head;
    bit                   found;
    base = RegEventBase + 12'(i) * RegEventStride;
    while (sys_ev_pend[node][i].size() < 8) begin
      sys_ev_toggle(node, i);
      sys_cycles(node, 3);
    end
    sys_cycles(node, 10);
    sys_wr(node, base + EvStatus, 32'h100);
    head = sys_ev_pend[node][i].pop_front();
    sys_burst.delete();
    sys_burst_run = 1'b1;
    fork
      while (sys_burst_run) begin
        sys_ev_t e;
        if (node) @(negedge clk_s);
        else @(negedge clk_m);
        #(100_000);
        if (node) u_s.ev_in[i] = !u_s.ev_in[i];
        else u_m.ev_in[i] = !u_m.ev_in[i];
        e.t_fs = longint'($time);
        e.rising = sys_ev_level(node, i);
        sys_burst.push_back(e);
      end
      begin
        sys_cycles(node, 12);
        sys_ev_pop(node, i, valid, cap);
        sys_cycles(node, 12);
        sys_burst_run = 1'b0;
      end
    join
    sys_cycles(node, 10);
    if (!valid) fail("push and pop: the pop of the full FIFO found nothing");
    else void'(sys_ev_match(node, head, cap, "push and pop: popped head"));
    sys_rd(node, base + EvStatus, status);
    $display("push and pop: %0d pushes around the pop, level %0d, overflow count %0d",
             sys_burst.size(), status[3:0], status[31:16]);
    if (status[3:0] != 4'd8) fail($sformatf("push and pop: level %0d, expected 8", status[3:0]));
    if (status[31:16] != 16'(sys_burst.size() - 1) || !status[8]) begin
      fail($sformatf("push and pop: overflow count %0d, expected %0d", status[31:16],
                     sys_burst.size() - 1));
    end
    for (int j = 0; j < 7; j++) begin
      sys_ev_t e;
      e = sys_ev_pend[node][i].pop_front();
      sys_ev_pop(node, i, valid, cap);
      void'(sys_ev_match(node, e, cap, "push and pop: old entry"));
    end
    sys_ev_pop(node, i, valid, cap);
    found = 1'b0;
    foreach (sys_burst[j]) begin
      wtt_stamp_t st;
      if (sys_stamp_after(node, sys_burst[j].t_fs, st) && st == cap.stamp &&
          cap.rising == sys_burst[j].rising) found = 1'b1;
    end
    if (!valid || !found) fail("push and pop: the entry pushed with the pop is missing");
    sys_wr(node, base + EvStatus, 32'h100);
    sys_rd(node, base + EvStatus, status);
    if (status != 0) fail($sformatf("push and pop: status %h after drain and clear", status));
  endtask

  // ===========================================================================
  // events: timestamps in every edge mode, full and overflowing FIFOs
  // ===========================================================================

  task automatic test_events();
    /*verilator no_inline_task*/
    int unsigned    modes[NumEvents];
    logic [31:0]    status;
    logic           valid;
    wtt_event_cap_t cap;
    watchdog_cycles = 1_500_000;
    sys_node_up(1.7);
    modes = '{1, 2, 3, 0};
    sys_ev_config(1'b0, modes, 1'b1);

    // Random edges in rounds, a step in one round to change the epoch
    for (int round = 0; round < 6; round++) begin
      for (int j = 0; j < 14; j++) begin
        int unsigned i;
        i = $urandom % NumEvents;
        sys_cycles(1'b0, 1 + $urandom % 12);
        if (sys_ev_pend[0][i].size() < 7) sys_ev_toggle(1'b0, i);
        if (round == 3 && j == 7) sys_step(1'b0, 0, 64'd1_000_000_000, 1'b0);
      end
      sys_cycles(1'b0, 20);
      for (int i = 0; i < NumEvents; i++) sys_ev_drain(1'b0, i, $sformatf("round %0d", round));
    end

    // Every mode on every input, also two transitions in consecutive periods
    modes = '{3, 1, 2, 3};
    sys_ev_config(1'b0, modes, 1'b1);
    for (int j = 0; j < 6; j++) begin
      for (int i = 0; i < NumEvents; i++) sys_ev_toggle(1'b0, i);
    end
    sys_cycles(1'b0, 20);
    for (int i = 0; i < NumEvents; i++) sys_ev_drain(1'b0, i, "consecutive periods");

    // EVENTS_EN clear drops edges
    sys_ev_config(1'b0, modes, 1'b0);
    for (int i = 0; i < NumEvents; i++) begin
      sys_ev_toggle(1'b0, i);
      sys_ev_toggle(1'b0, i);
    end
    sys_cycles(1'b0, 20);
    sys_ev_config(1'b0, modes, 1'b1);
    for (int i = 0; i < NumEvents; i++) sys_ev_drain(1'b0, i, "EVENTS_EN clear");

    // Overflow: 11 rising edges into input 1, the first 8 kept
    for (int j = 0; j < 11; j++) begin
      sys_ev_toggle(1'b0, 1);
      sys_cycles(1'b0, 2);
      sys_ev_toggle(1'b0, 1);
      sys_cycles(1'b0, 2);
    end
    sys_cycles(1'b0, 20);
    sys_rd(1'b0, RegEventBase + RegEventStride + EvStatus, status);
    if (status[3:0] != 8 || !status[8] || status[31:16] != 3) begin
      fail($sformatf("overflow: status %h, expected level 8, flag, count 3", status));
    end
    sys_wr(1'b0, RegEventBase + RegEventStride + EvStatus, 32'h0);
    sys_rd(1'b0, RegEventBase + RegEventStride + EvStatus, status);
    if (!status[8]) fail("overflow flag cleared by a write of 0");
    sys_ev_drain(1'b0, 1, "overflow");
    sys_wr(1'b0, RegEventBase + RegEventStride + EvStatus, 32'h100);
    sys_rd(1'b0, RegEventBase + RegEventStride + EvStatus, status);
    if (status != 0) fail($sformatf("overflow: status %h after the clear", status));

    // Push and pop in one cycle on a full FIFO
    sys_ev_push_pop_full(1'b0, 0);

    // Pop of an empty FIFO after a valid snapshot
    sys_ev_toggle(1'b0, 3);
    sys_cycles(1'b0, 10);
    sys_ev_pop(1'b0, 3, valid, cap);
    if (!valid) fail("single event not captured");
    void'(sys_ev_pend[0][3].pop_front());
    sys_ev_drain(1'b0, 3, "empty pop");
    $display("%0d event captures checked", sys_ev_checked);
    if (sys_ev_checked < 60) fail("too few event captures checked");
  endtask

  // ===========================================================================
  // irq: every source, masking, W1C, level on pclk
  // ===========================================================================

  bit          sys_irq_watch;
  longint      sys_pclk_s_fs;
  int unsigned sys_irq_async;

  initial begin
    sys_irq_watch = 1'b0;
    sys_irq_async = 0;
    sys_pclk_s_fs = 0;
  end

  always @(posedge u_s.pclk) sys_pclk_s_fs = longint'($time);

  always @(u_s.irq) begin
    if (sys_irq_watch && longint'($time) != sys_pclk_s_fs) sys_irq_async++;
  end

  // Status bit set, irq follows its enable, W1C clears (unless the source holds)
  task automatic sys_irq_check(int unsigned bit_index, string name, bit holds = 1'b0);
    /*verilator no_inline_task*/
    logic [31:0] status;
    u_s.u_apb.rd(RegIrqStatus, status);
    if (!status[bit_index]) begin
      fail($sformatf("irq %s: status bit %0d not set (%h)", name, bit_index, status));
      return;
    end
    u_s.u_apb.wr(RegIrqEnable, ~(32'h1 << bit_index) & ((32'h1 << IrqWidth) - 1) & ~status);
    sys_pclks(1'b1, 8);
    if (u_s.irq) fail($sformatf("irq %s: irq high with the source masked", name));
    u_s.u_apb.wr(RegIrqEnable, 32'h1 << bit_index);
    sys_pclks(1'b1, 8);
    if (!u_s.irq) fail($sformatf("irq %s: irq low with the source enabled", name));
    u_s.u_apb.wr(RegIrqStatus, 32'h1 << bit_index);
    u_s.u_apb.rd(RegIrqStatus, status);
    sys_pclks(1'b1, 8);
    if (holds) begin
      if (!status[bit_index] || !u_s.irq) fail($sformatf("irq %s: a held source was cleared", name));
    end else begin
      if (status[bit_index]) fail($sformatf("irq %s: W1C did not clear", name));
      if (u_s.irq) fail($sformatf("irq %s: irq high after the clear", name));
    end
    u_s.u_apb.wr(RegIrqEnable, 32'h0);
  endtask

  task automatic test_irq();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] value;
    bit          got;
    int unsigned modes[NumEvents];
    watchdog_cycles = 5 * SysCyclesPerMs;
    quiet_clocks();
    u_s.u_vcxo.start_ppm = 0.4;
    bring_up(0, 2_000_000_000, 2_000_000_000);
    sys_servo_config(14);
    u_s.u_apb.wr(RegIrqEnable, 32'h0);
    sys_pclks(1'b1, 8);
    sys_irq_watch = 1'b1;

    // Link up was latched at bring-up; W1C of a zero bit changes nothing
    u_s.u_apb.rd(RegIrqStatus, status);
    u_s.u_apb.wr(RegIrqStatus, ~status & ((32'h1 << IrqWidth) - 1));
    u_s.u_apb.rd(RegIrqStatus, value);
    if ((value & status) != status) fail("W1C of zero bits cleared others");
    sys_irq_check(IrqLinkUp, "link up");

    // Steps from the registers
    u_s.u_apb.tt_step(0, 0, 1'b0);
    sys_cycles(1'b1, 50);
    sys_irq_check(IrqStepDone, "step done");
    u_s.u_apb.tt_step(5, longint'(LsbPerSec), 1'b1);
    sys_cycles(1'b1, 50);
    u_s.u_apb.rd(RegStepCmd, value);
    if (value[2:0] != 3'b010) fail($sformatf("STEP_CMD %h after a refused step", value));
    sys_irq_check(IrqStepRefused, "step refused");

    // Rail from the manual word
    u_s.u_apb.wr(RegDacManual, 32'hFFFFF);
    sys_cycles(1'b1, 20);
    sys_status(status);
    if (!status[9]) fail("rail_high not set with the manual word at 0xFFFFF");
    u_s.u_apb.wr(RegDacManual, 32'h80000);
    sys_irq_check(IrqRail, "rail");

    // PPS
    u_s.u_apb.wr(RegPpsCfg, 32'd4);
    u_s.u_apb.wr(RegCtrl, 32'h2);
    u_s.u_apb.tt_step(3, longint'(LsbPerSec) - 20 * longint'(PeriodLsb), 1'b1);
    sys_cycles(1'b1, 100);
    sys_irq_check(IrqPps, "pps");

    // Events: the not-empty source holds until the FIFO is drained
    modes = '{1, 1, 1, 1};
    sys_ev_config(1'b1, modes, 1'b1);
    sys_ev_toggle(1'b1, 2);
    sys_cycles(1'b1, 10);
    sys_irq_check(IrqEvent + 2, "event", 1'b1);
    sys_ev_drain(1'b1, 2, "irq event");
    u_s.u_apb.wr(RegIrqStatus, 32'h1 << (IrqEvent + 2));
    u_s.u_apb.rd(RegIrqStatus, status);
    if (status[IrqEvent+2]) fail("event bit stays set after the drain and clear");
    for (int j = 0; j < 9; j++) begin
      sys_ev_toggle(1'b1, 3);
      sys_cycles(1'b1, 2);
      sys_ev_toggle(1'b1, 3);
      sys_cycles(1'b1, 2);
    end
    sys_cycles(1'b1, 10);
    sys_irq_check(IrqEventOverflow + 3, "event overflow");
    sys_ev_drain(1'b1, 3, "irq overflow");
    u_s.u_apb.wr(RegEventBase + 3 * RegEventStride + EvStatus, 32'h100);
    u_s.u_apb.wr(RegIrqStatus, 32'h1 << (IrqEvent + 3));

    // Exchange error from a damaged message, once exchanges run
    wait_recs(1, 200_000);
    begin
      longint corrupted;
      longint start;
      corrupted = lk_stat(0, 3);
      start = u_s.cycles;
      lk_arm(0, 1, KIND_FOLLOW_UP);
      while (lk_stat(0, 3) == corrupted && u_s.cycles - start < 100_000) @(posedge clk_s);
      sys_cycles(1'b1, 2_000);
    end
    sys_irq_check(IrqXchgError, "exchange error");

    // Servo flags
    u_s.u_apb.wr(RegIrqStatus, (32'h1 << IrqWidth) - 1);
    u_s.u_apb.tt_enable(32'h3);
    sys_wait(1, 4 * SysCyclesPerMs, got);
    if (!got) fail("no PHASE_LOCK for the lock interrupts");
    sys_irq_check(IrqFreqLock, "freq lock");
    sys_irq_check(IrqPhaseLock, "phase lock");

    // Link down and holdover
    lk_realign(0, 2000);
    wait_link(0, 100_000);
    sys_irq_check(IrqLinkDown, "link down");
    sys_irq_check(IrqHoldover, "holdover");
    sys_irq_check(IrqLinkUp, "link up again");

    // irq low while presetn is asserted, back after it
    u_s.u_apb.wr(RegIrqEnable, 32'h1 << IrqPps);
    u_s.u_apb.tt_step(4, longint'(LsbPerSec) - 20 * longint'(PeriodLsb), 1'b1);
    sys_cycles(1'b1, 100);
    sys_pclks(1'b1, 8);
    if (!u_s.irq) fail("irq low with the PPS source set and enabled");
    sys_irq_watch = 1'b0;
    u_s.presetn = 1'b0;
    #1;
    if (u_s.irq) fail("irq high while presetn is asserted");
    sys_pclks(1'b1, 6);
    if (u_s.irq) fail("irq high while presetn is asserted");
    u_s.presetn = 1'b1;
    sys_pclks(1'b1, 10);
    sys_irq_watch = 1'b1;
    if (!u_s.irq) fail("irq not back after presetn");
    sys_irq_watch = 1'b0;
    $display("irq changes away from a pclk edge: %0d", sys_irq_async);
    if (sys_irq_async != 0) fail("irq changed away from a pclk rising edge");
  endtask

  // ===========================================================================
  // reset_each_domain: each reset alone in mid-traffic
  // ===========================================================================

  // Slave node outputs while rst_n is asserted, and the transmit pass-through
  // after it ends
  bit          sys_rst_watch;
  int unsigned sys_rst_bad;
  longint      sys_rst_release_cyc;
  int unsigned sys_pass_checked;
  int unsigned sys_pass_bad;
  logic [17:0] sys_user_hist[8];

  initial begin
    sys_rst_watch = 1'b0;
    sys_rst_bad = 0;
    sys_rst_release_cyc = -1;
    sys_pass_checked = 0;
    sys_pass_bad = 0;
  end

  always @(negedge clk_s) begin
    logic [17:0] pcs;
    for (int i = 7; i > 0; i--) sys_user_hist[i] = sys_user_hist[i-1];
    sys_user_hist[0] = {user_tx_k_s[0], user_tx_data_s[0]};
    pcs = {pcs_tx_k_s[0], pcs_tx_data_s[0]};
    if (sys_rst_watch && !u_s.rst_n) begin
      if (pcs != '0 || u_s.dac_word != DacNominal || u_s.dac_load || u_s.pps_out) begin
        sys_rst_bad++;
      end
    end
    // Zero up to C5, then the word sampled three edges earlier, from C3 on
    if (sys_rst_release_cyc >= 0 && u_s.cycles > sys_rst_release_cyc &&
        u_s.cycles <= sys_rst_release_cyc + 400) begin
      sys_pass_checked++;
      if (u_s.cycles >= sys_rst_release_cyc + 5) begin
        if (pcs != sys_user_hist[3]) sys_pass_bad++;
      end else if (pcs != '0) begin
        sys_pass_bad++;
      end
    end
  end

  // User receive outputs of the slave node: zero whenever the link is down
  int unsigned sys_rx_bad;
  bit          sys_rx_watch [NumPorts];
  int unsigned sys_link_falls[NumPorts];
  int unsigned reset_rx_down_cycles;

  initial begin
    sys_rx_bad = 0;
    sys_rx_watch[0] = 1'b0;
    sys_rx_watch[1] = 1'b0;
    sys_link_falls[0] = 0;
    sys_link_falls[1] = 0;
    reset_rx_down_cycles = 0;
  end

  always @(negedge user_rx_link_up_s[0]) sys_link_falls[0]++;
  always @(negedge user_rx_link_up_s[1]) sys_link_falls[1]++;

  always @(posedge rx_clk_s[0]) begin
    if (sys_rx_watch[0] && !user_rx_link_up_s[0]) begin
      reset_rx_down_cycles++;
      if (user_rx_data_s[0] != 0 || user_rx_k_s[0] != 0) sys_rx_bad++;
    end
  end

  always @(posedge rx_clk_s[1]) begin
    if (sys_rx_watch[1] && !user_rx_link_up_s[1]) begin
      reset_rx_down_cycles++;
      if (user_rx_data_s[1] != 0 || user_rx_k_s[1] != 0) sys_rx_bad++;
    end
  end

  // Records of the slave node with their publication time
  logic [15:0] reset_rec_seq   [$];
  bit          reset_rec_coarse[$];
  longint      reset_rec_fs    [$];

  always @(posedge clk_s) begin
    if (u_s.rec_valid && u_s.rst_n) begin
      reset_rec_seq.push_back(u_s.rec.seq);
      reset_rec_coarse.push_back(u_s.rec.coarse);
      reset_rec_fs.push_back(longint'($time));
    end
  end

  // Slave cycles from a release to the arrival of the SYNC of a record
  function automatic bit reset_sync_after(logic [15:0] seq, longint release_fs,
                                          output longint cycles);
    longint      fs;
    int unsigned b;
    cycles = 0;
    if (!lk_rx_mark(0, int'(KIND_SYNC) * 65536 + int'(seq), fs, b)) return 1'b0;
    cycles = (fs - release_fs) / PeriodFs;
    return 1'b1;
  endfunction

  // presetn alone: storage, servo and time base keep running, irq low
  task automatic reset_apb_alone();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] roles;
    logic [31:0] cal;
    logic [31:0] count0;
    logic        err;
    logic [7:0]  epoch;
    u_s.u_apb.rd(RegRoles, roles);
    u_s.u_apb.rd(RegCalBase + CalActiveRx, cal);
    u_s.u_apb.read_count(0, CountExchangeOk, count0);
    u_s.u_apb.wr(RegIrqEnable, 32'h1 << IrqLinkUp);
    sys_pclks(1'b1, 8);
    if (!u_s.irq) fail("presetn: irq not raised before the reset");
    epoch = now_s.epoch;
    u_s.presetn = 1'b0;
    sys_pclks(1'b1, 2);
    if (u_s.irq) fail("presetn: irq high during the reset");
    sys_pclks(1'b1, 20);
    if (u_s.irq) fail("presetn: irq high during the reset");

    // Access in the first pclk cycle after the release is served normally
    u_s.presetn = 1'b1;
    u_s.u_apb.apb_write(RegIrqEnable, 32'h0, err);
    if (err) fail("presetn: write in the first cycle after the reset gave PSLVERR");
    u_s.u_apb.apb_read(RegRoles, value, err);
    if (err || value != roles) fail($sformatf("presetn: ROLES read %h err %0d, expected %h", value,
                                              err, roles));
    u_s.u_apb.rd(RegIrqEnable, value);
    if (value != 0) fail($sformatf("presetn: IRQ_ENABLE %h after its write of 0", value));
    u_s.u_apb.rd(RegCalBase + CalActiveRx, value);
    if (value != cal) fail("presetn: calibration changed");
    u_s.u_apb.read_count(0, CountExchangeOk, value);
    if (value < count0) fail("presetn: exchange_ok went back");
    wait_truth(2, 3 * SysIntervalCycles);
    if (now_s.epoch != epoch) fail("presetn: the time base stepped");
  endtask

  // dmtd_rst_n alone: results invalid from the next edge until a full new
  // window, stamps coarse meanwhile, exchanges go on
  task automatic reset_helper_alone();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic        err;
    logic [7:0]  epoch;
    longint      assert_fs;
    longint      release_fs;
    longint      release_cyc;
    longint      valid_cyc;
    longint      window;
    longint      cycles;
    int unsigned first;
    int unsigned coarse;
    int unsigned checked;
    int          avg;
    epoch = now_s.epoch;
    wait_marker(0, 6, 3 * SysIntervalCycles);
    first = reset_rec_seq.size();
    u_s.dmtd_rst_n = 1'b0;
    assert_fs = longint'($time);
    sys_cycles(1'b1, 20);
    sys_status(value);
    if (value[5:2] != 4'b0) fail($sformatf("dmtd_rst_n: STATUS %h shows valid DDMTD results", value));
    wait_recs(3, 4 * SysIntervalCycles);

    // Access in the first pclk cycle after the release, then the first valid window
    @(posedge u_s.pclk);
    u_s.dmtd_rst_n = 1'b1;
    release_fs = longint'($time);
    release_cyc = u_s.cycles;
    u_s.u_apb.apb_read(RegId, value, err);
    if (err || value != IdValue) fail($sformatf("dmtd_rst_n: first read %h err %0d", value, err));
    valid_cyc = -1;
    while (u_s.cycles - release_cyc < 400_000) begin
      sys_status(value);
      if (value[4]) begin
        valid_cyc = u_s.cycles - release_cyc;
        break;
      end
      sys_cycles(1'b1, 50);
    end
    avg = (ddmtd_avg_log2 >= 0) ? ddmtd_avg_log2 : ((15 - Log2N > 7) ? 7 : 15 - Log2N);
    window = (longint'(1) << avg) * ((longint'(1) << Log2N) + 1);
    $display("dmtd_rst_n: frequency valid %0d cycles after the release, window %0d cycles",
             valid_cyc, window);
    if (valid_cyc < 0) fail("dmtd_rst_n: frequency error never valid again");
    else if (valid_cyc < window * 95 / 100) fail("dmtd_rst_n: valid again before a full window");

    // Every record whose SYNC arrived while the phase was invalid is coarse
    wait_phase_valid(0, 400_000);
    wait_truth(2, 6 * SysIntervalCycles);
    coarse = 0;
    checked = 0;
    for (int i = first; i < reset_rec_seq.size(); i++) begin
      if (!reset_sync_after(reset_rec_seq[i], assert_fs, cycles)) continue;
      if (cycles < 20 || cycles > (release_fs - assert_fs) / PeriodFs + valid_cyc - 200) continue;
      checked++;
      if (reset_rec_coarse[i]) coarse++;
      else fail($sformatf("dmtd_rst_n: record seq %0d is fine with the phase invalid",
                          reset_rec_seq[i]));
    end
    $display("dmtd_rst_n: %0d records with the phase invalid, %0d coarse", checked, coarse);
    if (checked < 2) fail("dmtd_rst_n: too few records while the phase was invalid");
    if (now_s.epoch != epoch) fail("dmtd_rst_n: the time base stepped");
  endtask

  // rx_rst_n[p] alone, on port 0 while the FOLLOW_UP of an open exchange is
  // in assembly or in its crossing
  task automatic reset_receive_alone(int unsigned p, int unsigned other);
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int unsigned o0[NumCounts];
    int unsigned o1[NumCounts];
    int unsigned falls_other;
    int unsigned first;
    int unsigned coarse;
    int unsigned fine;
    logic [31:0] value;
    logic        err;
    longint      assert_fs;
    longint      release_fs;
    longint      start;
    longint      cycles;
    read_counts(1'b1, p, c0);
    read_counts(1'b1, other, o0);
    falls_other = sys_link_falls[other];
    if (p == 0) begin
      wait_marker(0, 6, 3 * SysIntervalCycles);
      sys_cycles(1'b1, 30);
    end
    first = reset_rec_seq.size();
    u_s.rx_rst_n[p] = 1'b0;
    assert_fs = longint'($time);
    repeat (200) @(posedge rx_clk_s[p]);

    // Access in the first pclk cycle after the release sees the link down
    @(posedge u_s.pclk);
    u_s.rx_rst_n[p] = 1'b1;
    release_fs = longint'($time);
    u_s.u_apb.apb_read(RegStatus, value, err);
    if (err) fail($sformatf("rx_rst_n[%0d]: first read after the release gave PSLVERR", p));

    // Words from the first cycle after the reset bring the link back
    start = u_s.cycles;
    while (!user_rx_link_up_s[p] && u_s.cycles - start < 3000) @(posedge clk_s);
    $display("rx_rst_n[%0d]: link up %.1f ns after the release", p,
             real'(longint'($time) - release_fs) / 1.0e6);
    if (!user_rx_link_up_s[p]) fail($sformatf("rx_rst_n[%0d]: link not up 3000 cycles after", p));
    sys_cycles(1'b1, 200);
    read_counts(1'b1, p, c1);
    read_counts(1'b1, other, o1);
    if (c1[CountLinkDown] - c0[CountLinkDown] != 1) begin
      fail($sformatf("rx_rst_n[%0d]: link_down counted %0d times", p,
                     c1[CountLinkDown] - c0[CountLinkDown]));
    end
    if (p == 0) check_count_delta("freed", c0[CountFreed], c1[CountFreed], 1);
    foreach (c0[j]) begin
      if ((j == CountMsgBad || j == CountCodeError || j == CountEventDrop) && c1[j] != c0[j]) begin
        fail($sformatf("rx_rst_n[%0d]: counter %0d moved, a drop in the reset was counted", p, j));
      end
    end
    if (sys_link_falls[other] != falls_other) fail($sformatf("rx_rst_n[%0d]: port %0d link fell",
                                                               p, other));
    for (int j = 0; j < NumCounts; j++) begin
      if (j != CountExchangeOk && o1[j] != o0[j]) begin
        fail($sformatf("rx_rst_n[%0d]: port %0d counter %0d moved", p, other, j));
      end
    end
    if (p != 0) return;

    // Port 0 stamps coarse for the 65535-cycle holdoff, fine after it
    wait_truth(2, 8 * SysIntervalCycles);
    coarse = 0;
    fine = 0;
    for (int i = first; i < reset_rec_seq.size(); i++) begin
      bit known;
      known = reset_sync_after(reset_rec_seq[i], release_fs, cycles);
      if (!known) continue;
      if (cycles < 0) begin
        if (reset_rec_fs[i] - release_fs > 700 * PeriodFs) begin
          fail($sformatf("rx_rst_n[0]: record seq %0d from before the reset", reset_rec_seq[i]));
        end
      end else if (cycles < 65535 - 60) begin
        if (reset_rec_coarse[i]) coarse++;
        else fail($sformatf("rx_rst_n[0]: record seq %0d fine %0d cycles after the release",
                            reset_rec_seq[i], cycles));
      end else if (cycles > 65535 + 60) begin
        if (!reset_rec_coarse[i]) fine++;
        else fail($sformatf("rx_rst_n[0]: record seq %0d coarse %0d cycles after the release",
                            reset_rec_seq[i], cycles));
      end
    end
    $display("rx_rst_n[0]: %0d coarse records in the holdoff, %0d fine after it", coarse, fine);
    if (coarse < 2 || fine < 1) fail("rx_rst_n[0]: too few records around the holdoff");
  endtask

  // Register offsets and reset values of the Interface Specification, section 15.2
  typedef struct {
    logic [AddrWidth-1:0] addr;
    logic [31:0]          mask;
    logic [31:0]          value;
  } reset_value_t;

  // rst_n alone: accesses refused, outputs idle, rx side and links untouched,
  // defaults and time 0 after it
  task automatic reset_local_alone();
    /*verilator no_inline_task*/
    reset_value_t defaults[$];
    logic [31:0]  value;
    logic [31:0]  irq_enable;
    logic         err;
    logic         first_err;
    int unsigned  errs;
    int unsigned  falls[NumPorts];
    int unsigned  modes[NumEvents];
    int           avg;
    longint       done_cyc;
    longint       ticks;
    wtt_time_t    t;
    avg = (15 - Log2N > 7) ? 7 : 15 - Log2N;

    // One event waits in a FIFO
    modes = '{1, 1, 1, 1};
    sys_ev_config(1'b1, modes, 1'b1);
    u_s.ev_in[0] = !u_s.ev_in[0];
    sys_cycles(1'b1, 10);
    sys_expect_reg(1'b1, RegEventBase + EvStatus, 32'hF, u_s.ev_in[0] ? 32'h1 : 32'h0,
                   "EVENT_STATUS before the reset");

    wait_marker(0, 6, 3 * SysIntervalCycles);
    falls = sys_link_falls;
    sys_rst_watch = 1'b1;
    u_s.rst_n = 1'b0;
    sys_pclks(1'b1, 12);
    errs = 0;
    for (int j = 0; j < 4; j++) begin
      u_s.u_apb.apb_read(RegId, value, err);
      errs += err;
      if (err && value != 0) fail("rst_n: a read with PSLVERR returned data");
      u_s.u_apb.apb_write(RegRoles, 32'h1, err);
      errs += err;
    end
    if (errs != 8) fail($sformatf("rst_n: %0d of 8 accesses during the reset without PSLVERR",
                                  8 - errs));
    for (int j = 0; j < 4; j++) begin
      u_s.ev_in[1] = !u_s.ev_in[1];
      sys_cycles(1'b1, 5);
    end
    sys_cycles(1'b1, 60);
    @(negedge clk_s);
    u_s.rst_n = 1'b1;
    sys_rst_release_cyc = u_s.cycles;
    sys_rst_watch = 1'b0;
    if (sys_rst_bad != 0) fail($sformatf("rst_n: %0d cycles of outputs not idle in reset",
                                         sys_rst_bad));

    // A write in the first pclk cycle after the release starts at R2 and is
    // refused with no effect
    u_s.u_apb.apb_write(RegIrqEnable, 32'h5, first_err);
    sys_pclks(1'b1, 12);
    u_s.u_apb.rd(RegIrqEnable, irq_enable);
    if (!first_err || irq_enable != 0) begin
      fail($sformatf("rst_n: first write after the release err %0d, IRQ_ENABLE %h after it",
                     first_err, irq_enable));
    end

    // Time restarted from 0 in epoch 0 at the release
    u_s.u_apb.rd(RegTimeSecLo, value);
    done_cyc = u_s.cycles;
    t.sec[31:0] = value;
    u_s.u_apb.rd(RegTimeSecHi, value);
    t.sec[47:32] = value[15:0];
    u_s.u_apb.rd(RegTimeNs, value);
    t.ns = value[NsWidth-1:0];
    u_s.u_apb.rd(RegTimeFrac, value);
    t.frac = value[FracWidth-1:0];
    ticks = (longint'(t.ns) * 65536 + longint'(t.frac)) / longint'(PeriodLsb);
    if (t.sec != 0 || value[23:16] != 0 ||
        (longint'(t.ns) * 65536 + longint'(t.frac)) % longint'(PeriodLsb) != 0 ||
        ticks > done_cyc - sys_rst_release_cyc || ticks < done_cyc - sys_rst_release_cyc - 40) begin
      fail($sformatf("rst_n: time %0d s %0d ns %0d frac epoch %0d read %0d cycles after release",
                     t.sec, t.ns, t.frac, value[23:16], done_cyc - sys_rst_release_cyc));
    end

    // Registers at their reset values, FIFOs and counters empty
    defaults = '{
        '{12'h000, 32'hFFFF_FFFF, 32'h5754_5443},
        '{12'h004, 32'hFFFF_FFFF, 32'h0001_0000},
        '{12'h00C, 32'hFFFF_FFFF, 32'h0000_0000},
        '{12'h010, 32'hFFFF_FFFF, 32'h0000_0000},
        '{12'h014, 32'hFFFF_FFFF, 32'd17},
        '{12'h018, 32'hFFFF_FFFF, 32'h0008_0000},
        '{12'h01C, 32'hFFFF_FFFF, 32'd1_000_000},
        '{12'h020, 32'hFFFF_FFFF, 32'h0001_0410},
        '{12'h024, 32'hFFFF_FFFF, {16'h0, 8'd255, 8'(avg)}},
        '{12'h028, 32'hFF01_F7C3, 32'h0000_0003},
        '{12'h040, 32'hFFFF_FFFF, 32'h0},
        '{12'h044, 32'hFFFF_FFFF, 32'h0},
        '{12'h048, 32'hFFFF_FFFF, 32'h0},
        '{12'h050, 32'hFFFF_FFFF, 32'h0},
        '{12'h054, 32'hFFFF_FFFF, 32'h0},
        '{12'h058, 32'hFFFF_FFFF, 32'h0},
        '{12'h080, 32'hFFFF_FFFF, 32'h0000_0000},
        '{12'h084, 32'hFFFF_FFFF, 32'h0007_6D60},
        '{12'h088, 32'hFFFF_FFFF, 32'h0003_BAAB},
        '{12'h08C, 32'hFFFF_FFFF, 32'h0007_D555},
        '{12'h090, 32'hFFFF_FFFF, 32'h0010_0000},
        '{12'h094, 32'hFFFF_FFFF, 32'h0080_0000},
        '{12'h098, 32'hFFFF_FFFF, 32'h0000_0800},
        '{12'h09C, 32'hFFFF_FFFF, 32'h0000_4000},
        '{12'h0A0, 32'hFFFF_FFFF, 32'h0003_0000},
        '{12'h0A4, 32'hFFFF_FFFF, 32'h0404_1003},
        '{12'h0A8, 32'hFFFF_FFFF, 32'd8},
        '{12'h0AC, 32'hFFFF_FFFF, 32'h0008_0000},
        '{12'h0B0, 32'hFFFF_FFFF, 32'h0008_0000},
        '{12'h0B4, 32'hFFFF_FFFF, 32'h8000_0000},
        '{12'h0B8, 32'hFFFF_FFFF, 32'h0},
        '{12'h0BC, 32'hFFFF_FFFF, 32'h0},
        '{12'h0D0, 32'hFFFF_FFFF, 32'h0},
        '{12'h0D8, 32'hFFFF_FFFF, 32'h0},
        '{12'h0E0, 32'hFFFF_FFFF, 32'h0},
        '{12'h0E4, 32'hFFFF_FFFF, 32'h0},
        '{12'h0E8, 32'hFFFF_FFFF, 32'h0},
        '{12'h0EC, 32'hFFFF_FFFF, 32'h0000_1000},
        '{12'h0F0, 32'hFFFF_FFFF, 32'd53333},
        '{12'h0F4, 32'hFFFF_FFFF, 32'h55},
        '{12'h0F8, 32'hFFFF_FFFF, 32'd429_497},
        '{12'h0FC, 32'hFFFF_FFFF, 32'h0004_0000},
        '{12'h100, 32'hFFFF_FFFF, 32'h0},
        '{12'h10C, 32'hFFFF_FFFF, 32'h0},
        '{12'h12C, 32'hFFFF_FFFF, 32'h0},
        '{12'h200, 32'hFFFF_FFFF, 32'h0},
        '{12'h220, 32'hFFFF_FFFF, 32'h0},
        '{12'h240, 32'hFFFF_FFFF, 32'h0},
        '{12'h260, 32'hFFFF_FFFF, 32'h0}
    };
    for (int j = 0; j < 8; j++) defaults.push_back('{12'h180 + 12'(4 * j), 32'hFFFF_FFFF, 32'h0});
    defaults.push_back('{12'h1AC, 32'hFFFF_FFFF, 32'h0});
    foreach (defaults[i]) begin
      sys_expect_reg(1'b1, defaults[i].addr, defaults[i].mask, defaults[i].value,
                     $sformatf("rst_n: register %h", defaults[i].addr));
    end

    // The receive side kept its links through the reset
    if (sys_link_falls != falls) fail("rst_n: a receive link fell with the clk reset alone");
    sys_cycles(1'b1, 400);
    $display("rst_n: %0d pass-through cycles checked after the release, %0d wrong",
             sys_pass_checked, sys_pass_bad);
    if (sys_pass_bad != 0 || sys_pass_checked < 300) fail("rst_n: transmit pass-through broken");
    sys_rst_release_cyc = -1;
    u_s.u_apb.wr(RegIrqEnable, 32'h0);
    configure_node(1'b1, 0);
    wait_truth(2, 300_000);
  endtask

  task automatic test_reset_each_domain();
    /*verilator no_inline_task*/
    watchdog_cycles = 4_000_000;
    quiet_clocks();
    u_s.u_vcxo.start_ppm = 0.3;
    xport = 0;
    setup_links(0, 2_000_000_000, 2_000_000_000, 1'b1);
    calib_from_links(0);
    release_resets();
    configure_node(1'b0, 0);
    configure_node(1'b1, 0);
    wait_link(0, 200_000);
    wait_link(1, 200_000);
    for (int id = 0; id < 4; id++) tr_set(id, 30, 1'b0);
    sys_rx_watch[0] = 1'b1;
    sys_rx_watch[1] = 1'b1;
    wait_phase_valid(0, 400_000);
    wait_truth(2, 400_000);

    reset_apb_alone();
    reset_helper_alone();
    reset_receive_alone(0, 1);
    wait_truth(2, 200_000);
    reset_receive_alone(1, 0);
    wait_truth(2, 4 * SysIntervalCycles);
    check_traffic(1, 1);
    check_traffic(2, 1);
    check_traffic(3, 1);
    reset_local_alone();
    $display("receive outputs checked in %0d cycles with the link down, %0d not zero",
             reset_rx_down_cycles, sys_rx_bad);
    if (sys_rx_bad != 0) fail("user receive outputs not zero with the link down");
    if (reset_rx_down_cycles < 400) fail("too few cycles with the link down were checked");
    check_traffic(0, 1);
  endtask

  // ===========================================================================
  // collisions: steps, calibration commit, roles, FIFO push and pop
  // ===========================================================================

  // Slave epoch changes after a cycle, by kind: the servo's (about 1 s) and
  // the register's (amount 0)
  task automatic sys_steps_since(longint cyc, output int unsigned servo, output int unsigned reg0,
                                 output longint servo_cyc, output longint reg_cyc);
    /*verilator no_inline_task*/
    servo = 0;
    reg0 = 0;
    servo_cyc = 0;
    reg_cyc = 0;
    foreach (sys_step_cyc[j]) begin
      if (sys_step_cyc[j] > cyc) begin
        if (sys_step_amount[j] > 1.0e12 || sys_step_amount[j] < -1.0e12) begin
          servo++;
          servo_cyc = sys_step_cyc[j];
        end else begin
          reg0++;
          reg_cyc = sys_step_cyc[j];
        end
      end
    end
  endtask

  task automatic sys_collide_steps();
    /*verilator no_inline_task*/
    bit          got;
    longint      l_s;
    longint      l_r;
    longint      shift;
    longint      p;
    longint      target;
    logic [31:0] cmd;
    logic [31:0] irqs;
    int unsigned n_servo;
    int unsigned n_reg;
    longint      c_servo;
    longint      c_reg;
    int unsigned collided;
    int unsigned reg_refused;
    u_s.u_apb.wr(RegRuns, 32'h0104_1003);
    sys_wait(5, 30 * SysIntervalCycles, got, int'(SERVO_PHASE));
    if (!got) begin
      fail("steps: PHASE not reached");
      return;
    end

    // Servo latency from its large record to the applied step
    wait_recs(1, 3 * SysIntervalCycles);
    u_m.u_apb.tt_step(1, 0, 1'b0);
    p = u_s.cycles;
    while (u_s.cycles - p < 6 * SysIntervalCycles) begin
      sys_steps_since(p, n_servo, n_reg, c_servo, c_reg);
      if (n_servo != 0) break;
      @(posedge clk_s);
    end
    if (n_servo == 0) begin
      fail("steps: the servo did not step after the master's step");
      return;
    end
    l_s = c_servo - sys_last_large_cyc;

    // Register latency from the STEP_CMD write call to the applied step
    for (int j = 0; j < 4; j++) u_s.u_apb.wr(RegStepSecLo + 12'(4 * j), 32'h0);
    l_r = 0;
    for (int j = 0; j < 4; j++) begin
      wait_recs(1, 3 * SysIntervalCycles);
      sys_cycles(1'b1, 3000 + 7 * j);
      p = u_s.cycles;
      u_s.u_apb.wr(RegStepCmd, 32'h1);
      sys_cycles(1'b1, 200);
      sys_steps_since(p, n_servo, n_reg, c_servo, c_reg);
      if (n_reg != 1) begin
        fail($sformatf("steps: %0d register steps applied for one write", n_reg));
        return;
      end
      l_r += c_reg - p;
    end
    l_r = l_r / 4;
    $display("steps: servo step %0d cycles after its record, register step %0d after the write",
             l_s, l_r);

    // Aim the register step at the servo's, closing in on the measured miss
    collided = 0;
    reg_refused = 0;
    shift = 0;
    for (int attempt = 0; attempt < 8 && collided < 3; attempt++) begin
      wait_recs(1, 4 * SysIntervalCycles);
      sys_cycles(1'b1, 4 * SysIntervalCycles);
      wait_recs(1, 4 * SysIntervalCycles);
      p = sys_last_rec_cyc;
      u_s.u_apb.wr(RegIrqStatus, 32'h1 << IrqStepRefused);
      u_m.u_apb.tt_step(1, 0, 1'b0);
      target = p + SysIntervalCycles + l_s - l_r + shift;
      while (u_s.cycles < target) @(posedge clk_s);
      u_s.u_apb.wr(RegStepCmd, 32'h1);
      sys_cycles(1'b1, 200);
      u_s.u_apb.rd(RegStepCmd, cmd);
      sys_steps_since(p, n_servo, n_reg, c_servo, c_reg);
      if (n_servo == 1 && n_reg == 1) begin
        $display("steps: attempt %0d missed, servo step at %0d, register at %0d", attempt,
                 c_servo - p, c_reg - p);

        // A register step before the record frees its exchange: aim later
        if (c_servo - c_reg > 2000) shift += 100;
        else shift += c_servo - c_reg;
        if (cmd[2:0] != 3'b100) fail($sformatf("steps: STEP_CMD %h after an applied step", cmd));
      end else if (n_servo == 1 && n_reg == 0) begin
        collided++;
        reg_refused++;
        u_s.u_apb.rd(RegIrqStatus, irqs);
        $display("steps: attempt %0d collided, register step refused", attempt);
        if (cmd[2:0] != 3'b010) fail($sformatf("steps: STEP_CMD %h, the register step was %s", cmd,
                                               "refused"));
        if (!irqs[IrqStepRefused]) fail("steps: no step_refused interrupt");
      end else if (n_servo == 0 && n_reg == 1) begin
        collided++;
        $display("steps: attempt %0d collided, servo step refused, register step taken", attempt);
        if (cmd[2:0] != 3'b100) fail($sformatf("steps: STEP_CMD %h after an applied step", cmd));
        while (u_s.cycles - p < 8 * SysIntervalCycles) begin
          sys_steps_since(p, n_servo, n_reg, c_servo, c_reg);
          if (n_servo != 0) break;
          @(posedge clk_s);
        end
        if (n_servo == 0) fail("steps: the servo did not step again after its refusal");
      end else begin
        fail($sformatf("steps: attempt %0d gave %0d servo and %0d register steps, STEP_CMD %h",
                       attempt, n_servo, n_reg, cmd));
      end
    end
    $display("steps: %0d collisions, %0d with the register step refused", collided, reg_refused);
    if (collided == 0) fail("steps: no collision produced");
    if (absr(sys_true_offset_ps()) > 1.0e6) begin
      wait_recs(4, 8 * SysIntervalCycles);
      if (absr(sys_true_offset_ps()) > 1.0e6) fail("steps: slave not back on the master's time");
    end
    u_s.u_apb.wr(RegRuns, 32'h0404_1003);
  endtask

  // Commit aimed into the computation of the next record
  task automatic sys_collide_commit();
    /*verilator no_inline_task*/
    longint      p;
    longint      target;
    longint      l_w;
    wtt_calib_t  old_cal;
    wtt_calib_t  new_cal;
    ref_result_t e_old;
    ref_result_t e_new;
    wtt_xrec_t   r;
    longint      start;
    check_truth = 1'b0;
    old_cal = cal_s[0];
    new_cal = old_cal;
    new_cal.rx_fixed = old_cal.rx_fixed + 32'd200_000;
    new_cal.alpha = old_cal.alpha + 32'sd4_000_000;
    u_s.u_apb.wr(RegCalBase + CalRxFixed, new_cal.rx_fixed);
    u_s.u_apb.wr(RegCalBase + CalAlpha, new_cal.alpha);

    // Write latency to the active set
    wait_recs(1, 4 * SysIntervalCycles);
    sys_cycles(1'b1, 2000);
    start = u_s.cycles;
    u_s.u_apb.wr(RegCalBase + CalTxFixed, old_cal.tx_fixed);
    l_w = u_s.cycles - start;
    wait_recs(1, 4 * SysIntervalCycles);
    p = sys_last_rec_cyc;
    target = p + SysIntervalCycles - 320 - l_w;
    while (u_s.cycles < target) @(posedge clk_s);
    u_s.u_apb.wr(RegCalBase + CalCommit, 32'h1);
    wait_recs(1, 4 * SysIntervalCycles);
    r = recs[$];
    cal_s[0] = new_cal;
    p = sys_last_rec_cyc;
    $display("commit: active set changed %0d cycles before the record was published",
             p - sys_cal_cyc);
    if (p - sys_cal_cyc < 8 || p - sys_cal_cyc > 616) begin
      fail("commit: not placed inside a computation (aim missed)");
    end
    e_old = compute(r.t1, r.t2, r.t3, r.t4, old_cal, rtt_max_ns);
    e_new = compute(r.t1, r.t2, r.t3, r.t4, new_cal, rtt_max_ns);
    if (sys_abs64(r.offset - e_old.offset) > 1 || sys_abs64(r.offset - e_new.offset) <= 1) begin
      fail($sformatf("commit: record offset %0d, old set gives %0d, new set %0d", r.offset,
                     e_old.offset, e_new.offset));
    end
    wait_recs(1, 4 * SysIntervalCycles);
    r = recs[$];
    e_new = compute(r.t1, r.t2, r.t3, r.t4, new_cal, rtt_max_ns);
    if (sys_abs64(r.offset - e_new.offset) > 1) fail("commit: next record not on the new set");

    // Back to the matching calibration, between two computations
    wait_recs(1, 4 * SysIntervalCycles);
    u_s.u_apb.tt_set_calib(0, old_cal.tx_fixed, old_cal.rx_fixed, old_cal.alpha);
    cal_s[0] = old_cal;
  endtask

  // Role writes while the slave port runs
  task automatic sys_collide_roles();
    /*verilator no_inline_task*/
    logic [31:0] roles_before;
    logic [31:0] value;
    logic        err;
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int unsigned entries;
    int unsigned recs0;
    u_s.u_apb.rd(RegRoles, roles_before);
    read_counts(1'b1, 0, c0);
    entries = sys_holdover_entries;
    recs0 = recs_seen;
    u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_SLAVE, err);
    if (!err) fail("roles: both SLAVE accepted");
    u_s.u_apb.apb_write(RegRoles, 32'hE, err);
    if (!err) fail("roles: a field of 3 accepted");
    u_s.u_apb.apb_write(RegRoles, 32'h7, err);
    if (!err) fail("roles: a port 0 field of 3 accepted");
    u_s.u_apb.rd(RegRoles, value);
    if (value != roles_before) fail($sformatf("roles: refused writes changed ROLES to %h", value));
    u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_DISABLED, err);
    if (err) fail("roles: rewrite of the same roles refused");
    u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_MASTER, err);
    if (err) fail("roles: SLAVE, MASTER refused");
    wait_recs(3, 5 * SysIntervalCycles);
    read_counts(1'b1, 0, c1);
    if (c1[CountFreed] != c0[CountFreed]) fail("roles: writes that kept port 0 freed its entries");
    if (sys_holdover_entries != entries) fail("roles: writes that kept port 0 gave HOLDOVER");
    u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_DISABLED, err);
  endtask

  // A role write that takes the slave port away frees its entries and gives
  // HOLDOVER; the slave role back leaves it
  task automatic sys_collide_role_loss();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic        err;
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    read_counts(1'b1, 0, c0);
    wait_marker(0, 6, 3 * SysIntervalCycles);
    sys_cycles(1'b1, 40);
    u_s.u_apb.tt_set_roles(ROLE_DISABLED, ROLE_DISABLED, err);
    if (err) fail("role loss: DISABLED, DISABLED refused");
    sys_cycles(1'b1, 100);
    sys_status(status);
    if (!status[8] || status[14:12] != 3'(SERVO_HOLDOVER) || status[7:6] != 2'b00) begin
      fail($sformatf("role loss: STATUS %h, expected HOLDOVER with the lock flags low", status));
    end
    read_counts(1'b1, 0, c1);
    check_count_delta("freed", c0[CountFreed], c1[CountFreed], 1);
    u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_DISABLED, err);
    if (err) fail("role loss: SLAVE, DISABLED refused");
    sys_cycles(1'b1, 100);
    sys_status(status);
    if (status[8] || !(status[14:12] inside {3'(SERVO_FREQ), 3'(SERVO_STEP)}) ||
        status[6] != (status[14:12] == 3'(SERVO_STEP))) begin
      fail($sformatf("role loss: STATUS %h after the slave role came back", status));
    end
  endtask

  // STEP_CMD of 3 and DAC_MANUAL while the servo runs
  task automatic sys_collide_registers();
    /*verilator no_inline_task*/
    logic [31:0] cmd_old;
    logic [31:0] value;
    logic        err;
    logic [7:0]  epoch;
    int unsigned manual_seen;
    u_s.u_apb.rd(RegStepCmd, cmd_old);
    epoch = now_s.epoch;
    u_s.u_apb.apb_write(RegStepCmd, 32'h3, err);
    if (!err) fail("registers: STEP_CMD of 3 accepted");
    sys_cycles(1'b1, 40);
    u_s.u_apb.rd(RegStepCmd, value);
    if (value != cmd_old) fail($sformatf("registers: STEP_CMD %h after a refused write, was %h",
                                         value, cmd_old));
    if (now_s.epoch != epoch) fail("registers: a refused STEP_CMD stepped the time");

    // The manual word is stored and left alone while SERVO_EN is set
    u_s.u_apb.wr(RegDacManual, 32'h12345);
    manual_seen = 0;
    for (int j = 0; j < 4000; j++) begin
      @(negedge clk_s);
      if (u_s.dac_word == 20'h12345) manual_seen++;
    end
    u_s.u_apb.rd(RegDacManual, value);
    if (value != 32'h12345) fail($sformatf("registers: DAC_MANUAL reads %h", value));
    u_s.u_apb.rd(RegDacWord, value);
    if (manual_seen != 0 || value == 32'h12345) fail("registers: the word took DAC_MANUAL");
    u_s.u_apb.wr(RegDacManual, 32'h80000);
  endtask

  // A register step on the master while its slew runs: the deviations add up
  // to the slew total plus the step
  task automatic sys_collide_slew_step();
    /*verilator no_inline_task*/
    localparam longint Total = 300_000;
    localparam longint Amount = 200_000;
    longint      c0;
    longint      c1;
    wide_t       t0;
    wide_t       t1;
    wide_t       deviation;
    logic [31:0] status;
    logic [31:0] cmd;
    u_m.u_apb.wr(RegStepSecLo, 32'h0);
    u_m.u_apb.wr(RegStepSecHi, 32'h0);
    u_m.u_apb.wr(RegStepSubLo, 32'(Amount));
    u_m.u_apb.wr(RegStepSubHi, 32'h0);
    u_m.u_apb.wr(RegSlewRate, 32'd1000);
    @(negedge clk_m);
    c0 = u_m.cycles;
    t0 = to_lsb(now_m.value);
    u_m.u_apb.wr(RegSlewTotal, 32'(Total));
    u_m.u_apb.wr(RegStepCmd, 32'h1);
    u_m.u_apb.rd(RegStatus, status);
    if (!status[16]) fail("slew and step: the slew ended before the step");
    sys_cycles(1'b0, 600);
    u_m.u_apb.rd(RegStatus, status);
    u_m.u_apb.rd(RegStepCmd, cmd);
    if (status[16] || cmd[2:0] != 3'b100) begin
      fail($sformatf("slew and step: STATUS %h STEP_CMD %h at the end", status, cmd));
    end
    @(negedge clk_m);
    c1 = u_m.cycles;
    t1 = to_lsb(now_m.value);
    deviation = t1 - t0 - wide_t'(c1 - c0) * wide_t'(PeriodLsb);
    $display("slew and step: time moved %0d LSB beyond its periods, expected %0d", deviation,
             Total + Amount);
    if (deviation != wide_t'(Total + Amount)) fail("slew and step: amounts lost or doubled");
  endtask

  // Push and pop in one cycle with room in the FIFO: pushes every cycle for
  // six cycles, placed around the pop at a sweep of offsets
  task automatic sys_ev_push_pop_room(bit node, int unsigned i);
    /*verilator no_inline_task*/
    logic           valid;
    wtt_event_cap_t cap;
    sys_ev_t        head;
    for (int offset = 0; offset < 36; offset += 4) begin
      sys_ev_toggle(node, i);
      sys_cycles(node, 10);
      head = sys_ev_pend[node][i].pop_front();
      fork
        begin
          sys_cycles(node, offset);
          repeat (6) sys_ev_toggle(node, i);
        end
        sys_ev_pop(node, i, valid, cap);
      join
      sys_cycles(node, 10);
      if (!valid) fail($sformatf("push and pop with room, offset %0d: the pop found nothing",
                                 offset));
      else void'(sys_ev_match(node, head, cap, "push and pop with room: popped head"));
      sys_ev_drain(node, i, $sformatf("push and pop with room, offset %0d", offset));
    end
  endtask

  // +STEPPED_LOCK=1 sets the master's time 1 s ahead at link-up. The first
  // valid record then steps the slave, and PHASE_LOCK follows within a few
  // tens of intervals instead of a slow pull-in from up to 3 ns.
  task automatic test_collisions();
    /*verilator no_inline_task*/
    int unsigned modes[NumEvents];
    bit          got;
    int unsigned stepped;
    watchdog_cycles = 14 * SysCyclesPerMs;
    sys_loop_up(0, 0.6, 1'b1, 64'd500_000_000);
    if ($value$plusargs("STEPPED_LOCK=%d", stepped) && stepped != 0) begin
      u_m.u_apb.tt_step(1, 0, 1'b0);
    end
    sys_wait(1, 400 * SysIntervalCycles, got);
    if (!got) fail("collisions: no PHASE_LOCK before the collisions");
    check_truth = 1'b0;
    sys_collide_roles();
    sys_collide_commit();
    sys_collide_steps();
    sys_collide_registers();
    sys_collide_slew_step();
    sys_collide_role_loss();
    modes = '{3, 3, 3, 3};
    sys_ev_config(1'b1, modes, 1'b1);
    sys_ev_push_pop_full(1'b1, 1);
    sys_ev_push_pop_room(1'b1, 2);
  endtask

  // ===========================================================================
  // build_options: what each shipped build shows at its ports and registers
  // ===========================================================================

  localparam logic [AddrWidth-1:0] OptRegFreq0 = 12'h038;
  localparam logic [AddrWidth-1:0] OptRegFreq1 = 12'h03C;

  // Outputs of left-out features on both nodes, in every cycle of the test
  bit          options_watch;
  int unsigned options_idle_checked;
  int unsigned options_idle_bad;

  initial begin
    options_watch = 1'b0;
    options_idle_checked = 0;
    options_idle_bad = 0;
  end

  function automatic void options_idle_check(bit node);
    bit bad;
    bad = 1'b0;
    if (!Port1En) begin
      if (node) begin
        bad |= pcs_tx_data_s[1] != 0 || pcs_tx_k_s[1] != 0 || user_rx_link_up_s[1];
        bad |= user_rx_data_s[1] != 0 || user_rx_k_s[1] != 0;
      end else begin
        bad |= pcs_tx_data_m[1] != 0 || pcs_tx_k_m[1] != 0 || user_rx_link_up_m[1];
        bad |= user_rx_data_m[1] != 0 || user_rx_k_m[1] != 0;
      end
    end
    if (!PpsEn) begin
      if (node) bad |= u_s.pps_out || u_s.pps_delay_code != 0;
      else bad |= u_m.pps_out || u_m.pps_delay_code != 0;
    end
    options_idle_checked++;
    if (bad) begin
      options_idle_bad++;
      if (options_idle_bad <= 4) begin
        fail($sformatf("%s node: an output of a left-out feature is not idle",
                       node ? "slave" : "master"));
      end
    end
  endfunction

  always @(negedge clk_m) if (options_watch) options_idle_check(1'b0);
  always @(negedge clk_s) if (options_watch) options_idle_check(1'b1);

  // Write and read back a register of a left-out feature
  task automatic sys_absent_reg(bit node, logic [AddrWidth-1:0] addr, string what);
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic        err;
    sys_access(node, addr, 1'b1, 32'h5A5A_0F0F, value, err);
    if (err) fail($sformatf("%s: write to the left-out register %h gave PSLVERR", what, addr));
    sys_access(node, addr, 1'b0, 32'h0, value, err);
    if (err || value != 0) fail($sformatf("%s: left-out register %h reads %h err %0d", what, addr,
                                          value, err));
  endtask

  task automatic sys_expect_reg(bit node, logic [AddrWidth-1:0] addr, logic [31:0] mask,
                                logic [31:0] expected, string what);
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic        err;
    sys_access(node, addr, 1'b0, 32'h0, value, err);
    if (err || (value & mask) != expected) begin
      fail($sformatf("%s node: %s reads %h (mask %h) err %0d, expected %h",
                     node ? "slave" : "master", what, value, mask, err, expected));
    end
  endtask

  task automatic test_build_options();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] features;
    logic        err;
    int unsigned avg_reset;
    int unsigned rises;
    bit          got;
    watchdog_cycles = (Log2N > 10) ? 1_400_000 : 700_000;
    options_watch = 1'b1;
    features = {20'h0, 4'(Log2N), 5'h0, EventsEn, PpsEn, Port1En};
    avg_reset = (15 - Log2N > 7) ? 7 : 15 - Log2N;
    $display("build: Port1En %0d PpsEn %0d EventsEn %0d DdmtdLog2N %0d", Port1En, PpsEn, EventsEn,
             Log2N);

    // Links run on both ports, so a left-out port sees live inputs
    quiet_clocks();
    u_s.u_vcxo.start_ppm = 0.2;
    xport = 0;
    setup_links(0, 1_000_000_000, 1_000_000_000, 1'b1);
    calib_from_links(0);
    release_resets();
    for (int id = 0; id < 4; id++) tr_set(id, 30, 1'b0);

    // Reset values that depend on the build
    for (int n = 0; n < 2; n++) begin
      sys_expect_reg(n[0], RegFeatures, '1, features, "FEATURES");
      sys_expect_reg(n[0], RegDdmtdCfg, '1, {16'h0, 8'd255, 8'(avg_reset)}, "DDMTD_CFG");
      sys_expect_reg(n[0], RegEventCfg, '1, EventsEn ? 32'h55 : 32'h0, "EVENT_CFG");
      sys_expect_reg(n[0], RegPpsCfg, '1, PpsEn ? 32'd53333 : 32'd0, "PPS_CFG");
      sys_expect_reg(n[0], RegId, '1, IdValue, "ID");
    end

    // Port 0 exchanges, port 1 link alone
    configure_node(1'b0, 0);
    configure_node(1'b1, 0);
    wait_link(0, 200_000);
    if (Port1En) wait_link(1, 200_000);
    wait_phase_valid(0, 400_000);
    wait_truth(3, 400_000);

    // Port 1
    if (!Port1En) begin
      for (int j = 0; j < 7; j++) begin
        sys_absent_reg(1'b1, RegCalBase + RegCalStride + 12'(4 * j), "Port1En 0");
      end
      for (int j = 0; j < NumCounts; j++) begin
        sys_absent_reg(1'b1, RegCountBase + RegCountStride + 12'(4 * j), "Port1En 0");
      end
      u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_MASTER, err);
      if (err) fail("Port1En 0: ROLES write with a port 1 role gave PSLVERR");
      sys_expect_reg(1'b1, RegRoles, '1, {28'h0, ROLE_DISABLED, ROLE_SLAVE}, "ROLES");
      for (int n = 0; n < 2; n++) begin
        sys_expect_reg(n[0], RegStatus, 32'h2A, 32'h0, "STATUS port 1 bits");
        sys_expect_reg(n[0], RegPhase, 32'h3FFF_0000, 32'h0, "PHASE port 1");
        sys_expect_reg(n[0], OptRegFreq1, '1, 32'h0, "FREQ1");
        sys_expect_reg(n[0], RegIrqStatus, (32'h1 << (IrqLinkUp + 1)) | (32'h1 << (IrqLinkDown + 1)),
                       32'h0, "IRQ_STATUS port 1 bits");
      end
    end else begin
      u_s.u_apb.wr(RegCalBase + RegCalStride + CalRxFixed, 32'h1234);
      sys_expect_reg(1'b1, RegCalBase + RegCalStride + CalRxFixed, '1, 32'h1234,
                     "port 1 CAL_RX_FIXED");
      for (int n = 0; n < 2; n++) sys_expect_reg(n[0], RegStatus, 32'h3, 32'h3, "STATUS link_up");
    end
    for (int n = 0; n < 2; n++) sys_expect_reg(n[0], RegStatus, 32'h15, 32'h15, "STATUS port 0 bits");

    // PPS: a counted second gives a pulse of the programmed width
    u_m.u_apb.wr(RegIrqStatus, '1);
    u_m.u_apb.wr(RegPpsCfg, 32'd7);
    u_m.u_apb.wr(RegCtrl, 32'h2);
    sys_expect_reg(1'b0, RegCtrl, '1, PpsEn ? 32'h2 : 32'h0, "CTRL with PPS_EN written");
    sys_expect_reg(1'b0, RegPpsCfg, '1, PpsEn ? 32'd7 : 32'd0, "PPS_CFG");
    rises = 0;
    u_m.u_apb.tt_step(9, longint'(LsbPerSec) - 30 * longint'(PeriodLsb), 1'b1);
    for (int j = 0; j < 200; j++) begin
      @(posedge clk_m);
      if (u_m.pps_out) rises++;
    end
    if (rises != (PpsEn ? 7 : 0)) fail($sformatf("pps_out high %0d cycles, expected %0d", rises,
                                                 PpsEn ? 7 : 0));
    sys_expect_reg(1'b0, RegIrqStatus, 32'h1 << IrqPps, PpsEn ? 32'h1 << IrqPps : 32'h0,
                   "IRQ_STATUS pps bit");
    u_m.u_apb.wr(RegCtrl, 32'h0);
    if (!PpsEn) sys_absent_reg(1'b0, RegPpsCfg, "PpsEn 0");

    // Events: one edge on every input
    u_m.u_apb.wr(RegEventCfg, 32'hFF);
    u_m.u_apb.wr(RegCtrl, 32'h4);
    sys_expect_reg(1'b0, RegCtrl, '1, EventsEn ? 32'h4 : 32'h0, "CTRL with EVENTS_EN written");
    sys_expect_reg(1'b0, RegEventCfg, '1, EventsEn ? 32'hFF : 32'h0, "EVENT_CFG");
    u_m.ev_in = '1;
    sys_cycles(1'b0, 20);
    for (int i = 0; i < NumEvents; i++) begin
      sys_expect_reg(1'b0, RegEventBase + 12'(i) * RegEventStride + EvStatus, '1,
                     EventsEn ? 32'h1 : 32'h0, $sformatf("EVENT_STATUS %0d", i));
    end
    sys_expect_reg(1'b0, RegIrqStatus, 32'hFF, EventsEn ? 32'h0F : 32'h0, "IRQ_STATUS event bits");
    if (!EventsEn) begin
      for (int i = 0; i < NumEvents; i++) begin
        for (int j = 0; j < 5; j++) begin
          sys_absent_reg(1'b0, RegEventBase + 12'(i) * RegEventStride + 12'(4 * j), "EventsEn 0");
        end
      end
      sys_absent_reg(1'b0, RegEventCfg, "EventsEn 0");
    end
    u_m.u_apb.wr(RegCtrl, 32'h0);

    // The servo reaches its phase loop; the master's jump above asks for a step
    sys_servo_config(14);
    u_s.u_apb.tt_enable(32'h1);
    got = 1'b0;
    for (int j = 0; j < 400 && !got; j++) begin
      u_s.u_apb.rd(RegStatus, value);
      got = value[14:12] == 3'(SERVO_PHASE);
      sys_cycles(1'b1, 1000);
    end
    if (!got) fail($sformatf("servo not in PHASE (STATUS %h)", value));
    wait_truth(2, 200_000);
    if (!Port1En || !PpsEn) begin
      $display("build: outputs of left-out features idle in %0d node cycles", options_idle_checked);
    end
    options_watch = 1'b0;
  endtask
