// =============================================================================
// wtt_xchg_arith.sv : exchange delay and offset arithmetic
// =============================================================================

module wtt_xchg_arith
  import wtt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            engine_arith_start,
    input  wtt_time_t                       engine_arith_t1,
    input  wtt_time_t                       engine_arith_t2,
    input  wtt_time_t                       engine_arith_t3,
    input  wtt_time_t                       engine_arith_t4,
    input  wtt_calib_t                      engine_arith_calib,
    output logic                            arith_engine_busy,
    output logic                            arith_engine_done,
    output logic                            arith_engine_rtt_bad_range,
    output wtt_interval_t                   arith_engine_rtt,
    output wtt_interval_t                   arith_engine_delay,
    output wtt_interval_t                   arith_engine_offset,
    output logic                            arith_engine_offset_wide,
    output logic signed   [     SecWidth:0] arith_engine_offset_sec,
    output logic          [SubsecWidth-1:0] arith_engine_offset_subsec
);

  // ===========================================================================
  // Sizes and constants
  // ===========================================================================

  localparam int unsigned WordWidth = 32;
  localparam int unsigned WideWords = 4;
  localparam int unsigned WideWidth = WordWidth * WideWords;
  localparam int unsigned NumWork = 5;
  localparam int unsigned MulWidth = 64;
  localparam int unsigned DivNWidth = 97;
  localparam int unsigned DivDWidth = 46;
  localparam int unsigned RatioNumWidth = 33;  // 2^32 + alpha
  localparam int unsigned RatioDenWidth = 34;  // 2^33 + alpha

  localparam logic [DivDWidth-1:0] SecondLsb = DivDWidth'(LsbPerSec);
  localparam logic [WideWidth-1:0] SecondWide = WideWidth'(LsbPerSec);
  localparam logic [WideWidth-1:0] SecondHigh = SecondWide << MulWidth;

  localparam wtt_interval_t IntervalMax = {1'b0, {(IntervalWidth - 1) {1'b1}}};
  localparam wtt_interval_t IntervalMin = {1'b1, {(IntervalWidth - 1) {1'b0}}};

  typedef logic [WideWidth-1:0] wide_t;

  typedef enum logic [4:0] {
    SRC_ZERO,
    SRC_WORK0,
    SRC_WORK1,
    SRC_WORK2,
    SRC_WORK3,
    SRC_WORK4,
    SRC_WORK2_DOUBLE,
    SRC_WORK2_HIGH,
    SRC_SEC1,
    SRC_SEC2,
    SRC_SEC3,
    SRC_SEC4,
    SRC_SUB1,
    SRC_SUB2,
    SRC_SUB3,
    SRC_SUB4,
    SRC_TX_FIXED,
    SRC_RX_FIXED,
    SRC_SECOND,
    SRC_SECOND_HIGH,
    SRC_RATIO_DEN
  } source_e;

  typedef enum logic [5:0] {
    STEP_IDLE,
    STEP_D41_SEC,
    STEP_D41_MUL,
    STEP_D41_SIGN,
    STEP_D41_ADD,
    STEP_D41_SUB,
    STEP_D32_SEC,
    STEP_D32_MUL,
    STEP_D32_SIGN,
    STEP_D32_ADD,
    STEP_D32_SUB,
    STEP_RTT_DIFF,
    STEP_RTT_TX,
    STEP_RTT_RX,
    STEP_RATIO_DIV,
    STEP_RATIO_HALF,
    STEP_RATIO_ROUND,
    STEP_DELAY_MUL,
    STEP_DELAY_ROUND,
    STEP_DELAY_SIGN,
    STEP_D21_SEC,
    STEP_D21_MUL,
    STEP_D21_SIGN,
    STEP_D21_ADD,
    STEP_D21_SUB,
    STEP_OFFSET_RX,
    STEP_OFFSET_DELAY,
    STEP_NORM_ABS,
    STEP_NORM_DIV,
    STEP_NORM_SEC,
    STEP_NORM_SUBSEC
  } step_e;

  typedef enum logic [1:0] {
    KIND_ALU,
    KIND_MUL,
    KIND_DIV
  } step_kind_e;

  // ===========================================================================
  // Input latch
  // ===========================================================================

  logic       accept;
  wtt_time_t  in_t1_q;
  wtt_time_t  in_t2_q;
  wtt_time_t  in_t3_q;
  wtt_time_t  in_t4_q;
  wtt_calib_t in_calib_q;
  step_e      step_q;

  assign accept = engine_arith_start && (step_q == STEP_IDLE);

  // 2^32 + alpha and 2^33 + alpha need no adder
  logic [RatioNumWidth-1:0] ratio_num;
  logic [RatioDenWidth-1:0] ratio_den;

  assign ratio_num = {!in_calib_q.alpha[31], in_calib_q.alpha};
  assign ratio_den = {in_calib_q.alpha[31] ? 2'b01 : 2'b10, in_calib_q.alpha};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_t1_q    <= '0;
      in_t2_q    <= '0;
      in_t3_q    <= '0;
      in_t4_q    <= '0;
      in_calib_q <= '0;
    end else if (accept) begin
      in_t1_q    <= engine_arith_t1;
      in_t2_q    <= engine_arith_t2;
      in_t3_q    <= engine_arith_t3;
      in_t4_q    <= engine_arith_t4;
      in_calib_q <= engine_arith_calib;
    end
  end

  // ===========================================================================
  // Step sequence
  // ===========================================================================

  logic                                                             setup_q;
  logic       [$clog2(WideWords)-1:0]                               word_q;
  logic                                                             word_last;
  logic                                                             carry_q;
  logic                                                             cond_q;
  logic                                                             mul_negative_q;
  logic                                                             range_bad_q;
  logic                                                             done_q;
  logic       [          NumWork-1:0][WideWords-1:0][WordWidth-1:0] work_q;

  step_e                                                            step_next;
  step_kind_e                                                       step_kind;
  logic                                                             step_end;
  logic                                                             mul_done;
  logic                                                             div_done;

  assign word_last = word_q == $clog2(WideWords)'(WideWords - 1);

  always_comb begin
    unique case (step_q)
      STEP_D41_MUL, STEP_D32_MUL, STEP_DELAY_MUL, STEP_D21_MUL: step_kind = KIND_MUL;
      STEP_RATIO_DIV, STEP_NORM_DIV:                            step_kind = KIND_DIV;
      default:                                                  step_kind = KIND_ALU;
    endcase
  end

  always_comb begin
    unique case (step_q)
      STEP_IDLE:         step_next = STEP_D41_SEC;
      STEP_D41_SEC:      step_next = STEP_D41_MUL;
      STEP_D41_MUL:      step_next = STEP_D41_SIGN;
      STEP_D41_SIGN:     step_next = STEP_D41_ADD;
      STEP_D41_ADD:      step_next = STEP_D41_SUB;
      STEP_D41_SUB:      step_next = STEP_D32_SEC;
      STEP_D32_SEC:      step_next = STEP_D32_MUL;
      STEP_D32_MUL:      step_next = STEP_D32_SIGN;
      STEP_D32_SIGN:     step_next = STEP_D32_ADD;
      STEP_D32_ADD:      step_next = STEP_D32_SUB;
      STEP_D32_SUB:      step_next = STEP_RTT_DIFF;
      STEP_RTT_DIFF:     step_next = STEP_RTT_TX;
      STEP_RTT_TX:       step_next = STEP_RTT_RX;
      STEP_RTT_RX:       step_next = STEP_RATIO_DIV;
      STEP_RATIO_DIV:    step_next = STEP_RATIO_HALF;
      STEP_RATIO_HALF:   step_next = STEP_RATIO_ROUND;
      STEP_RATIO_ROUND:  step_next = STEP_DELAY_MUL;
      STEP_DELAY_MUL:    step_next = STEP_DELAY_ROUND;
      STEP_DELAY_ROUND:  step_next = STEP_DELAY_SIGN;
      STEP_DELAY_SIGN:   step_next = STEP_D21_SEC;
      STEP_D21_SEC:      step_next = STEP_D21_MUL;
      STEP_D21_MUL:      step_next = STEP_D21_SIGN;
      STEP_D21_SIGN:     step_next = STEP_D21_ADD;
      STEP_D21_ADD:      step_next = STEP_D21_SUB;
      STEP_D21_SUB:      step_next = STEP_OFFSET_RX;
      STEP_OFFSET_RX:    step_next = STEP_OFFSET_DELAY;
      STEP_OFFSET_DELAY: step_next = STEP_NORM_ABS;
      STEP_NORM_ABS:     step_next = STEP_NORM_DIV;
      STEP_NORM_DIV:     step_next = STEP_NORM_SEC;
      STEP_NORM_SEC:     step_next = STEP_NORM_SUBSEC;
      default:           step_next = STEP_IDLE;
    endcase
  end

  always_comb begin
    unique case (step_kind)
      KIND_MUL: step_end = !setup_q && mul_done;
      KIND_DIV: step_end = !setup_q && div_done;
      default:  step_end = !setup_q && word_last;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= STEP_IDLE;
      setup_q <= 1'b0;
      word_q  <= '0;
    end else if (accept) begin
      step_q  <= STEP_D41_SEC;
      setup_q <= 1'b1;
      word_q  <= '0;
    end else if (step_q != STEP_IDLE) begin
      if (setup_q) begin
        setup_q <= 1'b0;
        word_q  <= '0;
      end else if (step_end) begin
        step_q  <= step_next;
        setup_q <= 1'b1;
      end else if (step_kind == KIND_ALU) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (step_q == STEP_NORM_SUBSEC) && step_end;
    end
  end

  // ===========================================================================
  // Step conditions, captured in the setup cycle
  // ===========================================================================

  wide_t work0;
  wide_t work1;
  wide_t work2;
  wide_t work3;
  wide_t work4;
  logic  cond_setup;
  logic  mul_negative_setup;
  logic  remainder_nonzero;
  logic  remainder_nonzero_q;

  assign work0 = work_q[0];
  assign work1 = work_q[1];
  assign work2 = work_q[2];
  assign work3 = work_q[3];
  assign work4 = work_q[4];

  assign remainder_nonzero = |work2[DivDWidth-1:0];

  always_comb begin
    unique case (step_q)
      STEP_RATIO_ROUND: cond_setup = !work3[WideWidth-1];
      STEP_DELAY_ROUND: cond_setup = work2[MulWidth-1];
      STEP_NORM_ABS:    cond_setup = work4[WideWidth-1];
      STEP_NORM_SEC:    cond_setup = work4[WideWidth-1];
      STEP_NORM_SUBSEC: cond_setup = work4[WideWidth-1] && remainder_nonzero;
      default:          cond_setup = 1'b0;
    endcase
  end

  always_comb begin
    unique case (step_q)
      STEP_D41_MUL:   mul_negative_setup = work0[WideWidth-1];
      STEP_D32_MUL:   mul_negative_setup = work1[WideWidth-1];
      STEP_DELAY_MUL: mul_negative_setup = work0[MulWidth-1];
      STEP_D21_MUL:   mul_negative_setup = work4[WideWidth-1];
      default:        mul_negative_setup = mul_negative_q;
    endcase
  end

  // A difference is usable when it fits int64: bits 127 to 63 all equal.
  function automatic logic fits_interval(input logic [WideWidth-IntervalWidth:0] upper);
    return (&upper) || !(|upper);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_q              <= 1'b0;
      mul_negative_q      <= 1'b0;
      range_bad_q         <= 1'b0;
      remainder_nonzero_q <= 1'b0;
    end else if (accept) begin
      cond_q              <= 1'b0;
      mul_negative_q      <= 1'b0;
      range_bad_q         <= 1'b0;
      remainder_nonzero_q <= 1'b0;
    end else if (setup_q) begin
      cond_q              <= cond_setup;
      mul_negative_q      <= mul_negative_setup;
      remainder_nonzero_q <= remainder_nonzero;
      if (step_q == STEP_RTT_DIFF) begin
        range_bad_q <= range_bad_q || !fits_interval(work0[WideWidth-1:IntervalWidth-1]) ||
            !fits_interval(work1[WideWidth-1:IntervalWidth-1]);
      end else if (step_q == STEP_RATIO_DIV) begin
        range_bad_q <= range_bad_q || !fits_interval(work0[WideWidth-1:IntervalWidth-1]);
      end
    end
  end

  // ===========================================================================
  // Operand select
  // ===========================================================================

  typedef logic [$clog2(NumWork)-1:0] work_index_t;

  localparam work_index_t Work0 = 3'd0;
  localparam work_index_t Work1 = 3'd1;
  localparam work_index_t Work2 = 3'd2;
  localparam work_index_t Work3 = 3'd3;
  localparam work_index_t Work4 = 3'd4;

  // dst = a + (b ^ invert) + carry
  typedef struct packed {
    source_e     src_a;
    source_e     src_b;
    logic        invert;
    logic        carry;
    work_index_t dst;
  } alu_op_t;

  function automatic alu_op_t op_add(input source_e a, input source_e b, input work_index_t dst);
    return '{src_a: a, src_b: b, invert: 1'b0, carry: 1'b0, dst: dst};
  endfunction

  function automatic alu_op_t op_sub(input source_e a, input source_e b, input work_index_t dst);
    return '{src_a: a, src_b: b, invert: 1'b1, carry: 1'b1, dst: dst};
  endfunction

  alu_op_t     alu_op;
  source_e     src_a;
  source_e     src_b;
  logic        b_invert;
  logic        carry_first;
  work_index_t dst;
  source_e     second_high_if_negative;
  logic        negate;

  assign second_high_if_negative = mul_negative_q ? SRC_SECOND_HIGH : SRC_ZERO;
  assign negate                  = cond_q;

  // ALU step table
  always_comb begin
    unique case (step_q)
      STEP_D41_SEC:      alu_op = op_sub(SRC_SEC4, SRC_SEC1, Work0);
      STEP_D41_SIGN:     alu_op = op_sub(SRC_WORK0, second_high_if_negative, Work0);
      STEP_D41_ADD:      alu_op = op_add(SRC_WORK0, SRC_SUB4, Work0);
      STEP_D41_SUB:      alu_op = op_sub(SRC_WORK0, SRC_SUB1, Work0);
      STEP_D32_SEC:      alu_op = op_sub(SRC_SEC3, SRC_SEC2, Work1);
      STEP_D32_SIGN:     alu_op = op_sub(SRC_WORK1, second_high_if_negative, Work1);
      STEP_D32_ADD:      alu_op = op_add(SRC_WORK1, SRC_SUB3, Work1);
      STEP_D32_SUB:      alu_op = op_sub(SRC_WORK1, SRC_SUB2, Work1);
      STEP_RTT_DIFF:     alu_op = op_sub(SRC_WORK0, SRC_WORK1, Work0);
      STEP_RTT_TX:       alu_op = op_sub(SRC_WORK0, SRC_TX_FIXED, Work0);
      STEP_RTT_RX:       alu_op = op_sub(SRC_WORK0, SRC_RX_FIXED, Work0);
      // twice the remainder against the divisor, written aside to avoid
      // reading a shifted word already overwritten
      STEP_RATIO_HALF:   alu_op = op_sub(SRC_WORK2_DOUBLE, SRC_RATIO_DEN, Work3);
      STEP_RATIO_ROUND: begin
        alu_op       = op_add(SRC_WORK1, SRC_ZERO, Work1);
        alu_op.carry = cond_q;
      end
      STEP_DELAY_ROUND: begin
        alu_op       = op_add(SRC_WORK2_HIGH, SRC_ZERO, Work3);
        alu_op.carry = cond_q;
      end
      STEP_DELAY_SIGN:   alu_op = op_sub(SRC_WORK3, mul_negative_q ? SRC_WORK1 : SRC_ZERO, Work3);
      STEP_D21_SEC:      alu_op = op_sub(SRC_SEC2, SRC_SEC1, Work4);
      STEP_D21_SIGN:     alu_op = op_sub(SRC_WORK4, second_high_if_negative, Work4);
      STEP_D21_ADD:      alu_op = op_add(SRC_WORK4, SRC_SUB2, Work4);
      STEP_D21_SUB:      alu_op = op_sub(SRC_WORK4, SRC_SUB1, Work4);
      STEP_OFFSET_RX:    alu_op = op_sub(SRC_WORK4, SRC_RX_FIXED, Work4);
      STEP_OFFSET_DELAY: alu_op = op_sub(SRC_WORK4, SRC_WORK3, Work4);
      // magnitude of the offset
      STEP_NORM_ABS: begin
        alu_op = negate ? op_sub(SRC_ZERO, SRC_WORK4, Work2) : op_add(SRC_ZERO, SRC_WORK4, Work2);
      end
      // seconds: q, or -q - 1 when a remainder is left, or -q
      STEP_NORM_SEC: begin
        alu_op = negate ? op_sub(SRC_ZERO, SRC_WORK1, Work1) : op_add(SRC_WORK1, SRC_ZERO, Work1);
        alu_op.carry = negate && !remainder_nonzero_q;
      end
      // subsecond: remainder, or one second less the remainder
      STEP_NORM_SUBSEC: begin
        alu_op = negate ? op_sub(SRC_SECOND, SRC_WORK2, Work2) : op_add(SRC_WORK2, SRC_ZERO, Work2);
      end
      default:           alu_op = op_add(SRC_ZERO, SRC_ZERO, Work0);
    endcase
  end

  assign src_a       = alu_op.src_a;
  assign src_b       = alu_op.src_b;
  assign b_invert    = alu_op.invert;
  assign carry_first = alu_op.carry;
  assign dst         = alu_op.dst;

  function automatic wide_t source_value(
      input source_e sel, input wide_t w0, input wide_t w1, input wide_t w2, input wide_t w3,
      input wide_t w4, input wtt_time_t t1, input wtt_time_t t2, input wtt_time_t t3,
      input wtt_time_t t4, input logic [31:0] tx_fixed, input logic [31:0] rx_fixed,
      input logic [RatioDenWidth-1:0] den);
    wide_t value;
    unique case (sel)
      SRC_WORK0:        value = w0;
      SRC_WORK1:        value = w1;
      SRC_WORK2:        value = w2;
      SRC_WORK3:        value = w3;
      SRC_WORK4:        value = w4;
      SRC_WORK2_DOUBLE: value = w2 << 1;
      SRC_WORK2_HIGH:   value = w2 >> MulWidth;
      SRC_SEC1:         value = WideWidth'(t1.sec);
      SRC_SEC2:         value = WideWidth'(t2.sec);
      SRC_SEC3:         value = WideWidth'(t3.sec);
      SRC_SEC4:         value = WideWidth'(t4.sec);
      SRC_SUB1:         value = WideWidth'({t1.ns, t1.frac});
      SRC_SUB2:         value = WideWidth'({t2.ns, t2.frac});
      SRC_SUB3:         value = WideWidth'({t3.ns, t3.frac});
      SRC_SUB4:         value = WideWidth'({t4.ns, t4.frac});
      SRC_TX_FIXED:     value = WideWidth'(tx_fixed);
      SRC_RX_FIXED:     value = WideWidth'(rx_fixed);
      SRC_SECOND:       value = SecondWide;
      SRC_SECOND_HIGH:  value = SecondHigh;
      SRC_RATIO_DEN:    value = WideWidth'(den);
      default:          value = '0;
    endcase
    return value;
  endfunction

  wide_t                 wide_a;
  wide_t                 wide_b;
  logic  [WordWidth-1:0] word_a;
  logic  [WordWidth-1:0] word_b;
  logic                  word_carry_in;
  logic  [  WordWidth:0] word_sum;

  assign wide_a = source_value(
      src_a,
      work0,
      work1,
      work2,
      work3,
      work4,
      in_t1_q,
      in_t2_q,
      in_t3_q,
      in_t4_q,
      in_calib_q.tx_fixed,
      in_calib_q.rx_fixed,
      ratio_den
  );
  assign wide_b = source_value(
      src_b,
      work0,
      work1,
      work2,
      work3,
      work4,
      in_t1_q,
      in_t2_q,
      in_t3_q,
      in_t4_q,
      in_calib_q.tx_fixed,
      in_calib_q.rx_fixed,
      ratio_den
  );

  assign word_a = wide_a[word_q*WordWidth+:WordWidth];
  assign word_b = wide_b[word_q*WordWidth+:WordWidth] ^ {WordWidth{b_invert}};
  assign word_carry_in = (word_q == '0) ? carry_first : carry_q;

  // ===========================================================================
  // 32-bit ALU
  // ===========================================================================

  assign word_sum = {1'b0, word_a} + {1'b0, word_b} + {{WordWidth{1'b0}}, word_carry_in};

  logic alu_active;

  assign alu_active = (step_kind == KIND_ALU) && (step_q != STEP_IDLE) && !setup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
    end else if (alu_active) begin
      carry_q <= word_sum[WordWidth];
    end
  end

  // ===========================================================================
  // Serial multiplier and divider
  // ===========================================================================

  logic                  mul_start;
  logic [  MulWidth-1:0] mul_a;
  logic [  MulWidth-1:0] mul_b;
  logic                  mul_busy;
  logic [2*MulWidth-1:0] mul_product;
  logic                  div_start;
  logic [ DivNWidth-1:0] div_dividend;
  logic [ DivDWidth-1:0] div_divisor;
  logic                  div_busy;
  logic [ DivNWidth-1:0] div_quotient;
  logic [ DivDWidth-1:0] div_remainder;

  assign mul_start = setup_q && (step_kind == KIND_MUL) && !mul_busy;
  assign div_start = setup_q && (step_kind == KIND_DIV) && !div_busy;

  always_comb begin
    unique case (step_q)
      STEP_D32_MUL: mul_a = work1[MulWidth-1:0];
      STEP_D21_MUL: mul_a = work4[MulWidth-1:0];
      default:      mul_a = work0[MulWidth-1:0];
    endcase
  end

  assign mul_b = (step_q == STEP_DELAY_MUL) ? work1[MulWidth-1:0] : MulWidth'(LsbPerSec);


  assign div_dividend = (step_q == STEP_RATIO_DIV) ? {ratio_num, {MulWidth{1'b0}}} :
                                                     work2[DivNWidth-1:0];
  assign div_divisor = (step_q == STEP_RATIO_DIV) ? DivDWidth'(ratio_den) : SecondLsb;

  wtt_mul_serial #(
      .AWidth(MulWidth),
      .BWidth(MulWidth)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (mul_a),
      .b      (mul_b),
      .busy   (mul_busy),
      .done   (mul_done),
      .product(mul_product)
  );

  wtt_div_serial #(
      .NWidth(DivNWidth),
      .DWidth(DivDWidth)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .busy     (div_busy),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // ===========================================================================
  // Working registers
  // ===========================================================================

  logic mul_write;
  logic div_write;

  assign mul_write = (step_kind == KIND_MUL) && step_end;
  assign div_write = (step_kind == KIND_DIV) && step_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= '0;
    end else if (alu_active) begin
      work_q[dst][word_q] <= word_sum[WordWidth-1:0];
    end else if (mul_write) begin
      work_q[dst_mul(step_q)] <= mul_product;
    end else if (div_write) begin
      work_q[Work1] <= WideWidth'(div_quotient);
      work_q[Work2] <= WideWidth'(div_remainder);
    end
  end

  function automatic work_index_t dst_mul(input step_e step);
    unique case (step)
      STEP_D32_MUL:   return Work1;
      STEP_DELAY_MUL: return Work2;
      STEP_D21_MUL:   return Work4;
      default:        return Work0;
    endcase
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================

  logic offset_fits;

  assign offset_fits = fits_interval(work4[WideWidth-1:IntervalWidth-1]);

  assign arith_engine_busy = step_q != STEP_IDLE;
  assign arith_engine_done = done_q;
  assign arith_engine_rtt_bad_range = range_bad_q;
  assign arith_engine_rtt = work0[IntervalWidth-1:0];
  assign arith_engine_delay = work3[IntervalWidth-1:0];
  assign arith_engine_offset_wide = !offset_fits;
  assign arith_engine_offset = offset_fits ? work4[IntervalWidth-1:0] :
                               (work4[WideWidth-1] ? IntervalMin : IntervalMax);
  assign arith_engine_offset_sec = work1[SecWidth:0];
  assign arith_engine_offset_subsec = work2[SubsecWidth-1:0];

endmodule
