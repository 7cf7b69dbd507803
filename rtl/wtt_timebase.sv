// =============================================================================
// wtt_timebase.sv : time-of-day counter with slew and step
// =============================================================================

module wtt_timebase
  import wtt_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       servo_tb_step_valid,
    input  wtt_step_t  servo_tb_step,
    output logic       tb_servo_step_done,
    output logic       tb_servo_step_refused,
    input  logic       regs_tb_step_valid,
    input  wtt_step_t  regs_tb_step,
    output logic       tb_regs_step_done,
    output logic       tb_regs_step_refused,
    input  logic       regs_tb_slew_valid,
    input  wtt_slew_t  regs_tb_slew,
    output logic       tb_regs_slew_busy,
    output wtt_stamp_t tb_all_now,
    output logic       tb_all_second,
    output logic       tb_all_stepped
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned LowWidth = 32;
  localparam int unsigned HighWidth = SubsecWidth - LowWidth;  // 14
  localparam int unsigned SecLowWidth = 32;
  localparam int unsigned SecHighWidth = SecWidth - SecLowWidth;  // 16
  localparam int unsigned IncWidth = 32;
  localparam int unsigned AmountWidth = SlewRateWidth + 1;
  localparam int unsigned WorkWidth = 48;  // signed step arithmetic
  localparam int unsigned WorkHighWidth = WorkWidth - LowWidth;

  // One second split at bit 32: the high part is reached only in its last
  // 14 bits, and the low remainder is far from both ends of its range.
  localparam logic [WorkWidth-1:0] Second = WorkWidth'(LsbPerSec);
  localparam logic [HighWidth-1:0] SecondHigh = Second[SubsecWidth-1:LowWidth];
  localparam logic [LowWidth-1:0] SecondLow = Second[LowWidth-1:0];
  localparam logic [HighWidth-1:0] SecondHighLess1 = SecondHigh - 1'b1;

  localparam logic [IncWidth-1:0] Period = IncWidth'(PeriodLsb);
  localparam logic [IncWidth-1:0] PeriodPastEnd = Period - SecondLow;

  // A relative step is prepared against the time of stage 4 and lands eight
  // nominal periods later, so that distance is added to the request.
  localparam int unsigned StepLead = 8;
  localparam logic [WorkWidth-1:0] StepLeadLsb = WorkWidth'(StepLead * PeriodLsb);
  localparam logic [WorkWidth-1:0] MinusSecond = -Second;
  localparam logic [WorkWidth-1:0] MinusTwoSeconds = -(2 * Second);
  localparam logic [WorkWidth-1:0] SecondLess1 = Second - 1'b1;

  // Step sequencer stages
  localparam int unsigned StageWidth = 4;
  localparam logic [StageWidth-1:0] StIdle = 4'd0;
  localparam logic [StageWidth-1:0] StRequestLow = 4'd1;
  localparam logic [StageWidth-1:0] StRequestHigh = 4'd2;
  localparam logic [StageWidth-1:0] StCheck = 4'd3;
  localparam logic [StageWidth-1:0] StSumLow = 4'd4;
  localparam logic [StageWidth-1:0] StSumHigh = 4'd5;
  localparam logic [StageWidth-1:0] StWrapLow = 4'd6;
  localparam logic [StageWidth-1:0] StWrapHigh = 4'd7;
  localparam logic [StageWidth-1:0] StSelect = 4'd8;
  localparam logic [StageWidth-1:0] StSecLow = 4'd9;
  localparam logic [StageWidth-1:0] StApply = 4'd10;

  // ===========================================================================
  // Slew: per-cycle amount, then increment
  // ===========================================================================

  logic                      step_busy;
  logic [SlewTotalWidth-1:0] slew_total_abs;
  logic [   AmountWidth-1:0] slew_rate_abs;
  logic [SlewTotalWidth-1:0] slew_remain_q;
  logic                      slew_negative_q;
  logic [   AmountWidth-1:0] slew_rate_q;
  logic [  SlewTotalWidth:0] slew_remain_diff;
  logic                      slew_last;
  logic [   AmountWidth-1:0] slew_amount_q;
  logic                      slew_amount_negative_q;
  logic                      slew_run;
  logic [      IncWidth-1:0] inc_q;
  logic [      IncWidth-1:0] inc_past_end_q;
  logic                      inc_slewed_q;
  logic                      run_slewed_q;

  assign slew_total_abs = regs_tb_slew.total[SlewTotalWidth-1] ?
      -regs_tb_slew.total : regs_tb_slew.total;
  assign slew_rate_abs = regs_tb_slew.rate[SlewRateWidth-1] ?
      -AmountWidth'(regs_tb_slew.rate) : AmountWidth'(regs_tb_slew.rate);

  assign slew_run = (slew_remain_q != '0) && !step_busy;
  assign slew_remain_diff = {1'b0, slew_remain_q} - (SlewTotalWidth + 1)'(slew_rate_q);
  assign slew_last = slew_remain_diff[SlewTotalWidth];

  // A zero rate cancels, since it could never use the total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_remain_q   <= '0;
      slew_negative_q <= 1'b0;
      slew_rate_q     <= '0;
    end else if (regs_tb_slew_valid) begin
      slew_remain_q   <= (regs_tb_slew.rate == '0) ? '0 : slew_total_abs;
      slew_negative_q <= regs_tb_slew.total[SlewTotalWidth-1];
      slew_rate_q     <= slew_rate_abs;
    end else if (slew_run) begin
      slew_remain_q <= slew_last ? '0 : slew_remain_diff[SlewTotalWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_amount_q          <= '0;
      slew_amount_negative_q <= 1'b0;
    end else begin
      slew_amount_q <= !slew_run ? '0 : slew_last ? AmountWidth'(slew_remain_q) : slew_rate_q;
      slew_amount_negative_q <= slew_negative_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q          <= Period;
      inc_past_end_q <= PeriodPastEnd;
      inc_slewed_q   <= 1'b0;
    end else if (slew_amount_negative_q) begin
      inc_q          <= Period - IncWidth'(slew_amount_q);
      inc_past_end_q <= PeriodPastEnd - IncWidth'(slew_amount_q);
      inc_slewed_q   <= slew_amount_q != '0;
    end else begin
      inc_q          <= Period + IncWidth'(slew_amount_q);
      inc_past_end_q <= PeriodPastEnd + IncWidth'(slew_amount_q);
      inc_slewed_q   <= slew_amount_q != '0;
    end
  end

  // busy until the output shows the last slewed period
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_slewed_q <= 1'b0;
    end else begin
      run_slewed_q <= inc_slewed_q;
    end
  end

  assign tb_regs_slew_busy = (slew_remain_q != '0) || (slew_amount_q != '0) || inc_slewed_q ||
      run_slewed_q;

  // ===========================================================================
  // Step request and arbitration
  // ===========================================================================

  logic      [StageWidth-1:0] step_stage_q;
  logic                       step_accept;
  logic                       step_from_servo;
  logic                       step_from_servo_q;
  logic                       step_absolute_q;
  logic      [  SecWidth-1:0] step_sec_q;
  logic      [ WorkWidth-1:0] step_sub_q;
  wtt_step_t                  step_request;

  assign step_busy       = step_stage_q != StIdle;
  assign step_accept     = !step_busy && (servo_tb_step_valid || regs_tb_step_valid);
  assign step_from_servo = servo_tb_step_valid;
  assign step_request    = step_from_servo ? servo_tb_step : regs_tb_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_from_servo_q <= 1'b0;
      step_absolute_q   <= 1'b0;
      step_sec_q        <= '0;
      step_sub_q        <= '0;
    end else if (step_accept) begin
      step_from_servo_q <= step_from_servo;
      step_absolute_q <= step_request.absolute;
      step_sec_q <= step_request.sec;
      step_sub_q        <= step_request.absolute ? WorkWidth'(step_request.subsec) :
          WorkWidth'(signed'(step_request.subsec));
    end
  end

  // ===========================================================================
  // Step preparation
  // ===========================================================================

  logic [     LowWidth-1:0] prep_lead_low_q;
  logic                     prep_lead_carry_q;
  logic [    WorkWidth-1:0] prep_lead_q;
  logic [       LowWidth:0] prep_lead_low;
  logic                     prep_over_carry_q;
  logic                     prep_under_carry_q;
  logic                     prep_range_ok_q;
  logic [       LowWidth:0] prep_over_low;
  logic [       LowWidth:0] prep_under_low;
  // only the carries of the low halves are kept, for the signs
  logic [WorkHighWidth-1:0] prep_over_high;
  logic [WorkHighWidth-1:0] prep_under_high;

  // request plus lead, and the range checks against one second
  assign prep_lead_low  = {1'b0, step_sub_q[LowWidth-1:0]} +
      {1'b0, step_absolute_q ? '0 : StepLeadLsb[LowWidth-1:0]};
  assign prep_over_low = {1'b0, step_sub_q[LowWidth-1:0]} + {1'b0, MinusSecond[LowWidth-1:0]};
  assign prep_under_low = {1'b0, step_sub_q[LowWidth-1:0]} + {1'b0, SecondLess1[LowWidth-1:0]};
  assign prep_over_high = step_sub_q[WorkWidth-1:LowWidth] + MinusSecond[WorkWidth-1:LowWidth] +
      WorkHighWidth'(prep_over_carry_q);
  assign prep_under_high = step_sub_q[WorkWidth-1:LowWidth] + SecondLess1[WorkWidth-1:LowWidth] +
      WorkHighWidth'(prep_under_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_lead_low_q    <= '0;
      prep_lead_carry_q  <= 1'b0;
      prep_over_carry_q  <= 1'b0;
      prep_under_carry_q <= 1'b0;
    end else if (step_stage_q == StRequestLow) begin
      prep_lead_low_q    <= prep_lead_low[LowWidth-1:0];
      prep_lead_carry_q  <= prep_lead_low[LowWidth];
      prep_over_carry_q  <= prep_over_low[LowWidth];
      prep_under_carry_q <= prep_under_low[LowWidth];
    end
  end

  // Relative: -1 s < subsec < 1 s. Absolute: 0 <= subsec < 1 s.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_lead_q     <= '0;
      prep_range_ok_q <= 1'b0;
    end else if (step_stage_q == StRequestHigh) begin
      prep_lead_q <= {
        step_sub_q[WorkWidth-1:LowWidth] +
            (step_absolute_q ? '0 : StepLeadLsb[WorkWidth-1:LowWidth]) +
            WorkHighWidth'(prep_lead_carry_q),
        prep_lead_low_q
      };
      prep_range_ok_q <= prep_over_high[WorkHighWidth-1] &&
          (step_absolute_q ? !step_sub_q[StepSubsecWidth-1] : !prep_under_high[WorkHighWidth-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sum with the captured time
  // ---------------------------------------------------------------------------

  logic      [      LowWidth:0] sum_low;
  logic      [      LowWidth:0] sum_sec_low;
  logic      [    LowWidth-1:0] sum_low_q;
  logic                         sum_carry_q;
  logic      [   HighWidth-1:0] sum_base_high_q;
  logic      [ SecLowWidth-1:0] sum_sec_low_q;
  logic                         sum_sec_carry_q;
  logic      [SecHighWidth-1:0] sum_base_sec_high_q;
  logic      [   WorkWidth-1:0] sum_q;
  logic      [    SecWidth-1:0] sum_sec_q;
  wtt_time_t                    sum_base;

  // absolute steps add to zero
  assign sum_base = step_absolute_q ? '0 : tb_all_now.value;
  assign sum_low     = {1'b0, sum_base.ns[LowWidth-FracWidth-1:0], sum_base.frac} +
      {1'b0, prep_lead_q[LowWidth-1:0]};
  assign sum_sec_low = {1'b0, sum_base.sec[SecLowWidth-1:0]} + {1'b0, step_sec_q[SecLowWidth-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_q           <= '0;
      sum_carry_q         <= 1'b0;
      sum_base_high_q     <= '0;
      sum_sec_low_q       <= '0;
      sum_sec_carry_q     <= 1'b0;
      sum_base_sec_high_q <= '0;
    end else if (step_stage_q == StSumLow) begin
      sum_low_q           <= sum_low[LowWidth-1:0];
      sum_carry_q         <= sum_low[LowWidth];
      sum_base_high_q     <= sum_base.ns[NsWidth-1:LowWidth-FracWidth];
      sum_sec_low_q       <= sum_sec_low[SecLowWidth-1:0];
      sum_sec_carry_q     <= sum_sec_low[SecLowWidth];
      sum_base_sec_high_q <= sum_base.sec[SecWidth-1:SecLowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q     <= '0;
      sum_sec_q <= '0;
    end else if (step_stage_q == StSumHigh) begin
      sum_q <= {
        WorkHighWidth'(sum_base_high_q) + prep_lead_q[WorkWidth-1:LowWidth] +
            WorkHighWidth'(sum_carry_q),
        sum_low_q
      };
      sum_sec_q <= {
        sum_base_sec_high_q + step_sec_q[SecWidth-1:SecLowWidth] + SecHighWidth'(sum_sec_carry_q),
        sum_sec_low_q
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Wrap into one second
  // ---------------------------------------------------------------------------

  logic [     LowWidth:0] wrap_less1_low;
  logic [     LowWidth:0] wrap_less2_low;
  logic [     LowWidth:0] wrap_plus1_low;
  logic [   LowWidth-1:0] wrap_less1_low_q;
  logic [   LowWidth-1:0] wrap_less2_low_q;
  logic [   LowWidth-1:0] wrap_plus1_low_q;
  logic                   wrap_less1_carry_q;
  logic                   wrap_less2_carry_q;
  logic                   wrap_plus1_carry_q;
  logic [  WorkWidth-1:0] wrap_less1_q;
  logic [  WorkWidth-1:0] wrap_less2_q;
  logic [SubsecWidth-1:0] wrap_plus1_q;

  assign wrap_less1_low = {1'b0, sum_q[LowWidth-1:0]} + {1'b0, MinusSecond[LowWidth-1:0]};
  assign wrap_less2_low = {1'b0, sum_q[LowWidth-1:0]} + {1'b0, MinusTwoSeconds[LowWidth-1:0]};
  assign wrap_plus1_low = {1'b0, sum_q[LowWidth-1:0]} + {1'b0, Second[LowWidth-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_less1_low_q   <= '0;
      wrap_less2_low_q   <= '0;
      wrap_plus1_low_q   <= '0;
      wrap_less1_carry_q <= 1'b0;
      wrap_less2_carry_q <= 1'b0;
      wrap_plus1_carry_q <= 1'b0;
    end else if (step_stage_q == StWrapLow) begin
      wrap_less1_low_q   <= wrap_less1_low[LowWidth-1:0];
      wrap_less2_low_q   <= wrap_less2_low[LowWidth-1:0];
      wrap_plus1_low_q   <= wrap_plus1_low[LowWidth-1:0];
      wrap_less1_carry_q <= wrap_less1_low[LowWidth];
      wrap_less2_carry_q <= wrap_less2_low[LowWidth];
      wrap_plus1_carry_q <= wrap_plus1_low[LowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_less1_q <= '0;
      wrap_less2_q <= '0;
      wrap_plus1_q <= '0;
    end else if (step_stage_q == StWrapHigh) begin
      wrap_less1_q <= {
        sum_q[WorkWidth-1:LowWidth] + MinusSecond[WorkWidth-1:LowWidth] +
            WorkHighWidth'(wrap_less1_carry_q),
        wrap_less1_low_q
      };
      wrap_less2_q <= {
        sum_q[WorkWidth-1:LowWidth] + MinusTwoSeconds[WorkWidth-1:LowWidth] +
            WorkHighWidth'(wrap_less2_carry_q),
        wrap_less2_low_q
      };
      wrap_plus1_q <= {
        sum_q[SubsecWidth-1:LowWidth] + SecondHigh + HighWidth'(wrap_plus1_carry_q),
        wrap_plus1_low_q
      };
    end
  end

  // ---------------------------------------------------------------------------
  // New value
  // ---------------------------------------------------------------------------

  logic [ SubsecWidth-1:0] new_sub_q;
  logic [    SecWidth-1:0] new_sec_adjust_q;
  logic [   SecLowWidth:0] new_sec_low;
  logic [ SecLowWidth-1:0] new_sec_low_q;
  logic                    new_sec_carry_q;
  logic                    new_high_end_q;
  logic [SecHighWidth-1:0] new_sec_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_sub_q        <= '0;
      new_sec_adjust_q <= '0;
    end else if (step_stage_q == StSelect) begin
      if (sum_q[WorkWidth-1]) begin
        new_sub_q        <= wrap_plus1_q;
        new_sec_adjust_q <= '1;
      end else if (!wrap_less2_q[WorkWidth-1]) begin
        new_sub_q        <= wrap_less2_q[SubsecWidth-1:0];
        new_sec_adjust_q <= SecWidth'(2);
      end else if (!wrap_less1_q[WorkWidth-1]) begin
        new_sub_q        <= wrap_less1_q[SubsecWidth-1:0];
        new_sec_adjust_q <= SecWidth'(1);
      end else begin
        new_sub_q        <= sum_q[SubsecWidth-1:0];
        new_sec_adjust_q <= '0;
      end
    end
  end

  assign new_sec_low = {1'b0, sum_sec_q[SecLowWidth-1:0]} +
      {1'b0, new_sec_adjust_q[SecLowWidth-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_sec_low_q   <= '0;
      new_sec_carry_q <= 1'b0;
      new_high_end_q  <= 1'b0;
    end else if (step_stage_q == StSecLow) begin
      new_sec_low_q   <= new_sec_low[SecLowWidth-1:0];
      new_sec_carry_q <= new_sec_low[SecLowWidth];
      new_high_end_q  <= new_sub_q[SubsecWidth-1:LowWidth] == SecondHigh;
    end
  end

  assign new_sec_high = sum_sec_q[SecWidth-1:SecLowWidth] +
      new_sec_adjust_q[SecWidth-1:SecLowWidth] + SecHighWidth'(new_sec_carry_q);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic step_apply;
  logic step_refuse_range;

  assign step_apply        = step_stage_q == StApply;
  assign step_refuse_range = (step_stage_q == StCheck) && !prep_range_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_stage_q <= StIdle;
    end else if (step_accept) begin
      step_stage_q <= StRequestLow;
    end else if (step_apply || step_refuse_range) begin
      step_stage_q <= StIdle;
    end else if (step_busy) begin
      step_stage_q <= step_stage_q + 1'b1;
    end
  end

  // one request wins, the other and any while busy are refused
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_servo_step_refused <= 1'b0;
      tb_regs_step_refused  <= 1'b0;
    end else begin
      tb_servo_step_refused <= (servo_tb_step_valid && step_busy) ||
          (step_refuse_range && step_from_servo_q);
      tb_regs_step_refused  <= (regs_tb_step_valid && (step_busy || servo_tb_step_valid)) ||
          (step_refuse_range && !step_from_servo_q);
    end
  end

  // ===========================================================================
  // Running counter, one period ahead of the output
  // ===========================================================================

  logic [      LowWidth:0] run_sum;
  logic [      LowWidth:0] run_sum_past_end;
  logic                    run_rollover;
  logic [    LowWidth-1:0] run_low_q;
  logic [   HighWidth-1:0] run_high_q;
  logic                    run_high_end_q;
  logic [ SecLowWidth-1:0] run_sec_low_q;
  logic [SecHighWidth-1:0] run_sec_high_q;
  logic                    run_sec_carry_q;
  logic [SecHighWidth-1:0] run_sec_high;
  logic                    run_second_q;
  logic                    run_stepped_q;
  logic [  EpochWidth-1:0] run_epoch_q;

  assign run_sum          = {1'b0, run_low_q} + {1'b0, inc_q};
  assign run_sum_past_end = {1'b0, run_low_q} + {1'b0, inc_past_end_q};
  assign run_rollover     = run_high_end_q && run_sum_past_end[LowWidth];
  assign run_sec_high     = run_sec_high_q + SecHighWidth'(run_sec_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_low_q       <= Period;
      run_high_q      <= '0;
      run_high_end_q  <= 1'b0;
      run_sec_low_q   <= '0;
      run_sec_high_q  <= '0;
      run_sec_carry_q <= 1'b0;
      run_second_q    <= 1'b0;
      run_stepped_q   <= 1'b0;
    end else if (step_apply) begin
      run_low_q       <= new_sub_q[LowWidth-1:0];
      run_high_q      <= new_sub_q[SubsecWidth-1:LowWidth];
      run_high_end_q  <= new_high_end_q;
      run_sec_low_q   <= new_sec_low_q;
      run_sec_high_q  <= new_sec_high;
      run_sec_carry_q <= 1'b0;
      run_second_q    <= 1'b0;
      run_stepped_q   <= 1'b1;
    end else if (run_rollover) begin
      run_low_q       <= run_sum_past_end[LowWidth-1:0];
      run_high_q      <= '0;
      run_high_end_q  <= 1'b0;
      run_sec_low_q   <= run_sec_low_q + 1'b1;
      run_sec_high_q  <= run_sec_high;
      run_sec_carry_q <= run_sec_low_q == '1;
      run_second_q    <= 1'b1;
      run_stepped_q   <= 1'b0;
    end else begin
      run_low_q       <= run_sum[LowWidth-1:0];
      run_high_q      <= run_sum[LowWidth] ? run_high_q + 1'b1 : run_high_q;
      run_high_end_q  <= run_sum[LowWidth] ? run_high_q == SecondHighLess1 : run_high_end_q;
      run_sec_high_q  <= run_sec_high;
      run_sec_carry_q <= 1'b0;
      run_second_q    <= 1'b0;
      run_stepped_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_epoch_q <= '0;
    end else if (step_apply) begin
      run_epoch_q <= run_epoch_q + 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_all_now         <= '0;
      tb_all_second      <= 1'b0;
      tb_all_stepped     <= 1'b0;
      tb_servo_step_done <= 1'b0;
      tb_regs_step_done  <= 1'b0;
    end else begin
      tb_all_now.epoch      <= run_epoch_q;
      tb_all_now.value.sec  <= {run_sec_high, run_sec_low_q};
      tb_all_now.value.ns   <= {run_high_q, run_low_q[LowWidth-1:FracWidth]};
      tb_all_now.value.frac <= run_low_q[FracWidth-1:0];
      tb_all_second         <= run_second_q;
      tb_all_stepped        <= run_stepped_q;
      tb_servo_step_done    <= run_stepped_q && step_from_servo_q;
      tb_regs_step_done     <= run_stepped_q && !step_from_servo_q;
    end
  end

endmodule
