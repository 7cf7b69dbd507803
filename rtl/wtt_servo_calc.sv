// =============================================================================
// wtt_servo_calc.sv : servo PI update with anti-windup and the phase-term bound
// =============================================================================

module wtt_servo_calc
  import wtt_pkg::*;
#(
    parameter int unsigned IntegWidth = 36
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       servo_calc_flush,
    input  logic                       servo_calc_start,
    input  logic                       servo_calc_error_neg,
    input  logic      [          31:0] servo_calc_error_mag,
    input  wtt_gain_t                  servo_calc_kp,
    input  wtt_gain_t                  servo_calc_ki,
    input  logic      [IntegWidth-1:0] servo_calc_integ,
    // phase step: the phase term is held at +-bound x 2^16 when it is larger
    input  logic                       servo_calc_bound_en,
    // aid step: the phase term is bound x 2^16 with the sign below
    input  logic                       servo_calc_aid,
    input  logic                       servo_calc_aid_neg,
    input  logic      [          15:0] servo_calc_bound,
    output logic                       calc_servo_busy,
    output logic                       calc_servo_done,
    output logic      [IntegWidth-1:0] calc_servo_integ,
    output logic      [IntegWidth-1:0] calc_servo_out,
    output logic                       calc_servo_at_bound,
    output logic                       calc_servo_bound_neg
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned MantWidth = 16;
  localparam int unsigned MagWidth = 32;
  localparam int unsigned ProdWidth = MantWidth + MagWidth;
  localparam int unsigned SumWidth = 40;
  localparam int unsigned HalfWidth = SumWidth / 2;

  localparam logic [SumWidth-1:0] TermLimit = SumWidth'(1) << IntegWidth;
  localparam logic [IntegWidth-1:0] IntegMax = '1;

  typedef enum logic [3:0] {
    CALC_IDLE        = 4'd0,
    CALC_MUL         = 4'd1,
    CALC_MUL_WAIT    = 4'd2,
    CALC_SCALE       = 4'd3,
    CALC_SUM_LOW     = 4'd4,
    CALC_SUM_HIGH    = 4'd5,
    CALC_TOTAL_LOW   = 4'd6,
    CALC_TOTAL_HIGH  = 4'd7,
    CALC_LIMIT_LOW   = 4'd8,
    CALC_LIMIT_HIGH  = 4'd9,
    CALC_LIMIT_CLAMP = 4'd10,
    CALC_DECIDE      = 4'd11,
    CALC_OUT_LOW     = 4'd12,
    CALC_OUT_HIGH    = 4'd13,
    CALC_FINAL       = 4'd14
  } calc_state_e;

  // ===========================================================================
  // Operands
  // ===========================================================================

  calc_state_e                  state_q;
  logic                         neg_q;  // sign of the error and of dI
  logic                         prop_neg_q;  // sign of P
  logic        [  MagWidth-1:0] mag_q;
  wtt_gain_t                    kp_q;
  wtt_gain_t                    ki_q;
  logic        [IntegWidth-1:0] integ_q;
  logic                         bound_en_q;
  logic                         aid_q;
  logic        [          15:0] bound_q;
  logic                         accept;

  assign accept = servo_calc_start && (state_q == CALC_IDLE) && !servo_calc_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neg_q      <= 1'b0;
      prop_neg_q <= 1'b0;
      mag_q      <= '0;
      kp_q       <= '0;
      ki_q       <= '0;
      integ_q    <= '0;
      bound_en_q <= 1'b0;
      aid_q      <= 1'b0;
      bound_q    <= '0;
    end else if (accept) begin
      neg_q      <= servo_calc_error_neg;
      prop_neg_q <= servo_calc_aid ? servo_calc_aid_neg : servo_calc_error_neg;
      mag_q      <= servo_calc_error_mag;
      kp_q       <= servo_calc_kp;
      ki_q       <= servo_calc_ki;
      integ_q    <= servo_calc_integ;
      bound_en_q <= servo_calc_bound_en && !servo_calc_aid;
      aid_q      <= servo_calc_aid;
      bound_q    <= servo_calc_bound;
    end
  end

  // ===========================================================================
  // Gain products
  // ===========================================================================

  logic                 mul_start;
  logic                 mul_ki_busy;
  logic                 mul_ki_done;
  logic [ProdWidth-1:0] mul_ki_product;
  logic                 mul_kp_busy;
  logic                 mul_kp_done;
  logic [ProdWidth-1:0] mul_kp_product;

  assign mul_start = (state_q == CALC_MUL) && !mul_ki_busy && !mul_kp_busy;

  wtt_mul_serial #(
      .AWidth(MantWidth),
      .BWidth(MagWidth)
  ) u_mul_ki (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (ki_q.mant),
      .b      (mag_q),
      .busy   (mul_ki_busy),
      .done   (mul_ki_done),
      .product(mul_ki_product)
  );

  wtt_mul_serial #(
      .AWidth(MantWidth),
      .BWidth(MagWidth)
  ) u_mul_kp (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .a      (kp_q.mant),
      .b      (mag_q),
      .busy   (mul_kp_busy),
      .done   (mul_kp_done),
      .product(mul_kp_product)
  );

  // shift and saturate to 2^36
  logic [ProdWidth-1:0] ki_shifted;
  logic [ProdWidth-1:0] kp_shifted;
  logic [ SumWidth-1:0] ki_term;
  logic [ SumWidth-1:0] kp_term;

  assign ki_shifted = mul_ki_product >> ki_q.shift;
  assign kp_shifted = mul_kp_product >> kp_q.shift;
  assign ki_term = (ki_shifted >= ProdWidth'(TermLimit)) ? TermLimit : SumWidth'(ki_shifted);
  assign kp_term = (kp_shifted >= ProdWidth'(TermLimit)) ? TermLimit : SumWidth'(kp_shifted);

  // ===========================================================================
  // Bound of the phase term, B = bound x 2^16
  // ===========================================================================

  // The terms are registered in CALC_SCALE. The bound compare runs in
  // CALC_SUM_LOW on the registered P0 and is registered; in CALC_SUM_HIGH a
  // held step replaces P by B and dI by 0, and I + dI by I, so the step costs
  // no extra cycle. The compare of the 37-bit P0 against B, whose low 16 bits
  // are zero, is one 16-bit compare.
  logic [SumWidth-1:0] delta_mag_q;
  logic [SumWidth-1:0] prop_mag_q;
  logic [SumWidth-1:0] bound_term;
  logic                prop_above_bound;
  logic                over_q;

  assign bound_term = {{(SumWidth - 32) {1'b0}}, bound_q, 16'd0};
  assign prop_above_bound = (prop_mag_q[SumWidth-1:32] != '0) || (prop_mag_q[31:16] > bound_q)
                          || ((prop_mag_q[31:16] == bound_q) && (prop_mag_q[15:0] != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q <= 1'b0;
    end else if (accept) begin
      over_q <= 1'b0;
    end else if (state_q == CALC_SUM_LOW) begin
      over_q <= bound_en_q && prop_above_bound;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_mag_q <= '0;
      prop_mag_q  <= '0;
    end else if (state_q == CALC_SCALE) begin
      delta_mag_q <= ki_term;
      prop_mag_q  <= aid_q ? bound_term : kp_term;
    end else if (state_q == CALC_SUM_HIGH && over_q) begin
      delta_mag_q <= '0;
      prop_mag_q  <= bound_term;
    end
  end

  // ===========================================================================
  // Split adder, one half per cycle
  // ===========================================================================

  logic [  SumWidth-1:0] sum_q;  // I + dI
  logic [  SumWidth-1:0] total_q;  // I + dI + P
  logic [  SumWidth-1:0] out_sum_q;  // I' + P
  logic [  SumWidth-1:0] limit_q;  // integrator value that puts the output on the rail
  logic [IntegWidth-1:0] integ_next_q;

  logic [  SumWidth-1:0] add_x;
  logic [  SumWidth-1:0] add_y;
  logic [  SumWidth-1:0] add_y_signed;
  logic [   HalfWidth:0] add_low_sum;
  logic [ HalfWidth-1:0] add_high_sum;
  logic                  add_carry_q;

  always_comb begin
    unique case (state_q)
      CALC_SUM_LOW, CALC_SUM_HIGH: begin
        add_x = SumWidth'(integ_q);
        add_y = delta_mag_q;
      end
      CALC_TOTAL_LOW, CALC_TOTAL_HIGH: begin
        add_x = sum_q;
        add_y = prop_mag_q;
      end
      CALC_LIMIT_LOW, CALC_LIMIT_HIGH: begin
        add_x = neg_q ? '0 : SumWidth'(IntegMax);
        add_y = prop_mag_q;
      end
      CALC_OUT_LOW, CALC_OUT_HIGH: begin
        add_x = SumWidth'(integ_next_q);
        add_y = prop_mag_q;
      end
      default: begin
        add_x = '0;
        add_y = '0;
      end
    endcase
  end

  // subtract as add of the complement with carry in; the upper rail limit is
  // MaxI - P and the lower one -P, both from the magnitude of P. dI has the
  // sign of the error and P its own sign (they differ only in an aid step).
  logic add_subtract;

  always_comb begin
    unique case (state_q)
      CALC_SUM_LOW, CALC_SUM_HIGH:     add_subtract = neg_q;
      CALC_LIMIT_LOW, CALC_LIMIT_HIGH: add_subtract = !prop_neg_q;
      default:                         add_subtract = prop_neg_q;
    endcase
  end
  assign add_y_signed = add_subtract ? ~add_y : add_y;
  assign add_low_sum  = {1'b0, add_x[HalfWidth-1:0]} + {1'b0, add_y_signed[HalfWidth-1:0]}
                      + (HalfWidth + 1)'(add_subtract);
  assign add_high_sum = add_x[SumWidth-1:HalfWidth] + add_y_signed[SumWidth-1:HalfWidth]
                      + HalfWidth'(add_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_carry_q <= 1'b0;
    end else begin
      add_carry_q <= add_low_sum[HalfWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (state_q == CALC_SUM_LOW) begin
      sum_q[HalfWidth-1:0] <= add_low_sum[HalfWidth-1:0];
    end else if (state_q == CALC_SUM_HIGH) begin
      // a held step keeps I: I + 0
      sum_q <= over_q ? SumWidth'(integ_q) : {add_high_sum, sum_q[HalfWidth-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (state_q == CALC_TOTAL_LOW) begin
      total_q[HalfWidth-1:0] <= add_low_sum[HalfWidth-1:0];
    end else if (state_q == CALC_TOTAL_HIGH) begin
      total_q[SumWidth-1:HalfWidth] <= add_high_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else if (state_q == CALC_LIMIT_LOW) begin
      limit_q[HalfWidth-1:0] <= add_low_sum[HalfWidth-1:0];
    end else if (state_q == CALC_LIMIT_HIGH) begin
      limit_q[SumWidth-1:HalfWidth] <= add_high_sum;
    end else if (state_q == CALC_LIMIT_CLAMP) begin
      limit_q <= SumWidth'(clamp_integ(limit_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sum_q <= '0;
    end else if (state_q == CALC_OUT_LOW) begin
      out_sum_q[HalfWidth-1:0] <= add_low_sum[HalfWidth-1:0];
    end else if (state_q == CALC_OUT_HIGH) begin
      out_sum_q[SumWidth-1:HalfWidth] <= add_high_sum;
    end
  end

  // ===========================================================================
  // Anti-windup decision and clamps
  // ===========================================================================

  function automatic logic [IntegWidth-1:0] clamp_integ(input logic [SumWidth-1:0] value);
    if (value[SumWidth-1]) begin
      return '0;
    end else if (value[SumWidth-2:IntegWidth] != '0) begin
      return IntegMax;
    end else begin
      return value[IntegWidth-1:0];
    end
  endfunction

  logic                  delta_nonzero;
  logic                  total_high;
  logic                  total_low;
  logic                  hold;
  logic [IntegWidth-1:0] limit;
  logic                  integ_below_limit;
  logic [IntegWidth-1:0] integ_held;

  assign delta_nonzero     = delta_mag_q != '0;
  assign total_high        = !total_q[SumWidth-1] && (total_q[SumWidth-2:IntegWidth] != '0);
  assign total_low         = total_q[SumWidth-1];
  assign hold              = delta_nonzero && ((!neg_q && total_high) || (neg_q && total_low));

  // integrate only up to the rail, never away from it
  assign limit             = limit_q[IntegWidth-1:0];
  assign integ_below_limit = integ_q < limit;
  assign integ_held        = (neg_q == integ_below_limit) ? integ_q : limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_next_q <= '0;
    end else if (state_q == CALC_DECIDE) begin
      integ_next_q <= hold ? integ_held : clamp_integ(sum_q);
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CALC_IDLE;
    end else if (servo_calc_flush) begin
      state_q <= CALC_IDLE;
    end else begin
      unique case (state_q)
        CALC_IDLE: begin
          if (accept) begin
            state_q <= CALC_MUL;
          end
        end
        CALC_MUL: begin
          if (mul_start) begin
            state_q <= CALC_MUL_WAIT;
          end
        end
        CALC_MUL_WAIT: begin
          if (mul_ki_done) begin
            state_q <= CALC_SCALE;
          end
        end
        CALC_SCALE:       state_q <= CALC_SUM_LOW;
        CALC_SUM_LOW:     state_q <= CALC_SUM_HIGH;
        CALC_SUM_HIGH:    state_q <= CALC_TOTAL_LOW;
        CALC_TOTAL_LOW:   state_q <= CALC_TOTAL_HIGH;
        CALC_TOTAL_HIGH:  state_q <= CALC_LIMIT_LOW;
        CALC_LIMIT_LOW:   state_q <= CALC_LIMIT_HIGH;
        CALC_LIMIT_HIGH:  state_q <= CALC_LIMIT_CLAMP;
        CALC_LIMIT_CLAMP: state_q <= CALC_DECIDE;
        CALC_DECIDE:      state_q <= CALC_OUT_LOW;
        CALC_OUT_LOW:     state_q <= CALC_OUT_HIGH;
        CALC_OUT_HIGH:    state_q <= CALC_FINAL;
        CALC_FINAL:       state_q <= CALC_IDLE;
        default:          state_q <= CALC_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_servo_done      <= 1'b0;
      calc_servo_out       <= '0;
      calc_servo_integ     <= '0;
      calc_servo_at_bound  <= 1'b0;
      calc_servo_bound_neg <= 1'b0;
    end else begin
      calc_servo_done <= 1'b0;
      if (state_q == CALC_FINAL && !servo_calc_flush) begin
        calc_servo_done      <= 1'b1;
        calc_servo_out       <= clamp_integ(out_sum_q);
        calc_servo_integ     <= integ_next_q;
        calc_servo_at_bound  <= over_q;
        calc_servo_bound_neg <= prop_neg_q;
      end
    end
  end

  assign calc_servo_busy = state_q != CALC_IDLE;

  // both products finish together
  logic unused_mul_kp_done;
  assign unused_mul_kp_done = mul_kp_done;

endmodule
