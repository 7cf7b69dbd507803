// =============================================================================
// wtt_link_bfm.sv : PCS and fiber model, one direction
// =============================================================================

module wtt_link_bfm
  import wtt_pkg::*;
  import wtt_ref_pkg::*;
  import wtt_tb_pkg::*;
(
    input  logic              tx_clk,
    input  logic       [15:0] tx_data,
    input  logic       [ 1:0] tx_k,
    input  wtt_stamp_t        tx_now,
    output logic              rx_clk,
    output logic       [15:0] rx_data,
    output logic       [ 1:0] rx_k,
    output logic       [ 1:0] rx_code_err,
    output logic              rx_aligned,
    output logic       [ 4:0] rx_bitslip
);

  localparam longint CharFs = 937500;
  localparam longint BitFs = 93750;
  localparam longint NominalPeriodFs = 1875000;

  // ===========================================================================
  // Settings
  // ===========================================================================

  longint             pcs_tx_lat_fs;
  longint             pcs_rx_lat_fs;
  longint             fiber_fs;
  int unsigned        bitslip;
  int unsigned        parity;
  bit                 aligned_req;
  bit                 enabled;

  // One-shot faults, by kind (KIND_FOLLOW_UP, KIND_DELAY_RESP)
  bit                 drop_msg_arm     [4];
  bit                 corrupt_msg_arm  [4];
  bit                 reseq_msg_arm    [4];
  bit                 code_err_mark_arm[4];
  bit                 code_err_msg_arm [4];
  int unsigned        idle_err_count;

  // Follow-up placed right behind its SYNC
  bit                 fu_inject_arm;
  longint             fu_tx_fixed;
  int unsigned        fu_injected;
  int unsigned        fu_inject_failed;

  // Counters of what was done
  int unsigned        msgs_dropped;
  int unsigned        msgs_corrupted;
  int unsigned        msgs_reseq;
  int unsigned        marks_errored;
  int unsigned        tx_markers;
  int unsigned        rx_markers;
  int unsigned        realigns;
  int                 last_rx_key;
  int                 last_tx_key;
  logic        [15:0] last_edit_seq;

  // Marker records, key = kind x 65536 + the bench's 16-bit number of the
  // marker (its 8-bit number extended as described at mark_extend)
  longint             tx_mark_fs       [int];
  wtt_stamp_t         tx_mark_stamp    [int];
  longint             rx_mark_fs       [int];
  int unsigned        rx_mark_bitslip  [int];
  int unsigned        rx_mark_lane     [int];
  int                 key_inst         [int];
  longint             last_rx_rise_fs;

  // ===========================================================================
  // Sent markers and messages, character edits
  // ===========================================================================

  mark_inst_t         insts            [$];
  int                 last_sync_inst;
  int                 last_sync16;
  int                 last_dreq16;
  int                 peer_sync16;  // last SYNC number sent the other way, -1 if none
  int                 seq_alias        [int];  // 8-bit number to 16 bits, set by a test
  msg_log_t           msgs_sent        [$];
  edit_rule_t         edit_rules       [$];
  edit_log_t          edits_done       [$];

  initial begin
    pcs_tx_lat_fs    = 20_000_000;
    pcs_rx_lat_fs    = 25_000_000;
    fiber_fs         = 1_000_000;
    bitslip          = 0;
    parity           = 0;
    aligned_req      = 1'b1;
    enabled          = 1'b1;
    idle_err_count   = 0;
    fu_inject_arm    = 1'b0;
    fu_tx_fixed      = 0;
    fu_injected      = 0;
    fu_inject_failed = 0;
    msgs_dropped     = 0;
    msgs_corrupted   = 0;
    msgs_reseq       = 0;
    marks_errored    = 0;
    tx_markers       = 0;
    rx_markers       = 0;
    realigns         = 0;
    last_rx_key      = -1;
    last_tx_key      = -1;
    last_edit_seq    = '0;
    last_rx_rise_fs  = 0;
    last_sync_inst   = -1;
    last_sync16      = -1;
    last_dreq16      = -1;
    peer_sync16      = -1;
    for (int i = 0; i < 4; i++) begin
      drop_msg_arm[i]      = 1'b0;
      corrupt_msg_arm[i]   = 1'b0;
      reseq_msg_arm[i]     = 1'b0;
      code_err_mark_arm[i] = 1'b0;
      code_err_msg_arm[i]  = 1'b0;
    end
    rx_clk      = 1'b0;
    rx_data     = '0;
    rx_k        = '0;
    rx_code_err = '0;
    rx_aligned  = 1'b0;
    rx_bitslip  = '0;
  end

  function automatic int key_of(wtt_kind_e kind, logic [15:0] seq);
    return int'(kind) * 65536 + int'(seq);
  endfunction

  // 16-bit number of an 8-bit marker number: the most recent number at or
  // below the reference with the same low bits, or the nearest one to the
  // previous marker of the kind when no reference is known
  function automatic logic [15:0] mark_extend(wtt_kind_e kind, logic [7:0] seq);
    logic [15:0] ref_seq;
    logic [7:0]  back;
    if (seq_alias.exists(int'(seq))) return 16'(seq_alias[int'(seq)]);
    if (kind == KIND_DELAY_REQ && peer_sync16 >= 0) begin
      ref_seq = 16'(peer_sync16);
      back = ref_seq[7:0] - seq;
      return ref_seq - 16'(back);
    end
    if (kind == KIND_SYNC && last_sync16 >= 0) ref_seq = 16'(last_sync16);
    else if (kind == KIND_DELAY_REQ && last_dreq16 >= 0) ref_seq = 16'(last_dreq16);
    else return 16'(seq);
    back = ref_seq[7:0] - seq;
    if (back < 8'd128) return ref_seq - 16'(back);
    return ref_seq + 16'(8'(seq - ref_seq[7:0]));
  endfunction

  // Keys of a sent SYNC follow the FOLLOW_UP that names its 16-bit number
  function automatic void mark_rekey(int i, logic [15:0] seq16);
    int old_key;
    int new_key;
    old_key = key_of(insts[i].kind, insts[i].seq16);
    new_key = key_of(insts[i].kind, seq16);
    if (old_key == new_key) return;
    if (key_inst.exists(old_key) && key_inst[old_key] == i) begin
      key_inst.delete(old_key);
      if (tx_mark_fs.exists(old_key)) tx_mark_fs.delete(old_key);
      if (tx_mark_stamp.exists(old_key)) tx_mark_stamp.delete(old_key);
      if (rx_mark_fs.exists(old_key)) begin
        rx_mark_fs[new_key] = rx_mark_fs[old_key];
        rx_mark_bitslip[new_key] = rx_mark_bitslip[old_key];
        rx_mark_lane[new_key] = rx_mark_lane[old_key];
        rx_mark_fs.delete(old_key);
        rx_mark_bitslip.delete(old_key);
        rx_mark_lane.delete(old_key);
      end
    end
    insts[i].seq16 = seq16;
    key_inst[new_key] = i;
    tx_mark_fs[new_key] = insts[i].tx_fs;
    tx_mark_stamp[new_key] = insts[i].tx_stamp;
  endfunction

  // Arming, from the test
  function automatic void arm_edit(edit_target_e target, int char_index, edit_mode_e mode,
                                   logic [7:0] value, int seq = -1, int skip = 0,
                                   logic [7:0] type_code = 8'h00,
                                   wtt_kind_e msg_kind = KIND_FOLLOW_UP, int msg_word = 0);
    edit_rule_t r;
    r.target     = target;
    r.msg_kind   = msg_kind;
    r.msg_word   = msg_word;
    r.seq        = seq;
    r.type_code  = type_code;
    r.skip       = skip;
    r.char_index = char_index;
    r.mode       = mode;
    r.value      = value;
    edit_rules.push_back(r);
  endfunction

  // ===========================================================================
  // Transmit side: sample, edit whole words, queue
  // ===========================================================================

  typedef struct {
    longint      t;
    logic [15:0] data;
    logic [1:0]  k;
    logic [1:0]  err;
    int          tag;  // sent marker whose K28.5 is in lane 0, or -1
  } slot_t;

  slot_t            queue_slots         [ $];

  slot_t            held;
  bit               have_held;

  // Message editing state
  int               msg_index;
  wtt_kind_e        msg_kind;
  bit               msg_drop;
  bit               msg_corrupt;
  bit               msg_reseq;
  bit               msg_code_err;
  logic      [15:0] msg_crc;
  logic      [15:0] msg_seq;

  // Follow-up injection state
  int               inject_index;
  logic      [ 7:0] inject_chars        [36];
  logic      [15:0] inject_seq;
  bit               inject_drop_pending;

  initial begin
    have_held           = 1'b0;
    msg_index           = -1;
    msg_kind            = KIND_SYNC;
    msg_drop            = 1'b0;
    msg_corrupt         = 1'b0;
    msg_reseq           = 1'b0;
    msg_code_err        = 1'b0;
    msg_crc             = CrcInit;
    msg_seq             = '0;
    inject_index        = -1;
    inject_seq          = '0;
    inject_drop_pending = 1'b0;
  end

  function automatic bit is_idle(logic [7:0] c[4], logic [3:0] k);
    return k == 4'b0001 && c[0] == CharK28p5 && c[1] == IdleByte1 && c[2] == IdleByte2 &&
        c[3] == IdleByte3;
  endfunction

  function automatic void build_follow_up(logic [15:0] seq, wtt_stamp_t stamp);
    logic [95:0] value;
    logic [15:0] crc;
    wtt_time_t t1;
    logic [7:0] words[9][3];
    t1 = add_lsb(stamp.value, wide_t'(fu_tx_fixed));
    value = {2'b00, t1.sec, t1.ns, t1.frac};
    words[0] = '{TypeFollowUp, seq[15:8], seq[7:0]};
    words[1] = '{TypeMsgInfo, stamp.epoch, 8'h00};
    for (int i = 0; i < MsgDataWords; i++) begin
      words[2+i] = '{TypeMsgData + 8'(i), value[95-16*i-:8], value[87-16*i-:8]};
    end
    crc = CrcInit;
    for (int w = 0; w < 8; w++) begin
      for (int c = 0; c < 3; c++) crc = crc16_byte(crc, words[w][c]);
    end
    words[8] = '{TypeMsgCrc, crc[15:8], crc[7:0]};
    for (int w = 0; w < 9; w++) begin
      inject_chars[4*w] = CharK28p5;
      for (int c = 0; c < 3; c++) inject_chars[4*w+1+c] = words[w][c];
    end
  endfunction

  function automatic bit rule_matches(edit_rule_t r, logic [7:0] c[4], logic [3:0] k, bit is_mark,
                                       wtt_kind_e mark_kind, bit is_msg);
    case (r.target)
      TargetSync:
      return is_mark && mark_kind == KIND_SYNC && (r.seq < 0 || r.seq == int'(c[2]));
      TargetDelayReq:
      return is_mark && mark_kind == KIND_DELAY_REQ && (r.seq < 0 || r.seq == int'(c[2]));
      TargetFollowUp:
      return is_msg && msg_index == 0 && msg_kind == KIND_FOLLOW_UP &&
          (r.seq < 0 || r.seq == int'(msg_seq));
      TargetDelayResp:
      return is_msg && msg_index == 0 && msg_kind == KIND_DELAY_RESP &&
          (r.seq < 0 || r.seq == int'(msg_seq));
      TargetMsgWord:
      return is_msg && msg_kind == r.msg_kind && msg_index == r.msg_word &&
          (r.seq < 0 || r.seq == int'(msg_seq));
      TargetIdle: return is_idle(c, k);
      // User ordered sets between the words of a message are left alone
      default:
      return !is_mark && !is_msg && msg_index < 0 && k[0] && c[0] == CharK28p5 &&
          c[1] == r.type_code;
    endcase
  endfunction

  // Edit one whole word (two slots, K28.5 in lane 0 of the first)
  function automatic void edit_word(ref slot_t a, ref slot_t b);
    logic      [ 7:0] c         [4];
    logic      [ 3:0] k;
    logic      [ 7:0] type_code;
    wtt_kind_e        kind;
    logic      [15:0] seq;
    logic      [15:0] seq16;
    bit               was_idle;
    bit               is_msg;
    bit               is_mark;
    int               inst;
    c = '{a.data[7:0], a.data[15:8], b.data[7:0], b.data[15:8]};
    k = {b.k, a.k};
    type_code = c[1];
    seq = {c[2], c[3]};
    was_idle = is_idle(c, k);
    is_msg = 1'b0;
    is_mark = 1'b0;
    inst = -1;
    kind = KIND_SYNC;

    // Markers: the sent number is extended to 16 bits for the records
    if (type_code == TypeSync || type_code == TypeDelayReq) begin
      mark_inst_t m;
      kind = (type_code == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ;
      is_mark = 1'b1;
      seq16 = mark_extend(kind, c[2]);
      m.kind = kind;
      m.seq = c[2];
      m.seq16 = seq16;
      m.tx_fs = a.t;
      m.tx_stamp = tx_now;
      m.edited = 1'b0;
      m.dropped = 1'b0;
      m.wire_word = {c[3], c[2], c[1], c[0]};
      m.rx_fs = -1;
      m.rx_bitslip = 0;
      m.rx_lane = 0;
      insts.push_back(m);
      inst = insts.size() - 1;
      if (kind == KIND_SYNC) begin
        last_sync_inst = inst;
        last_sync16 = int'(seq16);
      end else begin
        last_dreq16 = int'(seq16);
      end
      key_inst[key_of(kind, seq16)] = inst;
      tx_mark_fs[key_of(kind, seq16)] = a.t;
      tx_mark_stamp[key_of(kind, seq16)] = tx_now;
      tx_markers++;
      last_tx_key = key_of(kind, seq16);
      if (code_err_mark_arm[kind]) begin
        code_err_mark_arm[kind] = 1'b0;
        a.err = 2'b10;
        marks_errored++;
        insts[inst].edited = 1'b1;
      end
      if (inject_index >= 0) begin
        inject_index = -1;
        fu_inject_failed++;
      end
      if (kind == KIND_SYNC && fu_inject_arm) begin
        fu_inject_arm = 1'b0;
        build_follow_up(seq16, tx_now);
        inject_seq = seq16;
        inject_index = 0;
        inject_drop_pending = 1'b1;
      end
    end else if (type_code == TypeFollowUp || type_code == TypeDelayResp) begin
      msg_log_t ml;
      msg_kind = (type_code == TypeFollowUp) ? KIND_FOLLOW_UP : KIND_DELAY_RESP;
      msg_index = 0;
      msg_crc = CrcInit;
      msg_seq = seq;
      ml.kind = msg_kind;
      ml.seq = seq;
      ml.fs = a.t;
      msgs_sent.push_back(ml);
      if (msg_kind == KIND_FOLLOW_UP) begin
        last_sync16 = int'(seq);
        if (last_sync_inst >= 0 && insts[last_sync_inst].seq == seq[7:0]) begin
          mark_rekey(last_sync_inst, seq);
        end
      end
      msg_drop    = drop_msg_arm[msg_kind] ||
          (inject_drop_pending && msg_kind == KIND_FOLLOW_UP && seq == inject_seq);
      msg_corrupt = corrupt_msg_arm[msg_kind];
      msg_reseq = reseq_msg_arm[msg_kind];
      msg_code_err = code_err_msg_arm[msg_kind];
      code_err_msg_arm[msg_kind] = 1'b0;
      if (msg_code_err) marks_errored++;
      if (msg_kind == KIND_FOLLOW_UP && seq == inject_seq) inject_drop_pending = 1'b0;
      drop_msg_arm[msg_kind]    = 1'b0;
      corrupt_msg_arm[msg_kind] = 1'b0;
      reseq_msg_arm[msg_kind]   = 1'b0;
      if (msg_drop || msg_corrupt || msg_reseq || msg_code_err) last_edit_seq = seq;
      if (msg_drop) msgs_dropped++;
      if (msg_corrupt) msgs_corrupted++;
      if (msg_reseq) msgs_reseq++;
      is_msg = 1'b1;
    end else if (msg_index >= 0 && k == 4'b0001 && c[0] == CharK28p5 &&
                 (type_code == TypeMsgInfo || type_code == TypeMsgCrc ||
                  type_code[7:3] == TypeMsgData[7:3])) begin
      msg_index++;
      is_msg = 1'b1;
    end

    // Message edits
    if (is_msg) begin
      if (msg_reseq && msg_index == 0) c[2] = c[2] ^ 8'h80;
      if (msg_corrupt && msg_index == 3) c[3] = c[3] ^ 8'h01;
      if (msg_code_err && msg_index == 4) b.err = 2'b10;
      if (msg_index < MsgWords - 1) begin
        for (int i = 1; i < 4; i++) msg_crc = crc16_byte(msg_crc, c[i]);
      end else if (msg_reseq) begin
        c[2] = msg_crc[15:8];
        c[3] = msg_crc[7:0];
      end
      if (msg_drop) c = '{CharK28p5, IdleByte1, IdleByte2, IdleByte3};
    end else if (was_idle && idle_err_count > 0 && inject_index < 0) begin
      idle_err_count--;
      b.err = 2'b01;
    end

    // Follow-up injection into the slots right behind the SYNC
    if (inject_index >= 0 && !is_mark) begin
      if (was_idle || (is_msg && msg_kind == KIND_FOLLOW_UP && msg_seq == inject_seq)) begin
        for (int i = 0; i < 4; i++) c[i] = inject_chars[4*inject_index+i];
        inject_index++;
        if (inject_index == MsgWords) begin
          inject_index = -1;
          fu_injected++;
        end
      end else begin
        inject_index = -1;
        fu_inject_failed++;
      end
    end

    // Armed character edits, at most one per word
    for (int r = 0; r < edit_rules.size(); r++) begin
      edit_log_t   e;
      int          ci;
      if (!rule_matches(edit_rules[r], c, k, is_mark, kind, is_msg)) continue;
      if (edit_rules[r].skip > 0) begin
        edit_rules[r].skip--;
        break;
      end
      ci = edit_rules[r].char_index;
      e.fs = a.t;
      e.original = {c[3], c[2], c[1], c[0]};
      e.inst = inst;
      e.mode = edit_rules[r].mode;
      case (edit_rules[r].mode)
        EditSet: c[ci] = edit_rules[r].value;
        EditAdd: c[ci] = c[ci] + edit_rules[r].value;
        EditSetData: begin
          c[ci] = edit_rules[r].value;
          if (ci < 2) a.k[ci] = 1'b0;
          else b.k[ci-2] = 1'b0;
        end
        EditCodeErr: begin
          if (ci < 2) a.err[ci] = 1'b1;
          else b.err[ci-2] = 1'b1;
        end
        default: begin
          c = '{CharK28p5, IdleByte1, IdleByte2, IdleByte3};
          a.k = 2'b01;
          b.k = 2'b00;
        end
      endcase
      e.changed = {c[3], c[2], c[1], c[0]};
      edits_done.push_back(e);
      if (inst >= 0) begin
        insts[inst].edited = 1'b1;
        insts[inst].dropped = (edit_rules[r].mode == EditDrop);
      end
      edit_rules.delete(r);
      break;
    end

    if (inst >= 0) begin
      insts[inst].wire_word = {c[3], c[2], c[1], c[0]};
      if (!insts[inst].dropped) a.tag = inst;
    end
    if (is_msg && msg_index == MsgWords - 1) msg_index = -1;
    a.data = {c[1], c[0]};
    b.data = {c[3], c[2]};
  endfunction

  // A disabled link stops its receive clock
  always @(posedge tx_clk) begin
    slot_t s;
    s.t    = longint'($time);
    s.data = tx_data;
    s.k    = tx_k;
    s.err  = 2'b00;
    s.tag  = -1;
    if (!enabled) begin
      have_held = 1'b0;
    end else if (have_held) begin
      edit_word(held, s);
      queue_slots.push_back(held);
      queue_slots.push_back(s);
      have_held = 1'b0;
    end else if (tx_k[0] && tx_data[7:0] == CharK28p5) begin
      held      = s;
      have_held = 1'b1;
    end else begin
      queue_slots.push_back(s);
    end
  end

  // ===========================================================================
  // Receive side: recovered clock and characters
  // ===========================================================================

  // Realignment: alignment drops, a new bitslip and lane parity are drawn
  task automatic realign(int unsigned hold_cycles, int new_bitslip = -1, int new_parity = -1);
    aligned_req = 1'b0;
    repeat (hold_cycles) @(posedge rx_clk);
    bitslip = (new_bitslip < 0) ? ($urandom % 20) : new_bitslip;
    parity  = (new_parity < 0) ? ($urandom % 2) : new_parity;
    realigns++;
    repeat (4) @(posedge rx_clk);
    aligned_req = 1'b1;
  endtask

  // Sent markers found again in the character stream by their tags
  logic   [7:0] win_char[4];
  logic         win_k   [4];
  logic         win_err [4];
  longint       win_fs  [4];
  int           win_lane[4];
  int           win_tag [4];

  function automatic void rx_char(logic [7:0] c, logic k, logic err, longint t_e, int lane,
                                  int tag);
    int     key;
    int     i;
    longint fs;
    for (int j = 0; j < 3; j++) begin
      win_char[j] = win_char[j+1];
      win_k[j]    = win_k[j+1];
      win_err[j]  = win_err[j+1];
      win_fs[j]   = win_fs[j+1];
      win_lane[j] = win_lane[j+1];
      win_tag[j]  = win_tag[j+1];
    end
    win_char[3] = c;
    win_k[3]    = k;
    win_err[3]  = err;
    win_fs[3]   = t_e;
    win_lane[3] = lane;
    win_tag[3]  = tag;
    // Markers written into the queue by a test carry no tag and are known by
    // the number the test gave them
    if (win_tag[0] < 0) begin
      if (win_k[0] && win_char[0] == CharK28p5 && !win_k[1] && !win_k[2] && !win_k[3] &&
          (win_char[1] == TypeSync || win_char[1] == TypeDelayReq) &&
          win_char[3] == ref_marker_check(win_char[1], win_char[2]) &&
          seq_alias.exists(int'(win_char[2])) &&
          !(win_err[0] || win_err[1] || win_err[2] || win_err[3])) begin
        key = key_of((win_char[1] == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ,
                     16'(seq_alias[int'(win_char[2])]));
        rx_mark_fs[key] = win_fs[0] + longint'(win_lane[0]) * CharFs - longint'(bitslip) * BitFs;
        rx_mark_bitslip[key] = bitslip;
        rx_mark_lane[key] = win_lane[0];
        rx_markers++;
        last_rx_key = key;
      end
      return;
    end
    i = win_tag[0];
    fs = win_fs[0] + longint'(win_lane[0]) * CharFs - longint'(bitslip) * BitFs;
    insts[i].rx_fs = fs;
    insts[i].rx_bitslip = bitslip;
    insts[i].rx_lane = win_lane[0];

    // The marker as it was sent, arrived with no code error
    if (!insts[i].edited && win_k[0] && !win_k[1] &&
        !(win_err[0] || win_err[1] || win_err[2] || win_err[3])) begin
      key = key_of(insts[i].kind, insts[i].seq16);
      rx_mark_fs[key] = fs;
      rx_mark_bitslip[key] = bitslip;
      rx_mark_lane[key] = win_lane[0];
      rx_markers++;
      last_rx_key = key;
    end
  endfunction

  initial begin
    slot_t         cur;
    slot_t         prev;
    bit            have_prev;
    longint        t_e;
    longint        t_fall;
    longint        base;
    logic   [15:0] pair_data;
    logic   [ 1:0] pair_k;
    logic   [ 1:0] pair_err;
    int            tag0;
    int            tag1;
    have_prev = 1'b0;
    for (int i = 0; i < 4; i++) begin
      win_char[i] = '0;
      win_k[i]    = 1'b0;
      win_err[i]  = 1'b0;
      win_fs[i]   = 0;
      win_lane[i] = 0;
      win_tag[i]  = -1;
    end
    forever begin
      // An empty queue is polled on the transmit clock, because an event here
      // costs Verilator a scheduler pass on every edge. The slot is then taken
      // one edge late, which moves no receive edge while the PCS latencies
      // exceed a clock period.
      while (queue_slots.size() == 0) @(posedge tx_clk);
      cur = queue_slots.pop_front();
      if (!have_prev) begin
        prev = cur;
        have_prev = 1'b1;
        continue;
      end
      base = pcs_tx_lat_fs + fiber_fs + CharFs + pcs_rx_lat_fs + longint'(bitslip) * BitFs;
      if (parity == 0) begin
        t_e       = cur.t + base;
        pair_data = cur.data;
        pair_k    = cur.k;
        pair_err  = cur.err;
        tag0      = cur.tag;
        tag1      = -1;
      end else begin
        t_e       = prev.t + CharFs + base;
        pair_data = {cur.data[7:0], prev.data[15:8]};
        pair_k    = {cur.k[0], prev.k[1]};
        pair_err  = {cur.err[0], prev.err[1]};
        tag0      = -1;
        tag1      = cur.tag;
      end
      prev = cur;

      // Edges closer than half a period after a delay or alignment change are skipped
      if (t_e < last_rx_rise_fs + NominalPeriodFs / 2 || t_e <= longint'($time)) continue;
      if (t_e - last_rx_rise_fs > 2 * NominalPeriodFs) t_fall = t_e - NominalPeriodFs / 2;
      else t_fall = (last_rx_rise_fs + t_e) / 2;
      if (t_fall <= longint'($time)) t_fall = longint'($time) + 1;

      #(t_fall - longint'($time));
      rx_clk      = 1'b0;
      rx_data     = pair_data;
      rx_k        = pair_k;
      rx_code_err = pair_err;
      rx_aligned  = aligned_req;
      rx_bitslip  = 5'(bitslip);

      #(t_e - longint'($time));
      rx_clk = 1'b1;
      last_rx_rise_fs = t_e;
      if (aligned_req) begin
        rx_char(pair_data[7:0], pair_k[0], pair_err[0], t_e, 0, tag0);
        rx_char(pair_data[15:8], pair_k[1], pair_err[1], t_e, 1, tag1);
      end
    end
  end

endmodule
