// =============================================================================
// wtt_framer_rx_checker.sv : receive framer assertions
// =============================================================================

module wtt_framer_rx_checker
  import wtt_pkg::*;
(
    input logic                 rx_clk,
    input logic                 rx_rst_n,
    input logic          [15:0] pcs_rx_data,
    input logic          [ 1:0] pcs_rx_k,
    input logic          [15:0] user_rx_data,
    input logic          [ 1:0] user_rx_k,
    input logic                 user_rx_link_up,
    input logic                 framer_merger_event_toggle,
    input wtt_rx_event_t        framer_merger_event,
    input logic                 cross_rx_event_ack,
    input logic                 rx_cross_msg_valid,
    input logic                 cross_rx_msg_ready,
    input wtt_rx_msg_t          rx_cross_msg,
    input logic                 link_up_q
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam int BitLsbValue = 6_144;  // one bit, 2^-16 ns


  // ===========================================================================
  // Comma at the input register
  // ===========================================================================

  logic [1:0] chk_comma_s0_q;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      chk_comma_s0_q <= '0;
    end else begin
      chk_comma_s0_q[0] <= pcs_rx_k[0] && (pcs_rx_data[7:0] == CharK28p5);
      chk_comma_s0_q[1] <= pcs_rx_k[1] && (pcs_rx_data[15:8] == CharK28p5);
    end
  end

  // ===========================================================================
  // Timing event
  // ===========================================================================

  a_event_when_idle :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) |-> $past(
      framer_merger_event_toggle == cross_rx_event_ack
  ));

  a_event_held :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) !$changed(
      framer_merger_event_toggle
  ) |-> $stable(
      framer_merger_event
  ));

  // toggle leaves exactly RxEventLatency edges after E
  a_event_latency_lane0 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) && !framer_merger_event.lane |-> $past(
      chk_comma_s0_q[0], RxEventLatency
  ));

  a_event_latency_lane1 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) && framer_merger_event.lane |-> $past(
      chk_comma_s0_q[1], RxEventLatency
  ));

  a_event_corr :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) |-> (32'(signed'(framer_merger_event.corr)) == (framer_merger_event.lane ? 32'(CharLsb) : 32'd0)
         - 32'(framer_merger_event.bitslip) * BitLsbValue));

  // ===========================================================================
  // Messages and user stream
  // ===========================================================================

  a_msg_held :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
    rx_cross_msg_valid && !cross_rx_msg_ready |=> rx_cross_msg_valid && $stable(
      rx_cross_msg
  ));

  a_user_idle_when_down :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
    !user_rx_link_up |-> (user_rx_data == '0) && (user_rx_k == '0));

  a_link_up_follows :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) user_rx_link_up |-> $past(link_up_q));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_framer_rx wtt_framer_rx_checker u_framer_rx_checker (
    .rx_clk                    (rx_clk),
    .rx_rst_n                  (rx_rst_n),
    .pcs_rx_data               (pcs_rx_data),
    .pcs_rx_k                  (pcs_rx_k),
    .user_rx_data              (user_rx_data),
    .user_rx_k                 (user_rx_k),
    .user_rx_link_up           (user_rx_link_up),
    .framer_merger_event_toggle(framer_merger_event_toggle),
    .framer_merger_event       (framer_merger_event),
    .cross_rx_event_ack        (cross_rx_event_ack),
    .rx_cross_msg_valid        (rx_cross_msg_valid),
    .cross_rx_msg_ready        (cross_rx_msg_ready),
    .rx_cross_msg              (rx_cross_msg),
    .link_up_q                 (link_up_q)
);
