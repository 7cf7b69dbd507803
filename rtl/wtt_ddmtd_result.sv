// =============================================================================
// wtt_ddmtd_result.sv : frequency division and result register on clk
// =============================================================================

module wtt_ddmtd_result
  import wtt_pkg::*;
#(
    parameter int unsigned Log2N    = 14,
    parameter int unsigned SumWidth = 27
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      dmtd_result_run,
    input  logic                      port_result_valid,
    input  logic                      port_result_freq_update,
    input  logic                      port_result_freq_valid,
    input  logic                      port_result_phase_valid,
    input  wtt_phase_t                port_result_phase,
    input  logic       [SumWidth-1:0] port_result_sum_local,
    input  logic       [SumWidth-1:0] port_result_sum_rx,
    output wtt_ddmtd_t                ddmtd_all_result,
    output logic                      ddmtd_servo_update
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned FreqScale = 40;  // result in 2^-40
  localparam int unsigned NumWidth = SumWidth + FreqScale;
  localparam int unsigned DenWidth = SumWidth + Log2N;
  localparam logic [FreqWidth-1:0] FreqMax = {1'b0, {(FreqWidth - 1) {1'b1}}};

  // ===========================================================================
  // Stage 1: difference and divisor
  // ===========================================================================

  // (N + 1) x P_rx is P_rx + (P_rx >> log2 N) above the low log2 N bits
  logic                       take_1_q;
  logic signed [  SumWidth:0] diff_1_q;
  logic        [SumWidth-1:0] den_high_1_q;
  logic        [   Log2N-1:0] den_low_1_q;
  logic                       phase_valid_pend_q;
  wtt_phase_t                 phase_pend_q;
  logic                       start_freq;
  logic                       abort;

  assign start_freq = port_result_valid && port_result_freq_update && port_result_freq_valid;
  assign abort      = !dmtd_result_run
                      || (port_result_valid && port_result_freq_update && !port_result_freq_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_1_q <= 1'b0;
    end else begin
      take_1_q <= start_freq && dmtd_result_run;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_1_q     <= '0;
      den_high_1_q <= '0;
      den_low_1_q  <= '0;
    end else if (start_freq) begin
      diff_1_q     <= $signed({1'b0, port_result_sum_local}) - $signed({1'b0, port_result_sum_rx});
      den_high_1_q <= port_result_sum_rx + (port_result_sum_rx >> Log2N);
      den_low_1_q  <= port_result_sum_rx[Log2N-1:0];
    end
  end

  // a later phase-only message clears the phase of a result still in work
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_pend_q <= 1'b0;
      phase_pend_q       <= '0;
    end else if (start_freq) begin
      phase_valid_pend_q <= port_result_phase_valid;
      phase_pend_q       <= port_result_phase;
    end else if (port_result_valid && !port_result_freq_update) begin
      phase_valid_pend_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Stage 2: magnitude
  // ===========================================================================

  logic                take_2_q;
  logic [SumWidth-1:0] mag_2_q;
  logic                neg_2_q;
  logic [DenWidth-1:0] den_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_2_q <= 1'b0;
    end else begin
      take_2_q <= take_1_q && !abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_2_q <= '0;
      neg_2_q <= 1'b0;
      den_2_q <= '0;
    end else if (take_1_q) begin
      mag_2_q <= diff_1_q[SumWidth] ? SumWidth'(-diff_1_q) : SumWidth'(diff_1_q);
      neg_2_q <= diff_1_q[SumWidth];
      den_2_q <= {den_high_1_q, den_low_1_q};
    end
  end

  // ===========================================================================
  // Serial divide
  // ===========================================================================

  logic                div_done;
  logic [NumWidth-1:0] div_quotient;
  // verilator lint_off UNUSEDSIGNAL
  // a new window never starts a divide before the previous one is done
  logic                div_busy;
  logic [DenWidth-1:0] div_remainder;
  // verilator lint_on UNUSEDSIGNAL
  logic                div_live_q;

  wtt_div_serial #(
      .NWidth(NumWidth),
      .DWidth(DenWidth)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (take_2_q),
      .dividend ({mag_2_q, FreqScale'(0)}),
      .divisor  (den_2_q),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // an abort lets the divider finish and drops its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_live_q <= 1'b0;
    end else if (abort) begin
      div_live_q <= 1'b0;
    end else if (take_2_q) begin
      div_live_q <= 1'b1;
    end else if (div_done) begin
      div_live_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Stage 3: saturate and sign
  // ===========================================================================

  logic                 take_3_q;
  logic [FreqWidth-1:0] mag_3_q;
  logic                 neg_3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_3_q <= 1'b0;
    end else begin
      take_3_q <= div_done && div_live_q && !abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_3_q <= '0;
      neg_3_q <= 1'b0;
    end else if (div_done) begin
      mag_3_q <= (div_quotient[NumWidth-1:FreqWidth-1] != '0) ? FreqMax : FreqWidth'(div_quotient);
      neg_3_q <= neg_2_q;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddmtd_all_result   <= '0;
      ddmtd_servo_update <= 1'b0;
    end else begin
      ddmtd_servo_update <= 1'b0;
      if (abort) begin
        ddmtd_all_result.freq_valid  <= 1'b0;
        ddmtd_all_result.phase_valid <= 1'b0;
      end else if (take_3_q) begin
        ddmtd_all_result.freq_valid  <= 1'b1;
        ddmtd_all_result.freq        <= neg_3_q ? -$signed(mag_3_q) : $signed(mag_3_q);
        ddmtd_all_result.phase_valid <= phase_valid_pend_q;
        ddmtd_all_result.phase       <= phase_pend_q;
        ddmtd_servo_update           <= 1'b1;
      end else if (port_result_valid && !port_result_freq_update) begin
        ddmtd_all_result.phase_valid <= 1'b0;
      end
    end
  end

endmodule
