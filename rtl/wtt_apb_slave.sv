// =============================================================================
// wtt_apb_slave.sv : APB4 slave and bus bridge to clk
// =============================================================================

module wtt_apb_slave
  import wtt_pkg::*;
(
    // APB4, pclk
    input  logic                 pclk,
    input  logic                 presetn,
    input  logic [AddrWidth-1:0] paddr,
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [         31:0] pwdata,
    input  logic [          3:0] pstrb,
    output logic [         31:0] prdata,
    output logic                 pready,
    output logic                 pslverr,

    // Register storage, clk
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 rst_port_n,
    output logic                 apb_regs_req_valid,
    output logic                 apb_regs_req_write,
    output logic [AddrWidth-1:0] apb_regs_req_addr,
    output logic [         31:0] apb_regs_req_wdata,
    input  logic                 regs_apb_rsp_valid,
    input  logic                 regs_apb_rsp_err,
    input  logic [         31:0] regs_apb_rsp_rdata
);

  // ===========================================================================
  // Crossing formats
  // ===========================================================================

  typedef struct packed {
    logic                 tag;
    logic                 write;
    logic [AddrWidth-1:0] addr;
    logic [31:0]          wdata;
  } bridge_req_t;

  typedef struct packed {
    logic        tag;
    logic        err;
    logic [31:0] rdata;
  } bridge_rsp_t;

  localparam int unsigned ReqWidth = $bits(bridge_req_t);
  localparam int unsigned RspWidth = $bits(bridge_rsp_t);

  typedef enum logic [2:0] {
    APB_IDLE  = 3'd0,
    APB_SEND  = 3'd1,
    APB_WAIT  = 3'd2,
    APB_DONE  = 3'd3,
    APB_ERROR = 3'd4
  } apb_state_e;

  // ===========================================================================
  // clk reset as seen on pclk
  // ===========================================================================

  // The clk reset is taken from the core port, not from the clk reset
  // synchronizer, so the APB error window counts pclk edges from the port
  // alone and does not move with the clk to pclk phase. The reset synchronizer
  // keeps a short clk reset visible for two pclk edges, and the bit
  // synchronizer then removes its asynchronous assertion.
  logic clk_reset_pclk_n;
  logic clk_down_pclk;

  wtt_sync_reset u_sync_reset_clk (
      .clk      (pclk),
      .rst_in_n (rst_port_n),
      .rst_out_n(clk_reset_pclk_n)
  );

  wtt_sync_bit u_sync_clk_down (
      .clk    (pclk),
      .rst_n  (presetn),
      .d_async(!clk_reset_pclk_n),
      .q_sync (clk_down_pclk)
  );

  // ===========================================================================
  // Bridge handshakes
  // ===========================================================================

  logic        req_src_valid;
  logic        req_src_ready;
  logic        req_src_drop;
  bridge_req_t req_src_data;
  logic        req_dst_valid;
  bridge_req_t req_dst_data;

  logic        rsp_src_valid;
  logic        rsp_src_ready;
  logic        rsp_src_drop;
  bridge_rsp_t rsp_src_data;
  logic        rsp_dst_valid;
  bridge_rsp_t rsp_dst_data;

  wtt_handshake #(
      .Width(ReqWidth)
  ) u_handshake_req (
      .src_clk  (pclk),
      .src_rst_n(presetn),
      .src_valid(req_src_valid),
      .src_ready(req_src_ready),
      .src_data (req_src_data),
      .src_drop (req_src_drop),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(req_dst_valid),
      .dst_data (req_dst_data)
  );

  wtt_handshake #(
      .Width(RspWidth)
  ) u_handshake_rsp (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(rsp_src_valid),
      .src_ready(rsp_src_ready),
      .src_data (rsp_src_data),
      .src_drop (rsp_src_drop),
      .dst_clk  (pclk),
      .dst_rst_n(presetn),
      .dst_valid(rsp_dst_valid),
      .dst_data (rsp_dst_data)
  );

  // ===========================================================================
  // Start delay after presetn
  // ===========================================================================

  // Starts wait until the clk-down synchronizer holds a sampled value, not its
  // reset value, so an access after presetn always sees the true clk state.
  localparam int unsigned WarmStages = 2;

  logic [WarmStages-1:0] warm_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      warm_q <= '0;
    end else begin
      warm_q <= {warm_q[WarmStages-2:0], 1'b1};
    end
  end

  // ===========================================================================
  // APB state machine, pclk
  // ===========================================================================

  apb_state_e                 state_q;
  logic                       tag_q;
  logic                       write_q;
  logic       [AddrWidth-1:0] addr_q;
  logic       [         31:0] wdata_q;
  logic       [         31:0] rdata_q;
  logic                       err_q;
  logic                       start;
  logic                       start_error;
  logic                       rsp_match;
  logic                       complete;

  assign start       = (state_q == APB_IDLE) && psel && warm_q[WarmStages-1];
  assign start_error = clk_down_pclk || (pwrite && (pstrb != 4'hF));
  assign rsp_match   = rsp_dst_valid && (rsp_dst_data.tag == tag_q);
  assign complete    = psel && penable && pready;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q <= APB_IDLE;
      tag_q   <= 1'b0;
    end else begin
      unique case (state_q)
        APB_IDLE: begin
          if (start) begin
            state_q <= start_error ? APB_ERROR : APB_SEND;
            tag_q   <= start_error ? tag_q : !tag_q;
          end
        end
        APB_SEND: begin
          if (clk_down_pclk) begin
            state_q <= APB_ERROR;
          end else if (req_src_ready) begin
            state_q <= APB_WAIT;
          end
        end
        // A response that crossed just before the clk reset was seen still
        // loses to it, so the error window does not depend on crossing delays.
        APB_WAIT: begin
          if (clk_down_pclk) begin
            state_q <= APB_ERROR;
          end else if (rsp_match) begin
            state_q <= APB_DONE;
          end else if (req_src_drop) begin
            state_q <= APB_ERROR;
          end
        end
        APB_DONE, APB_ERROR: begin
          if (complete) begin
            state_q <= APB_IDLE;
          end
        end
        default: state_q <= APB_IDLE;
      endcase
    end
  end

  // access held for the crossing
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
    end else if (start) begin
      write_q <= pwrite;
      addr_q  <= paddr;
      wdata_q <= pwrite ? pwdata : '0;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (state_q == APB_WAIT && rsp_match && !clk_down_pclk) begin
      rdata_q <= (write_q || rsp_dst_data.err) ? '0 : rsp_dst_data.rdata;
      err_q   <= rsp_dst_data.err;
    end else if (complete) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end
  end

  assign req_src_valid      = (state_q == APB_SEND) && !clk_down_pclk;
  assign req_src_data.tag   = tag_q;
  assign req_src_data.write = write_q;
  assign req_src_data.addr  = addr_q;
  assign req_src_data.wdata = wdata_q;

  assign pready             = (state_q == APB_DONE) || (state_q == APB_ERROR);
  assign pslverr            = (state_q == APB_ERROR) || ((state_q == APB_DONE) && err_q);
  assign prdata             = (state_q == APB_DONE) ? rdata_q : '0;

  // ===========================================================================
  // Storage side, clk
  // ===========================================================================

  // presetn as seen on clk
  logic bus_up_clk;

  wtt_sync_bit u_sync_bus_up (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(presetn),
      .q_sync (bus_up_clk)
  );

  // request pass-through
  assign apb_regs_req_valid = req_dst_valid;
  assign apb_regs_req_write = req_dst_data.write;
  assign apb_regs_req_addr  = req_dst_data.addr;
  assign apb_regs_req_wdata = req_dst_data.wdata;

  // request tag and stale marking
  logic tag_clk_q;
  logic busy_q;
  logic stale_q;
  logic stale;

  // A request that the storage took around a presetn pulse belongs to an
  // access that the pclk side has dropped, so its response is discarded. The
  // tag alone cannot tell, because the pclk side restarts its tag from reset.
  assign stale = stale_q || !bus_up_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_clk_q <= 1'b0;
      busy_q    <= 1'b0;
      stale_q   <= 1'b0;
    end else begin
      if (req_dst_valid) begin
        tag_clk_q <= req_dst_data.tag;
      end

      if (req_dst_valid) begin
        busy_q <= 1'b1;
      end else if (regs_apb_rsp_valid) begin
        busy_q <= 1'b0;
      end

      if (regs_apb_rsp_valid) begin
        stale_q <= 1'b0;
      end else if (!bus_up_clk && (busy_q || req_dst_valid)) begin
        stale_q <= 1'b1;
      end
    end
  end

  // held response
  // A response that the crossing cannot take in its first cycle waits here,
  // because after presetn alone the response crossing restarts over more
  // edges than the request crossing and can still be busy when the first
  // answer is ready.
  logic        rsp_fresh;
  logic        rsp_pending_q;
  bridge_rsp_t rsp_fresh_data;
  bridge_rsp_t rsp_held_q;

  assign rsp_fresh            = regs_apb_rsp_valid && !stale;
  assign rsp_fresh_data.tag   = tag_clk_q;
  assign rsp_fresh_data.err   = regs_apb_rsp_err;
  assign rsp_fresh_data.rdata = regs_apb_rsp_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending_q <= 1'b0;
    end else if (!bus_up_clk || rsp_src_ready) begin
      rsp_pending_q <= 1'b0;
    end else if (rsp_fresh) begin
      rsp_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_held_q <= '0;
    end else if (rsp_fresh && !rsp_pending_q) begin
      rsp_held_q <= rsp_fresh_data;
    end
  end

  assign rsp_src_valid = rsp_fresh || (rsp_pending_q && bus_up_clk);
  assign rsp_src_data  = rsp_pending_q ? rsp_held_q : rsp_fresh_data;

  // An item lost in the crossing belongs to an access that presetn ended
  logic unused_bridge;
  assign unused_bridge = rsp_src_drop;

endmodule
