// =============================================================================
// wtt_tests_fault.svh : directed single-fault tests by name
// =============================================================================

  // ===========================================================================
  // Port watchers
  // ===========================================================================

  int unsigned ft_core_words_m;
  int unsigned ft_core_words_s;
  longint      ft_aligned_fs;
  longint      ft_link_up_fs;
  logic        ft_aligned_q;
  logic        ft_link_up_q;

  initial begin
    ft_core_words_m = 0;
    ft_core_words_s = 0;
    ft_aligned_fs   = 0;
    ft_link_up_fs   = 0;
    ft_aligned_q    = 1'b0;
    ft_link_up_q    = 1'b0;
  end

  function automatic bit ft_core_start(logic [15:0] data, logic [1:0] k);
    return k == 2'b01 && data[7:0] == CharK28p5 && data[15:12] == CoreTypeHigh;
  endfunction

  // Core words leaving either node on any port
  always @(posedge clk_m) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (ft_core_start(pcs_tx_data_m[p], pcs_tx_k_m[p])) ft_core_words_m++;
    end
  end

  always @(posedge clk_s) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (ft_core_start(pcs_tx_data_s[p], pcs_tx_k_s[p])) ft_core_words_s++;
    end
  end

  // Rising edges of the slave's PCS alignment and link up on port 0
  always @(posedge rx_clk_s[0]) begin
    if (pcs_rx_aligned_s[0] && !ft_aligned_q) ft_aligned_fs = longint'($time);
    if (user_rx_link_up_s[0] && !ft_link_up_q) ft_link_up_fs = longint'($time);
    ft_aligned_q = pcs_rx_aligned_s[0];
    ft_link_up_q = user_rx_link_up_s[0];
  end

  // ===========================================================================
  // link_idle_roles: no core word without a role, link up behind frames
  // ===========================================================================

  task automatic test_link_idle_roles();
    /*verilator no_inline_task*/
    longint up_cycles;
    longint limit_cycles;
    watchdog_cycles = 400_000;
    setup_links(0, 2_000_000_000, 2_000_000_000, 1'b1);
    release_resets();
    for (int p = 0; p < NumPorts; p++) wait_link(p, 100_000);
    wait_cycles(20_000);
    if (ft_core_words_m != 0 || ft_core_words_s != 0) begin
      fail($sformatf("core words sent with every role DISABLED: %0d by the master, %0d by the slave",
                     ft_core_words_m, ft_core_words_s));
    end

    // Back-to-back frames of maximum length, one IDLE word between them.
    // Link up needs a word that starts with K28.5 and up_run clean words
    // from there, so it comes at most one frame after alignment.
    tr_set(0, 1000, 1'b1, 1);
    wait_cycles(3_000);
    limit_cycles = 2 * (g_link[0].u_tr_ms.MaxFrameWords + 1 + 16) + 20;
    for (int i = 0; i < 4; i++) begin
      lk_realign(0, 16);
      wait_link(0, 100_000);

      // The watcher samples on the slave's rx clock, a few edges behind wait_link
      wait_cycles(4);
      up_cycles = (ft_link_up_fs - ft_aligned_fs) / PeriodFs;
      $display("realign %0d: link up %0d rx cycles after alignment", i, up_cycles);
      if (ft_link_up_fs <= ft_aligned_fs || up_cycles > limit_cycles) begin
        fail($sformatf("link up %0d cycles after alignment behind frames, limit %0d", up_cycles,
                       limit_cycles));
      end
      wait_cycles(1_000 + $urandom % 1_000);
    end
    if (ft_core_words_m != 0 || ft_core_words_s != 0) fail("core words sent without a role");
  endtask

  // ===========================================================================
  // regs_read_clear: reads change nothing, a counter write clears its own
  // ===========================================================================

  task automatic test_regs_read_clear();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] again;
    logic [31:0] down[NumPorts];
    logic [31:0] start[NumPorts];
    watchdog_cycles = 400_000;
    setup_links(0, 2_000_000_000, 2_000_000_000, 1'b1);
    release_resets();
    for (int p = 0; p < NumPorts; p++) wait_link(p, 100_000);

    // Reads of RW registers
    u_s.u_apb.wr(RegLinkCfg, 32'h0002_0410);
    u_s.u_apb.wr(RegXchgTimeout, 32'd51_234);
    u_s.u_apb.wr(RegRttMax, 32'd765_432);
    for (int i = 0; i < 2; i++) begin
      u_s.u_apb.rd(RegLinkCfg, value);
      if (value != 32'h0002_0410) fail($sformatf("LINK_CFG read %h on read %0d", value, i));
      u_s.u_apb.rd(RegXchgTimeout, value);
      if (value != 32'd51_234) fail($sformatf("XCHG_TIMEOUT read %0d on read %0d", value, i));
      u_s.u_apb.rd(RegRttMax, value);
      if (value != 32'd765_432) fail($sformatf("RTT_MAX read %0d on read %0d", value, i));
    end

    // No event bit while every event FIFO is empty
    u_s.u_apb.wr(RegIrqStatus, 32'hF << IrqEvent);
    wait_cycles(50);
    u_s.u_apb.rd(RegIrqStatus, value);
    if (value[IrqEvent+:4] != 4'h0) begin
      fail($sformatf("IRQ_STATUS event bits %h with every event FIFO empty", value[IrqEvent+:4]));
    end

    // link_down on both ports of the slave, zero after a clearing write, then
    // two on port 0 and one on port 1. The counters are cleared first because
    // in simulation a port whose receive clock starts after its reset is
    // released can count one fall of a random initial link-up level, which
    // silicon, resetting on the level, never shows.
    u_s.u_apb.wr(RegCountBase + 12'(4 * CountLinkDown), 32'h0);
    u_s.u_apb.wr(RegCountBase + RegCountStride + 12'(4 * CountLinkDown), 32'h0);
    for (int p = 0; p < NumPorts; p++) begin
      u_s.u_apb.read_count(p, CountLinkDown, start[p]);
      if (start[p] != 0) fail($sformatf("port %0d link_down %0d after its clearing write", p,
                                        start[p]));
    end
    for (int i = 0; i < 3; i++) begin
      lk_realign((i == 2) ? 2 : 0, 16);
      wait_link((i == 2) ? 1 : 0, 100_000);
      wait_cycles(200);
    end
    for (int p = 0; p < NumPorts; p++) begin
      u_s.u_apb.read_count(p, CountLinkDown, down[p]);
      u_s.u_apb.read_count(p, CountLinkDown, again);
      if (again != down[p]) fail($sformatf("port %0d link_down read %0d then %0d", p, down[p],
                                           again));
      if (down[p] != ((p == 0) ? 2 : 1)) begin
        fail($sformatf("port %0d link_down %0d after %0d falls", p, down[p], (p == 0) ? 2 : 1));
      end
    end

    // Clearing writes, port 0 first
    u_s.u_apb.wr(RegCountBase + 12'(4 * CountLinkDown), 32'hFFFF_FFFF);
    u_s.u_apb.read_count(0, CountLinkDown, value);
    u_s.u_apb.read_count(1, CountLinkDown, again);
    if (value != 0) fail($sformatf("port 0 link_down %0d after its clearing write", value));
    if (again != down[1]) fail($sformatf("port 1 link_down %0d after port 0 was cleared", again));
    u_s.u_apb.wr(RegCountBase + RegCountStride + 12'(4 * CountLinkDown), 32'h0);
    u_s.u_apb.read_count(0, CountLinkDown, value);
    u_s.u_apb.read_count(1, CountLinkDown, again);
    if (value != 0 || again != 0) begin
      fail($sformatf("link_down %0d / %0d after both clearing writes", value, again));
    end
  endtask

  // ===========================================================================
  // xchg_ready_order: ready entries leave in the order they became ready
  // ===========================================================================

  // Exchanges a and b are injected ahead of SYNC n, so the arithmetic takes
  // a while b and then n become ready. b sits in slot 3 and n in a lower
  // slot, so slot order and readiness order disagree.
  task automatic test_xchg_ready_order();
    /*verilator no_inline_task*/
    int unsigned hits;
    xg_setup(64'd1_000_000_000, 32'd4000, 900_000);
    wait_recs(1, 100_000);
    hits = 0;
    for (int t = 0; t < 3; t++) begin
      logic [15:0] n;
      logic [15:0] a;
      logic [15:0] b;
      int          idx;
      int          slot_a;
      longint      rec_a;
      longint      rec_b;
      longint      rec_n;
      do xg_next_sync(n, idx); while (n[1:0] == 2'd3 && errors == 0);
      // New numbers in every trial. Markers are matched on eight bits, so
      // the low bytes stay clear of the live numbers and within 127 ahead of
      // them. The numbers themselves lie behind n, because the master
      // extends a DELAY_REQ marker to a number at most 255 below its own
      // SYNC count and the slave refuses a DELAY_RESP whose number differs
      // from that of the FOLLOW_UP.
      b = n - 16'h00C0 + 16'(t) * 16'h0010 + 16'(2'd3 - n[1:0]);
      slot_a = (n[1:0] == 2'd0) ? 1 : 0;
      a = n - 16'h00C0 + 16'(t) * 16'h0010 + 16'(2'(slot_a) - n[1:0]);
      idx = xg_inject_exchange(idx, b);
      if (idx < 0 || xg_inject_exchange(idx, a) < 0) begin
        fail("no room for two exchanges before SYNC n");
        continue;
      end
      wait_cycles(6_000);
      rec_a = xg_rec_time(a);
      rec_b = xg_rec_time(b);
      rec_n = xg_rec_time(n);
      $display("n %0d: a %0d b %0d, b ready %0d and n ready %0d cycles before a's record", n, a, b,
               xg_cycles(rec_a, xg_last_piece(b)), xg_cycles(rec_a, xg_last_piece(n)));
      if (rec_a < 0 || rec_b < 0 || rec_n < 0) begin
        fail($sformatf("records a %0d, b %0d, n %0d missing", a, b, n));
        continue;
      end
      if (xg_last_piece(b) < xg_last_piece(n) && xg_last_piece(n) < rec_a) hits++;
      else fail("b and n did not both become ready while a was in the arithmetic");
      if (!(rec_a < rec_b && rec_b < rec_n)) begin
        fail($sformatf("records of a, b, n at %0d, %0d, %0d fs, not in readiness order", rec_a,
                       rec_b, rec_n));
      end
    end
    $display("%0d of 3 trials hit the window", hits);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // With run clear only reports whether the name is known
  task automatic run_fault_test(input string name, input bit run, output bit known);
    /*verilator no_inline_task*/
    known = 1'b1;
    case (name)
      "link_idle_roles": if (run) test_link_idle_roles();
      "regs_read_clear": if (run) test_regs_read_clear();
      "xchg_ready_order": if (run) test_xchg_ready_order();
      default: known = 1'b0;
    endcase
  endtask
