// =============================================================================
// wtt_mul_serial_checker.sv : serial multiplier handshake assertions
// =============================================================================

module wtt_mul_serial_checker #(
    parameter int unsigned AWidth = 64,
    parameter int unsigned BWidth = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     busy,
    input logic                     done,
    input logic [AWidth+BWidth-1:0] product
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam int unsigned ADigits = (AWidth + 15) / 16;
  localparam int unsigned BDigits = (BWidth + 15) / 16;
  localparam int unsigned Latency = ADigits * BDigits + ADigits + BDigits + 1;

  logic [15:0] chk_count_q;

  // cycles since the accepted start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_count_q <= '0;
    end else if (start && !busy) begin
      chk_count_q <= 16'd1;
    end else if (busy) begin
      chk_count_q <= chk_count_q + 1'b1;
    end
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && $past(busy));

  a_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy |=> busy);

  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> chk_count_q == 16'(Latency));

  a_product_held :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |=> $stable(product));

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_mul_serial wtt_mul_serial_checker #(
    .AWidth(AWidth),
    .BWidth(BWidth)
) u_mul_serial_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (start),
    .busy   (busy),
    .done   (done),
    .product(product)
);
