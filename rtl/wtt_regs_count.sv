// =============================================================================
// wtt_regs_count.sv : per-port saturating event counters
// =============================================================================

module wtt_regs_count
  import wtt_pkg::*;
#(
    parameter bit Port1En = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                 bus_count_access,
    input  logic                 bus_count_write,
    input  logic [AddrWidth-1:0] bus_count_addr,
    output logic                 count_bus_hit,
    output logic                 count_bus_err,
    output logic [         31:0] count_bus_rdata,

    // Count pulses
    input wtt_port_count_t [NumPorts-1:0] core_regs_count
);

  localparam int unsigned CountWidth = 32;
  localparam int unsigned IndexWidth = 4;

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic                  block_hit;
  logic                  port;
  logic [IndexWidth-1:0] index;
  logic                  index_hit;

  localparam logic [AddrWidth-1:0] CountEnd = AddrWidth'(RegCountBase + NumPorts * RegCountStride);

  assign block_hit = (bus_count_addr >= RegCountBase) && (bus_count_addr < CountEnd);
  assign port      = bus_count_addr[6];
  assign index     = bus_count_addr[5:2];
  assign index_hit = block_hit && (index < IndexWidth'(PortCountWidth));

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NumPorts-1:0][PortCountWidth-1:0][CountWidth-1:0] count_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    for (genvar j = 0; j < PortCountWidth; j++) begin : g_count
      logic clear;
      logic pulse;

      assign clear = bus_count_access && bus_count_write && index_hit
                   && (port == p[0]) && (index == j[IndexWidth-1:0]);
      assign pulse = core_regs_count[p][j] && ((p == 0) || Port1En);

      // a pulse in the clearing cycle is kept
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[p][j] <= '0;
        end else if (clear) begin
          count_q[p][j] <= CountWidth'(pulse);
        end else if (pulse && (count_q[p][j] != '1)) begin
          count_q[p][j] <= count_q[p][j] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_bus_hit   <= 1'b0;
      count_bus_err   <= 1'b0;
      count_bus_rdata <= '0;
    end else if (bus_count_access) begin
      count_bus_hit   <= index_hit;
      count_bus_err   <= 1'b0;
      count_bus_rdata <= (index_hit && !bus_count_write) ? count_q[port][index] : '0;
    end
  end

  logic unused_addr;
  assign unused_addr = ^bus_count_addr[1:0];

endmodule
