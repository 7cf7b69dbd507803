// =============================================================================
// wtt_gl_xcheck.sv : netlist reset from unknown state, Icarus
// =============================================================================

`timescale 1ps / 1fs

module wtt_gl_xcheck;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam int unsigned Log2N = 14;
  localparam real ClkPeriodPs = 1875.0;
  localparam real DmtdPeriodPs = ClkPeriodPs * (2.0 ** Log2N + 1.0) / (2.0 ** Log2N);
  localparam real PclkPeriodPs = 10000.0;
  localparam int unsigned ResetPclkCycles = 32;
  localparam int unsigned SettleCycles = 10;
  localparam int unsigned RunClkCycles = 6000;
  localparam int unsigned ApbTimeoutPclk = 64;

  logic        clk;
  logic        dmtd_clk;
  logic        pclk;
  logic [ 1:0] rx_clk;

  // Receive clocks run at the nominal rate with their own phases
  initial begin
    clk      = 1'b0;
    dmtd_clk = 1'b0;
    pclk     = 1'b0;
    rx_clk   = 2'b00;
  end

  always #(ClkPeriodPs / 2.0) clk = !clk;
  always #(DmtdPeriodPs / 2.0) dmtd_clk = !dmtd_clk;
  always #(PclkPeriodPs / 2.0) pclk = !pclk;

  initial begin
    #(311.0);
    forever #(ClkPeriodPs / 2.0) rx_clk[0] = !rx_clk[0];
  end

  initial begin
    #(1203.0);
    forever #(ClkPeriodPs / 2.0) rx_clk[1] = !rx_clk[1];
  end

  // ===========================================================================
  // Netlist
  // ===========================================================================

  logic        rst_n;
  logic        dmtd_rst_n;
  logic        presetn;
  logic [ 1:0] rx_rst_n;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] user_tx_data;
  logic [ 3:0] user_tx_k;
  logic [31:0] pcs_rx_data;
  logic [ 3:0] pcs_rx_k;
  logic [ 3:0] pcs_rx_code_err;
  logic [ 1:0] pcs_rx_aligned;
  logic [ 9:0] pcs_rx_bitslip;
  logic [ 3:0] ev_in;

  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire  [31:0] pcs_tx_data;
  wire  [ 3:0] pcs_tx_k;
  wire  [31:0] user_rx_data;
  wire  [ 3:0] user_rx_k;
  wire  [ 1:0] user_rx_link_up;
  wire  [19:0] dac_word;
  wire         dac_load;
  wire         pps_out;
  wire  [ 8:0] pps_delay_code;

  wtt_core u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dmtd_clk       (dmtd_clk),
      .dmtd_rst_n     (dmtd_rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .rx_clk         (rx_clk),
      .rx_rst_n       (rx_rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .user_tx_data   (user_tx_data),
      .user_tx_k      (user_tx_k),
      .pcs_tx_data    (pcs_tx_data),
      .pcs_tx_k       (pcs_tx_k),
      .pcs_rx_data    (pcs_rx_data),
      .pcs_rx_k       (pcs_rx_k),
      .pcs_rx_code_err(pcs_rx_code_err),
      .pcs_rx_aligned (pcs_rx_aligned),
      .pcs_rx_bitslip (pcs_rx_bitslip),
      .user_rx_data   (user_rx_data),
      .user_rx_k      (user_rx_k),
      .user_rx_link_up(user_rx_link_up),
      .dac_word       (dac_word),
      .dac_load       (dac_load),
      .pps_out        (pps_out),
      .pps_delay_code (pps_delay_code),
      .ev_in          (ev_in)
  );

  // ===========================================================================
  // Idle inputs
  // ===========================================================================

  // The user stream is a run of IDLE words (BC 95 B5 B5) on both ports
  logic idle_half;

  initial idle_half = 1'b0;

  always @(posedge clk) idle_half <= !idle_half;

  always @(*) begin
    if (!idle_half) begin
      user_tx_data = {2{16'h95BC}};
      user_tx_k    = {2{2'b01}};
    end else begin
      user_tx_data = {2{16'hB5B5}};
      user_tx_k    = {2{2'b00}};
    end
  end

  initial begin
    paddr           = '0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    pcs_rx_data     = '0;
    pcs_rx_k        = '0;
    pcs_rx_code_err = '0;
    pcs_rx_aligned  = '0;
    pcs_rx_bitslip  = '0;
    ev_in           = '0;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;

  initial begin
    passed = 0;
    failed = 0;
  end

  // Reduction XOR turns any X or Z bit into X; Icarus misreports $isunknown
  // of a concatenation, so it is not used
  function automatic bit unknown(input logic [31:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic result(input bit ok, input string name, input string detail);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
  endtask

  // ===========================================================================
  // Output watch after reset
  // ===========================================================================

  // Each output is sampled at the falling edge of its own clock once its
  // domain has been out of reset for SettleCycles edges
  bit          watch_clk;
  bit          watch_pclk;
  bit          watch_rx    [2];
  int unsigned samples_clk;
  int unsigned samples_pclk;
  int unsigned samples_rx  [2];
  int unsigned bad_prdata;
  int unsigned bad_pready;
  int unsigned bad_pslverr;
  int unsigned bad_irq;
  int unsigned bad_pcs_tx_data;
  int unsigned bad_pcs_tx_k;
  int unsigned bad_dac_word;
  int unsigned bad_dac_load;
  int unsigned bad_pps_out;
  int unsigned bad_pps_delay_code;
  int unsigned bad_user_rx_data [2];
  int unsigned bad_user_rx_k    [2];
  int unsigned bad_user_rx_link [2];
  string       first_bad;

  initial begin
    watch_clk          = 1'b0;
    watch_pclk         = 1'b0;
    samples_clk        = 0;
    samples_pclk       = 0;
    bad_prdata         = 0;
    bad_pready         = 0;
    bad_pslverr        = 0;
    bad_irq            = 0;
    bad_pcs_tx_data    = 0;
    bad_pcs_tx_k       = 0;
    bad_dac_word       = 0;
    bad_dac_load       = 0;
    bad_pps_out        = 0;
    bad_pps_delay_code = 0;
    first_bad          = "";
    for (int p = 0; p < 2; p++) begin
      watch_rx[p]         = 1'b0;
      samples_rx[p]       = 0;
      bad_user_rx_data[p] = 0;
      bad_user_rx_k[p]    = 0;
      bad_user_rx_link[p] = 0;
    end
  end

  function automatic void note_bad(string name, logic [31:0] value);
    if (first_bad == "") first_bad = $sformatf("%s = %h at %0d ps", name, value, $time);
  endfunction

  always @(negedge clk) begin
    if (watch_clk) begin
      samples_clk++;
      if (unknown(pcs_tx_data)) begin
        bad_pcs_tx_data++;
        note_bad("pcs_tx_data", pcs_tx_data);
      end
      if (unknown(pcs_tx_k)) begin
        bad_pcs_tx_k++;
        note_bad("pcs_tx_k", 32'(pcs_tx_k));
      end
      if (unknown(dac_word)) begin
        bad_dac_word++;
        note_bad("dac_word", 32'(dac_word));
      end
      if (unknown(dac_load)) begin
        bad_dac_load++;
        note_bad("dac_load", 32'(dac_load));
      end
      if (unknown(pps_out)) begin
        bad_pps_out++;
        note_bad("pps_out", 32'(pps_out));
      end
      if (unknown(pps_delay_code)) begin
        bad_pps_delay_code++;
        note_bad("pps_delay_code", 32'(pps_delay_code));
      end
    end
  end

  always @(negedge pclk) begin
    if (watch_pclk) begin
      samples_pclk++;
      if (unknown(prdata)) begin
        bad_prdata++;
        note_bad("prdata", prdata);
      end
      if (unknown(pready)) begin
        bad_pready++;
        note_bad("pready", 32'(pready));
      end
      if (unknown(pslverr)) begin
        bad_pslverr++;
        note_bad("pslverr", 32'(pslverr));
      end
      if (unknown(irq)) begin
        bad_irq++;
        note_bad("irq", 32'(irq));
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_rx_watch
    always @(negedge rx_clk[p]) begin
      if (watch_rx[p]) begin
        samples_rx[p]++;
        if (unknown(user_rx_data[16*p+:16])) begin
          bad_user_rx_data[p]++;
          note_bad($sformatf("user_rx_data[%0d]", p), 32'(user_rx_data[16*p+:16]));
        end
        if (unknown(user_rx_k[2*p+:2])) begin
          bad_user_rx_k[p]++;
          note_bad($sformatf("user_rx_k[%0d]", p), 32'(user_rx_k[2*p+:2]));
        end
        if (unknown(user_rx_link_up[p])) begin
          bad_user_rx_link[p]++;
          note_bad($sformatf("user_rx_link_up[%0d]", p), 32'(user_rx_link_up[p]));
        end
      end
    end
  end

  task automatic watch_result(input string name, input int unsigned bad, input int unsigned samples);
    string detail;
    if (samples == 0) detail = "never sampled";
    else detail = $sformatf("unknown in %0d of %0d samples", bad, samples);
    result(samples > 0 && bad == 0, $sformatf("%s known after reset", name), detail);
  endtask

  // ===========================================================================
  // APB reads
  // ===========================================================================

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err,
                          output bit done);
    int unsigned waited;
    @(posedge pclk);
    paddr   <= addr;
    pwrite  <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    done   = 1'b0;
    forever begin
      @(posedge pclk);
      if (pready === 1'b1) begin
        done = 1'b1;
        break;
      end
      waited++;
      if (waited > ApbTimeoutPclk) break;
    end
    data = prdata;
    err  = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Register reads with the value the specification gives after reset;
  // a mask of zero only asks for a known value
  task automatic check_read(input string name, input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expect_value);
    logic [31:0] data;
    logic        err;
    bit          done;
    apb_read(addr, data, err, done);
    if (!done) begin
      result(1'b0, $sformatf("read %s", name), $sformatf("no pready within %0d pclk cycles",
                                                       ApbTimeoutPclk));
    end else if (unknown(data) || unknown(err)) begin
      result(1'b0, $sformatf("read %s", name), $sformatf("prdata %h pslverr %b", data, err));
    end else if (err !== 1'b0) begin
      result(1'b0, $sformatf("read %s", name), "completed with PSLVERR");
    end else begin
      result((data & mask) === (expect_value & mask), $sformatf("read %s", name),
             $sformatf("read %h, expected %h under mask %h", data, expect_value, mask));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    // Every reset is asserted from the start, so no clock edge sees it high
    rst_n      = 1'b0;
    dmtd_rst_n = 1'b0;
    presetn    = 1'b0;
    rx_rst_n   = 2'b00;

    // Held in reset: the values the reset section gives
    repeat (ResetPclkCycles) @(posedge pclk);
    @(negedge clk);
    result(pcs_tx_data === 32'h0 && pcs_tx_k === 4'h0,
           "pcs_tx zero in reset", $sformatf("pcs_tx_data %h pcs_tx_k %b", pcs_tx_data, pcs_tx_k));
    result(dac_load === 1'b0, "dac_load low in reset", $sformatf("dac_load %b", dac_load));
    result(pps_out === 1'b0, "pps_out low in reset", $sformatf("pps_out %b", pps_out));
    result(dac_word === 20'h80000, "dac_word nominal in reset", $sformatf("dac_word %h", dac_word));
    result(irq === 1'b0, "irq low in reset", $sformatf("irq %b", irq));
    result(user_rx_link_up === 2'b00 && user_rx_data === 32'h0 && user_rx_k === 4'h0,
           "user rx zero in reset", $sformatf("link_up %b data %h k %b", user_rx_link_up,
                                             user_rx_data, user_rx_k));
    result(!unknown(prdata) && !unknown({pready, pslverr, pps_delay_code}), "other outputs known in reset",
           $sformatf("prdata %h pready %b pslverr %b pps_delay_code %h", prdata, pready, pslverr,
                     pps_delay_code));

    // Release away from every clock edge; the core synchronizes each release
    #(437.0);
    rst_n      = 1'b1;
    dmtd_rst_n = 1'b1;
    presetn    = 1'b1;
    rx_rst_n   = 2'b11;
    $display("resets released at %0d ps", $time);

    fork
      begin
        repeat (SettleCycles) @(posedge clk);
        watch_clk = 1'b1;
      end
      begin
        repeat (SettleCycles) @(posedge pclk);
        watch_pclk = 1'b1;
      end
      begin
        repeat (SettleCycles) @(posedge rx_clk[0]);
        watch_rx[0] = 1'b1;
      end
      begin
        repeat (SettleCycles) @(posedge rx_clk[1]);
        watch_rx[1] = 1'b1;
      end
    join

    // Status reads once the bus is past the reset window
    repeat (40) @(posedge pclk);
    check_read("ID", 12'h000, 32'hFFFF_FFFF, 32'h5754_5443);
    check_read("VERSION", 12'h004, 32'hFFFF_FFFF, 32'h0001_0000);
    check_read("FEATURES", 12'h008, 32'h0000_0F07, 32'h0000_0E07);
    check_read("CTRL", 12'h00C, 32'hFFFF_FFFF, 32'h0);
    check_read("ROLES", 12'h010, 32'hFFFF_FFFF, 32'h0);
    check_read("STATUS", 12'h028, 32'h0000_0003, 32'h0);
    check_read("IRQ_STATUS", 12'h02C, 32'h0, 32'h0);
    check_read("PHASE", 12'h034, 32'h0, 32'h0);
    check_read("DAC_WORD", 12'h0B0, 32'h000F_FFFF, 32'h0008_0000);
    check_read("SERVO_STATE", 12'h0B8, 32'h0, 32'h0);
    check_read("TIME_SEC_LO", 12'h0C0, 32'h0, 32'h0);
    check_read("TIME_NS", 12'h0C8, 32'h0, 32'h0);
    check_read("TIME_FRAC", 12'h0CC, 32'h00FF_0000, 32'h0);
    check_read("STEP_CMD", 12'h0E0, 32'h0, 32'h0);
    check_read("REC_SEQ", 12'h100, 32'h0, 32'h0);
    check_read("COUNT link_down port 0", 12'h1AC, 32'h0, 32'h0);
    check_read("EVENT_STATUS 0", 12'h200, 32'h0, 32'h0);

    // Keep the outputs under watch for the rest of the run
    while (samples_clk < RunClkCycles) @(posedge clk);

    watch_result("pcs_tx_data", bad_pcs_tx_data, samples_clk);
    watch_result("pcs_tx_k", bad_pcs_tx_k, samples_clk);
    watch_result("dac_word", bad_dac_word, samples_clk);
    watch_result("dac_load", bad_dac_load, samples_clk);
    watch_result("pps_out", bad_pps_out, samples_clk);
    watch_result("pps_delay_code", bad_pps_delay_code, samples_clk);
    watch_result("prdata", bad_prdata, samples_pclk);
    watch_result("pready", bad_pready, samples_pclk);
    watch_result("pslverr", bad_pslverr, samples_pclk);
    watch_result("irq", bad_irq, samples_pclk);
    for (int p = 0; p < 2; p++) begin
      watch_result($sformatf("user_rx_data[%0d]", p), bad_user_rx_data[p], samples_rx[p]);
      watch_result($sformatf("user_rx_k[%0d]", p), bad_user_rx_k[p], samples_rx[p]);
      watch_result($sformatf("user_rx_link_up[%0d]", p), bad_user_rx_link[p], samples_rx[p]);
    end
    if (first_bad != "") $display("first unknown output: %s", first_bad);

    // Idle link and disabled features give fixed values
    result(user_rx_link_up === 2'b00, "link down with alignment low",
           $sformatf("user_rx_link_up %b", user_rx_link_up));
    result(pps_out === 1'b0, "pps_out low with PPS disabled", $sformatf("pps_out %b", pps_out));
    result(irq === 1'b0, "irq low with no source enabled", $sformatf("irq %b", irq));

    $display("simulated %0d ps, %0d clk, %0d pclk samples", $time, samples_clk, samples_pclk);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
