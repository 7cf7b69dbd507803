// =============================================================================
// wtt_xchg_slave_checker.sv : slave exchange table assertions
// =============================================================================

module wtt_xchg_slave_checker
  import wtt_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             top_slave_run,
    input logic                             top_slave_stepped,
    input logic            [EpochWidth-1:0] tb_slave_epoch,
    input logic            [          31:0] regs_slave_timeout,
    input logic                             merger_slave_stamp_valid,
    input wtt_kind_e                        sync_kind,
    input wtt_marker_seq_t                  sync_seq,
    input logic            [EpochWidth-1:0] sync_epoch,
    input logic                             framer_slave_msg_valid,
    input wtt_kind_e                        msg_kind,
    input wtt_seq_t                         msg_seq,
    input logic                             framer_slave_stamp_valid,
    input wtt_kind_e                        t3_kind,
    input wtt_marker_seq_t                  t3_seq,
    input wtt_stamp_t                       t3_stamp,
    input logic            [     Slots-1:0] slot_valid,
    input logic            [     Slots-1:0] slot_complete,
    input wtt_seq_t        [     Slots-1:0] slot_seq,
    input wtt_time_t       [     Slots-1:0] slot_t3,
    input logic            [     Slots-1:0] slot_t3_wanted,
    input logic            [     Slots-1:0] opened,
    input logic            [     Slots-1:0] ready,
    input logic            [     Slots-1:0] oldest,
    input logic                             take,
    input logic                             slave_framer_req_valid,
    input wtt_tx_req_t                      slave_framer_req,
    input logic                             framer_slave_req_ready
);

  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned AgeWidth = 20;
  localparam logic [31:0] TimeoutMax = 32'd983_040;

  function automatic logic seq_newer(input wtt_marker_seq_t a, input wtt_marker_seq_t b);
    wtt_marker_seq_t difference;
    difference = a - b;
    return (difference != '0) && !difference[MarkerSeqWidth-1];
  endfunction

  wtt_marker_seq_t [Slots-1:0] slot_marker_seq;

  for (genvar i = 0; i < Slots; i++) begin : g_marker
    assign slot_marker_seq[i] = slot_seq[i][MarkerSeqWidth-1:0];
  end

  // ===========================================================================
  // Arrivals of this cycle
  // ===========================================================================

  logic                            flush;
  logic                            sync_now;
  logic                            t3_now;
  logic                            follow_now;
  logic                            resp_now;
  logic            [SlotWidth-1:0] sync_slot;
  logic            [SlotWidth-1:0] t3_slot;
  logic            [SlotWidth-1:0] msg_slot;
  wtt_marker_seq_t                 msg_marker_seq;

  assign flush = top_slave_stepped || !top_slave_run;
  assign sync_now = top_slave_run && merger_slave_stamp_valid && (sync_kind == KIND_SYNC) &&
      (sync_epoch == tb_slave_epoch);
  assign t3_now = top_slave_run && framer_slave_stamp_valid && (t3_kind == KIND_DELAY_REQ) &&
      (t3_stamp.epoch == tb_slave_epoch);
  assign follow_now = top_slave_run && framer_slave_msg_valid && (msg_kind == KIND_FOLLOW_UP);
  assign resp_now = top_slave_run && framer_slave_msg_valid && (msg_kind == KIND_DELAY_RESP);

  assign sync_slot = sync_seq[SlotWidth-1:0];
  assign t3_slot = t3_seq[SlotWidth-1:0];
  assign msg_slot = msg_seq[SlotWidth-1:0];
  assign msg_marker_seq = msg_seq[MarkerSeqWidth-1:0];

  // ===========================================================================
  // Entry timeout
  // ===========================================================================

  // Cycles since the open, against XCHG_TIMEOUT of the open cycle
  logic [AgeWidth-1:0]               timeout_open;
  logic [   Slots-1:0][AgeWidth-1:0] age_q;
  logic [   Slots-1:0][AgeWidth-1:0] timeout_q;
  logic [   Slots-1:0]               timeout_now;

  always_comb begin
    if (regs_slave_timeout == '0) begin
      timeout_open = AgeWidth'(1);
    end else if (regs_slave_timeout > TimeoutMax) begin
      timeout_open = TimeoutMax[AgeWidth-1:0];
    end else begin
      timeout_open = regs_slave_timeout[AgeWidth-1:0];
    end
  end

  for (genvar i = 0; i < Slots; i++) begin : g_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[i]     <= '0;
        timeout_q[i] <= '0;
      end else if (opened[i]) begin
        age_q[i]     <= AgeWidth'(1);
        timeout_q[i] <= timeout_open;
      end else if (age_q[i] != '1) begin
        age_q[i] <= age_q[i] + 1'b1;
      end
    end

    assign timeout_now[i] = slot_valid[i] && !ready[i] && (age_q[i] == timeout_q[i]);
  end

  // ===========================================================================
  // Table steps before the DELAY_REQ stamp
  // ===========================================================================

  // Flush, timeout, dispatch and a newer SYNC stamp each free the entry
  // before the DELAY_REQ stamp is applied, so the stamp then finds no entry.
  logic [Slots-1:0] sync_newer;
  logic [Slots-1:0] sync_claim;
  logic [Slots-1:0] freed_before_t3;
  logic [Slots-1:0] t3_match;
  logic [Slots-1:0] t3_finds;
  logic             follow_newer;
  logic [Slots-1:0] t3_completes;
  logic [Slots-1:0] t3_replaced;

  assign follow_newer = seq_newer(msg_marker_seq, t3_seq);

  for (genvar i = 0; i < Slots; i++) begin : g_step
    assign sync_newer[i] = seq_newer(sync_seq, slot_marker_seq[i]);
    assign sync_claim[i] = sync_now && (sync_slot == SlotWidth'(i)) && slot_valid[i] &&
        !ready[i] && sync_newer[i];
    assign freed_before_t3[i] = flush || timeout_now[i] || (take && oldest[i]) || sync_claim[i];

    // entry of the stamp's number, DELAY_REQ taken, no t3 yet
    assign t3_match[i] = t3_now && (t3_slot == SlotWidth'(i)) && slot_t3_wanted[i] &&
        (slot_marker_seq[i] == t3_seq);
    assign t3_finds[i] = t3_match[i] && !freed_before_t3[i];

    // A DELAY_RESP of the stamp's number can still free the entry at
    // completion (unequal epochs), and a newer FOLLOW_UP can replace it.
    assign t3_completes[i] = resp_now && (msg_slot == SlotWidth'(i)) && (msg_marker_seq == t3_seq);
    assign t3_replaced[i] = follow_now && (msg_slot == SlotWidth'(i)) && follow_newer;
  end

  // ===========================================================================
  // Outcome in the next cycle
  // ===========================================================================

  logic            [Slots-1:0] opened_q;
  logic            [Slots-1:0] t3_write_q;
  logic            [Slots-1:0] t3_completes_q;
  logic            [Slots-1:0] t3_replaced_q;
  wtt_marker_seq_t             t3_seq_q;
  wtt_time_t                   t3_value_q;
  wtt_seq_t                    msg_seq_q;
  logic            [Slots-1:0] t3_outcome;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q       <= '0;
      t3_write_q     <= '0;
      t3_completes_q <= '0;
      t3_replaced_q  <= '0;
      t3_seq_q       <= '0;
      t3_value_q     <= '0;
      msg_seq_q      <= '0;
    end else begin
      opened_q       <= opened;
      t3_write_q     <= opened | t3_finds;
      t3_completes_q <= t3_completes;
      t3_replaced_q  <= t3_replaced;
      t3_seq_q       <= t3_seq;
      t3_value_q     <= t3_stamp.value;
      msg_seq_q      <= msg_seq;
    end
  end

  // stored, freed at completion, or replaced
  for (genvar i = 0; i < Slots; i++) begin : g_outcome
    assign t3_outcome[i] =
        (slot_valid[i] && (slot_marker_seq[i] == t3_seq_q) && !slot_t3_wanted[i] &&
         (slot_t3[i] == t3_value_q)) ||
        (t3_completes_q[i] && !slot_valid[i]) ||
        (t3_replaced_q[i] && slot_valid[i] && (slot_seq[i] == msg_seq_q));
  end

  // ===========================================================================
  // Table invariants
  // ===========================================================================

  for (genvar i = 0; i < Slots; i++) begin : g_slot

    // direct indexing by the low sequence bits
    a_slot_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[i] |-> slot_seq[i][SlotWidth-1:0] == SlotWidth'(i));

    for (genvar j = i + 1; j < Slots; j++) begin : g_pair
      a_one_entry_per_seq :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(slot_valid[i] && slot_valid[j] && (slot_marker_seq[i] == slot_marker_seq[j])));
    end

    // complete means ready, in the same cycle
    a_complete_is_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid[i] && slot_complete[i] |-> ready[i]);

    a_ready_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      ready[i] |-> slot_valid[i] && slot_complete[i]);

    // an entry at its timeout is freed, and only an arrival can reopen the slot
    a_timeout_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
      timeout_now[i] |=> !slot_valid[i] || opened_q[i]);

    // a DELAY_REQ stamp that finds its entry is stored as t3
    a_t3_taken :
    assert property (@(posedge clk) disable iff (!rst_n) t3_finds[i] |=> t3_outcome[i]);

    // and no other stamp writes t3
    a_t3_once :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[i] && $changed(
        slot_t3[i]
    ) |-> t3_write_q[i]);

    // a ready entry is frozen until it leaves
    a_ready_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
      ready[i] && !flush && !(take && oldest[i])
      |=> ready[i] && $stable(
        slot_seq[i]
    ) && $stable(
        slot_t3[i]
    ));

    a_flush_empties :
    assert property (@(posedge clk) disable iff (!rst_n) !top_slave_run |=> !slot_valid[i]);
  end

  // ===========================================================================
  // Completion order and dispatch
  // ===========================================================================

  a_one_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (|ready) |-> $onehot(oldest));

  a_take_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (|ready) && !flush);

  // ===========================================================================
  // DELAY_REQ handshake: held until taken, never withdrawn
  // ===========================================================================

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_framer_req_valid && !framer_slave_req_ready
    |=> slave_framer_req_valid && $stable(
      slave_framer_req
  ));

  c_two_ready :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(ready) >= 2);

  c_t3_at_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) |(t3_match & timeout_now));

