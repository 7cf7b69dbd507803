// =============================================================================
// wtt_gl_core.sv : gate-level shell in place of wtt_core
// =============================================================================

// The synthesized netlist of the default build sits inside under the name
// wtt_core_netlist. The signals that the testbench observes inside wtt_core
// are taken from the ports of the netlist's own units, which the hierarchical
// synthesis keeps at full width.
module wtt_core
  import wtt_pkg::*;
#(
  parameter bit          Port1En    = 1'b1,
  parameter bit          PpsEn      = 1'b1,
  parameter bit          EventsEn   = 1'b1,
  parameter int unsigned DdmtdLog2N = 14
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          dmtd_clk,
  input  logic                          dmtd_rst_n,
  input  logic                          pclk,
  input  logic                          presetn,
  input  logic [NumPorts-1:0]           rx_clk,
  input  logic [NumPorts-1:0]           rx_rst_n,
  input  logic [AddrWidth-1:0]          paddr,
  input  logic                          psel,
  input  logic                          penable,
  input  logic                          pwrite,
  input  logic [31:0]                   pwdata,
  input  logic [3:0]                    pstrb,
  input  logic [2:0]                    pprot,
  output logic [31:0]                   prdata,
  output logic                          pready,
  output logic                          pslverr,
  output logic                          irq,
  input  logic [NumPorts-1:0][15:0]     user_tx_data,
  input  logic [NumPorts-1:0][1:0]      user_tx_k,
  output logic [NumPorts-1:0][15:0]     pcs_tx_data,
  output logic [NumPorts-1:0][1:0]      pcs_tx_k,
  input  logic [NumPorts-1:0][15:0]     pcs_rx_data,
  input  logic [NumPorts-1:0][1:0]      pcs_rx_k,
  input  logic [NumPorts-1:0][1:0]      pcs_rx_code_err,
  input  logic [NumPorts-1:0]           pcs_rx_aligned,
  input  logic [NumPorts-1:0][4:0]      pcs_rx_bitslip,
  output logic [NumPorts-1:0][15:0]     user_rx_data,
  output logic [NumPorts-1:0][1:0]      user_rx_k,
  output logic [NumPorts-1:0]           user_rx_link_up,
  output logic [DacWidth-1:0]           dac_word,
  output logic                          dac_load,
  output logic                          pps_out,
  output logic [8:0]                    pps_delay_code,
  input  logic [NumEvents-1:0]          ev_in
);

  // ===========================================================================
  // Build check
  // ===========================================================================

  // The netlist is the default build; any other request is refused
  initial begin
    if (!Port1En || !PpsEn || !EventsEn || DdmtdLog2N != 14) begin
      $fatal(1, "gate-level shell: the netlist is the default build, asked for %0d %0d %0d %0d",
             Port1En, PpsEn, EventsEn, DdmtdLog2N);
    end
  end

  // ===========================================================================
  // Netlist
  // ===========================================================================

  wtt_core_netlist u_netlist (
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
  // Observed signals, from the ports of the netlist's units
  // ===========================================================================

  wtt_stamp_t                          tb_all_now;
  logic                                xchg_all_rec_valid;
  wtt_xrec_t                           xchg_all_rec;
  wtt_servo_status_t                   servo_regs_status;
  wtt_cfg_t                            regs_all_cfg;
  logic          [NumPorts-1:0]        merger_xchg_stamp_valid;
  wtt_rx_stamp_t [NumPorts-1:0]        merger_xchg_stamp;
  logic          [NumPorts-1:0]        framer_xchg_msg_valid;
  wtt_rx_msg_t   [NumPorts-1:0]        framer_xchg_msg;

  assign tb_all_now              = u_netlist.u_timebase.tb_all_now;
  assign xchg_all_rec_valid      = u_netlist.u_exchange.xchg_all_rec_valid;
  assign xchg_all_rec            = u_netlist.u_exchange.xchg_all_rec;
  assign servo_regs_status       = u_netlist.u_servo.servo_regs_status;
  assign regs_all_cfg            = u_netlist.u_regs.regs_all_cfg;
  assign merger_xchg_stamp_valid = u_netlist.u_exchange.merger_xchg_stamp_valid;
  assign merger_xchg_stamp       = u_netlist.u_exchange.merger_xchg_stamp;
  assign framer_xchg_msg_valid   = u_netlist.u_exchange.framer_xchg_msg_valid;
  assign framer_xchg_msg         = u_netlist.u_exchange.framer_xchg_msg;

  // A width that differs from the package would silently shift every field
  initial begin
    if ($bits(tb_all_now) != $bits(u_netlist.u_timebase.tb_all_now) ||
        $bits(xchg_all_rec) != $bits(u_netlist.u_exchange.xchg_all_rec) ||
        $bits(servo_regs_status) != $bits(u_netlist.u_servo.servo_regs_status) ||
        $bits(regs_all_cfg) != $bits(u_netlist.u_regs.regs_all_cfg) ||
        $bits(merger_xchg_stamp) != $bits(u_netlist.u_exchange.merger_xchg_stamp) ||
        $bits(framer_xchg_msg) != $bits(u_netlist.u_exchange.framer_xchg_msg)) begin
      $fatal(1, "gate-level shell: package widths differ from the netlist's unit ports");
    end
  end

endmodule
