// =============================================================================
// wtt_pps_event.sv : PPS output and event timestamp inputs
// =============================================================================

module wtt_pps_event
  import wtt_pkg::*;
#(
    parameter bit PpsEn    = 1'b1,
    parameter bit EventsEn = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  wtt_stamp_t                       tb_pps_now,
    input  logic                             tb_pps_second,
    input  logic                             regs_pps_en,
    input  logic           [           23:0] regs_pps_width,
    input  logic                             regs_events_en,
    input  logic           [NumEvents*2-1:0] regs_event_edges,
    input  logic           [  NumEvents-1:0] ev_in,
    output logic                             pps_out,
    output logic           [            8:0] pps_delay_code,
    output logic                             pps_regs_pulse,
    output logic           [  NumEvents-1:0] pps_regs_event_valid,
    output wtt_event_cap_t [  NumEvents-1:0] pps_regs_event
);

  // ===========================================================================
  // PPS
  // ===========================================================================

  if (PpsEn) begin : g_pps
    localparam int unsigned WidthBits = 24;
    localparam int unsigned OffsetWidth = 18;
    localparam int unsigned CodeWidth = 9;
    localparam int unsigned CodeShift = 8;  // 2^-8 ns per code

    // The edge leaves one period after the first cycle of the second, so the
    // code adds back one period less the distance already past the boundary,
    // rounded to the nearest code.
    localparam logic [OffsetWidth:0] CodeBase = (OffsetWidth + 1)'(PeriodLsb + (1 << (CodeShift - 1)));

    logic [  WidthBits-1:0] pps_remain_q;
    logic [OffsetWidth-1:0] pps_past;
    logic [  OffsetWidth:0] pps_code_diff;
    logic                   pps_start;

    assign pps_start     = tb_pps_second && regs_pps_en;
    assign pps_past      = {tb_pps_now.value.ns[1:0], tb_pps_now.value.frac};
    assign pps_code_diff = CodeBase - {1'b0, pps_past};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pps_out        <= 1'b0;
        pps_remain_q   <= '0;
        pps_regs_pulse <= 1'b0;
      end else if (pps_start) begin
        pps_out        <= 1'b1;
        pps_remain_q   <= (regs_pps_width == '0) ? '0 : regs_pps_width - 1'b1;
        pps_regs_pulse <= 1'b1;
      end else begin
        pps_out        <= pps_out && regs_pps_en && (pps_remain_q != '0);
        pps_remain_q   <= (pps_remain_q != '0) ? pps_remain_q - 1'b1 : '0;
        pps_regs_pulse <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pps_delay_code <= '0;
      end else if (pps_start) begin
        pps_delay_code <= pps_code_diff[OffsetWidth] ? '0 :
            pps_code_diff[CodeShift+CodeWidth-1:CodeShift];
      end
    end
  end else begin : g_no_pps
    assign pps_out        = 1'b0;
    assign pps_delay_code = '0;
    assign pps_regs_pulse = 1'b0;
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  if (EventsEn) begin : g_events
    localparam int unsigned SyncStages = 2;
    localparam int unsigned ArmCycles = SyncStages + 1;

    // Time history: an edge reported in cycle k+2 was first sampled at edge k
    wtt_stamp_t                 ev_now_d1_q;
    wtt_stamp_t                 ev_now_d2_q;
    logic       [ArmCycles-1:0] ev_arm_q;
    logic       [NumEvents-1:0] ev_level_sync;
    logic       [NumEvents-1:0] ev_level_q;
    logic       [NumEvents-1:0] ev_rise;
    logic       [NumEvents-1:0] ev_fall;
    logic       [NumEvents-1:0] ev_take;
    logic       [NumEvents-1:0] ev_rising_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ev_now_d1_q <= '0;
        ev_now_d2_q <= '0;
      end else begin
        ev_now_d1_q <= tb_pps_now;
        ev_now_d2_q <= ev_now_d1_q;
      end
    end

    // no edges until the synchronizers hold real levels
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ev_arm_q <= '0;
      end else begin
        ev_arm_q <= {ev_arm_q[ArmCycles-2:0], 1'b1};
      end
    end

    for (genvar i = 0; i < NumEvents; i++) begin : g_input
      wtt_sync_bit #(
          .Stages (SyncStages),
          .Falling(1'b0)
      ) u_sync_event (
          .clk    (clk),
          .rst_n  (rst_n),
          .d_async(ev_in[i]),
          .q_sync (ev_level_sync[i])
      );

      assign ev_rise[i] = ev_level_sync[i] && !ev_level_q[i] && regs_event_edges[2*i];
      assign ev_fall[i] = !ev_level_sync[i] && ev_level_q[i] && regs_event_edges[2*i+1];
      assign ev_take[i] = ev_arm_q[ArmCycles-1] && regs_events_en && (ev_rise[i] || ev_fall[i]);

      assign pps_regs_event[i].rising = ev_rising_q[i];
      assign pps_regs_event[i].stamp = ev_now_d2_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ev_level_q           <= '0;
        ev_rising_q          <= '0;
        pps_regs_event_valid <= '0;
      end else begin
        ev_level_q           <= ev_level_sync;
        ev_rising_q          <= ev_level_sync;
        pps_regs_event_valid <= ev_take;
      end
    end
  end else begin : g_no_events
    assign pps_regs_event_valid = '0;
    assign pps_regs_event       = '0;
  end

  // ===========================================================================
  // Inputs of left-out features
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, tb_pps_now, tb_pps_second, regs_pps_en, regs_pps_width, regs_events_en,
      regs_event_edges, ev_in};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
