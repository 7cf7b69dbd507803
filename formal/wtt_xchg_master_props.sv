// =============================================================================
// wtt_xchg_master_props.sv : master response queue order and drop properties
// =============================================================================

module wtt_xchg_master_props
  import wtt_pkg::*;
#(
    parameter int unsigned CountNumWidth = 3,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned RawWidth = 16 + EpochWidth + 1 + TimeWidth
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 top_master_run,
    input logic                                                 merger_master_stamp_valid,
    input wtt_rx_stamp_t                                        merger_master_stamp,
    input logic                                                 master_framer_req_valid,
    input wtt_kind_e                                            master_framer_req_kind,
    input logic          [                  15:0]               master_framer_req_seq,
    input logic          [        EpochWidth-1:0]               master_framer_req_epoch,
    input logic                                                 master_framer_req_coarse,
    input logic          [     CountNumWidth-1:0]               master_top_resp_drop,
    input logic                                                 master_top_unknown_seq,
    input logic                                                 load_follow,
    input logic                                                 load_resp,
    input logic                                                 follow_valid_q,
    input logic                                                 started_q,
    input logic          [                  15:0]               sent_seq_q,
    input logic                                                 was_run_q,
    input logic          [                   2:0]               adjust_q,
    input logic          [$clog2(QueueDepth)-1:0]               queue_write_q,
    input logic          [$clog2(QueueDepth)-1:0]               queue_read_q,
    input logic          [  $clog2(QueueDepth):0]               queue_count_q,
    input logic          [        QueueDepth-1:0][RawWidth-1:0] queue_word_q
);

  // verilator lint_off SYNCASYNCNET

  localparam int unsigned IndexWidth = $clog2(QueueDepth);
  localparam int unsigned LevelWidth = IndexWidth + 1;
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(QueueDepth);
  localparam logic [2:0] AdjustIdle = 3'd0;

  // Identity of one response: sequence number, epoch and coarse flag, the
  // leading fields of a queue word
  localparam int unsigned IdentityWidth = 16 + EpochWidth + 1;

  typedef logic [IdentityWidth-1:0] chk_identity_t;

  // ===========================================================================
  // Port state seen from the ports
  // ===========================================================================

  // The first SYNC after reset is presented in the cycle after it is loaded,
  // which is when a DELAY_REQ stamp starts to count as taken.
  logic chk_started_q;
  logic chk_started;
  logic chk_req_valid_q;
  logic chk_run_q;
  logic chk_presented;
  logic chk_run_fell;

  assign chk_started = chk_started_q ||
      (master_framer_req_valid && (master_framer_req_kind == KIND_SYNC));
  assign chk_presented = master_framer_req_valid && !chk_req_valid_q;
  assign chk_run_fell = chk_run_q && !top_master_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_started_q   <= 1'b0;
      chk_req_valid_q <= 1'b0;
      chk_run_q       <= 1'b0;
    end else begin
      chk_started_q   <= chk_started;
      chk_req_valid_q <= master_framer_req_valid;
      chk_run_q       <= top_master_run;
    end
  end

  // ===========================================================================
  // Last SYNC sent and the DELAY_REQ number extended against it
  // ===========================================================================

  localparam int unsigned MarkerWidth = MarkerSeqWidth;

  logic [15:0] chk_last_sync_q;
  logic [15:0] chk_last_sync;
  logic [15:0] chk_extended;

  assign chk_last_sync = (chk_presented && (master_framer_req_kind == KIND_SYNC)) ?
      master_framer_req_seq : chk_last_sync_q;
  // A SYNC is sent from the cycle in which it is presented.
  assign chk_extended = chk_last_sync -
      16'(MarkerWidth'(chk_last_sync[MarkerWidth-1:0] - merger_master_stamp.seq));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_sync_q <= '0;
    end else begin
      chk_last_sync_q <= chk_last_sync;
    end
  end

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  logic                           chk_stamp;
  logic                           chk_push;
  logic                           chk_full_drop;
  logic          [LevelWidth-1:0] chk_level_q;
  chk_identity_t                  chk_stamp_identity;

  assign chk_stamp = top_master_run && chk_started && merger_master_stamp_valid &&
      (merger_master_stamp.kind == KIND_DELAY_REQ);
  assign chk_push = chk_stamp && (chk_level_q != LevelFull);
  assign chk_full_drop = chk_stamp && (chk_level_q == LevelFull);
  assign chk_stamp_identity = {
    chk_extended, merger_master_stamp.stamp.epoch, merger_master_stamp.coarse
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_level_q <= '0;
    end else if (!top_master_run) begin
      chk_level_q <= '0;
    end else begin
      chk_level_q <= chk_level_q + LevelWidth'(chk_push) - LevelWidth'(load_resp);
    end
  end

  // message loaded and not yet presented
  logic chk_adjusting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_adjusting_q <= 1'b0;
    end else if (!top_master_run || chk_presented) begin
      chk_adjusting_q <= 1'b0;
    end else if (load_follow || load_resp) begin
      chk_adjusting_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Drop counts
  // ===========================================================================

  // A stop drops the queued responses, a held FOLLOW_UP and the message being
  // adjusted. Each drop of a cycle is reported as a number in the next cycle.
  logic [CountNumWidth-1:0] chk_drops;
  logic [CountNumWidth-1:0] chk_drops_q;
  logic                     chk_unknown_q;

  assign chk_drops = CountNumWidth'(chk_full_drop) + (chk_run_fell ?
      CountNumWidth'(chk_level_q) + CountNumWidth'(follow_valid_q) +
      CountNumWidth'(chk_adjusting_q && !chk_presented) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_drops_q   <= '0;
      chk_unknown_q <= 1'b0;
    end else begin
      chk_drops_q <= chk_drops;
      chk_unknown_q <= top_master_run && !chk_started && merger_master_stamp_valid &&
          (merger_master_stamp.kind == KIND_DELAY_REQ);
    end
  end

  // ===========================================================================
  // One watched stamp, chosen freely among the queued ones
  // ===========================================================================

  logic                             chk_pick;
  logic                             chk_watch_q;
  logic                             chk_watch_loaded_q;
  chk_identity_t                    chk_watch_identity_q;
  logic            [LevelWidth-1:0] chk_watch_ahead_q;
  logic                             chk_watch_out;
  logic                             chk_watch_behind_q;
  wtt_marker_seq_t                  chk_watch_marker_q;
  logic            [          15:0] chk_watch_last_q;
  logic            [          15:0] chk_watch_below;
  logic                             chk_extension_ok;
  logic                             chk_watch_extended;
  logic                             chk_watch_present;
  chk_identity_t                    chk_presented_identity;
  logic                             chk_presented_ok;

`ifdef FORMAL
  (* anyseq *) logic formal_pick;
  assign chk_pick = formal_pick;
`else
  logic chk_pick_q;

  always_ff @(posedge clk) begin
    chk_pick_q <= 1'($urandom);
  end

  assign chk_pick = chk_pick_q;
`endif

  assign chk_watch_out = chk_watch_q && load_resp && (chk_watch_ahead_q == '0);
  assign chk_watch_present = chk_watch_loaded_q && chk_presented;
  assign chk_presented_identity = {
    master_framer_req_seq, master_framer_req_epoch, master_framer_req_coarse
  };
  assign chk_presented_ok = (master_framer_req_kind == KIND_DELAY_RESP) &&
      (chk_presented_identity == chk_watch_identity_q);

  // The DELAY_RESP keeps the DELAY_REQ's low byte and lies at most 255 below
  // the last SYNC sent when the DELAY_REQ arrived.
  assign chk_watch_below = chk_watch_last_q - master_framer_req_seq;
  assign chk_watch_extended = !(chk_watch_q || chk_watch_loaded_q) ||
      (chk_watch_identity_q[IdentityWidth-1-:16] == chk_watch_last_q -
       16'(MarkerWidth'(chk_watch_last_q[MarkerWidth-1:0] - chk_watch_marker_q)));
  assign chk_extension_ok = (master_framer_req_seq[MarkerWidth-1:0] == chk_watch_marker_q) &&
      (chk_watch_below < 16'd256);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_watch_q          <= 1'b0;
      chk_watch_loaded_q   <= 1'b0;
      chk_watch_identity_q <= '0;
      chk_watch_ahead_q    <= '0;
      chk_watch_behind_q   <= 1'b0;
      chk_watch_marker_q   <= '0;
      chk_watch_last_q     <= '0;
    end else if (!top_master_run) begin
      chk_watch_q        <= 1'b0;
      chk_watch_loaded_q <= 1'b0;
    end else if (chk_watch_q) begin
      if (chk_watch_out) begin
        chk_watch_q        <= 1'b0;
        chk_watch_loaded_q <= 1'b1;
      end else if (load_resp) begin
        chk_watch_ahead_q <= chk_watch_ahead_q - 1'b1;
      end
    end else if (chk_watch_loaded_q) begin
      if (chk_presented) begin
        chk_watch_loaded_q <= 1'b0;
      end
    end else if (chk_push && chk_pick) begin
      chk_watch_q          <= 1'b1;
      chk_watch_identity_q <= chk_stamp_identity;
      chk_watch_ahead_q    <= chk_level_q - LevelWidth'(load_resp);
      chk_watch_behind_q   <= (chk_level_q - LevelWidth'(load_resp)) != '0;
      chk_watch_marker_q   <= merger_master_stamp.seq;
      chk_watch_last_q     <= chk_last_sync;
    end
  end

  // Helper invariants locate the watched stamp in the queue and in the request
  // register, which makes the proof inductive.
  chk_identity_t chk_watch_stored;
  chk_identity_t chk_loaded_identity;
  logic          chk_watch_in_request;
  logic          chk_adjusting;

  assign chk_watch_stored = queue_word_q[IndexWidth'(queue_read_q+IndexWidth'(chk_watch_ahead_q))][RawWidth-1-:IdentityWidth];
  assign chk_loaded_identity = chk_presented_identity;
  assign chk_adjusting = (adjust_q != AdjustIdle) || (chk_adjusting_q && chk_presented);
  assign chk_watch_in_request = (adjust_q != AdjustIdle) && !master_framer_req_valid &&
      (master_framer_req_kind == KIND_DELAY_RESP) &&
      (chk_loaded_identity == chk_watch_identity_q);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      // the watched response is presented in its turn, as it arrived
      f_order : assert (!chk_watch_present || chk_presented_ok);
      // its number is the DELAY_REQ's byte extended below the last SYNC
      f_resp_extension : assert (!chk_watch_present || chk_extension_ok);
      // the queue holds exactly the stamps taken and not yet loaded
      f_level : assert (queue_count_q == chk_level_q);
      f_load_needs_entry : assert (!load_resp || (chk_level_q != '0));
      // a message dropped at a stop never goes out
      f_present_while_run : assert (!chk_presented || chk_run_q);
      // a stamp at a full queue, and every response lost at a stop, is counted
      f_drop_count : assert (master_top_resp_drop == chk_drops_q);
      f_unknown_before_start : assert (master_top_unknown_seq == chk_unknown_q);
      // helpers
      f_level_max : assert (chk_level_q <= LevelFull);
      f_started : assert (started_q == chk_started);
      f_last_sent : assert (sent_seq_q == chk_last_sync);
      f_watch_extended : assert (chk_watch_extended);
      f_was_run : assert (was_run_q == chk_run_q);
      f_pointers : assert (IndexWidth'(queue_write_q - queue_read_q) == IndexWidth'(queue_count_q));
      f_watch_inside : assert (!chk_watch_q || (chk_watch_ahead_q < chk_level_q));
      f_watch_stored : assert (!chk_watch_q || (chk_watch_stored == chk_watch_identity_q));
      f_watch_loaded : assert (!chk_watch_loaded_q || chk_watch_in_request || chk_watch_present);
      f_adjusting : assert (chk_adjusting == chk_adjusting_q);
      // reachability
      f_cover_full_drop : cover (chk_full_drop && load_resp);
      f_cover_extension_wrap :
      cover (chk_watch_present && chk_watch_below != '0 &&
                                      (master_framer_req_seq[15:8] != chk_watch_last_q[15:8]));
      f_cover_watch_behind : cover (chk_watch_present && chk_watch_behind_q);
      f_cover_stop_drops : cover (chk_run_fell && (chk_level_q == LevelFull) && chk_adjusting_q);
    end
  end
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) chk_watch_present |-> chk_presented_ok);

  a_resp_extension :
  assert property (@(posedge clk) disable iff (!rst_n) chk_watch_present |-> chk_extension_ok);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q == chk_level_q);

  a_load_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) load_resp |-> chk_level_q != '0);

  a_present_while_run :
  assert property (@(posedge clk) disable iff (!rst_n) chk_presented |-> chk_run_q);

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) master_top_resp_drop == chk_drops_q);

  a_unknown_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) master_top_unknown_seq == chk_unknown_q);

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) chk_level_q <= LevelFull);

  a_started :
  assert property (@(posedge clk) disable iff (!rst_n) started_q == chk_started);

  a_last_sent :
  assert property (@(posedge clk) disable iff (!rst_n) sent_seq_q == chk_last_sync);

  a_watch_extended :
  assert property (@(posedge clk) disable iff (!rst_n) chk_watch_extended);

  a_was_run :
  assert property (@(posedge clk) disable iff (!rst_n) was_run_q == chk_run_q);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    IndexWidth'(queue_write_q - queue_read_q) == IndexWidth'(queue_count_q));

  a_watch_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_watch_q |-> chk_watch_ahead_q < chk_level_q);

  a_watch_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_watch_q |-> chk_watch_stored == chk_watch_identity_q);

  a_watch_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_watch_loaded_q |-> chk_watch_in_request || chk_watch_present);

  a_adjusting :
  assert property (@(posedge clk) disable iff (!rst_n) chk_adjusting == chk_adjusting_q);

  c_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) chk_full_drop);

  c_watch_behind :
  cover property (@(posedge clk) disable iff (!rst_n) chk_watch_present && chk_watch_behind_q);
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_xchg_master wtt_xchg_master_props #(
    .CountNumWidth(CountNumWidth)
) u_master_props (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .top_master_run           (top_master_run),
    .merger_master_stamp_valid(merger_master_stamp_valid),
    .merger_master_stamp      (merger_master_stamp),
    .master_framer_req_valid  (master_framer_req_valid),
    .master_framer_req_kind   (master_framer_req.kind),
    .master_framer_req_seq    (master_framer_req.seq),
    .master_framer_req_epoch  (master_framer_req.epoch),
    .master_framer_req_coarse (master_framer_req.flags[FlagCoarse]),
    .master_top_resp_drop     (master_top_resp_drop),
    .master_top_unknown_seq   (master_top_unknown_seq),
    .load_follow              (load_follow),
    .load_resp                (load_resp),
    .follow_valid_q           (follow_valid_q),
    .started_q                (started_q),
    .sent_seq_q               (sent_seq_q),
    .was_run_q                (was_run_q),
    .adjust_q                 (adjust_q),
    .queue_write_q            (queue_write_q),
    .queue_read_q             (queue_read_q),
    .queue_count_q            (queue_count_q),
    .queue_word_q             (u_resp_queue.mem_word_q)
);
