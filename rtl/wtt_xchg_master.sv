// =============================================================================
// wtt_xchg_master.sv : master port sequencer
// =============================================================================

module wtt_xchg_master
  import wtt_pkg::*;
#(
    parameter int unsigned CountNumWidth = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              top_master_role,
    input  logic                              top_master_run,
    input  logic                              top_master_tx_free,
    input  logic          [              4:0] regs_master_sync_log2,
    input  logic          [             31:0] regs_master_tx_fixed,
    input  logic          [             31:0] regs_master_rx_fixed,
    input  logic          [             31:0] regs_master_timeout,
    input  logic                              merger_master_stamp_valid,
    input  wtt_rx_stamp_t                     merger_master_stamp,
    input  logic                              framer_master_stamp_valid,
    input  wtt_tx_stamp_t                     framer_master_stamp,
    output logic                              master_framer_req_valid,
    output wtt_tx_req_t                       master_framer_req,
    input  logic                              framer_master_req_ready,
    output logic          [CountNumWidth-1:0] master_top_resp_drop,
    output logic                              master_top_unknown_seq
);

  localparam int unsigned TimerWidth = 25;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);
  localparam int unsigned WordWidth = 32;
  localparam int unsigned HighWidth = SubsecWidth - WordWidth;  // 14
  localparam int unsigned NsLowWidth = WordWidth - FracWidth;  // 16
  localparam int unsigned SecHighWidth = SecWidth - WordWidth;  // 16

  localparam logic [SubsecWidth-1:0] SecondLsb = SubsecWidth'(LsbPerSec);

  // A stamp as taken, before the fixed delay is applied
  typedef struct packed {
    wtt_seq_t              seq;
    logic [EpochWidth-1:0] epoch;
    logic                  coarse;
    wtt_time_t             value;
  } raw_t;

  localparam int unsigned RawWidth = $bits(raw_t);

  // ===========================================================================
  // Sync interval
  // ===========================================================================

  logic [TimerWidth-1:0] timer_q;
  logic [TimerWidth-1:0] timer_mask;
  logic                  tick;

  assign timer_mask = ~({TimerWidth{1'b1}} << regs_master_sync_log2);
  assign tick       = top_master_run && ((timer_q & timer_mask) == timer_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!top_master_run) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // ===========================================================================
  // Quiet period after reset
  // ===========================================================================

  // After rst_n the port's first SYNC waits two exchange timeouts from the
  // time it became master, so that every entry and DELAY_REQ of an earlier
  // incarnation, which reused its sequence numbers and epochs, is gone.
  logic        started_q;
  logic [31:0] quiet_left_q;
  logic        quiet_second_q;
  logic        quiet_over_q;
  logic        quiet_pass_end;
  logic        sync_allowed;

  assign quiet_pass_end = quiet_left_q[31:1] == '0;
  assign sync_allowed   = started_q || quiet_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_left_q   <= '0;
      quiet_second_q <= 1'b0;
      quiet_over_q   <= 1'b0;
    end else if (!top_master_role) begin
      quiet_left_q   <= regs_master_timeout;
      quiet_second_q <= 1'b0;
      quiet_over_q   <= 1'b0;
    end else if (!quiet_over_q) begin
      if (!quiet_pass_end) begin
        quiet_left_q <= quiet_left_q - 1'b1;
      end else if (quiet_second_q) begin
        quiet_over_q <= 1'b1;
      end else begin
        quiet_left_q   <= regs_master_timeout;
        quiet_second_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Marker numbers to 16 bits
  // ===========================================================================

  // A marker carries the low byte. It is taken as the latest SYNC number at
  // or below the last one loaded whose low byte matches, so the high byte of
  // the last SYNC drops by one when the marker's byte lies above its own.
  function automatic wtt_seq_t extend_seq(input wtt_seq_t last, input wtt_marker_seq_t marker);
    logic [SeqWidth-MarkerSeqWidth-1:0] high;
    high = last[SeqWidth-1:MarkerSeqWidth];
    if (marker > last[MarkerSeqWidth-1:0]) begin
      high = high - 1'b1;
    end
    return {high, marker};
  endfunction

  wtt_seq_t sent_seq_q;

  // ===========================================================================
  // Stamps in
  // ===========================================================================

  logic follow_wait_q;
  logic sync_stamp;
  logic req_stamp;
  raw_t sync_raw;
  raw_t req_raw;

  assign sync_stamp = top_master_run && follow_wait_q && framer_master_stamp_valid &&
                      (framer_master_stamp.kind == KIND_SYNC);
  assign req_stamp  = top_master_run && started_q && merger_master_stamp_valid &&
                      (merger_master_stamp.kind == KIND_DELAY_REQ);

  assign sync_raw = '{
          seq: extend_seq(sent_seq_q, framer_master_stamp.seq),
          epoch: framer_master_stamp.stamp.epoch,
          coarse: 1'b0,
          value: framer_master_stamp.stamp.value
      };
  assign req_raw = '{
          seq: extend_seq(sent_seq_q, merger_master_stamp.seq),
          epoch: merger_master_stamp.stamp.epoch,
          coarse: merger_master_stamp.coarse,
          value: merger_master_stamp.stamp.value
      };

  // ===========================================================================
  // Pending FOLLOW_UP
  // ===========================================================================

  logic follow_valid_q;
  raw_t follow_raw_q;
  logic load;
  logic load_follow;
  logic load_sync;
  logic load_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_valid_q <= 1'b0;
    end else if (!top_master_run || load_follow) begin
      follow_valid_q <= 1'b0;
    end else if (sync_stamp) begin
      follow_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_raw_q <= '0;
    end else if (sync_stamp) begin
      follow_raw_q <= sync_raw;
    end
  end

  // ===========================================================================
  // SYNC due and sequence number
  // ===========================================================================

  logic     sync_due_q;
  wtt_seq_t sync_seq_q;

  // No SYNC goes out while the previous one still owes its FOLLOW_UP.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_due_q    <= 1'b0;
      follow_wait_q <= 1'b0;
    end else if (!top_master_run) begin
      sync_due_q    <= 1'b0;
      follow_wait_q <= 1'b0;
    end else begin
      sync_due_q    <= (sync_due_q && !load_sync) || (tick && sync_allowed);
      follow_wait_q <= (follow_wait_q && !load_follow) || load_sync;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (load_sync) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_seq_q <= '0;
      sent_seq_q <= '0;
    end else if (load_sync) begin
      sync_seq_q <= sync_seq_q + 1'b1;
      sent_seq_q <= sync_seq_q;
    end
  end

  // ===========================================================================
  // Response queue
  // ===========================================================================

  logic [QueueIndexWidth-1:0] queue_write_q;
  logic [QueueIndexWidth-1:0] queue_read_q;
  logic [  QueueIndexWidth:0] queue_count_q;
  logic                       queue_push;
  logic                       queue_full;
  logic                       queue_empty;
  raw_t                       queue_head;

  assign queue_full  = queue_count_q == (QueueIndexWidth + 1)'(QueueDepth);
  assign queue_empty = queue_count_q == '0;
  assign queue_push  = req_stamp && !queue_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (!top_master_run) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (load_resp) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueueIndexWidth + 1)'(queue_push) -
                       (QueueIndexWidth + 1)'(load_resp);
    end
  end

  wtt_ram_flop #(
      .Width(RawWidth),
      .Depth(QueueDepth)
  ) u_resp_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (queue_push),
      .wr_addr(queue_write_q),
      .wr_data(req_raw),
      .rd_addr(queue_read_q),
      .rd_data(queue_head)
  );

  // ===========================================================================
  // Request select, FOLLOW_UP first, then SYNC, then DELAY_RESP
  // ===========================================================================

  typedef enum logic [2:0] {
    ADJUST_IDLE,
    ADJUST_LOW,
    ADJUST_HIGH,
    ADJUST_SELECT,
    ADJUST_SEC_HIGH,
    ADJUST_DONE
  } adjust_e;

  adjust_e     adjust_q;
  logic        busy;
  logic        sync_ready;
  wtt_tx_req_t req_next;

  assign busy        = master_framer_req_valid || (adjust_q != ADJUST_IDLE);
  assign sync_ready  = sync_due_q && !follow_wait_q;
  assign load        = top_master_run && top_master_tx_free && !busy;
  assign load_follow = load && follow_valid_q;
  assign load_sync   = load && !follow_valid_q && sync_ready;
  assign load_resp   = load && !follow_valid_q && !sync_ready && !queue_empty;

  always_comb begin
    req_next = '0;
    if (follow_valid_q) begin
      req_next.kind              = KIND_FOLLOW_UP;
      req_next.seq               = follow_raw_q.seq;
      req_next.epoch             = follow_raw_q.epoch;
      req_next.flags[FlagCoarse] = follow_raw_q.coarse;
      req_next.value             = follow_raw_q.value;
    end else if (sync_ready) begin
      req_next.kind = KIND_SYNC;
      req_next.seq  = sync_seq_q;
    end else begin
      req_next.kind              = KIND_DELAY_RESP;
      req_next.seq               = queue_head.seq;
      req_next.epoch             = queue_head.epoch;
      req_next.flags[FlagCoarse] = queue_head.coarse;
      req_next.value             = queue_head.value;
    end
  end

  // ===========================================================================
  // Fixed delay, applied in place over four cycles with a 32-bit adder
  // ===========================================================================

  // FOLLOW_UP adds tx_fixed and DELAY_RESP subtracts rx_fixed. The amount is
  // below one second, so at most one second carry or borrow follows.
  logic                         adjust_subtract_q;
  logic      [   WordWidth-1:0] adjust_amount_q;
  logic                         adjust_carry_q;
  logic      [     HighWidth:0] adjust_high_q;  // subsecond bits 46:32, signed
  logic      [   WordWidth-1:0] adjust_wrap_low_q;
  logic      [     WordWidth:0] low_sum;
  logic      [     HighWidth:0] high_sum;
  logic      [     WordWidth:0] wrap_low_sum;
  logic      [     HighWidth:0] wrap_high_sum;
  logic                         wrap;
  logic      [     WordWidth:0] sec_low_sum;
  logic      [SecHighWidth-1:0] sec_high_sum;
  wtt_time_t                    value;

  assign value = master_framer_req.value;

  always_comb begin
    if (adjust_subtract_q) begin
      low_sum = {1'b0, value.ns[NsLowWidth-1:0], value.frac} - {1'b0, adjust_amount_q};
      high_sum = {1'b0, value.ns[NsWidth-1:NsLowWidth]} - (HighWidth + 1)'(adjust_carry_q);
      wrap_low_sum = {1'b0, value.ns[NsLowWidth-1:0], value.frac} + {1'b0, SecondLsb[WordWidth-1:0]};
      wrap_high_sum = adjust_high_q + {1'b0, SecondLsb[SubsecWidth-1:WordWidth]} +
                      (HighWidth + 1)'(adjust_carry_q);
      wrap = adjust_high_q[HighWidth];
      sec_low_sum = {1'b0, value.sec[WordWidth-1:0]} - 1'b1;
      sec_high_sum = value.sec[SecWidth-1:WordWidth] - SecHighWidth'(adjust_carry_q);
    end else begin
      low_sum = {1'b0, value.ns[NsLowWidth-1:0], value.frac} + {1'b0, adjust_amount_q};
      high_sum = {1'b0, value.ns[NsWidth-1:NsLowWidth]} + (HighWidth + 1)'(adjust_carry_q);
      wrap_low_sum = {1'b0, value.ns[NsLowWidth-1:0], value.frac} - {1'b0, SecondLsb[WordWidth-1:0]};
      wrap_high_sum = adjust_high_q - {1'b0, SecondLsb[SubsecWidth-1:WordWidth]} -
                      (HighWidth + 1)'(adjust_carry_q);
      wrap = !wrap_high_sum[HighWidth];
      sec_low_sum = {1'b0, value.sec[WordWidth-1:0]} + 1'b1;
      sec_high_sum = value.sec[SecWidth-1:WordWidth] + SecHighWidth'(adjust_carry_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust_q <= ADJUST_IDLE;
    end else if (!top_master_run) begin
      adjust_q <= ADJUST_IDLE;
    end else begin
      unique case (adjust_q)
        ADJUST_IDLE:     adjust_q <= (load_follow || load_resp) ? ADJUST_LOW : ADJUST_IDLE;
        ADJUST_LOW:      adjust_q <= ADJUST_HIGH;
        ADJUST_HIGH:     adjust_q <= ADJUST_SELECT;
        ADJUST_SELECT:   adjust_q <= wrap ? ADJUST_SEC_HIGH : ADJUST_DONE;
        ADJUST_SEC_HIGH: adjust_q <= ADJUST_DONE;
        default:         adjust_q <= ADJUST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust_subtract_q <= 1'b0;
      adjust_amount_q   <= '0;
    end else if (load) begin
      adjust_subtract_q <= load_resp;
      adjust_amount_q   <= load_resp ? regs_master_rx_fixed : regs_master_tx_fixed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adjust_carry_q    <= 1'b0;
      adjust_high_q     <= '0;
      adjust_wrap_low_q <= '0;
    end else begin
      unique case (adjust_q)
        ADJUST_LOW: begin
          adjust_carry_q <= low_sum[WordWidth];
        end
        ADJUST_HIGH: begin
          adjust_high_q     <= high_sum;
          adjust_wrap_low_q <= wrap_low_sum[WordWidth-1:0];
          adjust_carry_q    <= wrap_low_sum[WordWidth];
        end
        ADJUST_SELECT: begin
          adjust_carry_q <= sec_low_sum[WordWidth];
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  // Responses still held when the port stops are counted as dropped. A
  // request already presented still goes out.
  logic [CountNumWidth-1:0] stop_drops;
  logic                     was_run_q;

  assign stop_drops = was_run_q && !top_master_run ?
      CountNumWidth'(queue_count_q) + CountNumWidth'(follow_valid_q) +
      CountNumWidth'(adjust_q != ADJUST_IDLE) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_run_q              <= 1'b0;
      master_top_resp_drop   <= '0;
      master_top_unknown_seq <= 1'b0;
    end else begin
      was_run_q <= top_master_run;
      master_top_resp_drop <= stop_drops + CountNumWidth'(req_stamp && queue_full);
      master_top_unknown_seq <= top_master_run && !started_q && merger_master_stamp_valid &&
                                (merger_master_stamp.kind == KIND_DELAY_REQ);
    end
  end

  // ===========================================================================
  // Transmit request
  // ===========================================================================

  // A presented request stays until taken, also when the port stops. A
  // message that finishes its adjustment as the port stops is counted as
  // dropped, so it is not presented.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_framer_req_valid <= 1'b0;
    end else if (!top_master_run) begin
      master_framer_req_valid <= master_framer_req_valid && !framer_master_req_ready;
    end else if (load_sync || (adjust_q == ADJUST_DONE)) begin
      master_framer_req_valid <= 1'b1;
    end else if (framer_master_req_ready) begin
      master_framer_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_framer_req <= '0;
    end else if (load) begin
      master_framer_req <= req_next;
    end else begin
      unique case (adjust_q)
        ADJUST_LOW: begin
          {master_framer_req.value.ns[NsLowWidth-1:0], master_framer_req.value.frac} <=
              low_sum[WordWidth-1:0];
        end
        ADJUST_SELECT: begin
          if (wrap) begin
            {master_framer_req.value.ns, master_framer_req.value.frac} <= {
              wrap_high_sum[HighWidth-1:0], adjust_wrap_low_q
            };
            master_framer_req.value.sec[WordWidth-1:0] <= sec_low_sum[WordWidth-1:0];
          end else begin
            master_framer_req.value.ns[NsWidth-1:NsLowWidth] <= adjust_high_q[HighWidth-1:0];
          end
        end
        ADJUST_SEC_HIGH: begin
          master_framer_req.value.sec[SecWidth-1:WordWidth] <= sec_high_sum;
        end
        default: begin
        end
      endcase
    end
  end

endmodule
