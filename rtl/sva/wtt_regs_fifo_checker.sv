// =============================================================================
// wtt_regs_fifo_checker.sv : event FIFO assertions
// =============================================================================

module wtt_regs_fifo_checker #(
    parameter int unsigned Depth = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [$clog2(Depth)-1:0] wr_ptr_q,
    input logic [$clog2(Depth)-1:0] rd_ptr_q,
    input logic [  $clog2(Depth):0] level_q,
    input logic                     push,
    input logic                     pop,
    input logic                     pop_read,
    input logic                     drop,
    input logic                     pps_fifo_push,
    input logic                     empty,
    input logic                     full,
    input logic                     overflow_q
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  a_level_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= ($clog2(Depth) + 1)'(Depth));

  a_level_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    PtrWidth'(level_q) == PtrWidth'(wr_ptr_q - rd_ptr_q));

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 level_q == $past(
      level_q
  ) + $past(
      push
  ) - $past(
      pop
  ));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  a_push_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  a_every_capture_counted :
  assert property (@(posedge clk) disable iff (!rst_n) pps_fifo_push |-> push != drop);

  a_pop_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> pop_read);

  a_drop_flags :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> overflow_q);

endmodule

bind wtt_regs_fifo wtt_regs_fifo_checker #(
    .Depth(Depth)
) u_regs_fifo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_ptr_q     (wr_ptr_q),
    .rd_ptr_q     (rd_ptr_q),
    .level_q      (level_q),
    .push         (push),
    .pop          (pop),
    .pop_read     (pop_read),
    .drop         (drop),
    .pps_fifo_push(pps_fifo_push),
    .empty        (empty),
    .full         (full),
    .overflow_q   (overflow_q)
);
