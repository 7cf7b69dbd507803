// =============================================================================
// wtt_apb_slave_formal.sv : formal harness of the APB slave
// =============================================================================

module wtt_apb_slave_formal #(
    parameter int unsigned AddrWidth       = 12,
    parameter int unsigned ResponseLatency = 1
) (
    input logic       pclk,
    input logic       presetn,
    input logic       clk,
    input logic       rst_n,
    input logic       master_start,
    input logic       master_write,
    input logic [1:0] master_addr,
    input logic       master_partial,
    input logic       master_hold,
    input logic       storage_err
);

  localparam logic [1:0] MasterIdle = 2'd0;
  localparam logic [1:0] MasterSetup = 2'd1;
  localparam logic [1:0] MasterAccess = 2'd2;

  logic                 pclk_rst_n_sync;
  logic                 clk_rst_n_sync;
  logic [AddrWidth-1:0] paddr;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [         31:0] pwdata;
  logic [          3:0] pstrb;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 apb_regs_req_valid;
  logic                 apb_regs_req_write;
  logic [AddrWidth-1:0] apb_regs_req_addr;
  logic [         31:0] apb_regs_req_wdata;
  logic                 regs_apb_rsp_valid;
  logic                 regs_apb_rsp_err;
  logic [         31:0] regs_apb_rsp_rdata;

  // resets as the core makes them from its ports
  wtt_sync_reset u_sync_reset_pclk (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(pclk_rst_n_sync)
  );

  wtt_sync_reset u_sync_reset_clk (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(clk_rst_n_sync)
  );

  // The unit is elaborated by slang, and this harness is read by the Verilog
  // frontend for its global clock.
  wtt_apb_slave u_dut (
      .pclk              (pclk),
      .presetn           (pclk_rst_n_sync),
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
      .rst_n             (clk_rst_n_sync),
      .rst_port_n        (rst_n),
      .apb_regs_req_valid(apb_regs_req_valid),
      .apb_regs_req_write(apb_regs_req_write),
      .apb_regs_req_addr (apb_regs_req_addr),
      .apb_regs_req_wdata(apb_regs_req_wdata),
      .regs_apb_rsp_valid(regs_apb_rsp_valid),
      .regs_apb_rsp_err  (regs_apb_rsp_err),
      .regs_apb_rsp_rdata(regs_apb_rsp_rdata)
  );

  // both resets start asserted
  (* gclk *)logic formal_step_clk;
  logic formal_first_q = 1'b1;

  always_ff @(posedge formal_step_clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!presetn && !rst_n && !master_hold);
    end
  end

`ifdef APB_SLAVE_LATE
  // The late storage is checked with pclk at exactly half the clk rate, where
  // presetn from its synchronizer spans the fewest clk edges.
  logic step_pclk_q = 1'b0;

  always_ff @(posedge formal_step_clk) begin
    step_pclk_q <= pclk;
  end

  always_comb begin
    if (!formal_first_q) begin
      assume (pclk != step_pclk_q);
    end
  end
`endif

  // ===========================================================================
  // APB master
  // ===========================================================================

  // The master keeps an access on the bus until pready. While presetn is low
  // it may instead be reset with the slave (master_hold low), as a master on
  // the same reset is, and it then starts afresh.
  logic       master_rst_n;
  logic [1:0] master_state_q;
  logic [1:0] master_addr_q;
  logic       master_write_q;
  logic       master_partial_q;
  logic       master_load;

  assign master_rst_n = presetn || master_hold;
  assign master_load  = master_start && (master_state_q == MasterIdle ||
      (master_state_q == MasterAccess && pready));

  always_ff @(posedge pclk or negedge master_rst_n) begin
    if (!master_rst_n) begin
      master_state_q <= MasterIdle;
    end else begin
      case (master_state_q)
        MasterIdle: begin
          if (master_start) begin
            master_state_q <= MasterSetup;
          end
        end
        MasterSetup: begin
          master_state_q <= MasterAccess;
        end
        MasterAccess: begin
          if (pready) begin
            master_state_q <= master_start ? MasterSetup : MasterIdle;
          end
        end
        default: master_state_q <= MasterIdle;
      endcase
    end
  end

  always_ff @(posedge pclk) begin
    if (master_load) begin
      master_addr_q    <= master_addr;
      master_write_q   <= master_write;
      master_partial_q <= master_partial;
    end
  end

  assign psel    = master_state_q != MasterIdle;
  assign penable = master_state_q == MasterAccess;
  assign paddr   = {{(AddrWidth - 2) {1'b0}}, master_addr_q};
  assign pwrite  = master_write_q;
  assign pstrb   = master_partial_q ? 4'h7 : 4'hF;
  assign pwdata  = '0;

  // ===========================================================================
  // Register storage
  // ===========================================================================

  // Each access is answered ResponseLatency clk cycles after the storage takes
  // it, with its own address as read data.
  logic [ResponseLatency-1:0] storage_valid_q;
  logic [  ResponseLatency:0] storage_shift;
  logic [      AddrWidth-1:0] storage_addr_q;
  logic                       storage_err_q;

  assign storage_shift = {storage_valid_q, apb_regs_req_valid};

  always_ff @(posedge clk or negedge clk_rst_n_sync) begin
    if (!clk_rst_n_sync) begin
      storage_valid_q <= '0;
      storage_addr_q  <= '0;
      storage_err_q   <= 1'b0;
    end else begin
      storage_valid_q <= storage_shift[ResponseLatency-1:0];
      if (apb_regs_req_valid) begin
        storage_addr_q <= apb_regs_req_addr;
        storage_err_q  <= storage_err;
      end
    end
  end

  assign regs_apb_rsp_valid = storage_valid_q[ResponseLatency-1];
  assign regs_apb_rsp_err   = storage_err_q;
  assign regs_apb_rsp_rdata = {{(32 - AddrWidth) {1'b0}}, storage_addr_q};

  // ===========================================================================
  // Read data
  // ===========================================================================

  // A completed read returns the address of its own access. The master picks
  // a free address for each access, so the response of an earlier access
  // dropped by presetn is seen here.
  logic read_done;
  logic master_held_q = 1'b0;

  // access kept on the bus through presetn, for the cover point
  always_ff @(posedge formal_step_clk) begin
    if (!presetn && psel) begin
      master_held_q <= 1'b1;
    end else if (psel && penable && pready) begin
      master_held_q <= 1'b0;
    end
  end

  assign read_done = pclk_rst_n_sync && psel && penable && pready && !pwrite && !pslverr;

  always_comb begin
`ifndef APB_SLAVE_BOUNDS
    f_read_data : assert (!read_done || prdata == {{(32 - AddrWidth) {1'b0}}, paddr});
`endif
    f_cover_read_after_hold : cover (read_done && master_held_q);
  end

endmodule
