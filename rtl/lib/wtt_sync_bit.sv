// =============================================================================
// wtt_sync_bit.sv : multi-stage bit synchronizer
// =============================================================================

module wtt_sync_bit #(
    parameter int unsigned Stages  = 2,
    parameter bit          Falling = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic d_async,
    output logic q_sync
);

  logic [Stages-1:0] sync_stage_q;

  if (Falling) begin : g_falling
    always_ff @(negedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sync_stage_q <= '0;
      end else begin
        sync_stage_q <= {sync_stage_q[Stages-2:0], d_async};
      end
    end
  end else begin : g_rising
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sync_stage_q <= '0;
      end else begin
        sync_stage_q <= {sync_stage_q[Stages-2:0], d_async};
      end
    end
  end

  assign q_sync = sync_stage_q[Stages-1];

endmodule
