// =============================================================================
// wtt_xchg_master_formal.sv : formal harness of the master port sequencer
// =============================================================================

module wtt_xchg_master_formal
  import wtt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 top_master_role,
    input logic                 top_master_run,
    input logic                 top_master_tx_free,
    input logic          [ 4:0] regs_master_sync_log2,
    input logic          [31:0] regs_master_tx_fixed,
    input logic          [31:0] regs_master_rx_fixed,
    input logic          [31:0] regs_master_timeout,
    input logic                 merger_master_stamp_valid,
    input wtt_rx_stamp_t        merger_master_stamp,
    input logic                 framer_master_stamp_valid,
    input wtt_tx_stamp_t        framer_master_stamp,
    input logic                 framer_master_req_ready
);

  localparam int unsigned CountNumWidth = 3;

  logic                            master_framer_req_valid;
  wtt_tx_req_t                     master_framer_req;
  logic        [CountNumWidth-1:0] master_top_resp_drop;
  logic                            master_top_unknown_seq;

  wtt_xchg_master #(
      .CountNumWidth(CountNumWidth)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_master_role          (top_master_role),
      .top_master_run           (top_master_run),
      .top_master_tx_free       (top_master_tx_free),
      .regs_master_sync_log2    (regs_master_sync_log2),
      .regs_master_tx_fixed     (regs_master_tx_fixed),
      .regs_master_rx_fixed     (regs_master_rx_fixed),
      .regs_master_timeout      (regs_master_timeout),
      .merger_master_stamp_valid(merger_master_stamp_valid),
      .merger_master_stamp      (merger_master_stamp),
      .framer_master_stamp_valid(framer_master_stamp_valid),
      .framer_master_stamp      (framer_master_stamp),
      .master_framer_req_valid  (master_framer_req_valid),
      .master_framer_req        (master_framer_req),
      .framer_master_req_ready  (framer_master_req_ready),
      .master_top_resp_drop     (master_top_resp_drop),
      .master_top_unknown_seq   (master_top_unknown_seq)
  );

  // first cycle in reset
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  // A port runs only while it holds the role. The sync interval may be as
  // short as one cycle, below the register's range, so that a SYNC and the
  // quiet period fall within the cover depth.
  always_comb begin
    if (formal_first_q) begin
      assume (!rst_n);
    end
    assume (!top_master_run || top_master_role);
    assume (regs_master_sync_log2 <= 5'd24);
  end

endmodule
