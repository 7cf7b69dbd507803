// =============================================================================
// wtt_merger_arith.sv : arrival time pipeline of the merger
// =============================================================================

module wtt_merger_arith
  import wtt_pkg::*;
#(
    parameter int unsigned CaptureLatency = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          merger_arith_valid,
    input  wtt_stamp_t                    merger_arith_capture,
    input  logic signed   [ PhaseWidth:0] merger_arith_phase,
    input  logic                          merger_arith_coarse,
    input  wtt_kind_e                     merger_arith_kind,
    input  wtt_marker_seq_t               merger_arith_seq,
    input  logic signed   [CorrWidth-1:0] merger_arith_corr,
    output logic                          merger_xchg_stamp_valid,
    output wtt_rx_stamp_t                 merger_xchg_stamp
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned Stages = 7;
  localparam int unsigned FineWidth = PhaseWidth + 5;
  localparam int unsigned AdjWidth = 22;
  localparam int unsigned AdjHighWidth = AdjWidth - FracWidth;
  localparam int unsigned SecHalf = SecWidth / 2;
  localparam int unsigned NsSumWidth = NsWidth + 1;
  localparam logic signed [AdjWidth-1:0] LatencyLsb = AdjWidth'(CaptureLatency * PeriodLsb);
  localparam logic [NsWidth-1:0] NsRollover = NsWidth'(NsPerSec);

  // ===========================================================================
  // Stage payload
  // ===========================================================================

  typedef struct packed {
    wtt_kind_e             kind;
    wtt_marker_seq_t       seq;
    logic                  coarse;
    logic [EpochWidth-1:0] epoch;
    logic [SecWidth-1:0]   sec;
    logic [NsWidth-1:0]    ns;
    logic [FracWidth-1:0]  frac;
  } wtt_merger_item_t;

  logic             [Stages-1:0] valid_q;
  wtt_merger_item_t [Stages-1:0] item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], merger_arith_valid};
    end
  end

  // ===========================================================================
  // Stage 1: 15 x phase
  // ===========================================================================

  logic signed [FineWidth-1:0] phase15_q;
  logic signed [CorrWidth-1:0] corr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[0] <= '0;
      phase15_q <= '0;
      corr_q    <= '0;
    end else if (merger_arith_valid) begin
      item_q[0].kind   <= merger_arith_kind;
      item_q[0].seq    <= merger_arith_seq;
      item_q[0].coarse <= merger_arith_coarse;
      item_q[0].epoch  <= merger_arith_capture.epoch;
      item_q[0].sec    <= merger_arith_capture.value.sec;
      item_q[0].ns     <= merger_arith_capture.value.ns;
      item_q[0].frac   <= merger_arith_capture.value.frac;
      phase15_q        <= (FineWidth'(merger_arith_phase) <<< 4) - FineWidth'(merger_arith_phase);
      corr_q           <= merger_arith_corr;
    end
  end

  // ===========================================================================
  // Stage 2: phase x 7.5, rounded half up
  // ===========================================================================

  logic signed [FineWidth-1:0] fine_q;
  logic signed [CorrWidth-1:0] corr_2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[1] <= '0;
      fine_q    <= '0;
      corr_2_q  <= '0;
    end else if (valid_q[0]) begin
      item_q[1] <= item_q[0];
      fine_q    <= (phase15_q + $signed(FineWidth'(1))) >>> 1;
      corr_2_q  <= corr_q;
    end
  end

  // ===========================================================================
  // Stage 3: plus lane and bitslip correction
  // ===========================================================================

  logic signed [AdjWidth-1:0] adj_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[2] <= '0;
      adj_q     <= '0;
    end else if (valid_q[1]) begin
      item_q[2] <= item_q[1];
      adj_q     <= AdjWidth'(fine_q) + AdjWidth'(corr_2_q);
    end
  end

  // ===========================================================================
  // Stage 4: less the capture latency
  // ===========================================================================

  // the total is always negative, at most about 18 x 2^16 LSB in size
  logic signed [AdjWidth-1:0] total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[3] <= '0;
      total_q   <= '0;
    end else if (valid_q[2]) begin
      item_q[3] <= item_q[2];
      total_q   <= adj_q - LatencyLsb;
    end
  end

  // ===========================================================================
  // Stage 5: fraction, low seconds borrow
  // ===========================================================================

  logic                           frac_carry_q;
  logic signed [AdjHighWidth-1:0] total_high_q;
  logic        [     SecHalf-1:0] sec_low_dec_q;
  logic                           sec_borrow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[4]     <= '0;
      frac_carry_q  <= 1'b0;
      total_high_q  <= '0;
      sec_low_dec_q <= '0;
      sec_borrow_q  <= 1'b0;
    end else if (valid_q[3]) begin
      item_q[4] <= item_q[3];
      {frac_carry_q, item_q[4].frac} <= {1'b0, item_q[3].frac} + {1'b0, total_q[FracWidth-1:0]};
      total_high_q <= total_q[AdjWidth-1:FracWidth];
      {sec_borrow_q, sec_low_dec_q} <= {1'b0, item_q[3].sec[SecHalf-1:0]} - (SecHalf + 1)'(1);
    end
  end

  // ===========================================================================
  // Stage 6: nanoseconds, high seconds borrow
  // ===========================================================================

  logic signed [NsSumWidth-1:0] ns_sum_q;
  logic        [  SecWidth-1:0] sec_dec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[5] <= '0;
      ns_sum_q  <= '0;
      sec_dec_q <= '0;
    end else if (valid_q[4]) begin
      item_q[5] <= item_q[4];
      ns_sum_q <= $signed(
          {1'b0, item_q[4].ns}
      ) + NsSumWidth'(total_high_q) + $signed(
          {{(NsSumWidth - 1) {1'b0}}, frac_carry_q}
      );
      sec_dec_q <= {item_q[4].sec[SecWidth-1:SecHalf] - SecHalf'(sec_borrow_q), sec_low_dec_q};
    end
  end

  // ===========================================================================
  // Stage 7: borrow from the second
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q[6] <= '0;
    end else if (valid_q[5]) begin
      item_q[6] <= item_q[5];
      if (ns_sum_q < 0) begin
        item_q[6].ns  <= NsWidth'(ns_sum_q) + NsRollover;
        item_q[6].sec <= sec_dec_q;
      end else begin
        item_q[6].ns <= NsWidth'(ns_sum_q);
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  assign merger_xchg_stamp_valid            = valid_q[Stages-1];
  assign merger_xchg_stamp.kind             = item_q[Stages-1].kind;
  assign merger_xchg_stamp.seq              = item_q[Stages-1].seq;
  assign merger_xchg_stamp.coarse           = item_q[Stages-1].coarse;
  assign merger_xchg_stamp.stamp.epoch      = item_q[Stages-1].epoch;
  assign merger_xchg_stamp.stamp.value.sec  = item_q[Stages-1].sec;
  assign merger_xchg_stamp.stamp.value.ns   = item_q[Stages-1].ns;
  assign merger_xchg_stamp.stamp.value.frac = item_q[Stages-1].frac;

endmodule
