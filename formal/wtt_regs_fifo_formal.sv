// =============================================================================
// wtt_regs_fifo_formal.sv : formal harness of the event FIFO
// =============================================================================

module wtt_regs_fifo_formal
  import wtt_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           bus_fifo_access,
    input logic                           bus_fifo_write,
    input logic           [AddrWidth-1:0] bus_fifo_offset,
    input logic           [         31:0] bus_fifo_wdata,
    input logic                           pps_fifo_push,
    input wtt_event_cap_t                 pps_fifo_entry
);

  logic        fifo_bus_hit;
  logic        fifo_bus_err;
  logic [31:0] fifo_bus_rdata;
  logic        fifo_irq_not_empty;
  logic        fifo_irq_overflow;

  wtt_regs_fifo #(
      .Depth(Depth)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .bus_fifo_access   (bus_fifo_access),
      .bus_fifo_write    (bus_fifo_write),
      .bus_fifo_offset   (bus_fifo_offset),
      .bus_fifo_wdata    (bus_fifo_wdata),
      .fifo_bus_hit      (fifo_bus_hit),
      .fifo_bus_err      (fifo_bus_err),
      .fifo_bus_rdata    (fifo_bus_rdata),
      .pps_fifo_push     (pps_fifo_push),
      .pps_fifo_entry    (pps_fifo_entry),
      .fifo_irq_not_empty(fifo_irq_not_empty),
      .fifo_irq_overflow (fifo_irq_overflow)
  );

  // first cycle in reset
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!rst_n);
    end
  end

endmodule
