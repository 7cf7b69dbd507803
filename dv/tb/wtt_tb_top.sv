// =============================================================================
// wtt_tb_top.sv : two-node testbench across a modeled link
// =============================================================================

module wtt_tb_top
  import wtt_pkg::*;
  import wtt_ref_pkg::*;
  import wtt_tb_pkg::*;
#(
    parameter int unsigned Log2N    = 10,
    parameter bit          Port1En  = 1'b1,
    parameter bit          PpsEn    = 1'b1,
    parameter bit          EventsEn = 1'b1
);

  // ===========================================================================
  // Nodes
  // ===========================================================================

  logic                            clk_m;
  logic                            clk_s;
  wtt_stamp_t                      now_m;
  wtt_stamp_t                      now_s;

  logic       [NumPorts-1:0]       rx_clk_m;
  logic       [NumPorts-1:0]       rx_clk_s;
  logic       [NumPorts-1:0][15:0] user_tx_data_m;
  logic       [NumPorts-1:0][ 1:0] user_tx_k_m;
  logic       [NumPorts-1:0][15:0] user_tx_data_s;
  logic       [NumPorts-1:0][ 1:0] user_tx_k_s;
  logic       [NumPorts-1:0][15:0] pcs_tx_data_m;
  logic       [NumPorts-1:0][ 1:0] pcs_tx_k_m;
  logic       [NumPorts-1:0][15:0] pcs_tx_data_s;
  logic       [NumPorts-1:0][ 1:0] pcs_tx_k_s;
  logic       [NumPorts-1:0][15:0] pcs_rx_data_m;
  logic       [NumPorts-1:0][ 1:0] pcs_rx_k_m;
  logic       [NumPorts-1:0][ 1:0] pcs_rx_code_err_m;
  logic       [NumPorts-1:0]       pcs_rx_aligned_m;
  logic       [NumPorts-1:0][ 4:0] pcs_rx_bitslip_m;
  logic       [NumPorts-1:0][15:0] pcs_rx_data_s;
  logic       [NumPorts-1:0][ 1:0] pcs_rx_k_s;
  logic       [NumPorts-1:0][ 1:0] pcs_rx_code_err_s;
  logic       [NumPorts-1:0]       pcs_rx_aligned_s;
  logic       [NumPorts-1:0][ 4:0] pcs_rx_bitslip_s;
  logic       [NumPorts-1:0][15:0] user_rx_data_m;
  logic       [NumPorts-1:0][ 1:0] user_rx_k_m;
  logic       [NumPorts-1:0]       user_rx_link_up_m;
  logic       [NumPorts-1:0][15:0] user_rx_data_s;
  logic       [NumPorts-1:0][ 1:0] user_rx_k_s;
  logic       [NumPorts-1:0]       user_rx_link_up_s;

  wtt_tb_node #(
      .Log2N       (Log2N),
      .Port1En     (Port1En),
      .PpsEn       (PpsEn),
      .EventsEn    (EventsEn),
      .PclkPeriodFs(10_000_000)
  ) u_m (
      .clk            (clk_m),
      .now            (now_m),
      .rx_clk         (rx_clk_m),
      .user_tx_data   (user_tx_data_m),
      .user_tx_k      (user_tx_k_m),
      .pcs_tx_data    (pcs_tx_data_m),
      .pcs_tx_k       (pcs_tx_k_m),
      .pcs_rx_data    (pcs_rx_data_m),
      .pcs_rx_k       (pcs_rx_k_m),
      .pcs_rx_code_err(pcs_rx_code_err_m),
      .pcs_rx_aligned (pcs_rx_aligned_m),
      .pcs_rx_bitslip (pcs_rx_bitslip_m),
      .user_rx_data   (user_rx_data_m),
      .user_rx_k      (user_rx_k_m),
      .user_rx_link_up(user_rx_link_up_m)
  );

  wtt_tb_node #(
      .Log2N       (Log2N),
      .Port1En     (Port1En),
      .PpsEn       (PpsEn),
      .EventsEn    (EventsEn),
      .PclkPeriodFs(9_973_000)
  ) u_s (
      .clk            (clk_s),
      .now            (now_s),
      .rx_clk         (rx_clk_s),
      .user_tx_data   (user_tx_data_s),
      .user_tx_k      (user_tx_k_s),
      .pcs_tx_data    (pcs_tx_data_s),
      .pcs_tx_k       (pcs_tx_k_s),
      .pcs_rx_data    (pcs_rx_data_s),
      .pcs_rx_k       (pcs_rx_k_s),
      .pcs_rx_code_err(pcs_rx_code_err_s),
      .pcs_rx_aligned (pcs_rx_aligned_s),
      .pcs_rx_bitslip (pcs_rx_bitslip_s),
      .user_rx_data   (user_rx_data_s),
      .user_rx_k      (user_rx_k_s),
      .user_rx_link_up(user_rx_link_up_s)
  );

  // ===========================================================================
  // Links and user traffic, port p of one node to port p of the other
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_link
    wtt_link_bfm u_ms (
        .tx_clk     (clk_m),
        .tx_data    (pcs_tx_data_m[p]),
        .tx_k       (pcs_tx_k_m[p]),
        .tx_now     (now_m),
        .rx_clk     (rx_clk_s[p]),
        .rx_data    (pcs_rx_data_s[p]),
        .rx_k       (pcs_rx_k_s[p]),
        .rx_code_err(pcs_rx_code_err_s[p]),
        .rx_aligned (pcs_rx_aligned_s[p]),
        .rx_bitslip (pcs_rx_bitslip_s[p])
    );

    wtt_link_bfm u_sm (
        .tx_clk     (clk_s),
        .tx_data    (pcs_tx_data_s[p]),
        .tx_k       (pcs_tx_k_s[p]),
        .tx_now     (now_s),
        .rx_clk     (rx_clk_m[p]),
        .rx_data    (pcs_rx_data_m[p]),
        .rx_k       (pcs_rx_k_m[p]),
        .rx_code_err(pcs_rx_code_err_m[p]),
        .rx_aligned (pcs_rx_aligned_m[p]),
        .rx_bitslip (pcs_rx_bitslip_m[p])
    );

    wtt_traffic_bfm u_tr_ms (
        .tx_clk    (clk_m),
        .tx_data   (user_tx_data_m[p]),
        .tx_k      (user_tx_k_m[p]),
        .rx_clk    (rx_clk_s[p]),
        .rx_data   (user_rx_data_s[p]),
        .rx_k      (user_rx_k_s[p]),
        .rx_link_up(user_rx_link_up_s[p])
    );

    wtt_traffic_bfm u_tr_sm (
        .tx_clk    (clk_s),
        .tx_data   (user_tx_data_s[p]),
        .tx_k      (user_tx_k_s[p]),
        .rx_clk    (rx_clk_m[p]),
        .rx_data   (user_rx_data_m[p]),
        .rx_k      (user_rx_k_m[p]),
        .rx_link_up(user_rx_link_up_m[p])
    );
  end

  // ===========================================================================
  // Test library and tests
  // ===========================================================================

  `include "wtt_tb_lib.svh"
  `include "wtt_tests.svh"

endmodule
