// =============================================================================
// wtt_crc16.sv : CRC-16 update over whole bytes
// =============================================================================

module wtt_crc16
  import wtt_pkg::*;
#(
    parameter int unsigned Bytes = 3
) (
    input  logic [       15:0] crc_prev,
    input  logic [Bytes*8-1:0] crc_data,
    output logic [       15:0] crc_next
);

  localparam int unsigned Bits = Bytes * 8;

  // bit-serial form, MSB first, unrolled into one XOR network
  always_comb begin
    logic [15:0] state;
    logic        feedback;

    state = crc_prev;
    for (int i = Bits - 1; i >= 0; i--) begin
      feedback = state[15] ^ crc_data[i];
      state    = {state[14:0], 1'b0} ^ (feedback ? CrcPoly : 16'h0000);
    end
    crc_next = state;
  end

endmodule
