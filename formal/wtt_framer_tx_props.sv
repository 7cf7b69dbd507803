// =============================================================================
// wtt_framer_tx_props.sv : transmit framer insertion and stamp properties
// =============================================================================

module wtt_framer_tx_props
  import wtt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input wtt_stamp_t           tb_framer_now,
    input logic          [15:0] user_tx_data,
    input logic          [ 1:0] user_tx_k,
    input logic          [15:0] pcs_tx_data,
    input logic          [ 1:0] pcs_tx_k,
    input logic                 xchg_framer_req_valid,
    input wtt_tx_req_t          xchg_framer_req,
    input logic                 framer_xchg_req_ready,
    input logic                 framer_xchg_stamp_valid,
    input wtt_tx_stamp_t        framer_xchg_stamp,
    input logic          [15:0] user_tx_data_s1,
    input logic          [ 1:0] user_tx_k_s1,
    input logic          [15:0] user_tx_data_s2,
    input logic          [ 1:0] user_tx_k_s2,
    input logic                 idle_first_s2,
    input logic                 run_q,
    input wtt_tx_req_t          req_q,
    input logic                 req_busy_q,
    input logic          [ 3:0] word_index_q,
    input logic                 word_ready_q,
    input logic                 words_done_q,
    input logic          [23:0] word_q,
    input logic          [15:0] crc_q,
    input logic                 slot,
    input logic                 second_pending_q,
    input logic          [15:0] second_half_q,
    input logic                 header_out_s1,
    input logic                 header_out_s2,
    input logic                 marker_out_s1,
    input logic                 marker_out_s2
);

  // verilator lint_off SYNCASYNCNET

  localparam int unsigned PassLatency = 3;
  localparam int unsigned HistoryDepth = PassLatency + 1;
  localparam int unsigned WordDepth = 2;
  localparam int unsigned MarkerDepth = 3;
  localparam int unsigned HeaderDepth = 3;
  localparam int unsigned LeftWidth = 4;
  localparam int unsigned WaitWidth = 5;
  localparam int unsigned ValueWidth = MsgDataWords * 16;

  typedef struct packed {
    logic [7:0] type_code;
    logic [7:0] byte1;
    logic [7:0] byte2;
  } chk_word_t;

  // ===========================================================================
  // Expected words of a request
  // ===========================================================================

  function automatic logic chk_is_message(input wtt_kind_e kind);
    return (kind == KIND_FOLLOW_UP) || (kind == KIND_DELAY_RESP);
  endfunction

  // Words 0 to 7 of a message, or the marker word
  function automatic chk_word_t chk_plain_word(input wtt_tx_req_t request,
                                               input logic [LeftWidth-1:0] index);
    logic      [ValueWidth-1:0] value_bits;
    chk_word_t                  word;

    value_bits = {2'b00, request.value};
    word       = '0;
    if (!chk_is_message(request.kind)) begin
      word.type_code = (request.kind == KIND_SYNC) ? TypeSync : TypeDelayReq;
      word.byte1     = request.seq[MarkerSeqWidth-1:0];
      word.byte2     = word.type_code ^ word.byte1 ^ MarkerCheckKey;
    end else if (index == '0) begin
      word = {(request.kind == KIND_FOLLOW_UP) ? TypeFollowUp : TypeDelayResp, request.seq};
    end else if (index == LeftWidth'(1)) begin
      word = {TypeMsgInfo, request.epoch, request.flags};
    end else begin
      for (int i = 0; i < MsgDataWords; i++) begin
        if (index == LeftWidth'(i + 2)) begin
          word = {TypeMsgData + 8'(i), value_bits[ValueWidth-1-16*i-:16]};
        end
      end
    end
    return word;
  endfunction

  // One word of CRC-16, polynomial 0x1021, MSB first
  function automatic logic [15:0] chk_crc_step(input logic [15:0] crc_in, input chk_word_t word);
    logic [15:0] crc;
    logic        feedback;

    crc = crc_in;
    for (int b = 23; b >= 0; b--) begin
      feedback = crc[15] ^ word[b];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? CrcPoly : 16'h0000);
    end
    return crc;
  endfunction


  // ===========================================================================
  // User stream history
  // ===========================================================================

  // Entry 0 is the previous cycle, entry PassLatency-1 is the word that passes
  // to the PCS now.
  logic [HistoryDepth-1:0][15:0] chk_user_data_q;
  logic [HistoryDepth-1:0][ 1:0] chk_user_k_q;
  logic [HistoryDepth-1:0]       chk_user_first_q;
  logic                          chk_user_second_q;
  logic                          chk_user_first;
  logic                          chk_word_seen;

  assign chk_user_first = (user_tx_k == 2'b01) && (user_tx_data == {IdleByte1, CharK28p5});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_user_data_q  <= '0;
      chk_user_k_q     <= '0;
      chk_user_first_q <= '0;
    end else begin
      chk_user_data_q  <= {chk_user_data_q[HistoryDepth-2:0], user_tx_data};
      chk_user_k_q     <= {chk_user_k_q[HistoryDepth-2:0], user_tx_k};
      chk_user_first_q <= {chk_user_first_q[HistoryDepth-2:0], chk_user_first};
    end
  end

  // IDLE word whose second half came in the previous cycle, while the next
  // word's first half comes now
  assign chk_user_second_q = (chk_user_k_q[0] == 2'b00) &&
      (chk_user_data_q[0] == {IdleByte3, IdleByte2});
  assign chk_word_seen = chk_user_first_q[1] && chk_user_second_q;

  // ===========================================================================
  // Reference of the held request
  // ===========================================================================

  logic                                chk_run_q;
  logic                                chk_accept;
  logic                                chk_held_q;
  wtt_tx_req_t                         chk_req_q;
  logic                                chk_req_message;
  logic        [  LeftWidth-1:0]       chk_left_q;
  logic        [  LeftWidth-1:0]       chk_index;
  logic                                chk_claim;
  logic                                chk_claim_last;
  logic                                chk_claim_header;
  logic        [HeaderDepth-1:0]       chk_header_q;
  logic                                chk_accept_q;
  logic                                chk_accept_q2;
  logic                                chk_after_message_q;
  chk_word_t                           chk_word;
  logic        [  WordDepth-1:0]       chk_claim_q;
  logic        [MarkerDepth-1:0]       chk_marker_q;
  chk_word_t   [  WordDepth-1:0]       chk_word_q;
  wtt_stamp_t                          chk_now_q;

  // CRC after each message word
  logic        [   MsgWords-1:0][15:0] chk_crc_chain;

  assign chk_crc_chain[0] = CrcInit;

  for (genvar w = 0; w < MsgWords - 1; w++) begin : g_crc
    chk_word_t word;

    assign word = chk_plain_word(chk_req_q, LeftWidth'(w));
    assign chk_crc_chain[w+1] = chk_crc_step(chk_crc_chain[w], word);
  end

  function automatic chk_word_t chk_core_word(
      input wtt_tx_req_t request, input logic [LeftWidth-1:0] index, input logic [15:0] crc);
    if (chk_is_message(request.kind) && (index == LeftWidth'(MsgWords - 1))) begin
      return {TypeMsgCrc, crc};
    end
    return chk_plain_word(request, index);
  endfunction

  assign chk_accept = xchg_framer_req_valid && framer_xchg_req_ready;
  assign chk_req_message = chk_is_message(chk_req_q.kind);
  assign chk_index = (chk_req_message ? LeftWidth'(MsgWords) : LeftWidth'(1)) - chk_left_q;

  // The first IDLE word whose first half comes in the accept cycle or later
  // takes the next word of the request. A header also needs a next word that
  // starts K28.5 D21.4, and its info word takes that whole next word, so no
  // IDLE word starts in the info word's second half.
  assign chk_claim_header = chk_req_message && (chk_left_q == LeftWidth'(MsgWords));
  assign chk_claim = (chk_left_q != '0) && !chk_accept_q &&
      (chk_header_q[1] || (chk_word_seen && !chk_header_q[2] &&
                           (!chk_claim_header || chk_user_first)));
  assign chk_claim_last = chk_left_q == LeftWidth'(1);
  assign chk_word = chk_core_word(chk_req_q, chk_index, chk_crc_chain[MsgWords-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_run_q <= 1'b0;
    end else begin
      chk_run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_req_q           <= '0;
      chk_left_q          <= '0;
      chk_after_message_q <= 1'b0;
    end else if (chk_accept) begin
      chk_req_q <= xchg_framer_req;
      chk_after_message_q <= chk_req_message;
      chk_left_q <= chk_is_message(xchg_framer_req.kind) ? LeftWidth'(MsgWords) : LeftWidth'(1);
    end else if (chk_claim) begin
      chk_left_q <= chk_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_claim_q  <= '0;
      chk_marker_q <= '0;
      chk_header_q <= '0;
      chk_word_q   <= '0;
      chk_now_q    <= '0;
      chk_accept_q <= 1'b0;
      chk_accept_q2 <= 1'b0;
    end else begin
      chk_claim_q  <= {chk_claim_q[WordDepth-2:0], chk_claim};
      chk_marker_q <= {chk_marker_q[MarkerDepth-2:0], chk_claim && !chk_req_message};
      chk_header_q <= {chk_header_q[HeaderDepth-2:0], chk_claim && chk_claim_header};
      chk_word_q   <= {chk_word_q[WordDepth-2:0], chk_word};
      chk_now_q    <= tb_framer_now;
      chk_accept_q <= chk_accept;
      chk_accept_q2 <= chk_accept_q;
    end
  end

  // A marker holds the framer until its stamp is given, a message until its
  // check word is placed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_held_q <= 1'b0;
    end else if (chk_accept) begin
      chk_held_q <= 1'b1;
    end else if (chk_marker_q[1] || (chk_claim && chk_claim_last && chk_req_message)) begin
      chk_held_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Expected PCS stream and stamp
  // ===========================================================================

  // The claimed word's first half reaches the PCS in the cycle after the
  // claim, in place of the IDLE word's first half.
  logic      [15:0] chk_pcs_data;
  logic      [ 1:0] chk_pcs_k;
  chk_word_t        chk_word_first;
  chk_word_t        chk_word_second;

  assign chk_word_first  = chk_word_q[0];
  assign chk_word_second = chk_word_q[1];

  always_comb begin
    if (chk_claim_q[0]) begin
      chk_pcs_data = {chk_word_first.type_code, CharK28p5};
      chk_pcs_k    = 2'b01;
    end else if (chk_claim_q[1]) begin
      chk_pcs_data = {chk_word_second.byte2, chk_word_second.byte1};
      chk_pcs_k    = 2'b00;
    end else begin
      chk_pcs_data = chk_user_data_q[PassLatency-1];
      chk_pcs_k    = chk_user_k_q[PassLatency-1];
    end
  end

  logic chk_stamp_due;
  logic chk_stamp_ok;

  assign chk_stamp_due = chk_marker_q[2];
  assign chk_stamp_ok = (framer_xchg_stamp.kind == chk_req_q.kind) &&
      (framer_xchg_stamp.seq == chk_req_q.seq[MarkerSeqWidth-1:0]) &&
      (framer_xchg_stamp.stamp == chk_now_q);

  // ===========================================================================
  // Replacement only of IDLE words, seen from the user stream alone
  // ===========================================================================

  logic                   chk_passed;
  logic                   chk_in_idle;
  logic                   chk_in_info;
  logic                   chk_header_out;
  logic [HeaderDepth-1:0] chk_header_out_q;

  assign chk_passed = (pcs_tx_data == chk_user_data_q[PassLatency-1]) &&
      (pcs_tx_k == chk_user_k_q[PassLatency-1]);
  assign chk_in_idle = (chk_user_first_q[PassLatency-1] &&
                        (chk_user_k_q[PassLatency-2] == 2'b00) &&
                        (chk_user_data_q[PassLatency-2] == {IdleByte3, IdleByte2})) ||
      (chk_user_first_q[PassLatency] &&
       (chk_user_k_q[PassLatency-1] == 2'b00) &&
       (chk_user_data_q[PassLatency-1] == {IdleByte3, IdleByte2}));

  // A header placed by the framer, and the word after it when that word
  // starts K28.5 D21.4
  assign chk_header_out = !chk_passed && (pcs_tx_k == 2'b01) &&
      ((pcs_tx_data == {TypeFollowUp, CharK28p5}) || (pcs_tx_data == {TypeDelayResp, CharK28p5}));
  assign chk_in_info = (chk_header_out_q[1] && chk_user_first_q[PassLatency-1]) ||
      (chk_header_out_q[2] && chk_user_first_q[PassLatency]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_header_out_q <= '0;
    end else begin
      chk_header_out_q <= {chk_header_out_q[HeaderDepth-2:0], chk_header_out};
    end
  end

  // The info word of the held request, both halves
  logic chk_info_first_ok;
  logic chk_info_second_ok;

  assign chk_info_first_ok = (pcs_tx_k == 2'b01) && (pcs_tx_data == {TypeMsgInfo, CharK28p5});
  assign chk_info_second_ok = (pcs_tx_k == 2'b00) &&
      (pcs_tx_data == {chk_req_q.flags, chk_req_q.epoch});

  // ===========================================================================
  // Wait of a held marker, for the covers
  // ===========================================================================

  logic [WaitWidth-1:0] chk_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wait_q <= '0;
    end else if (chk_accept) begin
      chk_wait_q <= '0;
    end else if ((chk_left_q != '0) && (chk_wait_q != '1)) begin
      chk_wait_q <= chk_wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  // They tie the framer's own registers to the reference, so that k-induction
  // closes. The framer places a word one cycle after the reference claims it.
  logic                      chk_user_same;
  logic      [LeftWidth-1:0] chk_dut_left;
  logic      [LeftWidth-1:0] chk_left_limit;
  logic                      chk_left_same;
  logic                      chk_word_same;
  logic                      chk_crc_same;
  chk_word_t                 chk_word_index;
  logic      [         15:0] chk_crc_partial;
  logic                      chk_second_same;
  logic                      chk_header_same;
  logic                      chk_pending;

  assign chk_user_same = (user_tx_data_s1 == chk_user_data_q[0]) &&
      (user_tx_k_s1 == chk_user_k_q[0]) && (user_tx_data_s2 == chk_user_data_q[1]) &&
      (user_tx_k_s2 == chk_user_k_q[1]) && (idle_first_s2 == chk_user_first_q[1]);

  assign chk_pending = req_busy_q && !words_done_q;
  assign chk_dut_left = !chk_pending ? '0 :
      chk_req_message ? LeftWidth'(MsgWords) - word_index_q : LeftWidth'(1);
  assign chk_left_limit = chk_req_message ? LeftWidth'(MsgWords) : LeftWidth'(1);
  assign chk_left_same = (chk_dut_left == chk_left_q) &&
      (chk_left_q <= chk_left_limit) && ((chk_left_q == '0) || chk_held_q) &&
      (!chk_pending || (word_index_q < LeftWidth'(MsgWords)));

  assign chk_crc_partial = chk_crc_chain[word_index_q];
  assign chk_word_index = chk_core_word(chk_req_q, word_index_q, chk_crc_chain[MsgWords-1]);
  assign chk_word_same = !(chk_pending && word_ready_q) || (word_q == chk_word_index);
  assign chk_crc_same = !(chk_pending && chk_req_message) || (crc_q == chk_crc_partial);
  assign chk_second_same = (second_pending_q == chk_claim_q[0]) &&
      (!second_pending_q || (second_half_q == {chk_word_first.byte2, chk_word_first.byte1}));
  assign chk_header_same = (chk_header_out_q[1:0] == chk_header_q[2:1]) &&
      (header_out_s1 == chk_header_q[0]) &&
      (header_out_s2 == chk_header_q[1]) && (!(chk_header_q[0] || chk_header_q[1]) ||
      (chk_held_q && chk_req_message && (chk_left_q == LeftWidth'(MsgWords - 1))));

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      // ready exactly while no request is held, after the first cycle
      f_ready : assert (framer_xchg_req_ready == (chk_run_q && !chk_held_q));
      // the PCS stream is the user stream with each request word in its IDLE slot
      f_pcs_k : assert (pcs_tx_k == chk_pcs_k);
      f_pcs_data : assert (pcs_tx_data == chk_pcs_data);
      // nothing but an IDLE word is ever replaced, so no word enters a frame
      f_only_idle : assert (chk_passed || chk_in_idle || chk_in_info);
      // every placed header is followed by its info word in the next word slot
      f_header_info :
      assert ((!chk_header_out_q[1] || chk_info_first_ok) &&
              (!chk_header_out_q[2] || chk_info_second_ok));
      // one stamp per marker, with its own kind, number and time
      f_stamp_once : assert (framer_xchg_stamp_valid == chk_stamp_due);
      f_stamp_value : assert (!chk_stamp_due || chk_stamp_ok);
      // helpers
      f_user_same : assert (chk_user_same);
      f_run_same : assert (run_q == chk_run_q);
      f_req_same : assert (req_q == chk_req_q);
      f_busy_same : assert (req_busy_q == chk_held_q);
      f_left_same : assert (chk_left_same);
      f_slot_same : assert (slot == chk_claim);
      f_word_ready : assert (!chk_pending || word_ready_q || chk_accept_q || chk_claim_q[0]);
      f_header_same : assert (chk_header_same);
      f_word_same : assert (chk_word_same);
      f_crc_same : assert (chk_crc_same);
      f_second_same : assert (chk_second_same);
      f_marker_same :
      assert ((marker_out_s1 == chk_marker_q[0]) && (marker_out_s2 == chk_marker_q[1]));
      // reachability
      f_cover_marker_waited : cover (chk_stamp_due && (chk_wait_q >= WaitWidth'(12)));
      f_cover_marker_after_message : cover (chk_stamp_due && chk_after_message_q);
      f_cover_check_word : cover (chk_claim_q[1] && (chk_word_second.type_code == TypeMsgCrc));
      f_cover_first_slot : cover (chk_claim && chk_accept_q2 && !chk_req_message);
      f_cover_header_waited :
      cover (chk_word_seen && chk_claim_header && !chk_accept_q && !chk_user_first);
      f_cover_info_over_user :
      cover (chk_header_out_q[2] && !chk_passed &&
             (chk_user_data_q[PassLatency-1] != {IdleByte3, IdleByte2}));
    end
  end
`else
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    framer_xchg_req_ready == (chk_run_q && !chk_held_q));

  a_pcs_k :
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_k == chk_pcs_k);

  a_pcs_data :
  assert property (@(posedge clk) disable iff (!rst_n) pcs_tx_data == chk_pcs_data);

  a_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_passed |-> chk_in_idle || chk_in_info);

  a_header_info :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_header_out |=> ##1 chk_info_first_ok ##1 chk_info_second_ok);

  a_stamp_once :
  assert property (@(posedge clk) disable iff (!rst_n) framer_xchg_stamp_valid == chk_stamp_due);

  a_stamp_value :
  assert property (@(posedge clk) disable iff (!rst_n) chk_stamp_due |-> chk_stamp_ok);

  a_user_same :
  assert property (@(posedge clk) disable iff (!rst_n) chk_user_same);

  a_run_same :
  assert property (@(posedge clk) disable iff (!rst_n) run_q == chk_run_q);

  a_req_same :
  assert property (@(posedge clk) disable iff (!rst_n) req_q == chk_req_q);

  a_busy_same :
  assert property (@(posedge clk) disable iff (!rst_n) req_busy_q == chk_held_q);

  a_left_same :
  assert property (@(posedge clk) disable iff (!rst_n) chk_left_same);

  a_slot_same :
  assert property (@(posedge clk) disable iff (!rst_n) slot == chk_claim);

  a_word_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_pending |-> word_ready_q || chk_accept_q || chk_claim_q[0]);

  a_header_same :
  assert property (@(posedge clk) disable iff (!rst_n) chk_header_same);

  a_word_same :
  assert property (@(posedge clk) disable iff (!rst_n) chk_word_same);

  a_crc_same :
  assert property (@(posedge clk) disable iff (!rst_n) chk_crc_same);

  a_second_same :
  assert property (@(posedge clk) disable iff (!rst_n) chk_second_same);

  a_marker_same :
  assert property (@(posedge clk) disable iff (!rst_n)
    (marker_out_s1 == chk_marker_q[0]) && (marker_out_s2 == chk_marker_q[1]));

  c_check_word :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_claim_q[1] && (chk_word_second.type_code == TypeMsgCrc));

  c_marker_after_message :
  cover property (@(posedge clk) disable iff (!rst_n) chk_stamp_due && chk_after_message_q);

  c_info_over_user :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_header_out_q[2] && !chk_passed &&
    (chk_user_data_q[PassLatency-1] != {IdleByte3, IdleByte2}));

  c_first_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_claim && chk_accept_q2 && !chk_req_message);

  c_header_waited :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_word_seen && chk_claim_header && !chk_accept_q && !chk_user_first);

  c_marker_waited :
  cover property (@(posedge clk) disable iff (!rst_n)
    chk_stamp_due && (chk_wait_q >= WaitWidth'(12)));
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_framer_tx wtt_framer_tx_props u_framer_tx_props (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tb_framer_now          (tb_framer_now),
    .user_tx_data           (user_tx_data),
    .user_tx_k              (user_tx_k),
    .pcs_tx_data            (pcs_tx_data),
    .pcs_tx_k               (pcs_tx_k),
    .xchg_framer_req_valid  (xchg_framer_req_valid),
    .xchg_framer_req        (xchg_framer_req),
    .framer_xchg_req_ready  (framer_xchg_req_ready),
    .framer_xchg_stamp_valid(framer_xchg_stamp_valid),
    .framer_xchg_stamp      (framer_xchg_stamp),
    .user_tx_data_s1        (user_tx_data_s1),
    .user_tx_k_s1           (user_tx_k_s1),
    .user_tx_data_s2        (user_tx_data_s2),
    .user_tx_k_s2           (user_tx_k_s2),
    .idle_first_s2          (idle_first_s2),
    .run_q                  (run_q),
    .req_q                  (req_q),
    .req_busy_q             (req_busy_q),
    .word_index_q           (word_index_q),
    .word_ready_q           (word_ready_q),
    .words_done_q           (words_done_q),
    .word_q                 (word_q),
    .crc_q                  (crc_q),
    .slot                   (slot),
    .second_pending_q       (second_pending_q),
    .second_half_q          (second_half_q),
    .header_out_s1          (header_out_s1),
    .header_out_s2          (header_out_s2),
    .marker_out_s1          (marker_out_s1),
    .marker_out_s2          (marker_out_s2)
);
