// =============================================================================
// wtt_servo_miss.sv : learned sync interval and missed-exchange timer
// =============================================================================

module wtt_servo_miss (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        xchg_servo_rec_valid,
    input  logic [15:0] xchg_servo_rec_seq,
    input  logic        servo_miss_run,
    output logic        miss_servo_tick
);

  localparam int unsigned TimerWidth = 26;
  localparam int unsigned Log2Width = 5;

  localparam logic [Log2Width-1:0] IntervalLog2Reset = 5'd17;
  localparam logic [Log2Width-1:0] IntervalLog2Min = 5'd14;
  localparam logic [Log2Width-1:0] IntervalLog2Max = 5'd24;

  // ===========================================================================
  // Learned sync interval and miss timer
  // ===========================================================================

  logic [TimerWidth-1:0] gap_q;
  logic                  gap_seen_q;
  logic [          15:0] last_seq_q;
  logic                  learn_gap_valid_q;
  logic [  TimerWidth:0] learn_gap_q;
  logic                  learn_sum_valid_q;
  logic [TimerWidth+1:0] learn_sum_q;
  logic [ Log2Width-1:0] interval_log2_q;
  logic [ Log2Width-1:0] learn_msb;
  logic [TimerWidth-1:0] miss_timer_q;
  logic [TimerWidth-1:0] miss_limit;
  logic [TimerWidth-1:0] miss_restart;

  // cycles between records of consecutive sequence numbers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q             <= '0;
      gap_seen_q        <= 1'b0;
      last_seq_q        <= '0;
      learn_gap_valid_q <= 1'b0;
      learn_gap_q       <= '0;
    end else begin
      learn_gap_valid_q <= 1'b0;
      if (xchg_servo_rec_valid) begin
        gap_q      <= '0;
        gap_seen_q <= 1'b1;
        last_seq_q <= xchg_servo_rec_seq;
        if (gap_seen_q && xchg_servo_rec_seq == last_seq_q + 16'd1) begin
          learn_gap_valid_q <= 1'b1;
          learn_gap_q       <= {1'b0, gap_q} + 1'b1;
        end
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // one and a half gaps, rounded to a power of two by its top bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_sum_valid_q <= 1'b0;
      learn_sum_q       <= '0;
    end else begin
      learn_sum_valid_q <= learn_gap_valid_q;
      if (learn_gap_valid_q) begin
        learn_sum_q <= {1'b0, learn_gap_q} + {2'b00, learn_gap_q[TimerWidth:1]};
      end
    end
  end

  always_comb begin
    learn_msb = '0;
    for (int unsigned b = 0; b < TimerWidth + 2; b++) begin
      if (learn_sum_q[b]) begin
        learn_msb = Log2Width'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_log2_q <= IntervalLog2Reset;
    end else if (learn_sum_valid_q) begin
      if (learn_msb < IntervalLog2Min) begin
        interval_log2_q <= IntervalLog2Min;
      end else if (learn_msb > IntervalLog2Max) begin
        interval_log2_q <= IntervalLog2Max;
      end else begin
        interval_log2_q <= learn_msb;
      end
    end
  end

  // limits follow the learned interval a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_restart <= TimerWidth'(1) << (IntervalLog2Reset - 1'b1);
      miss_limit   <= (TimerWidth'(3) << (IntervalLog2Reset - 1'b1)) - 1'b1;
    end else begin
      miss_restart <= TimerWidth'(1) << (interval_log2_q - 1'b1);
      miss_limit   <= (TimerWidth'(3) << (interval_log2_q - 1'b1)) - 1'b1;
    end
  end

  assign miss_servo_tick = servo_miss_run && (miss_timer_q == miss_limit) && !xchg_servo_rec_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_timer_q <= '0;
    end else if (!servo_miss_run || xchg_servo_rec_valid) begin
      miss_timer_q <= '0;
    end else if (miss_servo_tick) begin
      miss_timer_q <= miss_restart;
    end else begin
      miss_timer_q <= miss_timer_q + 1'b1;
    end
  end

endmodule
