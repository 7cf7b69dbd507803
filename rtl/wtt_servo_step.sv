// =============================================================================
// wtt_servo_step.sv : servo step amount and time base request
// =============================================================================

module wtt_servo_step
  import wtt_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          servo_step_low,
    input  logic                          servo_step_high,
    input  logic signed [     SecWidth:0] servo_step_offset_sec,
    input  logic        [SubsecWidth-1:0] servo_step_offset_subsec,
    input  logic                          tb_servo_step_done,
    input  logic                          tb_servo_step_refused,
    output logic                          servo_tb_step_valid,
    output wtt_step_t                     servo_tb_step,
    output logic                          step_servo_pending
);

  // ===========================================================================
  // Step amount
  // ===========================================================================

  localparam int unsigned SecLowWidth = 24;
  localparam int unsigned SecHighWidth = SecWidth + 1 - SecLowWidth;
  localparam int unsigned SubLowWidth = 24;
  localparam int unsigned SubHighWidth = StepSubsecWidth - SubLowWidth;

  logic [         SecWidth:0] step_sec_ext;
  logic [StepSubsecWidth-1:0] step_sub_ext;
  logic [      SecLowWidth:0] step_sec_low_sum;
  logic [      SubLowWidth:0] step_sub_low_sum;
  logic [   SecHighWidth-1:0] step_sec_high_sum;
  logic [   SubHighWidth-1:0] step_sub_high_sum;
  logic                       step_sec_carry_q;
  logic                       step_sub_carry_q;
  logic [         SecWidth:0] step_sec_q;
  logic [StepSubsecWidth-1:0] step_sub_q;

  // minus the offset, negated as complement plus one in two halves
  assign step_sec_ext = ~servo_step_offset_sec;
  assign step_sub_ext = ~StepSubsecWidth'(servo_step_offset_subsec);
  assign step_sec_low_sum = {1'b0, step_sec_ext[SecLowWidth-1:0]} + (SecLowWidth + 1)'(1);
  assign step_sub_low_sum = {1'b0, step_sub_ext[SubLowWidth-1:0]} + (SubLowWidth + 1)'(1);
  assign step_sec_high_sum = step_sec_ext[SecWidth:SecLowWidth] + SecHighWidth'(step_sec_carry_q);
  assign step_sub_high_sum = step_sub_ext[StepSubsecWidth-1:SubLowWidth]
                           + SubHighWidth'(step_sub_carry_q);

  // ===========================================================================
  // Step request
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sec_q       <= '0;
      step_sub_q       <= '0;
      step_sec_carry_q <= 1'b0;
      step_sub_carry_q <= 1'b0;
    end else if (servo_step_low) begin
      step_sec_q[SecLowWidth-1:0] <= step_sec_low_sum[SecLowWidth-1:0];
      step_sub_q[SubLowWidth-1:0] <= step_sub_low_sum[SubLowWidth-1:0];
      step_sec_carry_q            <= step_sec_low_sum[SecLowWidth];
      step_sub_carry_q            <= step_sub_low_sum[SubLowWidth];
    end else if (servo_step_high) begin
      step_sec_q[SecWidth:SecLowWidth]          <= step_sec_high_sum;
      step_sub_q[StepSubsecWidth-1:SubLowWidth] <= step_sub_high_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_tb_step_valid <= 1'b0;
      step_servo_pending  <= 1'b0;
    end else begin
      servo_tb_step_valid <= 1'b0;
      if (servo_step_high) begin
        servo_tb_step_valid <= 1'b1;
        step_servo_pending  <= 1'b1;
      end else if (tb_servo_step_done || tb_servo_step_refused) begin
        step_servo_pending <= 1'b0;
      end
    end
  end

  assign servo_tb_step.absolute = 1'b0;
  assign servo_tb_step.sec      = step_sec_q[SecWidth-1:0];
  assign servo_tb_step.subsec   = step_sub_q;

  logic unused_step;
  assign unused_step = step_sec_q[SecWidth];

endmodule
