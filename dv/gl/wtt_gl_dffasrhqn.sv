// =============================================================================
// wtt_gl_dffasrhqn.sv : functional model of the ASAP7 set/reset flop
// =============================================================================

// Stands in for the cell's Liberty function in the Verilator bench. Both pins
// low give QN = 0, as the Liberty group's clear_preset_var1 says.
module DFFASRHQNx1_ASAP7_75t_R (
  output logic QN,
  input  logic D,
  input  logic RESETN,
  input  logic SETN,
  input  logic CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
