// =============================================================================
// wtt_regs_rec.sv : last exchange record and its read snapshot
// =============================================================================

module wtt_regs_rec
  import wtt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                 bus_rec_access,
    input  logic                 bus_rec_write,
    input  logic [AddrWidth-1:0] bus_rec_addr,
    output logic                 rec_bus_hit,
    output logic                 rec_bus_err,
    output logic [         31:0] rec_bus_rdata,

    // Exchange records
    input logic      xchg_regs_rec_valid,
    input wtt_xrec_t xchg_regs_rec
);

  localparam int unsigned SnapTimes = 4;

  // ===========================================================================
  // Live copy and snapshot
  // ===========================================================================

  wtt_xrec_t live_q;
  wtt_xrec_t snap_q;
  logic      seq_read;

  assign seq_read = bus_rec_access && !bus_rec_write
                  && ({bus_rec_addr[AddrWidth-1:2], 2'b00} == RegRecSeq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (xchg_regs_rec_valid) begin
      live_q <= xchg_regs_rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else if (seq_read) begin
      snap_q <= live_q;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic      [AddrWidth-1:0] addr;
  logic                      hit;
  logic      [         31:0] rdata;
  wtt_time_t                 stamp;
  logic      [          1:0] stamp_word;
  logic      [          1:0] stamp_index;
  logic                      stamp_hit;

  assign addr = {bus_rec_addr[AddrWidth-1:2], 2'b00};
  localparam logic [AddrWidth-1:0] StampEnd = AddrWidth'(RegRecT1 + SnapTimes * RegRecTStride);

  assign stamp_hit   = (addr >= RegRecT1) && (addr < StampEnd);
  assign stamp_index = addr[5:4];
  assign stamp_word  = addr[3:2];

  always_comb begin
    unique case (stamp_index)
      2'd0:    stamp = snap_q.t1;
      2'd1:    stamp = snap_q.t2;
      2'd2:    stamp = snap_q.t3;
      default: stamp = snap_q.t4;
    endcase
  end

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    if (stamp_hit) begin
      unique case (stamp_word)
        2'd0:    rdata = stamp.sec[31:0];
        2'd1:    rdata = {16'd0, stamp.sec[SecWidth-1:32]};
        2'd2:    rdata = {2'd0, stamp.ns};
        default: rdata = {16'd0, stamp.frac};
      endcase
    end else begin
      unique case (addr)
        RegRecSeq: rdata = {live_q.remote_epoch, live_q.local_epoch, live_q.seq};
        RegRecDelayLo: rdata = snap_q.delay[31:0];
        RegRecDelayHi: rdata = snap_q.delay[63:32];
        RegRecOffsetLo: rdata = snap_q.offset[31:0];
        RegRecOffsetHi: rdata = snap_q.offset[63:32];
        RegRecRttLo: rdata = snap_q.rtt[31:0];
        RegRecRttHi: rdata = snap_q.rtt[63:32];
        RegRecOffSecLo: rdata = snap_q.offset_sec[31:0];
        RegRecOffSecHi:
        rdata = {{(63 - SecWidth) {snap_q.offset_sec[SecWidth]}}, snap_q.offset_sec[SecWidth:32]};
        RegRecOffSubLo: rdata = snap_q.offset_subsec[31:0];
        RegRecOffSubHi: rdata = {18'd0, snap_q.offset_subsec[SubsecWidth-1:32]};
        RegRecFlags: rdata = {30'd0, snap_q.offset_wide, snap_q.coarse};
        default: hit = 1'b0;
      endcase
    end
  end

  // sequence and epochs are read from the live copy, which the snapshot equals
  logic unused_rec;
  assign unused_rec = ^{bus_rec_addr[1:0], snap_q.seq, snap_q.local_epoch, snap_q.remote_epoch};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_bus_hit   <= 1'b0;
      rec_bus_err   <= 1'b0;
      rec_bus_rdata <= '0;
    end else if (bus_rec_access) begin
      rec_bus_hit   <= hit;
      rec_bus_err   <= hit && bus_rec_write;
      rec_bus_rdata <= bus_rec_write ? '0 : rdata;
    end
  end

endmodule
