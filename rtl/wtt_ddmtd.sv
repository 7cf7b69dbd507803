// =============================================================================
// wtt_ddmtd.sv : DDMTD phase and frequency detector
// =============================================================================

module wtt_ddmtd
  import wtt_pkg::*;
#(
    parameter int unsigned PortsBuilt = 2,
    parameter int unsigned Log2N      = 14
) (
    input  logic                      dmtd_clk,
    input  logic                      dmtd_rst_n,
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clk_sample,
    // verilator lint_off UNUSEDSIGNAL
    // ports left out at build time leave their sample inputs open
    input  logic       [NumPorts-1:0] rx_clk_sample,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [         2:0] regs_ddmtd_avg_log2,
    input  logic       [         7:0] regs_ddmtd_phase_tol,
    output wtt_ddmtd_t [NumPorts-1:0] ddmtd_all_result,
    output logic       [NumPorts-1:0] ddmtd_servo_update
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned TagWidth = 20;
  localparam int unsigned SumWidth = TagWidth + 7;
  localparam int unsigned CfgWidth = 3 + 8;
  localparam int unsigned MsgWidth = 3 + PhaseWidth + 2 * SumWidth;

  if (Log2N < 8 || Log2N > PhaseWidth) begin : g_bad_ratio
    $error("wtt_ddmtd: Log2N must lie in 8 to 14");
  end

  if (PortsBuilt < 1 || PortsBuilt > NumPorts) begin : g_bad_ports
    $error("wtt_ddmtd: PortsBuilt must lie in 1 to NumPorts");
  end

  typedef struct packed {
    logic                freq_update;
    logic                freq_valid;
    logic                phase_valid;
    wtt_phase_t          phase;
    logic [SumWidth-1:0] sum_local;
    logic [SumWidth-1:0] sum_rx;
  } wtt_ddmtd_msg_t;

  typedef struct packed {
    logic [2:0] avg_log2;
    logic [7:0] phase_tol;
  } wtt_ddmtd_cfg_t;

  // ===========================================================================
  // Helper-cycle counter
  // ===========================================================================

  logic [TagWidth-1:0] count_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Configuration crossing
  // ===========================================================================

  // The settings are quasi-static and are sent again whenever the crossing
  // is free, so a reset on either side needs no special handling.
  wtt_ddmtd_cfg_t regs_cfg;
  wtt_ddmtd_cfg_t cfg_dst_data;
  wtt_ddmtd_cfg_t cfg_q;
  // verilator lint_off UNUSEDSIGNAL
  // the settings are resent, so readiness and drops need no action
  logic           cfg_src_ready;
  logic           cfg_src_drop;
  // verilator lint_on UNUSEDSIGNAL
  logic           cfg_dst_valid;
  logic           cfg_valid_q;

  assign regs_cfg.avg_log2  = regs_ddmtd_avg_log2;
  assign regs_cfg.phase_tol = regs_ddmtd_phase_tol;

  wtt_handshake #(
      .Width(CfgWidth)
  ) u_handshake_cfg (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(1'b1),
      .src_ready(cfg_src_ready),
      .src_data (regs_cfg),
      .src_drop (cfg_src_drop),
      .dst_clk  (dmtd_clk),
      .dst_rst_n(dmtd_rst_n),
      .dst_valid(cfg_dst_valid),
      .dst_data (cfg_dst_data)
  );

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      cfg_q       <= '0;
      cfg_valid_q <= 1'b0;
    end else if (cfg_dst_valid) begin
      cfg_q       <= cfg_dst_data;
      cfg_valid_q <= 1'b1;
    end
  end

  // ===========================================================================
  // DDMTD reset seen on clk
  // ===========================================================================

  // The helper reset is sampled as data, not used as a reset, because
  // dmtd_result_run steers clk flops that rst_n alone clears. An asynchronous
  // assertion could otherwise reach them inside their setup window.
  logic dmtd_result_run;

  wtt_sync_bit u_sync_dmtd_run (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(dmtd_rst_n),
      .q_sync (dmtd_result_run)
  );

  // ===========================================================================
  // Local channel
  // ===========================================================================

  logic                local_edge_valid;
  logic [TagWidth-1:0] local_edge_tag;
  logic [TagWidth-1:0] local_edge_period;
  logic                local_period_ok;
  logic                local_alive;
  logic [SumWidth-1:0] local_sum;
  logic [         2:0] local_sum_avg_log2;
  logic                local_sum_ok;

  wtt_ddmtd_channel #(
      .Log2N   (Log2N),
      .TagWidth(TagWidth)
  ) u_channel_local (
      .dmtd_clk               (dmtd_clk),
      .dmtd_rst_n             (dmtd_rst_n),
      .clock_sample           (clk_sample),
      .count_channel_tag      (count_q),
      .channel_all_edge_valid (local_edge_valid),
      .channel_all_edge_tag   (local_edge_tag),
      .channel_all_edge_period(local_edge_period),
      .channel_all_period_ok  (local_period_ok),
      .channel_all_alive      (local_alive)
  );

  wtt_ddmtd_local #(
      .TagWidth(TagWidth),
      .SumWidth(SumWidth)
  ) u_local (
      .dmtd_clk                 (dmtd_clk),
      .dmtd_rst_n               (dmtd_rst_n),
      .cfg_local_valid          (cfg_valid_q),
      .cfg_local_avg_log2       (cfg_q.avg_log2),
      .channel_local_edge_valid (local_edge_valid),
      .channel_local_edge_period(local_edge_period),
      .channel_local_period_ok  (local_period_ok),
      .channel_local_alive      (local_alive),
      .local_port_sum           (local_sum),
      .local_port_sum_avg_log2  (local_sum_avg_log2),
      .local_port_sum_ok        (local_sum_ok)
  );

  // ===========================================================================
  // Receive ports
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    if (p < PortsBuilt) begin : g_built
      logic                          rx_edge_valid;
      logic           [TagWidth-1:0] rx_edge_tag;
      logic           [TagWidth-1:0] rx_edge_period;
      logic                          rx_period_ok;
      logic                          rx_alive;
      wtt_ddmtd_msg_t                msg_src;
      wtt_ddmtd_msg_t                msg_dst;
      logic                          msg_src_valid;
      logic                          msg_src_ready;
      // verilator lint_off UNUSEDSIGNAL
      logic                          msg_src_drop;
      // verilator lint_on UNUSEDSIGNAL
      logic                          msg_dst_valid;

      wtt_ddmtd_channel #(
          .Log2N   (Log2N),
          .TagWidth(TagWidth)
      ) u_channel_rx (
          .dmtd_clk               (dmtd_clk),
          .dmtd_rst_n             (dmtd_rst_n),
          .clock_sample           (rx_clk_sample[p]),
          .count_channel_tag      (count_q),
          .channel_all_edge_valid (rx_edge_valid),
          .channel_all_edge_tag   (rx_edge_tag),
          .channel_all_edge_period(rx_edge_period),
          .channel_all_period_ok  (rx_period_ok),
          .channel_all_alive      (rx_alive)
      );

      wtt_ddmtd_port #(
          .Log2N   (Log2N),
          .TagWidth(TagWidth),
          .SumWidth(SumWidth)
      ) u_port (
          .dmtd_clk                (dmtd_clk),
          .dmtd_rst_n              (dmtd_rst_n),
          .cfg_port_valid          (cfg_valid_q),
          .cfg_port_avg_log2       (cfg_q.avg_log2),
          .cfg_port_phase_tol      (cfg_q.phase_tol),
          .channel_port_edge_valid (rx_edge_valid),
          .channel_port_edge_tag   (rx_edge_tag),
          .channel_port_edge_period(rx_edge_period),
          .channel_port_period_ok  (rx_period_ok),
          .channel_port_alive      (rx_alive),
          .local_port_tag          (local_edge_tag),
          .local_port_alive        (local_alive),
          .local_port_sum          (local_sum),
          .local_port_sum_avg_log2 (local_sum_avg_log2),
          .local_port_sum_ok       (local_sum_ok),
          .port_result_valid       (msg_src_valid),
          .port_result_ready       (msg_src_ready),
          .port_result_freq_update (msg_src.freq_update),
          .port_result_freq_valid  (msg_src.freq_valid),
          .port_result_phase_valid (msg_src.phase_valid),
          .port_result_phase       (msg_src.phase),
          .port_result_sum_local   (msg_src.sum_local),
          .port_result_sum_rx      (msg_src.sum_rx)
      );

      // A message lost to a reset of clk is not sent again, because the
      // result register is reset with it and the next window refills it.
      wtt_handshake #(
          .Width(MsgWidth)
      ) u_handshake_msg (
          .src_clk  (dmtd_clk),
          .src_rst_n(dmtd_rst_n),
          .src_valid(msg_src_valid),
          .src_ready(msg_src_ready),
          .src_data (msg_src),
          .src_drop (msg_src_drop),
          .dst_clk  (clk),
          .dst_rst_n(rst_n),
          .dst_valid(msg_dst_valid),
          .dst_data (msg_dst)
      );

      wtt_ddmtd_result #(
          .Log2N   (Log2N),
          .SumWidth(SumWidth)
      ) u_result (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .dmtd_result_run        (dmtd_result_run),
          .port_result_valid      (msg_dst_valid),
          .port_result_freq_update(msg_dst.freq_update),
          .port_result_freq_valid (msg_dst.freq_valid),
          .port_result_phase_valid(msg_dst.phase_valid),
          .port_result_phase      (msg_dst.phase),
          .port_result_sum_local  (msg_dst.sum_local),
          .port_result_sum_rx     (msg_dst.sum_rx),
          .ddmtd_all_result       (ddmtd_all_result[p]),
          .ddmtd_servo_update     (ddmtd_servo_update[p])
      );
    end else begin : g_absent
      assign ddmtd_all_result[p]   = '0;
      assign ddmtd_servo_update[p] = 1'b0;
    end
  end

endmodule
