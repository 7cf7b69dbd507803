// =============================================================================
// wtt_framer_rx.sv : receive framer, word parse, events and link monitor
// =============================================================================

module wtt_framer_rx
  import wtt_pkg::*;
(
    input  logic                 rx_clk,
    input  logic                 rx_rst_n,
    input  logic          [15:0] pcs_rx_data,
    input  logic          [ 1:0] pcs_rx_k,
    input  logic          [ 1:0] pcs_rx_code_err,
    input  logic                 pcs_rx_aligned,
    input  logic          [ 4:0] pcs_rx_bitslip,
    input  wtt_link_cfg_t        cross_rx_link_cfg,
    input  logic                 cross_rx_link_cfg_valid,
    output logic          [15:0] user_rx_data,
    output logic          [ 1:0] user_rx_k,
    output logic                 user_rx_link_up,
    output logic                 framer_merger_event_toggle,
    output wtt_rx_event_t        framer_merger_event,
    input  logic                 cross_rx_event_ack,
    output logic                 rx_cross_msg_valid,
    input  logic                 cross_rx_msg_ready,
    output wtt_rx_msg_t          rx_cross_msg,
    output logic                 rx_count_code_error,
    output logic                 rx_count_msg_bad,
    output logic                 rx_count_event_drop,
    output logic                 rx_count_marker_refused
);

  typedef struct packed {
    logic       err;
    logic       k;
    logic [7:0] data;
  } rx_char_t;

  typedef enum logic [1:0] {
    MSG_IDLE    = 2'd0,
    MSG_BUSY    = 2'd1,
    MSG_DISCARD = 2'd2
  } msg_state_e;

  typedef struct packed {
    logic                 valid;
    wtt_kind_e            kind;
    wtt_marker_seq_t      seq;
    logic                 lane;
    logic [4:0]           bitslip;
    logic [CorrWidth-1:0] slip_lsb;  // bitslip x 6144
  } event_stage_t;

  localparam int unsigned MsgIndexWidth = 4;
  localparam logic [MsgIndexWidth-1:0] MsgIndexInfo = 4'd1;
  localparam logic [MsgIndexWidth-1:0] MsgIndexData0 = 4'd2;
  localparam logic [MsgIndexWidth-1:0] MsgIndexCheck = 4'd8;
  localparam logic [MsgIndexWidth-1:0] MsgIndexNone = 4'hF;
  localparam int unsigned WindowWidth = 8;

  localparam rx_char_t IdleChar0 = '{err: 1'b0, k: 1'b1, data: CharK28p5};
  localparam rx_char_t IdleChar1 = '{err: 1'b0, k: 1'b0, data: IdleByte1};
  localparam rx_char_t IdleChar2 = '{err: 1'b0, k: 1'b0, data: IdleByte2};
  localparam rx_char_t IdleChar3 = '{err: 1'b0, k: 1'b0, data: IdleByte3};

  function automatic logic is_comma(logic k, logic [7:0] data);
    return k && (data == CharK28p5);
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================

  rx_char_t [1:0] char_s0;
  rx_char_t       lane1_s1;
  logic           aligned_s0;
  logic     [4:0] bitslip_s0;
  logic     [4:0] bitslip_s1;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      char_s0    <= '0;
      lane1_s1   <= '0;
      aligned_s0 <= 1'b0;
      bitslip_s0 <= '0;
      bitslip_s1 <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        char_s0[lane].err  <= pcs_rx_code_err[lane];
        char_s0[lane].k    <= pcs_rx_k[lane];
        char_s0[lane].data <= pcs_rx_data[lane*8+:8];
      end
      lane1_s1   <= char_s0[1];
      aligned_s0 <= pcs_rx_aligned;
      bitslip_s0 <= pcs_rx_bitslip;
      bitslip_s1 <= bitslip_s0;
    end
  end

  // ===========================================================================
  // Comma lane and word alignment
  // ===========================================================================

  logic           link_up_q;
  logic           comma_lane_q;
  rx_char_t [1:0] align_char_s1;
  logic     [4:0] align_bitslip_s1;
  logic           align_lane_s1;
  rx_char_t [1:0] align_char_s2;
  logic     [4:0] align_bitslip_s2;
  logic           align_lane_s2;

  // The lane follows clean commas only while the link is down, so a stray
  // comma cannot shift the word grid of a running link.
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      comma_lane_q <= 1'b0;
    end else if (!link_up_q) begin
      if (is_comma(char_s0[0].k, char_s0[0].data) && !char_s0[0].err) begin
        comma_lane_q <= 1'b0;
      end else if (is_comma(char_s0[1].k, char_s0[1].data) && !char_s0[1].err) begin
        comma_lane_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      align_char_s1    <= '0;
      align_bitslip_s1 <= '0;
      align_lane_s1    <= 1'b0;
      align_char_s2    <= '0;
      align_bitslip_s2 <= '0;
      align_lane_s2    <= 1'b0;
    end else begin
      if (comma_lane_q) begin
        align_char_s1    <= {char_s0[0], lane1_s1};
        align_bitslip_s1 <= bitslip_s1;
      end else begin
        align_char_s1    <= char_s0;
        align_bitslip_s1 <= bitslip_s0;
      end
      align_lane_s1    <= comma_lane_q;
      align_char_s2    <= align_char_s1;
      align_bitslip_s2 <= align_bitslip_s1;
      align_lane_s2    <= align_lane_s1;
    end
  end

  // Word halves
  logic align_comma_s1;
  logic align_first_s1;
  logic align_core_s1;
  logic align_lost_s1;
  logic half_second_q;

  assign align_comma_s1 = is_comma(align_char_s1[0].k, align_char_s1[0].data);
  assign align_first_s1 = align_comma_s1 || !half_second_q;
  assign align_lost_s1 = align_comma_s1 && half_second_q;
  assign align_core_s1  = align_comma_s1 && !align_char_s1[1].k &&
      (align_char_s1[1].data[7:4] == CoreTypeHigh);

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      half_second_q <= 1'b0;
    end else begin
      half_second_q <= align_first_s1;
    end
  end

  // ===========================================================================
  // User stream
  // ===========================================================================

  rx_char_t [1:0] repl_char_s2;
  rx_char_t [1:0] repl_char_s3;
  logic           repl_second_q;
  rx_char_t [1:0] user_char;
  logic           user_link_up;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      repl_char_s2  <= '0;
      repl_char_s3  <= '0;
      repl_second_q <= 1'b0;
    end else begin
      repl_second_q <= align_core_s1;
      if (align_core_s1) begin
        repl_char_s2 <= {IdleChar1, IdleChar0};
      end else if (repl_second_q && !align_comma_s1) begin
        repl_char_s2 <= {IdleChar3, IdleChar2};
      end else begin
        repl_char_s2 <= align_char_s1;
      end
      repl_char_s3 <= repl_char_s2;
    end
  end

  // back to the received lane order
  assign user_char = comma_lane_q ? {repl_char_s2[0], repl_char_s3[1]} : repl_char_s3;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      user_rx_data <= '0;
      user_rx_k    <= '0;
      user_link_up <= 1'b0;
    end else begin
      user_link_up <= link_up_q;
      if (link_up_q) begin
        user_rx_data <= {user_char[1].data, user_char[0].data};
        user_rx_k    <= {user_char[1].k, user_char[0].k};
      end else begin
        user_rx_data <= '0;
        user_rx_k    <= '0;
      end
    end
  end

  assign user_rx_link_up = user_link_up;

  // ===========================================================================
  // Word register
  // ===========================================================================

  rx_char_t [3:0] word_char_s2;
  logic           word_valid_s2;
  logic     [4:0] word_bitslip_s2;
  logic           word_lane_s2;
  logic           word_lost_s2;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      word_valid_s2 <= 1'b0;
      word_lost_s2  <= 1'b0;
    end else begin
      word_valid_s2 <= !align_first_s1;
      word_lost_s2  <= align_lost_s1;
    end
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      word_char_s2    <= '0;
      word_bitslip_s2 <= '0;
      word_lane_s2    <= 1'b0;
    end else if (!align_first_s1) begin
      word_char_s2    <= {align_char_s1, align_char_s2};
      word_bitslip_s2 <= align_bitslip_s2;
      word_lane_s2    <= align_lane_s2;
    end
  end

  // Classification
  logic                     word_comma;
  logic                     word_err;
  logic                     word_core;
  logic                     word_bad;
  logic [              7:0] word_type;
  logic                     word_marker;
  logic                     word_header;
  logic                     word_idle;
  logic                     word_check_ok;
  logic                     word_next_clean;
  logic                     next_type_clean;
  logic                     next_core;
  logic                     next_core_other;
  logic [MsgIndexWidth-1:0] word_msg_index;

  assign word_comma = is_comma(word_char_s2[0].k, word_char_s2[0].data);
  assign word_err = word_char_s2[0].err || word_char_s2[1].err ||
      word_char_s2[2].err || word_char_s2[3].err;
  assign word_type = word_char_s2[1].data;
  assign word_core = word_comma && !word_char_s2[1].k && (word_type[7:4] == CoreTypeHigh);

  // a comma off the word grid or a K character inside a core word
  assign word_bad = word_err || is_comma(
      word_char_s2[1].k, word_char_s2[1].data
  ) || is_comma(
      word_char_s2[3].k, word_char_s2[3].data
  ) || (word_core && (word_char_s2[2].k || word_char_s2[3].k));

  assign word_marker = word_core && ((word_type == TypeSync) || (word_type == TypeDelayReq));
  assign word_header = word_core && ((word_type == TypeFollowUp) || (word_type == TypeDelayResp));
  assign word_idle = word_char_s2 == {IdleChar3, IdleChar2, IdleChar1, IdleChar0};
  assign word_check_ok = word_char_s2[3].data == wtt_marker_check(word_type, word_char_s2[2].data);

  // Next word, now the first aligned half
  assign word_next_clean = align_comma_s1 && !align_char_s1[0].err;
  assign next_type_clean = !align_char_s1[1].err;
  assign next_core = align_comma_s1 && !align_char_s1[1].k &&
      (align_char_s1[1].data[7:4] == CoreTypeHigh);

  // E0, E3 and E6 to EF never follow a marker
  always_comb begin
    case (align_char_s1[1].data)
      TypeSync, TypeDelayReq, TypeFollowUp, TypeDelayResp: next_core_other = 1'b0;
      default: next_core_other = next_core;
    endcase
  end

  always_comb begin
    if (word_type == TypeMsgInfo) begin
      word_msg_index = MsgIndexInfo;
    end else if (word_type == TypeMsgCrc) begin
      word_msg_index = MsgIndexCheck;
    end else if ((word_type >= TypeMsgData) && (word_type < TypeMsgData + 8'(MsgDataWords))) begin
      word_msg_index = MsgIndexData0 + MsgIndexWidth'(word_type[2:0]);
    end else begin
      word_msg_index = MsgIndexNone;
    end
  end

  // ===========================================================================
  // Markers
  // ===========================================================================

  logic                         marker_seen;
  logic                         marker_clean;
  logic                         marker_context_ok;
  logic                         marker_accept;
  logic                         marker_refused;
  logic                         word_code_error;
  logic                         msg_idle;
  event_stage_t                 event_s3;
  event_stage_t                 event_s4;
  event_stage_t                 event_sel;
  logic                         event_collide;
  logic                         event_busy;
  logic         [CorrWidth-1:0] event_corr;
  logic         [CorrWidth-1:0] slip_lsb;

  // A marker with an error in its own characters counts code_error, one
  // refused by its check, the next word or the message state marker_refused.
  assign marker_seen = word_valid_s2 && link_up_q && word_marker;
  assign marker_clean = !word_bad;
  assign marker_context_ok = word_next_clean && next_type_clean && !next_core_other &&
      word_check_ok && msg_idle;
  assign marker_accept = marker_seen && marker_clean && marker_context_ok;
  assign marker_refused = marker_seen && marker_clean && !marker_context_ok;
  assign word_code_error = word_valid_s2 && link_up_q && word_core && word_bad;

  // bitslip x 6144 = bitslip x 4096 + bitslip x 2048
  assign slip_lsb = (CorrWidth'(word_bitslip_s2) << 12) + (CorrWidth'(word_bitslip_s2) << 11);

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      event_s3 <= '0;
      event_s4 <= '0;
    end else begin
      event_s3.valid <= marker_accept;
      if (marker_accept) begin
        event_s3.kind     <= (word_type == TypeSync) ? KIND_SYNC : KIND_DELAY_REQ;
        event_s3.seq      <= word_char_s2[2].data;
        event_s3.lane     <= word_lane_s2;
        event_s3.bitslip  <= word_bitslip_s2;
        event_s3.slip_lsb <= slip_lsb;
      end
      if (event_s3.valid && !event_s3.lane) begin
        event_s4 <= event_s3;
      end else begin
        event_s4.valid <= 1'b0;
      end
    end
  end

  // A lane-1 marker completes one cycle after a lane-0 one, so lane-0
  // markers take one extra stage and both leave RxEventLatency after E.
  always_comb begin
    event_collide = 1'b0;
    if (event_s3.valid && event_s3.lane) begin
      event_sel     = event_s3;
      event_collide = event_s4.valid;
    end else begin
      event_sel = event_s4;
    end
  end

  assign event_busy = framer_merger_event_toggle != cross_rx_event_ack;
  assign event_corr = (event_sel.lane ? CorrWidth'(CharLsb) : '0) - event_sel.slip_lsb;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      framer_merger_event_toggle <= 1'b0;
      framer_merger_event        <= '0;
    end else if (event_sel.valid && !event_busy) begin
      framer_merger_event_toggle  <= !framer_merger_event_toggle;
      framer_merger_event.kind    <= event_sel.kind;
      framer_merger_event.seq     <= event_sel.seq;
      framer_merger_event.lane    <= event_sel.lane;
      framer_merger_event.bitslip <= event_sel.bitslip;
      framer_merger_event.corr    <= event_corr;
    end
  end

  // ===========================================================================
  // Message assembly
  // ===========================================================================

  msg_state_e                     msg_state_q;
  logic       [MsgIndexWidth-1:0] msg_index_q;
  wtt_kind_e                      msg_kind_q;
  logic       [             15:0] msg_seq_q;
  logic       [   EpochWidth-1:0] msg_epoch_q;
  logic       [              7:0] msg_flags_q;
  logic       [    TimeWidth-1:0] msg_value_q;
  logic       [             15:0] msg_crc_q;
  logic       [             15:0] msg_crc_next;
  logic       [             15:0] msg_crc_prev;
  logic                           msg_word;
  logic                           msg_take;
  logic                           msg_done;
  logic                           msg_bad;
  logic                           msg_pend_q;

  assign msg_word = word_valid_s2 && link_up_q && word_core && !word_marker;
  assign msg_idle = msg_state_q == MSG_IDLE;
  assign msg_crc_prev = word_header ? CrcInit : msg_crc_q;

  wtt_crc16 #(
      .Bytes(3)
  ) u_crc16 (
      .crc_prev(msg_crc_prev),
      .crc_data({word_char_s2[1].data, word_char_s2[2].data, word_char_s2[3].data}),
      .crc_next(msg_crc_next)
  );

  // next state and counts of one core word
  always_comb begin
    msg_take = 1'b0;
    msg_done = 1'b0;
    msg_bad  = 1'b0;
    if (word_valid_s2 && link_up_q && (word_marker || word_idle) && (msg_state_q == MSG_BUSY)) begin
      msg_bad = 1'b1;
    end else if (msg_word) begin
      if (word_header) begin
        msg_bad  = msg_state_q == MSG_BUSY;
        msg_take = !word_bad;
      end else if (!word_bad) begin
        // a word with a code error counts as code_error and drops the message
        if (msg_state_q == MSG_BUSY) begin
          if (word_msg_index != msg_index_q) begin
            msg_bad = 1'b1;
          end else if (msg_index_q == MsgIndexCheck) begin
            msg_done = msg_crc_q == {word_char_s2[2].data, word_char_s2[3].data};
            msg_bad  = !msg_done;
          end else begin
            msg_take = 1'b1;
          end
        end else if (msg_state_q == MSG_IDLE) begin
          msg_bad = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      msg_state_q <= MSG_IDLE;
      msg_index_q <= '0;
    end else if (!link_up_q) begin
      msg_state_q <= MSG_IDLE;
    end else if (word_valid_s2 && word_idle) begin
      // message words take consecutive fill slots, so an IDLE ends any message
      msg_state_q <= MSG_IDLE;
    end else if (word_valid_s2 && word_core) begin
      if (msg_take) begin
        msg_state_q <= MSG_BUSY;
        msg_index_q <= word_header ? MsgIndexInfo : msg_index_q + 1'b1;
      end else if (msg_done) begin
        msg_state_q <= MSG_IDLE;
      end else if (word_marker) begin
        if (msg_state_q == MSG_BUSY) begin
          msg_state_q <= MSG_DISCARD;
        end
      end else begin
        msg_state_q <= MSG_DISCARD;
      end
    end
  end

  // Fields
  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      msg_kind_q  <= KIND_FOLLOW_UP;
      msg_seq_q   <= '0;
      msg_epoch_q <= '0;
      msg_flags_q <= '0;
      msg_value_q <= '0;
      msg_crc_q   <= CrcInit;
    end else if (msg_take) begin
      msg_crc_q <= msg_crc_next;
      if (word_header) begin
        msg_kind_q <= (word_type == TypeFollowUp) ? KIND_FOLLOW_UP : KIND_DELAY_RESP;
        msg_seq_q  <= {word_char_s2[2].data, word_char_s2[3].data};
      end else if (msg_index_q == MsgIndexInfo) begin
        msg_epoch_q <= word_char_s2[2].data;
        msg_flags_q <= word_char_s2[3].data;
      end else begin
        msg_value_q <= {msg_value_q[TimeWidth-17:0], word_char_s2[2].data, word_char_s2[3].data};
      end
    end
  end

  // Checked message, held for the crossing
  logic msg_overflow;

  assign msg_overflow = msg_done && msg_pend_q && !cross_rx_msg_ready;

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      msg_pend_q   <= 1'b0;
      rx_cross_msg <= '0;
    end else begin
      if (msg_done && !msg_overflow) begin
        msg_pend_q         <= 1'b1;
        rx_cross_msg.kind  <= msg_kind_q;
        rx_cross_msg.seq   <= msg_seq_q;
        rx_cross_msg.epoch <= msg_epoch_q;
        rx_cross_msg.flags <= msg_flags_q;
        rx_cross_msg.value <= msg_value_q;
      end else if (cross_rx_msg_ready) begin
        msg_pend_q <= 1'b0;
      end
    end
  end

  assign rx_cross_msg_valid = msg_pend_q;

  // ===========================================================================
  // Link monitor
  // ===========================================================================

  logic [            7:0] run_q;
  logic [            7:0] run_inc;
  logic [            7:0] up_run_min;
  logic [            7:0] err_count_q;
  logic [            7:0] err_count_inc;
  logic [WindowWidth-1:0] window_words_q;
  logic [            7:0] window_count_q;
  logic [            7:0] window_count_inc;
  logic [            7:0] window_len;
  logic                   window_end;
  logic                   monitor_error;
  logic                   monitor_clean;

  assign monitor_error = (word_valid_s2 && word_bad) || word_lost_s2;
  assign monitor_clean = word_valid_s2 && !word_bad && !word_lost_s2;
  assign run_inc = run_q + 8'd1;
  assign err_count_inc = err_count_q + 8'd1;
  assign window_count_inc = window_count_q + 8'd1;
  assign up_run_min = (cross_rx_link_cfg.up_run == '0) ? 8'd1 : cross_rx_link_cfg.up_run;
  assign window_len = (cross_rx_link_cfg.err_window == '0) ? 8'd1 : cross_rx_link_cfg.err_window;
  assign window_end = word_valid_s2 && (window_words_q == '1) && (window_count_inc >= window_len);

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      link_up_q      <= 1'b0;
      run_q          <= '0;
      err_count_q    <= '0;
      window_words_q <= '0;
      window_count_q <= '0;
    end else if (!aligned_s0 || !cross_rx_link_cfg_valid) begin
      link_up_q      <= 1'b0;
      run_q          <= '0;
      err_count_q    <= '0;
      window_words_q <= '0;
      window_count_q <= '0;
    end else if (!link_up_q) begin
      // up_run clean words in a row, starting at an ordered set
      if (monitor_error) begin
        run_q <= '0;
      end else if (monitor_clean && ((run_q != '0) || word_comma)) begin
        if (run_inc >= up_run_min) begin
          link_up_q <= 1'b1;
          run_q     <= '0;
        end else begin
          run_q <= run_inc;
        end
      end
    end else begin
      // err_limit word errors within one window of err_window x 256 words
      if (monitor_error && (cross_rx_link_cfg.err_limit != '0) &&
          (err_count_inc >= cross_rx_link_cfg.err_limit)) begin
        link_up_q      <= 1'b0;
        err_count_q    <= '0;
        window_words_q <= '0;
        window_count_q <= '0;
      end else if (window_end) begin
        err_count_q    <= '0;
        window_words_q <= '0;
        window_count_q <= '0;
      end else begin
        if (monitor_error) begin
          err_count_q <= err_count_inc;
        end
        if (word_valid_s2) begin
          window_words_q <= window_words_q + 1'b1;
          if (window_words_q == '1) begin
            window_count_q <= window_count_inc;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  always_ff @(posedge rx_clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rx_count_code_error     <= 1'b0;
      rx_count_msg_bad        <= 1'b0;
      rx_count_event_drop     <= 1'b0;
      rx_count_marker_refused <= 1'b0;
    end else begin
      rx_count_code_error     <= word_code_error;
      rx_count_msg_bad        <= msg_bad || msg_overflow;
      rx_count_event_drop     <= (event_sel.valid && event_busy) || event_collide;
      rx_count_marker_refused <= marker_refused;
    end
  end

endmodule
