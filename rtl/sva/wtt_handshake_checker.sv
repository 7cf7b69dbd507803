// =============================================================================
// wtt_handshake_checker.sv : handshake crossing assertions
// =============================================================================

module wtt_handshake_checker #(
    parameter int unsigned Width = 8
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_link_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic             src_accept,
    input logic             src_complete,
    input logic             src_lost,
    input logic             src_pending_q,
    input logic             src_req_q,
    input logic [Width-1:0] src_data_q,
    input logic             src_drop,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_link_rst_n,
    input logic             dst_take,
    input logic             dst_valid,
    input logic [Width-1:0] dst_data
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  // ===========================================================================
  // Item counts per side
  // ===========================================================================

  logic [31:0] chk_accepted_q;
  logic [31:0] chk_delivered_q;

  always_ff @(posedge src_clk or negedge src_link_rst_n) begin
    if (!src_link_rst_n) begin
      chk_accepted_q <= '0;
    end else if (src_accept) begin
      chk_accepted_q <= chk_accepted_q + 1'b1;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_link_rst_n) begin
    if (!dst_link_rst_n) begin
      chk_delivered_q <= '0;
    end else if (dst_take) begin
      chk_delivered_q <= chk_delivered_q + 1'b1;
    end
  end

  // ===========================================================================
  // Source side
  // ===========================================================================

  // data held while the item is in flight
  a_src_data_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_pending_q && !src_complete && !src_lost |=> $stable(
      src_data_q
  ));

  a_src_not_ready_pending :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_pending_q |-> !src_ready);

  a_src_not_ready_link_reset :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_link_rst_n |-> !src_ready);

  // Checks of link-domain state also stop on each side's own input reset,
  // because a link reset that starts low from power-up applies only at an edge.
  a_src_request_on_accept :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_link_rst_n)
    src_req_q != $past(
      src_req_q
  ) |-> $past(
      src_accept
  ));

  a_src_drop_only_pending :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_drop |-> $past(
      src_pending_q
  ) && !src_pending_q);

  a_src_accept_needs_valid :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_accept |-> src_valid);

  // ===========================================================================
  // Destination side
  // ===========================================================================

  a_dst_valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_link_rst_n)
    dst_valid |=> !dst_valid);

  // no delivery without a pending request, and never of a changing word
  a_dst_take_has_request :
  assert property (@(posedge dst_clk)
    disable iff (!src_rst_n || !src_link_rst_n || !dst_rst_n || !dst_link_rst_n)
    dst_take |-> src_pending_q);

  a_dst_data_whole :
  assert property (@(posedge dst_clk)
    disable iff (!src_rst_n || !src_link_rst_n || !dst_rst_n || !dst_link_rst_n)
    dst_take |=> dst_valid && dst_data == $past(
      src_data_q
  ));

  a_dst_valid_after_take :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_link_rst_n)
    dst_valid |-> $past(
      dst_take
  ));

  a_dst_never_twice :
  assert property (@(posedge dst_clk)
    disable iff (!src_rst_n || !src_link_rst_n || !dst_rst_n || !dst_link_rst_n)
    dst_take |-> chk_delivered_q < chk_accepted_q);

  a_dst_data_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_link_rst_n)
    !dst_valid |-> $stable(
      dst_data
  ));

  a_dst_idle_in_reset :
  assert property (@(posedge dst_clk) !dst_rst_n |=> !dst_valid);

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_handshake wtt_handshake_checker #(
    .Width(Width)
) u_handshake_checker (
    .src_clk       (src_clk),
    .src_rst_n     (src_rst_n),
    .src_link_rst_n(src_link_rst_n),
    .src_valid     (src_valid),
    .src_ready     (src_ready),
    .src_accept    (src_accept),
    .src_complete  (src_complete),
    .src_lost      (src_lost),
    .src_pending_q (src_pending_q),
    .src_req_q     (src_req_q),
    .src_data_q    (src_data_q),
    .src_drop      (src_drop),
    .dst_clk       (dst_clk),
    .dst_rst_n     (dst_rst_n),
    .dst_link_rst_n(dst_link_rst_n),
    .dst_take      (dst_take),
    .dst_valid     (dst_valid),
    .dst_data      (dst_data)
);
