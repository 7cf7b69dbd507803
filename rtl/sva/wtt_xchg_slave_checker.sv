// =============================================================================
// wtt_xchg_slave_checker.sv : slave exchange table assertions
// =============================================================================

module wtt_xchg_slave_checker
  import wtt_pkg::*;
#(
    parameter int unsigned Slots = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        top_slave_run,
    input logic                        flush,
    input logic            [Slots-1:0] slot_valid,
    input logic            [Slots-1:0] slot_complete,
    input wtt_seq_t        [Slots-1:0] slot_seq,
    input wtt_time_t       [Slots-1:0] slot_t3,
    input logic            [Slots-1:0] slot_t3_wanted,
    input logic            [Slots-1:0] opened,
    input logic            [Slots-1:0] ready,
    input logic            [Slots-1:0] oldest,
    input logic                        take,
    input logic                        t3_event,
    input wtt_marker_seq_t             stamp_seq,
    input wtt_time_t                   stamp_value,
    input logic                        slave_framer_req_valid,
    input wtt_tx_req_t                 slave_framer_req,
    input logic                        framer_slave_req_ready
);

  localparam int unsigned SlotWidth = $clog2(Slots);

  wtt_marker_seq_t [Slots-1:0] slot_marker_seq;

  for (genvar i = 0; i < Slots; i++) begin : g_marker
    assign slot_marker_seq[i] = slot_seq[i][MarkerSeqWidth-1:0];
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

    // a DELAY_REQ stamp waited for by its entry is taken
    a_t3_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      t3_event && !flush && (stamp_seq[SlotWidth-1:0] == SlotWidth'(i)) && slot_valid[i] &&
      (slot_marker_seq[i] == stamp_seq) && slot_t3_wanted[i]
      |=> slot_valid[i] && (slot_t3[i] == $past(
        stamp_value
    )));

    // and never overwritten while its entry lives
    a_t3_once :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid[i] && $changed(
        slot_t3[i]
    ) |-> $past(
        opened[i]
    ) || $past(
        t3_event && (stamp_seq[SlotWidth-1:0] == SlotWidth'(i)) && slot_t3_wanted[i]
    ));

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

endmodule

bind wtt_xchg_slave wtt_xchg_slave_checker #(
    .Slots(Slots)
) u_slave_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .top_slave_run         (top_slave_run),
    .flush                 (flush),
    .slot_valid            (slot_valid),
    .slot_complete         (slot_complete),
    .slot_seq              (slot_seq),
    .slot_t3               (slot_t3),
    .slot_t3_wanted        (slot_t3_wanted),
    .opened                (opened),
    .ready                 (ready),
    .oldest                (oldest),
    .take                  (take),
    .t3_event              (t3_event),
    .stamp_seq             (framer_slave_stamp.seq),
    .stamp_value           (framer_slave_stamp.stamp.value),
    .slave_framer_req_valid(slave_framer_req_valid),
    .slave_framer_req      (slave_framer_req),
    .framer_slave_req_ready(framer_slave_req_ready)
);
