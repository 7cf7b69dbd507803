// =============================================================================
// wtt_ddmtd_channel.sv : DDMTD sampler, deglitcher and edge tagger
// =============================================================================

module wtt_ddmtd_channel #(
    parameter int unsigned Log2N    = 14,
    parameter int unsigned TagWidth = 20
) (
    input  logic                dmtd_clk,
    input  logic                dmtd_rst_n,
    input  logic                clock_sample,
    input  logic [TagWidth-1:0] count_channel_tag,
    output logic                channel_all_edge_valid,
    output logic [TagWidth-1:0] channel_all_edge_tag,
    output logic [TagWidth-1:0] channel_all_edge_period,
    output logic                channel_all_period_ok,
    output logic                channel_all_alive
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // deglitch window of N/8 helper cycles
  localparam int unsigned WindowWidth = Log2N - 3;
  localparam logic [WindowWidth-1:0] WindowLast = '1;

  // no edge for this long marks the channel dead, leaving room below the
  // tag range so that a period never wraps
  localparam logic [TagWidth-1:0] TimeoutCount = TagWidth'((1 << TagWidth) - (1 << Log2N));

  typedef enum logic [1:0] {
    DG_SETTLE = 2'd0,
    DG_ARMED  = 2'd1,
    DG_WINDOW = 2'd2,
    DG_HIGH   = 2'd3
  } wtt_deglitch_e;

  // ===========================================================================
  // Sampler
  // ===========================================================================

  logic sample_sync;

  wtt_sync_bit #(
      .Stages (2),
      .Falling(1'b0)
  ) u_sync_sample (
      .clk    (dmtd_clk),
      .rst_n  (dmtd_rst_n),
      .d_async(clock_sample),
      .q_sync (sample_sync)
  );

  // ===========================================================================
  // Deglitcher
  // ===========================================================================

  // The edge is placed at the first high sample plus the number of low
  // samples in the following window. This is the same count as taken from
  // any fixed start in the quiet low half, so it marks the 50 % point of the
  // noisy transition without the early bias of a first-crossing detector.
  wtt_deglitch_e                   state_q;
  logic          [WindowWidth-1:0] window_left_q;
  logic          [WindowWidth-1:0] zeros_q;
  logic          [   TagWidth-1:0] first_tag_q;
  logic                            finish_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      state_q       <= DG_SETTLE;
      window_left_q <= WindowLast;
      zeros_q       <= '0;
      finish_q      <= 1'b0;
    end else begin
      finish_q <= 1'b0;
      unique case (state_q)
        DG_SETTLE: begin
          // arm only after a whole window of low samples
          if (sample_sync) begin
            window_left_q <= WindowLast;
          end else if (window_left_q == '0) begin
            state_q <= DG_ARMED;
          end else begin
            window_left_q <= window_left_q - 1'b1;
          end
        end
        DG_ARMED: begin
          if (sample_sync) begin
            state_q       <= DG_WINDOW;
            window_left_q <= WindowLast;
            zeros_q       <= '0;
          end
        end
        DG_WINDOW: begin
          zeros_q       <= zeros_q + WindowWidth'(!sample_sync);
          window_left_q <= window_left_q - 1'b1;
          if (window_left_q == WindowWidth'(1)) begin
            state_q  <= DG_HIGH;
            finish_q <= 1'b1;
          end
        end
        DG_HIGH: begin
          if (!sample_sync) begin
            state_q       <= DG_SETTLE;
            window_left_q <= WindowLast;
          end
        end
        default: begin
          state_q <= DG_SETTLE;
        end
      endcase
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      first_tag_q <= '0;
    end else if (state_q == DG_ARMED && sample_sync) begin
      first_tag_q <= count_channel_tag;
    end
  end

  // ===========================================================================
  // Edge tag
  // ===========================================================================

  logic [TagWidth-1:0] tag_q;
  logic                tag_valid_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= finish_q;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      tag_q <= '0;
    end else if (finish_q) begin
      tag_q <= first_tag_q + TagWidth'(zeros_q);
    end
  end

  // ===========================================================================
  // Beat period and timeout
  // ===========================================================================

  logic [TagWidth-1:0] since_edge_q;
  logic                alive_q;
  logic [TagWidth-1:0] prev_tag_q;
  logic                edge_valid_q;
  logic [TagWidth-1:0] edge_tag_q;
  logic [TagWidth-1:0] edge_period_q;
  logic                edge_prev_ok_q;

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      since_edge_q <= '0;
      alive_q      <= 1'b0;
    end else if (tag_valid_q) begin
      since_edge_q <= '0;
      alive_q      <= 1'b1;
    end else if (since_edge_q == TimeoutCount) begin
      alive_q <= 1'b0;
    end else begin
      since_edge_q <= since_edge_q + 1'b1;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      edge_valid_q <= 1'b0;
    end else begin
      edge_valid_q <= tag_valid_q;
    end
  end

  always_ff @(posedge dmtd_clk or negedge dmtd_rst_n) begin
    if (!dmtd_rst_n) begin
      prev_tag_q     <= '0;
      edge_tag_q     <= '0;
      edge_period_q  <= '0;
      edge_prev_ok_q <= 1'b0;
    end else if (tag_valid_q) begin
      prev_tag_q     <= tag_q;
      edge_tag_q     <= tag_q;
      edge_period_q  <= tag_q - prev_tag_q;
      edge_prev_ok_q <= alive_q;
    end
  end

  // plausible beat of at least N/2 helper cycles
  assign channel_all_edge_valid  = edge_valid_q;
  assign channel_all_edge_tag    = edge_tag_q;
  assign channel_all_edge_period = edge_period_q;
  assign channel_all_period_ok   = edge_prev_ok_q && (edge_period_q[TagWidth-1:Log2N-1] != '0);
  assign channel_all_alive       = alive_q;

endmodule
