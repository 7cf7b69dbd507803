// =============================================================================
// wtt_handshake_props.sv : handshake end-to-end delivery properties
// =============================================================================

module wtt_handshake_props #(
    parameter int unsigned Width       = 8,
    parameter int unsigned DeliverWait = 2,
    parameter int unsigned ReturnWait  = 24,
    parameter int unsigned IdleWait    = 24
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [Width-1:0] src_data,
    input logic             src_drop,
    input logic             src_req_q,
    input logic [Width-1:0] src_data_q,
    input logic [     13:0] src_side_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_up,
    input logic             dst_ack_q,
    input logic             dst_take,
    input logic             dst_valid,
    input logic [Width-1:0] dst_data,
    input logic [     10:0] dst_side_q
);

  // verilator lint_off SYNCASYNCNET

  localparam int unsigned CountWidth = 2;
  localparam int unsigned WaitWidth = 5;

  // ===========================================================================
  // Reference of the item in flight
  // ===========================================================================

  // The reference restarts only while both sides are in reset. An item offered
  // before a reset of one side alone may still be delivered, at most once. The
  // accept notes the delivery count it expects to see at its own delivery.
  logic                  chk_ref_rst_n;
  logic                  chk_both_up;
  logic                  chk_accept;
  logic [CountWidth-1:0] chk_take_count_q;
  logic [CountWidth-1:0] chk_accept_mark_q;
  logic [     Width-1:0] chk_sent_data_q;
  logic                  chk_fresh_q;
  logic [     Width-1:0] chk_expect_q;

  assign chk_ref_rst_n = src_rst_n || dst_rst_n;
  assign chk_both_up   = src_rst_n && dst_rst_n;
  assign chk_accept    = src_valid && src_ready;

  always_ff @(posedge src_clk or negedge chk_ref_rst_n) begin
    if (!chk_ref_rst_n) begin
      chk_accept_mark_q <= '1;
    end else if (chk_accept) begin
      chk_accept_mark_q <= chk_take_count_q;
    end
  end

  always_ff @(posedge src_clk) begin
    if (chk_accept) begin
      chk_sent_data_q <= src_data;
    end
  end

  always_ff @(posedge dst_clk or negedge chk_ref_rst_n) begin
    if (!chk_ref_rst_n) begin
      chk_take_count_q <= '0;
      chk_fresh_q      <= 1'b0;
      chk_expect_q     <= '0;
    end else begin
      chk_fresh_q  <= dst_take && (chk_take_count_q == chk_accept_mark_q);
      chk_expect_q <= chk_sent_data_q;
      if (dst_take) begin
        chk_take_count_q <= chk_take_count_q + 1'b1;
      end
    end
  end

  // accepted and not yet returned or dropped, in the source's own domain
  logic chk_owed_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      chk_owed_q <= 1'b0;
    end else if (chk_accept) begin
      chk_owed_q <= 1'b1;
    end else if (src_ready || src_drop) begin
      chk_owed_q <= 1'b0;
    end
  end

  // request level of the previous source cycle
  logic chk_req_past_q;
  logic chk_req_fell;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      chk_req_past_q <= 1'b0;
    end else begin
      chk_req_past_q <= src_req_q;
    end
  end

  assign chk_req_fell = chk_req_past_q && !src_req_q;

  // Delivery toggle and its value at the accept. Neither is reset, because
  // only their difference counts, and it must survive a destination reset.
  logic chk_deliver_toggle_q;
  logic chk_accept_toggle_q;
  logic chk_item_delivered;

  always_ff @(posedge dst_clk) begin
    if (dst_take) begin
      chk_deliver_toggle_q <= !chk_deliver_toggle_q;
    end
  end

  always_ff @(posedge src_clk) begin
    if (chk_accept) begin
      chk_accept_toggle_q <= chk_deliver_toggle_q;
    end
  end

  assign chk_item_delivered = chk_deliver_toggle_q != chk_accept_toggle_q;

  // ===========================================================================
  // Waits
  // ===========================================================================

  // A round is a source edge with at least one destination edge since the
  // previous round. Waits that need both sides to act are bounded in rounds,
  // so that neither clock ratio can stretch them.
  logic chk_dst_tick_q;
  logic chk_dst_tick_seen_q;
  logic chk_round;

  always_ff @(posedge dst_clk) begin
    chk_dst_tick_q <= !chk_dst_tick_q;
  end

  assign chk_round = chk_dst_tick_q != chk_dst_tick_seen_q;

  always_ff @(posedge src_clk) begin
    chk_dst_tick_seen_q <= chk_dst_tick_q;
  end

  // accepted and not yet returned, restarted by a reset of either side
  logic chk_inflight_q;

  always_ff @(posedge src_clk or negedge chk_both_up) begin
    if (!chk_both_up) begin
      chk_inflight_q <= 1'b0;
    end else if (chk_accept) begin
      chk_inflight_q <= 1'b1;
    end else if (src_ready) begin
      chk_inflight_q <= 1'b0;
    end
  end

  logic [WaitWidth-1:0] chk_deliver_wait_q;
  logic [WaitWidth-1:0] chk_return_wait_q;
  logic [WaitWidth-1:0] chk_idle_wait_q;
  logic                 chk_offered;
  logic                 chk_returning;
  logic                 chk_idle_stall;

  // offered to a destination that is up, in destination edges
  assign chk_offered = src_req_q && dst_up && !dst_ack_q && !dst_take;

  always_ff @(posedge dst_clk or negedge chk_both_up) begin
    if (!chk_both_up) begin
      chk_deliver_wait_q <= '0;
    end else if (!chk_offered) begin
      chk_deliver_wait_q <= '0;
    end else if (chk_deliver_wait_q != '1) begin
      chk_deliver_wait_q <= chk_deliver_wait_q + 1'b1;
    end
  end

  assign chk_returning  = chk_inflight_q && chk_item_delivered && !src_ready;
  assign chk_idle_stall = !chk_inflight_q && !src_ready;

  always_ff @(posedge src_clk or negedge chk_both_up) begin
    if (!chk_both_up) begin
      chk_return_wait_q <= '0;
      chk_idle_wait_q   <= '0;
    end else begin
      if (!chk_returning) begin
        chk_return_wait_q <= '0;
      end else if (chk_round && chk_return_wait_q != '1) begin
        chk_return_wait_q <= chk_return_wait_q + 1'b1;
      end
      if (!chk_idle_stall) begin
        chk_idle_wait_q <= '0;
      end else if (chk_round && chk_idle_wait_q != '1) begin
        chk_idle_wait_q <= chk_idle_wait_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Side state between own edges
  // ===========================================================================

  // Neither side's state may move on the other side's reset. Both vectors hold
  // every flop of their side and the outputs formed from them. The formal
  // harness states the same for the outputs against its global clock.
`ifndef FORMAL
  logic [13:0] chk_mid_src_side_q;
  logic [10:0] chk_mid_dst_side_q;
  logic        chk_mid_src_rst_q;
  logic        chk_mid_dst_rst_q;

  always_ff @(negedge src_clk) begin
    chk_mid_src_side_q <= src_side_q;
    chk_mid_src_rst_q  <= src_rst_n;
  end

  always_ff @(negedge dst_clk) begin
    chk_mid_dst_side_q <= dst_side_q;
    chk_mid_dst_rst_q  <= dst_rst_n;
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  // waits that the cover task must reach, below the bounds
  localparam int unsigned ReturnCover = 8;
  localparam int unsigned IdleCover = 12;

  always_comb begin
    // every delivery is the newest accepted item, whole and only once
    f_deliver_once :
    assert (!(chk_ref_rst_n && dst_valid) || (chk_fresh_q && dst_data == chk_expect_q));
    // held word equals the accepted word while offered
    f_data_held : assert (!(src_rst_n && src_req_q) || src_data_q == chk_sent_data_q);
    // a drop reports an item that was owed
    f_drop_owed : assert (!(src_rst_n && src_drop) || chk_owed_q);
    // an item ends without a drop only once delivered
    f_loss_counted : assert (!(src_rst_n && chk_req_fell) || src_drop || chk_item_delivered);
    // offered to an up destination, delivered within DeliverWait of its edges
    f_deliver_bound : assert (chk_deliver_wait_q <= WaitWidth'(DeliverWait));
`ifdef HANDSHAKE_BOUNDS
    // source ready again within ReturnWait rounds of delivery
    f_return_bound : assert (chk_return_wait_q <= WaitWidth'(ReturnWait));
    // source never idle but not ready beyond IdleWait rounds
    f_idle_bound : assert (chk_idle_wait_q <= WaitWidth'(IdleWait));
`endif
    // reachability
    f_cover_second : cover (chk_both_up && dst_valid && (chk_take_count_q == CountWidth'(2)));
    f_cover_drop : cover (src_rst_n && src_drop);
    f_cover_late : cover (chk_ref_rst_n && !src_rst_n && dst_valid);
    f_cover_return_wait : cover (chk_return_wait_q == WaitWidth'(ReturnCover));
    f_cover_deliver_wait : cover (chk_deliver_wait_q == WaitWidth'(DeliverWait));
    f_cover_idle_wait : cover (chk_idle_wait_q == WaitWidth'(IdleCover));
  end
`else
  // Checked only while the destination is out of reset, where a delivery can
  // happen at all. In simulation a destination flop behind a reset
  // synchronizer whose output starts low keeps its random value until its
  // clock runs, which silicon, resetting on the level, never shows.
  a_deliver_once :
  assert property (@(posedge dst_clk) disable iff (!chk_ref_rst_n || !dst_rst_n)
    dst_valid |-> chk_fresh_q && dst_data == chk_expect_q);

  a_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_req_q |-> src_data_q == chk_sent_data_q);

  a_drop_owed :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_drop |-> chk_owed_q);

  a_loss_counted :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    chk_req_fell |-> src_drop || chk_item_delivered);

  a_deliver_bound :
  assert property (@(posedge dst_clk) disable iff (!chk_both_up)
    chk_deliver_wait_q <= WaitWidth'(DeliverWait));

  a_return_bound :
  assert property (@(posedge src_clk) disable iff (!chk_both_up)
    chk_return_wait_q <= WaitWidth'(ReturnWait));

  a_idle_bound :
  assert property (@(posedge src_clk) disable iff (!chk_both_up)
    chk_idle_wait_q <= WaitWidth'(IdleWait));

  // Sampled at the falling edge, so a change in the second half of the cycle
  // is caught at the next rising edge.
  a_src_quiet :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    chk_mid_src_rst_q |-> src_side_q == chk_mid_src_side_q);

  a_dst_quiet :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    chk_mid_dst_rst_q |-> dst_side_q == chk_mid_dst_side_q);
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_handshake wtt_handshake_props #(
    .Width(Width)
) u_handshake_props (
    .src_clk(src_clk),
    .src_rst_n(src_rst_n),
    .src_valid(src_valid),
    .src_ready(src_ready),
    .src_data(src_data),
    .src_drop(src_drop),
    .src_req_q(src_req_q),
    .src_data_q(src_data_q),
    .src_side_q({
      src_state_q,
      src_epoch_q,
      src_peer_q,
      src_hold_q,
      src_req_q,
      src_drop,
      src_ready,
      src_down_sync,
      src_acked_sync,
      src_epoch_sync,
      src_ack_sync
    }),
    .dst_clk(dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_up(dst_state_q == 2'd3),
    .dst_ack_q(dst_ack_q),
    .dst_take(dst_take),
    .dst_valid(dst_valid),
    .dst_data(dst_data),
    .dst_side_q({
      dst_state_q,
      dst_down_q,
      dst_acked_q,
      dst_epoch_q,
      dst_ack_q,
      dst_valid,
      dst_take,
      dst_hold_sync,
      dst_epoch_sync,
      dst_req_sync
    })
);
