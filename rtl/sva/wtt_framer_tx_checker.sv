// =============================================================================
// wtt_framer_tx_checker.sv : transmit framer assertions
// =============================================================================

module wtt_framer_tx_checker
  import wtt_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic        [15:0] user_tx_data,
    input logic        [ 1:0] user_tx_k,
    input logic        [15:0] pcs_tx_data,
    input logic        [ 1:0] pcs_tx_k,
    input logic               xchg_framer_req_valid,
    input wtt_tx_req_t        xchg_framer_req,
    input logic               framer_xchg_req_ready,
    input logic               framer_xchg_stamp_valid,
    input logic               req_busy_q,
    input logic               req_is_msg,
    input logic               slot,
    input logic        [ 3:0] word_index_q,
    input logic               marker_out_s1
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam int unsigned PassLatency = 3;

  // ===========================================================================
  // Delayed user stream
  // ===========================================================================

  logic [PassLatency-1:0][15:0] chk_data_q;
  logic [PassLatency-1:0][ 1:0] chk_k_q;
  logic [  PassLatency:0]       chk_fill_q;
  logic                         chk_idle_first;
  logic                         chk_idle_second;
  logic                         chk_prev_idle_first_q;
  logic                         chk_replaced;
  logic                         chk_header_out;
  logic [            1:0]       chk_header_out_q;
  logic                         chk_info_first;
  logic                         chk_prev_info_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_data_q            <= '0;
      chk_k_q               <= '0;
      chk_fill_q            <= '0;
      chk_prev_idle_first_q <= 1'b0;
      chk_header_out_q      <= '0;
      chk_prev_info_first_q <= 1'b0;
    end else begin
      chk_data_q            <= {chk_data_q[PassLatency-2:0], user_tx_data};
      chk_k_q               <= {chk_k_q[PassLatency-2:0], user_tx_k};
      chk_fill_q            <= {chk_fill_q[PassLatency-1:0], 1'b1};
      chk_prev_idle_first_q <= chk_idle_first;
      chk_header_out_q      <= {chk_header_out_q[0], chk_header_out};
      chk_prev_info_first_q <= chk_info_first;
    end
  end

  assign chk_idle_first = (chk_k_q[PassLatency-1] == 2'b01) &&
      (chk_data_q[PassLatency-1] == {IdleByte1, CharK28p5});
  assign chk_idle_second = (chk_k_q[PassLatency-1] == 2'b00) &&
      (chk_data_q[PassLatency-1] == {IdleByte3, IdleByte2});

  // Placed header, and the next word's first half as the user sent it
  assign chk_replaced = chk_fill_q[PassLatency] &&
      ((pcs_tx_data != chk_data_q[PassLatency-1]) || (pcs_tx_k != chk_k_q[PassLatency-1]));
  assign chk_header_out = chk_replaced && (pcs_tx_k == 2'b01) &&
      ((pcs_tx_data == {TypeFollowUp, CharK28p5}) || (pcs_tx_data == {TypeDelayResp, CharK28p5}));
  assign chk_info_first = chk_header_out_q[1] && chk_idle_first;

  // ===========================================================================
  // Pass-through and insertion
  // ===========================================================================

  // Output differs from the user stream only on an IDLE word, or on the word
  // after a header when that word starts K28.5 D21.4.
  a_only_idle_replaced :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_replaced |-> chk_idle_first || (chk_idle_second && chk_prev_idle_first_q) ||
                     chk_info_first || chk_prev_info_first_q);

  // the info word takes the word slot right after its header
  a_header_then_info :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_header_out |=> ##1 (pcs_tx_k == 2'b01) && (pcs_tx_data == {TypeMsgInfo, CharK28p5}));

  // a core word starts with K28.5 in lane 0 and a core type
  a_core_word_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot |=> (pcs_tx_k == 2'b01) && (pcs_tx_data[7:0] == CharK28p5) &&
             (pcs_tx_data[15:12] == CoreTypeHigh) ##1 (pcs_tx_k == 2'b00));

  // no marker between the words of a message
  a_message_words_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot && req_is_msg && (word_index_q != 4'd8) |=> req_busy_q && req_is_msg);

  // ===========================================================================
  // Requests and stamps
  // ===========================================================================

  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) framer_xchg_req_ready |-> !req_busy_q);

  // a waiting request is held, or withdrawn when the port stops
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    xchg_framer_req_valid && !framer_xchg_req_ready |=>
      !xchg_framer_req_valid || $stable(
      xchg_framer_req
  ));

  // exactly one stamp per sent marker, two edges after it leaves
  a_stamp_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker_out_s1 |-> ##2 framer_xchg_stamp_valid);

  a_stamp_only_for_marker :
  assert property (@(posedge clk) disable iff (!rst_n) framer_xchg_stamp_valid |-> $past(
      marker_out_s1, 2
  ));

  a_marker_out_is_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker_out_s1 |-> (pcs_tx_k == 2'b01) && (pcs_tx_data[7:0] == CharK28p5) &&
                      ((pcs_tx_data[15:8] == TypeSync) || (pcs_tx_data[15:8] == TypeDelayReq)));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_framer_tx wtt_framer_tx_checker u_framer_tx_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .user_tx_data           (user_tx_data),
    .user_tx_k              (user_tx_k),
    .pcs_tx_data            (pcs_tx_data),
    .pcs_tx_k               (pcs_tx_k),
    .xchg_framer_req_valid  (xchg_framer_req_valid),
    .xchg_framer_req        (xchg_framer_req),
    .framer_xchg_req_ready  (framer_xchg_req_ready),
    .framer_xchg_stamp_valid(framer_xchg_stamp_valid),
    .req_busy_q             (req_busy_q),
    .req_is_msg             (req_is_msg),
    .slot                   (slot),
    .word_index_q           (word_index_q),
    .marker_out_s1          (marker_out_s1)
);
