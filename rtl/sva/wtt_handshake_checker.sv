// =============================================================================
// wtt_handshake_checker.sv : handshake crossing assertions
// =============================================================================

module wtt_handshake_checker #(
    parameter int unsigned Width = 8
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic [      1:0] src_state_q,
    input logic             src_hold_q,
    input logic             src_req_q,
    input logic             src_valid,
    input logic             src_ready,
    input logic             src_accept,
    input logic             src_complete,
    input logic             src_lost,
    input logic             src_frozen,
    input logic             src_peer_up,
    input logic [Width-1:0] src_data_q,
    input logic             src_drop,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic [      1:0] dst_state_q,
    input logic             dst_down_q,
    input logic             dst_acked_q,
    input logic             dst_ack_q,
    input logic             dst_req_sync,
    input logic             dst_take,
    input logic             dst_valid,
    input logic [Width-1:0] dst_data
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam logic [1:0] SrcHold = 2'd0;
  localparam logic [1:0] SrcWait = 2'd1;
  localparam logic [1:0] SrcUp = 2'd2;
  localparam logic [1:0] DstRestart = 2'd0;
  localparam logic [1:0] DstFrozen = 2'd1;
  localparam logic [1:0] DstLeave = 2'd2;
  localparam logic [1:0] DstUp = 2'd3;

  // ===========================================================================
  // Source side
  // ===========================================================================

  a_src_state_legal :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_state_q != 2'd3);

  a_src_hold_level :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_hold_q == (src_state_q == SrcHold));

  // data held while the request is up
  a_src_data_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_req_q |=> !src_req_q || $stable(
      src_data_q
  ));

  a_src_not_ready_pending :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_req_q |-> !src_ready);

  a_src_not_ready_hold :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_state_q == SrcHold || !src_peer_up |-> !src_ready);

  a_src_request_on_accept :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_req_q ##1 src_req_q |-> $past(
      src_accept
  ));

  // an item is only offered from the up state
  a_src_request_up :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_req_q |-> src_state_q == SrcUp);

  a_src_release_frozen :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_state_q == SrcHold ##1 src_state_q == SrcWait |-> $past(
      src_frozen
  ));

  a_src_drop_only_pending :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_drop |-> $past(
      src_req_q
  ) && !src_req_q);

  a_src_lost_or_complete :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !(src_lost && src_complete));

  a_src_accept_needs_valid :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_accept |-> src_valid);

  // ===========================================================================
  // Destination side
  // ===========================================================================

  a_dst_levels :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_down_q == (dst_state_q == DstRestart || dst_state_q == DstFrozen) &&
    dst_acked_q == (dst_state_q == DstFrozen || dst_state_q == DstLeave));

  a_dst_take_only_up :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_take |-> dst_state_q == DstUp && dst_req_sync);

  a_dst_ack_only_up :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_state_q != DstUp |=> !dst_ack_q);

  a_dst_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid);

  a_dst_data_whole :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_take |=> dst_valid && dst_data == $past(
      src_data_q
  ));

  a_dst_valid_after_take :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |-> $past(dst_take));

  a_dst_data_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !dst_valid |-> $stable(dst_data));

  a_dst_idle_in_reset :
  assert property (@(posedge dst_clk) !dst_rst_n |=> !dst_valid);

  // ===========================================================================
  // Restart sequence
  // ===========================================================================

  // Every change of the two levels flips exactly one of them, so the source
  // never samples a mix of old and new.
  a_dst_level_gray :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) $countones(
      {dst_down_q, dst_acked_q} ^ $past({dst_down_q, dst_acked_q})
  ) <= 1);

  a_dst_frozen_on_hold :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_state_q == DstRestart ##1 dst_state_q != DstRestart |-> dst_state_q == DstFrozen);

  a_dst_up_after_leave :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_state_q != DstUp ##1 dst_state_q == DstUp |-> $past(
      dst_state_q == DstLeave
  ));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_handshake wtt_handshake_checker #(
    .Width(Width)
) u_handshake_checker (
    .src_clk     (src_clk),
    .src_rst_n   (src_rst_n),
    .src_state_q (src_state_q),
    .src_hold_q  (src_hold_q),
    .src_req_q   (src_req_q),
    .src_valid   (src_valid),
    .src_ready   (src_ready),
    .src_accept  (src_accept),
    .src_complete(src_complete),
    .src_lost    (src_lost),
    .src_frozen  (src_frozen),
    .src_peer_up (src_peer_up),
    .src_data_q  (src_data_q),
    .src_drop    (src_drop),
    .dst_clk     (dst_clk),
    .dst_rst_n   (dst_rst_n),
    .dst_state_q (dst_state_q),
    .dst_down_q  (dst_down_q),
    .dst_acked_q (dst_acked_q),
    .dst_ack_q   (dst_ack_q),
    .dst_req_sync(dst_req_sync),
    .dst_take    (dst_take),
    .dst_valid   (dst_valid),
    .dst_data    (dst_data)
);
