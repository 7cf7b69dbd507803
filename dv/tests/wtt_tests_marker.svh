// =============================================================================
// wtt_tests_marker.svh : marker protection tests by name
// =============================================================================

  localparam int unsigned CountMarkerRefused = 12;
  localparam int unsigned MkCounts = 13;
  localparam real MkMatchLsb = 20.0 * 65536.0;  // 20 ns
  localparam longint MkInterval = 64'd16384;

  // ===========================================================================
  // Link model access, port 0 (id 0 master to slave, 1 back)
  // ===========================================================================

  function automatic int mk_ninst(int unsigned id);
    return (id == 0) ? g_link[0].u_ms.insts.size() : g_link[0].u_sm.insts.size();
  endfunction

  function automatic mark_inst_t mk_inst(int unsigned id, int i);
    return (id == 0) ? g_link[0].u_ms.insts[i] : g_link[0].u_sm.insts[i];
  endfunction

  function automatic int mk_nmsg(int unsigned id);
    return (id == 0) ? g_link[0].u_ms.msgs_sent.size() : g_link[0].u_sm.msgs_sent.size();
  endfunction

  function automatic msg_log_t mk_msg(int unsigned id, int i);
    return (id == 0) ? g_link[0].u_ms.msgs_sent[i] : g_link[0].u_sm.msgs_sent[i];
  endfunction

  function automatic int mk_nedit(int unsigned id);
    return (id == 0) ? g_link[0].u_ms.edits_done.size() : g_link[0].u_sm.edits_done.size();
  endfunction

  function automatic edit_log_t mk_edit(int unsigned id, int i);
    return (id == 0) ? g_link[0].u_ms.edits_done[i] : g_link[0].u_sm.edits_done[i];
  endfunction

  function automatic int mk_rules_left(int unsigned id);
    return (id == 0) ? g_link[0].u_ms.edit_rules.size() : g_link[0].u_sm.edit_rules.size();
  endfunction

  function automatic void mk_arm(int unsigned id, edit_target_e target, int char_index,
                                 edit_mode_e mode, logic [7:0] value, int seq = -1,
                                 logic [7:0] type_code = 8'h00,
                                 wtt_kind_e msg_kind = KIND_FOLLOW_UP, int msg_word = 0);
    if (id == 0) begin
      g_link[0].u_ms.arm_edit(target, char_index, mode, value, seq, 0, type_code, msg_kind,
                              msg_word);
    end else begin
      g_link[0].u_sm.arm_edit(target, char_index, mode, value, seq, 0, type_code, msg_kind,
                              msg_word);
    end
  endfunction

  // Number of the last SYNC sent by the master, 8 and 16 bits
  function automatic logic [15:0] mk_last_sync16();
    return 16'(g_link[0].u_ms.last_sync16);
  endfunction

  task automatic mk_read_counts(bit slave_node, output int unsigned c[MkCounts]);
    /*verilator no_inline_task*/
    logic [31:0] value;
    for (int unsigned j = 0; j < MkCounts; j++) begin
      if (slave_node) u_s.u_apb.read_count(0, j, value);
      else u_m.u_apb.read_count(0, j, value);
      c[j] = value;
    end
  endtask

  function automatic string mk_count_name(int unsigned j);
    case (j)
      0: return "exchange_ok";
      1: return "resp_drop";
      2: return "freed";
      3: return "slot_reuse";
      4: return "rtt_bad";
      5: return "epoch_bad";
      6: return "timeout";
      7: return "unknown_seq";
      8: return "event_drop";
      9: return "msg_bad";
      10: return "code_error";
      11: return "link_down";
      default: return "marker_refused";
    endcase
  endfunction

  function automatic void mk_delta(string who, int unsigned j, int unsigned count_old,
                                   int unsigned count_new, int unsigned expected);
    if (count_new - count_old != expected) begin
      fail($sformatf("%s %s rose by %0d, expected %0d", who, mk_count_name(j),
                     count_new - count_old, expected));
    end
  endfunction

  // ===========================================================================
  // Record judge: the link model's own account of what was sent
  // ===========================================================================

  bit          mk_judge_on;
  int unsigned mk_judged;
  int unsigned mk_judge_fails;

  initial begin
    mk_judge_on = 1'b0;
    mk_judged = 0;
    mk_judge_fails = 0;
  end

  // Nearest arrival of a sent marker to a receive timestamp, on the
  // receiving node's time scale; -1 when none lies within MkMatchLsb
  function automatic int mk_by_arrival(int unsigned id, wtt_kind_e kind, wtt_time_t t,
                                       logic [7:0] epoch, longint fixed_lsb);
    real        best;
    real        err;
    wide_t      base;
    real        frac;
    int         found;
    mark_inst_t m;
    bit         ok;
    best  = MkMatchLsb;
    found = -1;
    for (int i = mk_ninst(id) - 1; i >= 0 && i >= mk_ninst(id) - 64; i--) begin
      m = mk_inst(id, i);
      if (m.kind != kind || m.rx_fs < 0) continue;
      if (id == 0) ok = u_s.u_true.true_at_epoch(m.rx_fs, epoch, base, frac);
      else ok = u_m.u_true.true_at_epoch(m.rx_fs, epoch, base, frac);
      if (!ok) continue;
      err = absr(real'(to_lsb(t) + wide_t'(fixed_lsb) - base) - frac);
      if (err < best) begin
        best  = err;
        found = i;
      end
    end
    return found;
  endfunction

  function automatic int mk_by_stamp(int unsigned id, wtt_kind_e kind, wtt_time_t t,
                                     logic [7:0] epoch, longint fixed_lsb);
    mark_inst_t m;
    for (int i = mk_ninst(id) - 1; i >= 0; i--) begin
      m = mk_inst(id, i);
      if (m.kind == kind && m.tx_stamp.epoch == epoch &&
          add_lsb(m.tx_stamp.value, wide_t'(fixed_lsb)) == t) return i;
    end
    return -1;
  endfunction

  function automatic void mk_judge_fail(string msg);
    mk_judge_fails++;
    fail(msg);
  endfunction

  // t1 and t2 must come from one SYNC, t3 and t4 from one DELAY_REQ, and that
  // DELAY_REQ must be the first one of the SYNC's number sent after the SYNC
  // arrived. Markers changed on the link must give no timestamp.
  function automatic void mk_judge(wtt_xrec_t r);
    int         s1;
    int         s2;
    int         d3;
    int         d4;
    mark_inst_t sync;
    mark_inst_t req;
    mark_inst_t m;
    mk_judged++;
    s1 = mk_by_stamp(0, KIND_SYNC, r.t1, r.remote_epoch, longint'(cal_m[0].tx_fixed));
    s2 = mk_by_arrival(0, KIND_SYNC, r.t2, r.local_epoch, 0);
    d3 = mk_by_stamp(1, KIND_DELAY_REQ, r.t3, r.local_epoch, 0);
    d4 = mk_by_arrival(1, KIND_DELAY_REQ, r.t4, r.remote_epoch, longint'(cal_m[0].rx_fixed));
    if (s1 < 0 || s2 < 0 || d3 < 0 || d4 < 0) begin
      mk_judge_fail($sformatf("record seq %0d: no sent marker for %s%s%s%s", r.seq,
                              (s1 < 0) ? "t1 " : "", (s2 < 0) ? "t2 " : "",
                              (d3 < 0) ? "t3 " : "", (d4 < 0) ? "t4" : ""));
      return;
    end
    sync = mk_inst(0, s1);
    req  = mk_inst(1, d3);
    if (s1 != s2) begin
      m = mk_inst(0, s2);
      mk_judge_fail($sformatf("record seq %0d mixes SYNC %0d (t1) with SYNC %0d (t2)", r.seq,
                              sync.seq16, m.seq16));
    end
    if (d3 != d4) begin
      m = mk_inst(1, d4);
      mk_judge_fail($sformatf("record seq %0d mixes DELAY_REQ %0d (t3) with DELAY_REQ %0d (t4)",
                              r.seq, req.seq16, m.seq16));
    end
    if (mk_inst(0, s2).edited || mk_inst(1, d4).edited) begin
      mk_judge_fail($sformatf("record seq %0d: a timestamp of a marker changed on the link",
                              r.seq));
    end
    if (req.seq != sync.seq || req.tx_fs < sync.rx_fs) begin
      mk_judge_fail($sformatf("record seq %0d: DELAY_REQ %0d sent at %0t does not answer SYNC %0d",
                              r.seq, req.seq, req.tx_fs, sync.seq));
    end
    for (int i = d3 - 1; i >= 0; i--) begin
      m = mk_inst(1, i);
      if (m.tx_fs < sync.rx_fs) break;
      if (m.kind == KIND_DELAY_REQ && m.seq == sync.seq) begin
        mk_judge_fail($sformatf("record seq %0d: t3 is not from the first DELAY_REQ %0d", r.seq,
                                sync.seq));
        break;
      end
    end
    if (r.seq != sync.seq16) begin
      mk_judge_fail($sformatf("record seq %0d: its SYNC was sent as number %0d", r.seq,
                              sync.seq16));
    end
  endfunction

  always @(posedge clk_s) begin
    if (mk_judge_on && u_s.rec_valid && u_s.rst_n) mk_judge(u_s.rec);
  end

  // ===========================================================================
  // Master transmit port: header and info word adjacent
  // ===========================================================================

  logic [15:0] mk_tx_first;
  logic        mk_tx_first_k;
  bit          mk_tx_phase;
  logic [31:0] mk_tx_prev;
  longint      mk_tx_sync_fs;
  bit          mk_tx_skipped;
  bit          mk_tx_idle_pending;
  int unsigned mk_headers;
  int unsigned mk_headers_offered;
  int unsigned mk_header_errors;

  initial begin
    mk_tx_phase        = 1'b0;
    mk_tx_first        = '0;
    mk_tx_first_k      = 1'b0;
    mk_tx_prev         = '0;
    mk_tx_sync_fs      = 0;
    mk_tx_skipped      = 1'b0;
    mk_tx_idle_pending = 1'b0;
    mk_headers         = 0;
    mk_headers_offered = 0;
    mk_header_errors   = 0;
  end

  function automatic bit mk_word_idle(logic [31:0] w);
    return w == {IdleByte3, IdleByte2, IdleByte1, CharK28p5};
  endfunction

  // A fill slot is offered when an IDLE word leaves with a non-fill word
  // right behind it while a FOLLOW_UP is owed (from 12 cycles after the SYNC)
  function automatic void mk_tx_word(logic [31:0] w, bit has_k);
    logic [7:0] type_code;
    type_code = w[15:8];
    if (mk_tx_prev[7:0] == CharK28p5 && ref_is_header(mk_tx_prev[15:8])) begin
      if (!(has_k && type_code == TypeMsgInfo)) begin
        mk_header_errors++;
        if (mk_judge_on) begin
          fail($sformatf("header %h left the master followed by %h, not its info word",
                         mk_tx_prev, w));
        end
      end
    end
    if (has_k && type_code == TypeSync) begin
      mk_tx_sync_fs = longint'($time);
      mk_tx_skipped = 1'b0;
      mk_tx_idle_pending = 1'b0;
    end else if (has_k && type_code == TypeFollowUp) begin
      mk_headers++;
      if (mk_tx_skipped) mk_headers_offered++;
      mk_tx_skipped = 1'b0;
      mk_tx_sync_fs = 0;
    end
    if (mk_tx_sync_fs != 0 && longint'($time) - mk_tx_sync_fs > 12 * PeriodFs) begin
      if (mk_tx_idle_pending && !mk_word_idle(w) && !(has_k && ref_is_core(type_code))) begin
        mk_tx_skipped = 1'b1;
      end
      mk_tx_idle_pending = mk_word_idle(w);
    end
    mk_tx_prev = has_k ? w : 32'h0;
  endfunction

  always @(posedge clk_m) begin
    if (pcs_tx_k_m[0][0] && pcs_tx_data_m[0][7:0] == CharK28p5) mk_tx_phase = 1'b0;
    if (!mk_tx_phase) begin
      mk_tx_first = pcs_tx_data_m[0];
      mk_tx_first_k = pcs_tx_k_m[0][0];
      mk_tx_phase = 1'b1;
    end else begin
      mk_tx_word({pcs_tx_data_m[0], mk_tx_first}, mk_tx_first_k && mk_tx_first[7:0] == CharK28p5);
      mk_tx_phase = 1'b0;
    end
  end

  // ===========================================================================
  // Common steps
  // ===========================================================================

  task automatic mk_setup(longint fiber_fs, logic [31:0] timeout, longint watchdog);
    /*verilator no_inline_task*/
    watchdog_cycles = watchdog;
    quiet_clocks();
    xchg_timeout_cycles = timeout;
    bring_up(0, fiber_fs, fiber_fs);
    mk_judge_on = 1'b1;
    wait_recs(2, 200_000 + 2 * longint'(timeout));
  endtask

  task automatic mk_wait_edits(int unsigned id, int count, longint limit, string what);
    /*verilator no_inline_task*/
    longint start;
    start = u_m.cycles;
    while (mk_nedit(id) < count) begin
      @(posedge clk_m);
      if (u_m.cycles - start > limit) begin
        fail($sformatf("%s was never sent", what));
        return;
      end
    end
  endtask

  // Next SYNC the master will send
  function automatic logic [7:0] mk_next_sync();
    return 8'(mk_last_sync16() + 16'd1);
  endfunction

  // Markers of a kind that left a node after a time
  function automatic int mk_markers_after(int unsigned id, wtt_kind_e kind, longint fs,
                                          int seq = -1);
    int         n;
    mark_inst_t m;
    n = 0;
    for (int i = mk_ninst(id) - 1; i >= 0; i--) begin
      m = mk_inst(id, i);
      if (m.tx_fs < fs) break;
      if (m.kind == kind && (seq < 0 || int'(m.seq) == seq)) n++;
    end
    return n;
  endfunction

  function automatic int mk_msgs_after(int unsigned id, wtt_kind_e kind, longint fs);
    int       n;
    msg_log_t l;
    n = 0;
    for (int i = mk_nmsg(id) - 1; i >= 0; i--) begin
      l = mk_msg(id, i);
      if (l.fs < fs) break;
      if (l.kind == kind) n++;
    end
    return n;
  endfunction

  // Every SYNC sent in a window whose exchange was left intact must give
  // exactly one record, and no damaged one may give any
  task automatic mk_check_exchanges(longint from_fs, longint to_fs, int damaged[int]);
    /*verilator no_inline_task*/
    mark_inst_t  m;
    int unsigned intact;
    int          count;
    intact = 0;
    for (int i = 0; i < mk_ninst(0); i++) begin
      m = mk_inst(0, i);
      if (m.kind != KIND_SYNC || m.tx_fs < from_fs || m.tx_fs > to_fs) continue;
      count = rec_count_of.exists(int'(m.seq16)) ? rec_count_of[int'(m.seq16)] : 0;
      if (damaged.exists(int'(m.seq16))) begin
        if (count != 0) fail($sformatf("exchange %0d was damaged on the link and still published",
                                       m.seq16));
      end else begin
        intact++;
        if (count != 1) fail($sformatf("exchange %0d published %0d times, expected once",
                                       m.seq16, count));
      end
    end
    $display("%0d intact exchanges checked, %0d damaged", intact, damaged.size());
    if (intact == 0) fail("no intact exchange in the window");
  endtask

  // ===========================================================================
  // marker_single_char: one character of SYNC or DELAY_REQ replaced
  // ===========================================================================

  // Expected counts of the receiving node for one changed marker word, from
  // the reference verdict on the word as received
  task automatic mk_expect_word(string who, logic [31:0] word, int unsigned c0[MkCounts],
                                int unsigned c1[MkCounts]);
    /*verilator no_inline_task*/
    int verdict;
    verdict = ref_marker_verdict(word);
    if (verdict == 1) fail($sformatf("word %h passes the marker check after one change", word));
    mk_delta(who, CountMarkerRefused, c0[CountMarkerRefused], c1[CountMarkerRefused],
             (verdict == 2) ? 1 : 0);
    mk_delta(who, CountMsgBad, c0[CountMsgBad], c1[CountMsgBad],
             (verdict == 0 && ref_is_core(word[15:8])) ? 1 : 0);
    mk_delta(who, CountCodeError, c0[CountCodeError], c1[CountCodeError], 0);
    mk_delta(who, CountLinkDown, c0[CountLinkDown], c1[CountLinkDown], 0);
    mk_delta(who, CountUnknownSeq, c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
  endtask

  // Replacement values per character, a representative set rather than all
  // 255, so that the run stays within a few minutes. The type becomes the
  // other marker, both headers, the other core codes at both ends, data word
  // codes, IDLE and user types and D28.5. The number becomes its neighbours,
  // a far number, its check and D28.5. The check becomes the checks of the
  // neighbouring numbers and of the other marker, the number itself, and two
  // single-bit changes.
  function automatic void mk_values(logic [7:0] type_code, logic [7:0] n, int ci,
                                    output logic [7:0] v[$]);
    logic [7:0] other;
    logic [7:0] b;
    other = (type_code == TypeSync) ? TypeDelayReq : TypeSync;
    b = ref_marker_check(type_code, n);
    v.delete();
    case (ci)
      1: v = '{other, 8'hE0, 8'hE3, TypeFollowUp, TypeDelayResp, TypeMsgInfo, TypeMsgCrc,
               TypeMsgData, 8'hEF, IdleByte1, 8'h36, CharK28p5};
      2: v = '{n + 8'd1, n - 8'd1, n + 8'd2, n ^ 8'h80, b, CharK28p5};
      default: v = '{ref_marker_check(type_code, n + 8'd1), ref_marker_check(type_code, n - 8'd1),
                     ref_marker_check(other, n), n, b ^ 8'h01, b ^ 8'h80};
    endcase
  endfunction

  task automatic test_marker_single_char();
    /*verilator no_inline_task*/
    int unsigned cs0[MkCounts];
    int unsigned cs1[MkCounts];
    int unsigned cm0[MkCounts];
    int unsigned cm1[MkCounts];
    int unsigned cs_first[MkCounts];
    logic [7:0]  v;
    logic [7:0]  n;
    int          damaged[int];
    int          cases;
    int          ci;
    int          vi;
    int unsigned id;
    edit_log_t   e;
    longint      from_fs;
    longint      last_fs;
    mk_setup(64'd1_000_000_000, 32'd40_000, 1_600_000);
    mk_read_counts(1'b1, cs0);
    mk_read_counts(1'b0, cm0);
    cs_first = cs0;
    from_fs = longint'($time);
    cases = 0;

    // SYNC and DELAY_REQ cases alternate, one per sync interval: 12 type
    // values, then 6 numbers and 6 checks for each kind
    for (int k = 0; k < 48; k++) begin
      bit is_req;
      int idx;
      int edits0;
      logic [7:0] values[$];
      is_req = k[0];
      idx = k / 2;
      ci = (idx < 12) ? 1 : (idx < 18) ? 2 : 3;
      vi = (idx < 12) ? idx : (idx < 18) ? idx - 12 : idx - 18;
      id = is_req ? 1 : 0;
      n = mk_next_sync();
      mk_values(is_req ? TypeDelayReq : TypeSync, n, ci, values);
      v = values[vi];
      edits0 = mk_nedit(id);
      mk_arm(id, is_req ? TargetDelayReq : TargetSync, ci, EditSet, v, int'(n));
      mk_wait_edits(id, edits0 + 1, 3 * MkInterval,
                    $sformatf("%s %0d", is_req ? "DELAY_REQ" : "SYNC", n));
      if (mk_nedit(id) != edits0 + 1) return;
      e = mk_edit(id, mk_nedit(id) - 1);
      damaged[int'(mk_last_sync16())] = 1;
      wait_cycles(4000);
      mk_read_counts(1'b1, cs1);
      mk_read_counts(1'b0, cm1);
      $display("%s %0d sent as %h, received as %h", is_req ? "DELAY_REQ" : "SYNC", n, e.original,
               e.changed);
      if (is_req) begin
        mk_expect_word("master", e.changed, cm0, cm1);
        if (mk_msgs_after(0, KIND_DELAY_RESP, e.fs) != 0) begin
          fail($sformatf("the master answered the changed DELAY_REQ %h", e.changed));
        end
        for (int j = 0; j < MkCounts; j++) begin
          if (cs1[j] != cs0[j] && j != CountExchangeOk && j != CountTimeout) begin
            fail($sformatf("slave %s rose at a DELAY_REQ change", mk_count_name(j)));
          end
        end
      end else begin
        mk_expect_word("slave", e.changed, cs0, cs1);
        if (mk_markers_after(1, KIND_DELAY_REQ, e.fs) != 0) begin
          fail($sformatf("the slave answered the changed SYNC %h", e.changed));
        end
        for (int j = 0; j < MkCounts; j++) begin
          if (cm1[j] != cm0[j]) fail($sformatf("master %s rose at a SYNC change",
                                               mk_count_name(j)));
        end
      end
      cases++;

      // Every fourth case is followed by an intact exchange
      if (k % 4 == 3) begin
        wait_cycles(MkInterval);
        mk_read_counts(1'b1, cs1);
        mk_read_counts(1'b0, cm1);
      end
      cs0 = cs1;
      cm0 = cm1;
    end

    // Whole exchanges: every damaged one times out, the others complete
    last_fs = longint'($time);
    wait_cycles(longint'(xchg_timeout_cycles) + 3 * MkInterval);
    mk_read_counts(1'b1, cs1);
    mk_check_exchanges(from_fs, last_fs, damaged);
    mk_delta("slave", CountSlotReuse, cs_first[CountSlotReuse], cs1[CountSlotReuse], 0);
    mk_delta("slave", CountRttBad, cs_first[CountRttBad], cs1[CountRttBad], 0);
    mk_delta("slave", CountEpochBad, cs_first[CountEpochBad], cs1[CountEpochBad], 0);
    mk_delta("slave", CountTimeout, cs_first[CountTimeout], cs1[CountTimeout], damaged.size());
    $display("%0d single-character cases, %0d records judged", cases, mk_judged);
    if (cases != 48) fail($sformatf("%0d cases run, expected 48", cases));
  endtask

  // ===========================================================================
  // marker_lost_replaced: SYNC n lost, SYNC n+1 changed into SYNC n
  // ===========================================================================

  // Byte 1 of SYNC n+1 becomes n and byte 2 keeps the check of n+1, as two
  // bit errors in one character would leave it. RTT_MAX keeps its reset value
  // of 1 ms, far above the sync interval, so the round-trip check cannot
  // catch a mixed record.
  task automatic test_marker_lost_replaced();
    /*verilator no_inline_task*/
    int unsigned cs0[MkCounts];
    int unsigned cs1[MkCounts];
    logic [31:0] rtt_max;
    logic [7:0]  n;
    logic [15:0] n16;
    int          damaged[int];
    int          edits0;
    longint      from_fs;
    longint      last_fs;
    edit_log_t   e;
    mk_setup(64'd1_000_000_000, 32'd40_000, 2_000_000);
    u_s.u_apb.rd(RegRttMax, rtt_max);
    if (rtt_max != 32'd1_000_000) fail($sformatf("RTT_MAX reads %0d, not its reset value", rtt_max));
    from_fs = longint'($time);
    for (int rep = 0; rep < 4; rep++) begin
      mk_read_counts(1'b1, cs0);
      n = mk_next_sync();
      n16 = mk_last_sync16() + 16'd1;
      edits0 = mk_nedit(0);
      mk_arm(0, TargetSync, 0, EditDrop, 8'h00, int'(n));
      mk_arm(0, TargetSync, 2, EditSet, n, int'(n + 8'd1));
      mk_wait_edits(0, edits0 + 2, 3 * MkInterval, $sformatf("SYNC %0d or %0d", n, n + 8'd1));
      if (mk_nedit(0) != edits0 + 2) return;
      e = mk_edit(0, edits0 + 1);
      damaged[int'(n16)] = 1;
      damaged[int'(n16+16'd1)] = 1;
      $display("SYNC %0d lost, SYNC %0d received as %h", n16, n16 + 16'd1, e.changed);
      wait_cycles(4000);
      if (mk_markers_after(1, KIND_DELAY_REQ, mk_edit(0, edits0).fs) != 0) begin
        fail("the slave sent a DELAY_REQ for the lost or the changed SYNC");
      end
      mk_read_counts(1'b1, cs1);
      mk_delta("slave", CountMarkerRefused, cs0[CountMarkerRefused], cs1[CountMarkerRefused], 1);
      mk_delta("slave", CountCodeError, cs0[CountCodeError], cs1[CountCodeError], 0);
      mk_delta("slave", CountMsgBad, cs0[CountMsgBad], cs1[CountMsgBad], 0);
      mk_delta("slave", CountUnknownSeq, cs0[CountUnknownSeq], cs1[CountUnknownSeq], 0);

      // The entries opened by both FOLLOW_UPs time out, no other
      wait_cycles(longint'(xchg_timeout_cycles) + 2 * MkInterval);
      mk_read_counts(1'b1, cs1);
      mk_delta("slave", CountTimeout, cs0[CountTimeout], cs1[CountTimeout], 2);
      mk_delta("slave", CountRttBad, cs0[CountRttBad], cs1[CountRttBad], 0);
      mk_delta("slave", CountSlotReuse, cs0[CountSlotReuse], cs1[CountSlotReuse], 0);
    end
    last_fs = longint'($time) - 3 * MkInterval * PeriodFs;
    wait_recs(2, 3 * MkInterval);
    mk_check_exchanges(from_fs, last_fs, damaged);
    if (mk_judged < 8) fail($sformatf("only %0d records judged", mk_judged));
  endtask

  // ===========================================================================
  // marker_master_discard: the message receiver leaves DISCARD and BUSY
  // ===========================================================================

  // Waits for the records of the next three SYNCs after a number
  task automatic mk_wait_following(logic [15:0] n16);
    /*verilator no_inline_task*/
    longint start;
    start = u_m.cycles;
    while (!seq_published(n16 + 16'd3)) begin
      @(posedge clk_m);
      if (u_m.cycles - start > 6 * MkInterval) begin
        fail($sformatf("exchange %0d not published after the fault at %0d", n16 + 16'd3, n16));
        return;
      end
    end
    for (int j = 1; j <= 3; j++) begin
      if (!seq_published(n16 + 16'(j))) begin
        fail($sformatf("exchange %0d after the fault at %0d was not published", n16 + 16'(j),
                       n16));
      end
    end
  endtask

  task automatic test_marker_master_discard();
    /*verilator no_inline_task*/
    int unsigned cs0[MkCounts];
    int unsigned cs1[MkCounts];
    int unsigned cm0[MkCounts];
    int unsigned cm1[MkCounts];
    logic [7:0]  n;
    logic [15:0] n16;
    int          damaged[int];
    int          edits0;
    longint      from_fs;
    mk_setup(64'd1_000_000_000, 32'd40_000, 2_500_000);
    from_fs = longint'($time);

    // DELAY_REQ with a code error in byte 2 at the master
    for (int rep = 0; rep < 2; rep++) begin
      mk_read_counts(1'b1, cs0);
      mk_read_counts(1'b0, cm0);
      n = mk_next_sync();
      n16 = mk_last_sync16() + 16'd1;
      edits0 = mk_nedit(1);
      mk_arm(1, TargetDelayReq, 3, EditCodeErr, 8'h00, int'(n));
      mk_wait_edits(1, edits0 + 1, 3 * MkInterval, $sformatf("DELAY_REQ %0d", n));
      if (mk_nedit(1) != edits0 + 1) return;
      damaged[int'(n16)] = 1;
      $display("DELAY_REQ %0d sent with a code error in byte 2", n16);
      wait_cycles(4000);
      if (mk_msgs_after(0, KIND_DELAY_RESP, mk_edit(1, edits0).fs) != 0) begin
        fail("the master answered the DELAY_REQ with a code error");
      end
      mk_read_counts(1'b0, cm1);
      mk_delta("master", CountCodeError, cm0[CountCodeError], cm1[CountCodeError], 1);
      mk_delta("master", CountMarkerRefused, cm0[CountMarkerRefused], cm1[CountMarkerRefused], 0);
      mk_delta("master", CountUnknownSeq, cm0[CountUnknownSeq], cm1[CountUnknownSeq], 0);
      mk_wait_following(n16);
      mk_read_counts(1'b0, cm1);
      mk_delta("master", CountMarkerRefused, cm0[CountMarkerRefused], cm1[CountMarkerRefused], 0);
      wait_cycles(longint'(xchg_timeout_cycles));
      mk_read_counts(1'b1, cs1);
      mk_delta("slave", CountTimeout, cs0[CountTimeout], cs1[CountTimeout], 1);
    end

    // FOLLOW_UP whose check word lost its K28.5 (a data character in its
    // place, no code error), so the slave is left BUSY until an IDLE word
    for (int rep = 0; rep < 2; rep++) begin
      mk_read_counts(1'b1, cs0);
      n16 = mk_last_sync16() + 16'd1;
      edits0 = mk_nedit(0);
      mk_arm(0, TargetMsgWord, 0, EditSetData, CharK28p5, int'(n16), 8'h00, KIND_FOLLOW_UP,
             MsgWords - 1);
      mk_wait_edits(0, edits0 + 1, 3 * MkInterval, $sformatf("FOLLOW_UP %0d", n16));
      if (mk_nedit(0) != edits0 + 1) return;
      damaged[int'(n16)] = 1;
      $display("FOLLOW_UP %0d check word sent as %h with K clear", n16,
               mk_edit(0, edits0).changed);
      wait_cycles(4000);
      mk_read_counts(1'b1, cs1);
      mk_delta("slave", CountMsgBad, cs0[CountMsgBad], cs1[CountMsgBad], 1);
      mk_delta("slave", CountCodeError, cs0[CountCodeError], cs1[CountCodeError], 0);
      mk_delta("slave", CountMarkerRefused, cs0[CountMarkerRefused], cs1[CountMarkerRefused], 0);
      mk_delta("slave", CountLinkDown, cs0[CountLinkDown], cs1[CountLinkDown], 0);
      mk_wait_following(n16);
      wait_cycles(longint'(xchg_timeout_cycles));
      mk_read_counts(1'b1, cs1);
      mk_delta("slave", CountTimeout, cs0[CountTimeout], cs1[CountTimeout], 1);
      mk_delta("slave", CountMarkerRefused, cs0[CountMarkerRefused], cs1[CountMarkerRefused], 0);
    end
    mk_check_exchanges(from_fs, longint'($time) - 3 * MkInterval * PeriodFs, damaged);
  endtask

  // ===========================================================================
  // marker_header_as_sync: FOLLOW_UP headers changed into SYNC codes
  // ===========================================================================

  // Every fourth FOLLOW_UP header and header 187 (00BB) get type E1. Header
  // 187 then carries the valid check of SYNC 0, so only the word behind it
  // can refuse it. Short user frames with single fill words between them
  // offer the framer slots whose next word is a frame.
  localparam int unsigned MkHeaderLast = 192;
  localparam int unsigned MkWrapSyncs = 262;

  task automatic test_marker_header_as_sync();
    /*verilator no_inline_task*/
    int unsigned cs0[MkCounts];
    int unsigned cs1[MkCounts];
    int          damaged[int];
    int          headers;
    int          passing;
    longint      from_fs;
    longint      start;
    edit_log_t   e;
    mark_inst_t  m;
    int          wrap;
    if (!$value$plusargs("MK_WRAP=%d", wrap)) wrap = 0;
    mk_setup(64'd1_000_000_000, 32'd40_000,
             longint'(((wrap != 0) ? MkWrapSyncs : MkHeaderLast) + 30) * MkInterval);
    g_link[0].u_tr_ms.frame_words_max = 6;
    tr_set(0, 500, 1'b0, 1);
    mk_read_counts(1'b1, cs0);
    from_fs = longint'($time);
    for (int s = int'(mk_last_sync16()) + 2; s < int'(MkHeaderLast); s++) begin
      if (s % 4 == 2 || s == 187) begin
        mk_arm(0, TargetFollowUp, 1, EditSet, TypeSync, s);
        damaged[s] = 1;
      end
    end

    // Up to the last damaged header and the exchanges behind it
    start = u_m.cycles;
    while (int'(mk_last_sync16()) < int'(MkHeaderLast) + 2) begin
      wait_cycles(MkInterval);
      if (u_m.cycles - start > longint'(MkHeaderLast + 4) * MkInterval) begin
        fail("the master stopped sending SYNCs");
        return;
      end
    end
    wait_cycles(longint'(xchg_timeout_cycles) + MkInterval);
    mk_read_counts(1'b1, cs1);
    headers = mk_nedit(0);
    passing = 0;
    for (int i = 0; i < headers; i++) begin
      e = mk_edit(0, i);
      if (ref_marker_verdict(e.changed) == 1) begin
        passing++;
        $display("header %h sent as %h, which passes the check of SYNC %0d", e.original, e.changed,
                 e.changed[23:16]);
      end
    end
    $display("%0d headers changed, %0d of them with a valid check; %0d of %0d headers left after an offered slot",
             headers, passing, mk_headers_offered, mk_headers);
    if (headers != damaged.size() || mk_rules_left(0) != 0) begin
      fail($sformatf("%0d of %0d headers changed", headers, damaged.size()));
    end
    if (passing != 1) fail("header 187 did not pass the check after the change");
    mk_delta("slave", CountMarkerRefused, cs0[CountMarkerRefused], cs1[CountMarkerRefused],
             headers);
    mk_delta("slave", CountMsgBad, cs0[CountMsgBad], cs1[CountMsgBad], headers);
    mk_delta("slave", CountCodeError, cs0[CountCodeError], cs1[CountCodeError], 0);
    mk_delta("slave", CountUnknownSeq, cs0[CountUnknownSeq], cs1[CountUnknownSeq], 0);
    mk_delta("slave", CountSlotReuse, cs0[CountSlotReuse], cs1[CountSlotReuse], 0);
    mk_delta("slave", CountRttBad, cs0[CountRttBad], cs1[CountRttBad], 0);

    // A SYNC 0 taken from header 187 would have been answered
    for (int i = 0; i < mk_ninst(1); i++) begin
      m = mk_inst(1, i);
      if (m.tx_fs > from_fs && m.seq == 8'h00) fail("the slave answered a SYNC 0 made from a header");
    end
    if (mk_headers_offered < 10) begin
      fail($sformatf("only %0d headers followed an offered slot", mk_headers_offered));
    end
    if (mk_header_errors != 0) fail($sformatf("%0d headers left without their info word behind",
                                              mk_header_errors));
    if (tr_stat(0, 3) != 0) fail($sformatf("%0d user words changed", tr_stat(0, 3)));
    if (tr_stat(0, 1) < 100) fail($sformatf("only %0d user frames checked", tr_stat(0, 1)));
    mk_check_exchanges(from_fs, longint'($time) - 2 * MkInterval * PeriodFs, damaged);

    // +MK_WRAP=1 goes on across the 8-bit wrap with the checks of
    // marker_seq_wrap, so that one bring-up serves both
    if (wrap != 0) mk_wrap_run();
  endtask

  // ===========================================================================
  // marker_fixed_primitives: type of IDLE, SOF and EOF changed into markers
  // ===========================================================================

  // SOF (BC 36 56 56) and EOF (BC 75 95 95) are the user stream's fixed
  // ordered sets with equal last characters. Their check can never pass. A
  // marker made from a SOF also lacks the next word's K28.5, which refuses
  // it as well and is no code error of its own.
  task automatic test_marker_fixed_primitives();
    /*verilator no_inline_task*/
    int unsigned c0[MkCounts];
    int unsigned c1[MkCounts];
    int unsigned other0[MkCounts];
    int unsigned other1[MkCounts];
    int          damaged[int];
    int          edits0;
    int          cases;
    longint      from_fs;
    edit_log_t   e;
    logic [7:0]  type_code;
    logic [7:0]  marker_type;
    mark_inst_t  m;
    msg_log_t    l;
    mk_setup(64'd1_000_000_000, 32'd40_000, 1_500_000);
    for (int id = 0; id < 2; id++) begin
      tr_set(id, 300, 1'b0, 2);
    end
    g_link[0].u_tr_ms.frame_words_max = 8;
    g_link[0].u_tr_sm.frame_words_max = 8;
    from_fs = longint'($time);
    cases = 0;
    for (int k = 0; k < 24; k++) begin
      int unsigned id;
      id = k % 2;
      marker_type = ((k / 2) % 2 == 0) ? TypeSync : TypeDelayReq;
      type_code = (k / 4 % 3 == 0) ? IdleByte1 : (k / 4 % 3 == 1) ? 8'h36 : 8'h75;
      mk_read_counts(id == 0, c0);
      mk_read_counts(id != 0, other0);
      edits0 = mk_nedit(id);
      if (type_code == IdleByte1) mk_arm(id, TargetIdle, 1, EditSet, marker_type);
      else mk_arm(id, TargetType, 1, EditSet, marker_type, -1, type_code);
      mk_wait_edits(id, edits0 + 1, 200_000, $sformatf("word of type %h", type_code));
      if (mk_nedit(id) != edits0 + 1) return;
      e = mk_edit(id, edits0);
      wait_cycles(3000);
      mk_read_counts(id == 0, c1);
      mk_read_counts(id != 0, other1);
      $display("%s word %h received as %h", (id == 0) ? "slave" : "master", e.original, e.changed);
      if (ref_marker_verdict(e.changed) != 2) fail($sformatf("word %h passes the marker check",
                                                           e.changed));
      mk_delta((id == 0) ? "slave" : "master", CountMarkerRefused, c0[CountMarkerRefused],
               c1[CountMarkerRefused], 1);
      mk_delta((id == 0) ? "slave" : "master", CountCodeError, c0[CountCodeError],
               c1[CountCodeError], 0);
      mk_delta((id == 0) ? "slave" : "master", CountMsgBad, c0[CountMsgBad], c1[CountMsgBad], 0);
      mk_delta((id == 0) ? "slave" : "master", CountLinkDown, c0[CountLinkDown],
               c1[CountLinkDown], 0);
      mk_delta((id == 0) ? "master" : "slave", CountMarkerRefused, other0[CountMarkerRefused],
               other1[CountMarkerRefused], 0);
      cases++;
    end

    // A marker taken from these words would carry number B5, 56 or 95, which
    // no SYNC of this run reaches
    for (int i = 0; i < mk_ninst(1); i++) begin
      m = mk_inst(1, i);
      if (m.tx_fs > from_fs && (m.seq == IdleByte2 || m.seq == 8'h56 || m.seq == 8'h95)) begin
        fail($sformatf("the slave sent DELAY_REQ %h for a changed fill or frame word", m.seq));
      end
    end
    for (int i = 0; i < mk_nmsg(0); i++) begin
      l = mk_msg(0, i);
      if (l.fs > from_fs && l.kind == KIND_DELAY_RESP &&
          (l.seq[7:0] == IdleByte2 || l.seq[7:0] == 8'h56 || l.seq[7:0] == 8'h95)) begin
        fail($sformatf("the master sent DELAY_RESP %0d for a changed fill or frame word", l.seq));
      end
    end
    if (mk_last_sync16() >= 16'h56) fail("the run reached SYNC numbers of the changed words");
    wait_cycles(longint'(xchg_timeout_cycles));
    mk_check_exchanges(from_fs, longint'($time) - 3 * MkInterval * PeriodFs, damaged);
    if (cases != 24) fail($sformatf("%0d cases run, expected 24", cases));
  endtask

  // ===========================================================================
  // marker_seq_wrap: more than 256 SYNCs, every exchange exact
  // ===========================================================================

  // From the last SYNC sent on, up to SYNC MkWrapSyncs and the exchanges
  // behind it: every exchange exact and published once, no counter moved.
  // min_records below zero asks for all but eight of the SYNCs sent.
  task automatic mk_wrap_run(int min_records = -1);
    /*verilator no_inline_task*/
    int unsigned cs0[MkCounts];
    int unsigned cs1[MkCounts];
    int unsigned cm0[MkCounts];
    int unsigned cm1[MkCounts];
    int          damaged[int];
    int unsigned first;
    int unsigned recs0;
    int unsigned exact0;
    longint      from_fs;
    longint      start;
    msg_log_t    l;
    mk_read_counts(1'b1, cs0);
    mk_read_counts(1'b0, cm0);
    first = int'(mk_last_sync16());
    recs0 = recs_seen;
    exact0 = recs_exact;
    from_fs = longint'($time);
    start = u_m.cycles;
    while (int'(mk_last_sync16()) < int'(MkWrapSyncs)) begin
      wait_cycles(MkInterval);
      if (u_m.cycles - start > longint'(MkWrapSyncs - first + 4) * MkInterval) begin
        fail("the master stopped sending SYNCs");
        return;
      end
    end
    wait_cycles(longint'(xchg_timeout_cycles) + MkInterval);
    mk_read_counts(1'b1, cs1);
    mk_read_counts(1'b0, cm1);
    for (int j = 1; j < MkCounts; j++) begin
      mk_delta("slave", j, cs0[j], cs1[j], 0);
      mk_delta("master", j, cm0[j], cm1[j], 0);
    end
    mk_delta("slave", CountExchangeOk, cs0[CountExchangeOk], cs1[CountExchangeOk],
             recs_seen - recs0);

    // Every DELAY_RESP carries its SYNC's 16-bit number
    for (int i = 0; i < mk_nmsg(0); i++) begin
      l = mk_msg(0, i);
      if (l.fs < from_fs || l.kind != KIND_DELAY_RESP) continue;
      if (!rec_count_of.exists(int'(l.seq))) fail($sformatf("DELAY_RESP %0d has no record", l.seq));
    end
    mk_check_exchanges(from_fs, longint'($time) - 2 * MkInterval * PeriodFs, damaged);
    if (recs_exact - exact0 != recs_seen - recs0) begin
      fail($sformatf("%0d of %0d records exact", recs_exact - exact0, recs_seen - recs0));
    end
    if (min_records < 0) min_records = int'(MkWrapSyncs - first) - 8;
    if (int'(recs_seen - recs0) < min_records) begin
      fail($sformatf("only %0d records", recs_seen - recs0));
    end
    $display("%0d records across the 8-bit wrap, %0d judged, last SYNC %0d", recs_seen - recs0,
             mk_judged, mk_last_sync16());
  endtask

  task automatic test_marker_seq_wrap();
    /*verilator no_inline_task*/
    mk_setup(64'd1_000_000_000, 32'd20_000, longint'(MkWrapSyncs + 24) * MkInterval);
    tr_set(0, 30, 1'b0);
    tr_set(1, 30, 1'b0);
    mk_wrap_run(MkWrapSyncs - 8);
  endtask

  // ===========================================================================
  // marker_resp_extension: DELAY_RESP numbers at the 8-bit wrap
  // ===========================================================================

  // Over 10 km a DELAY_REQ reaches the master about three SYNCs after its own
  // SYNC left, so near the wrap the last SYNC sent already has low bits below
  // the DELAY_REQ's number.
  task automatic test_marker_resp_extension();
    /*verilator no_inline_task*/
    int unsigned cs0[MkCounts];
    int unsigned cs1[MkCounts];
    int          damaged[int];
    int          checked;
    int          crossing;
    int          resp_index;
    longint      from_fs;
    longint      start;
    logic [15:0] last_sent;
    logic [15:0] expected;
    mark_inst_t  req;
    mark_inst_t  sync;
    mark_inst_t  m;
    msg_log_t    l;
    mk_setup(64'd49_000_000_000, 32'd80_000, longint'(MkWrapSyncs + 32) * MkInterval);
    wait_phase_valid(0, 400_000);
    mk_read_counts(1'b1, cs0);
    from_fs = longint'($time);
    start = u_m.cycles;
    while (int'(mk_last_sync16()) < int'(MkWrapSyncs)) begin
      wait_cycles(MkInterval);
      if (u_m.cycles - start > longint'(MkWrapSyncs + 4) * MkInterval) begin
        fail("the master stopped sending SYNCs");
        return;
      end
    end
    wait_cycles(longint'(xchg_timeout_cycles) + MkInterval);
    mk_read_counts(1'b1, cs1);

    // Each DELAY_REQ that reached the master against its DELAY_RESP
    checked = 0;
    crossing = 0;
    resp_index = 0;
    for (int i = 0; i < mk_ninst(1); i++) begin
      req = mk_inst(1, i);
      if (req.kind != KIND_DELAY_REQ || req.tx_fs < from_fs || req.rx_fs < 0) continue;

      // Its SYNC, and the last SYNC sent before it arrived
      sync.seq16 = 16'hFFFF;
      last_sent = 16'hFFFF;
      for (int j = mk_ninst(0) - 1; j >= 0; j--) begin
        m = mk_inst(0, j);
        if (m.kind != KIND_SYNC) continue;
        if (m.tx_fs <= req.rx_fs && last_sent == 16'hFFFF) last_sent = m.seq16;
        if (m.seq == req.seq && m.rx_fs >= 0 && m.rx_fs < req.tx_fs) begin
          sync = m;
          break;
        end
      end
      expected = ref_resp_seq(last_sent, req.seq);
      if (expected != sync.seq16) fail($sformatf("bench: DELAY_REQ %0d has no SYNC", req.seq));
      if (last_sent[7:0] < req.seq) crossing++;

      // The next DELAY_RESP that left the master after the arrival
      l.seq = 16'hFFFF;
      while (resp_index < mk_nmsg(0)) begin
        msg_log_t c;
        c = mk_msg(0, resp_index);
        resp_index++;
        if (c.kind == KIND_DELAY_RESP && c.fs > req.rx_fs) begin
          l = c;
          break;
        end
      end
      if (l.seq != expected) begin
        fail($sformatf("DELAY_REQ %0d (last SYNC sent %0d): DELAY_RESP %0d, expected %0d",
                       req.seq, last_sent, l.seq, expected));
      end
      if (expected >= 16'd248 && expected <= 16'd264) begin
        $display("DELAY_REQ %0d arrived after SYNC %0d left: DELAY_RESP %0d", req.seq, last_sent,
                 l.seq);
      end
      checked++;
    end
    $display("%0d DELAY_RESP numbers checked, %0d extended across the low-byte wrap", checked,
             crossing);
    if (crossing < 2) fail($sformatf("only %0d DELAY_REQs arrived after the low byte wrapped",
                                     crossing));
    for (int s = 250; s <= 262; s++) begin
      if (!rec_count_of.exists(s) || rec_count_of[s] != 1) begin
        fail($sformatf("exchange %0d not published exactly once", s));
      end
    end
    mk_delta("slave", CountUnknownSeq, cs0[CountUnknownSeq], cs1[CountUnknownSeq], 0);
    mk_delta("slave", CountTimeout, cs0[CountTimeout], cs1[CountTimeout], 0);
    mk_delta("slave", CountSlotReuse, cs0[CountSlotReuse], cs1[CountSlotReuse], 0);
    mk_delta("slave", CountRttBad, cs0[CountRttBad], cs1[CountRttBad], 0);
    mk_check_exchanges(from_fs, longint'($time) - 5 * MkInterval * PeriodFs, damaged);
    check_apb_record();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // With run clear only reports whether the name is known
  task automatic run_marker_test(input string name, input bit run, output bit known);
    /*verilator no_inline_task*/
    known = 1'b1;
    case (name)
      "marker_single_char":      if (run) test_marker_single_char();
      "marker_lost_replaced":    if (run) test_marker_lost_replaced();
      "marker_master_discard":   if (run) test_marker_master_discard();
      "marker_header_as_sync":   if (run) test_marker_header_as_sync();
      "marker_fixed_primitives": if (run) test_marker_fixed_primitives();
      "marker_seq_wrap":         if (run) test_marker_seq_wrap();
      "marker_resp_extension":   if (run) test_marker_resp_extension();
      default:                   known = 1'b0;
    endcase
  endtask
