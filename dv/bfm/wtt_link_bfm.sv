// =============================================================================
// wtt_link_bfm.sv : PCS and fiber model, one direction
// =============================================================================

module wtt_link_bfm
  import wtt_pkg::*;
  import wtt_ref_pkg::*;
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

  // Marker records, key = kind x 65536 + seq
  longint             tx_mark_fs       [int];
  wtt_stamp_t         tx_mark_stamp    [int];
  longint             rx_mark_fs       [int];
  int unsigned        rx_mark_bitslip  [int];
  int unsigned        rx_mark_lane     [int];
  longint             last_rx_rise_fs;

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

  // ===========================================================================
  // Transmit side: sample, edit whole words, queue
  // ===========================================================================

  typedef struct {
    longint      t;
    logic [15:0] data;
    logic [1:0]  k;
    logic [1:0]  err;
  } slot_t;

  slot_t            queue_slots         [ $];
  event             slot_pushed;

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

  // Edit one whole word (two slots, K28.5 in lane 0 of the first)
  function automatic void edit_word(ref slot_t a, ref slot_t b);
    logic      [ 7:0] c         [4];
    logic      [ 3:0] k;
    logic      [ 7:0] type_code;
    wtt_kind_e        kind;
    logic      [15:0] seq;
    bit               was_idle;
    bit               is_msg;
    c = '{a.data[7:0], a.data[15:8], b.data[7:0], b.data[15:8]};
    k = {b.k, a.k};
    type_code = c[1];
    seq = {c[2], c[3]};
    was_idle = is_idle(c, k);
    is_msg = 1'b0;

    // Markers
    if (type_code == TypeSync || type_code == TypeDelayReq) begin
      kind = (type_code == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ;
      tx_mark_fs[key_of(kind, seq)] = a.t;
      tx_mark_stamp[key_of(kind, seq)] = tx_now;
      tx_markers++;
      last_tx_key = key_of(kind, seq);
      if (code_err_mark_arm[kind]) begin
        code_err_mark_arm[kind] = 1'b0;
        a.err = 2'b10;
        marks_errored++;
      end
      if (inject_index >= 0) begin
        inject_index = -1;
        fu_inject_failed++;
      end
      if (kind == KIND_SYNC && fu_inject_arm) begin
        fu_inject_arm = 1'b0;
        build_follow_up(seq, tx_now);
        inject_seq = seq;
        inject_index = 0;
        inject_drop_pending = 1'b1;
      end
      return;
    end

    // Message membership
    if (type_code == TypeFollowUp || type_code == TypeDelayResp) begin
      msg_kind = (type_code == TypeFollowUp) ? KIND_FOLLOW_UP : KIND_DELAY_RESP;
      msg_index = 0;
      msg_crc = CrcInit;
      msg_seq = seq;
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
    if (inject_index >= 0) begin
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
    ->slot_pushed;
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

  // Marker detection over the character stream
  logic   [7:0] win_char[4];
  logic         win_k   [4];
  logic         win_err [4];
  longint       win_fs  [4];
  int           win_lane[4];

  function automatic void rx_char(logic [7:0] c, logic k, logic err, longint t_e, int lane);
    wtt_kind_e kind;
    int        key;
    for (int i = 0; i < 3; i++) begin
      win_char[i] = win_char[i+1];
      win_k[i]    = win_k[i+1];
      win_err[i]  = win_err[i+1];
      win_fs[i]   = win_fs[i+1];
      win_lane[i] = win_lane[i+1];
    end
    win_char[3] = c;
    win_k[3]    = k;
    win_err[3]  = err;
    win_fs[3]   = t_e;
    win_lane[3] = lane;
    if (win_k[0] && win_char[0] == CharK28p5 && !win_k[1] &&
        (win_char[1] == TypeSync || win_char[1] == TypeDelayReq) &&
        !(win_err[0] || win_err[1] || win_err[2] || win_err[3])) begin
      kind = (win_char[1] == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ;
      key = key_of(kind, {win_char[2], win_char[3]});
      rx_mark_fs[key] = win_fs[0] + longint'(win_lane[0]) * CharFs - longint'(bitslip) * BitFs;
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
    have_prev = 1'b0;
    for (int i = 0; i < 4; i++) begin
      win_char[i] = '0;
      win_k[i]    = 1'b0;
      win_err[i]  = 1'b0;
      win_fs[i]   = 0;
      win_lane[i] = 0;
    end
    forever begin
      while (queue_slots.size() == 0) @(slot_pushed);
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
      end else begin
        t_e       = prev.t + CharFs + base;
        pair_data = {cur.data[7:0], prev.data[15:8]};
        pair_k    = {cur.k[0], prev.k[1]};
        pair_err  = {cur.err[0], prev.err[1]};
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
        rx_char(pair_data[7:0], pair_k[0], pair_err[0], t_e, 0);
        rx_char(pair_data[15:8], pair_k[1], pair_err[1], t_e, 1);
      end
    end
  end

endmodule
