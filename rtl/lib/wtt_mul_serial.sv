// =============================================================================
// wtt_mul_serial.sv : digit-serial unsigned multiplier
// =============================================================================

module wtt_mul_serial #(
    parameter int unsigned AWidth = 64,
    parameter int unsigned BWidth = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [       AWidth-1:0] a,
    input  logic [       BWidth-1:0] b,
    output logic                     busy,
    output logic                     done,
    output logic [AWidth+BWidth-1:0] product
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned DigitWidth = 16;
  localparam int unsigned PartWidth = 2 * DigitWidth;
  localparam int unsigned ADigits = (AWidth + DigitWidth - 1) / DigitWidth;
  localparam int unsigned BDigits = (BWidth + DigitWidth - 1) / DigitWidth;
  localparam int unsigned Columns = ADigits + BDigits - 1;
  localparam int unsigned ProdDigits = ADigits + BDigits;
  localparam int unsigned MinDigits = (ADigits < BDigits) ? ADigits : BDigits;
  localparam int unsigned HighWidth = $clog2(MinDigits + 1) + 1;
  localparam int unsigned IndexWidth = $clog2(ProdDigits + 1);

  localparam logic [IndexWidth-1:0] ALast = IndexWidth'(ADigits - 1);
  localparam logic [IndexWidth-1:0] BLast = IndexWidth'(BDigits - 1);
  localparam logic [IndexWidth-1:0] ColumnLast = IndexWidth'(Columns - 1);

  // ===========================================================================
  // Operands
  // ===========================================================================

  logic [ADigits*DigitWidth-1:0] op_a_q;
  logic [BDigits*DigitWidth-1:0] op_b_q;
  logic                          accept;

  assign accept = start && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_a_q <= '0;
      op_b_q <= '0;
    end else if (accept) begin
      op_a_q <= (ADigits * DigitWidth)'(a);
      op_b_q <= (BDigits * DigitWidth)'(b);
    end
  end

  // ===========================================================================
  // Column sequencer
  // ===========================================================================

  // Each column issues its digit products, then one flush slot in which the
  // accumulator settles its registered carry and shifts down a digit.
  logic                  seq_run_q;
  logic                  seq_flush_q;
  logic [IndexWidth-1:0] seq_column_q;
  logic [IndexWidth-1:0] seq_a_index_q;
  logic [IndexWidth-1:0] seq_b_index;
  logic [IndexWidth-1:0] seq_a_high;
  logic [IndexWidth-1:0] seq_next_column;
  logic [IndexWidth-1:0] seq_next_a_low;
  logic                  seq_column_end;
  logic                  seq_last_column;

  assign seq_b_index     = seq_column_q - seq_a_index_q;
  assign seq_a_high      = (seq_column_q > ALast) ? ALast : seq_column_q;
  assign seq_column_end  = seq_a_index_q == seq_a_high;
  assign seq_last_column = seq_column_q == ColumnLast;
  assign seq_next_column = seq_column_q + 1'b1;
  assign seq_next_a_low  = (seq_next_column > BLast) ? seq_next_column - BLast : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_run_q     <= 1'b0;
      seq_flush_q   <= 1'b0;
      seq_column_q  <= '0;
      seq_a_index_q <= '0;
    end else if (accept) begin
      seq_run_q     <= 1'b1;
      seq_flush_q   <= 1'b0;
      seq_column_q  <= '0;
      seq_a_index_q <= '0;
    end else if (seq_run_q) begin
      if (!seq_flush_q) begin
        seq_flush_q   <= seq_column_end;
        seq_a_index_q <= seq_column_end ? seq_a_index_q : seq_a_index_q + 1'b1;
      end else begin
        seq_run_q     <= !seq_last_column;
        seq_flush_q   <= 1'b0;
        seq_column_q  <= seq_next_column;
        seq_a_index_q <= seq_next_a_low;
      end
    end
  end

  // ===========================================================================
  // Digit product stage
  // ===========================================================================

  logic [DigitWidth-1:0] mul_a_digit;
  logic [DigitWidth-1:0] mul_b_digit;
  logic [ PartWidth-1:0] mul_part_q;
  logic                  mul_valid_q;
  logic                  mul_flush_q;
  logic                  mul_final_q;
  logic [IndexWidth-1:0] mul_column_q;

  assign mul_a_digit = op_a_q[seq_a_index_q*DigitWidth+:DigitWidth];
  assign mul_b_digit = op_b_q[seq_b_index*DigitWidth+:DigitWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q  <= 1'b0;
      mul_flush_q  <= 1'b0;
      mul_final_q  <= 1'b0;
      mul_column_q <= '0;
    end else begin
      mul_valid_q  <= seq_run_q && !seq_flush_q;
      mul_flush_q  <= seq_run_q && seq_flush_q;
      mul_final_q  <= seq_run_q && seq_flush_q && seq_last_column;
      mul_column_q <= seq_column_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_part_q <= '0;
    end else if (seq_run_q && !seq_flush_q) begin
      mul_part_q <= mul_a_digit * mul_b_digit;
    end
  end

  // ===========================================================================
  // Column accumulator
  // ===========================================================================

  logic [PartWidth-1:0] acc_low_q;
  logic [HighWidth-1:0] acc_high_q;
  logic                 acc_carry_q;
  logic [  PartWidth:0] acc_sum;
  logic [HighWidth-1:0] acc_high_total;
  logic [PartWidth-1:0] acc_shifted;

  assign acc_sum        = {1'b0, acc_low_q} + {1'b0, mul_part_q};
  assign acc_high_total = acc_high_q + HighWidth'(acc_carry_q);
  assign acc_shifted    = PartWidth'({acc_high_total, acc_low_q[PartWidth-1:DigitWidth]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_low_q   <= '0;
      acc_high_q  <= '0;
      acc_carry_q <= 1'b0;
    end else if (accept) begin
      acc_low_q   <= '0;
      acc_high_q  <= '0;
      acc_carry_q <= 1'b0;
    end else if (mul_valid_q) begin
      acc_low_q   <= acc_sum[PartWidth-1:0];
      acc_high_q  <= acc_high_total;
      acc_carry_q <= acc_sum[PartWidth];
    end else if (mul_flush_q) begin
      acc_low_q   <= acc_shifted;
      acc_high_q  <= '0;
      acc_carry_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Product digits
  // ===========================================================================

  logic [ProdDigits-1:0][DigitWidth-1:0] prod_digit_q;

  for (genvar k = 0; k < ProdDigits; k++) begin : g_digit
    logic digit_write;

    if (k == ProdDigits - 1) begin : g_top
      assign digit_write = mul_final_q;
    end else begin : g_column
      assign digit_write = mul_flush_q && (mul_column_q == IndexWidth'(k));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prod_digit_q[k] <= '0;
      end else if (digit_write) begin
        prod_digit_q[k] <= (k == ProdDigits - 1) ? acc_shifted[DigitWidth-1:0] :
            acc_low_q[DigitWidth-1:0];
      end
    end
  end

  // Digits above the product width are zero when the widths are not whole digits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdDigits*DigitWidth-1:0] prod_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod_flat = prod_digit_q;
  assign product   = prod_flat[AWidth+BWidth-1:0];

  // ===========================================================================
  // Status
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      busy <= accept || (busy && !mul_final_q);
      done <= mul_final_q;
    end
  end

endmodule
