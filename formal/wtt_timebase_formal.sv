// =============================================================================
// wtt_timebase_formal.sv : formal harness of the time base
// =============================================================================

module wtt_timebase_formal
  import wtt_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      servo_tb_step_valid,
    input wtt_step_t servo_tb_step,
    input logic      regs_tb_step_valid,
    input wtt_step_t regs_tb_step,
    input logic      regs_tb_slew_valid,
    input wtt_slew_t regs_tb_slew
);

  logic       tb_servo_step_done;
  logic       tb_servo_step_refused;
  logic       tb_regs_step_done;
  logic       tb_regs_step_refused;
  logic       tb_regs_slew_busy;
  wtt_stamp_t tb_all_now;
  logic       tb_all_second;
  logic       tb_all_stepped;

  wtt_timebase u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .servo_tb_step_valid  (servo_tb_step_valid),
      .servo_tb_step        (servo_tb_step),
      .tb_servo_step_done   (tb_servo_step_done),
      .tb_servo_step_refused(tb_servo_step_refused),
      .regs_tb_step_valid   (regs_tb_step_valid),
      .regs_tb_step         (regs_tb_step),
      .tb_regs_step_done    (tb_regs_step_done),
      .tb_regs_step_refused (tb_regs_step_refused),
      .regs_tb_slew_valid   (regs_tb_slew_valid),
      .regs_tb_slew         (regs_tb_slew),
      .tb_regs_slew_busy    (tb_regs_slew_busy),
      .tb_all_now           (tb_all_now),
      .tb_all_second        (tb_all_second),
      .tb_all_stepped       (tb_all_stepped)
  );

  // first cycle in reset
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!rst_n);
    end
  end

endmodule
