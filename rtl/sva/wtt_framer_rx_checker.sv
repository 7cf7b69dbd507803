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
    input logic                 rx_count_code_error,
    input logic                 rx_count_marker_refused,
    input logic                 link_up_q,
    input logic                 msg_idle
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam int BitLsbValue = 6_144;  // one bit, 2^-16 ns
  localparam int unsigned HistoryDepth = RxEventLatency + 1;

  // ===========================================================================
  // Comma at the input register
  // ===========================================================================

  logic [             1:0]       chk_comma_s0_q;
  logic [HistoryDepth-1:0][15:0] chk_data_q;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      chk_comma_s0_q <= '0;
      chk_data_q     <= '0;
    end else begin
      chk_comma_s0_q[0] <= pcs_rx_k[0] && (pcs_rx_data[7:0] == CharK28p5);
      chk_comma_s0_q[1] <= pcs_rx_k[1] && (pcs_rx_data[15:8] == CharK28p5);
      chk_data_q        <= {chk_data_q[HistoryDepth-2:0], pcs_rx_data};
    end
  end

  // Marker characters as sampled at E and the two edges after it, seen from
  // the edge at which its event leaves
  logic [7:0] chk_type;
  logic [7:0] chk_byte1;
  logic [7:0] chk_byte2;

  always_comb begin
    if (framer_merger_event.lane) begin
      chk_type  = chk_data_q[RxEventLatency-1][7:0];
      chk_byte1 = chk_data_q[RxEventLatency-1][15:8];
      chk_byte2 = chk_data_q[RxEventLatency-2][7:0];
    end else begin
      chk_type  = chk_data_q[RxEventLatency][15:8];
      chk_byte1 = chk_data_q[RxEventLatency-1][7:0];
      chk_byte2 = chk_data_q[RxEventLatency-1][15:8];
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

  // no event for a marker whose check character fails
  a_event_check :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) |-> (chk_byte2 == wtt_marker_check(
      chk_type, chk_byte1
  )) && (framer_merger_event.seq == chk_byte1) &&
      (framer_merger_event.kind == ((chk_type == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ)));

  // no event while a message is assembled or discarded, judged when the
  // marker's word was complete (two edges before the toggle in lane 1)
  a_event_no_message_lane0 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) && !framer_merger_event.lane |-> $past(
      msg_idle, 3
  ));

  a_event_no_message_lane1 :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n) $changed(
      framer_merger_event_toggle
  ) && framer_merger_event.lane |-> $past(
      msg_idle, 2
  ));

  // a dropped marker counts once
  a_count_once :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n)
    !(rx_count_code_error && rx_count_marker_refused));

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
    .rx_count_code_error       (rx_count_code_error),
    .rx_count_marker_refused   (rx_count_marker_refused),
    .link_up_q                 (link_up_q),
    .msg_idle                  (msg_idle)
);
