// =============================================================================
// wtt_ddmtd_port.sv : per-port phase average and beat windows
// =============================================================================

module wtt_ddmtd_port
  import wtt_pkg::*;
#(
    parameter int unsigned Log2N    = 14,
    parameter int unsigned TagWidth = 20,
    parameter int unsigned SumWidth = 27
) (
    input logic dmtd_clk,
    input logic dmtd_rst_n,

    // Configuration
    input logic       cfg_port_valid,
    input logic [2:0] cfg_port_avg_log2,
    input logic [7:0] cfg_port_phase_tol,

    // Receive channel
    input logic                channel_port_edge_valid,
    input logic [TagWidth-1:0] channel_port_edge_tag,
    input logic [TagWidth-1:0] channel_port_edge_period,
    input logic                channel_port_period_ok,
    input logic                channel_port_alive,

    // Local channel
    input logic [TagWidth-1:0] local_port_tag,
    input logic                local_port_alive,
    input logic [SumWidth-1:0] local_port_sum,
    input logic [         2:0] local_port_sum_avg_log2,
    input logic                local_port_sum_ok,

    // Message toward the clk side
    output logic                      port_result_valid,
    input  logic                      port_result_ready,
    output logic                      port_result_freq_update,
    output logic                      port_result_freq_valid,
    output logic                      port_result_phase_valid,
    output wtt_phase_t                port_result_phase,
    output logic       [SumWidth-1:0] port_result_sum_local,
    output logic       [SumWidth-1:0] port_result_sum_rx
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned MaxAvgLog2 = 7;
  localparam int unsigned DsumWidth = Log2N + MaxAvgLog2 + 1;
  localparam int unsigned AvgWidth = Log2N + MaxAvgLog2;
  localparam int unsigned RoundShift = AvgWidth - PhaseWidth;

  typedef logic [Log2N-1:0] wtt_beat_phase_t;

  // ===========================================================================
  // Tolerance in helper cycles
  // ===========================================================================

  wtt_beat_phase_t tol_pos_q;
  wtt_beat_phase_t tol_neg_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      tol_pos_q <= '0;
      tol_neg_q <= '0;
    end else begin
      tol_pos_q <= Log2N'(cfg_port_phase_tol >> (PhaseWidth - Log2N));
      tol_neg_q <= -tol_pos_q;
    end
  end

  // ===========================================================================
  // Stage A: beat phase against the latest local edge
  // ===========================================================================

  logic                           valid_a_q;
  wtt_beat_phase_t                phase_a_q;
  logic                           local_ok_a_q;
  logic            [TagWidth-1:0] period_a_q;
  logic                           period_ok_a_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= channel_port_edge_valid;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      phase_a_q     <= '0;
      local_ok_a_q  <= 1'b0;
      period_a_q    <= '0;
      period_ok_a_q <= 1'b0;
    end else if (channel_port_edge_valid) begin
      phase_a_q     <= Log2N'(channel_port_edge_tag - local_port_tag);
      local_ok_a_q  <= local_port_alive;
      period_a_q    <= channel_port_edge_period;
      period_ok_a_q <= channel_port_period_ok;
    end
  end

  // ===========================================================================
  // Stage B: differences to the window reference and the previous beat
  // ===========================================================================

  wtt_beat_phase_t                phase_ref_q;
  wtt_beat_phase_t                phase_prev_q;
  logic                           phase_prev_ok_q;

  logic                           valid_b_q;
  wtt_beat_phase_t                phase_b_q;
  logic                           local_ok_b_q;
  logic            [TagWidth-1:0] period_b_q;
  logic                           period_ok_b_q;
  wtt_beat_phase_t                diff_ref_b_q;
  wtt_beat_phase_t                diff_prev_b_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      phase_b_q     <= '0;
      local_ok_b_q  <= 1'b0;
      period_b_q    <= '0;
      period_ok_b_q <= 1'b0;
      diff_ref_b_q  <= '0;
      diff_prev_b_q <= '0;
    end else if (valid_a_q) begin
      phase_b_q     <= phase_a_q;
      local_ok_b_q  <= local_ok_a_q;
      period_b_q    <= period_a_q;
      period_ok_b_q <= period_ok_a_q;
      diff_ref_b_q  <= phase_a_q - phase_ref_q;
      diff_prev_b_q <= phase_a_q - phase_prev_q;
    end
  end

  // ===========================================================================
  // Stage C: window accumulation
  // ===========================================================================

  logic                        run_q;
  logic        [          2:0] avg_log2_q;
  logic        [          7:0] count_q;
  logic        [ SumWidth-1:0] sum_q;
  logic signed [DsumWidth-1:0] dsum_q;
  logic                        freq_ok_q;
  logic                        phase_ok_q;

  logic        [ SumWidth-1:0] sum_next;
  logic signed [DsumWidth-1:0] dsum_next;
  logic                        prev_close;
  logic                        freq_ok_next;
  logic                        phase_ok_next;
  logic                        last_beat;
  logic                        channels_up;

  // wrapped differences are read as signed, giving -N/2 to N/2 - 1
  assign sum_next = sum_q + SumWidth'(period_b_q);
  assign dsum_next = dsum_q + DsumWidth'($signed(diff_ref_b_q));
  assign prev_close = phase_prev_ok_q && ($signed(
      diff_prev_b_q
  ) <= $signed(
      tol_pos_q
  )) && ($signed(
      diff_prev_b_q
  ) >= $signed(
      tol_neg_q
  ));
  assign freq_ok_next = freq_ok_q && period_ok_b_q && local_ok_b_q;
  assign phase_ok_next = phase_ok_q && prev_close && local_ok_b_q;
  assign last_beat = count_q == ((8'd1 << avg_log2_q) - 8'd1);
  assign channels_up = channel_port_alive && local_port_alive && cfg_port_valid;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      run_q      <= 1'b0;
      avg_log2_q <= '0;
      count_q    <= '0;
      sum_q      <= '0;
      dsum_q     <= '0;
      freq_ok_q  <= 1'b0;
      phase_ok_q <= 1'b0;
    end else if (!channels_up) begin
      run_q <= 1'b0;
    end else if (valid_b_q) begin
      if (!run_q || last_beat) begin
        run_q      <= 1'b1;
        avg_log2_q <= cfg_port_avg_log2;
        count_q    <= '0;
        sum_q      <= '0;
        dsum_q     <= '0;
        freq_ok_q  <= local_ok_b_q;
        phase_ok_q <= local_ok_b_q;
      end else begin
        count_q    <= count_q + 1'b1;
        sum_q      <= sum_next;
        dsum_q     <= dsum_next;
        freq_ok_q  <= freq_ok_next;
        phase_ok_q <= phase_ok_next;
      end
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      phase_ref_q     <= '0;
      phase_prev_q    <= '0;
      phase_prev_ok_q <= 1'b0;
    end else if (!channels_up) begin
      phase_prev_ok_q <= 1'b0;
    end else if (valid_b_q) begin
      phase_prev_q    <= phase_b_q;
      phase_prev_ok_q <= local_ok_b_q;
      if (!run_q || last_beat) begin
        phase_ref_q <= phase_b_q;
      end
    end
  end

  // ===========================================================================
  // Stage D: closed window
  // ===========================================================================

  logic                            close_c;
  logic                            jump_c;
  logic                            close_d_q;
  wtt_beat_phase_t                 ref_d_q;
  logic            [          2:0] avg_log2_d_q;
  logic signed     [DsumWidth-1:0] dsum_d_q;
  logic            [ SumWidth-1:0] sum_rx_d_q;
  logic            [ SumWidth-1:0] sum_local_d_q;
  logic                            freq_ok_d_q;
  logic                            phase_ok_d_q;

  assign close_c = channels_up && valid_b_q && run_q && last_beat;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      close_d_q <= 1'b0;
    end else begin
      close_d_q <= close_c;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      ref_d_q       <= '0;
      avg_log2_d_q  <= '0;
      dsum_d_q      <= '0;
      sum_rx_d_q    <= '0;
      sum_local_d_q <= '0;
      freq_ok_d_q   <= 1'b0;
      phase_ok_d_q  <= 1'b0;
    end else if (close_c) begin
      ref_d_q       <= phase_ref_q;
      avg_log2_d_q  <= avg_log2_q;
      dsum_d_q      <= dsum_next;
      sum_rx_d_q    <= sum_next;
      sum_local_d_q <= local_port_sum;
      freq_ok_d_q   <= freq_ok_next && local_port_sum_ok && (local_port_sum_avg_log2 == avg_log2_q);
      phase_ok_d_q  <= phase_ok_next;
    end
  end

  // ===========================================================================
  // Stage E: average with 7 fraction bits
  // ===========================================================================

  logic                close_e_q;
  logic [AvgWidth-1:0] avg_e_q;
  logic [SumWidth-1:0] sum_rx_e_q;
  logic [SumWidth-1:0] sum_local_e_q;
  logic                freq_ok_e_q;
  logic                phase_ok_e_q;
  logic [AvgWidth-1:0] dsum_scaled;

  assign dsum_scaled = AvgWidth'(dsum_d_q <<< (3'(MaxAvgLog2) - avg_log2_d_q));

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      close_e_q <= 1'b0;
    end else begin
      close_e_q <= close_d_q;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      avg_e_q       <= '0;
      sum_rx_e_q    <= '0;
      sum_local_e_q <= '0;
      freq_ok_e_q   <= 1'b0;
      phase_ok_e_q  <= 1'b0;
    end else if (close_d_q) begin
      avg_e_q       <= {ref_d_q, MaxAvgLog2'(0)} + dsum_scaled;
      sum_rx_e_q    <= sum_rx_d_q;
      sum_local_e_q <= sum_local_d_q;
      freq_ok_e_q   <= freq_ok_d_q;
      phase_ok_e_q  <= freq_ok_d_q && phase_ok_d_q;
    end
  end

  // ===========================================================================
  // Stage F: rounding to 1/16384 and the outgoing message
  // ===========================================================================

  logic       [AvgWidth-1:0] avg_rounded;
  wtt_phase_t                phase_f;
  logic                      reported_phase_valid_q;

  // round half up, then wrap
  assign avg_rounded = avg_e_q + AvgWidth'(1 << (RoundShift - 1));
  assign phase_f     = PhaseWidth'(avg_rounded >> RoundShift);

  // A beat far from the previous one (clock restarted, bitslip moved the
  // rx clock) clears the phase at once instead of at the window end.
  assign jump_c      = channels_up && valid_b_q && run_q && !prev_close && reported_phase_valid_q;

  logic down_q;
  logic down_start;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      down_q <= 1'b1;
    end else begin
      down_q <= !channels_up;
    end
  end

  assign down_start = !channels_up && !down_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      port_result_valid       <= 1'b0;
      port_result_freq_update <= 1'b0;
      port_result_freq_valid  <= 1'b0;
      port_result_phase_valid <= 1'b0;
      port_result_phase       <= '0;
      port_result_sum_local   <= '0;
      port_result_sum_rx      <= '0;
      reported_phase_valid_q  <= 1'b0;
    end else if (down_start) begin
      port_result_valid       <= 1'b1;
      port_result_freq_update <= 1'b1;
      port_result_freq_valid  <= 1'b0;
      port_result_phase_valid <= 1'b0;
      reported_phase_valid_q  <= 1'b0;
    end else if (close_e_q) begin
      port_result_valid       <= 1'b1;
      port_result_freq_update <= 1'b1;
      port_result_freq_valid  <= freq_ok_e_q;
      port_result_phase_valid <= phase_ok_e_q;
      port_result_phase       <= phase_f;
      port_result_sum_local   <= sum_local_e_q;
      port_result_sum_rx      <= sum_rx_e_q;
      reported_phase_valid_q  <= phase_ok_e_q;
    end else if (jump_c) begin
      port_result_valid       <= 1'b1;
      port_result_freq_update <= 1'b0;
      port_result_phase_valid <= 1'b0;
      reported_phase_valid_q  <= 1'b0;
    end else if (port_result_ready) begin
      port_result_valid <= 1'b0;
    end
  end

endmodule
