// =============================================================================
// wtt_merger.sv : coarse-fine merger of received timing events
// =============================================================================

module wtt_merger
  import wtt_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            rx_rst_n,
    input  logic            framer_merger_event_toggle,
    // verilator lint_off UNUSEDSIGNAL
    // the lane is already folded into corr
    input  wtt_rx_event_t   framer_merger_event,
    // verilator lint_on UNUSEDSIGNAL
    output logic            merger_framer_event_ack,
    input  wtt_stamp_t      tb_merger_now,
    // verilator lint_off UNUSEDSIGNAL
    // only the phase fields are used here
    input  wtt_ddmtd_t      ddmtd_merger_result,
    // verilator lint_on UNUSEDSIGNAL
    output logic            merger_xchg_stamp_valid,
    output wtt_rx_stamp_t   merger_xchg_stamp,
    output wtt_port_count_t merger_regs_count
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned SyncStages = 2;

  // Reset-caused toggle changes reach the capture logic up to four cycles
  // after the rx reset is seen, so tracking lasts seven cycles past its release.
  localparam int unsigned QuietWidth = 3;

  // After an rx reset or a new bitslip the rx clock may sit at another phase,
  // and the fine phase is trusted again only after the detector has seen new
  // beats.
  localparam int unsigned HoldoffWidth = 16;

  // ===========================================================================
  // Receive reset seen on clk
  // ===========================================================================

  // The receive reset is sampled as data, not used as a reset, because rx_run
  // steers clk flops that rst_n alone clears. An asynchronous assertion could
  // otherwise reach them inside their setup window.
  logic rx_run;

  wtt_sync_bit u_sync_rx_run (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(rx_rst_n),
      .q_sync (rx_run)
  );

  logic [  QuietWidth-1:0] quiet_q;
  logic [HoldoffWidth-1:0] holdoff_q;
  logic                    tracking;
  logic                    take;
  logic                    slip_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '1;
    end else if (!rx_run) begin
      quiet_q <= '1;
    end else if (quiet_q != '0) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q <= '0;
    end else if (!rx_run || (take && slip_moved)) begin
      holdoff_q <= '1;
    end else if (holdoff_q != '0) begin
      holdoff_q <= holdoff_q - 1'b1;
    end
  end

  assign tracking = (quiet_q != '0) || !rx_run;

  // ===========================================================================
  // Rising and falling captures
  // ===========================================================================

  logic rise_sync;
  logic fall_sync;
  logic fall_retime_q;
  logic rise_prev_q;
  logic fall_prev_q;
  logic rise_change;
  logic fall_change;

  wtt_sync_bit #(
      .Stages (SyncStages),
      .Falling(1'b0)
  ) u_sync_rise (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(framer_merger_event_toggle),
      .q_sync (rise_sync)
  );

  wtt_sync_bit #(
      .Stages (SyncStages),
      .Falling(1'b1)
  ) u_sync_fall (
      .clk    (clk),
      .rst_n  (rst_n),
      .d_async(framer_merger_event_toggle),
      .q_sync (fall_sync)
  );

  // half-cycle path from the falling stage, no logic on it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_retime_q <= 1'b0;
    end else begin
      fall_retime_q <= fall_sync;
    end
  end

  assign rise_change = rise_sync != rise_prev_q;
  assign fall_change = fall_retime_q != fall_prev_q;

  logic       rise_got_q;
  logic       fall_got_q;
  wtt_stamp_t rise_cap_q;
  wtt_stamp_t fall_cap_q;

  assign take = rise_got_q && fall_got_q && !tracking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_prev_q <= 1'b0;
      fall_prev_q <= 1'b0;
      rise_got_q  <= 1'b0;
      fall_got_q  <= 1'b0;
    end else if (tracking) begin
      rise_prev_q <= rise_sync;
      fall_prev_q <= fall_retime_q;
      rise_got_q  <= 1'b0;
      fall_got_q  <= 1'b0;
    end else begin
      if (rise_change) begin
        rise_prev_q <= rise_sync;
      end
      if (fall_change) begin
        fall_prev_q <= fall_retime_q;
      end
      rise_got_q <= rise_change || (rise_got_q && !take);
      fall_got_q <= fall_change || (fall_got_q && !take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_cap_q <= '0;
    end else if (rise_change && !tracking) begin
      rise_cap_q <= tb_merger_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_cap_q <= '0;
    end else if (fall_change && !tracking) begin
      fall_cap_q <= tb_merger_now;
    end
  end

  // ===========================================================================
  // Acknowledge
  // ===========================================================================

  // While tracking, the acknowledge follows the toggle, so an event left
  // pending by a reset of either side is released without a stamp.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merger_framer_event_ack <= 1'b0;
    end else if (tracking) begin
      merger_framer_event_ack <= rise_sync;
    end else if (take) begin
      merger_framer_event_ack <= rise_prev_q;
    end
  end

  // ===========================================================================
  // Bitslip watch
  // ===========================================================================

  // A realignment can move the rx clock without an rx reset. The PCS then
  // reports another bitslip, and the event that shows it is already coarse.
  logic [4:0] slip_last_q;
  logic       slip_seen_q;

  assign slip_moved = slip_seen_q && (framer_merger_event.bitslip != slip_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_last_q <= '0;
      slip_seen_q <= 1'b0;
    end else if (take) begin
      slip_last_q <= framer_merger_event.bitslip;
      slip_seen_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Capture choice
  // ===========================================================================

  // falling capture below 1/4 and from 3/4 of a period, signed phase
  // rising capture from 1/4 to 3/4
  logic                       fine_ok;
  logic                       use_fall;
  logic signed [PhaseWidth:0] phase_signed;
  wtt_stamp_t                 chosen;

  assign fine_ok = ddmtd_merger_result.phase_valid && (holdoff_q == '0) && !slip_moved;
  assign use_fall = fine_ok && (ddmtd_merger_result.phase[PhaseWidth-1]
                                == ddmtd_merger_result.phase[PhaseWidth-2]);

  always_comb begin
    if (!fine_ok) begin
      phase_signed = '0;
    end else if (use_fall && ddmtd_merger_result.phase[PhaseWidth-1]) begin
      phase_signed = {1'b1, ddmtd_merger_result.phase};
    end else begin
      phase_signed = {1'b0, ddmtd_merger_result.phase};
    end
  end

  assign chosen = use_fall ? fall_cap_q : rise_cap_q;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  wtt_merger_arith #(
      .CaptureLatency(RxEventLatency + SyncStages)
  ) u_arith (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .merger_arith_valid     (take),
      .merger_arith_capture   (chosen),
      .merger_arith_phase     (phase_signed),
      .merger_arith_coarse    (!fine_ok),
      .merger_arith_kind      (framer_merger_event.kind),
      .merger_arith_seq       (framer_merger_event.seq),
      .merger_arith_corr      (framer_merger_event.corr),
      .merger_xchg_stamp_valid(merger_xchg_stamp_valid),
      .merger_xchg_stamp      (merger_xchg_stamp)
  );

  assign merger_regs_count = '0;

endmodule
