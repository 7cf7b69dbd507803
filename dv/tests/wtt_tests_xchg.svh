// =============================================================================
// wtt_tests_xchg.svh : exchange protocol corner-case tests
// =============================================================================

  // ===========================================================================
  // Observation
  // ===========================================================================

  // One marker or message, as it leaves a node or reaches the slave engine.
  // aux holds the current epoch for stamps seen at the engine.
  typedef struct {
    longint      fs;
    wtt_kind_e   kind;
    logic [15:0] seq;
    logic [7:0]  epoch;
    logic [7:0]  flags;
    logic [7:0]  aux;
    wtt_time_t   value;
  } xg_item_t;

  xg_item_t    xg_mtx     [$];  // leaving the master on port 0
  xg_item_t    xg_stx     [$];  // leaving the slave on port 0
  xg_item_t    xg_stamp_ev[$];  // receive stamps reaching the slave engine
  xg_item_t    xg_msg_ev  [$];  // messages reaching the slave engine
  longint      xg_rec_fs  [$];
  logic [15:0] xg_rec_seq [$];
  wtt_servo_state_e xg_rec_state[$];  // servo state in the cycle of each record
  longint      xg_step_fs [$];  // first slave cycle of each new epoch
  longint      xg_dac_fs  [$];  // slave dac_load pulses

  bit          xg_dec_half [2];
  logic [7:0]  xg_dec_type [2];
  longint      xg_dec_fs   [2];
  xg_item_t    xg_dec_msg  [2];
  logic [95:0] xg_dec_value[2];
  bit          xg_dec_open [2];
  logic [7:0]  xg_last_epoch_s;

  initial begin
    for (int d = 0; d < 2; d++) begin
      xg_dec_half[d] = 1'b0;
      xg_dec_open[d] = 1'b0;
      xg_dec_type[d] = '0;
      xg_dec_fs[d] = 0;
      xg_dec_value[d] = '0;
    end
    xg_last_epoch_s = '0;
  end

  function automatic void xg_push_tx(int d, xg_item_t it);
    if (d == 0) xg_mtx.push_back(it);
    else xg_stx.push_back(it);
  endfunction

  // One whole core word of a transmit stream
  function automatic void xg_tx_word(int d, logic [7:0] type_code, logic [7:0] b1,
                                     logic [7:0] b2, longint fs);
    xg_item_t it;
    it = '{fs: fs, kind: KIND_SYNC, seq: {b1, b2}, epoch: 8'h0, flags: 8'h0, aux: 8'h0,
           value: '0};
    if (type_code == TypeSync || type_code == TypeDelayReq) begin
      it.kind = (type_code == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ;
      it.seq = {8'h00, b1};
      xg_push_tx(d, it);
    end else if (type_code == TypeFollowUp || type_code == TypeDelayResp) begin
      it.kind = (type_code == TypeFollowUp) ? KIND_FOLLOW_UP : KIND_DELAY_RESP;
      xg_dec_msg[d] = it;
      xg_dec_open[d] = 1'b1;
    end else if (type_code == TypeMsgInfo && xg_dec_open[d]) begin
      xg_dec_msg[d].epoch = b1;
      xg_dec_msg[d].flags = b2;
    end else if (type_code >= TypeMsgData && type_code < TypeMsgData + 8'(MsgDataWords) &&
                 xg_dec_open[d]) begin
      xg_dec_value[d][95-16*int'(type_code-TypeMsgData)-:16] = {b1, b2};
    end else if (type_code == TypeMsgCrc && xg_dec_open[d]) begin
      xg_dec_msg[d].value = xg_dec_value[d][TimeWidth-1:0];
      xg_dec_msg[d].fs = fs;
      xg_push_tx(d, xg_dec_msg[d]);
      xg_dec_open[d] = 1'b0;
    end
  endfunction

  function automatic void xg_tx_slot(int d, logic [15:0] data, logic [1:0] k, longint fs);
    if (xg_dec_half[d]) begin
      xg_dec_half[d] = 1'b0;
      xg_tx_word(d, xg_dec_type[d], data[7:0], data[15:8], xg_dec_fs[d]);
    end else if (k == 2'b01 && data[7:0] == CharK28p5) begin
      xg_dec_half[d] = 1'b1;
      xg_dec_type[d] = data[15:8];
      xg_dec_fs[d]   = fs;
    end
  endfunction

  always @(posedge clk_m) xg_tx_slot(0, pcs_tx_data_m[0], pcs_tx_k_m[0], longint'($time));
  always @(posedge clk_s) xg_tx_slot(1, pcs_tx_data_s[0], pcs_tx_k_s[0], longint'($time));

  // The core's inter-unit nets are watched only to show that a timing window
  // was hit; every check is made at the ports and registers
  always @(posedge clk_s) begin
    xg_item_t it;
    if (u_s.u_dut.merger_xchg_stamp_valid[0]) begin
      it.fs    = longint'($time);
      it.kind  = u_s.u_dut.merger_xchg_stamp[0].kind;
      it.seq   = u_s.u_dut.merger_xchg_stamp[0].seq;
      it.epoch = u_s.u_dut.merger_xchg_stamp[0].stamp.epoch;
      it.flags = {7'h0, u_s.u_dut.merger_xchg_stamp[0].coarse};
      it.aux   = now_s.epoch;
      it.value = u_s.u_dut.merger_xchg_stamp[0].stamp.value;
      xg_stamp_ev.push_back(it);
    end
    if (u_s.u_dut.framer_xchg_msg_valid[0]) begin
      it.fs    = longint'($time);
      it.kind  = u_s.u_dut.framer_xchg_msg[0].kind;
      it.seq   = u_s.u_dut.framer_xchg_msg[0].seq;
      it.epoch = u_s.u_dut.framer_xchg_msg[0].epoch;
      it.flags = u_s.u_dut.framer_xchg_msg[0].flags;
      it.aux   = now_s.epoch;
      it.value = u_s.u_dut.framer_xchg_msg[0].value;
      xg_msg_ev.push_back(it);
    end
    if (u_s.rec_valid) begin
      xg_rec_fs.push_back(longint'($time));
      xg_rec_seq.push_back(u_s.rec.seq);
      xg_rec_state.push_back(u_s.u_dut.servo_regs_status.state);
    end
    if (now_s.epoch != xg_last_epoch_s) xg_step_fs.push_back(longint'($time));
    xg_last_epoch_s = now_s.epoch;
    if (u_s.dac_load) xg_dac_fs.push_back(longint'($time));
  end

  // Markers and their stamps carry the low eight bits of the number
  function automatic bit xg_seq_match(wtt_kind_e kind, logic [15:0] a, logic [15:0] b);
    if (kind == KIND_SYNC || kind == KIND_DELAY_REQ) return a[7:0] == b[7:0];
    return a == b;
  endfunction

  function automatic int xg_find(ref xg_item_t q[$], input wtt_kind_e kind, input logic [15:0] seq,
                                 input longint after_fs = 0);
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].kind == kind && xg_seq_match(kind, q[i].seq, seq) && q[i].fs >= after_fs) return i;
    end
    return -1;
  endfunction

  function automatic int xg_count_of(ref xg_item_t q[$], input wtt_kind_e kind,
                                     input logic [15:0] seq, input longint after_fs = 0);
    int n;
    n = 0;
    foreach (q[i]) begin
      if (q[i].kind == kind && xg_seq_match(kind, q[i].seq, seq) && q[i].fs >= after_fs) n++;
    end
    return n;
  endfunction

  function automatic longint xg_rec_time(logic [15:0] seq, longint after_fs = 0);
    foreach (xg_rec_seq[i]) if (xg_rec_seq[i] == seq && xg_rec_fs[i] >= after_fs) return xg_rec_fs[i];
    return -1;
  endfunction

  // Whole slave cycles between two sampling edges
  function automatic longint xg_cycles(longint a_fs, longint b_fs);
    return (a_fs - b_fs + ((a_fs >= b_fs) ? PeriodFs / 2 : -PeriodFs / 2)) / PeriodFs;
  endfunction

  // ===========================================================================
  // Link partner: words rewritten in the link model's queue while in flight
  // ===========================================================================

  function automatic int xg_qsize(int unsigned id);
    return (id == 0) ? g_link[0].u_ms.queue_slots.size() : g_link[0].u_sm.queue_slots.size();
  endfunction

  function automatic void xg_qget(int unsigned id, int i, output longint t, output logic [15:0] d,
                                  output logic [1:0] k);
    if (id == 0) begin
      t = g_link[0].u_ms.queue_slots[i].t;
      d = g_link[0].u_ms.queue_slots[i].data;
      k = g_link[0].u_ms.queue_slots[i].k;
    end else begin
      t = g_link[0].u_sm.queue_slots[i].t;
      d = g_link[0].u_sm.queue_slots[i].data;
      k = g_link[0].u_sm.queue_slots[i].k;
    end
  endfunction

  function automatic void xg_qset(int unsigned id, int i, logic [15:0] d, logic [1:0] k);
    if (id == 0) begin
      g_link[0].u_ms.queue_slots[i].data = d;
      g_link[0].u_ms.queue_slots[i].k = k;
    end else begin
      g_link[0].u_sm.queue_slots[i].data = d;
      g_link[0].u_sm.queue_slots[i].k = k;
    end
  endfunction

  function automatic void xg_qshift(int unsigned id, int i, longint dt);
    if (id == 0) g_link[0].u_ms.queue_slots[i].t += dt;
    else g_link[0].u_sm.queue_slots[i].t += dt;
  endfunction

  function automatic longint xg_qtime(int unsigned id, int i);
    longint      t;
    logic [15:0] d;
    logic [ 1:0] k;
    xg_qget(id, i, t, d, k);
    return t;
  endfunction

  // Word {byte 2, byte 1, type, K28.5} starting at slot i, or 0 when none starts there
  function automatic logic [31:0] xg_word_at(int unsigned id, int i);
    longint      t;
    logic [15:0] d0;
    logic [15:0] d1;
    logic [ 1:0] k0;
    logic [ 1:0] k1;
    if (i < 0 || i + 1 >= xg_qsize(id)) return '0;
    xg_qget(id, i, t, d0, k0);
    xg_qget(id, i + 1, t, d1, k1);
    if (k0 != 2'b01 || d0[7:0] != CharK28p5 || k1 != 2'b00) return '0;
    return {d1, d0};
  endfunction

  function automatic bit xg_is_idle(int unsigned id, int i);
    return xg_word_at(id, i) == {IdleByte3, IdleByte2, IdleByte1, CharK28p5};
  endfunction

  function automatic bit xg_is_core(logic [31:0] w);
    return w[7:0] == CharK28p5 && w[15:12] == CoreTypeHigh;
  endfunction

  function automatic void xg_put(int unsigned id, int i, logic [31:0] w);
    xg_qset(id, i, w[15:0], 2'b01);
    xg_qset(id, i + 1, w[31:16], 2'b00);
  endfunction

  // A marker is given its 16-bit number as b1 and b2 and sent with the low
  // eight bits and the check character
  function automatic logic [31:0] xg_core_word(logic [7:0] type_code, logic [7:0] b1,
                                               logic [7:0] b2);
    if (type_code == TypeSync || type_code == TypeDelayReq) begin
      return {ref_marker_check(type_code, b2), b2, type_code, CharK28p5};
    end
    return {b2, b1, type_code, CharK28p5};
  endfunction

  // Nine words of a FOLLOW_UP or DELAY_RESP
  function automatic void xg_msg_words(wtt_kind_e kind, logic [15:0] seq, logic [7:0] epoch,
                                       logic [7:0] flags, wtt_time_t value,
                                       output logic [31:0] w[MsgWords]);
    logic [95:0] v;
    logic [15:0] crc;
    v = {2'b00, value};
    w[0] = xg_core_word((kind == KIND_FOLLOW_UP) ? TypeFollowUp : TypeDelayResp, seq[15:8],
                        seq[7:0]);
    w[1] = xg_core_word(TypeMsgInfo, epoch, flags);
    for (int i = 0; i < MsgDataWords; i++) begin
      w[2+i] = xg_core_word(TypeMsgData + 8'(i), v[95-16*i-:8], v[87-16*i-:8]);
    end
    crc = CrcInit;
    for (int i = 0; i < MsgWords - 1; i++) begin
      for (int c = 1; c < 4; c++) crc = crc16_byte(crc, w[i][8*c+:8]);
    end
    w[MsgWords-1] = xg_core_word(TypeMsgCrc, crc[15:8], crc[7:0]);
  endfunction

  // Slot index of the last marker of this type and sequence number in the queue
  function automatic int xg_find_marker(int unsigned id, logic [7:0] type_code, logic [15:0] seq);
    for (int i = xg_qsize(id) - 2; i >= 0; i--) begin
      if (xg_word_at(id, i) == xg_core_word(type_code, seq[15:8], seq[7:0])) return i;
    end
    return -1;
  endfunction

  // Slot index of the check word of a message with this header, or -1
  function automatic int xg_find_msg_end(int unsigned id, logic [7:0] header, logic [15:0] seq);
    int i;
    i = xg_find_marker(id, header, seq);
    if (i < 0) return -1;
    for (int j = i + 2; j + 1 < xg_qsize(id); j++) begin
      logic [31:0] w;
      w = xg_word_at(id, j);
      if (w[15:0] == {TypeMsgCrc, CharK28p5}) return j;
    end
    return -1;
  endfunction

  // Place words into the next IDLE words after the word at slot i, crossing
  // frames but no core word. Returns the slot of the last word placed or -1.
  function automatic int xg_place_after(int unsigned id, int i, logic [31:0] w[$], int skip = 0);
    int j;
    int n;
    int last;
    int slots[$];
    j = i + 2;
    while (slots.size() < w.size() + skip) begin
      logic [31:0] x;
      if (j + 1 >= xg_qsize(id)) return -1;
      x = xg_word_at(id, j);
      if (x == '0) begin
        j++;
        continue;
      end
      if (xg_is_core(x)) return -1;
      if (xg_is_idle(id, j)) slots.push_back(j);
      j += 2;
    end
    for (n = 0; n < skip; n++) void'(slots.pop_front());
    last = -1;
    foreach (w[m]) begin
      xg_put(id, slots[m], w[m]);
      last = slots[m];
    end
    return last;
  endfunction

  // Place words into the IDLE words right before the word at slot i
  function automatic int xg_place_before(int unsigned id, int i, logic [31:0] w[$]);
    int slots[$];
    int j;
    j = i - 2;
    while (slots.size() < w.size()) begin
      if (j < 0) return -1;
      if (!xg_is_idle(id, j)) return -1;
      slots.push_front(j);
      j -= 2;
    end
    foreach (w[m]) xg_put(id, slots[m], w[m]);
    return slots[0];
  endfunction

  // Register an injected SYNC in the link model so that the record checks
  // find its transmit edge; returns the stamp of that edge
  function automatic wtt_stamp_t xg_note_sync(logic [15:0] seq, longint t);
    wtt_stamp_t st;
    int         key;
    key = int'(KIND_SYNC) * 65536 + int'(seq);
    if (!u_m.u_true.stamp_at_edge(t, st)) fail("injected SYNC: its edge is not in the history");
    g_link[0].u_ms.tx_mark_fs[key] = t;
    g_link[0].u_ms.tx_mark_stamp[key] = st;
    g_link[0].u_ms.seq_alias[int'(seq[7:0])] = int'(seq);
    g_link[0].u_sm.seq_alias[int'(seq[7:0])] = int'(seq);
    return st;
  endfunction

  // FOLLOW_UP that the master would send for a SYNC sent at stamp st
  function automatic void xg_follow_up(logic [15:0] seq, wtt_stamp_t st,
                                       output logic [31:0] w[MsgWords]);
    xg_msg_words(KIND_FOLLOW_UP, seq, st.epoch, 8'h00,
                 add_lsb(st.value, wide_t'(cal_m[0].tx_fixed)), w);
  endfunction

  // Arrival of slots from index i on delayed by delay_fs and moved earlier by
  // step_fs more each slot after the first two, for count slots, and the rest
  // of the queue by the whole amount
  function automatic void xg_squeeze(int unsigned id, int i, int count, longint step_fs,
                                     longint delay_fs);
    for (int j = i; j < xg_qsize(id); j++) begin
      longint k;
      k = longint'(j - i - 1);
      if (k < 0) k = 0;
      if (k > longint'(count)) k = longint'(count);
      xg_qshift(id, j, delay_fs - step_fs * k);
    end
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic xg_setup(longint fiber_fs, logic [31:0] timeout, longint watchdog);
    /*verilator no_inline_task*/
    watchdog_cycles = watchdog;
    quiet_clocks();
    xchg_timeout_cycles = timeout;
    bring_up(0, fiber_fs, fiber_fs);
  endtask

  // Next SYNC pushed into the link toward the slave, with its slot index
  task automatic xg_next_sync(output logic [15:0] seq, output int idx);
    /*verilator no_inline_task*/
    longint count;
    longint start;
    count = lk_stat(0, 7);
    start = u_m.cycles;
    idx = -1;
    seq = '0;
    while (lk_stat(0, 7) == count) begin
      @(posedge clk_m);
      if (u_m.cycles - start > 200_000) begin
        fail("no SYNC sent within 200000 cycles");
        return;
      end
    end
    seq = 16'(lk_stat(0, 10) % 65536);
    idx = xg_find_marker(0, TypeSync, seq);
    if (idx < 0) fail($sformatf("SYNC %0d not found in the link", seq));
  endtask

  // Wait until a word with this kind and sequence number left a node
  task automatic xg_wait_tx(bit slave_side, wtt_kind_e kind, logic [15:0] seq, longint after_fs,
                            longint limit, output longint fs);
    /*verilator no_inline_task*/
    longint start;
    int     i;
    start = u_m.cycles;
    fs = -1;
    forever begin
      i = slave_side ? xg_find(xg_stx, kind, seq, after_fs) : xg_find(xg_mtx, kind, seq, after_fs);
      if (i >= 0) begin
        fs = slave_side ? xg_stx[i].fs : xg_mtx[i].fs;
        return;
      end
      if (u_m.cycles - start > limit) begin
        fail($sformatf("%s %0d never left the %s", kind.name(), seq,
                       slave_side ? "slave" : "master"));
        return;
      end
      @(posedge clk_m);
    end
  endtask

  // Place words behind a marker or a message's check word once the fill
  // words behind it are in the link queue. Slot indices move as the receive
  // side consumes the queue, so the word is found again on every try.
  task automatic xg_place_behind(int unsigned id, logic [7:0] type_code, logic [15:0] seq,
                                 logic [31:0] w[$], int skip);
    /*verilator no_inline_task*/
    longint start;
    int     i;
    start = u_m.cycles;
    forever begin
      if (type_code == TypeFollowUp || type_code == TypeDelayResp) begin
        i = xg_find_msg_end(id, type_code, seq);
      end else begin
        i = xg_find_marker(id, type_code, seq);
      end
      if (i >= 0 && xg_place_after(id, i, w, skip) >= 0) return;
      if (u_m.cycles - start > 30_000) begin
        fail($sformatf("no fill words behind word %h %0d on link %0d", type_code, seq, id));
        return;
      end
      @(posedge clk_m);
    end
  endtask

  task automatic xg_wait_fs(longint fs);
    /*verilator no_inline_task*/
    if (fs > longint'($time)) #(fs - longint'($time));
  endtask

  function automatic void xg_delta(string who, string name, int unsigned count_old, int unsigned count_new,
                                   int unsigned expected);
    if (count_new - count_old != expected) begin
      fail($sformatf("%s %s counter rose by %0d, expected %0d", who, name, count_new - count_old,
                     expected));
    end
  endfunction

  function automatic bit xg_sent_dreq(logic [15:0] seq, longint after_fs);
    return xg_find(xg_stx, KIND_DELAY_REQ, seq, after_fs) >= 0;
  endfunction

  // Every record's t2 and t4 must come from the arrivals of the markers that
  // belong to its t1: t1 names one SYNC by value, its arrival gives t2 within
  // two periods, and the DELAY_REQ answering that arrival gives t4.
  bit xg_alias_on;
  int unsigned xg_alias_checked;
  initial begin
    xg_alias_on = 1'b0;
    xg_alias_checked = 0;
  end

  function automatic void xg_alias_check(wtt_xrec_t r);
    int     found;
    longint sync_fs;
    wide_t  base;
    real    frac;
    real    err;
    found = -1;
    for (int i = xg_mtx.size() - 1; i >= 0; i--) begin
      wtt_stamp_t st;
      if (xg_mtx[i].kind != KIND_SYNC || xg_mtx[i].seq != r.seq) continue;
      if (!u_m.u_true.stamp_at_edge(xg_mtx[i].fs, st)) continue;
      if (add_lsb(st.value, wide_t'(cal_m[0].tx_fixed)) == r.t1 && st.epoch == r.remote_epoch) begin
        found = i;
        sync_fs = xg_mtx[i].fs;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("record seq %0d: t1 belongs to no SYNC the master sent", r.seq));
      return;
    end
    // The SYNC's arrival at the slave: one link delay after its departure
    begin
      longint tx_lat;
      longint rx_lat;
      longint fiber;
      longint arrival;
      lk_get(0, tx_lat, rx_lat, fiber);
      arrival = sync_fs + tx_lat + fiber + CharFs + rx_lat;
      void'(u_s.u_true.true_at_epoch(arrival, r.local_epoch, base, frac));
      err = real'(to_lsb(r.t2) - base) - frac;
      if (err > 2.0 * PeriodLsb || err < -2.0 * PeriodLsb) begin
        fail($sformatf("record seq %0d: t2 is %.0f LSB from the arrival of the SYNC of its t1",
                       r.seq, err));
      end
    end
    xg_alias_checked++;
  endfunction

  always @(posedge clk_s) begin
    if (u_s.rec_valid && xg_alias_on) xg_alias_check(u_s.rec);
  end

  // Slave servo states and records, printed while a test watches them
  bit               xg_servo_watch;
  wtt_servo_state_e xg_servo_last;
  initial begin
    xg_servo_watch = 1'b0;
    xg_servo_last  = SERVO_IDLE;
  end

  always @(posedge clk_s) begin
    wtt_servo_state_e state;
    state = u_s.u_dut.servo_regs_status.state;
    if (xg_servo_watch && state != xg_servo_last) begin
      $display("%0t: slave servo %s to %s, FREQ_LOCK %0d, PHASE_LOCK %0d", $time,
               xg_servo_last.name(), state.name(), u_s.u_dut.servo_regs_status.freq_lock,
               u_s.u_dut.servo_regs_status.phase_lock);
    end
    if (xg_servo_watch && u_s.rec_valid) begin
      $display("%0t: record %0d, epoch %0d of %0d, coarse %0d, rtt %0d, offset %0d", $time,
               u_s.rec.seq, u_s.rec.local_epoch, now_s.epoch, u_s.rec.coarse, u_s.rec.rtt,
               u_s.rec.offset);
    end
    xg_servo_last = state;
  end

  // ===========================================================================
  // xchg_stamp_first: SYNC stamp before its FOLLOW_UP, record snapshot rule
  // ===========================================================================

  task automatic test_xchg_stamp_first();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int unsigned first;
    int unsigned order_ok;
    logic [31:0] word;
    logic [15:0] snap_seq;
    longint      snap_rtt;
    longint      rtt_read;
    xg_setup(64'd1_000_000_000, 32'd4000, 600_000);
    wait_recs(1, 100_000);
    read_counts(1'b1, 0, c0);
    first = recs_seen;

    // Natural order, then FOLLOW_UPs held behind maximum-length frames with
    // room for a whole message between them
    wait_recs(3, 100_000);
    tr_set(0, 1000, 1'b1, 12);
    wait_recs(2, 100_000);
    tr_set(0, 0, 1'b0, 1);
    wait_recs(1, 100_000);
    read_counts(1'b1, 0, c1);
    xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], recs_seen - first);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
    xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 0);

    // Window: each published exchange had its stamp at the engine before its FOLLOW_UP
    order_ok = 0;
    for (int i = first; i < recs.size(); i++) begin
      int s;
      int m;
      s = xg_find(xg_stamp_ev, KIND_SYNC, recs[i].seq);
      m = xg_find(xg_msg_ev, KIND_FOLLOW_UP, recs[i].seq);
      if (s >= 0 && m >= 0 && xg_stamp_ev[s].fs < xg_msg_ev[m].fs) order_ok++;
      if (s >= 0 && m >= 0) begin
        $display("seq %0d: FOLLOW_UP %0d cycles after the SYNC stamp", recs[i].seq,
                 xg_cycles(xg_msg_ev[m].fs, xg_stamp_ev[s].fs));
      end
    end
    if (order_ok < 5) fail($sformatf("only %0d exchanges had the stamp first", order_ok));

    // Snapshot: a record published after REC_SEQ was read does not change the snapshot
    u_s.u_apb.rd(RegRecSeq, word);
    snap_seq = word[15:0];
    snap_rtt = 0;
    foreach (recs[i]) if (recs[i].seq == snap_seq) snap_rtt = recs[i].rtt;
    wait_recs(1, 100_000);
    u_s.u_apb.rd64(RegRecRttLo, rtt_read);
    if (rtt_read != snap_rtt || recs[$].seq == snap_seq) begin
      fail($sformatf("REC_RTT %0d after a new record, snapshot of seq %0d holds %0d", rtt_read,
                     snap_seq, snap_rtt));
    end
    check_apb_record();
    u_s.u_apb.rd(RegRecSeq, word);
    if (word[15:0] != recs[$].seq) fail("REC_SEQ does not show the latest record");
  endtask

  // ===========================================================================
  // xchg_followup_first: FOLLOW_UP n reaches the engine before SYNC n's stamp
  // ===========================================================================

  task automatic test_xchg_followup_first();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int unsigned hits;
    logic [15:0] seqs[$];
    xg_setup(64'd1_000_000_000, 32'd4000, 700_000);
    wait_recs(1, 100_000);
    read_counts(1'b1, 0, c0);
    hits = 0;
    for (int n = 0; n < 4; n++) begin
      logic [15:0] seq;
      int          idx;
      wtt_stamp_t  st;
      logic [31:0] w[MsgWords];
      logic [31:0] q[$];
      int          s;
      int          m;
      lk_arm(0, 0, KIND_FOLLOW_UP);
      xg_next_sync(seq, idx);
      if (!u_m.u_true.stamp_at_edge(xg_qtime(0, idx), st)) fail("SYNC edge not in history");
      xg_follow_up(seq, st, w);
      foreach (w[k]) q.push_back(w[k]);
      if (xg_place_before(0, idx, q) < 0) fail("no room for the FOLLOW_UP before its SYNC");
      seqs.push_back(seq);
      wait_recs(1, 40_000);
      s = xg_find(xg_stamp_ev, KIND_SYNC, seq);
      m = xg_find(xg_msg_ev, KIND_FOLLOW_UP, seq);
      if (s >= 0 && m >= 0) begin
        $display("seq %0d: FOLLOW_UP %0d cycles before the SYNC stamp", seq,
                 xg_cycles(xg_stamp_ev[s].fs, xg_msg_ev[m].fs));
        if (xg_msg_ev[m].fs < xg_stamp_ev[s].fs) hits++;
      end
      if (!seq_published(seq)) fail($sformatf("exchange %0d opened by its FOLLOW_UP not published",
                                              seq));
    end
    read_counts(1'b1, 0, c1);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
    xg_delta("slave", "msg_bad", c0[CountMsgBad], c1[CountMsgBad], 0);
    if (lk_stat(0, 2) < 4) fail("the master's own FOLLOW_UPs were not removed");
    if (hits != 4) fail($sformatf("FOLLOW_UP first in %0d of 4 exchanges", hits));
    check_apb_record();
  endtask

  // ===========================================================================
  // xchg_same_cycle_stamp_followup: stamp and FOLLOW_UP of n in one cycle
  // ===========================================================================

  // The FOLLOW_UP is placed right behind its SYNC, and the receive slots from
  // the SYNC on are squeezed to half a period each, which brings the message
  // forward against the stamp to within about a cycle. The SYNC's arrival is
  // then swept over a clock period in eighths, with the words received in
  // lane 0 and then in lane 1, until both reach the engine in one cycle.
  task automatic test_xchg_same_cycle_stamp_followup();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int unsigned same;
    int unsigned trials;
    int          deltas[$];
    xg_setup(64'd1_000_000_000, 32'd4000, 1_500_000);
    check_truth = 1'b0;
    wait_recs(1, 100_000);
    read_counts(1'b1, 0, c0);
    same = 0;
    trials = 0;
    for (int t = 0; t < 32 && same == 0; t++) begin
      logic [15:0] seq;
      int          idx;
      int          fu_idx;
      int          end_idx;
      wtt_stamp_t  st;
      logic [31:0] w[MsgWords];
      logic [31:0] q[$];
      longint      squeeze;
      longint      phase;
      int          s;
      int          m;
      int          skip;
      skip = 0;
      squeeze = PeriodFs / 2 - longint'((t / 8) % 2) * (PeriodFs / 64);
      phase = longint'(t % 8) * (PeriodFs / 8);
      if (t % 16 == 0) begin
        lk_realign(0, 16, -1, t / 16);
        wait_link(0, 100_000);
        wait_recs(1, 40_000);
      end
      lk_arm(0, 0, KIND_FOLLOW_UP);
      xg_next_sync(seq, idx);
      if (!u_m.u_true.stamp_at_edge(xg_qtime(0, idx), st)) fail("SYNC edge not in history");
      xg_follow_up(seq, st, w);
      foreach (w[k]) q.push_back(w[k]);
      // Wait until the master's own FOLLOW_UP has been turned into fill words
      wait_cycles(80);
      idx = xg_find_marker(0, TypeSync, seq);
      end_idx = xg_place_after(0, idx, q, skip);
      if (end_idx < 0) begin
        fail("no room for the FOLLOW_UP behind its SYNC");
        continue;
      end
      xg_squeeze(0, idx, end_idx + 2 - idx + 12, squeeze, phase);
      trials++;
      wait_recs(1, 40_000);
      s = xg_find(xg_stamp_ev, KIND_SYNC, seq);
      m = xg_find(xg_msg_ev, KIND_FOLLOW_UP, seq);
      if (s < 0 || m < 0) begin
        fail($sformatf("seq %0d: stamp or FOLLOW_UP missing at the engine", seq));
        continue;
      end
      deltas.push_back(int'(xg_cycles(xg_msg_ev[m].fs, xg_stamp_ev[s].fs)));
      $display("seq %0d: squeeze %0d fs per slot, SYNC delayed %0d fs, FOLLOW_UP - stamp = %0d cycles",
               seq, squeeze, phase, deltas[$]);
      if (xg_msg_ev[m].fs == xg_stamp_ev[s].fs) same++;
      if (!seq_published(seq)) fail($sformatf("exchange %0d not published", seq));
      if (xg_count_of(xg_stx, KIND_DELAY_REQ, seq) != 1) begin
        fail($sformatf("%0d DELAY_REQs for seq %0d", xg_count_of(xg_stx, KIND_DELAY_REQ, seq),
                       seq));
      end
    end
    read_counts(1'b1, 0, c1);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
    xg_delta("slave", "msg_bad", c0[CountMsgBad], c1[CountMsgBad], 0);
    xg_delta("slave", "code_error", c0[CountCodeError], c1[CountCodeError], 0);
    $display("%0d trials, %0d with stamp and FOLLOW_UP in one cycle", trials, same);
    if (same == 0) fail("stamp and FOLLOW_UP never met in one cycle");
  endtask

  // ===========================================================================
  // xchg_event_crossing_busy: second SYNC marker while the first is in the crossing
  // ===========================================================================

  // The first marker toggles the crossing 6 rx cycles after its K28.5 is
  // sampled, and the acknowledge is seen back on rx_clk 11 or 12 cycles after
  // it, depending on the clk phase. A marker one or two words behind would
  // toggle 8 or 10 cycles after the first, so it finds the crossing busy at
  // every phase. Three words behind, it would toggle after 12 cycles, when
  // the crossing is already free for phases below half a period.
  task automatic test_xchg_event_crossing_busy();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    xg_setup(64'd1_000_000_000, 32'd4000, 600_000);
    wait_recs(1, 100_000);
    for (int trial = 0; trial < 4; trial++) begin
      logic [15:0] seq;
      logic [15:0] extra;
      int          idx;
      int          d;
      int          gap;
      logic [31:0] q[$];
      d = trial % 2;
      read_counts(1'b1, 0, c0);
      xg_next_sync(seq, idx);
      extra = seq + 16'h0040;
      q.push_back(xg_core_word(TypeSync, extra[15:8], extra[7:0]));
      xg_place_behind(0, TypeSync, seq, q, d);
      gap = xg_find_marker(0, TypeSync, extra) - xg_find_marker(0, TypeSync, seq);
      if (gap != 2 * (d + 1)) begin
        fail($sformatf("second SYNC placed %0d slots behind SYNC %0d, expected %0d", gap, seq,
                       2 * (d + 1)));
      end
      wait_recs(1, 40_000);
      wait_cycles(200);
      read_counts(1'b1, 0, c1);
      $display("second SYNC %0d words behind SYNC %0d: event_drop +%0d", d + 1, seq,
               c1[CountEventDrop] - c0[CountEventDrop]);
      xg_delta("slave", "event_drop", c0[CountEventDrop], c1[CountEventDrop], 1);
      xg_delta("slave", "code_error", c0[CountCodeError], c1[CountCodeError], 0);
      xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 0);
      if (!seq_published(seq)) fail($sformatf("exchange %0d not published", seq));
      if (xg_find(xg_stamp_ev, KIND_SYNC, extra) >= 0) fail("the dropped event was stamped");
      if (xg_sent_dreq(extra, 0)) fail("a DELAY_REQ answered the dropped event");
    end
  endtask

  // ===========================================================================
  // xchg_master_queue_full: DELAY_REQs faster than the master can answer
  // ===========================================================================

  task automatic test_xchg_master_queue_full();
    /*verilator no_inline_task*/
    int unsigned cm0[NumCounts];
    int unsigned cm1[NumCounts];
    int unsigned cs0[NumCounts];
    int unsigned cs1[NumCounts];
    localparam int unsigned Sent = 8;
    localparam int unsigned Held = 6;  // framer, request register and a queue of four
    logic [15:0] seqs[$];
    logic [15:0] last_sync;
    int          answered[$];
    longint      start_fs;
    int          start;
    int          last;
    xg_setup(64'd2_000_000_000, 32'd8000, 800_000);
    wait_recs(2, 100_000);
    wait_cycles(1500);
    read_counts(1'b0, 0, cm0);
    read_counts(1'b1, 0, cs0);
    start_fs = longint'($time);

    // Maximum-length frames hold the master's transmit path
    tr_set(0, 1000, 1'b1, 1);
    wait_cycles(20);

    // Eight DELAY_REQs, 16 words apart so that each clears the event crossing.
    // Their low bytes lie 64 and more below the last SYNC, away from every
    // live number, and the master extends them to the older numbers.
    last_sync = 16'(g_link[0].u_ms.last_sync16);
    start = xg_qsize(1) - 2 * (16 * Sent + 4);
    while (start > 0 && xg_word_at(1, start) == '0) start--;
    last = start;
    for (int i = 0; i < Sent; i++) begin
      logic [15:0] seq;
      logic [31:0] q[$];
      seq = last_sync - 16'd64 - 16'(i);
      seqs.push_back(ref_resp_seq(last_sync, seq[7:0]));
      q.push_back(xg_core_word(TypeDelayReq, 8'h00, seq[7:0]));
      last = xg_place_after(1, last, q, (i == 0) ? 0 : 15);
      if (last < 0) begin
        fail("no room for the DELAY_REQs on the link");
        return;
      end
    end
    wait_cycles(3000);
    tr_set(0, 0, 1'b0, 1);
    wait_cycles(12_000);
    read_counts(1'b0, 0, cm1);
    read_counts(1'b1, 0, cs1);
    foreach (xg_mtx[i]) begin
      if (xg_mtx[i].kind == KIND_DELAY_RESP && xg_mtx[i].fs > start_fs) begin
        foreach (seqs[j]) if (xg_mtx[i].seq == seqs[j]) answered.push_back(j);
      end
    end
    $display("DELAY_RESPs answered: %p", answered);
    if (answered.size() != Held) fail($sformatf("%0d DELAY_RESPs, expected %0d", answered.size(),
                                                Held));
    foreach (answered[i]) if (answered[i] != i) fail("DELAY_RESPs out of order or not the first");
    xg_delta("master", "resp_drop", cm0[CountRespDrop], cm1[CountRespDrop], Sent - Held);
    xg_delta("master", "event_drop", cm0[CountEventDrop], cm1[CountEventDrop], 0);
    xg_delta("master", "code_error", cm0[CountCodeError], cm1[CountCodeError], 0);
    xg_delta("slave", "unknown_seq", cs0[CountUnknownSeq], cs1[CountUnknownSeq], Held);
    wait_recs(2, 60_000);
  endtask

  // ===========================================================================
  // xchg_late_delay_resp: DELAY_RESP n after entry n timed out
  // ===========================================================================

  task automatic test_xchg_late_delay_resp();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    logic [31:0] value;
    xg_setup(64'd1_000_000_000, 32'd4000, 700_000);
    wait_recs(1, 100_000);
    for (int n = 0; n < 2; n++) begin
      logic [15:0] seq;
      int          idx;
      longint      fs;
      longint      resp_fs;
      longint      timeout_fs;
      read_counts(1'b1, 0, c0);
      xg_next_sync(seq, idx);
      // Frames from the moment the FOLLOW_UP has left until the DELAY_RESP
      // has, with two IDLE words between frames, the least that lets a
      // message header out
      xg_wait_tx(1'b0, KIND_FOLLOW_UP, seq, 0, 20_000, fs);
      tr_set(0, 1000, 1'b1, 2);
      timeout_fs = -1;
      resp_fs = -1;
      while (resp_fs < 0 && errors == 0) begin
        int i;
        i = xg_find(xg_mtx, KIND_DELAY_RESP, seq);
        if (i >= 0) resp_fs = xg_mtx[i].fs;
        if (timeout_fs < 0) begin
          u_s.u_apb.read_count(0, CountTimeout, value);
          if (value != c0[CountTimeout]) timeout_fs = longint'($time);
        end
        if (xg_cycles(longint'($time), fs) > 30_000) fail("DELAY_RESP never sent");
        @(posedge clk_m);
      end
      tr_set(0, 0, 1'b0, 1);
      wait_cycles(3000);
      read_counts(1'b1, 0, c1);
      $display("seq %0d: timeout counted %0d cycles before the DELAY_RESP left the master", seq,
               (timeout_fs < 0) ? -1 : xg_cycles(resp_fs, timeout_fs));
      if (timeout_fs < 0 || timeout_fs > resp_fs) fail("the entry had not timed out first");
      xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 1);
      xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 1);
      if (seq_published(seq)) fail($sformatf("exchange %0d published after its timeout", seq));
      wait_recs(1, 40_000);
    end
  endtask

  // ===========================================================================
  // xchg_followup_claims_slot: FOLLOW_UP n+4 claims the slot of open entry n
  // ===========================================================================

  task automatic test_xchg_followup_claims_slot();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    logic [15:0] seq_lost;
    logic [15:0] seq;
    int          idx;
    int          s;
    int          m;
    wtt_stamp_t  st;
    logic [31:0] w[MsgWords];
    logic [31:0] q[$];
    xg_setup(64'd1_000_000_000, 32'd4000, 900_000);
    wait_recs(1, 100_000);
    u_s.u_apb.wr(RegXchgTimeout, 32'd80_000);
    read_counts(1'b1, 0, c0);

    // Entry n stays open without its DELAY_RESP
    lk_arm(0, 0, KIND_DELAY_RESP);
    xg_next_sync(seq_lost, idx);
    for (int i = 0; i < 3; i++) xg_next_sync(seq, idx);

    // FOLLOW_UP n+4 placed before SYNC n+4, the master's own removed
    xg_next_sync(seq, idx);
    lk_arm(0, 0, KIND_FOLLOW_UP);
    if (seq != seq_lost + 16'd4) fail("SYNC numbers not consecutive");
    if (!u_m.u_true.stamp_at_edge(xg_qtime(0, idx), st)) fail("SYNC edge not in history");
    xg_follow_up(seq, st, w);
    foreach (w[k]) q.push_back(w[k]);
    if (xg_place_before(0, idx, q) < 0) fail("no room for FOLLOW_UP n+4");
    wait_recs(1, 40_000);
    wait_cycles(200);
    read_counts(1'b1, 0, c1);
    s = xg_find(xg_stamp_ev, KIND_SYNC, seq);
    m = xg_find(xg_msg_ev, KIND_FOLLOW_UP, seq);
    if (s < 0 || m < 0 || xg_msg_ev[m].fs >= xg_stamp_ev[s].fs) begin
      fail("FOLLOW_UP n+4 did not reach the engine before its SYNC stamp");
    end
    xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 1);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
    xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], 4);
    if (seq_published(seq_lost)) fail("the entry without DELAY_RESP was published");
    if (!seq_published(seq)) fail("exchange n+4 not published");
    for (int i = 1; i < 4; i++) begin
      if (!seq_published(seq_lost + 16'(i))) fail($sformatf("exchange n+%0d not published", i));
    end
  endtask

  // ===========================================================================
  // xchg_old_sync_stamp_after_newer: stale SYNC n stamp after n+4 took the slot
  // ===========================================================================

  task automatic test_xchg_old_sync_stamp_after_newer();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    logic [15:0] seq_old;
    logic [15:0] seq;
    int          idx;
    longint      start_fs;
    logic [31:0] q[$];
    xg_setup(64'd1_000_000_000, 32'd4000, 900_000);
    wait_recs(1, 100_000);
    u_s.u_apb.wr(RegXchgTimeout, 32'd80_000);
    read_counts(1'b1, 0, c0);
    start_fs = longint'($time);

    // SYNC n lost, FOLLOW_UP n opens entry n alone
    lk_arm(0, 3, KIND_SYNC);
    xg_next_sync(seq_old, idx);
    for (int i = 0; i < 3; i++) xg_next_sync(seq, idx);

    // SYNC n+4 lost too, so FOLLOW_UP n+4 claims the slot
    lk_arm(0, 3, KIND_SYNC);
    xg_next_sync(seq, idx);
    if (seq != seq_old + 16'd4) fail("SYNC numbers not consecutive");

    // A stale copy of SYNC n right behind FOLLOW_UP n+4
    q.push_back(xg_core_word(TypeSync, seq_old[15:8], seq_old[7:0]));
    xg_place_behind(0, TypeFollowUp, seq, q, 1);
    wait_cycles(6000);
    read_counts(1'b1, 0, c1);
    begin
      int f;
      int s;
      f = xg_find(xg_msg_ev, KIND_FOLLOW_UP, seq);
      s = xg_find(xg_stamp_ev, KIND_SYNC, seq_old, start_fs + 1000 * PeriodFs);
      if (f < 0 || s < 0 || xg_stamp_ev[s].fs <= xg_msg_ev[f].fs) begin
        fail("the stale SYNC stamp did not follow FOLLOW_UP n+4 at the engine");
      end
    end
    xg_delta("slave", "code_error", c0[CountCodeError], c1[CountCodeError], 2);
    xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 1);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 1);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
    if (xg_sent_dreq(seq_old, start_fs)) fail("a DELAY_REQ answered the stale SYNC stamp");
    if (xg_sent_dreq(seq, start_fs)) fail("a DELAY_REQ was sent for the lost SYNC n+4");
    if (seq_published(seq_old) || seq_published(seq)) fail("an exchange without its SYNC was published");
    wait_recs(2, 40_000);
  endtask

  // ===========================================================================
  // Injected exchanges: SYNC m and its FOLLOW_UP placed in the fill words
  // before the master's SYNC n, so that m completes just ahead of n
  // ===========================================================================

  function automatic int xg_inject_exchange(int idx, logic [15:0] m);
    int          j;
    wtt_stamp_t  st;
    logic [31:0] w[MsgWords];
    j = idx - 2 * (1 + MsgWords);
    for (int k = 0; k < 1 + MsgWords; k++) if (!xg_is_idle(0, j + 2 * k)) return -1;
    xg_put(0, j, xg_core_word(TypeSync, m[15:8], m[7:0]));
    st = xg_note_sync(m, xg_qtime(0, j));
    xg_follow_up(m, st, w);
    for (int k = 0; k < MsgWords; k++) xg_put(0, j + 2 + 2 * k, w[k]);
    return j;
  endfunction

  // First slot of a run of count IDLE words, at least skip words after slot i
  function automatic int xg_idle_run_after(int unsigned id, int i, int count, int skip);
    int j;
    int run;
    int first;
    j = i + 2 + 2 * skip;
    run = 0;
    first = -1;
    while (j + 1 < xg_qsize(id)) begin
      if (xg_is_idle(id, j)) begin
        if (run == 0) first = j;
        run++;
        if (run == count) return first;
        j += 2;
      end else begin
        run = 0;
        j += (xg_word_at(id, j) == '0) ? 1 : 2;
      end
    end
    return -1;
  endfunction

  // Exchange c placed at least skip words behind the DELAY_RESP n, FOLLOW_UP
  // first or SYNC first
  task automatic xg_place_claim(logic [15:0] n, logic [15:0] c, bit followup_first, int skip);
    /*verilator no_inline_task*/
    int          i;
    int          j;
    int          sync_slot;
    longint      start;
    wtt_stamp_t  st;
    logic [31:0] w[MsgWords];
    start = u_m.cycles;
    forever begin
      i = xg_find_msg_end(0, TypeDelayResp, n);
      j = (i < 0) ? -1 : xg_idle_run_after(0, i, 1 + MsgWords, skip);
      if (j >= 0) break;
      if (u_m.cycles - start > 30_000) begin
        fail("no room for the claiming exchange");
        return;
      end
      @(posedge clk_m);
    end
    sync_slot = followup_first ? j + 2 * MsgWords : j;
    xg_put(0, sync_slot, xg_core_word(TypeSync, c[15:8], c[7:0]));
    st = xg_note_sync(c, xg_qtime(0, sync_slot));
    xg_follow_up(c, st, w);
    for (int k = 0; k < MsgWords; k++) xg_put(0, followup_first ? j + 2 * k : j + 2 + 2 * k, w[k]);
  endtask

  // First piece of exchange c at the engine
  function automatic longint xg_first_piece(logic [15:0] c);
    int s;
    int m;
    s = xg_find(xg_stamp_ev, KIND_SYNC, c);
    m = xg_find(xg_msg_ev, KIND_FOLLOW_UP, c);
    if (s < 0 && m < 0) return -1;
    if (s < 0) return xg_msg_ev[m].fs;
    if (m < 0) return xg_stamp_ev[s].fs;
    return (xg_stamp_ev[s].fs < xg_msg_ev[m].fs) ? xg_stamp_ev[s].fs : xg_msg_ev[m].fs;
  endfunction

  function automatic longint xg_last_piece(logic [15:0] n);
    int r;
    r = xg_find(xg_msg_ev, KIND_DELAY_RESP, n);
    return (r < 0) ? -1 : xg_msg_ev[r].fs;
  endfunction

  // ===========================================================================
  // xchg_ready_slot_busy_arith: a newer number meets a ready entry
  // ===========================================================================

  // Entry n is ready and waits while the arithmetic computes m. SYNC and
  // FOLLOW_UP of a newer number for n's slot arrive then and are dropped.

  task automatic test_xchg_ready_slot_busy_arith();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int unsigned hits;
    xg_setup(64'd1_000_000_000, 32'd4000, 800_000);
    wait_recs(1, 100_000);
    hits = 0;
    for (int t = 0; t < 2; t++) begin
      logic [15:0] n;
      logic [15:0] m;
      logic [15:0] c;
      int          idx;
      longint      claim;
      longint      last_n;
      longint      rec_m;
      read_counts(1'b1, 0, c0);
      xg_next_sync(n, idx);
      m = n - 16'h0082;
      c = n - 16'h0084;
      if (xg_inject_exchange(idx, m) < 0) fail("no room for exchange m before SYNC n");
      xg_place_claim(n, c, t[0], 0);
      wait_cycles(6000);
      read_counts(1'b1, 0, c1);
      claim = xg_first_piece(c);
      last_n = xg_last_piece(n);
      rec_m = xg_rec_time(m);
      $display("n %0d: claim by %0d %0d cycles after n completed, %0d cycles before m's record",
               n, c, xg_cycles(claim, last_n), xg_cycles(rec_m, claim));
      // Window: n complete and waiting, the arithmetic busy with m
      if (claim > last_n + 2 * PeriodFs && rec_m > claim + 8 * PeriodFs &&
          xg_last_piece(m) < last_n) begin
        hits++;
      end else begin
        fail("the claim did not arrive while n was ready and m in the arithmetic");
      end
      xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 0);
      xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 2);
      xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], 2);
      if (!seq_published(n)) fail($sformatf("ready exchange %0d was lost", n));
      if (!seq_published(m)) fail($sformatf("exchange m %0d not published", m));
      if (seq_published(c)) fail($sformatf("exchange %0d that met a ready entry was published", c));
      if (xg_sent_dreq(c, 0)) fail($sformatf("a DELAY_REQ answered the dropped SYNC %0d", c));
    end
    if (hits != 2) fail("window missed");
  endtask

  // ===========================================================================
  // xchg_timeout_while_ready: timer of a ready entry expires behind the arithmetic
  // ===========================================================================

  task automatic test_xchg_timeout_while_ready();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    longint      open_n;
    longint      last_n;
    longint      rec_m;
    longint      lo;
    longint      hi;
    int unsigned hits;
    xg_setup(64'd1_000_000_000, 32'd4000, 900_000);
    wait_recs(1, 100_000);
    hits = 0;
    lo = 0;
    hi = 0;
    for (int t = 0; t < 4; t++) begin
      logic [15:0] n;
      logic [15:0] m;
      int          idx;
      longint      timeout;
      // First run measures the window, later ones put the expiry in it
      timeout = (t == 0) ? 4000 : lo + (hi - lo) * longint'(t) / 4;
      u_s.u_apb.wr(RegXchgTimeout, 32'(timeout));
      read_counts(1'b1, 0, c0);
      xg_next_sync(n, idx);
      m = n - 16'h0082;
      if (xg_inject_exchange(idx, m) < 0) fail("no room for exchange m before SYNC n");
      wait_cycles(6000);
      read_counts(1'b1, 0, c1);
      idx = xg_find(xg_stamp_ev, KIND_SYNC, n);
      open_n = (idx < 0) ? -1 : xg_stamp_ev[idx].fs;
      last_n = xg_last_piece(n);
      rec_m = xg_rec_time(m);
      if (open_n < 0 || last_n < 0 || rec_m < 0 || xg_last_piece(m) > last_n) begin
        fail("exchange m did not complete ahead of n");
        continue;
      end
      if (t == 0) begin
        lo = xg_cycles(last_n, open_n) + 3;
        hi = xg_cycles(rec_m, open_n) - 8;
        $display("n ready %0d cycles after opening, arithmetic free %0d cycles after", lo, hi);
      end else begin
        $display("timeout %0d: n ready at %0d, expiry at %0d, arithmetic free at %0d", timeout,
                 xg_cycles(last_n, open_n), timeout, xg_cycles(rec_m, open_n));
        if (timeout > xg_cycles(last_n, open_n) + 1 && timeout < xg_cycles(rec_m, open_n) - 6) hits++;
      end
      xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
      xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], 2);
      if (!seq_published(n)) fail($sformatf("exchange %0d waiting for the arithmetic was lost", n));
      if (!seq_published(m)) fail($sformatf("exchange m %0d not published", m));
    end
    if (hits < 3) fail($sformatf("timer expired while waiting in %0d of 3 runs", hits));
    u_s.u_apb.wr(RegXchgTimeout, 32'd4000);
    wait_recs(1, 40_000);
  endtask

  // ===========================================================================
  // xchg_slot_claim_during_arith: a newer number takes the slot while n is computed
  // ===========================================================================

  task automatic test_xchg_slot_claim_during_arith();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    int          offsets[5] = '{0, 0, 40, 140, 270};
    int unsigned hits;
    xg_setup(64'd2_000_000_000, 32'd8000, 900_000);
    wait_recs(1, 100_000);
    hits = 0;
    for (int t = 0; t < 5; t++) begin
      logic [15:0] n;
      logic [15:0] c;
      int          idx;
      longint      claim;
      longint      last_n;
      longint      rec_n;
      read_counts(1'b1, 0, c0);
      xg_next_sync(n, idx);
      c = n - 16'h0084;
      xg_place_claim(n, c, t != 1, offsets[t]);
      wait_cycles(6000);
      read_counts(1'b1, 0, c1);
      claim = xg_first_piece(c);
      last_n = xg_last_piece(n);
      rec_n = xg_rec_time(n);
      $display("n %0d: claim by %0d (%s first) %0d cycles after n completed, %0d before its record",
               n, c, (t != 1) ? "FOLLOW_UP" : "SYNC", xg_cycles(claim, last_n),
               xg_cycles(rec_n, claim));
      if (rec_n > 0 && claim > last_n && claim < rec_n) hits++;
      else fail("the claim did not arrive while n was in the arithmetic");
      xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 0);
      xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
      xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], 2);
      if (!seq_published(n)) fail($sformatf("exchange %0d not published", n));
      if (!seq_published(c)) fail($sformatf("claiming exchange %0d not opened normally", c));
    end
    check_apb_record();
    if (hits != 5) fail("window missed");
  endtask

  // ===========================================================================
  // xchg_master_step_followup_late: master steps before its FOLLOW_UP leaves
  // ===========================================================================

  longint xg_mstep_fs[$];
  logic [7:0] xg_last_epoch_m;
  initial xg_last_epoch_m = '0;
  always @(posedge clk_m) begin
    if (now_m.epoch != xg_last_epoch_m) xg_mstep_fs.push_back(longint'($time));
    xg_last_epoch_m = now_m.epoch;
  end

  task automatic test_xchg_master_step_followup_late();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    xg_setup(64'd1_000_000_000, 32'd30_000, 900_000);
    wait_recs(1, 100_000);
    for (int t = 0; t < 2; t++) begin
      logic [15:0] seq;
      int          idx;
      longint      amount;
      longint      fu_fs;
      longint      resp_fs;
      longint      dreq_fs;
      longint      step_fs;
      longint      sync_t;
      int unsigned b;
      wtt_stamp_t  st;
      int          fu;
      int          resp;
      amount = (t == 0) ? 64'sd65_536_000 : -64'sd65_536_000;
      u_m.u_apb.wr(RegStepSecLo, 32'h0);
      u_m.u_apb.wr(RegStepSecHi, 32'h0);
      u_m.u_apb.wr(RegStepSubLo, amount[31:0]);
      u_m.u_apb.wr(RegStepSubHi, {17'h0, amount[46:32]});
      read_counts(1'b1, 0, c0);
      // two IDLE words between frames, the least that lets a message header out
      tr_set(0, 1000, 1'b1, 2);
      xg_next_sync(seq, idx);
      sync_t = xg_qtime(0, idx);
      if (!u_m.u_true.stamp_at_edge(sync_t, st)) fail("SYNC edge not in history");
      u_m.u_apb.wr(RegStepCmd, 32'h1);
      xg_wait_tx(1'b0, KIND_FOLLOW_UP, seq, 0, 40_000, fu_fs);
      xg_wait_tx(1'b0, KIND_DELAY_RESP, seq, 0, 40_000, resp_fs);
      tr_set(0, 0, 1'b0, 1);
      step_fs = xg_mstep_fs[$];
      fu = xg_find(xg_mtx, KIND_FOLLOW_UP, seq);
      resp = xg_find(xg_mtx, KIND_DELAY_RESP, seq);
      void'(lk_rx_mark(1, int'(KIND_DELAY_REQ) * 65536 + int'(seq), dreq_fs, b));
      $display("seq %0d: step %0d cycles after the SYNC, FOLLOW_UP left %0d cycles after the step",
               seq, (step_fs - sync_t) / PeriodFs, (fu_fs - step_fs) / PeriodFs);
      if (!(step_fs > sync_t && fu_fs > step_fs && dreq_fs > step_fs)) begin
        fail("the step did not fall between the SYNC and its FOLLOW_UP and DELAY_REQ");
      end
      if (fu < 0 || xg_mtx[fu].epoch != st.epoch) fail("FOLLOW_UP does not carry the SYNC's epoch");
      if (resp < 0 || xg_mtx[resp].epoch != st.epoch + 8'd1) begin
        fail("DELAY_RESP does not carry the new epoch");
      end
      wait_cycles(3000);
      read_counts(1'b1, 0, c1);
      xg_delta("slave", "epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 1);
      if (seq_published(seq)) fail($sformatf("exchange %0d across the master step was published", seq));
      wait_recs(1, 60_000);
    end
    check_traffic(0, 10);
  endtask

  // ===========================================================================
  // Register step timing on the slave
  // ===========================================================================

  // Cycles from the start of the STEP_CMD write to the first cycle of the new epoch
  task automatic xg_step_latency(output longint lead_fs);
    /*verilator no_inline_task*/
    longint issue;
    int     steps_old;
    steps_old = xg_step_fs.size();
    issue = longint'($time);
    u_s.u_apb.wr(RegStepCmd, 32'h1);
    while (xg_step_fs.size() == steps_old) @(posedge clk_s);
    lead_fs = xg_step_fs[$] - issue;
  endtask

  task automatic xg_step_amount(longint amount);
    /*verilator no_inline_task*/
    u_s.u_apb.wr(RegStepSecLo, 32'h0);
    u_s.u_apb.wr(RegStepSecHi, 32'h0);
    u_s.u_apb.wr(RegStepSubLo, amount[31:0]);
    u_s.u_apb.wr(RegStepSubHi, {17'h0, amount[46:32]});
  endtask

  // ===========================================================================
  // xchg_slave_step_sync_in_merger: step while SYNC n's event is in the merger
  // ===========================================================================

  // The step is aimed by the STEP_CMD write time at a sweep of offsets after
  // the SYNC's arrival. A run hits the window when the stamp reaches the
  // engine carrying an epoch that is no longer current.
  task automatic test_xchg_slave_step_sync_in_merger();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    longint      lead_fs;
    int unsigned hits;
    int unsigned runs;
    xg_setup(64'd1_000_000_000, 32'd4000, 1_500_000);
    wait_recs(1, 100_000);
    xg_step_amount(64'sd65_536_000);
    xg_step_latency(lead_fs);
    $display("register step applied %0d cycles after its write starts", lead_fs / PeriodFs);
    hits = 0;
    runs = 0;
    for (int t = 0; t < 16 && !(hits >= 2 && t >= 8); t++) begin
      logic [15:0] seq;
      int          idx;
      longint      tx_lat;
      longint      rx_lat;
      longint      fiber;
      longint      arrival;
      int          s;
      int          steps_before;
      longint      step_fs;
      bit          hit;
      xg_step_amount((t % 2 == 0) ? -64'sd65_536_000 : 64'sd65_536_000);
      read_counts(1'b1, 0, c0);
      xg_next_sync(seq, idx);
      lk_get(0, tx_lat, rx_lat, fiber);
      arrival = xg_qtime(0, idx) + tx_lat + fiber + CharFs + rx_lat;
      steps_before = xg_step_fs.size();
      xg_wait_fs(arrival + longint'(6 + t) * PeriodFs - lead_fs);
      u_s.u_apb.wr(RegStepCmd, 32'h1);
      wait_cycles(6000);
      read_counts(1'b1, 0, c1);
      runs++;
      if (xg_step_fs.size() == steps_before) begin
        fail("step not applied");
        continue;
      end
      step_fs = xg_step_fs[steps_before];
      s = xg_find(xg_stamp_ev, KIND_SYNC, seq);
      if (s < 0) begin
        fail($sformatf("no stamp for SYNC %0d", seq));
        continue;
      end
      hit = xg_stamp_ev[s].epoch != xg_stamp_ev[s].aux;
      $display("SYNC %0d: step %0d cycles after arrival, stamp %0d cycles after arrival, %s", seq,
               (step_fs - arrival) / PeriodFs, (xg_stamp_ev[s].fs - arrival) / PeriodFs,
               hit ? "stamp of the old epoch" : (step_fs <= xg_stamp_ev[s].fs) ?
               "stamp of the new epoch" : "step after the stamp");
      if (hit) begin
        hits++;
        xg_delta("slave", "epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 0);
        xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 1);
        if (xg_sent_dreq(seq, arrival)) fail("a DELAY_REQ answered the old-epoch stamp");
        if (seq_published(seq)) fail("the exchange of the old-epoch stamp was published");
      end else if (step_fs <= xg_stamp_ev[s].fs) begin
        xg_delta("slave", "epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 0);
        xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 0);
        if (!seq_published(seq)) fail("exchange stamped after the step was not published");
      end else begin
        xg_delta("slave", "epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 0);
        xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 1);
        if (seq_published(seq)) fail("exchange open at the step was published");
      end
    end
    $display("%0d of %0d runs stamped in the old epoch", hits, runs);
    if (hits == 0) fail("the step never fell while a SYNC was in the merger");
    wait_recs(1, 40_000);
  endtask

  // ===========================================================================
  // xchg_slave_step_during_arith: step while exchange n is computed
  // ===========================================================================

  // Servo enabled with the phase gains of the sync interval and waited into PHASE
  task automatic xg_servo_phase(longint limit, int unsigned sync_log2 = 14);
    /*verilator no_inline_task*/
    logic [31:0] status;
    longint      start;
    u_s.u_apb.wr(RegPhaseKp, {11'h0, 5'(sync_log2 - 14), 16'hBAAB});
    u_s.u_apb.wr(RegPhaseKi, {11'h0, 5'(sync_log2 - 10), 16'hD555});
    u_s.u_apb.tt_enable(32'h1);
    start = u_m.cycles;
    do begin
      wait_cycles(2000);
      u_s.u_apb.rd(RegStatus, status);
      if (u_m.cycles - start > limit) begin
        fail("servo never reached PHASE");
        return;
      end
    end while (status[14:12] != 3'(SERVO_PHASE));
  endtask

  function automatic int xg_loads_between(longint from_fs, longint to_fs);
    int n;
    n = 0;
    foreach (xg_dac_fs[i]) if (xg_dac_fs[i] > from_fs && xg_dac_fs[i] < to_fs) n++;
    return n;
  endfunction

  // The record computed across the step is still published with its own
  // local epoch and reaches the REC registers. The servo in PHASE must drop
  // it: no loop update and no step, while the next record of the new epoch
  // steers. The step is 2 ns, below STEP_THRESH.
  task automatic test_xchg_slave_step_during_arith();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    longint      lead_fs;
    int          offsets[3] = '{80, 300, 560};
    int unsigned in_phase;
    logic [31:0] word;
    logic [31:0] status;
    xg_setup(64'd1_000_000_000, 32'd4000, 1_500_000);
    wait_recs(1, 100_000);
    xg_servo_phase(600_000);
    in_phase = 0;
    xg_step_amount(64'sd131_072);
    xg_step_latency(lead_fs);
    for (int t = 0; t < 3; t++) begin
      logic [15:0] seq;
      int          idx;
      int          r;
      int          steps_before;
      longint      last;
      longint      rec_fs;
      longint      next_fs;
      logic [7:0]  epoch;
      wait_recs(2, 40_000);
      xg_step_amount((t % 2 == 0) ? -64'sd131_072 : 64'sd131_072);
      read_counts(1'b1, 0, c0);
      epoch = now_s.epoch;
      xg_next_sync(seq, idx);
      r = -1;
      while (r < 0) begin
        @(posedge clk_s);
        r = xg_find(xg_msg_ev, KIND_DELAY_RESP, seq);
      end
      last = xg_msg_ev[r].fs;
      steps_before = xg_step_fs.size();
      xg_wait_fs(last + longint'(offsets[t]) * PeriodFs - lead_fs);
      u_s.u_apb.wr(RegStepCmd, 32'h1);
      wait_cycles(1000);
      read_counts(1'b1, 0, c1);
      rec_fs = xg_rec_time(seq);
      if (xg_step_fs.size() != steps_before + 1) fail("exactly one step expected");
      else begin
        $display("seq %0d: step %0d cycles after the last piece, record %0d cycles after it", seq,
                 (xg_step_fs[steps_before] - last) / PeriodFs, (rec_fs - last) / PeriodFs);
        if (xg_step_fs[steps_before] <= last + 2 * PeriodFs || rec_fs < 0 ||
            xg_step_fs[steps_before] >= rec_fs) begin
          fail("the step did not fall inside the computation");
        end
      end
      if (rec_fs < 0) begin
        fail($sformatf("exchange %0d computed across the step was not published", seq));
        continue;
      end
      if (recs[$].seq != seq || recs[$].local_epoch != epoch) begin
        fail("the record does not carry the epoch of its timestamps");
      end
      xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 0);
      xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], 1);
      u_s.u_apb.rd(RegRecSeq, word);
      if (word[15:0] != seq || word[23:16] != epoch) begin
        fail($sformatf("REC_SEQ %h, expected seq %0d of epoch %0d", word, seq, epoch));
      end
      u_s.u_apb.rd(RegStatus, status);
      if (status[31:24] != epoch + 8'd1) fail("epoch did not advance by exactly one");

      // Dropped by the servo, while the next record steers. A run counts only
      // when the servo was in PHASE at both records.
      wait_recs(1, 40_000);
      next_fs = xg_rec_fs[$];
      wait_cycles(100);
      $display("dac_load after the old-epoch record: %0d, after the next record: %0d, servo %s %s",
               xg_loads_between(rec_fs, rec_fs + 60 * PeriodFs),
               xg_loads_between(next_fs, next_fs + 60 * PeriodFs),
               xg_rec_state[$-1].name(), xg_rec_state[$].name());
      if (xg_rec_state[$-1] == SERVO_PHASE && xg_rec_state[$] == SERVO_PHASE) begin
        in_phase++;
        if (xg_loads_between(rec_fs, rec_fs + 60 * PeriodFs) != 0) begin
          fail("the servo used the old-epoch record");
        end
        if (xg_loads_between(next_fs, next_fs + 60 * PeriodFs) != 1) begin
          fail("the next record did not steer, so the check above proves nothing");
        end
      end
      if (xg_step_fs.size() != steps_before + 1) fail("the servo stepped");
    end
    if (in_phase == 0) fail("the servo was never in PHASE around a record computed across a step");
  endtask

  // ===========================================================================
  // xchg_role_loss_mid_exchange: slave role cleared with entries open
  // ===========================================================================

  task automatic test_xchg_role_loss_mid_exchange();
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    logic [15:0] seqs[$];
    logic        err;
    xg_setup(64'd1_000_000_000, 32'd4000, 900_000);
    wait_recs(1, 100_000);
    u_s.u_apb.wr(RegXchgTimeout, 32'd80_000);
    read_counts(1'b1, 0, c0);
    for (int i = 0; i < 3; i++) begin
      logic [15:0] seq;
      int          idx;
      longint dropped;
      dropped = lk_stat(0, 2);
      if (i < 2) lk_arm(0, 0, KIND_DELAY_RESP);
      xg_next_sync(seq, idx);
      seqs.push_back(seq);
      if (i < 2) begin
        while (lk_stat(0, 2) == dropped) @(posedge clk_m);
      end
    end

    // Entry of the third SYNC open and waiting for its DELAY_RESP
    while (xg_find(xg_stamp_ev, KIND_SYNC, seqs[2]) < 0) @(posedge clk_s);
    wait_cycles(100);
    u_s.u_apb.tt_set_roles(ROLE_DISABLED, ROLE_DISABLED, err);
    if (err) fail("ROLES write gave PSLVERR");
    wait_cycles(300);
    u_s.u_apb.tt_set_roles(ROLE_SLAVE, ROLE_DISABLED, err);
    if (err) fail("ROLES write gave PSLVERR");
    u_s.u_apb.wr(RegXchgTimeout, 32'd4000);
    wait_recs(2, 60_000);
    read_counts(1'b1, 0, c1);
    xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 3);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 0);
    foreach (seqs[i]) if (seq_published(seqs[i])) fail($sformatf("exchange %0d open at the role change was published", seqs[i]));
  endtask

  // ===========================================================================
  // Master clock-domain reset: sequence number and epoch restart at 0
  // ===========================================================================

  task automatic xg_master_reset(output longint role_fs);
    /*verilator no_inline_task*/
    u_m.rst_n = 1'b0;
    wait_cycles(20);
    u_m.rst_n = 1'b1;
    repeat (40) @(posedge u_m.pclk);
    configure_node(1'b0, 0);
    role_fs = longint'($time);
  endtask

  // First SYNC after MASTER was set, and the quiet period before it
  task automatic xg_first_sync(longint role_fs, output logic [15:0] seq, output int idx,
                               output longint sync_fs);
    /*verilator no_inline_task*/
    longint quiet;
    xg_next_sync(seq, idx);
    sync_fs = (idx < 0) ? longint'($time) : xg_qtime(0, idx);
    quiet = (sync_fs - role_fs) / PeriodFs;
    $display("first SYNC (seq %0d) %0d cycles after MASTER was set", seq, quiet);
    if (seq != 0) fail($sformatf("first SYNC after rst_n has seq %0d", seq));
    if (quiet < 2 * longint'(xchg_timeout_cycles) - 16) begin
      fail($sformatf("first SYNC %0d cycles after MASTER was set, quiet period is %0d", quiet,
                     2 * xchg_timeout_cycles));
    end
  endtask

  task automatic xg_reset_setup();
    /*verilator no_inline_task*/
    xg_setup(64'd3_000_000_000, 32'd20_000, 1_500_000);
    xg_alias_on = 1'b1;
    wait_recs(2, 200_000);
  endtask

  // Master port DELAY_REQ arrivals and DELAY_RESPs between two instants
  function automatic int xg_resps_between(logic [15:0] seq, longint from_fs, longint to_fs);
    int n;
    n = 0;
    foreach (xg_mtx[i]) begin
      if (xg_mtx[i].kind == KIND_DELAY_RESP && xg_mtx[i].seq == seq && xg_mtx[i].fs > from_fs &&
          xg_mtx[i].fs < to_fs) n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // xchg_master_reset_sync_alias: old and new SYNC 0 of two incarnations
  // ===========================================================================

  task automatic test_xchg_master_reset_sync_alias();
    /*verilator no_inline_task*/
    int unsigned cs0[NumCounts];
    int unsigned cs1[NumCounts];
    longint      role1;
    longint      role2;
    longint      sync_fs;
    longint      old_fs;
    logic [15:0] seq;
    int          idx;
    xg_reset_setup();
    xg_master_reset(role1);
    read_counts(1'b1, 0, cs0);
    xg_first_sync(role1, seq, idx, old_fs);

    // Reset again at once, the old SYNC 0 still on the fiber
    xg_master_reset(role2);
    xg_first_sync(role2, seq, idx, sync_fs);
    wait_recs(2, 200_000);
    read_counts(1'b1, 0, cs1);
    xg_delta("slave", "timeout", cs0[CountTimeout], cs1[CountTimeout], 1);
    xg_delta("slave", "unknown_seq", cs0[CountUnknownSeq], cs1[CountUnknownSeq], 0);
    xg_delta("slave", "rtt_bad", cs0[CountRttBad], cs1[CountRttBad], 0);
    xg_delta("slave", "epoch_bad", cs0[CountEpochBad], cs1[CountEpochBad], 0);
    if (xg_resps_between(16'd0, role2, sync_fs) != 0) fail("DELAY_RESP 0 sent before the new SYNC 0");
    if (xg_alias_checked < 4) fail("too few records checked against their SYNC");
  endtask

  // ===========================================================================
  // xchg_master_reset_stale_dreq: old DELAY_REQ 0 reaches the restarted master
  // ===========================================================================

  task automatic test_xchg_master_reset_stale_dreq();
    /*verilator no_inline_task*/
    int unsigned cs0[NumCounts];
    int unsigned cs1[NumCounts];
    int unsigned cm0[NumCounts];
    longint      role1;
    longint      role2;
    longint      sync_fs;
    longint      old_fs;
    longint      fu_fs;
    longint      dreq_fs;
    int unsigned b;
    logic [15:0] seq;
    int          idx;
    xg_reset_setup();
    xg_master_reset(role1);
    read_counts(1'b1, 0, cs0);
    xg_first_sync(role1, seq, idx, old_fs);
    xg_wait_tx(1'b0, KIND_FOLLOW_UP, 16'd0, old_fs, 2000, fu_fs);

    // Reset once FOLLOW_UP 0 has left; DELAY_REQ 0 comes back after MASTER is set
    xg_master_reset(role2);
    wait_cycles(4000);
    if (!lk_rx_mark(1, int'(KIND_DELAY_REQ) * 65536, dreq_fs, b) || dreq_fs < role2) begin
      fail("the old DELAY_REQ 0 did not arrive after MASTER was set again");
    end
    read_counts(1'b0, 0, cm0);
    $display("old DELAY_REQ 0 arrived %0d cycles after MASTER was set; master unknown_seq %0d",
             (dreq_fs - role2) / PeriodFs, cm0[CountUnknownSeq]);
    if (cm0[CountUnknownSeq] != 1) fail("master did not count the stale DELAY_REQ as unknown_seq");
    xg_first_sync(role2, seq, idx, sync_fs);
    if (xg_resps_between(16'd0, role2, sync_fs) != 0) fail("the stale DELAY_REQ 0 was answered");
    wait_recs(2, 200_000);
    read_counts(1'b1, 0, cs1);
    xg_delta("slave", "timeout", cs0[CountTimeout], cs1[CountTimeout], 1);
    xg_delta("slave", "unknown_seq", cs0[CountUnknownSeq], cs1[CountUnknownSeq], 0);
    xg_delta("slave", "rtt_bad", cs0[CountRttBad], cs1[CountRttBad], 0);
    if (xg_alias_checked < 4) fail("too few records checked against their SYNC");
  endtask

  // ===========================================================================
  // xchg_master_reset_old_followup: old FOLLOW_UP 0 delivered after the reset
  // ===========================================================================

  task automatic test_xchg_master_reset_old_followup();
    /*verilator no_inline_task*/
    int unsigned cs0[NumCounts];
    int unsigned cs1[NumCounts];
    longint      role1;
    longint      role2;
    longint      sync_fs;
    longint      old_fs;
    longint      fu_fs;
    logic [15:0] seq;
    int          idx;
    int          fu;
    xg_reset_setup();
    xg_master_reset(role1);
    read_counts(1'b1, 0, cs0);

    // The old SYNC 0 is lost on the link, its FOLLOW_UP is not
    lk_arm(0, 3, KIND_SYNC);
    xg_first_sync(role1, seq, idx, old_fs);
    xg_wait_tx(1'b0, KIND_FOLLOW_UP, 16'd0, old_fs, 2000, fu_fs);
    xg_master_reset(role2);
    xg_first_sync(role2, seq, idx, sync_fs);
    fu = xg_find(xg_msg_ev, KIND_FOLLOW_UP, 16'd0, role2);
    if (fu < 0 || xg_msg_ev[fu].fs > sync_fs) fail("the old FOLLOW_UP 0 did not arrive after the reset");
    wait_recs(2, 200_000);
    read_counts(1'b1, 0, cs1);
    xg_delta("slave", "code_error", cs0[CountCodeError], cs1[CountCodeError], 1);
    xg_delta("slave", "timeout", cs0[CountTimeout], cs1[CountTimeout], 1);
    xg_delta("slave", "unknown_seq", cs0[CountUnknownSeq], cs1[CountUnknownSeq], 0);
    xg_delta("slave", "rtt_bad", cs0[CountRttBad], cs1[CountRttBad], 0);
    if (xg_alias_checked < 4) fail("too few records checked against their SYNC");
  endtask

  // ===========================================================================
  // xchg_marker_seq_double_error: SYNC n lost, SYNC n+1 changed into n
  // ===========================================================================

  // SYNC n is lost to a code error. Byte 1 of SYNC n+1 is rewritten to n with
  // no code error, as two bit errors in one character that keep the code and
  // disparity valid would, and its check character stays that of n+1.
  task automatic xg_double_error(output logic [15:0] n, input longint interval);
    /*verilator no_inline_task*/
    logic [7:0] n8;
    longint     errored;
    int         edits0;
    longint     start;
    errored = lk_stat(0, 5);
    n8 = 8'(g_link[0].u_ms.last_sync16 + 1);
    n = 16'(g_link[0].u_ms.last_sync16 + 1);
    edits0 = g_link[0].u_ms.edits_done.size();
    lk_arm(0, 3, KIND_SYNC);
    g_link[0].u_ms.arm_edit(TargetSync, 2, EditSet, n8, int'(n8 + 8'd1));
    start = u_m.cycles;
    while (g_link[0].u_ms.edits_done.size() == edits0) begin
      @(posedge clk_m);
      if (u_m.cycles - start > 3 * interval) begin
        fail("SYNC n+1 was never sent");
        return;
      end
    end
    if (lk_stat(0, 5) == errored) fail("SYNC n was not damaged");
    $display("SYNC %0d lost, SYNC %0d received as %h", n, n + 16'd1,
             g_link[0].u_ms.edits_done[edits0].changed);
  endtask

  // Both SYNCs give no timing event, so neither exchange completes. The
  // record checks also match each record's t2 to its own SYNC's arrival.
  task automatic xg_double_error_check(output logic [15:0] n, input longint interval,
                                       input longint timeout);
    /*verilator no_inline_task*/
    int unsigned c0[NumCounts];
    int unsigned c1[NumCounts];
    logic [31:0] refused0;
    logic [31:0] refused1;
    longint      start;
    read_counts(1'b1, 0, c0);
    u_s.u_apb.read_count(0, 12, refused0);
    xg_double_error(n, interval);
    start = u_m.cycles;
    while (!seq_published(n + 16'd2) && u_m.cycles - start < 2 * interval + 80_000) begin
      @(posedge clk_m);
    end
    wait_cycles(timeout);
    read_counts(1'b1, 0, c1);
    u_s.u_apb.read_count(0, 12, refused1);
    xg_delta("slave", "code_error", c0[CountCodeError], c1[CountCodeError], 1);
    xg_delta("slave", "marker_refused", refused0, refused1, 1);
    xg_delta("slave", "rtt_bad", c0[CountRttBad], c1[CountRttBad], 0);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 2);
    if (seq_published(n)) fail($sformatf("exchange %0d was published without its SYNC", n));
    if (seq_published(n + 16'd1)) begin
      fail($sformatf("exchange %0d was published from a changed SYNC", n + 16'd1));
    end
    if (!seq_published(n + 16'd2)) fail($sformatf("exchange %0d was not published", n + 16'd2));
  endtask

  task automatic test_xchg_marker_seq_double_error(int unsigned sync_log2);
    /*verilator no_inline_task*/
    logic [15:0] n;
    logic [31:0] status;
    int          steps;
    int          settled;
    longint      start;
    longint      interval;
    longint      longer;
    interval = longint'(1) << sync_log2;
    longer = interval - (longint'(1) << 14);
    xg_setup(64'd1_000_000_000, 32'd4000, 2_500_000 + 16 * longer);
    check_truth = 1'b1;
    wait_recs(1, 100_000);
    if (sync_log2 != 14) begin
      u_m.u_apb.wr(RegSyncCfg, sync_log2);
      u_s.u_apb.wr(RegSyncCfg, sync_log2);
      wait_recs(2, 3 * interval);
    end
    $display("sync interval 2^%0d cycles", sync_log2);

    // Short RTT_MAX first. The timeout keeps entry n open until SYNC n+1
    // arrives.
    u_s.u_apb.wr(RegXchgTimeout, 32'(interval + 3616));
    rtt_max_ns = 32'd5_000;
    u_s.u_apb.wr(RegRttMax, rtt_max_ns);
    wait_recs(1, 40_000 + longer);
    xg_double_error_check(n, interval, interval + 3616);

    // 20 us fibers and an RTT_MAX that would pass the round trip plus one
    // interval, so only the check character keeps the records apart
    for (int id = 0; id < 2; id++) begin
      longint tx_lat;
      longint rx_lat;
      longint fiber;
      lk_get(id, tx_lat, rx_lat, fiber);
      lk_set(id, tx_lat, rx_lat, 64'd20_000_000_000);
    end
    fork
      lk_realign(0, 16);
      lk_realign(1, 16);
    join
    wait_link(0, 300_000);
    xg_servo_watch = 1'b1;
    u_s.u_apb.wr(RegXchgTimeout, 32'(interval + 43_616));
    rtt_max_ns = 32'(84_000 + longer * 15 / 8);
    u_s.u_apb.wr(RegRttMax, rtt_max_ns);
    xg_servo_phase(600_000 + 6 * longer, sync_log2);

    // The changed SYNC must meet a settled phase loop, so four records in a
    // row are first seen in PHASE
    start = u_m.cycles;
    settled = 0;
    while (settled < 4) begin
      wait_recs(1, 100_000 + 2 * longer);
      if (u_s.u_dut.servo_regs_status.state == SERVO_PHASE) settled++;
      else settled = 0;
      if (u_m.cycles - start > 12 * interval + 200_000) begin
        fail("servo did not stay in PHASE for four records");
        return;
      end
    end
    steps = xg_step_fs.size();
    xg_double_error_check(n, interval, interval + 43_616);
    u_s.u_apb.rd(RegStatus, status);
    if (status[14:12] != 3'(SERVO_PHASE)) fail("servo left PHASE after the changed SYNC");
    if (xg_step_fs.size() != steps) fail("the changed SYNC caused a step");
    check_apb_record();
  endtask

  // ===========================================================================
  // rollover_entry_open: a slave second boundary with an exchange entry open
  // ===========================================================================

  // Both nodes are set 170 us before a second boundary. Over 10 km an entry
  // lives about 100 us from its SYNC's arrival, 49 us after the SYNC left, and
  // a SYNC leaves every 30.7 us. Entries of SYNCs sent before the steps, which
  // fail on their epochs, end within 150 us of the steps, and the SYNCs sent 31
  // to 121 us after the steps are stamped before the boundary on the slave and
  // complete after it.
  task automatic test_rollover_entry_open();
    /*verilator no_inline_task*/
    localparam longint LeadNs = 170_000;
    localparam longint StartSec = 100;
    longint      sub;
    longint      start;
    int unsigned recs_at_boundary;
    int unsigned after;
    int unsigned spanning;
    int unsigned c1[NumCounts];
    int unsigned c2[NumCounts];
    watchdog_cycles = 3_000_000;
    check_truth = 1'b1;
    bring_up(0, SysFiber10kmFs, SysFiber10kmFs);
    wait_phase_valid(0, 400_000);
    wait_truth(2, 400_000);

    // Absolute steps, loaded on both nodes and then issued together
    sub = longint'(LsbPerSec) - LeadNs * 65536;
    u_m.u_apb.wr(RegStepSecLo, StartSec[31:0]);
    u_m.u_apb.wr(RegStepSecHi, 32'd0);
    u_m.u_apb.wr(RegStepSubLo, sub[31:0]);
    u_m.u_apb.wr(RegStepSubHi, {17'h0, sub[46:32]});
    u_s.u_apb.wr(RegStepSecLo, StartSec[31:0]);
    u_s.u_apb.wr(RegStepSecHi, 32'd0);
    u_s.u_apb.wr(RegStepSubLo, sub[31:0]);
    u_s.u_apb.wr(RegStepSubHi, {17'h0, sub[46:32]});
    fork
      u_m.u_apb.wr(RegStepCmd, 32'h2);
      u_s.u_apb.wr(RegStepCmd, 32'h2);
    join

    // Slave second boundary
    start = u_s.cycles;
    while (now_s.value.sec != 48'(StartSec + 1)) begin
      @(posedge clk_s);
      if (u_s.cycles - start > 200_000) begin
        fail("the slave time never reached the second boundary");
        return;
      end
    end
    recs_at_boundary = recs_seen;
    $display("slave second boundary at %0t fs, epoch %0d, %0d records so far", $time,
             now_s.epoch, recs_seen);
    read_counts(1'b1, 0, c1);

    // Records published after the boundary, some stamped before it
    wait_truth(6, 400_000);
    read_counts(1'b1, 0, c2);
    after = recs_seen - recs_at_boundary;
    spanning = 0;
    for (int i = recs.size() - int'(after); i < recs.size(); i++) begin
      if (recs[i].t2.sec == 48'(StartSec)) begin
        spanning++;
        $display("seq %0d: t1 %0d s, t2 %0d s, t3 %0d s, t4 %0d s, delay %0d, offset %0d",
                 recs[i].seq, recs[i].t1.sec, recs[i].t2.sec, recs[i].t3.sec, recs[i].t4.sec,
                 recs[i].delay, recs[i].offset);
      end
      if (recs[i].coarse || recs[i].local_epoch != now_s.epoch) begin
        fail($sformatf("record seq %0d after the boundary: coarse %0d, epoch %0d of %0d",
                       recs[i].seq, recs[i].coarse, recs[i].local_epoch, now_s.epoch));
      end
      if (rec_count_of[int'(recs[i].seq)] != 1) begin
        fail($sformatf("seq %0d published %0d times", recs[i].seq,
                       rec_count_of[int'(recs[i].seq)]));
      end
    end
    $display("%0d records after the boundary, %0d of them stamped before it", after, spanning);
    if (spanning == 0) fail("no entry stamped before the boundary completed after it");

    // Nothing freed, discarded or timed out across the boundary
    xg_delta("slave", "freed", c1[CountFreed], c2[CountFreed], 0);
    xg_delta("slave", "slot_reuse", c1[CountSlotReuse], c2[CountSlotReuse], 0);
    xg_delta("slave", "rtt_bad", c1[CountRttBad], c2[CountRttBad], 0);
    xg_delta("slave", "epoch_bad", c1[CountEpochBad], c2[CountEpochBad], 0);
    xg_delta("slave", "timeout", c1[CountTimeout], c2[CountTimeout], 0);
    xg_delta("slave", "unknown_seq", c1[CountUnknownSeq], c2[CountUnknownSeq], 0);
    check_count_delta("exchange_ok", c1[CountExchangeOk], c2[CountExchangeOk], 6);
    check_apb_record();
  endtask

  // ===========================================================================
  // xchg_timeout_limit: XCHG_TIMEOUT far above 2^6 sync intervals
  // ===========================================================================

  // The slave bounds the timeout it applies at 60 intervals of 2^14 cycles
  localparam longint XgLimitCycles = 983_040;
  localparam longint XgLimitInterval = 16_384;
  localparam int unsigned XgLimitLost = 132;
  localparam int unsigned XgLimitRun = 262;

  // Records of this test are judged by the link model's account of the
  // markers sent, as in the marker tests
  bit          xg_limit_judge;
  int unsigned xg_limit_judged;
  initial begin
    xg_limit_judge  = 1'b0;
    xg_limit_judged = 0;
  end

  always @(posedge clk_s) begin
    if (xg_limit_judge && u_s.rec_valid && u_s.rst_n) begin
      mk_judge(u_s.rec);
      xg_limit_judged++;
    end
  end

  // Whole FOLLOW_UP or DELAY_RESP lost on the way to the slave
  function automatic void xg_lose_msg(wtt_kind_e kind, logic [15:0] seq);
    g_link[0].u_ms.arm_edit((kind == KIND_FOLLOW_UP) ? TargetFollowUp : TargetDelayResp, 0,
                            EditDrop, 8'h00, int'(seq));
    for (int w = 1; w < MsgWords; w++) begin
      g_link[0].u_ms.arm_edit(TargetMsgWord, 0, EditDrop, 8'h00, int'(seq), 0, 8'h00, kind, w);
    end
  endfunction

  // The marker rule matches on eight bits, so it is armed at most two numbers ahead
  function automatic void xg_lose_sync(logic [15:0] seq, bit with_followup);
    g_link[0].u_ms.arm_edit(TargetSync, 0, EditDrop, 8'h00, int'(seq[7:0]));
    if (with_followup) xg_lose_msg(KIND_FOLLOW_UP, seq);
  endfunction

  // Numbers compare modulo 2^16, and the last number is all ones before the first SYNC
  function automatic bit xg_sync_sent(logic [15:0] seq);
    logic [15:0] ahead;
    ahead = 16'(g_link[0].u_ms.last_sync16) - seq;
    return ahead < 16'h8000;
  endfunction

  task automatic xg_wait_sync_sent(logic [15:0] seq);
    /*verilator no_inline_task*/
    while (!xg_sync_sent(seq)) @(posedge clk_m);
  endtask

  // Exchanges x, x+1 and x+2 are left open by losing SYNC x, DELAY_RESP x+1
  // and FOLLOW_UP x+2. Every SYNC and FOLLOW_UP of their three slots is then
  // lost up to x+131, so that with XCHG_TIMEOUT at 0xFFFFFFFF and no bound
  // the entries would still be open when x+256 to x+258 bring the same low
  // eight bits. RTT_MAX is set to 16 ms, above 256 intervals, so that the
  // round-trip check cannot hide a record that mixes two exchanges. The
  // fourth slot runs throughout.
  task automatic test_xchg_timeout_limit();
    /*verilator no_inline_task*/
    int unsigned c0        [NumCounts];
    int unsigned c1        [NumCounts];
    int          damaged   [int];
    logic [15:0] x;
    longint      from_fs;
    longint      sync_fs   [3];
    longint      rise_at   [3];
    int unsigned rises;
    int unsigned recs0;
    int          steps0;
    xg_setup(64'd1_000_000_000, 32'd40_000,
             200_000 + longint'(XgLimitRun) * XgLimitInterval + 8 * XgLimitInterval);
    wait_recs(2, 200_000);

    // Limits far above the operating conditions
    rtt_max_ns = 32'd16_000_000;
    u_s.u_apb.wr(RegRttMax, rtt_max_ns);
    u_s.u_apb.wr(RegXchgTimeout, 32'hFFFF_FFFF);
    u_m.u_apb.wr(RegXchgTimeout, 32'hFFFF_FFFF);
    read_counts(1'b1, 0, c0);
    recs0  = recs_seen;
    steps0 = xg_step_fs.size();
    xg_limit_judge = 1'b1;

    // Three open exchanges
    x = 16'(g_link[0].u_ms.last_sync16) + 16'd2;
    from_fs = longint'($time);
    xg_lose_sync(x, 1'b0);
    xg_lose_msg(KIND_DELAY_RESP, x + 16'd1);
    xg_lose_msg(KIND_FOLLOW_UP, x + 16'd2);
    for (int k = 0; k < 3; k++) begin
      logic [15:0] n;
      n = x + 16'(k);
      damaged[int'(n)] = 1;
    end
    $display("SYNC %0d, DELAY_RESP %0d and FOLLOW_UP %0d lost, their slots silent up to %0d", x,
             x + 16'd1, x + 16'd2, x + 16'(XgLimitLost - 1));

    fork
      // Slot losses, armed as the master's numbers go by
      begin
        for (int unsigned k = 4; k < XgLimitLost; k++) begin
          logic [15:0] y;
          y = x + 16'(k);
          xg_wait_sync_sent(y - 16'd2);
          if (k % 4 != 3) begin
            xg_lose_sync(y, 1'b1);
            damaged[int'(y)] = 1;
          end
        end
      end

      // Timeout counts near the bound, one per open entry
      begin
        logic [31:0] value;
        logic [31:0] last;
        longint      until_fs;
        wtt_stamp_t  st;
        xg_wait_sync_sent(x + 16'd2);
        for (int k = 0; k < 3; k++) begin
          logic [15:0] n;
          n = x + 16'(k);
          if (!lk_tx_mark(0, int'(KIND_SYNC) * 65536 + int'(n), sync_fs[k], st)) begin
            fail($sformatf("SYNC %0d has no departure time", n));
          end
        end
        xg_wait_fs(sync_fs[0] + (XgLimitCycles - 2000) * PeriodFs);
        u_s.u_apb.read_count(0, CountTimeout, last);
        if (last != c0[CountTimeout]) begin
          fail($sformatf("%0d timeouts counted 2000 cycles before the bound",
                         last - c0[CountTimeout]));
        end
        rises = 0;
        until_fs = sync_fs[2] + (XgLimitCycles + 8000) * PeriodFs;
        while (rises < 3 && longint'($time) < until_fs) begin
          u_s.u_apb.read_count(0, CountTimeout, value);
          while (value != last && rises < 3) begin
            rise_at[rises] = xg_cycles(longint'($time), sync_fs[rises]);
            rises++;
            last++;
          end
          wait_cycles(64);
        end
      end
    join

    // Past the return of the low eight bits of x to x+2
    xg_wait_sync_sent(x + 16'(XgLimitRun));
    wait_cycles(4000);
    read_counts(1'b1, 0, c1);

    // Each open entry timed out at the bound after its SYNC left the master
    for (int k = 0; k < 3; k++) begin
      if (k >= int'(rises)) begin
        fail($sformatf("entry %0d: no timeout counted by %0d cycles after its SYNC", x + 16'(k),
                       XgLimitCycles + 8000));
      end else begin
        $display("entry %0d timed out %0d cycles after its SYNC left", x + 16'(k), rise_at[k]);
        if (rise_at[k] < XgLimitCycles + 400 || rise_at[k] > XgLimitCycles + 4000) begin
          fail($sformatf("entry %0d timed out %0d cycles after its SYNC, bound %0d", x + 16'(k),
                         rise_at[k], XgLimitCycles));
        end
      end
    end

    // Counts: three timeouts and nothing else lost
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], 3);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], 0);
    xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 0);
    xg_delta("slave", "rtt_bad", c0[CountRttBad], c1[CountRttBad], 0);
    xg_delta("slave", "epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 0);
    xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 0);
    xg_delta("slave", "msg_bad", c0[CountMsgBad], c1[CountMsgBad], 0);
    xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], recs_seen - recs0);
    if (xg_step_fs.size() != steps0) fail("the slave time base stepped");

    // Every intact exchange once, the broken and silenced ones never, and
    // the three slots running again from x+132
    mk_check_exchanges(from_fs, longint'($time) - 2 * XgLimitInterval * PeriodFs, damaged);
    for (int k = int'(XgLimitLost); k <= int'(XgLimitRun) - 2; k++) begin
      if (!seq_published(x + 16'(k))) fail($sformatf("exchange %0d was not published", x + 16'(k)));
    end
    $display("%0d records judged against the markers sent, %0d published since SYNC %0d",
             xg_limit_judged, recs_seen - recs0, x);
    if (xg_limit_judged < XgLimitRun - XgLimitLost + XgLimitLost / 4 - 4) begin
      fail("too few records judged");
    end
    check_apb_record();
  endtask

  // ===========================================================================
  // xchg_t3_at_timeout: DELAY_REQ transmit stamp around its entry's timeout
  // ===========================================================================

  // Long runs hold the DELAY_REQ behind one user frame of the slave and end
  // the frame so that its stamp reaches the engine T - 1, T or T + 1 cycles
  // after the entry opened. A DELAY_RESP placed by the remote reaches the
  // engine in the stamp's cycle, so a stored stamp completes the exchange.
  // Short runs use a timeout of 18 to 31 cycles and no frame. Arrivals are
  // taken at the edge that ends their cycle, where the monitors see them, so
  // the stamp of a marker that the PCS samples at edge m (cycle m + 1) counts
  // at edge m + 2.
  localparam longint XgT3Timeout = 2995;
  localparam int unsigned XgT3Trials = 8;
  localparam int unsigned XgT3FrameWords = 4000;
  localparam longint XgT3RespLead = 64'd20_000 * 64'd65536;  // t4 - t1 of the placed DELAY_RESP
  localparam longint XgT3ShortMin = 18;
  localparam longint XgT3ShortMax = 31;

  // Expected outcome of an entry opened in cycle 0. It times out in cycle T
  // unless it is ready, a stamp is stored only before that, and a DELAY_RESP
  // is stored from the stamp's own cycle on, because stamps are handled
  // before messages within a cycle.
  function automatic void xg_t3_expect(longint timeout, longint follow_at, longint stamp_at,
                                       longint resp_at[$], output bit complete,
                                       output int unsigned unknown);
    bit stored;
    bit have_t4;
    complete = 1'b0;
    have_t4  = 1'b0;
    unknown  = 0;
    stored   = stamp_at < timeout;
    foreach (resp_at[i]) begin
      if (stored && !have_t4 && resp_at[i] >= stamp_at && resp_at[i] < timeout) have_t4 = 1'b1;
      else unknown++;
    end
    complete = have_t4 && follow_at < timeout;
  endfunction

  // One user frame on the slave's transmit stream, long enough to hold any marker
  task automatic xg_t3_frame_start();
    /*verilator no_inline_task*/
    int unsigned sent;
    sent = g_link[0].u_tr_sm.frames_sent;
    g_link[0].u_tr_sm.frame_words_max = XgT3FrameWords;
    tr_set(1, 1000, 1'b1, 1);
    while (g_link[0].u_tr_sm.frames_sent == sent) @(posedge clk_s);
    tr_set(1, 0, 1'b0, 1);
  endtask

  // End the frame so that the stamp counts T + delta cycles after open_fs.
  // The frame ends on the word grid, so delta is chosen among the values not
  // yet covered that the grid allows. With w data words left at the next word
  // edge, EOF follows them and the IDLE word after it takes the marker, which
  // reaches pcs_tx 3 cycles after that word is presented, so the PCS samples
  // its K28.5 2w + 6 edges after the word edge.
  task automatic xg_t3_end_frame(longint open_fs, longint timeout, bit covered[3],
                                 output longint m_fs);
    /*verilator no_inline_task*/
    longint edge_fs;
    longint first_fs;
    longint cycles;
    int     delta;
    @(posedge clk_s);
    edge_fs = longint'($time);
    #(PeriodFs / 4);
    if (g_link[0].u_tr_sm.tx_half) begin
      @(posedge clk_s);
      edge_fs = longint'($time);
      #(PeriodFs / 4);
    end
    first_fs = edge_fs + PeriodFs;

    delta = 2;
    for (int pass = 0; pass < 2 && delta == 2; pass++) begin
      for (int k = -1; k <= 1 && delta == 2; k++) begin
        cycles = xg_cycles(open_fs, first_fs) + timeout + longint'(k) - 2;
        if ((cycles - 6) % 2 == 0 && (pass == 1 || !covered[k+1])) delta = k;
      end
    end
    cycles = xg_cycles(open_fs, first_fs) + timeout + longint'(delta) - 2;
    m_fs = first_fs + cycles * PeriodFs;
    if (cycles < 8 || g_link[0].u_tr_sm.frame_left < 0) begin
      fail("the slave's frame ended before its length was set");
      return;
    end
    g_link[0].u_tr_sm.frame_left = int'((cycles - 6) / 2);
  endtask

  // Queue time of the check word of the master's own message
  task automatic xg_t3_check_slot(logic [7:0] header, logic [15:0] seq, output longint fs);
    /*verilator no_inline_task*/
    longint start;
    int     i;
    start = u_m.cycles;
    fs = -1;
    forever begin
      i = xg_find_msg_end(0, header, seq);
      if (i >= 0) begin
        fs = xg_qtime(0, i);
        return;
      end
      if (u_m.cycles - start > 20_000) begin
        fail($sformatf("message %h %0d not found in the link", header, seq));
        return;
      end
      @(posedge clk_m);
    end
  endtask

  // DELAY_RESP placed in the master's fill words so that the engine sees it
  // at engine_fs. lat_fs runs from a check word's slot in the link queue to
  // the engine, measured on the FOLLOW_UP of the same exchange. When the
  // wanted slot is the second half of a word, the word before it is used and
  // delayed by one period. The delay is held for 16 slots and then taken back
  // a quarter period per slot, because the receiver works on the message for
  // a few rx_clk edges after its check word before it crosses to clk.
  task automatic xg_t3_place_resp(logic [15:0] seq, logic [7:0] epoch, wtt_time_t value,
                                  longint engine_fs, longint lat_fs, output bit shifted);
    /*verilator no_inline_task*/
    logic [31:0] w   [MsgWords];
    logic [31:0] q   [$];
    longint      target;
    longint      best;
    int          slot;
    shifted = 1'b0;
    target  = engine_fs - lat_fs;
    xg_wait_fs(target + 4 * PeriodFs);
    slot = -1;
    best = PeriodFs;
    for (int j = 0; j < xg_qsize(0); j++) begin
      longint gap;
      gap = xg_qtime(0, j) - target;
      if (gap < 0) gap = -gap;
      if (gap < best) begin
        best = gap;
        slot = j;
      end
    end
    if (slot < 2 * MsgWords || best > PeriodFs / 2) begin
      fail("the DELAY_RESP's slot is not in the link queue");
      return;
    end
    if (xg_word_at(0, slot) == '0) begin
      slot--;
      shifted = 1'b1;
    end
    xg_msg_words(KIND_DELAY_RESP, seq, epoch, 8'h00, value, w);
    foreach (w[k]) q.push_back(w[k]);
    if (xg_place_before(0, slot + 2, q) < 0) begin
      fail("no fill words for the DELAY_RESP");
      return;
    end
    if (!shifted) return;
    for (int j = slot; j < slot + 20 && j < xg_qsize(0); j++) begin
      int k;
      k = j - slot - 15;
      xg_qshift(0, j, (k <= 0) ? PeriodFs : PeriodFs - longint'(k) * (PeriodFs / 4));
    end
  endtask

  // One exchange. A FOLLOW_UP placed by the remote ends gap fill words before
  // its SYNC. Returns the stamp's cycle less T and whether the run hit its
  // window (for long runs, the DELAY_RESP in the stamp's cycle).
  task automatic xg_t3_trial(bit follow_first, bit long_run, longint timeout, int gap,
                             bit covered[3], output int delta, output bit hit);
    /*verilator no_inline_task*/
    int unsigned c0         [NumCounts];
    int unsigned c1         [NumCounts];
    logic [15:0] seq;
    int          idx;
    int          f;
    int          s;
    int          m;
    int unsigned recs0;
    longint      start_fs;
    longint      start;
    longint      check_fs;
    longint      follow_fs;
    longint      sync_fs;
    longint      open_fs;
    longint      m_fs;
    longint      m_aim_fs;
    longint      stamp_at;
    longint      inject_at;
    longint      resp_at    [$];
    bit          shifted;
    bit          complete;
    int unsigned unknown;
    wtt_time_t   t1;
    wtt_time_t   t4;
    logic [ 7:0] epoch1;
    wtt_stamp_t  t3;
    string       name;
    string       note;
    delta = 2;
    hit = 1'b0;
    inject_at = -1;
    shifted = 1'b0;
    name = follow_first ? "FOLLOW_UP-opened" : "SYNC-opened";
    u_s.u_apb.wr(RegXchgTimeout, 32'(timeout));
    read_counts(1'b1, 0, c0);
    recs0 = recs_seen;
    start_fs = longint'($time);

    // Remote words: FOLLOW_UP n before SYNC n, the master's own removed
    if (follow_first) lk_arm(0, 0, KIND_FOLLOW_UP);
    xg_next_sync(seq, idx);
    if (idx < 0) return;
    if (follow_first) begin
      wtt_stamp_t  st;
      logic [31:0] w[MsgWords];
      logic [31:0] q[$];
      if (!u_m.u_true.stamp_at_edge(xg_qtime(0, idx), st)) fail("SYNC edge not in history");
      xg_follow_up(seq, st, w);
      foreach (w[k]) q.push_back(w[k]);
      if (xg_place_before(0, idx - 2 * gap, q) < 0) begin
        fail("no room for the FOLLOW_UP before its SYNC");
        return;
      end
      check_fs = xg_qtime(0, idx - 2 * gap - 2);
      t1 = add_lsb(st.value, wide_t'(cal_m[0].tx_fixed));
      epoch1 = st.epoch;
    end
    if (long_run) xg_t3_frame_start();
    if (!follow_first) xg_t3_check_slot(TypeFollowUp, seq, check_fs);

    // Both pieces at the engine, the entry opened by the first
    start = u_s.cycles;
    do begin
      @(posedge clk_s);
      f = xg_find(xg_msg_ev, KIND_FOLLOW_UP, seq, start_fs);
      s = xg_find(xg_stamp_ev, KIND_SYNC, seq, start_fs);
    end while ((f < 0 || s < 0) && u_s.cycles - start < 20_000);
    if (f < 0 || s < 0) begin
      fail($sformatf("%s entry %0d: FOLLOW_UP or SYNC stamp missing at the engine", name, seq));
      return;
    end
    follow_fs = xg_msg_ev[f].fs;
    sync_fs = xg_stamp_ev[s].fs;
    if ((follow_fs < sync_fs) != follow_first) begin
      fail($sformatf("%s entry %0d: opened by the other piece", name, seq));
      return;
    end
    open_fs = follow_first ? follow_fs : sync_fs;
    if (!follow_first) begin
      t1 = xg_msg_ev[f].value;
      epoch1 = xg_msg_ev[f].epoch;
    end
    t4 = add_lsb(t1, wide_t'(XgT3RespLead));

    // Frame end and DELAY_RESP n aimed at the stamp's cycle
    m_aim_fs = -1;
    if (long_run) begin
      xg_t3_end_frame(open_fs, timeout, covered, m_aim_fs);
      xg_t3_place_resp(seq, epoch1, t4, m_aim_fs + 2 * PeriodFs, follow_fs - check_fs, shifted);
    end

    // DELAY_REQ n leaves the slave, the master's DELAY_RESP n comes back
    start = u_s.cycles;
    m = -1;
    while (u_s.cycles - start < 30_000 && (m < 0 ||
           xg_count_of(xg_msg_ev, KIND_DELAY_RESP, seq, start_fs) < (long_run ? 2 : 1))) begin
      @(posedge clk_s);
      if (m < 0) begin
        m = xg_find(xg_stx, KIND_DELAY_REQ, seq, start_fs);
        if (m >= 0 && !u_s.u_true.stamp_at_edge(xg_stx[m].fs, t3)) begin
          fail("DELAY_REQ edge not in history");
        end
      end
    end
    if (m < 0) begin
      fail($sformatf("%s entry %0d: no DELAY_REQ left the slave", name, seq));
      return;
    end
    wait_cycles(700);
    read_counts(1'b1, 0, c1);

    // Arrivals in cycles from the open
    m_fs = xg_stx[m].fs;
    stamp_at = xg_cycles(m_fs + 2 * PeriodFs, open_fs);
    foreach (xg_msg_ev[i]) begin
      if (xg_msg_ev[i].kind != KIND_DELAY_RESP || xg_msg_ev[i].seq != seq ||
          xg_msg_ev[i].fs < start_fs) begin
        continue;
      end
      resp_at.push_back(xg_cycles(xg_msg_ev[i].fs, open_fs));
      if (long_run && xg_msg_ev[i].value == t4) inject_at = resp_at[$];
    end
    delta = int'(stamp_at - timeout);
    note = (delta < 0) ? $sformatf("T-%0d", -delta) : $sformatf("T+%0d", delta);
    if (shifted) note = {note, ", DELAY_RESP delayed one period"};
    $display("%s entry %0d: T %0d, SYNC stamp %0d, FOLLOW_UP %0d, DELAY_REQ stamp %0d (%s)",
             name, seq, timeout, xg_cycles(sync_fs, open_fs), xg_cycles(follow_fs, open_fs),
             stamp_at, note);
    $display("  DELAY_RESPs at %p", resp_at);

    // Windows: the marker where the frame end put it, the pieces in order
    if (long_run && m_fs != m_aim_fs) begin
      fail($sformatf("%s entry %0d: DELAY_REQ sampled %0d cycles after the frame end's edge",
                     name, seq, xg_cycles(m_fs, m_aim_fs)));
    end
    if (xg_count_of(xg_msg_ev, KIND_FOLLOW_UP, seq, start_fs) != 1) begin
      fail($sformatf("%s entry %0d: FOLLOW_UP reached the engine %0d times", name, seq,
                     xg_count_of(xg_msg_ev, KIND_FOLLOW_UP, seq, start_fs)));
    end
    if (xg_cycles(sync_fs, open_fs) >= timeout || xg_cycles(follow_fs, open_fs) >= timeout) begin
      fail($sformatf("%s entry %0d: a piece came after the timeout", name, seq));
    end
    if (long_run && inject_at < 0) begin
      fail($sformatf("%s entry %0d: placed DELAY_RESP not seen", name, seq));
    end
    hit = (delta >= -1 && delta <= 1) && (!long_run || inject_at == stamp_at);

    // Counts and records
    xg_t3_expect(timeout, xg_cycles(follow_fs, open_fs), stamp_at, resp_at, complete, unknown);
    xg_delta("slave", "timeout", c0[CountTimeout], c1[CountTimeout], complete ? 0 : 1);
    xg_delta("slave", "unknown_seq", c0[CountUnknownSeq], c1[CountUnknownSeq], unknown);
    xg_delta("slave", "exchange_ok", c0[CountExchangeOk], c1[CountExchangeOk], complete ? 1 : 0);
    xg_delta("slave", "slot_reuse", c0[CountSlotReuse], c1[CountSlotReuse], 0);
    xg_delta("slave", "epoch_bad", c0[CountEpochBad], c1[CountEpochBad], 0);
    xg_delta("slave", "rtt_bad", c0[CountRttBad], c1[CountRttBad], 0);
    xg_delta("slave", "freed", c0[CountFreed], c1[CountFreed], 0);
    xg_delta("slave", "msg_bad", c0[CountMsgBad], c1[CountMsgBad], 0);
    if (recs_seen - recs0 != (complete ? 1 : 0)) begin
      fail($sformatf("%s entry %0d: %0d records published, expected %0d", name, seq,
                     recs_seen - recs0, complete ? 1 : 0));
    end
    if (!complete && seq_published(seq)) begin
      fail($sformatf("%s entry %0d: published after its timeout", name, seq));
    end
    if (complete) begin
      wtt_xrec_t r;
      if (!seq_published(seq) || rec_count_of[int'(seq)] != 1) begin
        fail($sformatf("%s entry %0d: completed but not published once", name, seq));
        return;
      end
      r = recs[$];
      if (r.t1 != t1 || r.remote_epoch != epoch1) fail("record t1 is not the FOLLOW_UP's");
      if (r.t3 != t3.value || r.local_epoch != t3.epoch) fail("record t3 is not T(m) of its marker");
      if (r.t4 != t4) fail("record t4 is not the DELAY_RESP's");
    end
  endtask

  task automatic test_xchg_t3_at_timeout();
    /*verilator no_inline_task*/
    bit          covered  [2][3];
    bit          short_hit[3];
    longint      timeout;
    longint      first;
    int          delta;
    bit          hit;
    int          steps0;
    int unsigned frames0;
    int unsigned long_runs;
    xg_setup(64'd1_000_000_000, 32'd4000, 1_300_000);
    check_truth = 1'b0;
    xg_alias_on = 1'b1;
    wait_recs(1, 100_000);
    steps0 = xg_step_fs.size();
    frames0 = tr_stat(1, 1);
    long_runs = 0;
    for (int k = 0; k < 3; k++) begin
      covered[0][k] = 1'b0;
      covered[1][k] = 1'b0;
      short_hit[k] = 1'b0;
    end

    // Long timeout, FOLLOW_UP-opened and SYNC-opened entries
    for (int kind = 0; kind < 2; kind++) begin
      for (int t = 0; t < XgT3Trials; t++) begin
        if (covered[kind][0] && covered[kind][1] && covered[kind][2]) break;
        xg_t3_trial(kind == 0, 1'b1, XgT3Timeout + longint'(t), 0, covered[kind], delta, hit);
        long_runs++;
        if (hit) covered[kind][delta+1] = 1'b1;
      end
    end

    // Short timeout, FOLLOW_UP-opened. The first run measures the stamp's
    // cycle with the SYNC right behind its FOLLOW_UP. Each fill word between
    // them opens the entry two cycles earlier, which brings the stamp to the
    // wanted distance from a T of 18 to 31.
    first = -1;
    for (int t = 0; t < XgT3Trials; t++) begin
      int want;
      int gap;
      if (short_hit[0] && short_hit[1] && short_hit[2]) break;
      want = 0;
      while (want < 2 && short_hit[want]) want++;
      gap = 0;
      timeout = XgT3ShortMax;
      if (first >= 0) begin
        while (first + 2 * longint'(gap) - longint'(want) + 1 < XgT3ShortMin) gap++;
        timeout = first + 2 * longint'(gap) - longint'(want) + 1;
      end
      if (timeout > XgT3ShortMax) begin
        fail($sformatf("short timeout: the stamp comes %0d cycles after the open", first));
        break;
      end
      xg_t3_trial(1'b1, 1'b0, timeout, gap, short_hit, delta, hit);
      if (first < 0 && delta != 2) first = timeout + longint'(delta);
      if (hit) short_hit[delta+1] = 1'b1;
    end
    u_s.u_apb.wr(RegXchgTimeout, 32'd4000);
    wait_recs(1, 40_000);

    // Windows hit, the user frames whole, no step
    for (int k = 0; k < 3; k++) begin
      string at;
      at = (k == 0) ? "T-1" : (k == 1) ? "T" : "T+1";
      if (!covered[0][k]) fail($sformatf("FOLLOW_UP-opened: no stamp at %s with a DELAY_RESP", at));
      if (!covered[1][k]) fail($sformatf("SYNC-opened: no stamp at %s with a DELAY_RESP", at));
      if (!short_hit[k]) fail($sformatf("short timeout: no stamp at %s", at));
    end
    check_traffic(1, frames0 + long_runs);
    if (xg_step_fs.size() != steps0) fail("the slave time base stepped");
    check_apb_record();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // With run clear only reports whether the name is known
  task automatic run_xchg_test(input string name, input bit run, output bit known);
    /*verilator no_inline_task*/
    known = 1'b1;
    case (name)
      "xchg_master_reset_sync_alias":   if (run) test_xchg_master_reset_sync_alias();
      "xchg_master_reset_stale_dreq":   if (run) test_xchg_master_reset_stale_dreq();
      "xchg_master_reset_old_followup": if (run) test_xchg_master_reset_old_followup();
      "xchg_marker_seq_double_error":   if (run) test_xchg_marker_seq_double_error(14);
      "xchg_marker_seq_double_error_s17": if (run) test_xchg_marker_seq_double_error(17);
      "xchg_master_step_followup_late": if (run) test_xchg_master_step_followup_late();
      "xchg_slave_step_sync_in_merger": if (run) test_xchg_slave_step_sync_in_merger();
      "xchg_slave_step_during_arith":   if (run) test_xchg_slave_step_during_arith();
      "xchg_timeout_while_ready":       if (run) test_xchg_timeout_while_ready();
      "xchg_slot_claim_during_arith":   if (run) test_xchg_slot_claim_during_arith();
      "xchg_followup_first":            if (run) test_xchg_followup_first();
      "xchg_stamp_first":               if (run) test_xchg_stamp_first();
      "xchg_same_cycle_stamp_followup": if (run) test_xchg_same_cycle_stamp_followup();
      "xchg_followup_claims_slot":      if (run) test_xchg_followup_claims_slot();
      "xchg_ready_slot_busy_arith":     if (run) test_xchg_ready_slot_busy_arith();
      "xchg_late_delay_resp":           if (run) test_xchg_late_delay_resp();
      "xchg_old_sync_stamp_after_newer": if (run) test_xchg_old_sync_stamp_after_newer();
      "xchg_event_crossing_busy":       if (run) test_xchg_event_crossing_busy();
      "xchg_master_queue_full":         if (run) test_xchg_master_queue_full();
      "xchg_role_loss_mid_exchange":    if (run) test_xchg_role_loss_mid_exchange();
      "rollover_entry_open":            if (run) test_rollover_entry_open();
      "xchg_timeout_limit":             if (run) test_xchg_timeout_limit();
      "xchg_t3_at_timeout":             if (run) test_xchg_t3_at_timeout();
      default:                          known = 1'b0;
    endcase
  endtask
