// =============================================================================
// wtt_merger_checker.sv : merger capture and acknowledge assertions
// =============================================================================

module wtt_merger_checker
  import wtt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     tracking,
    input logic                     take,
    input logic                     rise_got_q,
    input logic                     fall_got_q,
    input logic                     rise_prev_q,
    input wtt_stamp_t               rise_cap_q,
    input wtt_stamp_t               fall_cap_q,
    input logic                     use_fall,
    input logic                     fine_ok,
    input logic                     merger_framer_event_ack,
    input logic                     merger_xchg_stamp_valid,
    input logic       [NsWidth-1:0] stamp_ns,
    input logic                     stamp_coarse
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  // ===========================================================================
  // Acknowledge
  // ===========================================================================

  // outside tracking the acknowledge moves only when an event is taken
  a_ack_only_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      tracking
  ) && $changed(
      merger_framer_event_ack
  ) |-> $past(
      take
  ));

  // an event is taken only while it is still unacknowledged
  a_take_unacknowledged :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> merger_framer_event_ack != rise_prev_q);

  a_take_both_captures :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> rise_got_q && fall_got_q && !tracking);

  a_tracking_clears :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |=> !rise_got_q && !fall_got_q);

  // ===========================================================================
  // Captures
  // ===========================================================================

  a_rise_capture_held :
  assert property (@(posedge clk) disable iff (!rst_n) rise_got_q && !take && !tracking |=> $stable(
      rise_cap_q
  ));

  a_fall_capture_held :
  assert property (@(posedge clk) disable iff (!rst_n) fall_got_q && !take && !tracking |=> $stable(
      fall_cap_q
  ));

  a_fall_only_fine :
  assert property (@(posedge clk) disable iff (!rst_n) use_fall |-> fine_ok);

  // ===========================================================================
  // Stamps
  // ===========================================================================

  a_stamp_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n) merger_xchg_stamp_valid |-> $past(take, 7));

  a_stamp_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    merger_xchg_stamp_valid |-> stamp_ns < NsWidth'(NsPerSec));

  a_stamp_coarse :
  assert property (@(posedge clk) disable iff (!rst_n)
    merger_xchg_stamp_valid |-> stamp_coarse == !$past(
      fine_ok, 7
  ));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_merger wtt_merger_checker u_merger_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tracking               (tracking),
    .take                   (take),
    .rise_got_q             (rise_got_q),
    .fall_got_q             (fall_got_q),
    .rise_prev_q            (rise_prev_q),
    .rise_cap_q             (rise_cap_q),
    .fall_cap_q             (fall_cap_q),
    .use_fall               (use_fall),
    .fine_ok                (fine_ok),
    .merger_framer_event_ack(merger_framer_event_ack),
    .merger_xchg_stamp_valid(merger_xchg_stamp_valid),
    .stamp_ns               (merger_xchg_stamp.stamp.value.ns),
    .stamp_coarse           (merger_xchg_stamp.coarse)
);