endmodule

bind wtt_xchg_slave wtt_xchg_slave_checker #(
    .Slots(Slots)
) u_slave_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .top_slave_run           (top_slave_run),
    .top_slave_stepped       (top_slave_stepped),
    .tb_slave_epoch          (tb_slave_epoch),
    .regs_slave_timeout      (regs_slave_timeout),
    .merger_slave_stamp_valid(merger_slave_stamp_valid),
    .sync_kind               (merger_slave_stamp.kind),
    .sync_seq                (merger_slave_stamp.seq),
    .sync_epoch              (merger_slave_stamp.stamp.epoch),
    .framer_slave_msg_valid  (framer_slave_msg_valid),
    .msg_kind                (framer_slave_msg.kind),
    .msg_seq                 (framer_slave_msg.seq),
    .framer_slave_stamp_valid(framer_slave_stamp_valid),
    .t3_kind                 (framer_slave_stamp.kind),
    .t3_seq                  (framer_slave_stamp.seq),
    .t3_stamp                (framer_slave_stamp.stamp),
    .slot_valid              (slot_valid),
    .slot_complete           (slot_complete),
    .slot_seq                (slot_seq),
    .slot_t3                 (slot_t3),
    .slot_t3_wanted          (slot_t3_wanted),
    .opened                  (opened),
    .ready                   (ready),
    .oldest                  (oldest),
    .take                    (take),
    .slave_framer_req_valid  (slave_framer_req_valid),
    .slave_framer_req        (slave_framer_req),
    .framer_slave_req_ready  (framer_slave_req_ready)
);
