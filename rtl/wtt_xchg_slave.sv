// =============================================================================
// wtt_xchg_slave.sv : slave exchange table and DELAY_REQ sequencer
// =============================================================================

module wtt_xchg_slave
  import wtt_pkg::*;
#(
    parameter int unsigned CountNumWidth = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              top_slave_run,
    input  logic                              top_slave_stepped,
    input  logic                              top_slave_tx_free,
    input  logic          [   EpochWidth-1:0] tb_slave_epoch,
    input  logic          [             31:0] regs_slave_timeout,
    input  logic                              merger_slave_stamp_valid,
    input  wtt_rx_stamp_t                     merger_slave_stamp,
    input  logic                              framer_slave_msg_valid,
    input  wtt_rx_msg_t                       framer_slave_msg,
    input  logic                              framer_slave_stamp_valid,
    input  wtt_tx_stamp_t                     framer_slave_stamp,
    output logic                              slave_framer_req_valid,
    output wtt_tx_req_t                       slave_framer_req,
    input  logic                              framer_slave_req_ready,
    output logic                              slave_top_ready,
    input  logic                              top_slave_take,
    output wtt_seq_t                          slave_top_seq,
    output logic          [   EpochWidth-1:0] slave_top_local_epoch,
    output logic          [   EpochWidth-1:0] slave_top_remote_epoch,
    output logic                              slave_top_coarse,
    output wtt_time_t                         slave_top_t1,
    output wtt_time_t                         slave_top_t2,
    output wtt_time_t                         slave_top_t3,
    output wtt_time_t                         slave_top_t4,
    output logic          [CountNumWidth-1:0] slave_top_unknown_seq,
    output logic          [CountNumWidth-1:0] slave_top_timeout,
    output logic          [CountNumWidth-1:0] slave_top_epoch_bad,
    output logic          [CountNumWidth-1:0] slave_top_slot_reuse,
    output logic          [CountNumWidth-1:0] slave_top_freed
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned TimerWidth = 20;

  // 60 sync intervals at S = 14, so the 8-bit age judgement holds at any
  // XCHG_TIMEOUT setting and any legal S
  localparam logic [TimerWidth-1:0] TimeoutLimit = 20'hF0000;

  typedef struct packed {
    logic     valid;
    logic     ready;       // complete, waiting for the arithmetic
    wtt_seq_t seq;         // high byte from the first message stored
    logic     has_t1;
    logic     has_t2;
    logic     req_wanted;  // DELAY_REQ not yet presented
    logic     req_sent;    // DELAY_REQ taken by the framer
    logic     has_t3;
    logic     has_t4;
  } entry_t;

  // Stamp data has one writer per field, so it sits beside the control state.
  typedef struct packed {
    wtt_time_t             value;
    logic [EpochWidth-1:0] epoch;
    logic                  coarse;
  } stamp_t;

  // Arrivals are matched and aged on the marker's low byte.
  function automatic logic seq_newer(input wtt_marker_seq_t a, input wtt_marker_seq_t b);
    wtt_marker_seq_t difference;
    difference = a - b;
    return (difference != '0) && !difference[MarkerSeqWidth-1];
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic wtt_marker_seq_t marker_seq(input wtt_seq_t seq);
    return seq[MarkerSeqWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Events of this cycle
  // ===========================================================================

  logic                            flush;
  logic                            sync_event;
  logic                            sync_stale;
  logic                            follow_event;
  logic                            resp_event;
  logic                            t3_event;
  logic                            accept_event;
  logic            [SlotWidth-1:0] sync_slot;
  logic            [SlotWidth-1:0] msg_slot;
  logic            [SlotWidth-1:0] t3_slot;
  logic            [SlotWidth-1:0] accept_slot;
  wtt_marker_seq_t                 present_seq_q;

  assign flush = top_slave_stepped || !top_slave_run;
  assign sync_event   = top_slave_run && merger_slave_stamp_valid &&
                        (merger_slave_stamp.kind == KIND_SYNC);
  assign sync_stale = merger_slave_stamp.stamp.epoch != tb_slave_epoch;
  assign follow_event = top_slave_run && framer_slave_msg_valid &&
                        (framer_slave_msg.kind == KIND_FOLLOW_UP);
  assign resp_event   = top_slave_run && framer_slave_msg_valid &&
                        (framer_slave_msg.kind == KIND_DELAY_RESP);
  assign t3_event     = top_slave_run && framer_slave_stamp_valid &&
                        (framer_slave_stamp.kind == KIND_DELAY_REQ) &&
                        (framer_slave_stamp.stamp.epoch == tb_slave_epoch);
  assign accept_event = slave_framer_req_valid && framer_slave_req_ready;

  assign sync_slot = merger_slave_stamp.seq[SlotWidth-1:0];
  assign msg_slot = framer_slave_msg.seq[SlotWidth-1:0];
  assign t3_slot = framer_slave_stamp.seq[SlotWidth-1:0];
  assign accept_slot = slave_framer_req.seq[SlotWidth-1:0];

  // ===========================================================================
  // Table view and oldest ready entry
  // ===========================================================================

  entry_t    [Slots-1:0]                 entry_q;
  logic      [Slots-1:0][TimerWidth-1:0] timer_q;
  logic      [Slots-1:0][     Slots-1:0] older_q;  // [i][j]: i became ready before j
  stamp_t    [Slots-1:0]                 stamp1_q;
  stamp_t    [Slots-1:0]                 stamp2_q;
  stamp_t    [Slots-1:0]                 stamp3_q;
  stamp_t    [Slots-1:0]                 stamp4_q;
  logic      [Slots-1:0]                 slot_valid;
  logic      [Slots-1:0]                 slot_wants_request;
  wtt_seq_t  [Slots-1:0]                 slot_seq;
  wtt_time_t [Slots-1:0]                 slot_t3;
  logic      [Slots-1:0]                 ready;
  logic      [Slots-1:0]                 oldest;

  // The bound checker alone reads these.
  // verilator lint_off UNUSEDSIGNAL
  logic      [Slots-1:0]                 slot_complete;
  logic      [Slots-1:0]                 slot_t3_wanted;
  logic                                  take;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar k = 0; k < Slots; k++) begin : g_view
    logic [Slots-1:0] older_than_k;

    assign slot_valid[k] = entry_q[k].valid;
    assign slot_complete[k]      = entry_q[k].has_t1 && entry_q[k].has_t2 && entry_q[k].has_t3 &&
                                   entry_q[k].has_t4;
    assign slot_wants_request[k] = entry_q[k].valid && entry_q[k].req_wanted;
    assign slot_seq[k] = entry_q[k].seq;
    assign slot_t3[k] = stamp3_q[k].value;
    assign slot_t3_wanted[k] = entry_q[k].valid && entry_q[k].req_sent && !entry_q[k].has_t3;

    for (genvar j = 0; j < Slots; j++) begin : g_column
      assign older_than_k[j] = older_q[j][k];
    end

    assign ready[k]  = slot_valid[k] && entry_q[k].ready;
    assign oldest[k] = ready[k] && !(|(ready & older_than_k));
  end

  assign slave_top_ready = (|ready) && !flush;
  assign take            = slave_top_ready && top_slave_take;

  // The table update frees the oldest entry on top_slave_take alone. A flush
  // has already freed every entry at that step, so the result is the same,
  // and the flush stays off the path through the engine's dispatch.
  logic [Slots-1:0] dispatch;

  assign dispatch = top_slave_take ? oldest : '0;

  always_comb begin
    slave_top_seq          = '0;
    slave_top_local_epoch  = '0;
    slave_top_remote_epoch = '0;
    slave_top_coarse       = 1'b0;
    slave_top_t1           = '0;
    slave_top_t2           = '0;
    slave_top_t3           = '0;
    slave_top_t4           = '0;
    for (int k = 0; k < Slots; k++) begin
      if (oldest[k]) begin
        slave_top_seq |= slot_seq[k];
        slave_top_local_epoch |= stamp2_q[k].epoch;
        slave_top_remote_epoch |= stamp1_q[k].epoch;
        slave_top_coarse |= stamp1_q[k].coarse || stamp2_q[k].coarse || stamp4_q[k].coarse;
        slave_top_t1 |= stamp1_q[k].value;
        slave_top_t2 |= stamp2_q[k].value;
        slave_top_t3 |= slot_t3[k];
        slave_top_t4 |= stamp4_q[k].value;
      end
    end
  end

  // ===========================================================================
  // Table update
  // ===========================================================================

  stamp_t stamp1_in;
  stamp_t stamp2_in;
  stamp_t stamp3_in;
  stamp_t stamp4_in;

  assign stamp1_in = '{
          value: framer_slave_msg.value,
          epoch: framer_slave_msg.epoch,
          coarse: framer_slave_msg.flags[FlagCoarse]
      };
  assign stamp2_in = '{
          value: merger_slave_stamp.stamp.value,
          epoch: merger_slave_stamp.stamp.epoch,
          coarse: merger_slave_stamp.coarse
      };
  assign stamp3_in = '{
          value: framer_slave_stamp.stamp.value,
          epoch: framer_slave_stamp.stamp.epoch,
          coarse: 1'b0
      };
  assign stamp4_in = stamp1_in;

  // Sequence comparisons are made against registered values and the stamp in
  // parallel, so no subtract follows another within the cycle.
  logic [Slots-1:0] sync_newer;
  logic [Slots-1:0] msg_newer;
  logic             msg_newer_than_stamp;
  logic [Slots-1:0] msg_seq_same;
  logic [Slots-1:0] expired;

  assign msg_newer_than_stamp = seq_newer(marker_seq(framer_slave_msg.seq), merger_slave_stamp.seq);

  for (genvar k = 0; k < Slots; k++) begin : g_compare
    assign expired[k]    = timer_q[k][TimerWidth-1:1] == '0;
    assign sync_newer[k] = seq_newer(merger_slave_stamp.seq, marker_seq(slot_seq[k]));
    assign msg_newer[k]  = seq_newer(marker_seq(framer_slave_msg.seq), marker_seq(slot_seq[k]));
    assign msg_seq_same[k] = slot_seq[k] == framer_slave_msg.seq;
  end

  // ===========================================================================
  // DELAY_REQ to present, lowest slot first
  // ===========================================================================

  logic                 present_load;
  logic [SlotWidth-1:0] present_slot;

  always_comb begin
    present_slot = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (slot_wants_request[k]) begin
        present_slot = SlotWidth'(k);
      end
    end
  end

  // No request is presented in a cycle that may free or replace its entry.
  assign present_load = top_slave_run && !top_slave_stepped && top_slave_tx_free &&
                        !slave_framer_req_valid && (|slot_wants_request) &&
                        !expired[present_slot] &&
                        !(sync_event && (sync_slot == present_slot)) &&
                        !(follow_event && (msg_slot == present_slot));

  // Within a cycle the table sees, in order: flush, timeout, dispatch to the
  // arithmetic, SYNC stamp, DELAY_REQ stamp, message, DELAY_REQ presented or
  // taken, and last the completion check.
  entry_t [Slots-1:0] entry_next;
  logic   [Slots-1:0] opened;
  logic   [Slots-1:0] became_ready;
  logic   [Slots-1:0] write1;
  logic   [Slots-1:0] write2;
  logic   [Slots-1:0] write3;
  logic   [Slots-1:0] write4;
  logic   [Slots-1:0] freed_hit;
  logic   [Slots-1:0] epoch_hit;
  logic   [Slots-1:0] timeout_hit;
  logic               sync_stale_hit;
  logic               unknown_sync;
  logic               unknown_msg;
  logic               reuse_sync;
  logic               reuse_msg;

  always_comb begin
    entry_t                  entry;
    entry_t                  fresh;
    logic   [EpochWidth-1:0] epoch1;
    logic   [EpochWidth-1:0] epoch2;
    logic   [EpochWidth-1:0] epoch3;
    logic   [EpochWidth-1:0] epoch4;

    entry          = '0;
    fresh          = '0;
    epoch1         = '0;
    epoch2         = '0;
    epoch3         = '0;
    epoch4         = '0;
    entry_next     = entry_q;
    opened         = '0;
    became_ready   = '0;
    write1         = '0;
    write2         = '0;
    write3         = '0;
    write4         = '0;
    freed_hit      = '0;
    epoch_hit      = '0;
    timeout_hit    = '0;
    sync_stale_hit = sync_event && sync_stale;
    unknown_sync   = 1'b0;
    unknown_msg    = 1'b0;
    reuse_sync     = 1'b0;
    reuse_msg      = 1'b0;

    for (int k = 0; k < Slots; k++) begin
      entry = entry_q[k];

      // flush
      if (flush && entry.valid) begin
        entry.valid  = 1'b0;
        freed_hit[k] = 1'b1;
      end

      // timeout, never of a complete entry
      if (entry.valid && !entry.ready && expired[k]) begin
        entry.valid    = 1'b0;
        timeout_hit[k] = 1'b1;
      end

      // dispatch
      if (dispatch[k]) begin
        entry.valid = 1'b0;
      end

      // SYNC receive stamp
      if (sync_event && !sync_stale && (sync_slot == SlotWidth'(k))) begin
        fresh            = '0;
        fresh.valid      = 1'b1;
        fresh.seq        = SeqWidth'(merger_slave_stamp.seq);
        fresh.has_t2     = 1'b1;
        fresh.req_wanted = 1'b1;
        if (!entry.valid) begin
          entry     = fresh;
          opened[k] = 1'b1;
          write2[k] = 1'b1;
        end else if ((marker_seq(entry.seq) == merger_slave_stamp.seq) && !entry.has_t2) begin
          entry.has_t2     = 1'b1;
          entry.req_wanted = 1'b1;
          write2[k]        = 1'b1;
        end else if (!entry.ready && sync_newer[k]) begin
          entry      = fresh;
          opened[k]  = 1'b1;
          write2[k]  = 1'b1;
          reuse_sync = 1'b1;
        end else begin
          unknown_sync = 1'b1;
        end
      end

      // DELAY_REQ transmit stamp
      if (t3_event && (t3_slot == SlotWidth'(k)) && entry.valid && (marker_seq(
              entry.seq
          ) == framer_slave_stamp.seq) && entry.req_sent && !entry.has_t3) begin
        entry.has_t3 = 1'b1;
        write3[k]    = 1'b1;
      end

      // FOLLOW_UP
      if (follow_event && (msg_slot == SlotWidth'(k))) begin
        fresh        = '0;
        fresh.valid  = 1'b1;
        fresh.seq    = framer_slave_msg.seq;
        fresh.has_t1 = 1'b1;
        if (!entry.valid) begin
          entry     = fresh;
          opened[k] = 1'b1;
          write1[k] = 1'b1;
        end else if ((marker_seq(
                entry.seq
            ) == marker_seq(
                framer_slave_msg.seq
            )) && !entry.has_t1 && (!entry.has_t4 || msg_seq_same[k])) begin
          entry.seq    = framer_slave_msg.seq;
          entry.has_t1 = 1'b1;
          write1[k]    = 1'b1;
        end else if (!entry.ready && (opened[k] ? msg_newer_than_stamp : msg_newer[k])) begin
          entry     = fresh;
          opened[k] = 1'b1;
          write1[k] = 1'b1;
          reuse_msg = 1'b1;
        end else begin
          unknown_msg = 1'b1;
        end
      end

      // DELAY_RESP, on all 16 bits once the FOLLOW_UP is in
      if (resp_event && (msg_slot == SlotWidth'(k))) begin
        if (entry.valid && (marker_seq(
                entry.seq
            ) == marker_seq(
                framer_slave_msg.seq
            )) && entry.has_t3 && !entry.has_t4 && (!entry.has_t1 || msg_seq_same[k])) begin
          entry.seq    = framer_slave_msg.seq;
          entry.has_t4 = 1'b1;
          write4[k]    = 1'b1;
        end else begin
          unknown_msg = 1'b1;
        end
      end

      // DELAY_REQ presented, then taken by the framer
      if (present_load && (present_slot == SlotWidth'(k))) begin
        entry.req_wanted = 1'b0;
      end

      // A request still held from a freed entry of the same number is taken
      // as this entry's own, which then presents none. The master answers
      // every DELAY_REQ n, so a second one would leave a DELAY_RESP n over.
      if (accept_event && (accept_slot == SlotWidth'(k)) && entry.valid && (marker_seq(
              entry.seq
          ) == present_seq_q) && entry.has_t2) begin
        entry.req_sent   = 1'b1;
        entry.req_wanted = 1'b0;
      end

      // completion check, with the stamps of this cycle
      epoch1 = write1[k] ? stamp1_in.epoch : stamp1_q[k].epoch;
      epoch2 = write2[k] ? stamp2_in.epoch : stamp2_q[k].epoch;
      epoch3 = write3[k] ? stamp3_in.epoch : stamp3_q[k].epoch;
      epoch4 = write4[k] ? stamp4_in.epoch : stamp4_q[k].epoch;
      if (entry.valid && !entry.ready && entry.has_t1 && entry.has_t2 && entry.has_t3 &&
          entry.has_t4) begin
        if ((epoch1 == epoch4) && (epoch2 == tb_slave_epoch) && (epoch3 == tb_slave_epoch)) begin
          entry.ready     = 1'b1;
          became_ready[k] = 1'b1;
        end else begin
          entry.valid  = 1'b0;
          epoch_hit[k] = 1'b1;
        end
      end

      if (!entry.valid) begin
        entry = '0;
      end

      entry_next[k] = entry;
    end
  end

  logic [Slots-1:0] entry_write;

  for (genvar k = 0; k < Slots; k++) begin : g_entry
    assign entry_write[k] = flush || (slot_valid[k] && expired[k]) || dispatch[k] ||
                            (sync_event && (sync_slot == SlotWidth'(k))) ||
                            (t3_event && (t3_slot == SlotWidth'(k))) ||
                            ((follow_event || resp_event) && (msg_slot == SlotWidth'(k))) ||
                            (present_load && (present_slot == SlotWidth'(k))) ||
                            (accept_event && (accept_slot == SlotWidth'(k)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[k] <= '0;
      end else if (entry_write[k]) begin
        entry_q[k] <= entry_next[k];
      end
    end
  end

  // ===========================================================================
  // Stamp data
  // ===========================================================================

  // The stamps (about 1,600 flops) have no reset, to keep the rst_n tree small
  // enough for the recovery check. Every read is qualified by a has_t bit.
  for (genvar k = 0; k < Slots; k++) begin : g_stamp
    always_ff @(posedge clk) begin
      if (write1[k]) begin
        stamp1_q[k] <= stamp1_in;
      end
    end

    always_ff @(posedge clk) begin
      if (write2[k]) begin
        stamp2_q[k] <= stamp2_in;
      end
    end

    always_ff @(posedge clk) begin
      if (write3[k]) begin
        stamp3_q[k] <= stamp3_in;
      end
    end

    always_ff @(posedge clk) begin
      if (write4[k]) begin
        stamp4_q[k] <= stamp4_in;
      end
    end
  end

  // ===========================================================================
  // Timeout counters
  // ===========================================================================

  // The timers clear synchronously from a registered copy of the reset, so
  // rst_n reaches no timer flop and the wide clear is a full-cycle path. An
  // open wins over the clear, because the clear is still high in the first
  // cycle after reset.
  logic timer_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_clear_q <= 1'b1;
    end else begin
      timer_clear_q <= 1'b0;
    end
  end

  logic                  timeout_over;
  logic [TimerWidth-1:0] timeout_load;

  assign timeout_over = (regs_slave_timeout[31:TimerWidth] != '0) ||
                        (regs_slave_timeout[TimerWidth-1:16] == '1);
  assign timeout_load = timeout_over ? TimeoutLimit : regs_slave_timeout[TimerWidth-1:0];

  for (genvar k = 0; k < Slots; k++) begin : g_timer
    logic counting;

    assign counting = slot_valid[k] && !entry_q[k].ready && !expired[k];

    always_ff @(posedge clk) begin
      if (opened[k]) begin
        timer_q[k] <= timeout_load;
      end else if (timer_clear_q) begin
        timer_q[k] <= '0;
      end else if (counting) begin
        timer_q[k] <= timer_q[k] - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Completion order
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        for (int j = 0; j < Slots; j++) begin
          if (became_ready[i] && became_ready[j]) begin
            older_q[i][j] <= i < j;
          end else if (became_ready[j]) begin
            older_q[i][j] <= ready[i];
          end else if (became_ready[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // DELAY_REQ request
  // ===========================================================================

  // A presented request is held until taken, even after its entry is freed,
  // so the marker still goes out. Its stamp is ignored unless a new entry of
  // the same number holding t2 was open when it was taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_framer_req_valid <= 1'b0;
    end else if (present_load) begin
      slave_framer_req_valid <= 1'b1;
    end else if (framer_slave_req_ready) begin
      slave_framer_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_seq_q <= '0;
    end else if (present_load) begin
      present_seq_q <= marker_seq(slot_seq[present_slot]);
    end
  end

  always_comb begin
    slave_framer_req      = '0;
    slave_framer_req.kind = KIND_DELAY_REQ;
    slave_framer_req.seq  = SeqWidth'(present_seq_q);
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  // The counts leave through registers, so the table update ends here and
  // not in the port's counters.
  logic [CountNumWidth-1:0] unknown_seq_count;
  logic [CountNumWidth-1:0] timeout_count;
  logic [CountNumWidth-1:0] epoch_bad_count;
  logic [CountNumWidth-1:0] slot_reuse_count;
  logic [CountNumWidth-1:0] freed_count;

  assign unknown_seq_count = CountNumWidth'($countones({unknown_sync, unknown_msg}));
  assign timeout_count     = CountNumWidth'($countones(timeout_hit));
  assign epoch_bad_count   = CountNumWidth'($countones(epoch_hit));
  assign slot_reuse_count  = CountNumWidth'($countones({reuse_sync, reuse_msg}));
  assign freed_count       = CountNumWidth'($countones({sync_stale_hit, freed_hit}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_top_unknown_seq <= '0;
      slave_top_timeout     <= '0;
      slave_top_epoch_bad   <= '0;
      slave_top_slot_reuse  <= '0;
      slave_top_freed       <= '0;
    end else begin
      slave_top_unknown_seq <= unknown_seq_count;
      slave_top_timeout     <= timeout_count;
      slave_top_epoch_bad   <= epoch_bad_count;
      slave_top_slot_reuse  <= slot_reuse_count;
      slave_top_freed       <= freed_count;
    end
  end

endmodule
