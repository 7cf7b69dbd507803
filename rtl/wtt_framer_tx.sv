// =============================================================================
// wtt_framer_tx.sv : transmit framer, core word insertion
// =============================================================================

module wtt_framer_tx
  import wtt_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  wtt_stamp_t           tb_framer_now,
    input  logic          [15:0] user_tx_data,
    input  logic          [ 1:0] user_tx_k,
    output logic          [15:0] pcs_tx_data,
    output logic          [ 1:0] pcs_tx_k,
    input  logic                 xchg_framer_req_valid,
    input  wtt_tx_req_t          xchg_framer_req,
    output logic                 framer_xchg_req_ready,
    output logic                 framer_xchg_stamp_valid,
    output wtt_tx_stamp_t        framer_xchg_stamp
);

  localparam int unsigned WordIndexWidth = 4;
  localparam logic [WordIndexWidth-1:0] WordIndexCheck = WordIndexWidth'(MsgWords - 1);
  localparam int unsigned MsgValueWidth = MsgDataWords * 16;

  // type, byte1, byte2 of one core word
  typedef struct packed {
    logic [7:0] type_code;
    logic [7:0] byte1;
    logic [7:0] byte2;
  } core_word_t;

  // ===========================================================================
  // User stream pipeline
  // ===========================================================================

  logic [15:0] user_tx_data_s1;
  logic [ 1:0] user_tx_k_s1;
  logic [15:0] user_tx_data_s2;
  logic [ 1:0] user_tx_k_s2;
  logic        idle_first_s1;
  logic        idle_first_s2;
  logic        idle_second_s1;
  logic        next_first_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      user_tx_data_s1 <= '0;
      user_tx_k_s1    <= '0;
      user_tx_data_s2 <= '0;
      user_tx_k_s2    <= '0;
      idle_first_s2   <= 1'b0;
    end else begin
      user_tx_data_s1 <= user_tx_data;
      user_tx_k_s1    <= user_tx_k;
      user_tx_data_s2 <= user_tx_data_s1;
      user_tx_k_s2    <= user_tx_k_s1;
      idle_first_s2   <= idle_first_s1;
    end
  end

  // IDLE halves: K28.5 D21.4, then D21.5 D21.5
  assign idle_first_s1  = (user_tx_k_s1 == 2'b01) && (user_tx_data_s1 == {IdleByte1, CharK28p5});
  assign idle_second_s1 = (user_tx_k_s1 == 2'b00) && (user_tx_data_s1 == {IdleByte3, IdleByte2});
  assign next_first_s0  = (user_tx_k == 2'b01) && (user_tx_data == {IdleByte1, CharK28p5});

  // ===========================================================================
  // Request register
  // ===========================================================================

  wtt_tx_req_t                      req_q;
  logic                             req_busy_q;
  logic                             req_is_msg;
  logic                             run_q;
  logic                             req_accept;
  logic        [WordIndexWidth-1:0] word_index_q;
  logic                             word_ready_q;
  logic                             words_done_q;
  core_word_t                       word_q;
  core_word_t                       word_next;
  logic        [              15:0] crc_q;
  logic        [              15:0] crc_next;
  logic                             word_is_header;
  logic                             fill_word;
  logic                             slot_open;
  logic                             slot;
  logic                             slot_last;
  logic                             header_out_s1;
  logic                             header_out_s2;
  logic                             marker_out_s1;
  logic                             marker_out_s2;

  assign req_is_msg = (req_q.kind == KIND_FOLLOW_UP) || (req_q.kind == KIND_DELAY_RESP);
  assign word_is_header = req_is_msg && (word_index_q == '0);
  assign framer_xchg_req_ready = run_q && !req_busy_q;
  assign req_accept = xchg_framer_req_valid && framer_xchg_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (req_accept) begin
      req_q <= xchg_framer_req;
    end
  end

  // ===========================================================================
  // Word build
  // ===========================================================================

  // Each word is prepared a cycle ahead, because two slots are always at
  // least two cycles apart.
  always_comb begin
    logic [MsgValueWidth-1:0] value_bits;

    value_bits = MsgValueWidth'(req_q.value);
    word_next  = '0;
    if (!req_is_msg) begin
      word_next.type_code = (req_q.kind == KIND_SYNC) ? TypeSync : TypeDelayReq;
      word_next.byte1     = req_q.seq[MarkerSeqWidth-1:0];
      word_next.byte2     = wtt_marker_check(word_next.type_code, req_q.seq[MarkerSeqWidth-1:0]);
    end else begin
      unique case (word_index_q)
        4'd0: begin
          word_next.type_code = (req_q.kind == KIND_FOLLOW_UP) ? TypeFollowUp : TypeDelayResp;
          word_next.byte1     = req_q.seq[15:8];
          word_next.byte2     = req_q.seq[7:0];
        end
        4'd1: begin
          word_next.type_code = TypeMsgInfo;
          word_next.byte1     = req_q.epoch;
          word_next.byte2     = req_q.flags;
        end
        4'd2: word_next = {TypeMsgData, value_bits[95:80]};
        4'd3: word_next = {TypeMsgData + 8'd1, value_bits[79:64]};
        4'd4: word_next = {TypeMsgData + 8'd2, value_bits[63:48]};
        4'd5: word_next = {TypeMsgData + 8'd3, value_bits[47:32]};
        4'd6: word_next = {TypeMsgData + 8'd4, value_bits[31:16]};
        4'd7: word_next = {TypeMsgData + 8'd5, value_bits[15:0]};
        default: word_next = {TypeMsgCrc, crc_q};
      endcase
    end
  end

  wtt_crc16 #(
      .Bytes(3)
  ) u_crc16 (
      .crc_prev(crc_q),
      .crc_data(word_q),
      .crc_next(crc_next)
  );

  // ===========================================================================
  // Slot claim
  // ===========================================================================

  // The header's slot is decided while the next word shows only its first
  // half, so a next word that starts K28.5 D21.4 counts as fill and the info
  // word is placed there whatever its second half. The product's primitive
  // table gives D21.4 as a type to IDLE alone.
  assign fill_word = idle_first_s2 && idle_second_s1;
  assign slot_open = header_out_s2 || (fill_word && (!word_is_header || next_first_s0));
  assign slot = slot_open && req_busy_q && word_ready_q && !words_done_q;
  assign slot_last = !req_is_msg || (word_index_q == WordIndexCheck);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_out_s1 <= 1'b0;
      header_out_s2 <= 1'b0;
    end else begin
      header_out_s1 <= slot && word_is_header;
      header_out_s2 <= header_out_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_busy_q   <= 1'b0;
      word_index_q <= '0;
      word_ready_q <= 1'b0;
      words_done_q <= 1'b0;
      word_q       <= '0;
      crc_q        <= CrcInit;
    end else begin
      if (req_accept) begin
        req_busy_q   <= 1'b1;
        word_index_q <= '0;
        word_ready_q <= 1'b0;
        words_done_q <= 1'b0;
        crc_q        <= CrcInit;
      end else if (slot) begin
        word_ready_q <= 1'b0;
        if (slot_last) begin
          words_done_q <= 1'b1;
          if (req_is_msg) begin
            req_busy_q <= 1'b0;
          end
        end else begin
          word_index_q <= word_index_q + 1'b1;
          crc_q        <= crc_next;
        end
      end else if (req_busy_q && !word_ready_q && !words_done_q) begin
        word_q       <= word_next;
        word_ready_q <= 1'b1;
      end else if (marker_out_s2) begin
        req_busy_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // PCS output
  // ===========================================================================

  logic        second_pending_q;
  logic [15:0] second_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcs_tx_data      <= '0;
      pcs_tx_k         <= '0;
      second_pending_q <= 1'b0;
      second_half_q    <= '0;
    end else begin
      second_pending_q <= slot;
      if (slot) begin
        second_half_q <= {word_q.byte2, word_q.byte1};
        pcs_tx_data   <= {word_q.type_code, CharK28p5};
        pcs_tx_k      <= 2'b01;
      end else if (second_pending_q) begin
        pcs_tx_data <= second_half_q;
        pcs_tx_k    <= 2'b00;
      end else begin
        pcs_tx_data <= user_tx_data_s2;
        pcs_tx_k    <= user_tx_k_s2;
      end
    end
  end

  // ===========================================================================
  // Transmit stamp
  // ===========================================================================

  // The marker's K28.5 sits in pcs_tx_data during the cycle after the slot
  // and is sampled by the PCS at the following edge m. The time base shows
  // T(m) in the cycle that starts at m, so it is captured one edge later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_out_s1           <= 1'b0;
      marker_out_s2           <= 1'b0;
      framer_xchg_stamp_valid <= 1'b0;
      framer_xchg_stamp       <= '0;
    end else begin
      marker_out_s1           <= slot && !req_is_msg;
      marker_out_s2           <= marker_out_s1;
      framer_xchg_stamp_valid <= marker_out_s2;
      if (marker_out_s2) begin
        framer_xchg_stamp.kind  <= req_q.kind;
        framer_xchg_stamp.seq   <= req_q.seq[MarkerSeqWidth-1:0];
        framer_xchg_stamp.stamp <= tb_framer_now;
      end
    end
  end

endmodule
