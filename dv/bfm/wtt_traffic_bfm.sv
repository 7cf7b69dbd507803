// =============================================================================
// wtt_traffic_bfm.sv : user frame generator and receive checker
// =============================================================================

module wtt_traffic_bfm
  import wtt_pkg::*;
(
    input  logic        tx_clk,
    output logic [15:0] tx_data,
    output logic [ 1:0] tx_k,
    input  logic        rx_clk,
    input  logic [15:0] rx_data,
    input  logic [ 1:0] rx_k,
    input  logic        rx_link_up
);

  localparam logic [7:0] SofType = 8'h36;
  localparam logic [7:0] EofType = 8'h75;
  localparam int unsigned MaxFrameWords = 530;  // SOF, 528 data words, EOF
  localparam int unsigned QueueLimit = 200_000;

  typedef struct packed {
    logic [3:0]  k;
    logic [31:0] chars;  // char 0 in [7:0]
  } word_t;

  localparam word_t IdleWord = '{k: 4'b0001, chars: {IdleByte3, IdleByte2, IdleByte1, CharK28p5}};
  localparam word_t SofWord = '{k: 4'b0001, chars: {8'h56, 8'h56, SofType, CharK28p5}};
  localparam word_t EofWord = '{k: 4'b0001, chars: {8'h95, 8'h95, EofType, CharK28p5}};

  // ===========================================================================
  // Settings and results
  // ===========================================================================

  int unsigned frame_permille;  // chance of a frame start per fill word
  int unsigned frame_words_max;  // data words, 1 to MaxFrameWords - 2
  bit          frame_fixed_max;  // every frame of maximum length
  int unsigned gap_words;  // fill words between frames, at least
  int unsigned frames_sent;
  int unsigned frames_checked;
  int unsigned words_checked;
  int unsigned mismatches;
  int unsigned resyncs;
  bit          enabled;

  initial begin
    frame_permille  = 0;
    enabled         = 1'b1;
    frame_words_max = MaxFrameWords - 2;
    frame_fixed_max = 1'b0;
    gap_words       = 1;
    frames_sent     = 0;
    frames_checked  = 0;
    words_checked   = 0;
    mismatches      = 0;
    resyncs         = 0;
  end

  word_t              sent_words   [$];

  // ===========================================================================
  // Generator
  // ===========================================================================

  word_t              tx_word;
  bit                 tx_half;
  int                 frame_left;
  int unsigned        gap_left;
  bit                 first_data;
  logic        [31:0] frame_number;

  initial begin
    tx_word      = IdleWord;
    tx_half      = 1'b0;
    frame_left   = -1;
    gap_left     = 0;
    first_data   = 1'b0;
    frame_number = 32'h1000;
    tx_data      = {IdleByte1, CharK28p5};
    tx_k         = 2'b01;
  end

  function automatic word_t next_word();
    word_t w;
    if (frame_left == -1) begin
      if (gap_left != 0) begin
        gap_left--;
        return IdleWord;
      end
      if (frame_permille != 0 && ($urandom % 1000) < frame_permille) begin
        frame_left = frame_fixed_max ? int'(frame_words_max) : 1 + int'($urandom % frame_words_max);
        frames_sent++;
        first_data = 1'b1;
        return SofWord;
      end
      return IdleWord;
    end
    if (frame_left == 0) begin
      frame_left = -1;
      gap_left   = gap_words;
      return EofWord;
    end
    w.k = 4'b0000;
    if (first_data) begin
      first_data = 1'b0;
      w.chars = frame_number;
      frame_number++;
    end else begin
      w.chars = $urandom;
    end
    frame_left--;
    return w;
  endfunction

  always @(posedge tx_clk) begin
    if (!tx_half) begin
      if (enabled) begin
        tx_word = next_word();
        sent_words.push_back(tx_word);
        if (sent_words.size() > QueueLimit) void'(sent_words.pop_front());
      end else begin
        tx_word = IdleWord;
      end
      tx_data <= tx_word.chars[15:0];
      tx_k    <= tx_word.k[1:0];
    end else begin
      tx_data <= tx_word.chars[31:16];
      tx_k    <= tx_word.k[3:2];
    end
    tx_half = !tx_half;
  end

  // ===========================================================================
  // Checker: received words equal sent words, core words read as IDLE
  // ===========================================================================

  word_t rx_word;
  int    rx_fill;
  bit    synced;
  bit    after_sof;

  initial begin
    rx_fill   = -1;
    synced    = 1'b0;
    after_sof = 1'b0;
    rx_word   = '0;
  end

  function automatic void check_word(word_t w);
    word_t expected;
    if (!synced) begin
      // Align on a SOF followed by its frame number
      if (after_sof && w.k == 4'b0000) begin
        while (sent_words.size() > 1 && !(sent_words[0] == SofWord && sent_words[1] == w)) begin
          void'(sent_words.pop_front());
        end
        if (sent_words.size() > 1) begin
          void'(sent_words.pop_front());
          void'(sent_words.pop_front());
          synced = 1'b1;
          resyncs++;
        end
      end
      after_sof = (w == SofWord);
      return;
    end
    if (sent_words.size() == 0) begin
      mismatches++;
      $display("%0t %m: received word %h with nothing sent", $time, w);
      return;
    end
    expected = sent_words.pop_front();
    words_checked++;
    if (w == EofWord) frames_checked++;
    if (w != expected) begin
      mismatches++;
      if (mismatches <= 10) $display("%0t %m: received %h, expected %h", $time, w, expected);
    end
  endfunction

  function automatic void rx_char(logic [7:0] c, logic k);
    if (k && c == CharK28p5) begin
      if (rx_fill > 0 && rx_fill != 4 && synced) begin
        mismatches++;
        $display("%0t %m: K28.5 inside a word", $time);
      end
      rx_fill = 0;
    end
    if (rx_fill < 0) return;
    if (rx_fill == 4) rx_fill = 0;
    rx_word.chars[8*rx_fill+:8] = c;
    rx_word.k[rx_fill] = k;
    rx_fill++;
    if (rx_fill == 4) check_word(rx_word);
  endfunction

  always @(posedge rx_clk) begin
    if (!enabled || !rx_link_up) begin
      synced    = 1'b0;
      after_sof = 1'b0;
      rx_fill   = -1;
    end else begin
      rx_char(rx_data[7:0], rx_k[0]);
      rx_char(rx_data[15:8], rx_k[1]);
    end
  end

endmodule
