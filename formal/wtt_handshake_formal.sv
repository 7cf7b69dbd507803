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

  // The unit is elaborated by slang at the width given in the proof script,
  // and this harness is read by the Verilog frontend for its global clock.
  wtt_handshake u_dut (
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

  // ===========================================================================
  // Outputs between own edges
  // ===========================================================================

  // Each side's outputs may change only at its own rising edge or on its own
  // reset, never on the other side's reset. The copies carry initial values
  // because Yosys holds a global-clock register without one at its first value.
  logic             step_src_clk_q = 1'b0;
  logic             step_dst_clk_q = 1'b0;
  logic             step_src_ready_q = 1'b0;
  logic             step_src_drop_q = 1'b0;
  logic             step_dst_valid_q = 1'b0;
  logic [Width-1:0] step_dst_data_q = '0;
  logic             src_quiet;
  logic             dst_quiet;
  logic             step_warm_q = 1'b0;

  always_ff @(posedge formal_step_clk) begin
    step_warm_q      <= !formal_first_q;
    step_src_clk_q   <= src_clk;
    step_dst_clk_q   <= dst_clk;
    step_src_ready_q <= src_ready;
    step_src_drop_q  <= src_drop;
    step_dst_valid_q <= dst_valid;
    step_dst_data_q  <= dst_data;
  end

  assign src_quiet = step_warm_q && src_rst_n && !(src_clk && !step_src_clk_q);
  assign dst_quiet = step_warm_q && dst_rst_n && !(dst_clk && !step_dst_clk_q);

  always_comb begin
    f_src_quiet :
    assert (!src_quiet || (src_ready == step_src_ready_q && src_drop == step_src_drop_q));
    f_dst_quiet :
    assert (!dst_quiet || (dst_valid == step_dst_valid_q && dst_data == step_dst_data_q));
  end

endmodule
