// =============================================================================
// wtt_div_serial.sv : bit-serial restoring unsigned divider
// =============================================================================

module wtt_div_serial #(
    parameter int unsigned NWidth = 97,
    parameter int unsigned DWidth = 34
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [NWidth-1:0] dividend,
    input  logic [DWidth-1:0] divisor,
    output logic              busy,
    output logic              done,
    output logic [NWidth-1:0] quotient,
    output logic [DWidth-1:0] remainder
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SegWidth = 32;
  localparam int unsigned RemWidth = DWidth + 1;
  localparam int unsigned Segments = (RemWidth + SegWidth - 1) / SegWidth;
  localparam int unsigned PadWidth = Segments * SegWidth;
  localparam int unsigned SegIndexWidth = (Segments > 1) ? $clog2(Segments) : 1;
  localparam int unsigned BitIndexWidth = $clog2(NWidth + 1);

  localparam logic [SegIndexWidth-1:0] SegLast = SegIndexWidth'(Segments - 1);
  localparam logic [BitIndexWidth-1:0] BitLast = BitIndexWidth'(NWidth - 1);

  // ===========================================================================
  // Control
  // ===========================================================================

  logic                     accept;
  logic                     run_q;
  logic [SegIndexWidth-1:0] seg_q;
  logic [BitIndexWidth-1:0] bit_q;
  logic                     bit_end;
  logic                     last_bit;

  assign accept   = start && !run_q;
  assign bit_end  = run_q && (seg_q == SegLast);
  assign last_bit = bit_q == BitLast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      seg_q <= '0;
      bit_q <= '0;
    end else if (accept) begin
      run_q <= 1'b1;
      seg_q <= '0;
      bit_q <= '0;
    end else if (run_q) begin
      run_q <= !(bit_end && last_bit);
      seg_q <= bit_end ? '0 : seg_q + 1'b1;
      bit_q <= bit_end ? bit_q + 1'b1 : bit_q;
    end
  end

  // ===========================================================================
  // Trial subtract, one segment per cycle
  // ===========================================================================

  logic [PadWidth-1:0] divisor_q;
  logic [PadWidth-1:0] trial_q;
  logic [PadWidth-1:0] diff_q;
  logic                borrow_q;
  logic [SegWidth-1:0] seg_trial;
  logic [SegWidth-1:0] seg_divisor;
  logic [  SegWidth:0] seg_diff;
  logic                final_borrow;
  logic [PadWidth-1:0] diff_full;
  logic [  DWidth-1:0] rem_next;
  logic [  NWidth-1:0] work_q;

  assign seg_trial    = trial_q[seg_q*SegWidth+:SegWidth];
  assign seg_divisor  = divisor_q[seg_q*SegWidth+:SegWidth];
  assign seg_diff     = {1'b0, seg_trial} - {1'b0, seg_divisor} - {{SegWidth{1'b0}}, borrow_q};
  assign final_borrow = seg_diff[SegWidth];

  always_comb begin
    diff_full = diff_q;
    diff_full[seg_q*SegWidth+:SegWidth] = seg_diff[SegWidth-1:0];
  end

  // the partial remainder stays below the divisor, so its top bit is dropped
  assign rem_next = final_borrow ? trial_q[DWidth-1:0] : diff_full[DWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divisor_q <= '0;
    end else if (accept) begin
      divisor_q <= PadWidth'(divisor);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q   <= '0;
      borrow_q <= 1'b0;
    end else if (accept) begin
      diff_q   <= '0;
      borrow_q <= 1'b0;
    end else if (run_q) begin
      diff_q   <= diff_full;
      borrow_q <= bit_end ? 1'b0 : final_borrow;
    end
  end

  // Dividend bits leave at the top of work_q as quotient bits enter below
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trial_q <= '0;
      work_q  <= '0;
    end else if (accept) begin
      trial_q <= PadWidth'(dividend[NWidth-1]);
      work_q  <= dividend << 1;
    end else if (bit_end) begin
      trial_q <= PadWidth'({rem_next, work_q[NWidth-1]});
      work_q  <= {work_q[NWidth-2:0], !final_borrow};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder <= '0;
    end else if (bit_end && last_bit) begin
      remainder <= rem_next;
    end
  end

  assign quotient = work_q;

  // ===========================================================================
  // Status
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= bit_end && last_bit;
    end
  end

  assign busy = run_q;

endmodule
