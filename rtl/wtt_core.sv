// =============================================================================
// wtt_core.sv : Wasatch-TTC time-transfer and servo core top
// =============================================================================

module wtt_core
  import wtt_pkg::*;
#(
  parameter bit          Port1En    = 1'b1,
  parameter bit          PpsEn      = 1'b1,
  parameter bit          EventsEn   = 1'b1,
  parameter int unsigned DdmtdLog2N = 14
) (
  // Clocks and resets
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          dmtd_clk,
  input  logic                          dmtd_rst_n,
  input  logic                          pclk,
  input  logic                          presetn,
  input  logic [NumPorts-1:0]           rx_clk,
  input  logic [NumPorts-1:0]           rx_rst_n,

  // APB4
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

  // User transmit, clk
  input  logic [NumPorts-1:0][15:0]     user_tx_data,
  input  logic [NumPorts-1:0][1:0]      user_tx_k,

  // PCS transmit, clk
  output logic [NumPorts-1:0][15:0]     pcs_tx_data,
  output logic [NumPorts-1:0][1:0]      pcs_tx_k,

  // PCS receive, rx_clk[p]
  input  logic [NumPorts-1:0][15:0]     pcs_rx_data,
  input  logic [NumPorts-1:0][1:0]      pcs_rx_k,
  input  logic [NumPorts-1:0][1:0]      pcs_rx_code_err,
  input  logic [NumPorts-1:0]           pcs_rx_aligned,
  input  logic [NumPorts-1:0][4:0]      pcs_rx_bitslip,

  // User receive, rx_clk[p]
  output logic [NumPorts-1:0][15:0]     user_rx_data,
  output logic [NumPorts-1:0][1:0]      user_rx_k,
  output logic [NumPorts-1:0]           user_rx_link_up,

  // Oscillator, clk
  output logic [DacWidth-1:0]           dac_word,
  output logic                          dac_load,

  // PPS, clk
  output logic                          pps_out,
  output logic [8:0]                    pps_delay_code,

  // Event inputs, asynchronous
  input  logic [NumEvents-1:0]          ev_in
);

  localparam int unsigned PortsBuilt = Port1En ? 2 : 1;

  // ===========================================================================
  // Reset synchronizers
  // ===========================================================================

  logic                clk_rst_n_sync;
  logic                dmtd_rst_n_sync;
  logic                pclk_rst_n_sync;
  logic [NumPorts-1:0] rx_rst_n_sync;

  wtt_sync_reset u_sync_reset_clk (
    .clk        (clk),
    .rst_in_n   (rst_n),
    .rst_out_n  (clk_rst_n_sync)
  );

  wtt_sync_reset u_sync_reset_dmtd (
    .clk        (dmtd_clk),
    .rst_in_n   (dmtd_rst_n),
    .rst_out_n  (dmtd_rst_n_sync)
  );

  wtt_sync_reset u_sync_reset_pclk (
    .clk        (pclk),
    .rst_in_n   (presetn),
    .rst_out_n  (pclk_rst_n_sync)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_sync_reset_rx
    wtt_sync_reset u_sync_reset_rx (
      .clk       (rx_clk[p]),
      .rst_in_n  (rx_rst_n[p]),
      .rst_out_n (rx_rst_n_sync[p])
    );
  end

  // ===========================================================================
  // Inter-unit signals
  // ===========================================================================

  wtt_cfg_t                            regs_all_cfg;
  wtt_stamp_t                          tb_all_now;
  logic                                tb_all_second;
  logic                                tb_all_stepped;

  logic                                servo_tb_step_valid;
  wtt_step_t                           servo_tb_step;
  logic                                tb_servo_step_done;
  logic                                tb_servo_step_refused;
  logic                                regs_tb_step_valid;
  wtt_step_t                           regs_tb_step;
  logic                                tb_regs_step_done;
  logic                                tb_regs_step_refused;
  logic                                regs_tb_slew_valid;
  wtt_slew_t                           regs_tb_slew;
  logic                                tb_regs_slew_busy;

  logic          [NumPorts-1:0]        xchg_framer_req_valid;
  wtt_tx_req_t   [NumPorts-1:0]        xchg_framer_req;
  logic          [NumPorts-1:0]        framer_xchg_req_ready;
  logic          [NumPorts-1:0]        framer_xchg_stamp_valid;
  wtt_tx_stamp_t [NumPorts-1:0]        framer_xchg_stamp;
  logic          [NumPorts-1:0]        framer_merger_event_toggle;
  wtt_rx_event_t [NumPorts-1:0]        framer_merger_event;
  logic          [NumPorts-1:0]        merger_framer_event_ack;
  logic          [NumPorts-1:0]        framer_xchg_msg_valid;
  wtt_rx_msg_t   [NumPorts-1:0]        framer_xchg_msg;
  logic          [NumPorts-1:0]        framer_all_link_up;
  wtt_port_count_t [NumPorts-1:0]      framer_regs_count;

  wtt_ddmtd_t    [NumPorts-1:0]        ddmtd_all_result;
  logic          [NumPorts-1:0]        ddmtd_servo_update;

  logic          [NumPorts-1:0]        merger_xchg_stamp_valid;
  wtt_rx_stamp_t [NumPorts-1:0]        merger_xchg_stamp;
  wtt_port_count_t [NumPorts-1:0]      merger_regs_count;

  logic                                xchg_all_rec_valid;
  wtt_xrec_t                           xchg_all_rec;
  wtt_port_count_t [NumPorts-1:0]      xchg_regs_count;

  wtt_servo_status_t                   servo_regs_status;
  logic                                regs_servo_dac_manual_load;

  logic          [NumEvents-1:0]       pps_regs_event_valid;
  wtt_event_cap_t [NumEvents-1:0]      pps_regs_event;
  logic                                pps_regs_pulse;

  wtt_port_count_t [NumPorts-1:0]      core_regs_count;

  // ===========================================================================
  // Time base
  // ===========================================================================

  wtt_timebase u_timebase (
    .clk                   (clk),
    .rst_n                 (clk_rst_n_sync),
    .servo_tb_step_valid   (servo_tb_step_valid),
    .servo_tb_step         (servo_tb_step),
    .tb_servo_step_done    (tb_servo_step_done),
    .tb_servo_step_refused (tb_servo_step_refused),
    .regs_tb_step_valid    (regs_tb_step_valid),
    .regs_tb_step          (regs_tb_step),
    .tb_regs_step_done     (tb_regs_step_done),
    .tb_regs_step_refused  (tb_regs_step_refused),
    .regs_tb_slew_valid    (regs_tb_slew_valid),
    .regs_tb_slew          (regs_tb_slew),
    .tb_regs_slew_busy     (tb_regs_slew_busy),
    .tb_all_now            (tb_all_now),
    .tb_all_second         (tb_all_second),
    .tb_all_stepped        (tb_all_stepped)
  );

  // ===========================================================================
  // Ports: framer and merger
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    if (p < PortsBuilt) begin : g_built
      wtt_framer u_framer (
        .clk                        (clk),
        .rst_n                      (clk_rst_n_sync),
        .rx_clk                     (rx_clk[p]),
        .rx_rst_n                   (rx_rst_n_sync[p]),
        .tb_framer_now              (tb_all_now),
        .regs_framer_link_cfg       (regs_all_cfg.link),
        .user_tx_data               (user_tx_data[p]),
        .user_tx_k                  (user_tx_k[p]),
        .pcs_tx_data                (pcs_tx_data[p]),
        .pcs_tx_k                   (pcs_tx_k[p]),
        .xchg_framer_req_valid      (xchg_framer_req_valid[p]),
        .xchg_framer_req            (xchg_framer_req[p]),
        .framer_xchg_req_ready      (framer_xchg_req_ready[p]),
        .framer_xchg_stamp_valid    (framer_xchg_stamp_valid[p]),
        .framer_xchg_stamp          (framer_xchg_stamp[p]),
        .pcs_rx_data                (pcs_rx_data[p]),
        .pcs_rx_k                   (pcs_rx_k[p]),
        .pcs_rx_code_err            (pcs_rx_code_err[p]),
        .pcs_rx_aligned             (pcs_rx_aligned[p]),
        .pcs_rx_bitslip             (pcs_rx_bitslip[p]),
        .user_rx_data               (user_rx_data[p]),
        .user_rx_k                  (user_rx_k[p]),
        .user_rx_link_up            (user_rx_link_up[p]),
        .framer_merger_event_toggle (framer_merger_event_toggle[p]),
        .framer_merger_event        (framer_merger_event[p]),
        .merger_framer_event_ack    (merger_framer_event_ack[p]),
        .framer_xchg_msg_valid      (framer_xchg_msg_valid[p]),
        .framer_xchg_msg            (framer_xchg_msg[p]),
        .framer_all_link_up         (framer_all_link_up[p]),
        .framer_regs_count          (framer_regs_count[p])
      );

      wtt_merger u_merger (
        .clk                        (clk),
        .rst_n                      (clk_rst_n_sync),
        .rx_rst_n                   (rx_rst_n[p]),
        .framer_merger_event_toggle (framer_merger_event_toggle[p]),
        .framer_merger_event        (framer_merger_event[p]),
        .merger_framer_event_ack    (merger_framer_event_ack[p]),
        .tb_merger_now              (tb_all_now),
        .ddmtd_merger_result        (ddmtd_all_result[p]),
        .merger_xchg_stamp_valid    (merger_xchg_stamp_valid[p]),
        .merger_xchg_stamp          (merger_xchg_stamp[p]),
        .merger_regs_count          (merger_regs_count[p])
      );
    end else begin : g_absent
      assign pcs_tx_data[p]                = '0;
      assign pcs_tx_k[p]                   = '0;
      assign user_rx_data[p]               = '0;
      assign user_rx_k[p]                  = '0;
      assign user_rx_link_up[p]            = 1'b0;
      assign framer_xchg_req_ready[p]      = 1'b0;
      assign framer_xchg_stamp_valid[p]    = 1'b0;
      assign framer_xchg_stamp[p]          = '0;
      assign framer_merger_event_toggle[p] = 1'b0;
      assign framer_merger_event[p]        = '0;
      assign merger_framer_event_ack[p]    = 1'b0;
      assign framer_xchg_msg_valid[p]      = 1'b0;
      assign framer_xchg_msg[p]            = '0;
      assign framer_all_link_up[p]         = 1'b0;
      assign framer_regs_count[p]          = '0;
      assign merger_xchg_stamp_valid[p]    = 1'b0;
      assign merger_xchg_stamp[p]          = '0;
      assign merger_regs_count[p]          = '0;
    end
  end

  // ===========================================================================
  // DDMTD phase detector
  // ===========================================================================

  wtt_ddmtd #(
    .PortsBuilt (PortsBuilt),
    .Log2N      (DdmtdLog2N)
  ) u_ddmtd (
    .dmtd_clk             (dmtd_clk),
    .dmtd_rst_n           (dmtd_rst_n_sync),
    .clk                  (clk),
    .rst_n                (clk_rst_n_sync),
    .clk_sample           (clk),
    .rx_clk_sample        (rx_clk),
    .regs_ddmtd_avg_log2  (regs_all_cfg.ddmtd_avg_log2),
    .regs_ddmtd_phase_tol (regs_all_cfg.ddmtd_phase_tol),
    .ddmtd_all_result     (ddmtd_all_result),
    .ddmtd_servo_update   (ddmtd_servo_update)
  );

  // ===========================================================================
  // Exchange engine
  // ===========================================================================

  wtt_exchange u_exchange (
    .clk                     (clk),
    .rst_n                   (clk_rst_n_sync),
    .regs_xchg_roles         (regs_all_cfg.roles),
    .regs_xchg_sync_log2     (regs_all_cfg.sync_log2),
    .regs_xchg_timeout       (regs_all_cfg.xchg_timeout),
    .regs_xchg_rtt_max       (regs_all_cfg.rtt_max),
    .regs_xchg_calib         (regs_all_cfg.calib),
    .tb_xchg_now             (tb_all_now),
    .tb_xchg_stepped         (tb_all_stepped),
    .framer_xchg_link_up     (framer_all_link_up),
    .merger_xchg_stamp_valid (merger_xchg_stamp_valid),
    .merger_xchg_stamp       (merger_xchg_stamp),
    .framer_xchg_msg_valid   (framer_xchg_msg_valid),
    .framer_xchg_msg         (framer_xchg_msg),
    .framer_xchg_stamp_valid (framer_xchg_stamp_valid),
    .framer_xchg_stamp       (framer_xchg_stamp),
    .xchg_framer_req_valid   (xchg_framer_req_valid),
    .xchg_framer_req         (xchg_framer_req),
    .framer_xchg_req_ready   (framer_xchg_req_ready),
    .xchg_all_rec_valid      (xchg_all_rec_valid),
    .xchg_all_rec            (xchg_all_rec),
    .xchg_regs_count         (xchg_regs_count)
  );

  // ===========================================================================
  // Servo
  // ===========================================================================

  wtt_servo u_servo (
    .clk                        (clk),
    .rst_n                      (clk_rst_n_sync),
    .regs_servo_cfg             (regs_all_cfg.servo),
    .regs_servo_en              (regs_all_cfg.servo_en),
    .regs_servo_roles           (regs_all_cfg.roles),
    .regs_servo_dac_manual      (regs_all_cfg.dac_manual),
    .regs_servo_dac_manual_load (regs_servo_dac_manual_load),
    .framer_servo_link_up       (framer_all_link_up),
    .ddmtd_servo_result         (ddmtd_all_result),
    .ddmtd_servo_update         (ddmtd_servo_update),
    .xchg_servo_rec_valid       (xchg_all_rec_valid),
    .xchg_servo_rec             (xchg_all_rec),
    .tb_servo_epoch             (tb_all_now.epoch),
    .servo_tb_step_valid        (servo_tb_step_valid),
    .servo_tb_step              (servo_tb_step),
    .tb_servo_step_done         (tb_servo_step_done),
    .tb_servo_step_refused      (tb_servo_step_refused),
    .dac_word                   (dac_word),
    .dac_load                   (dac_load),
    .servo_regs_status          (servo_regs_status)
  );

  // ===========================================================================
  // PPS and events
  // ===========================================================================

  wtt_pps_event #(
    .PpsEn    (PpsEn),
    .EventsEn (EventsEn)
  ) u_pps_event (
    .clk                  (clk),
    .rst_n                (clk_rst_n_sync),
    .tb_pps_now           (tb_all_now),
    .tb_pps_second        (tb_all_second),
    .regs_pps_en          (regs_all_cfg.pps_en),
    .regs_pps_width       (regs_all_cfg.pps_width),
    .regs_events_en       (regs_all_cfg.events_en),
    .regs_event_edges     (regs_all_cfg.event_edges),
    .ev_in                (ev_in),
    .pps_out              (pps_out),
    .pps_delay_code       (pps_delay_code),
    .pps_regs_pulse       (pps_regs_pulse),
    .pps_regs_event_valid (pps_regs_event_valid),
    .pps_regs_event       (pps_regs_event)
  );

  // ===========================================================================
  // Register file
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_count
    assign core_regs_count[p] = framer_regs_count[p] | merger_regs_count[p] | xchg_regs_count[p];
  end

  wtt_regs #(
    .Port1En    (Port1En),
    .PpsEn      (PpsEn),
    .EventsEn   (EventsEn),
    .DdmtdLog2N (DdmtdLog2N)
  ) u_regs (
    .pclk                       (pclk),
    .presetn                    (pclk_rst_n_sync),
    .paddr                      (paddr),
    .psel                       (psel),
    .penable                    (penable),
    .pwrite                     (pwrite),
    .pwdata                     (pwdata),
    .pstrb                      (pstrb),
    .pprot                      (pprot),
    .prdata                     (prdata),
    .pready                     (pready),
    .pslverr                    (pslverr),
    .irq                        (irq),
    .clk                        (clk),
    .rst_n                      (clk_rst_n_sync),
    .rst_port_n                 (rst_n),
    .regs_all_cfg               (regs_all_cfg),
    .regs_tb_step_valid         (regs_tb_step_valid),
    .regs_tb_step               (regs_tb_step),
    .tb_regs_step_done          (tb_regs_step_done),
    .tb_regs_step_refused       (tb_regs_step_refused),
    .tb_servo_step_done         (tb_servo_step_done),
    .regs_tb_slew_valid         (regs_tb_slew_valid),
    .regs_tb_slew               (regs_tb_slew),
    .tb_regs_slew_busy          (tb_regs_slew_busy),
    .regs_servo_dac_manual_load (regs_servo_dac_manual_load),
    .tb_regs_now                (tb_all_now),
    .framer_regs_link_up        (framer_all_link_up),
    .ddmtd_regs_result          (ddmtd_all_result),
    .xchg_regs_rec_valid        (xchg_all_rec_valid),
    .xchg_regs_rec              (xchg_all_rec),
    .servo_regs_status          (servo_regs_status),
    .core_regs_count            (core_regs_count),
    .pps_regs_pulse             (pps_regs_pulse),
    .pps_regs_event_valid       (pps_regs_event_valid),
    .pps_regs_event             (pps_regs_event)
  );

endmodule
