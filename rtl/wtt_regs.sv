// =============================================================================
// wtt_regs.sv : register file with APB4 bridge
// =============================================================================

module wtt_regs
  import wtt_pkg::*;
#(
    parameter bit          Port1En    = 1'b1,
    parameter bit          PpsEn      = 1'b1,
    parameter bit          EventsEn   = 1'b1,
    parameter int unsigned DdmtdLog2N = 14
) (
    // APB4, pclk
    input  logic                 pclk,
    input  logic                 presetn,
    input  logic [AddrWidth-1:0] paddr,
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [         31:0] pwdata,
    input  logic [          3:0] pstrb,
    input  logic [          2:0] pprot,
    output logic [         31:0] prdata,
    output logic                 pready,
    output logic                 pslverr,
    output logic                 irq,

    // Core, clk
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              rst_port_n,
    output wtt_cfg_t                          regs_all_cfg,
    output logic                              regs_tb_step_valid,
    output wtt_step_t                         regs_tb_step,
    input  logic                              tb_regs_step_done,
    input  logic                              tb_regs_step_refused,
    input  logic                              tb_servo_step_done,
    output logic                              regs_tb_slew_valid,
    output wtt_slew_t                         regs_tb_slew,
    input  logic                              tb_regs_slew_busy,
    output logic                              regs_servo_dac_manual_load,
    input  wtt_stamp_t                        tb_regs_now,
    input  logic              [ NumPorts-1:0] framer_regs_link_up,
    input  wtt_ddmtd_t        [ NumPorts-1:0] ddmtd_regs_result,
    input  logic                              xchg_regs_rec_valid,
    input  wtt_xrec_t                         xchg_regs_rec,
    input  wtt_servo_status_t                 servo_regs_status,
    input  wtt_port_count_t   [ NumPorts-1:0] core_regs_count,
    input  logic                              pps_regs_pulse,
    input  logic              [NumEvents-1:0] pps_regs_event_valid,
    input  wtt_event_cap_t    [NumEvents-1:0] pps_regs_event
);

  // ===========================================================================
  // Bus bridge
  // ===========================================================================

  logic                 bus_access;
  logic                 bus_write;
  logic [AddrWidth-1:0] bus_addr;
  logic [         31:0] bus_wdata;
  logic                 rsp_valid_q;
  logic                 rsp_err;
  logic [         31:0] rsp_rdata;

  wtt_apb_slave u_apb_slave (
      .pclk              (pclk),
      .presetn           (presetn),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_port_n        (rst_port_n),
      .apb_regs_req_valid(bus_access),
      .apb_regs_req_write(bus_write),
      .apb_regs_req_addr (bus_addr),
      .apb_regs_req_wdata(bus_wdata),
      .regs_apb_rsp_valid(rsp_valid_q),
      .regs_apb_rsp_err  (rsp_err),
      .regs_apb_rsp_rdata(rsp_rdata)
  );

  // answer one cycle after the access, when every block has registered its part
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= bus_access;
    end
  end

  // ===========================================================================
  // Configuration, status, time and step registers
  // ===========================================================================

  logic        store_hit;
  logic        store_err;
  logic [31:0] store_rdata;

  wtt_regs_store #(
      .Port1En   (Port1En),
      .PpsEn     (PpsEn),
      .EventsEn  (EventsEn),
      .DdmtdLog2N(DdmtdLog2N)
  ) u_store (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .bus_store_access          (bus_access),
      .bus_store_write           (bus_write),
      .bus_store_addr            (bus_addr),
      .bus_store_wdata           (bus_wdata),
      .store_bus_hit             (store_hit),
      .store_bus_err             (store_err),
      .store_bus_rdata           (store_rdata),
      .store_all_cfg             (regs_all_cfg),
      .regs_servo_dac_manual_load(regs_servo_dac_manual_load),
      .regs_tb_step_valid        (regs_tb_step_valid),
      .regs_tb_step              (regs_tb_step),
      .tb_regs_step_done         (tb_regs_step_done),
      .tb_regs_step_refused      (tb_regs_step_refused),
      .regs_tb_slew_valid        (regs_tb_slew_valid),
      .regs_tb_slew              (regs_tb_slew),
      .tb_regs_slew_busy         (tb_regs_slew_busy),
      .tb_regs_now               (tb_regs_now),
      .framer_regs_link_up       (framer_regs_link_up),
      .ddmtd_regs_result         (ddmtd_regs_result),
      .servo_regs_status         (servo_regs_status)
  );

  // ===========================================================================
  // Exchange record
  // ===========================================================================

  logic        rec_hit;
  logic        rec_err;
  logic [31:0] rec_rdata;

  wtt_regs_rec u_rec (
      .clk                (clk),
      .rst_n              (rst_n),
      .bus_rec_access     (bus_access),
      .bus_rec_write      (bus_write),
      .bus_rec_addr       (bus_addr),
      .rec_bus_hit        (rec_hit),
      .rec_bus_err        (rec_err),
      .rec_bus_rdata      (rec_rdata),
      .xchg_regs_rec_valid(xchg_regs_rec_valid),
      .xchg_regs_rec      (xchg_regs_rec)
  );

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic        count_hit;
  logic        count_err;
  logic [31:0] count_rdata;

  wtt_regs_count #(
      .Port1En(Port1En)
  ) u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .bus_count_access(bus_access),
      .bus_count_write (bus_write),
      .bus_count_addr  ({bus_addr[AddrWidth-1:2], 2'b00}),
      .count_bus_hit   (count_hit),
      .count_bus_err   (count_err),
      .count_bus_rdata (count_rdata),
      .core_regs_count (core_regs_count)
  );

  // ===========================================================================
  // Event FIFOs
  // ===========================================================================

  localparam int unsigned EventSpan = NumEvents * RegEventStride;
  localparam logic [AddrWidth-1:0] EventBlockEnd = AddrWidth'(RegEventBase + EventSpan);

  logic                 event_block_hit;
  logic [          1:0] event_index;
  logic [AddrWidth-1:0] event_offset;
  logic [NumEvents-1:0] fifo_not_empty;
  logic [NumEvents-1:0] fifo_overflow;
  logic                 event_hit;
  logic                 event_err;
  logic [         31:0] event_rdata;

  assign event_block_hit = (bus_addr >= RegEventBase) && (bus_addr < EventBlockEnd);
  assign event_index     = bus_addr[6:5];
  assign event_offset    = {7'd0, bus_addr[4:2], 2'b00};

  if (EventsEn) begin : g_events
    logic [NumEvents-1:0]       fifo_hit;
    logic [NumEvents-1:0]       fifo_err;
    logic [NumEvents-1:0][31:0] fifo_rdata;

    for (genvar i = 0; i < NumEvents; i++) begin : g_fifo
      wtt_regs_fifo u_fifo (
          .clk               (clk),
          .rst_n             (rst_n),
          .bus_fifo_access   (bus_access && event_block_hit && (event_index == i[1:0])),
          .bus_fifo_write    (bus_write),
          .bus_fifo_offset   (event_offset),
          .bus_fifo_wdata    (bus_wdata),
          .fifo_bus_hit      (fifo_hit[i]),
          .fifo_bus_err      (fifo_err[i]),
          .fifo_bus_rdata    (fifo_rdata[i]),
          .pps_fifo_push     (pps_regs_event_valid[i]),
          .pps_fifo_entry    (pps_regs_event[i]),
          .fifo_irq_not_empty(fifo_not_empty[i]),
          .fifo_irq_overflow (fifo_overflow[i])
      );
    end

    // hit flags of blocks not accessed hold their last value, so select by the
    // access address
    logic       event_sel_q;
    logic [1:0] event_index_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_sel_q   <= 1'b0;
        event_index_q <= '0;
      end else if (bus_access) begin
        event_sel_q   <= event_block_hit;
        event_index_q <= event_index;
      end
    end

    assign event_hit   = event_sel_q && fifo_hit[event_index_q];
    assign event_err   = event_sel_q && fifo_err[event_index_q];
    assign event_rdata = event_sel_q ? fifo_rdata[event_index_q] : '0;
  end else begin : g_no_events
    // left out: the block reads zero and ignores writes
    logic event_hit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_hit_q <= 1'b0;
      end else if (bus_access) begin
        event_hit_q <= event_block_hit && (event_offset <= EvData3);
      end
    end

    assign fifo_not_empty = '0;
    assign fifo_overflow  = '0;
    assign event_hit      = event_hit_q;
    assign event_err      = 1'b0;
    assign event_rdata    = '0;

    logic unused_events;
    assign unused_events = ^{pps_regs_event_valid, pps_regs_event, bus_wdata, event_index};
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic        irq_hit;
  logic        irq_err;
  logic [31:0] irq_rdata;
  logic        irq_level;

  wtt_regs_irq #(
      .Port1En (Port1En),
      .PpsEn   (PpsEn),
      .EventsEn(EventsEn)
  ) u_irq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bus_irq_access      (bus_access),
      .bus_irq_write       (bus_write),
      .bus_irq_addr        (bus_addr),
      .bus_irq_wdata       (bus_wdata),
      .irq_bus_hit         (irq_hit),
      .irq_bus_err         (irq_err),
      .irq_bus_rdata       (irq_rdata),
      .fifo_irq_not_empty  (fifo_not_empty),
      .fifo_irq_overflow   (fifo_overflow),
      .servo_regs_status   (servo_regs_status),
      .framer_regs_link_up (framer_regs_link_up),
      .core_regs_count     (core_regs_count),
      .pps_regs_pulse      (pps_regs_pulse),
      .tb_regs_step_done   (tb_regs_step_done),
      .tb_regs_step_refused(tb_regs_step_refused),
      .tb_servo_step_done  (tb_servo_step_done),
      .irq_regs_level      (irq_level)
  );

  wtt_sync_bit u_sync_irq (
      .clk    (pclk),
      .rst_n  (presetn),
      .d_async(irq_level),
      .q_sync (irq)
  );

  // ===========================================================================
  // Response
  // ===========================================================================

  logic hit_any;

  assign hit_any = store_hit || rec_hit || count_hit || event_hit || irq_hit;
  assign rsp_err = !hit_any || store_err || rec_err || count_err || event_err || irq_err;
  assign rsp_rdata = rsp_err ? '0 : (store_rdata | rec_rdata | count_rdata | event_rdata
                                     | irq_rdata);

  logic unused_apb;
  assign unused_apb = ^pprot;

endmodule
