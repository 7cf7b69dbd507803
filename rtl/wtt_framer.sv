// =============================================================================
// wtt_framer.sv : link framer of one port
// =============================================================================

module wtt_framer
  import wtt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          rx_clk,
    input logic          rx_rst_n,
    input wtt_stamp_t    tb_framer_now,
    input wtt_link_cfg_t regs_framer_link_cfg,

    // Transmit, clk
    input  logic          [15:0] user_tx_data,
    input  logic          [ 1:0] user_tx_k,
    output logic          [15:0] pcs_tx_data,
    output logic          [ 1:0] pcs_tx_k,
    input  logic                 xchg_framer_req_valid,
    input  wtt_tx_req_t          xchg_framer_req,
    output logic                 framer_xchg_req_ready,
    output logic                 framer_xchg_stamp_valid,
    output wtt_tx_stamp_t        framer_xchg_stamp,

    // Receive, rx_clk
    input  logic          [15:0] pcs_rx_data,
    input  logic          [ 1:0] pcs_rx_k,
    input  logic          [ 1:0] pcs_rx_code_err,
    input  logic                 pcs_rx_aligned,
    input  logic          [ 4:0] pcs_rx_bitslip,
    output logic          [15:0] user_rx_data,
    output logic          [ 1:0] user_rx_k,
    output logic                 user_rx_link_up,
    output logic                 framer_merger_event_toggle,
    output wtt_rx_event_t        framer_merger_event,
    input  logic                 merger_framer_event_ack,

    // Crossed to clk
    output logic            framer_xchg_msg_valid,
    output wtt_rx_msg_t     framer_xchg_msg,
    output logic            framer_all_link_up,
    output wtt_port_count_t framer_regs_count
);

  localparam int unsigned LinkCfgWidth = $bits(wtt_link_cfg_t);
  localparam int unsigned MsgWidth = $bits(wtt_rx_msg_t);
  localparam int unsigned PendWidth = 6;
  localparam int unsigned OweWidth = 10;

  // rx-side counts in flight to clk
  typedef struct packed {
    logic [PendWidth-1:0] marker_refused;
    logic [PendWidth-1:0] code_error;
    logic [PendWidth-1:0] msg_bad;
    logic [PendWidth-1:0] event_drop;
  } count_batch_t;

  localparam int unsigned CountWidth = $bits(count_batch_t);

  // ===========================================================================
  // Transmit
  // ===========================================================================

  wtt_framer_tx u_tx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tb_framer_now          (tb_framer_now),
      .user_tx_data           (user_tx_data),
      .user_tx_k              (user_tx_k),
      .pcs_tx_data            (pcs_tx_data),
      .pcs_tx_k               (pcs_tx_k),
      .xchg_framer_req_valid  (xchg_framer_req_valid),
      .xchg_framer_req        (xchg_framer_req),
      .framer_xchg_req_ready  (framer_xchg_req_ready),
      .framer_xchg_stamp_valid(framer_xchg_stamp_valid),
      .framer_xchg_stamp      (framer_xchg_stamp)
  );

  // ===========================================================================
  // Receive
  // ===========================================================================

  wtt_link_cfg_t link_cfg_rx_q;
  logic          link_cfg_valid_rx_q;
  logic          event_ack_rx_sync;
  logic          rx_cross_msg_valid;
  logic          cross_rx_msg_ready;
  wtt_rx_msg_t   rx_cross_msg;
  logic          rx_count_code_error;
  logic          rx_count_msg_bad;
  logic          rx_count_event_drop;
  logic          rx_count_marker_refused;

  wtt_sync_bit u_sync_event_ack (
      .clk    (rx_clk),
      .rst_n  (rx_rst_n),
      .d_async(merger_framer_event_ack),
      .q_sync (event_ack_rx_sync)
  );

  wtt_framer_rx u_rx (
      .rx_clk                    (rx_clk),
      .rx_rst_n                  (rx_rst_n),
      .pcs_rx_data               (pcs_rx_data),
      .pcs_rx_k                  (pcs_rx_k),
      .pcs_rx_code_err           (pcs_rx_code_err),
      .pcs_rx_aligned            (pcs_rx_aligned),
      .pcs_rx_bitslip            (pcs_rx_bitslip),
      .cross_rx_link_cfg         (link_cfg_rx_q),
      .cross_rx_link_cfg_valid   (link_cfg_valid_rx_q),
      .user_rx_data              (user_rx_data),
      .user_rx_k                 (user_rx_k),
      .user_rx_link_up           (user_rx_link_up),
      .framer_merger_event_toggle(framer_merger_event_toggle),
      .framer_merger_event       (framer_merger_event),
      .cross_rx_event_ack        (event_ack_rx_sync),
      .rx_cross_msg_valid        (rx_cross_msg_valid),
      .cross_rx_msg_ready        (cross_rx_msg_ready),
      .rx_cross_msg              (rx_cross_msg),
      .rx_count_code_error       (rx_count_code_error),
      .rx_count_msg_bad          (rx_count_msg_bad),
      .rx_count_event_drop       (rx_count_event_drop),
      .rx_count_marker_refused   (rx_count_marker_refused)
  );

  // ===========================================================================
  // Link configuration to rx
  // ===========================================================================

  // The configuration is sent again whenever it changes, and also while the
  // rx side reports that it holds none (after an rx reset).
  wtt_link_cfg_t link_cfg_sent_q;
  logic          link_cfg_sent_valid_q;
  logic          link_cfg_valid_sync;
  logic          link_cfg_src_valid;
  logic          link_cfg_src_ready;
  logic          link_cfg_src_drop;
  logic          link_cfg_dst_valid;
  wtt_link_cfg_t link_cfg_dst_data;

  wtt_sync_bit u_sync_link_cfg_valid (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(link_cfg_valid_rx_q),
      .q_sync (link_cfg_valid_sync)
  );

  assign link_cfg_src_valid = !link_cfg_sent_valid_q || !link_cfg_valid_sync ||
      (regs_framer_link_cfg != link_cfg_sent_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_cfg_sent_q       <= '0;
      link_cfg_sent_valid_q <= 1'b0;
    end else if (link_cfg_src_drop) begin
      link_cfg_sent_valid_q <= 1'b0;
    end else if (link_cfg_src_valid && link_cfg_src_ready) begin
      link_cfg_sent_q       <= regs_framer_link_cfg;
      link_cfg_sent_valid_q <= 1'b1;
    end
  end

  wtt_handshake #(
      .Width(LinkCfgWidth)
  ) u_cross_link_cfg (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(link_cfg_src_valid),
      .src_ready(link_cfg_src_ready),
      .src_data (regs_framer_link_cfg),
      .src_drop (link_cfg_src_drop),
      .dst_clk  (rx_clk),
      .dst_rst_n(rx_rst_n),
      .dst_valid(link_cfg_dst_valid),
      .dst_data (link_cfg_dst_data)
  );

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      link_cfg_rx_q       <= '0;
      link_cfg_valid_rx_q <= 1'b0;
    end else if (link_cfg_dst_valid) begin
      link_cfg_rx_q       <= link_cfg_dst_data;
      link_cfg_valid_rx_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Messages to clk
  // ===========================================================================

  logic msg_src_drop;

  wtt_handshake #(
      .Width(MsgWidth)
  ) u_cross_msg (
      .src_clk  (rx_clk),
      .src_rst_n(rx_rst_n),
      .src_valid(rx_cross_msg_valid),
      .src_ready(cross_rx_msg_ready),
      .src_data (rx_cross_msg),
      .src_drop (msg_src_drop),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(framer_xchg_msg_valid),
      .dst_data (framer_xchg_msg)
  );

  // ===========================================================================
  // Counts to clk
  // ===========================================================================

  // Counts gather in small rx-side totals that cross as one batch. The clk
  // side pays them out as one pulse per cycle per count.
  count_batch_t count_pend_q;
  count_batch_t count_pend_add;
  logic         count_src_valid;
  logic         count_src_ready;
  // verilator lint_off UNUSEDSIGNAL
  logic         count_src_drop;  // see the crossing below
  // verilator lint_on UNUSEDSIGNAL
  logic         count_dst_valid;
  count_batch_t count_dst_data;

  function automatic logic [PendWidth-1:0] pend_add(logic [PendWidth-1:0] base, logic [1:0] inc);
    logic [PendWidth:0] sum;
    sum = {1'b0, base} + (PendWidth + 1)'(inc);
    return sum[PendWidth] ? '1 : sum[PendWidth-1:0];
  endfunction

  assign count_src_valid = count_pend_q != '0;

  always_comb begin
    count_batch_t base;

    base                          = (count_src_valid && count_src_ready) ? '0 : count_pend_q;
    count_pend_add.code_error     = pend_add(base.code_error, {1'b0, rx_count_code_error});
    count_pend_add.msg_bad        = pend_add(base.msg_bad, 2'(rx_count_msg_bad) + 2'(msg_src_drop));
    count_pend_add.event_drop     = pend_add(base.event_drop, {1'b0, rx_count_event_drop});
    count_pend_add.marker_refused = pend_add(base.marker_refused, {1'b0, rx_count_marker_refused});
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      count_pend_q <= '0;
    end else begin
      count_pend_q <= count_pend_add;
    end
  end

  // A batch lost to a clk-side reset needs no recovery, because that reset
  // also clears the counters it was going to.
  wtt_handshake #(
      .Width(CountWidth)
  ) u_cross_count (
      .src_clk  (rx_clk),
      .src_rst_n(rx_rst_n),
      .src_valid(count_src_valid),
      .src_ready(count_src_ready),
      .src_data (count_pend_q),
      .src_drop (count_src_drop),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(count_dst_valid),
      .dst_data (count_dst_data)
  );

  logic [OweWidth-1:0] owe_code_error_q;
  logic [OweWidth-1:0] owe_msg_bad_q;
  logic [OweWidth-1:0] owe_event_drop_q;
  logic [OweWidth-1:0] owe_refused_q;

  // A batch is added in a cycle without payout, so each path has one add.
  function automatic logic [OweWidth-1:0] owe_next(logic [OweWidth-1:0] owe, logic take,
                                                   logic [PendWidth-1:0] batch);
    logic [OweWidth:0] sum;
    if (take) begin
      sum = {1'b0, owe} + (OweWidth + 1)'(batch);
      return sum[OweWidth] ? '1 : sum[OweWidth-1:0];
    end else if (owe != '0) begin
      return owe - 1'b1;
    end else begin
      return owe;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_code_error_q <= '0;
      owe_msg_bad_q    <= '0;
      owe_event_drop_q <= '0;
      owe_refused_q    <= '0;
    end else begin
      owe_code_error_q <= owe_next(owe_code_error_q, count_dst_valid, count_dst_data.code_error);
      owe_msg_bad_q    <= owe_next(owe_msg_bad_q, count_dst_valid, count_dst_data.msg_bad);
      owe_event_drop_q <= owe_next(owe_event_drop_q, count_dst_valid, count_dst_data.event_drop);
      owe_refused_q    <= owe_next(owe_refused_q, count_dst_valid, count_dst_data.marker_refused);
    end
  end

  // ===========================================================================
  // Link state to clk
  // ===========================================================================

  logic link_up_sync;
  logic link_up_sync_q;

  wtt_sync_bit u_sync_link_up (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(user_rx_link_up),
      .q_sync (link_up_sync)
  );

  // The exchange fields of the count bus belong to the exchange engine
  wtt_port_count_t link_count;

  always_comb begin
    link_count                = '0;
    link_count.link_down      = link_up_sync_q && !link_up_sync;
    link_count.code_error     = (owe_code_error_q != '0) && !count_dst_valid;
    link_count.msg_bad        = (owe_msg_bad_q != '0) && !count_dst_valid;
    link_count.event_drop     = (owe_event_drop_q != '0) && !count_dst_valid;
    link_count.marker_refused = (owe_refused_q != '0) && !count_dst_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_sync_q    <= 1'b0;
      framer_regs_count <= '0;
    end else begin
      link_up_sync_q    <= link_up_sync;
      framer_regs_count <= link_count;
    end
  end

  assign framer_all_link_up = link_up_sync;

endmodule
