// =============================================================================
// wtt_tb_node.sv : one node of the testbench around wtt_core
// =============================================================================

module wtt_tb_node
  import wtt_pkg::*;
#(
    parameter int unsigned Log2N        = 10,
    parameter bit          Port1En      = 1'b1,
    parameter bit          PpsEn        = 1'b1,
    parameter bit          EventsEn     = 1'b1,
    parameter longint      PclkPeriodFs = 10_000_000
) (
    output logic                            clk,
    output wtt_stamp_t                      now,
    input  logic       [NumPorts-1:0]       rx_clk,
    input  logic       [NumPorts-1:0][15:0] user_tx_data,
    input  logic       [NumPorts-1:0][ 1:0] user_tx_k,
    output logic       [NumPorts-1:0][15:0] pcs_tx_data,
    output logic       [NumPorts-1:0][ 1:0] pcs_tx_k,
    input  logic       [NumPorts-1:0][15:0] pcs_rx_data,
    input  logic       [NumPorts-1:0][ 1:0] pcs_rx_k,
    input  logic       [NumPorts-1:0][ 1:0] pcs_rx_code_err,
    input  logic       [NumPorts-1:0]       pcs_rx_aligned,
    input  logic       [NumPorts-1:0][ 4:0] pcs_rx_bitslip,
    output logic       [NumPorts-1:0][15:0] user_rx_data,
    output logic       [NumPorts-1:0][ 1:0] user_rx_k,
    output logic       [NumPorts-1:0]       user_rx_link_up
);

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic                 dmtd_clk;
  logic                 pclk;
  // A test can change the bus clock's half period at run time
  longint               pclk_half_fs = PclkPeriodFs / 2;
  // Core reset (asynchronous) also gates the model's DAC load
  // verilator lint_off SYNCASYNCNET
  logic                 rst_n;
  // verilator lint_on SYNCASYNCNET
  logic                 dmtd_rst_n;
  logic                 presetn;
  logic [ NumPorts-1:0] rx_rst_n;
  logic [NumEvents-1:0] ev_in;
  bit                   resets_applied;

  // Resets fall before the first clock edge, so every flop sees the asynchronous assert;
  // tests start after this edge
  initial begin
    resets_applied = 1'b0;
    pclk           = 1'b0;
    rst_n          = 1'b1;
    dmtd_rst_n     = 1'b1;
    presetn        = 1'b1;
    rx_rst_n       = '1;
    ev_in          = '0;
    #500;
    rst_n          = 1'b0;
    dmtd_rst_n     = 1'b0;
    presetn        = 1'b0;
    rx_rst_n       = '0;
    resets_applied = 1'b1;
  end

  always begin
    #(pclk_half_fs);
    pclk = !pclk;
  end

  // ===========================================================================
  // Oscillator, bus master and core
  // ===========================================================================

  logic [ DacWidth-1:0] dac_word;
  logic                 dac_load;
  logic [AddrWidth-1:0] paddr;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         31:0] pwdata;
  logic [          3:0] pstrb;
  logic [          2:0] pprot;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;
  logic                 pps_out;
  logic [          8:0] pps_delay_code;

  wtt_vcxo_bfm #(
      .Log2N(Log2N)
  ) u_vcxo (
      .rst_n   (rst_n),
      .dac_word(dac_word),
      .dac_load(dac_load),
      .clk     (clk),
      .dmtd_clk(dmtd_clk)
  );

  wtt_apb_bfm u_apb (
      .pclk   (pclk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  wtt_core #(
      .Port1En   (Port1En),
      .PpsEn     (PpsEn),
      .EventsEn  (EventsEn),
      .DdmtdLog2N(Log2N)
  ) u_dut (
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
  // Observation of the time base and the exchange records
  // ===========================================================================

  logic      rec_valid;
  wtt_xrec_t rec;

  assign now       = u_dut.tb_all_now;
  assign rec_valid = u_dut.xchg_all_rec_valid;
  assign rec       = u_dut.xchg_all_rec;

  wtt_truetime_mon u_true (
      .clk(clk),
      .now(now)
  );

  longint cycles;
  initial cycles = 0;
  always @(posedge clk) cycles = cycles + 1;

endmodule
