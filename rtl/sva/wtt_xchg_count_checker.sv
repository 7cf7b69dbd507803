// =============================================================================
// wtt_xchg_count_checker.sv : count pulse accumulator assertions
// =============================================================================

module wtt_xchg_count_checker #(
    parameter int unsigned NumCounts    = 8,
    parameter int unsigned PendingWidth = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NumCounts-1:0][PendingWidth-1:0] pending_q
);

  // saturation would lose counts
  for (genvar i = 0; i < NumCounts; i++) begin : g_count
    a_pending_room :
    assert property (@(posedge clk) disable iff (!rst_n) pending_q[i] != {PendingWidth{1'b1}});
  end

endmodule

bind wtt_xchg_count wtt_xchg_count_checker #(
    .NumCounts   (NumCounts),
    .PendingWidth(PendingWidth)
) u_count_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .pending_q(pending_q)
);
