// =============================================================================
// wtt_ddmtd_local.sv : local beat period sums per window
// =============================================================================

module wtt_ddmtd_local #(
    parameter int unsigned TagWidth = 20,
    parameter int unsigned SumWidth = 27
) (
    input  logic                dmtd_clk,
    input  logic                dmtd_rst_n,
    input  logic                cfg_local_valid,
    input  logic [         2:0] cfg_local_avg_log2,
    input  logic                channel_local_edge_valid,
    input  logic [TagWidth-1:0] channel_local_edge_period,
    input  logic                channel_local_period_ok,
    input  logic                channel_local_alive,
    output logic [SumWidth-1:0] local_port_sum,
    output logic [         2:0] local_port_sum_avg_log2,
    output logic                local_port_sum_ok
);

  // ===========================================================================
  // Window accumulation
  // ===========================================================================

  logic                run_q;
  logic [         2:0] avg_log2_q;
  logic [         7:0] count_q;
  logic [SumWidth-1:0] sum_q;
  logic                ok_q;
  logic [SumWidth-1:0] sum_next;
  logic                ok_next;
  logic                last_beat;

  assign sum_next  = sum_q + SumWidth'(channel_local_edge_period);
  assign ok_next   = ok_q && channel_local_period_ok;
  assign last_beat = count_q == ((8'd1 << avg_log2_q) - 8'd1);

  // every window edge closes one window and opens the next
  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      run_q      <= 1'b0;
      avg_log2_q <= '0;
      count_q    <= '0;
      sum_q      <= '0;
      ok_q       <= 1'b0;
    end else if (!channel_local_alive || !cfg_local_valid) begin
      run_q <= 1'b0;
    end else if (channel_local_edge_valid) begin
      if (!run_q || last_beat) begin
        run_q      <= 1'b1;
        avg_log2_q <= cfg_local_avg_log2;
        count_q    <= '0;
        sum_q      <= '0;
        ok_q       <= 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
        sum_q   <= sum_next;
        ok_q    <= ok_next;
      end
    end
  end

  // ===========================================================================
  // Last complete window
  // ===========================================================================

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      local_port_sum          <= '0;
      local_port_sum_avg_log2 <= '0;
      local_port_sum_ok       <= 1'b0;
    end else if (!channel_local_alive || !cfg_local_valid) begin
      local_port_sum_ok <= 1'b0;
    end else if (channel_local_edge_valid && run_q && last_beat) begin
      local_port_sum          <= sum_next;
      local_port_sum_avg_log2 <= avg_log2_q;
      local_port_sum_ok       <= ok_next;
    end
  end

endmodule
