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

  task automatic window_node_up();
    /*verilator no_inline_task*/
    watchdog_cycles = 200_000;
    quiet_clocks();
    setup_links(0, 1_000_000_000, 1_000_000_000);
    release_resets();
    begin
      longint first_fs;
      @(posedge u_s.pclk);
      first_fs = longint'($time);
      @(posedge u_s.pclk);
      if (longint'($time) - first_fs != WindowPclkFs) fail("slave pclk period is not the one assumed");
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
  // Dispatch
  // ===========================================================================

  // With run clear only reports whether the name is known
  task automatic run_reset_test(input string name, input bit run, output bit known);
    /*verilator no_inline_task*/
    known = 1'b1;
    case (name)
      "apb_window_rst": if (run) test_apb_window_rst();
      "apb_window_presetn": if (run) test_apb_window_presetn();
      default: known = 1'b0;
    endcase
  endtask
