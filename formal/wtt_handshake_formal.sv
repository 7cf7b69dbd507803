// =============================================================================
// wtt_handshake_formal.sv : formal harness of the handshake crossing
// =============================================================================

module wtt_handshake_formal #(
    parameter int unsigned Width = 8
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic [Width-1:0] src_data,
    input logic             dst_clk,
    input logic             dst_rst_n
);

  logic             src_ready;
  logic             src_drop;
  logic             dst_valid;
  logic [Width-1:0] dst_data;

  wtt_handshake #(
      .Width(Width)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .src_drop (src_drop),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  // both sides start in reset
  (* gclk *)logic formal_step_clk;
  logic formal_first_q = 1'b1;

  always_ff @(posedge formal_step_clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!src_rst_n && !dst_rst_n);
    end
  end

endmodule
