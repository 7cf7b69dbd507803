// =============================================================================
// wtt_gl_dffhq.sv : functional model of the ASAP7 plain flop
// =============================================================================

module DFFHQx4_ASAP7_75t_R (
  output logic Q,
  input  logic D,
  input  logic CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
