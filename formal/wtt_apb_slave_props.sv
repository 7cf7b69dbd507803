// =============================================================================
// wtt_apb_slave_props.sv : APB slave end-to-end access properties
// =============================================================================

module wtt_apb_slave_props
  import wtt_pkg::*;
#(
    parameter int unsigned AccessWait   = 14,
    parameter int unsigned ResponseWait = 8
) (
    input logic                 pclk,
    input logic                 presetn,
    input logic [AddrWidth-1:0] paddr,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [         31:0] prdata,
    input logic                 pready,
    input logic                 pslverr,
    input logic [          2:0] state_q,
    input logic                 tag_q,
    input logic                 clk_down_pclk,
    input logic                 rsp_dst_valid,
    input logic                 rsp_dst_tag,
    input logic                 req_src_valid,
    input logic                 req_src_ready,
    input logic                 clk,
    input logic                 rst_n,
    input logic                 apb_regs_req_valid,
    input logic                 apb_regs_req_write,
    input logic [AddrWidth-1:0] apb_regs_req_addr,
    input logic                 regs_apb_rsp_valid,
    input logic                 regs_apb_rsp_err,
    input logic [         31:0] regs_apb_rsp_rdata,
    input logic                 rsp_src_valid,
    input logic                 rsp_src_ready,
    input logic [         33:0] rsp_src_data
);

  // verilator lint_off SYNCASYNCNET

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateWait = 3'd2;
  localparam logic [2:0] StateDone = 3'd3;
  localparam logic [2:0] StateError = 3'd4;
  localparam int unsigned WaitWidth = 6;

  // The reference restarts only while both sides are in reset, so that a
  // storage access of an access that presetn dropped stays on record.
  logic chk_ref_rst_n;
  logic chk_both_up;

  assign chk_ref_rst_n = presetn || rst_n;
  assign chk_both_up   = presetn && rst_n;

  // ===========================================================================
  // Storage accesses, clk
  // ===========================================================================

  // last access the storage took and the answer given to it
  logic                 chk_take_write_q;
  logic [AddrWidth-1:0] chk_take_addr_q;
  logic                 chk_answered_q;
  logic                 chk_answer_err_q;
  logic [         31:0] chk_answer_rdata_q;

  always_ff @(posedge clk or negedge chk_ref_rst_n) begin
    if (!chk_ref_rst_n) begin
      chk_answered_q <= 1'b0;
    end else if (apb_regs_req_valid) begin
      chk_answered_q <= 1'b0;
    end else if (regs_apb_rsp_valid) begin
      chk_answered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_regs_req_valid) begin
      chk_take_write_q <= apb_regs_req_write;
      chk_take_addr_q  <= apb_regs_req_addr;
    end
    if (regs_apb_rsp_valid) begin
      chk_answer_err_q   <= regs_apb_rsp_err;
      chk_answer_rdata_q <= regs_apb_rsp_rdata;
    end
  end

  // An answer offered to the response crossing stays offered, unchanged,
  // until the crossing takes it. Only presetn may withdraw it, and clk sees
  // presetn through a two-stage synchronizer, so the bus counts as steady
  // three clk edges after presetn rises.
  localparam int unsigned SteadyEdges = 3;

  logic [SteadyEdges-1:0] chk_bus_seen_q;
  logic                   chk_bus_steady;
  logic                   chk_offer_q;
  logic [           33:0] chk_offer_data_q;

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      chk_bus_seen_q <= '0;
    end else begin
      chk_bus_seen_q <= {chk_bus_seen_q[SteadyEdges-2:0], 1'b1};
    end
  end

  assign chk_bus_steady = chk_bus_seen_q[SteadyEdges-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_offer_q <= 1'b0;
    end else begin
      chk_offer_q <= rsp_src_valid && !rsp_src_ready && chk_bus_steady;
    end
  end

  always_ff @(posedge clk) begin
    chk_offer_data_q <= rsp_src_data;
  end

  // An answer to a request that no presetn assertion has dropped since its
  // hand-over is offered to the crossing at once, with its own data.
  logic chk_reset_toggle_q;
  logic chk_handover_mark_q;
  logic chk_request_live;

  always_ff @(negedge presetn) begin
    chk_reset_toggle_q <= !chk_reset_toggle_q;
  end

  always_ff @(posedge pclk) begin
    if (req_src_valid && req_src_ready) begin
      chk_handover_mark_q <= chk_reset_toggle_q;
    end
  end

  assign chk_request_live = presetn && (chk_handover_mark_q == chk_reset_toggle_q);

  // ===========================================================================
  // Completions, pclk
  // ===========================================================================

  logic chk_complete;
  logic chk_served;

  assign chk_complete = psel && penable && pready;
  assign chk_served   = chk_complete && (state_q == StateDone);

  // Served completions toggle on pclk, and each storage take notes the
  // toggle. An answer that served an access no longer matches its take.
  logic chk_served_toggle_q;
  logic chk_take_mark_q;

  always_ff @(posedge pclk or negedge chk_ref_rst_n) begin
    if (!chk_ref_rst_n) begin
      chk_served_toggle_q <= 1'b0;
    end else if (chk_served) begin
      chk_served_toggle_q <= !chk_served_toggle_q;
    end
  end

  always_ff @(posedge clk or negedge chk_ref_rst_n) begin
    if (!chk_ref_rst_n) begin
      chk_take_mark_q <= 1'b0;
    end else if (apb_regs_req_valid) begin
      chk_take_mark_q <= chk_served_toggle_q;
    end
  end

  // expected read data and error of the answer on record
  logic        chk_expect_err;
  logic [31:0] chk_expect_rdata;

  assign chk_expect_err   = chk_answer_err_q;
  assign chk_expect_rdata = (pwrite || chk_answer_err_q) ? '0 : chk_answer_rdata_q;

  // A response reaches pclk only for the access that waits with its tag. The
  // clk reset window is exempt, because an item that the crossing had sampled
  // before a clk reset is still delivered and then ignored.
  logic chk_stray;

  assign chk_stray = rsp_dst_valid && !((state_q == StateWait) && (rsp_dst_tag == tag_q))
      && !clk_down_pclk && (state_q != StateError);

  // ===========================================================================
  // Waits
  // ===========================================================================

  // A pclk round is a pclk edge with at least one clk edge since the previous
  // round, and a clk round the reverse. Waits are bounded in rounds, so that
  // neither clock ratio can stretch them.
  logic chk_clk_tick_q;
  logic chk_clk_tick_seen_q;
  logic chk_pclk_tick_q;
  logic chk_pclk_tick_seen_q;
  logic chk_pclk_round;
  logic chk_clk_round;

  always_ff @(posedge clk) begin
    chk_clk_tick_q       <= !chk_clk_tick_q;
    chk_pclk_tick_seen_q <= chk_pclk_tick_q;
  end

  always_ff @(posedge pclk) begin
    chk_pclk_tick_q     <= !chk_pclk_tick_q;
    chk_clk_tick_seen_q <= chk_clk_tick_q;
  end

  assign chk_pclk_round = chk_clk_tick_q != chk_clk_tick_seen_q;
  assign chk_clk_round  = chk_pclk_tick_q != chk_pclk_tick_seen_q;

  // access started and not complete, in pclk rounds
  logic [WaitWidth-1:0] chk_access_wait_q;

  always_ff @(posedge pclk or negedge chk_both_up) begin
    if (!chk_both_up) begin
      chk_access_wait_q <= '0;
    end else if (state_q == StateIdle) begin
      chk_access_wait_q <= '0;
    end else if (chk_pclk_round && chk_access_wait_q != '1) begin
      chk_access_wait_q <= chk_access_wait_q + 1'b1;
    end
  end

  // response offered on clk and not taken, in clk rounds
  logic [WaitWidth-1:0] chk_response_wait_q;

  always_ff @(posedge clk or negedge chk_both_up) begin
    if (!chk_both_up) begin
      chk_response_wait_q <= '0;
    end else if (!rsp_src_valid || rsp_src_ready) begin
      chk_response_wait_q <= '0;
    end else if (chk_clk_round && chk_response_wait_q != '1) begin
      chk_response_wait_q <= chk_response_wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  // waits that the cover task must reach
  localparam int unsigned AccessCover = 10;
  localparam int unsigned ResponseCover = 4;

  always_comb begin
`ifndef APB_SLAVE_BOUNDS
    if (presetn && chk_served) begin
      // the storage took this access last and answered it
      f_own_request :
      assert (chk_answered_q && chk_take_write_q == pwrite && chk_take_addr_q == paddr);
      // the completion carries that answer
      f_own_data : assert (pslverr == chk_expect_err && prdata == chk_expect_rdata);
      // and no earlier completion used it
      f_complete_once : assert (chk_take_mark_q == chk_served_toggle_q);
    end
    // no response reaches pclk without an access waiting for it
    f_no_stray : assert (!(presetn && chk_stray));
    // an offered response stays offered until taken
    f_response_kept :
    assert (!(rst_n && chk_offer_q) || (rsp_src_valid && rsp_src_data == chk_offer_data_q));
    // the answer to a live request is offered, not discarded
    f_own_offered :
    assert (!(rst_n && regs_apb_rsp_valid && chk_request_live) ||
        (rsp_src_valid && rsp_src_data[32:0] == {regs_apb_rsp_err, regs_apb_rsp_rdata}));
`else
    // a started access completes within AccessWait rounds
    f_access_bound : assert (chk_access_wait_q <= WaitWidth'(AccessWait));
    // a response offered on clk is taken within ResponseWait rounds
    f_response_bound : assert (chk_response_wait_q <= WaitWidth'(ResponseWait));
`endif
    // reachability
    f_cover_served_read : cover (presetn && chk_served && !pwrite && !pslverr);
    f_cover_discard : cover (rst_n && regs_apb_rsp_valid && !rsp_src_valid);
    f_cover_response_wait : cover (chk_response_wait_q == WaitWidth'(ResponseCover));
    f_cover_access_wait : cover (chk_access_wait_q == WaitWidth'(AccessCover));
  end
`else
  a_own_request :
  assert property (@(posedge pclk) disable iff (!presetn)
    chk_served |-> chk_answered_q && chk_take_write_q == pwrite && chk_take_addr_q == paddr);

  a_own_data :
  assert property (@(posedge pclk) disable iff (!presetn)
    chk_served |-> pslverr == chk_expect_err && prdata == chk_expect_rdata);

  a_complete_once :
  assert property (@(posedge pclk) disable iff (!presetn)
    chk_served |-> chk_take_mark_q == chk_served_toggle_q);

  a_no_stray :
  assert property (@(posedge pclk) disable iff (!presetn) !chk_stray);

  a_response_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_offer_q |-> rsp_src_valid && rsp_src_data == chk_offer_data_q);

  a_own_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_apb_rsp_valid && chk_request_live |->
      rsp_src_valid && rsp_src_data[32:0] == {regs_apb_rsp_err, regs_apb_rsp_rdata});

  a_access_bound :
  assert property (@(posedge pclk) disable iff (!chk_both_up)
    chk_access_wait_q <= WaitWidth'(AccessWait));

  a_response_bound :
  assert property (@(posedge clk) disable iff (!chk_both_up)
    chk_response_wait_q <= WaitWidth'(ResponseWait));
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_apb_slave wtt_apb_slave_props u_apb_slave_props (
    .pclk              (pclk),
    .presetn           (presetn),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .state_q           (state_q),
    .tag_q             (tag_q),
    .clk_down_pclk     (clk_down_pclk),
    .rsp_dst_valid     (rsp_dst_valid),
    .rsp_dst_tag       (rsp_dst_data.tag),
    .req_src_valid     (req_src_valid),
    .req_src_ready     (req_src_ready),
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_regs_req_valid(apb_regs_req_valid),
    .apb_regs_req_write(apb_regs_req_write),
    .apb_regs_req_addr (apb_regs_req_addr),
    .regs_apb_rsp_valid(regs_apb_rsp_valid),
    .regs_apb_rsp_err  (regs_apb_rsp_err),
    .regs_apb_rsp_rdata(regs_apb_rsp_rdata),
    .rsp_src_valid     (rsp_src_valid),
    .rsp_src_ready     (rsp_src_ready),
    .rsp_src_data      (rsp_src_data)
);
