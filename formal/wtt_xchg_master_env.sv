// =============================================================================
// wtt_xchg_master_env.sv : master port with its registered role
// =============================================================================

// The exchange engine drives the master's role from a register that resets
// to zero and gates its run level with the link state. This wrapper keeps
// that register and leaves every other input free, so that an equivalence
// shown here also holds inside the exchange engine.
module wtt_xchg_master_env
  import wtt_pkg::*;
#(
    parameter int unsigned CountNumWidth = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              env_master_role,
    input  logic                              env_master_link_up,
    input  logic                              top_master_tx_free,
    input  logic          [              4:0] regs_master_sync_log2,
    input  logic          [             31:0] regs_master_tx_fixed,
    input  logic          [             31:0] regs_master_rx_fixed,
    input  logic          [             31:0] regs_master_timeout,
    input  logic                              merger_master_stamp_valid,
    input  wtt_rx_stamp_t                     merger_master_stamp,
    input  logic                              framer_master_stamp_valid,
    input  wtt_tx_stamp_t                     framer_master_stamp,
    output logic                              master_framer_req_valid,
    output wtt_tx_req_t                       master_framer_req,
    input  logic                              framer_master_req_ready,
    output logic          [CountNumWidth-1:0] master_top_resp_drop,
    output logic                              master_top_unknown_seq
);

  logic master_role_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_role_q <= 1'b0;
    end else begin
      master_role_q <= env_master_role;
    end
  end

  wtt_xchg_master #(
      .CountNumWidth(CountNumWidth)
  ) u_master (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_master_role          (master_role_q),
      .top_master_run           (master_role_q && env_master_link_up),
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

endmodule
