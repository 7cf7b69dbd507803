// =============================================================================
// wtt_regs_fifo.sv : event capture FIFO of one input
// =============================================================================

module wtt_regs_fifo
  import wtt_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk,
    input logic rst_n,

    // Register access, offset within the input's block
    input  logic                 bus_fifo_access,
    input  logic                 bus_fifo_write,
    input  logic [AddrWidth-1:0] bus_fifo_offset,
    input  logic [         31:0] bus_fifo_wdata,
    output logic                 fifo_bus_hit,
    output logic                 fifo_bus_err,
    output logic [         31:0] fifo_bus_rdata,

    // Captures
    input  logic           pps_fifo_push,
    input  wtt_event_cap_t pps_fifo_entry,
    output logic           fifo_irq_not_empty,
    output logic           fifo_irq_overflow
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned LevelWidth = PtrWidth + 1;
  localparam int unsigned EntryWidth = $bits(wtt_event_cap_t);
  localparam int unsigned OverflowWidth = 16;
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(Depth);

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic           [  PtrWidth-1:0] wr_ptr_q;
  logic           [  PtrWidth-1:0] rd_ptr_q;
  logic           [LevelWidth-1:0] level_q;
  wtt_event_cap_t                  head;
  logic                            pop_read;
  logic                            pop;
  logic                            push;
  logic                            drop;
  logic                            empty;
  logic                            full;

  assign empty    = level_q == '0;
  assign full     = level_q == LevelFull;
  assign pop_read = bus_fifo_access && !bus_fifo_write && (bus_fifo_offset == EvData0);
  assign pop      = pop_read && !empty;
  assign push     = pps_fifo_push && (!full || pop);
  assign drop     = pps_fifo_push && full && !pop;

  wtt_ram_flop #(
      .Width(EntryWidth),
      .Depth(Depth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(pps_fifo_entry),
      .rd_addr(rd_ptr_q),
      .rd_data(head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Snapshot and overflow
  // ===========================================================================

  wtt_event_cap_t                     snap_q;
  logic                               snap_valid_q;
  logic                               overflow_q;
  logic           [OverflowWidth-1:0] overflow_count_q;
  logic                               overflow_clear;

  assign overflow_clear = bus_fifo_access && bus_fifo_write && (bus_fifo_offset == EvStatus)
                        && bus_fifo_wdata[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q       <= '0;
      snap_valid_q <= 1'b0;
    end else if (pop_read) begin
      snap_q       <= empty ? '0 : head;
      snap_valid_q <= !empty;
    end
  end

  // a drop in the clearing cycle is kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q       <= 1'b0;
      overflow_count_q <= '0;
    end else if (overflow_clear) begin
      overflow_q       <= drop;
      overflow_count_q <= OverflowWidth'(drop);
    end else if (drop) begin
      overflow_q <= 1'b1;
      if (overflow_count_q != '1) begin
        overflow_count_q <= overflow_count_q + 1'b1;
      end
    end
  end

  logic unused_wdata;
  assign unused_wdata = ^{bus_fifo_wdata[31:9], bus_fifo_wdata[7:0]};

  assign fifo_irq_not_empty = !empty;
  assign fifo_irq_overflow = drop;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic        hit;
  logic        read_only;
  logic [31:0] rdata;

  always_comb begin
    hit       = 1'b1;
    read_only = 1'b1;
    rdata     = '0;
    unique case (bus_fifo_offset)
      EvStatus: begin
        read_only = 1'b0;
        rdata     = {overflow_count_q, 7'd0, overflow_q, 4'd0, 4'(level_q)};
      end
      EvData0: rdata = empty ? '0 : head.stamp.value.sec[31:0];
      EvData1: begin
        rdata = {
          snap_valid_q,
          snap_q.rising,
          6'd0,
          snap_q.stamp.epoch,
          snap_q.stamp.value.sec[SecWidth-1:32]
        };
      end
      EvData2: rdata = {2'd0, snap_q.stamp.value.ns};
      EvData3: rdata = {16'd0, snap_q.stamp.value.frac};
      default: hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_bus_hit   <= 1'b0;
      fifo_bus_err   <= 1'b0;
      fifo_bus_rdata <= '0;
    end else if (bus_fifo_access) begin
      fifo_bus_hit   <= hit;
      fifo_bus_err   <= hit && read_only && bus_fifo_write;
      fifo_bus_rdata <= bus_fifo_write ? '0 : rdata;
    end
  end

endmodule
