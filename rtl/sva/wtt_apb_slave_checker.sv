// =============================================================================
// wtt_apb_slave_checker.sv : APB slave and bridge assertions
// =============================================================================

module wtt_apb_slave_checker (
    input logic        pclk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [ 2:0] state_q,
    input logic        clk_down_pclk,
    input logic        req_src_valid,
    input logic        req_src_ready,
    input logic        clk,
    input logic        rst_n,
    input logic        rsp_src_valid,
    input logic        rsp_src_ready,
    input logic        bus_up_clk,
    input logic        regs_apb_rsp_valid,
    input logic        rsp_pending_q,
    input logic [33:0] rsp_held_q
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateSend = 3'd1;
  localparam logic [2:0] StateWait = 3'd2;
  localparam logic [2:0] StateError = 3'd4;
  localparam logic [10:0] WaitLimit = 11'd1024;

  // ===========================================================================
  // APB side
  // ===========================================================================

  a_state_legal :
  assert property (@(posedge pclk) disable iff (!presetn) state_q <= 3'd4);

  a_error_needs_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready);

  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);

  a_read_data_clean :
  assert property (@(posedge pclk) disable iff (!presetn)
    pready && (pslverr || pwrite) |-> prdata == '0);

  a_clk_reset_ends_access :
  assert property (@(posedge pclk) disable iff (!presetn)
    (state_q == StateSend || state_q == StateWait) && clk_down_pclk |=> state_q == StateError);

  a_request_only_when_sending :
  assert property (@(posedge pclk) disable iff (!presetn)
    req_src_valid |-> state_q == StateSend && !clk_down_pclk);

  a_idle_not_ready :
  assert property (@(posedge pclk) disable iff (!presetn) state_q == StateIdle |-> !pready);

  // every access ends within a bound
  logic [10:0] chk_wait_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      chk_wait_q <= '0;
    end else if (state_q == StateSend || state_q == StateWait) begin
      chk_wait_q <= chk_wait_q + 1'b1;
    end else begin
      chk_wait_q <= '0;
    end
  end

  a_access_bounded :
  assert property (@(posedge pclk) disable iff (!presetn) chk_wait_q < WaitLimit);

  // ===========================================================================
  // Storage side
  // ===========================================================================

  // held response
  // verilator lint_off SYNCASYNCNET
  logic held_waits;
  assign held_waits = rsp_pending_q && bus_up_clk && !rsp_src_ready;

  a_response_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_waits |=> rsp_pending_q && $stable(
      rsp_held_q
  ));

  a_response_single :
  assert property (@(posedge clk) disable iff (!rst_n) regs_apb_rsp_valid |-> !rsp_pending_q);

  a_response_not_offered_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !bus_up_clk |-> !rsp_src_valid);
  // verilator lint_on SYNCASYNCNET

  // a held response is taken within a bound while presetn is high
  logic [10:0] chk_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_held_q <= '0;
    end else if (rsp_pending_q && bus_up_clk) begin
      chk_held_q <= chk_held_q + 1'b1;
    end else begin
      chk_held_q <= '0;
    end
  end

  a_response_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) chk_held_q < WaitLimit);

  logic unused_ready;
  assign unused_ready = req_src_ready;

endmodule

bind wtt_apb_slave wtt_apb_slave_checker u_apb_slave_checker (
    .pclk              (pclk),
    .presetn           (presetn),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .state_q           (state_q),
    .clk_down_pclk     (clk_down_pclk),
    .req_src_valid     (req_src_valid),
    .req_src_ready     (req_src_ready),
    .clk               (clk),
    .rst_n             (rst_n),
    .rsp_src_valid     (rsp_src_valid),
    .rsp_src_ready     (rsp_src_ready),
    .bus_up_clk        (bus_up_clk),
    .regs_apb_rsp_valid(regs_apb_rsp_valid),
    .rsp_pending_q     (rsp_pending_q),
    .rsp_held_q        (rsp_held_q)
);
