// =============================================================================
// wtt_xchg_slave_props.sv : exchange table ownership and hold properties
// =============================================================================

module wtt_xchg_slave_props
  import wtt_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned CountNumWidth = 3,
    parameter int unsigned TimerWidth = 20,
    parameter logic [TimerWidth-1:0] TimeoutLimit = '1,
    parameter int unsigned StampWidth = TimeWidth + EpochWidth + 1
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              top_slave_run,
    input logic                                              top_slave_stepped,
    input logic          [   EpochWidth-1:0]                 tb_slave_epoch,
    input logic          [             31:0]                 regs_slave_timeout,
    input logic                                              merger_slave_stamp_valid,
    input wtt_rx_stamp_t                                     merger_slave_stamp,
    input logic                                              framer_slave_msg_valid,
    input wtt_rx_msg_t                                       framer_slave_msg,
    input logic                                              slave_framer_req_valid,
    input logic          [             15:0]                 slave_framer_req_seq,
    input logic                                              framer_slave_req_ready,
    input logic          [        Slots-1:0][StampWidth-1:0] stamp1_q,
    input logic          [        Slots-1:0][StampWidth-1:0] stamp2_q,
    input logic          [CountNumWidth-1:0]                 unknown_seq_count,
    input logic          [CountNumWidth-1:0]                 slot_reuse_count,
    input logic          [        Slots-1:0]                 write1,
    input logic          [        Slots-1:0]                 write4,
    input logic          [        Slots-1:0][TimerWidth-1:0] timer_q,
    input logic                                              flush,
    input logic          [        Slots-1:0]                 slot_valid,
    input logic          [        Slots-1:0][          15:0] slot_seq,
    input logic          [        Slots-1:0][          23:0] entry_q,
    input logic          [        Slots-1:0][     Slots-1:0] older_q,
    input logic          [        Slots-1:0]                 opened,
    input logic          [        Slots-1:0]                 ready,
    input logic                                              present_load,
    input logic          [$clog2(Slots)-1:0]                 present_slot,
    input logic                                              slave_top_ready,
    input logic                                              top_slave_take,
    input logic          [             15:0]                 slave_top_seq,
    input logic          [   EpochWidth-1:0]                 slave_top_local_epoch,
    input logic          [   EpochWidth-1:0]                 slave_top_remote_epoch,
    input logic                                              slave_top_coarse,
    input wtt_time_t                                         slave_top_t1,
    input wtt_time_t                                         slave_top_t2,
    input wtt_time_t                                         slave_top_t3,
    input wtt_time_t                                         slave_top_t4,
    // read by the proof alone
    // verilator lint_off UNUSEDSIGNAL
    input logic                                              framer_slave_stamp_valid,
    input wtt_tx_stamp_t                                     framer_slave_stamp,
    input logic          [        Slots-1:0]                 oldest,
    input logic                                              take,
    input logic          [        Slots-1:0]                 slot_t3_wanted,
    input wtt_time_t     [        Slots-1:0]                 slot_t3
    // verilator lint_on UNUSEDSIGNAL
);

  // verilator lint_off SYNCASYNCNET

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned MarkerWidth = MarkerSeqWidth;

  function automatic logic seq_newer(input wtt_marker_seq_t a, input wtt_marker_seq_t b);
    wtt_marker_seq_t difference;
    difference = a - b;
    return (difference != '0) && !difference[MarkerWidth-1];
  endfunction

  wtt_marker_seq_t [Slots-1:0] slot_marker;

  for (genvar i = 0; i < Slots; i++) begin : g_marker
    assign slot_marker[i] = slot_seq[i][MarkerWidth-1:0];
  end

  typedef struct packed {
    logic [15:0]           seq;
    logic [EpochWidth-1:0] local_epoch;
    logic [EpochWidth-1:0] remote_epoch;
    logic                  coarse;
    wtt_time_t             t1;
    wtt_time_t             t2;
    wtt_time_t             t3;
    wtt_time_t             t4;
  } chk_record_t;

  // Entry layout of the table, for the helper invariants
  typedef struct packed {
    logic        valid;
    logic        ready;
    logic [15:0] seq;
    logic        has_t1;
    logic        has_t2;
    logic        req_wanted;
    logic        req_sent;
    logic        has_t3;
    logic        has_t4;
  } chk_entry_t;

  chk_entry_t [Slots-1:0] chk_entry;
  logic       [Slots-1:0] chk_entry_sane;
  logic       [Slots-1:0] chk_order_sane;

  for (genvar i = 0; i < Slots; i++) begin : g_sane
    logic [Slots-1:0] pair_sane;

    assign chk_entry[i] = chk_entry_t'(entry_q[i]);
    assign chk_entry_sane[i] =
        (chk_entry[i].valid || (chk_entry[i] == '0)) &&
        (!chk_entry[i].ready || (chk_entry[i].has_t1 && chk_entry[i].has_t2 &&
                                 chk_entry[i].has_t3 && chk_entry[i].has_t4)) &&
        (!chk_entry[i].has_t4 || chk_entry[i].has_t3) &&
        (!chk_entry[i].has_t3 || chk_entry[i].req_sent) &&
        (!chk_entry[i].req_sent || chk_entry[i].has_t2) &&
        (!chk_entry[i].req_wanted || chk_entry[i].has_t2) &&
        !(chk_entry[i].req_wanted && chk_entry[i].req_sent);

    // two ready entries are always ordered one way
    for (genvar j = 0; j < Slots; j++) begin : g_pair
      if (i == j) begin : g_same
        assign pair_sane[j] = 1'b1;
      end else begin : g_other
        assign pair_sane[j] = !(chk_entry[i].ready && chk_entry[j].ready) ||
            (older_q[i][j] != older_q[j][i]);
      end
    end

    assign chk_order_sane[i] = &pair_sane;
  end

  // ===========================================================================
  // Number of the FOLLOW_UP held as t1
  // ===========================================================================

  // Arrivals match on the low byte only, so the entry must take its whole
  // number from the FOLLOW_UP it stores.
  logic [Slots-1:0][15:0] chk_t1_seq_q;
  logic [Slots-1:0]       chk_t1_seq_ok;

  for (genvar i = 0; i < Slots; i++) begin : g_t1_seq
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_t1_seq_q[i] <= '0;
      end else if (write1[i]) begin
        chk_t1_seq_q[i] <= framer_slave_msg.seq;
      end
    end

    assign chk_t1_seq_ok[i] = !(chk_entry[i].valid && chk_entry[i].has_t1) ||
        (slot_seq[i] == chk_t1_seq_q[i]);
  end

  // ===========================================================================
  // Number of the DELAY_RESP held as t4
  // ===========================================================================

  // The entry keeps the 16-bit number of whichever message it stored first,
  // so a FOLLOW_UP and a DELAY_RESP of one entry carry the same number.
  logic [Slots-1:0][15:0] chk_t4_seq_q;
  logic [Slots-1:0]       chk_t4_seq_ok;
  logic [Slots-1:0]       chk_pair_ok;
  logic [Slots-1:0]       chk_has_t4;

  for (genvar i = 0; i < Slots; i++) begin : g_t4_seq
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_t4_seq_q[i] <= '0;
      end else if (write4[i]) begin
        chk_t4_seq_q[i] <= framer_slave_msg.seq;
      end
    end

    assign chk_t4_seq_ok[i] = !(chk_entry[i].valid && chk_entry[i].has_t4) ||
        (slot_seq[i] == chk_t4_seq_q[i]);
    assign chk_has_t4[i] = chk_entry[i].valid && chk_entry[i].has_t4;
    assign chk_pair_ok[i] = !(chk_entry[i].valid && chk_entry[i].has_t1 && chk_entry[i].has_t4) ||
        (chk_t1_seq_q[i] == chk_t4_seq_q[i]);
  end

  // DELAY_RESP of another 16-bit number than the FOLLOW_UP held as t1, met by
  // no flush, timeout or dispatch in its cycle
  logic                       chk_resp_msg;
  logic       [SlotWidth-1:0] chk_resp_slot;
  chk_entry_t                 chk_resp_entry;
  logic                       chk_resp_other;

  assign chk_resp_msg = top_slave_run && framer_slave_msg_valid &&
      (framer_slave_msg.kind == KIND_DELAY_RESP);
  assign chk_resp_slot = framer_slave_msg.seq[SlotWidth-1:0];
  assign chk_resp_entry = chk_entry[chk_resp_slot];
  assign chk_resp_other = chk_resp_msg && !flush && chk_resp_entry.valid &&
      !chk_resp_entry.ready && (timer_q[chk_resp_slot] > TimerWidth'(1)) &&
      chk_resp_entry.has_t1 && chk_resp_entry.has_t3 && !chk_resp_entry.has_t4 &&
      (slot_marker[chk_resp_slot] == framer_slave_msg.seq[MarkerWidth-1:0]) &&
      (slot_seq[chk_resp_slot] != framer_slave_msg.seq);

  // ===========================================================================
  // Entry lifetime
  // ===========================================================================

  // Cycles since the entry opened. An entry that is not ready must be gone
  // after TimeoutLimit cycles, whatever XCHG_TIMEOUT holds.
  logic [Slots-1:0][TimerWidth-1:0] chk_age_q;
  logic [Slots-1:0]                 chk_age_ok;
  logic [Slots-1:0]                 chk_timer_sane;

  for (genvar i = 0; i < Slots; i++) begin : g_age
    logic waiting;

    assign waiting = chk_entry[i].valid && !chk_entry[i].ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_age_q[i] <= '0;
      end else if (opened[i]) begin
        chk_age_q[i] <= TimerWidth'(1);
      end else if (waiting) begin
        chk_age_q[i] <= chk_age_q[i] + 1'b1;
      end
    end

    assign chk_age_ok[i] = !waiting || (chk_age_q[i] <= TimeoutLimit);
    assign chk_timer_sane[i] = !waiting ||
        (((TimerWidth + 1)'(chk_age_q[i]) + (TimerWidth + 1)'(timer_q[i]) <=
          (TimerWidth + 1)'(TimeoutLimit) + 1'b1) &&
         (chk_age_q[i] != '0) && ((timer_q[i] != '0) || (chk_age_q[i] == TimerWidth'(1))));
  end

  // ===========================================================================
  // Entry timeout of the open cycle
  // ===========================================================================

  // Cycles since the open, against XCHG_TIMEOUT of the open cycle, as the
  // table's checker counts them. The helper ties this count to the timer.
  logic [TimerWidth-1:0]                 chk_timeout_open;
  logic [     Slots-1:0][TimerWidth-1:0] chk_since_open_q;
  logic [     Slots-1:0][TimerWidth-1:0] chk_timeout_q;
  logic [     Slots-1:0]                 chk_timer_tied;

  assign chk_timeout_open = (regs_slave_timeout == '0) ? TimerWidth'(1) :
      (regs_slave_timeout > 32'(TimeoutLimit)) ? TimeoutLimit : regs_slave_timeout[TimerWidth-1:0];

  for (genvar i = 0; i < Slots; i++) begin : g_timeout
    logic                waiting;
    logic [TimerWidth:0] timer_sum;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_since_open_q[i] <= '0;
        chk_timeout_q[i]    <= '0;
      end else if (opened[i]) begin
        chk_since_open_q[i] <= TimerWidth'(1);
        chk_timeout_q[i]    <= chk_timeout_open;
      end else if (chk_since_open_q[i] != '1) begin
        chk_since_open_q[i] <= chk_since_open_q[i] + 1'b1;
      end
    end

    assign waiting = slot_valid[i] && !ready[i];

    // A setting of 0 loads the timer with 0, which expires one cycle after
    // the open like a setting of 1.
    assign timer_sum = (TimerWidth + 1)'(timer_q[i]) + (TimerWidth + 1)'(chk_since_open_q[i]);
    assign chk_timer_tied[i] = !waiting ||
        ((timer_q[i] != '0) && (timer_sum == (TimerWidth + 1)'(chk_timeout_q[i]) + 1'b1)) ||
        ((timer_q[i] == '0) && (chk_since_open_q[i] == TimerWidth'(1)) &&
         (chk_timeout_q[i] == TimerWidth'(1)));
  end

  // ===========================================================================
  // Record offered to the arithmetic in the previous cycle
  // ===========================================================================

  chk_record_t chk_record;
  chk_record_t chk_record_q;
  logic        chk_offered_q;

  assign chk_record = '{
          seq: slave_top_seq,
          local_epoch: slave_top_local_epoch,
          remote_epoch: slave_top_remote_epoch,
          coarse: slave_top_coarse,
          t1: slave_top_t1,
          t2: slave_top_t2,
          t3: slave_top_t3,
          t4: slave_top_t4
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_offered_q <= 1'b0;
      chk_record_q  <= '0;
    end else begin
      chk_offered_q <= slave_top_ready && !top_slave_take;
      chk_record_q  <= chk_record;
    end
  end

  // ===========================================================================
  // SYNC stamp and FOLLOW_UP of one number in one cycle
  // ===========================================================================

  // The ports cannot bring the two into one cycle, so only the proof reaches
  // this case. The slot must be free or held by an older entry that is not
  // ready, and the stamp must carry the current epoch. A DELAY_REQ of the same
  // number taken in that cycle was held from a freed entry, and the new entry
  // takes it as its own.
  logic                             chk_same_sync;
  logic                             chk_same_follow;
  logic            [ SlotWidth-1:0] chk_same_slot;
  wtt_marker_seq_t                  chk_same_distance;
  logic                             chk_same_newer;
  logic                             chk_same_room;
  logic                             chk_same_stale_req;
  logic                             chk_same_now;
  logic                             chk_same_q;
  logic                             chk_same_stale_q;
  logic            [ SlotWidth-1:0] chk_same_slot_q;
  logic            [          15:0] chk_same_seq_q;
  logic            [StampWidth-1:0] chk_same_t1_q;
  logic            [StampWidth-1:0] chk_same_t2_q;
  chk_entry_t                       chk_same_entry;
  logic                             chk_same_entry_ok;
  logic                             chk_same_counts_ok;

  assign chk_same_sync = top_slave_run && merger_slave_stamp_valid &&
      (merger_slave_stamp.kind == KIND_SYNC) && (merger_slave_stamp.stamp.epoch == tb_slave_epoch);
  assign chk_same_follow = top_slave_run && framer_slave_msg_valid &&
      (framer_slave_msg.kind == KIND_FOLLOW_UP);
  assign chk_same_slot = merger_slave_stamp.seq[SlotWidth-1:0];
  assign chk_same_distance = merger_slave_stamp.seq - slot_marker[chk_same_slot];
  assign chk_same_newer = (chk_same_distance != '0) && !chk_same_distance[MarkerWidth-1];
  assign chk_same_room = !slot_valid[chk_same_slot] ||
      (!chk_entry[chk_same_slot].ready && chk_same_newer);
  assign chk_same_stale_req = slave_framer_req_valid && framer_slave_req_ready &&
      (slave_framer_req_seq[MarkerWidth-1:0] == merger_slave_stamp.seq);
  assign chk_same_now = chk_same_sync && chk_same_follow && !top_slave_stepped &&
      (framer_slave_msg.seq[MarkerWidth-1:0] == merger_slave_stamp.seq) && chk_same_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_same_q       <= 1'b0;
      chk_same_stale_q <= 1'b0;
      chk_same_slot_q  <= '0;
      chk_same_seq_q   <= '0;
      chk_same_t1_q    <= '0;
      chk_same_t2_q    <= '0;
    end else begin
      chk_same_q <= chk_same_now;
      chk_same_stale_q <= chk_same_stale_req;
      chk_same_slot_q <= chk_same_slot;
      chk_same_seq_q <= framer_slave_msg.seq;
      chk_same_t1_q <= {
        framer_slave_msg.value, framer_slave_msg.epoch, framer_slave_msg.flags[FlagCoarse]
      };
      chk_same_t2_q <= {
        merger_slave_stamp.stamp.value, merger_slave_stamp.stamp.epoch, merger_slave_stamp.coarse
      };
    end
  end

  // one open entry with t1 and t2 of the pair, its DELAY_REQ wanted or taken
  assign chk_same_entry = chk_entry[chk_same_slot_q];
  assign chk_same_entry_ok = chk_same_entry.valid && !chk_same_entry.ready &&
      (chk_same_entry.seq == chk_same_seq_q) && chk_same_entry.has_t1 &&
      chk_same_entry.has_t2 && (chk_same_entry.req_wanted == !chk_same_stale_q) &&
      (chk_same_entry.req_sent == chk_same_stale_q) &&
      !chk_same_entry.has_t3 && !chk_same_entry.has_t4 &&
      (stamp1_q[chk_same_slot_q] == chk_same_t1_q) && (stamp2_q[chk_same_slot_q] == chk_same_t2_q);

  // neither arrival is dropped, and at most the older entry is replaced
  assign chk_same_counts_ok = (unknown_seq_count == '0) && (slot_reuse_count <= CountNumWidth'(1));

  // ===========================================================================
  // One DELAY_REQ per entry
  // ===========================================================================

  // A request taken in the cycle that a new entry of its number opens can
  // only be held from a freed entry. If the new entry holds t2, it takes that
  // request as its own and wants no other.
  logic                            chk_accept;
  logic            [SlotWidth-1:0] chk_accept_slot;
  logic                            chk_adopt_q;
  logic            [SlotWidth-1:0] chk_adopt_slot_q;
  wtt_marker_seq_t                 chk_adopt_seq_q;
  logic                            chk_adopt_hit;
  logic                            chk_adopt_ok;

  assign chk_accept      = slave_framer_req_valid && framer_slave_req_ready;
  assign chk_accept_slot = slave_framer_req_seq[SlotWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_adopt_q      <= 1'b0;
      chk_adopt_slot_q <= '0;
      chk_adopt_seq_q  <= '0;
    end else begin
      chk_adopt_q      <= chk_accept && opened[chk_accept_slot];
      chk_adopt_slot_q <= chk_accept_slot;
      chk_adopt_seq_q  <= slave_framer_req_seq[MarkerWidth-1:0];
    end
  end

  assign chk_adopt_hit = chk_adopt_q && chk_entry[chk_adopt_slot_q].valid &&
      (slot_marker[chk_adopt_slot_q] == chk_adopt_seq_q) && chk_entry[chk_adopt_slot_q].has_t2;
  assign chk_adopt_ok = chk_entry[chk_adopt_slot_q].req_sent &&
      !chk_entry[chk_adopt_slot_q].req_wanted;

`ifdef FORMAL
  // ===========================================================================
  // DELAY_REQ stamp against the table steps
  // ===========================================================================

  // The concurrent forms of timeout_frees, t3_taken and t3_once are in the
  // table's checker, so this bookkeeping is built for the proof alone. Flush,
  // timeout, dispatch and a newer SYNC stamp come before the DELAY_REQ stamp.
  logic            [    Slots-1:0] chk_timeout_now;
  logic            [    Slots-1:0] chk_sync_newer;
  logic            [    Slots-1:0] chk_sync_claim;
  logic            [    Slots-1:0] chk_freed_early;
  logic            [    Slots-1:0] chk_t3_match;
  logic            [    Slots-1:0] chk_t3_finds;
  logic            [    Slots-1:0] chk_t3_completes;
  logic            [    Slots-1:0] chk_t3_replaced;
  logic                            chk_stamp_now;
  logic                            chk_follow_newer;
  logic            [SlotWidth-1:0] chk_msg_slot;
  wtt_marker_seq_t                 chk_msg_marker;

  assign chk_stamp_now = top_slave_run && framer_slave_stamp_valid &&
      (framer_slave_stamp.kind == KIND_DELAY_REQ) &&
      (framer_slave_stamp.stamp.epoch == tb_slave_epoch);
  assign chk_msg_slot = framer_slave_msg.seq[SlotWidth-1:0];
  assign chk_msg_marker = framer_slave_msg.seq[MarkerWidth-1:0];
  assign chk_follow_newer = seq_newer(chk_msg_marker, framer_slave_stamp.seq);

  for (genvar i = 0; i < Slots; i++) begin : g_t3_step
    assign chk_timeout_now[i] = slot_valid[i] && !ready[i] &&
        (chk_since_open_q[i] == chk_timeout_q[i]);
    assign chk_sync_newer[i] = seq_newer(merger_slave_stamp.seq, slot_marker[i]);
    assign chk_sync_claim[i] = chk_same_sync && (chk_same_slot == SlotWidth'(i)) && slot_valid[i] &&
        !ready[i] && chk_sync_newer[i];
    assign chk_freed_early[i] = flush || chk_timeout_now[i] || (take && oldest[i]) ||
        chk_sync_claim[i];

    // entry of the stamp's number, DELAY_REQ taken, no t3 yet
    assign chk_t3_match[i] = chk_stamp_now &&
        (framer_slave_stamp.seq[SlotWidth-1:0] == SlotWidth'(i)) && slot_t3_wanted[i] &&
        (slot_marker[i] == framer_slave_stamp.seq);
    assign chk_t3_finds[i] = chk_t3_match[i] && !chk_freed_early[i];

    // A DELAY_RESP of the same number may free the entry at completion, and a
    // newer FOLLOW_UP may replace it.
    assign chk_t3_completes[i] = chk_resp_msg && (chk_msg_slot == SlotWidth'(i)) &&
        (chk_msg_marker == framer_slave_stamp.seq);
    assign chk_t3_replaced[i] = chk_same_follow && (chk_msg_slot == SlotWidth'(i)) &&
        chk_follow_newer;
  end

  // outcome in the next cycle
  logic            [Slots-1:0] chk_opened_q;
  logic            [Slots-1:0] chk_timeout_now_q;
  logic            [Slots-1:0] chk_t3_finds_q;
  logic            [Slots-1:0] chk_t3_write_q;
  logic            [Slots-1:0] chk_t3_completes_q;
  logic            [Slots-1:0] chk_t3_replaced_q;
  wtt_marker_seq_t             chk_t3_seq_q;
  wtt_time_t                   chk_t3_value_q;
  logic            [     15:0] chk_msg_seq_q;
  wtt_time_t       [Slots-1:0] chk_slot_t3_q;
  logic            [Slots-1:0] chk_t3_outcome;
  logic            [Slots-1:0] chk_t3_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_opened_q       <= '0;
      chk_timeout_now_q  <= '0;
      chk_t3_finds_q     <= '0;
      chk_t3_write_q     <= '0;
      chk_t3_completes_q <= '0;
      chk_t3_replaced_q  <= '0;
      chk_t3_seq_q       <= '0;
      chk_t3_value_q     <= '0;
      chk_msg_seq_q      <= '0;
    end else begin
      chk_opened_q       <= opened;
      chk_timeout_now_q  <= chk_timeout_now;
      chk_t3_finds_q     <= chk_t3_finds;
      chk_t3_write_q     <= opened | chk_t3_finds;
      chk_t3_completes_q <= chk_t3_completes;
      chk_t3_replaced_q  <= chk_t3_replaced;
      chk_t3_seq_q       <= framer_slave_stamp.seq;
      chk_t3_value_q     <= framer_slave_stamp.stamp.value;
      chk_msg_seq_q      <= framer_slave_msg.seq;
    end
  end

  // Sampled also in reset, as $changed samples it.
  always_ff @(posedge clk) begin
    chk_slot_t3_q <= slot_t3;
  end

  // stored, freed at completion, or replaced
  for (genvar i = 0; i < Slots; i++) begin : g_t3_outcome
    assign chk_t3_outcome[i] =
        (slot_valid[i] && (slot_marker[i] == chk_t3_seq_q) && !slot_t3_wanted[i] &&
         (slot_t3[i] == chk_t3_value_q)) ||
        (chk_t3_completes_q[i] && !slot_valid[i]) ||
        (chk_t3_replaced_q[i] && slot_valid[i] && (slot_seq[i] == chk_msg_seq_q));
    assign chk_t3_changed[i] = slot_valid[i] && (slot_t3[i] != chk_slot_t3_q[i]);
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  for (genvar i = 0; i < Slots; i++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        // an entry sits in the slot of its low sequence bits
        f_slot_index : assert (!slot_valid[i] || slot_seq[i][SlotWidth-1:0] == SlotWidth'(i));
      end
    end

    for (genvar j = i + 1; j < Slots; j++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          // at most one live entry per marker number
          f_one_owner :
          assert (!(slot_valid[i] && slot_valid[j] && slot_marker[i] == slot_marker[j]));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // an offered record stays until taken or flushed
      f_offer_kept : assert (!chk_offered_q || slave_top_ready || flush);
      // and does not change while offered
      f_record_held : assert (!(chk_offered_q && slave_top_ready) || chk_record == chk_record_q);
      // helpers
      f_entry_sane : assert (&chk_entry_sane);
      f_order_sane : assert (&chk_order_sane);
      // an entry with t1 carries that FOLLOW_UP's whole number
      f_record_seq : assert (&chk_t1_seq_ok);
      // and one with t4 that DELAY_RESP's, so the two agree on 16 bits
      f_resp_seq : assert (&chk_t4_seq_ok);
      f_pair_seq : assert (&chk_pair_ok);
      f_resp_counted : assert (!chk_resp_other || unknown_seq_count != '0);
      // no entry waits longer than the timeout limit
      f_timeout_limit : assert (&chk_age_ok);
      f_timer_sane : assert (&chk_timer_sane);
      // the checker's timeout count follows the timer
      f_timer_tied : assert (&chk_timer_tied);
      // an entry at its timeout is freed, and only an arrival reopens the slot
      f_timeout_frees : assert (&(~chk_timeout_now_q | ~slot_valid | chk_opened_q));
      // a DELAY_REQ stamp that finds its entry is stored as t3
      f_t3_taken : assert (&(~chk_t3_finds_q | chk_t3_outcome));
      // and no other stamp writes t3
      f_t3_once : assert (&(~chk_t3_changed | chk_t3_write_q));
      // SYNC stamp n and FOLLOW_UP n together give one entry and one DELAY_REQ
      f_same_cycle_entry : assert (!chk_same_q || chk_same_entry_ok);
      f_same_cycle_counts : assert (!chk_same_now || chk_same_counts_ok);
      // a DELAY_REQ is presented only for an entry that has none taken
      f_one_request : assert (!present_load || !chk_entry[present_slot].req_sent);
      // a held DELAY_REQ n taken as a new entry n opens belongs to that entry
      f_held_request : assert (!chk_adopt_hit || chk_adopt_ok);
      f_cover_held : cover (chk_offered_q && slave_top_ready && top_slave_take);
      f_cover_same_cycle : cover (chk_same_now && !slot_valid[chk_same_slot]);
      f_cover_same_cycle_reuse : cover (chk_same_now && slot_valid[chk_same_slot]);
      f_cover_same_cycle_entry : cover (chk_same_q && chk_same_entry_ok);
      f_cover_same_cycle_stale : cover (chk_same_q && chk_same_stale_q && chk_same_entry_ok);
      f_cover_held_request : cover (chk_adopt_hit);
      f_cover_resp_other : cover (chk_resp_other);
      f_cover_resp_first : cover (|(write1 & chk_has_t4));
      f_cover_t3_taken : cover (|chk_t3_finds);
      f_cover_t3_at_timeout : cover (|(chk_t3_match & chk_timeout_now));
    end
  end
`else
  for (genvar i = 0; i < Slots; i++) begin : g_slot
    a_slot_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[i] |-> slot_seq[i][SlotWidth-1:0] == SlotWidth'(i));

    for (genvar j = i + 1; j < Slots; j++) begin : g_pair
      a_one_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_valid[i] && slot_valid[j] && (slot_marker[i] == slot_marker[j])));
    end
  end

  a_offer_kept :
  assert property (@(posedge clk) disable iff (!rst_n) chk_offered_q |-> slave_top_ready || flush);

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_offered_q && slave_top_ready |-> chk_record == chk_record_q);

  a_entry_sane :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_entry_sane);

  a_order_sane :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_order_sane);

  a_record_seq :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_t1_seq_ok);

  a_resp_seq :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_t4_seq_ok);

  a_pair_seq :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_pair_ok);

  a_resp_counted :
  assert property (@(posedge clk) disable iff (!rst_n) chk_resp_other |-> unknown_seq_count != '0);

  a_timeout_limit :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_age_ok);

  a_timer_sane :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_timer_sane);

  a_timer_tied :
  assert property (@(posedge clk) disable iff (!rst_n) &chk_timer_tied);

  a_same_cycle_entry :
  assert property (@(posedge clk) disable iff (!rst_n) chk_same_q |-> chk_same_entry_ok);

  a_same_cycle_counts :
  assert property (@(posedge clk) disable iff (!rst_n) chk_same_now |-> chk_same_counts_ok);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    present_load |-> !chk_entry[present_slot].req_sent);

  a_held_request :
  assert property (@(posedge clk) disable iff (!rst_n) chk_adopt_hit |-> chk_adopt_ok);

  c_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) chk_same_now);

  c_held_request :
  cover property (@(posedge clk) disable iff (!rst_n) chk_adopt_hit);

  c_resp_other :
  cover property (@(posedge clk) disable iff (!rst_n) chk_resp_other);

  c_resp_first :
  cover property (@(posedge clk) disable iff (!rst_n) |(write1 & chk_has_t4));
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_xchg_slave wtt_xchg_slave_props #(
    .Slots        (Slots),
    .CountNumWidth(CountNumWidth),
    .TimerWidth   (TimerWidth),
    .TimeoutLimit (TimeoutLimit)
) u_slave_props (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .top_slave_run           (top_slave_run),
    .top_slave_stepped       (top_slave_stepped),
    .tb_slave_epoch          (tb_slave_epoch),
    .regs_slave_timeout      (regs_slave_timeout),
    .merger_slave_stamp_valid(merger_slave_stamp_valid),
    .merger_slave_stamp      (merger_slave_stamp),
    .framer_slave_msg_valid  (framer_slave_msg_valid),
    .framer_slave_msg        (framer_slave_msg),
    .slave_framer_req_valid  (slave_framer_req_valid),
    .slave_framer_req_seq    (slave_framer_req.seq),
    .framer_slave_req_ready  (framer_slave_req_ready),
    .stamp1_q                (stamp1_q),
    .stamp2_q                (stamp2_q),
    .unknown_seq_count       (unknown_seq_count),
    .slot_reuse_count        (slot_reuse_count),
    .write1                  (write1),
    .write4                  (write4),
    .timer_q                 (timer_q),
    .flush                   (flush),
    .slot_valid              (slot_valid),
    .slot_seq                (slot_seq),
    .entry_q                 (entry_q),
    .older_q                 (older_q),
    .opened                  (opened),
    .ready                   (ready),
    .present_load            (present_load),
    .present_slot            (present_slot),
    .slave_top_ready         (slave_top_ready),
    .top_slave_take          (top_slave_take),
    .slave_top_seq           (slave_top_seq),
    .slave_top_local_epoch   (slave_top_local_epoch),
    .slave_top_remote_epoch  (slave_top_remote_epoch),
    .slave_top_coarse        (slave_top_coarse),
    .slave_top_t1            (slave_top_t1),
    .slave_top_t2            (slave_top_t2),
    .slave_top_t3            (slave_top_t3),
    .slave_top_t4            (slave_top_t4),
    .framer_slave_stamp_valid(framer_slave_stamp_valid),
    .framer_slave_stamp      (framer_slave_stamp),
    .oldest                  (oldest),
    .take                    (take),
    .slot_t3_wanted          (slot_t3_wanted),
    .slot_t3                 (slot_t3)
);
