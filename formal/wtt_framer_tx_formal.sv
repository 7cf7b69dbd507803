// =============================================================================
// wtt_framer_tx_formal.sv : formal harness of the transmit framer
// =============================================================================

module wtt_framer_tx_formal
  import wtt_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input wtt_stamp_t         tb_framer_now,
    input logic        [15:0] user_tx_data,
    input logic        [ 1:0] user_tx_k,
    input logic               xchg_framer_req_valid,
    input wtt_tx_req_t        xchg_framer_req
);

  logic          [15:0] pcs_tx_data;
  logic          [ 1:0] pcs_tx_k;
  logic                 framer_xchg_req_ready;
  logic                 framer_xchg_stamp_valid;
  wtt_tx_stamp_t        framer_xchg_stamp;

  wtt_framer_tx u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tb_framer_now          (tb_framer_now),
      .user_tx_data           (user_tx_data),
      .user_tx_k              (user_tx_k),
      .pcs_tx_data            (pcs_tx_data),
      .pcs_tx_k               (pcs_tx_k),
      .xchg_framer_req_valid  (xchg_framer_req_valid),
      .xchg_framer_req        (xchg_framer_req),
      .framer_xchg_req_ready  (framer_xchg_req_ready),
      .framer_xchg_stamp_valid(framer_xchg_stamp_valid),
      .framer_xchg_stamp      (framer_xchg_stamp)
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
