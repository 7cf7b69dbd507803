// =============================================================================
// wtt_handshake_props.sv : handshake end-to-end delivery properties
// =============================================================================

module wtt_handshake_props #(
    parameter int unsigned Width       = 8,
    parameter int unsigned DeliverWait = 4,
    parameter int unsigned ReturnWait  = 3,
    parameter int unsigned IdleWait    = 5
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [Width-1:0] src_data,
    input logic             src_drop,
    input logic             src_pending_q,
    input logic [Width-1:0] src_data_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_take,
    input logic             dst_valid,
    input logic [Width-1:0] dst_data
);

  // verilator lint_off SYNCASYNCNET

  localparam int unsigned CountWidth = 2;
  localparam int unsigned WaitWidth = 4;

  // ===========================================================================
  // Reference of the item in flight
  // ===========================================================================

  // Both counts restart on a reset of either side, so an item from before a
  // reset can never look fresh afterwards.
  logic                  chk_both_rst_n;
  logic                  chk_accept;
  logic [CountWidth-1:0] chk_sent_count_q;
  logic [     Width-1:0] chk_sent_data_q;
  logic [CountWidth-1:0] chk_got_count_q;
  logic                  chk_fresh_q;
  logic [     Width-1:0] chk_expect_q;
  logic                  chk_undelivered;

  assign chk_both_rst_n  = src_rst_n && dst_rst_n;
  assign chk_accept      = src_valid && src_ready;
  assign chk_undelivered = chk_sent_count_q != chk_got_count_q;

  always_ff @(posedge src_clk or negedge chk_both_rst_n) begin
    if (!chk_both_rst_n) begin
      chk_sent_count_q <= '0;
    end else if (chk_accept) begin
      chk_sent_count_q <= chk_sent_count_q + 1'b1;
    end
  end

  always_ff @(posedge src_clk) begin
    if (chk_accept) begin
      chk_sent_data_q <= src_data;
    end
  end

  always_ff @(posedge dst_clk or negedge chk_both_rst_n) begin
    if (!chk_both_rst_n) begin
      chk_got_count_q <= '0;
      chk_fresh_q     <= 1'b0;
      chk_expect_q    <= '0;
    end else begin
      chk_fresh_q  <= dst_take && chk_undelivered;
      chk_expect_q <= chk_sent_data_q;
      if (dst_take) begin
        chk_got_count_q <= chk_sent_count_q;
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

  // pending flag of the previous source cycle
  logic chk_pending_past_q;
  logic chk_pending_fell;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      chk_pending_past_q <= 1'b0;
    end else begin
      chk_pending_past_q <= src_pending_q;
    end
  end

  assign chk_pending_fell = chk_pending_past_q && !src_pending_q;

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
  // Waits, in edges of the side that must act
  // ===========================================================================

  // accepted and not yet returned, restarted by a reset of either side
  logic chk_inflight_q;

  always_ff @(posedge src_clk or negedge chk_both_rst_n) begin
    if (!chk_both_rst_n) begin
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
  logic                 chk_returning;
  logic                 chk_idle_stall;

  always_ff @(posedge dst_clk or negedge chk_both_rst_n) begin
    if (!chk_both_rst_n) begin
      chk_deliver_wait_q <= '0;
    end else if (dst_take || !chk_undelivered) begin
      chk_deliver_wait_q <= '0;
    end else if (chk_deliver_wait_q != '1) begin
      chk_deliver_wait_q <= chk_deliver_wait_q + 1'b1;
    end
  end

  assign chk_returning  = chk_inflight_q && !chk_undelivered && !src_ready;
  assign chk_idle_stall = !chk_inflight_q && !src_ready;

  always_ff @(posedge src_clk or negedge chk_both_rst_n) begin
    if (!chk_both_rst_n) begin
      chk_return_wait_q <= '0;
      chk_idle_wait_q   <= '0;
    end else begin
      if (!chk_returning) begin
        chk_return_wait_q <= '0;
      end else if (chk_return_wait_q != '1) begin
        chk_return_wait_q <= chk_return_wait_q + 1'b1;
      end
      if (!chk_idle_stall) begin
        chk_idle_wait_q <= '0;
      end else if (chk_idle_wait_q != '1) begin
        chk_idle_wait_q <= chk_idle_wait_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    // every delivery is the newest accepted item, whole and only once
    f_deliver_once :
    assert (!(chk_both_rst_n && dst_valid) || (chk_fresh_q && dst_data == chk_expect_q));
    // held word equals the accepted word while pending
    f_data_held : assert (!(src_rst_n && src_pending_q) || src_data_q == chk_sent_data_q);
    // a drop reports an item that was owed
    f_drop_owed : assert (!(src_rst_n && src_drop) || chk_owed_q);
    // an item ends without a drop only once delivered
    f_loss_counted : assert (!(src_rst_n && chk_pending_fell) || src_drop || chk_item_delivered);
    // delivery within DeliverWait destination edges
    f_deliver_bound : assert (chk_deliver_wait_q <= WaitWidth'(DeliverWait));
    // source ready again within ReturnWait source edges of delivery
    f_return_bound : assert (chk_return_wait_q <= WaitWidth'(ReturnWait));
    // source never idle but not ready beyond IdleWait edges
    f_idle_bound : assert (chk_idle_wait_q <= WaitWidth'(IdleWait));
    // reachability
    f_cover_second : cover (chk_both_rst_n && dst_valid && (chk_got_count_q == CountWidth'(2)));
    f_cover_drop : cover (src_rst_n && src_drop);
    f_cover_return_wait : cover (chk_return_wait_q == WaitWidth'(ReturnWait));
    f_cover_deliver_wait : cover (chk_deliver_wait_q == WaitWidth'(DeliverWait));
    f_cover_idle_wait : cover (chk_idle_wait_q == WaitWidth'(IdleWait));
  end
`else
  a_deliver_once :
  assert property (@(posedge dst_clk) disable iff (!chk_both_rst_n)
    dst_valid |-> chk_fresh_q && dst_data == chk_expect_q);

  a_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_pending_q |-> src_data_q == chk_sent_data_q);

  a_drop_owed :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_drop |-> chk_owed_q);

  a_loss_counted :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    chk_pending_fell |-> src_drop || chk_item_delivered);

  a_deliver_bound :
  assert property (@(posedge dst_clk) disable iff (!chk_both_rst_n)
    chk_deliver_wait_q <= WaitWidth'(DeliverWait));

  a_return_bound :
  assert property (@(posedge src_clk) disable iff (!chk_both_rst_n)
    chk_return_wait_q <= WaitWidth'(ReturnWait));

  a_idle_bound :
  assert property (@(posedge src_clk) disable iff (!chk_both_rst_n)
    chk_idle_wait_q <= WaitWidth'(IdleWait));
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_handshake wtt_handshake_props #(
    .Width(Width)
) u_handshake_props (
    .src_clk      (src_clk),
    .src_rst_n    (src_rst_n),
    .src_valid    (src_valid),
    .src_ready    (src_ready),
    .src_data     (src_data),
    .src_drop     (src_drop),
    .src_pending_q(src_pending_q),
    .src_data_q   (src_data_q),
    .dst_clk      (dst_clk),
    .dst_rst_n    (dst_rst_n),
    .dst_take     (dst_take),
    .dst_valid    (dst_valid),
    .dst_data     (dst_data)
);
