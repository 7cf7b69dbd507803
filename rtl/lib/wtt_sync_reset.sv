// =============================================================================
// wtt_sync_reset.sv : reset synchronizer, asynchronous assert
// =============================================================================

module wtt_sync_reset #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [Stages-2:0] sync_stage_q;
  logic [Stages-2:0] sync_stage_d;
  logic              rst_out_q;

  if (Stages > 2) begin : g_chain
    assign sync_stage_d = {sync_stage_q[Stages-3:0], 1'b1};
  end else begin : g_single
    assign sync_stage_d = 1'b1;
  end

  // output flop kept apart from the chain because it drives resets
  always_ff @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_stage_q <= '0;
      rst_out_q    <= 1'b0;
    end else begin
      sync_stage_q <= sync_stage_d;
      rst_out_q    <= sync_stage_q[Stages-2];
    end
  end

  assign rst_out_n = rst_out_q;

endmodule
