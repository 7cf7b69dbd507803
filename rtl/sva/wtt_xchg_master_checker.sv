// =============================================================================
// wtt_xchg_master_checker.sv : master port sequencer assertions
// =============================================================================

module wtt_xchg_master_checker
  import wtt_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              top_master_run,
    input logic              master_framer_req_valid,
    input wtt_tx_req_t       master_framer_req,
    input logic              framer_master_req_ready,
    input logic        [2:0] queue_count_q,
    input logic              follow_valid_q,
    input logic              follow_wait_q
);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    master_framer_req_valid && !framer_master_req_ready && top_master_run
    |=> !top_master_run || (master_framer_req_valid && $stable(
      master_framer_req
  )));

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'd4);

  a_follow_owed :
  assert property (@(posedge clk) disable iff (!rst_n) follow_valid_q |-> follow_wait_q);

  a_no_delay_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    master_framer_req_valid |-> master_framer_req.kind != KIND_DELAY_REQ);

  a_idle_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !top_master_run |=> queue_count_q == '0);

endmodule

bind wtt_xchg_master wtt_xchg_master_checker u_master_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .top_master_run         (top_master_run),
    .master_framer_req_valid(master_framer_req_valid),
    .master_framer_req      (master_framer_req),
    .framer_master_req_ready(framer_master_req_ready),
    .queue_count_q          (queue_count_q),
    .follow_valid_q         (follow_valid_q),
    .follow_wait_q          (follow_wait_q)
);
