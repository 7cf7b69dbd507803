// =============================================================================
// wtt_tests_reset.svh : reset, reset-window and build-option tests by name
// =============================================================================

  // ===========================================================================
  // APB windows around rst_n and presetn, on the slave node
  // ===========================================================================

  // Edge Ek is k pclk periods after the reference edge E0; a reset port
  // changes d after E0, so E1 is F1, R1 or P1
  localparam longint WindowPclkFs = 9_973_000;
  localparam logic [AddrWidth-1:0] WindowReg = 12'h014;
  localparam logic [31:0] WindowRegReset = 32'd17;

  longint window_ref_fs;

  // The test sits at E(-2) when this returns
  task automatic window_reference();
    /*verilator no_inline_task*/
    @(posedge u_s.pclk);
    window_ref_fs = longint'($time) + 2 * WindowPclkFs;
  endtask

  function automatic longint window_edge_now();
    return (longint'($time) - window_ref_fs) / WindowPclkFs;
  endfunction

  function automatic longint window_offset();
    return 64'd200_000 + longint'($urandom % 32'(WindowPclkFs - 64'd400_000));
  endfunction

  // Drive one reset port: 0 rst_n, 1 presetn
  task automatic window_drive(bit apb_reset, bit level);
    /*verilator no_inline_task*/
    if (apb_reset) u_s.presetn = level;
    else u_s.rst_n = level;
  endtask

  // From E(-2): change a reset port at E(change_edge) + d and start one access
  // at E(start); returns the completion edge
  task automatic window_access(bit apb_reset, bit level, int change_edge, int start, bit write,
                               logic [31:0] wdata, output logic [31:0] rdata, output logic err,
                               output longint done_edge);
    /*verilator no_inline_task*/
    longint offset;
    offset = window_offset();
    fork
      begin
        #((change_edge + 2) * WindowPclkFs + offset);
        window_drive(apb_reset, level);
      end
      begin
        repeat (start) @(posedge u_s.pclk);
        u_s.u_apb.access(WindowReg, write, wdata, rdata, err);
        done_edge = window_edge_now();
      end
    join
  endtask

  // Register value once the clk side serves accesses again
  task automatic window_settled_value(output logic [31:0] value);
    /*verilator no_inline_task*/
    repeat (12) @(posedge u_s.pclk);
    u_s.u_apb.rd(WindowReg, value);
  endtask

  task automatic window_release_rst();
    /*verilator no_inline_task*/
    repeat (4) @(posedge u_s.pclk);
    #(window_offset());
    u_s.rst_n = 1'b1;
  endtask

  task automatic window_node_up(longint pclk_fs = WindowPclkFs);
    /*verilator no_inline_task*/
    watchdog_cycles = 200_000;
    u_s.pclk_half_fs = pclk_fs / 2;
    quiet_clocks();
    setup_links(0, 1_000_000_000, 1_000_000_000);
    release_resets();
    begin
      longint first_fs;
      @(posedge u_s.pclk);
      first_fs = longint'($time);
      @(posedge u_s.pclk);
      if (longint'($time) - first_fs != pclk_fs) fail("slave pclk period is not the one assumed");
    end
  endtask

  // ===========================================================================
  // apb_window_rst: accesses after rst_n rises and after it falls
  // ===========================================================================

  task automatic test_apb_window_rst();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    logic [31:0] value;
    logic        err;
    longint      done_edge;
    window_node_up();

    // Start at E0 (in the reset) and at R1 to R6, each a read and a write
    for (int start = 0; start <= 6; start++) begin
      for (int write = 0; write < 2; write++) begin
        string what;
        what = $sformatf("%s starting at %s%0d", write ? "write" : "read", start ? "R" : "E", start);
        #(window_offset());
        u_s.rst_n = 1'b0;
        repeat (10) @(posedge u_s.pclk);
        window_reference();
        window_access(1'b0, 1'b1, 0, start, write[0], 32'd20, rdata, err, done_edge);
        window_settled_value(value);
        if (start <= 4) begin
          if (!err) fail($sformatf("%s: served, expected PSLVERR", what));
          if (done_edge != start + 1) begin
            fail($sformatf("%s: PSLVERR at E%0d, expected E%0d", what, done_edge, start + 1));
          end
          if (rdata != 0) fail($sformatf("%s: PSLVERR with data %h", what, rdata));
          if (value != WindowRegReset) fail($sformatf("%s: refused write left %0d", what, value));
        end else begin
          if (err) fail($sformatf("%s: PSLVERR, expected normal completion", what));
          if (!write && rdata != WindowRegReset) fail($sformatf("%s: read %0d, expected the %s",
                                                               what, rdata, "reset value"));
          if (value != (write ? 32'd20 : WindowRegReset)) begin
            fail($sformatf("%s: register %0d afterwards", what, value));
          end
          if (start == 5 && (done_edge < 12 || done_edge > 13)) begin
            fail($sformatf("%s: completed at R%0d, expected R12 or R13", what, done_edge));
          end
        end
        $display("%s: %s at E%0d", what, err ? "PSLVERR" : "served", done_edge);
      end
    end

    // rst_n falls: starts at F1, F2, F3 and F5
    for (int i = 0; i < 4; i++) begin
      int     start;
      longint expect_edge;
      string  what;
      start = (i == 3) ? 5 : i + 1;
      expect_edge = (start + 1 > 4) ? start + 1 : 4;
      what = $sformatf("write starting at F%0d", start);
      repeat (20) @(posedge u_s.pclk);
      u_s.u_apb.wr(WindowReg, 32'd19);
      window_reference();
      window_access(1'b0, 1'b0, 0, start, 1'b1, 32'd21, rdata, err, done_edge);
      window_release_rst();
      window_settled_value(value);
      if (!err || done_edge != expect_edge) begin
        fail($sformatf("%s: err %0d at E%0d, expected PSLVERR at F%0d", what, err, done_edge,
                       expect_edge));
      end
      if (value != WindowRegReset) fail($sformatf("%s: register %0d after the reset", what, value));
      $display("%s: %s at F%0d", what, err ? "PSLVERR" : "served", done_edge);
    end

    // An access waiting for the clk side when rst_n falls ends at F4
    repeat (20) @(posedge u_s.pclk);
    window_reference();
    window_access(1'b0, 1'b0, 1, 0, 1'b0, 32'h0, rdata, err, done_edge);
    if (!err || done_edge != 5 || rdata != 0) begin
      fail($sformatf("waiting read: err %0d data %h at E%0d, expected PSLVERR at F4 (E5)", err,
                     rdata, done_edge));
    end
    window_release_rst();

    // An access already given pready completes normally
    repeat (20) @(posedge u_s.pclk);
    fork
      u_s.u_apb.access(RegId, 1'b0, 32'h0, rdata, err);
      begin
        do @(negedge u_s.pclk); while (!u_s.pready);
        #(longint'(1_000_000));
        u_s.rst_n = 1'b0;
      end
    join
    if (err || rdata != IdValue) begin
      fail($sformatf("read with pready before rst_n fell: err %0d data %h", err, rdata));
    end
    window_release_rst();
    repeat (20) @(posedge u_s.pclk);
  endtask

  // ===========================================================================
  // apb_window_presetn: the APB slave's own reset, alone and with rst_n
  // ===========================================================================

  // Slave outputs while presetn holds the slave, and irq until P3
  bit          window_out_watch;
  int unsigned window_out_bad;

  initial begin
    window_out_watch = 1'b0;
    window_out_bad = 0;
  end

  always @(negedge u_s.pclk) begin
    if (window_out_watch && (u_s.pready || u_s.pslverr || u_s.prdata != 0 || u_s.irq)) begin
      window_out_bad++;
    end
  end

  task automatic test_apb_window_presetn();
    /*verilator no_inline_task*/
    logic [31:0] rdata;
    logic [31:0] value;
    logic        err;
    longint      done_edge;
    longint      offset;
    window_node_up();

    // irq set and enabled before the reset
    u_s.u_apb.tt_step(0, 0, 1'b0);
    u_s.u_apb.wr(RegIrqEnable, 32'h1 << IrqStepDone);
    repeat (8) @(posedge u_s.pclk);
    if (!u_s.irq) fail("irq not raised before the reset");

    // Outputs low to P2 and irq low to P3, then irq back
    window_reference();
    offset = window_offset();
    #(2 * WindowPclkFs + offset);
    u_s.presetn = 1'b0;
    #1;
    window_out_watch = 1'b1;
    repeat (6) @(posedge u_s.pclk);
    #(offset);
    u_s.presetn = 1'b1;
    repeat (3) @(posedge u_s.pclk);
    @(negedge u_s.pclk);
    #1;
    window_out_watch = 1'b0;
    if (window_out_bad != 0) fail($sformatf("%0d pclk cycles of slave outputs high in reset",
                                            window_out_bad));
    repeat (8) @(posedge u_s.pclk);
    if (!u_s.irq) fail("irq not back 12 edges after presetn rose");
    u_s.u_apb.wr(RegIrqEnable, 32'h0);

    // Starts at P1, P4, P5 and P6: all start at P5 or P6 and end at P14
    for (int i = 0; i < 8; i++) begin
      int          start;
      bit          write;
      logic [31:0] data;
      string       what;
      start = (i / 2 == 0) ? 1 : (i / 2 == 1) ? 4 : i / 2 + 3;
      write = i[0];
      data = 32'd14 + 32'(i);
      what = $sformatf("%s starting at P%0d", write ? "write" : "read", start);
      u_s.u_apb.wr(WindowReg, 32'd18);
      #(window_offset());
      u_s.presetn = 1'b0;
      repeat (6) @(posedge u_s.pclk);
      window_reference();
      window_access(1'b1, 1'b1, 0, start, write, data, rdata, err, done_edge);
      window_settled_value(value);
      if (err) fail($sformatf("%s: PSLVERR", what));
      if (done_edge != 14) fail($sformatf("%s: completed at P%0d, expected P14", what, done_edge));
      if (!write && rdata != 32'd18) fail($sformatf("%s: read %0d, expected 18", what, rdata));
      if (value != (write ? data : 32'd18)) fail($sformatf("%s: register %0d afterwards", what,
                                                           value));
      $display("%s: %s at P%0d", what, err ? "PSLVERR" : "served", done_edge);
    end

    // An access in flight when presetn falls is dropped; the bus keeps it, so
    // it is taken again at P5. It starts at E0, presetn falls after E2 and
    // rises after E7, so P14 is E21.
    u_s.u_apb.wr(WindowReg, 32'd18);
    repeat (4) @(posedge u_s.pclk);
    window_reference();
    fork
      begin
        offset = window_offset();
        #(4 * WindowPclkFs + offset);
        u_s.presetn = 1'b0;
        #(5 * WindowPclkFs - offset + window_offset());
        u_s.presetn = 1'b1;
      end
      begin
        u_s.u_apb.access(WindowReg, 1'b1, 32'd22, rdata, err);
        done_edge = window_edge_now();
      end
    join
    window_settled_value(value);
    if (err || done_edge != 21) begin
      fail($sformatf("write in flight at presetn: err %0d at E%0d, expected served at P14 (E21)",
                     err, done_edge));
    end
    if (value != 32'd22) fail($sformatf("write in flight at presetn: register %0d", value));

    // Both resets: P5 before R5 refuses, R5 after P5 serves
    for (int j = 0; j < 2; j++) begin
      u_s.u_apb.wr(WindowReg, 32'd18);
      #(window_offset());
      u_s.rst_n = 1'b0;
      u_s.presetn = 1'b0;
      repeat (10) @(posedge u_s.pclk);
      window_reference();
      fork
        begin
          #(2 * WindowPclkFs + window_offset());
          u_s.presetn = 1'b1;
        end
        begin
          #(5 * WindowPclkFs + window_offset());
          u_s.rst_n = 1'b1;
        end
        begin
          repeat ((j == 0) ? 5 : 8) @(posedge u_s.pclk);
          u_s.u_apb.access(WindowReg, 1'b1, 32'd23, rdata, err);
          done_edge = window_edge_now();
        end
      join
      window_settled_value(value);
      if (j == 0 && (!err || done_edge != 6 || value != WindowRegReset)) begin
        fail($sformatf("write at P5 before R5: err %0d at E%0d, register %0d", err, done_edge,
                       value));
      end
      if (j == 1 && (err || value != 32'd23)) begin
        fail($sformatf("write at R5 after P5: err %0d, register %0d", err, value));
      end
    end
  endtask

  // ===========================================================================
  // Bus monitor for accesses around presetn
  // ===========================================================================

  localparam longint EdgeMarginFs = 2_000;
  localparam longint ReadyLimitFs = 3_000 * PeriodFs;
  localparam int unsigned TrackIndexLimit = 1_000;
  localparam int unsigned TrackRegs = 10;

  // Ordinary RW registers with their offsets and reset values: XCHG_TIMEOUT,
  // RTT_MAX, the three calibration shadows of each port, STEP_SEC_LO and
  // STEP_SUB_LO
  localparam logic [AddrWidth-1:0] TrackAddr[TrackRegs] = '{
      12'h018, 12'h01C, 12'h040, 12'h044, 12'h048, 12'h060, 12'h064, 12'h068, 12'h0D0, 12'h0D8
  };
  localparam logic [31:0] TrackReset[TrackRegs] = '{
      32'h0008_0000, 32'd1_000_000, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0
  };

  // Clock edges
  bit                   track_on;
  longint               track_clk_fs;
  longint               track_clk_period_fs;
  longint               track_pclk_fs;
  longint               track_pclk_period_fs;

  // Slave view: reset, pclk edges since presetn rose, psel seen at P1 or P2,
  // a response taken since presetn rose
  bit                   track_in_reset;
  int unsigned          track_index;
  bit                   track_window_seen;
  bit                   track_restarted;

  // Restart of the request crossing after presetn: P6, the fourth clk edge
  // after it and the ready edge H. Each is counted early and late, so that an
  // edge within EdgeMarginFs of the one it is counted from gives both outcomes.
  longint               track_p6_fs;
  int unsigned          track_clk_early_count;
  int unsigned          track_clk_late_count;
  longint               track_c4_early_fs;
  longint               track_c4_late_fs;
  int unsigned          track_pclk_early_count;
  int unsigned          track_pclk_late_count;
  bit                   track_ready_early;
  bit                   track_ready_late;

  // Access being served, with the edges of the Interface Specification,
  // section 15.1: the hand-over, K1 and K5 on clk, and the completion edge Q5.
  // The bridge can take the response after K5 while its crossing restarts
  // after presetn, so Q5 is exact only once a response has crossed since
  // presetn rose, and a lower bound before that.
  bit                   track_busy;
  bit                   track_exact_edge;
  bit                   track_write;
  logic [AddrWidth-1:0] track_addr;
  logic [31:0]          track_wdata;
  longint               track_start_fs;
  int unsigned          track_start_index;
  longint               track_handover_fs;
  bit                   track_handover_late;
  longint               track_late_fs;
  longint               track_k1_late_fs;
  int unsigned          track_clk_count;
  longint               track_k1_fs;
  longint               track_k5_fs;
  int unsigned          track_pclk_count;
  longint               track_done_fs;
  bit                   track_loose;
  bit                   track_late_told;

  // Register model: every value a register may hold, and the last write
  // that set one
  int                   track_model_reg     [$];
  logic [31:0]          track_model_value   [$];
  string                track_model_note    [TrackRegs];

  // Counts
  int unsigned          track_resets;
  int unsigned          track_p1_windows;
  int unsigned          track_completed;
  int unsigned          track_exact;
  int unsigned          track_bounded;
  int unsigned          track_reads_checked;
  int unsigned          track_starts_p5;
  int unsigned          track_dropped_reads;
  int unsigned          track_writes_taken;
  int unsigned          track_writes_lost;
  int unsigned          track_writes_free;

  initial track_on = 1'b0;

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  function automatic int track_reg_of(logic [AddrWidth-1:0] addr);
    for (int i = 0; i < TrackRegs; i++) begin
      if (TrackAddr[i] == addr) return i;
    end
    return -1;
  endfunction

  function automatic bit track_model_allows(int index, logic [31:0] value);
    for (int i = 0; i < track_model_reg.size(); i++) begin
      if (track_model_reg[i] == index && track_model_value[i] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void track_model_set(int index, logic [31:0] value);
    for (int i = track_model_reg.size() - 1; i >= 0; i--) begin
      if (track_model_reg[i] == index) begin
        track_model_reg.delete(i);
        track_model_value.delete(i);
      end
    end
    track_model_reg.push_back(index);
    track_model_value.push_back(value);
  endfunction

  function automatic void track_model_add(int index, logic [31:0] value);
    if (track_model_allows(index, value)) return;
    track_model_reg.push_back(index);
    track_model_value.push_back(value);
  endfunction

  function automatic string track_model_text(int index);
    string text;
    text = "";
    for (int i = 0; i < track_model_reg.size(); i++) begin
      if (track_model_reg[i] != index) continue;
      text = {text, (text == "") ? "" : " or ", $sformatf("%h", track_model_value[i])};
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Edges and resets
  // ---------------------------------------------------------------------------

  function automatic string track_what();
    return $sformatf("%s of %h started at %0d fs%s", track_write ? "write" : "read", track_addr,
                     track_start_fs, (track_start_index != 0) ?
                     $sformatf(" (P%0d)", track_start_index) : "");
  endfunction

  function automatic bit track_near(longint last_fs, longint period_fs, longint now);
    longint ahead;
    ahead = last_fs + period_fs - now;
    return now - last_fs < EdgeMarginFs || (ahead < EdgeMarginFs && ahead > -EdgeMarginFs);
  endfunction

  // Asynchronous changes are placed clear of every clk and pclk edge, so the
  // order of events in one time step never decides an outcome
  task automatic track_off_edge();
    /*verilator no_inline_task*/
    while (track_near(track_clk_fs, track_clk_period_fs, longint'($time)) ||
           track_near(track_pclk_fs, track_pclk_period_fs, longint'($time))) begin
      #(EdgeMarginFs);
    end
  endtask

  function automatic void track_set_handover(longint now);
    track_handover_fs = now;
    if (now - track_clk_fs < EdgeMarginFs) track_loose = 1'b1;
  endfunction

  function automatic void track_clk_edge();
    longint now;
    now = longint'($time);
    track_clk_period_fs = now - track_clk_fs;
    track_clk_fs = now;

    // Fourth clk edge after P6
    if (track_p6_fs >= 0 && track_c4_late_fs < 0) begin
      if (track_c4_early_fs < 0 && now > track_p6_fs - EdgeMarginFs) begin
        track_clk_early_count++;
        if (track_clk_early_count == 4) begin
          track_c4_early_fs = now;
          if (now - track_pclk_fs < EdgeMarginFs) track_pclk_early_count = 1;
        end
      end
      if (now > track_p6_fs + EdgeMarginFs) begin
        track_clk_late_count++;
        if (track_clk_late_count == 4) track_c4_late_fs = now;
      end
    end

    if (!track_busy) return;
    if (track_late_fs >= 0 && track_k1_late_fs < 0 && now > track_late_fs + EdgeMarginFs) begin
      track_k1_late_fs = now;
    end
    if (track_handover_fs < 0) return;
    if (now <= track_handover_fs) begin
      track_loose = 1'b1;
      return;
    end
    track_clk_count++;
    if (track_clk_count == 1) begin
      track_k1_fs = now;
      if (now - track_handover_fs < EdgeMarginFs) track_loose = 1'b1;
    end
    if (track_clk_count == 5) begin
      track_k5_fs = now;
      if (now - track_pclk_fs < EdgeMarginFs) track_loose = 1'b1;
    end
  endfunction

  function automatic void track_complete(longint now);
    int reg_index;
    reg_index = track_reg_of(track_addr);
    if (!u_s.psel || !u_s.penable) begin
      fail($sformatf("%s: pready outside the access phase", track_what()));
    end
    if (u_s.pslverr) fail($sformatf("%s: PSLVERR", track_what()));
    if (track_write) begin
      if (u_s.prdata != 32'h0) begin
        fail($sformatf("%s: prdata %h on a write", track_what(), u_s.prdata));
      end
      if (reg_index >= 0) begin
        track_model_set(reg_index, track_wdata);
        track_model_note[reg_index] = $sformatf("%s completed at %0d fs", track_what(), now);
      end
    end else if (reg_index >= 0) begin
      if (!track_model_allows(reg_index, u_s.prdata)) begin
        fail($sformatf("%s: read %h, expected %s after the %s", track_what(), u_s.prdata,
                       track_model_text(reg_index), track_model_note[reg_index]));
      end
      track_model_set(reg_index, u_s.prdata);
      track_reads_checked++;
    end

    // Completion edge Q5, or not before it
    if (track_exact_edge) begin
      if (now == track_done_fs) begin
        track_exact++;
      end else if (!track_loose ||
                   (track_done_fs >= 0 && (now - track_done_fs > track_pclk_period_fs ||
                                           track_done_fs - now > track_pclk_period_fs))) begin
        fail($sformatf("%s: completed at %0d fs, expected at %0d fs (P%0d now)", track_what(), now,
                       track_done_fs, track_index));
      end
    end else begin
      if (track_done_fs >= 0 || track_loose) begin
        track_bounded++;
      end else begin
        fail($sformatf("%s: completed at %0d fs, ahead of Q5 (P%0d now)", track_what(), now,
                       track_index));
      end
    end
    track_completed++;
    track_restarted = 1'b1;
    track_busy = 1'b0;
  endfunction

  function automatic void track_serve(longint now);
    // Q1 is the first pclk edge after K5
    if (track_k5_fs >= 0 && track_done_fs < 0) begin
      if (now - track_k5_fs < EdgeMarginFs) track_loose = 1'b1;
      if (now > track_k5_fs) begin
        track_pclk_count++;
        if (track_pclk_count == 5) track_done_fs = now;
      end
    end

    if (u_s.pready) begin
      track_complete(now);
      return;
    end
    if (now == track_done_fs && track_exact_edge && !track_loose && !track_late_told) begin
      track_late_told = 1'b1;
      fail($sformatf("%s: no pready at Q5 (%0d fs)", track_what(), now));
    end

    // Hand-over at the later of S + 1 and H
    if (track_handover_late && track_late_fs < 0) track_late_fs = now;
    if (track_handover_fs < 0 && track_ready_early) begin
      track_set_handover(now);
      track_handover_late = !track_ready_late;
    end
  endfunction

  function automatic void track_idle(longint now);
    if (u_s.pready) fail($sformatf("pready at %0d fs with no access being served", now));
    if (track_index < 5 || !u_s.psel) return;
    track_busy          = 1'b1;
    track_write         = u_s.pwrite;
    track_addr          = u_s.paddr;
    track_wdata         = u_s.pwdata;
    track_start_fs      = now;
    track_exact_edge    = track_restarted;
    track_start_index   = (track_index <= 8) ? track_index : 0;
    track_handover_fs   = -1;
    track_handover_late = 1'b0;
    track_late_fs       = -1;
    track_k1_late_fs    = -1;
    track_clk_count     = 0;
    track_k1_fs         = -1;
    track_k5_fs         = -1;
    track_pclk_count    = 0;
    track_done_fs       = -1;
    track_loose         = 1'b0;
    track_late_told     = 1'b0;
    if (track_start_index == 5 || track_start_index == 6) track_starts_p5++;
    if (track_write && u_s.pstrb != 4'hF) fail($sformatf("%s: partial write", track_what()));
  endfunction

  function automatic void track_pclk_edge();
    longint now;
    bit     outputs_low;
    now = longint'($time);
    track_pclk_period_fs = now - track_pclk_fs;
    track_pclk_fs = now;
    outputs_low = !u_s.pready && !u_s.pslverr && u_s.prdata == 32'h0;
    if (track_in_reset) begin
      if (!outputs_low) fail($sformatf("slave outputs not low at %0d fs with presetn low", now));
      return;
    end
    if (track_index < TrackIndexLimit) track_index++;

    // H, the third pclk edge after the fourth clk edge after P6
    if (track_index == 6 && track_p6_fs < 0) begin
      track_p6_fs = now;
      if (now - track_clk_fs < EdgeMarginFs) track_clk_early_count = 1;
    end
    if (track_c4_early_fs >= 0 && !track_ready_early &&
        now > track_c4_early_fs - EdgeMarginFs) begin
      track_pclk_early_count++;
      if (track_pclk_early_count == 3) track_ready_early = 1'b1;
    end
    if (track_c4_late_fs >= 0 && !track_ready_late &&
        now > track_c4_late_fs + EdgeMarginFs) begin
      track_pclk_late_count++;
      if (track_pclk_late_count == 3) track_ready_late = 1'b1;
    end

    if (track_index <= 2) begin
      if (!outputs_low) fail($sformatf("slave outputs not low at P%0d", track_index));
      if (u_s.psel && !track_window_seen) begin
        track_window_seen = 1'b1;
        track_p1_windows++;
      end
    end
    if (track_busy) track_serve(now);
    else track_idle(now);
  endfunction

  always @(posedge clk_s) begin
    if (track_on) track_clk_edge();
  end

  always @(posedge u_s.pclk) begin
    if (track_on) track_pclk_edge();
  end

  always @(negedge u_s.pclk) begin
    if (track_on && (track_in_reset || track_index < 2) &&
        (u_s.pready || u_s.pslverr || u_s.prdata != 32'h0)) begin
      fail($sformatf("slave outputs not low at %0d fs, before P2", longint'($time)));
    end
  end

  // A dropped write took effect exactly when the clk side had sampled its
  // request before presetn fell, at K1 after the hand-over. Where H is known
  // only to within one pclk edge, either outcome is allowed between the K1 of
  // the two hand-overs.
  function automatic void track_fall();
    int reg_index;
    track_resets++;
    track_in_reset = 1'b1;
    track_window_seen = 1'b0;
    track_restarted = 1'b0;
    if (!track_busy) return;
    track_busy = 1'b0;
    if (!track_write) begin
      track_dropped_reads++;
      return;
    end
    reg_index = track_reg_of(track_addr);
    if ((track_loose && track_clk_count <= 1) ||
        (track_handover_late && track_k1_fs >= 0 && track_k1_late_fs < 0)) begin
      track_writes_free++;
      if (reg_index >= 0) track_model_add(reg_index, track_wdata);
    end else if (track_k1_fs >= 0) begin
      track_writes_taken++;
      if (reg_index >= 0) track_model_set(reg_index, track_wdata);
    end else begin
      track_writes_lost++;
      return;
    end
    if (reg_index >= 0) begin
      track_model_note[reg_index] = $sformatf(
          "%s dropped at %0d fs, hand-over at %0d fs, K1 at %0d fs", track_what(),
          longint'($time), track_handover_fs, track_k1_fs);
    end
  endfunction

  function automatic void track_restart_clear(bit ready);
    track_p6_fs            = -1;
    track_clk_early_count  = 0;
    track_clk_late_count   = 0;
    track_c4_early_fs      = -1;
    track_c4_late_fs       = -1;
    track_pclk_early_count = 0;
    track_pclk_late_count  = 0;
    track_ready_early      = ready;
    track_ready_late       = ready;
  endfunction

  task automatic track_presetn(bit level);
    /*verilator no_inline_task*/
    track_off_edge();
    u_s.presetn = level;
    if (level) begin
      track_in_reset = 1'b0;
      track_index = 0;
      track_restart_clear(1'b0);
    end else begin
      track_fall();
    end
  endtask

  // Call with the bus idle and presetn high
  task automatic track_start();
    /*verilator no_inline_task*/
    track_model_reg.delete();
    track_model_value.delete();
    for (int i = 0; i < TrackRegs; i++) begin
      track_model_set(i, TrackReset[i]);
      track_model_note[i] = "reset";
    end
    track_in_reset      = 1'b0;
    track_index         = TrackIndexLimit;
    track_restart_clear(1'b1);
    track_window_seen   = 1'b1;
    track_restarted     = 1'b1;
    track_busy          = 1'b0;
    track_resets        = 0;
    track_p1_windows    = 0;
    track_completed     = 0;
    track_exact         = 0;
    track_bounded       = 0;
    track_reads_checked = 0;
    track_starts_p5     = 0;
    track_dropped_reads = 0;
    track_writes_taken  = 0;
    track_writes_lost   = 0;
    track_writes_free   = 0;
    track_on            = 1'b1;
    repeat (3) @(posedge u_s.pclk);
  endtask

  function automatic int unsigned track_dropped();
    return track_dropped_reads + track_writes_taken + track_writes_lost + track_writes_free;
  endfunction

  task automatic track_report();
    /*verilator no_inline_task*/
    $display("monitor: %0d completed (%0d at Q5, %0d at or after Q5, %0d reads checked),",
             track_completed, track_exact, track_bounded, track_reads_checked);
    $display("  %0d resets,", track_resets);
    $display("  %0d with psel at P1 or P2, %0d starts at P5 or P6, %0d reads dropped,",
             track_p1_windows, track_starts_p5, track_dropped_reads);
    $display("  writes dropped: %0d took effect, %0d did not, %0d either", track_writes_taken,
             track_writes_lost, track_writes_free);
  endtask

  // ---------------------------------------------------------------------------
  // Bus master outputs
  // ---------------------------------------------------------------------------

  // The BFM's outputs are driven directly, so that an access can be kept on
  // the bus through presetn or abandoned with it. Changes at a pclk edge are
  // nonblocking, and the others are made clear of the edges.
  task automatic bus_present(logic [AddrWidth-1:0] addr, bit write, logic [31:0] data);
    /*verilator no_inline_task*/
    u_s.u_apb.paddr   = addr;
    u_s.u_apb.pwrite  = write;
    u_s.u_apb.pwdata  = write ? data : 32'h0;
    u_s.u_apb.pstrb   = write ? 4'hF : 4'h0;
    u_s.u_apb.pprot   = 3'b000;
    u_s.u_apb.penable = 1'b0;
    u_s.u_apb.psel    = 1'b1;
  endtask

  task automatic bus_present_edge(logic [AddrWidth-1:0] addr, bit write, logic [31:0] data);
    /*verilator no_inline_task*/
    u_s.u_apb.paddr   <= addr;
    u_s.u_apb.pwrite  <= write;
    u_s.u_apb.pwdata  <= write ? data : 32'h0;
    u_s.u_apb.pstrb   <= write ? 4'hF : 4'h0;
    u_s.u_apb.pprot   <= 3'b000;
    u_s.u_apb.penable <= 1'b0;
    u_s.u_apb.psel    <= 1'b1;
  endtask

  task automatic bus_release();
    /*verilator no_inline_task*/
    u_s.u_apb.psel    = 1'b0;
    u_s.u_apb.penable = 1'b0;
  endtask

  task automatic bus_release_edge();
    /*verilator no_inline_task*/
    u_s.u_apb.psel    <= 1'b0;
    u_s.u_apb.penable <= 1'b0;
  endtask

  // Wait at most ReadyLimitFs from from_fs for pready, and release the bus at
  // the completing edge
  task automatic bus_wait_ready(longint from_fs, output logic [31:0] rdata, output logic err,
                                output longint done_fs, output bit completed);
    /*verilator no_inline_task*/
    completed = 1'b0;
    rdata = 32'h0;
    err = 1'b0;
    done_fs = -1;
    while (longint'($time) - from_fs < ReadyLimitFs) begin
      @(posedge u_s.pclk);
      if (u_s.pready) begin
        rdata = u_s.prdata;
        err = u_s.pslverr;
        done_fs = longint'($time);
        completed = 1'b1;
        bus_release_edge();
        return;
      end
    end
  endtask

  // ===========================================================================
  // apb_presetn_held_access: a read waits on the bus through a presetn pulse
  // that drops the access before it
  // ===========================================================================

  localparam longint HeldPclkFs = 6_002_400;
  localparam longint HeldFallDelayFs = 3 * PeriodFs / 10;
  localparam logic [AddrWidth-1:0] HeldFirstReg = 12'h018;
  localparam logic [AddrWidth-1:0] HeldSecondReg = 12'h01C;
  localparam logic [31:0] HeldSecondValue = 32'h1357_2468;

  bit          held_first_live;
  int unsigned held_first_done;
  int unsigned held_recovery_drops;

  initial held_first_live = 1'b0;

  always @(posedge u_s.pclk) begin
    if (held_first_live && u_s.pready) held_first_done++;
  end

  // Fall points: 0 between S + 1 and K1, 1 to 4 after K1 to K4, 5 to 8 after
  // Q1 to Q4
  function automatic string held_point_name(int point);
    if (point == 0) return "before K1";
    if (point <= 4) return $sformatf("after K%0d", point);
    return $sformatf("after Q%0d", point - 4);
  endfunction

  // Return at the pclk edge ahead of S, chosen so that K1 follows S + 1 by a
  // gap in the given fifth of a clk period
  task automatic held_pick_start(int phase);
    /*verilator no_inline_task*/
    longint next_fs;
    longint gap;
    for (int tries = 0; tries < 64; tries++) begin
      @(posedge u_s.pclk);
      next_fs = longint'($time) + 2 * track_pclk_period_fs;
      gap = track_clk_fs - next_fs +
          ((next_fs - track_clk_fs) / track_clk_period_fs + 1) * track_clk_period_fs;
      if (gap * 5 / track_clk_period_fs == phase && gap >= EdgeMarginFs &&
          track_clk_period_fs - gap >= EdgeMarginFs) begin
        return;
      end
    end
    fail($sformatf("no start edge found at clk phase %0d", phase));
  endtask

  // Hand-over at H after the release, then K5 and the earliest Q5 of section
  // 15.1. An edge within EdgeMarginFs ahead of P6 or of the fourth clk edge is
  // counted as after it, so that H is the earliest it can be.
  task automatic held_expected_done(output longint p1_fs, output longint done_fs,
                                    output bit loose);
    /*verilator no_inline_task*/
    longint p6_fs;
    longint c4_fs;
    longint handover_fs;
    longint k1_fs;
    longint k5_fs;
    loose = 1'b0;
    @(posedge u_s.pclk);
    p1_fs = longint'($time);
    repeat (5) @(posedge u_s.pclk);
    p6_fs = longint'($time);

    // Fourth clk edge after P6, and H three pclk edges after that
    repeat ((p6_fs - track_clk_fs < EdgeMarginFs) ? 3 : 4) @(posedge clk_s);
    c4_fs = longint'($time);
    repeat ((c4_fs - track_pclk_fs < EdgeMarginFs) ? 2 : 3) @(posedge u_s.pclk);
    handover_fs = longint'($time);
    if (handover_fs - track_clk_fs < EdgeMarginFs) loose = 1'b1;
    @(posedge clk_s);
    k1_fs = longint'($time);
    if (k1_fs - handover_fs < EdgeMarginFs) loose = 1'b1;
    repeat (4) @(posedge clk_s);
    k5_fs = longint'($time);
    if (k5_fs - track_pclk_fs < EdgeMarginFs) loose = 1'b1;
    @(posedge u_s.pclk);
    if (longint'($time) - k5_fs < EdgeMarginFs) loose = 1'b1;
    repeat (4) @(posedge u_s.pclk);
    done_fs = longint'($time);
  endtask

  task automatic held_case(bit first_write, int point, int phase, int unsigned index);
    /*verilator no_inline_task*/
    logic [31:0] first_value;
    logic [31:0] write_value;
    logic [31:0] expect_first;
    logic [31:0] rdata;
    logic [31:0] value;
    logic        err;
    bit          completed;
    bit          loose;
    bit          edge_clear;
    longint      s1_fs;
    longint      k5_fs;
    longint      fall_fs;
    longint      rise_fs;
    longint      p1_fs;
    longint      done_fs;
    longint      expect_fs;
    longint      period_fs;
    string       what;
    period_fs = track_pclk_period_fs;
    first_value = 32'h000A_0000 + index;
    write_value = 32'h0005_0000 + index;
    what = $sformatf("%s of XCHG_TIMEOUT, presetn falls %s, phase %0d",
                     first_write ? "write" : "read", held_point_name(point), phase);

    // Register values, different in every case
    u_s.u_apb.wr(HeldSecondReg, HeldSecondValue);
    u_s.u_apb.wr(HeldFirstReg, first_value);
    repeat (2) @(posedge u_s.pclk);

    // First access starts at S
    held_pick_start(phase);
    bus_present_edge(HeldFirstReg, first_write, write_value);
    @(posedge u_s.pclk);
    u_s.u_apb.penable <= 1'b1;
    held_first_done = 0;
    held_first_live = 1'b1;
    @(posedge u_s.pclk);
    s1_fs = longint'($time);

    // Fall instant
    edge_clear = 1'b1;
    if (point == 0) begin
      #((track_clk_fs + ((s1_fs - track_clk_fs) / track_clk_period_fs + 1) * track_clk_period_fs
         - s1_fs) / 2);
    end else if (point <= 4) begin
      repeat (point) @(posedge clk_s);
      #(HeldFallDelayFs);
    end else begin
      repeat (5) @(posedge clk_s);
      k5_fs = longint'($time);
      if (k5_fs - track_pclk_fs < EdgeMarginFs) edge_clear = 1'b0;
      @(posedge u_s.pclk);
      if (longint'($time) - k5_fs < EdgeMarginFs) edge_clear = 1'b0;
      repeat (point - 5) @(posedge u_s.pclk);
      #(HeldFallDelayFs);
    end
    track_off_edge();

    // pready rises at Q4, so only the fall after Q4 finds it high
    if (edge_clear && u_s.pready != (point == 8)) begin
      fail($sformatf("%s: pready %0d before the fall", what, u_s.pready));
    end
    held_first_live = 1'b0;
    if (held_first_done != 0) fail($sformatf("%s: the first access completed", what));

    // The master is reset with the slave and drops the first access
    track_presetn(1'b0);
    fall_fs = longint'($time);
    bus_release();
    #1;
    if (u_s.pready || u_s.pslverr) begin
      fail($sformatf("%s: pready or pslverr high after the fall", what));
    end

    // Second read on the bus one clk period later, penable in the next cycle
    #(PeriodFs - 1);
    track_off_edge();
    bus_present(HeldSecondReg, 1'b0, 32'h0);
    @(posedge u_s.pclk);
    u_s.u_apb.penable <= 1'b1;
    #(fall_fs + 3 * period_fs - longint'($time));
    track_presetn(1'b1);
    rise_fs = longint'($time);

    // Starts at P5, is handed over at H and completes at Q5 or later, because
    // the response crossing can still be restarting at K5
    fork
      held_expected_done(p1_fs, expect_fs, loose);
      bus_wait_ready(rise_fs, rdata, err, done_fs, completed);
    join
    if (!completed) begin
      fail($sformatf("%s: no pready on the second read within %0d clk cycles of the release", what,
                     ReadyLimitFs / PeriodFs));
      bus_release();
      held_recovery_drops -= track_dropped();
      track_presetn(1'b0);
      held_recovery_drops += track_dropped();
      #(3 * period_fs);
      track_presetn(1'b1);
      repeat (12) @(posedge u_s.pclk);
      return;
    end
    if (err) fail($sformatf("%s: second read with PSLVERR", what));
    if (rdata != HeldSecondValue) begin
      fail($sformatf("%s: second read returned %h, expected %h", what, rdata, HeldSecondValue));
    end
    if (done_fs < expect_fs && (!loose || expect_fs - done_fs > period_fs)) begin
      fail($sformatf("%s: second read completed at P%0d, before P%0d", what,
                     (done_fs - p1_fs) / period_fs + 1, (expect_fs - p1_fs) / period_fs + 1));
    end

    // A dropped write took effect exactly when the clk side sampled it before
    // the fall, at K1
    expect_first = (first_write && point != 0) ? write_value : first_value;
    u_s.u_apb.rd(HeldFirstReg, value);
    if (value != expect_first) begin
      fail($sformatf("%s: XCHG_TIMEOUT %h afterwards, expected %h", what, value, expect_first));
    end
    u_s.u_apb.rd(HeldSecondReg, value);
    if (value != HeldSecondValue) fail($sformatf("%s: RTT_MAX %h afterwards", what, value));
    $display("%s: second read %h at P%0d (Q5 of K5 is P%0d)", what, rdata,
             (done_fs - p1_fs) / period_fs + 1, (expect_fs - p1_fs) / period_fs + 1);
  endtask

  task automatic test_apb_presetn_held_access();
    /*verilator no_inline_task*/
    int unsigned cases;
    window_node_up(HeldPclkFs);
    watchdog_cycles = 400_000;
    track_start();
    held_recovery_drops = 0;

    // Every fall point at up to five phases between pclk and clk
    cases = 0;
    for (int write = 0; write < 2; write++) begin
      for (int point = 0; point <= 8; point++) begin
        for (int phase = (point == 0) ? 1 : 0; phase < 5; phase++) begin
          held_case(write[0], point, phase, cases);
          cases++;
        end
      end
    end
    track_on = 1'b0;
    track_report();
    if (track_starts_p5 != cases) begin
      fail($sformatf("%0d of %0d second reads started at P5 or P6", track_starts_p5, cases));
    end
    if (track_dropped() - held_recovery_drops != cases) begin
      fail($sformatf("%0d first accesses in flight at the fall, expected %0d",
                     track_dropped() - held_recovery_drops, cases));
    end
  endtask

  // ===========================================================================
  // apb_presetn_traffic: random accesses to RW registers with presetn pulses
  // ===========================================================================

  localparam int unsigned TrafficIdle = 0;
  localparam int unsigned TrafficSetup = 1;
  localparam int unsigned TrafficAccess = 2;

  int unsigned traffic_phase;
  int unsigned traffic_gap;
  int unsigned traffic_completed;
  int unsigned traffic_p1_expected;
  int unsigned traffic_held_resets;
  int unsigned traffic_replaced;
  int unsigned traffic_long_gaps;
  int unsigned traffic_aimed;
  bit          traffic_stop;
  bit          traffic_done;
  bit          traffic_hung;
  bit          traffic_master_reset;
  bit          traffic_start_p1;
  longint      traffic_wait_fs;

  task automatic traffic_present(bit at_edge);
    /*verilator no_inline_task*/
    int unsigned index;
    bit          write;
    logic [31:0] data;
    index = $urandom % TrackRegs;
    write = ($urandom % 2) == 1;
    data  = $urandom;
    if (at_edge) bus_present_edge(TrackAddr[index], write, data);
    else bus_present(TrackAddr[index], write, data);
    traffic_phase = TrafficSetup;
    traffic_wait_fs = longint'($time);
  endtask

  // Bus master on pclk edges, paused while the reset process holds it in
  // reset. It ends with the bus idle once the reset process asks it to stop.
  task automatic traffic_master();
    /*verilator no_inline_task*/
    traffic_completed = 0;
    while (!traffic_hung) begin
      @(posedge u_s.pclk);
      if (traffic_master_reset) continue;
      if (traffic_stop && traffic_phase == TrafficIdle && !traffic_start_p1) break;
      case (traffic_phase)
        TrafficSetup: begin
          u_s.u_apb.penable <= 1'b1;
          traffic_phase = TrafficAccess;
        end
        TrafficAccess: begin
          if (u_s.pready) begin
            traffic_completed++;
            if (!traffic_stop && $urandom % 4 != 0) begin
              traffic_present(1'b1);
            end else begin
              bus_release_edge();
              traffic_phase = TrafficIdle;
              traffic_gap = $urandom % 4;
            end
          end else if (longint'($time) - traffic_wait_fs > ReadyLimitFs) begin
            fail($sformatf("no pready within %0d clk cycles of the access or the last release",
                           ReadyLimitFs / PeriodFs));
            traffic_hung = 1'b1;
          end
        end
        default: begin
          if (traffic_start_p1 || (traffic_gap == 0 && !traffic_stop)) begin
            traffic_start_p1 = 1'b0;
            traffic_present(1'b1);
          end else if (traffic_gap != 0) begin
            traffic_gap--;
          end
        end
      endcase
    end
    traffic_done = 1'b1;
  endtask

  // Pulses of one to six pclk periods, 3 to 40 periods apart. One gap in six
  // is longer than the hang limit, so that an access stuck after a release is
  // seen, and a third of the others end between the hand-over of an access
  // and its Q4. A master held with the slave keeps its access on the bus, and one
  // reset with it abandons the access. Either can place a new access on the
  // bus while presetn is still low. After every pulse an access is on the bus
  // at P1 or enters its setup phase at P1.
  task automatic traffic_resets(int unsigned pulses);
    /*verilator no_inline_task*/
    longint      period_fs;
    longint      low_fs;
    longint      rise_fs;
    bit          held;
    int unsigned in_flight;
    period_fs = track_pclk_period_fs;
    for (int unsigned pulse = 0; pulse < pulses && !traffic_done; pulse++) begin
      if ($urandom % 6 == 0) begin
        traffic_long_gaps++;
        #(ReadyLimitFs + rand_range(20 * period_fs, 60 * period_fs));
      end else if ($urandom % 3 == 0) begin
        traffic_aimed++;
        while (!(track_busy && track_handover_fs >= 0) && !traffic_done) @(posedge u_s.pclk);
        #(rand_range(EdgeMarginFs, 5 * PeriodFs + 4 * period_fs));
      end else begin
        #(rand_range(3 * period_fs, 40 * period_fs));
      end
      if (traffic_done) break;
      held = ($urandom % 2) == 1;
      low_fs = ($urandom % 2 == 0) ? rand_range(2 * period_fs, 4 * period_fs) :
          rand_range(period_fs, 6 * period_fs);
      in_flight = track_dropped();
      track_presetn(1'b0);
      in_flight = track_dropped() - in_flight;
      rise_fs = longint'($time) + low_fs;
      if (held) begin
        traffic_held_resets++;
      end else begin
        traffic_master_reset = 1'b1;
        bus_release();
        traffic_phase = TrafficIdle;
        traffic_start_p1 = 1'b0;
      end

      // New access while presetn is low, often within a few clk periods of
      // the fall
      if (traffic_phase == TrafficIdle && $urandom % 2 == 0) begin
        if ($urandom % 2 == 0) #(rand_range(PeriodFs / 4, 3 * PeriodFs));
        else #(rand_range(0, low_fs - 2 * period_fs / 3));
        track_off_edge();
        if (traffic_phase == TrafficIdle && longint'($time) < rise_fs) begin
          traffic_master_reset = 1'b0;
          traffic_present(1'b0);
          if (!held && in_flight != 0) traffic_replaced++;
        end
      end
      if (rise_fs > longint'($time)) #(rise_fs - longint'($time));
      track_presetn(1'b1);
      traffic_master_reset = 1'b0;
      traffic_wait_fs = longint'($time);
      traffic_p1_expected++;
      if (traffic_phase == TrafficIdle) begin
        if ($urandom % 2 == 0) traffic_present(1'b0);
        else traffic_start_p1 = 1'b1;
      end
    end
    traffic_stop = 1'b1;
  endtask

  task automatic test_apb_presetn_traffic();
    /*verilator no_inline_task*/
    int unsigned pulses;
    longint      pclk_fs;
    logic [31:0] value;
    if (!$value$plusargs("TRAFFIC_PULSES=%d", pulses)) pulses = 160;

    // pclk from 83 to 200 MHz
    pclk_fs = 2 * rand_range(2_500_000, 6_000_000);
    $display("pclk period %0d fs, %0d presetn pulses", pclk_fs, pulses);
    window_node_up(pclk_fs);
    watchdog_cycles = 200_000 + 2_000 * longint'(pulses);
    track_start();

    traffic_phase = TrafficIdle;
    traffic_gap = 0;
    traffic_p1_expected = 0;
    traffic_held_resets = 0;
    traffic_replaced = 0;
    traffic_long_gaps = 0;
    traffic_aimed = 0;
    traffic_stop = 1'b0;
    traffic_done = 1'b0;
    traffic_hung = 1'b0;
    traffic_master_reset = 1'b0;
    traffic_start_p1 = 1'b0;
    fork
      traffic_master();
      traffic_resets(pulses);
    join
    if (traffic_hung) begin
      track_on = 1'b0;
      track_report();
      return;
    end

    // Every register read once more through the BFM, checked by the monitor
    repeat (12) @(posedge u_s.pclk);
    for (int i = 0; i < TrackRegs; i++) u_s.u_apb.rd(TrackAddr[i], value);
    track_on = 1'b0;
    track_report();
    $display("traffic: %0d accesses completed, %0d of %0d resets with the master held,",
             traffic_completed, traffic_held_resets, track_resets);
    $display("  %0d with an access dropped and a new one placed while presetn was low,",
             traffic_replaced);
    $display("  %0d gaps longer than the hang limit, %0d falls aimed at an access in flight",
             traffic_long_gaps, traffic_aimed);

    // The stimulus reached every case
    if (track_resets != pulses) fail($sformatf("%0d of %0d presetn pulses", track_resets, pulses));
    if (track_p1_windows < traffic_p1_expected) begin
      fail($sformatf("psel at P1 or P2 after %0d of %0d resets", track_p1_windows,
                     traffic_p1_expected));
    end
    if (track_writes_taken == 0 || track_writes_lost == 0 || track_dropped_reads == 0) begin
      fail("dropped writes with and without effect and dropped reads not all seen");
    end
    if (traffic_held_resets == 0 || traffic_held_resets == track_resets ||
        traffic_replaced == 0 || traffic_long_gaps == 0) begin
      fail("held and reset masters, replaced accesses and long gaps not all seen");
    end
    if (track_starts_p5 == 0 || track_reads_checked < pulses || track_exact < pulses) begin
      fail($sformatf("%0d starts at P5 or P6, %0d reads checked, %0d completions at Q5",
                     track_starts_p5, track_reads_checked, track_exact));
    end
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // With run clear only reports whether the name is known
  task automatic run_reset_test(input string name, input bit run, output bit known);
    /*verilator no_inline_task*/
    known = 1'b1;
    case (name)
      "apb_window_rst": if (run) test_apb_window_rst();
      "apb_window_presetn": if (run) test_apb_window_presetn();
      "apb_presetn_held_access": if (run) test_apb_presetn_held_access();
      "apb_presetn_traffic": if (run) test_apb_presetn_traffic();
      default: known = 1'b0;
    endcase
  endtask
