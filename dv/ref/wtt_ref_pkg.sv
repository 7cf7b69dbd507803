// =============================================================================
// wtt_ref_pkg.sv : reference model of the exchange
// =============================================================================

package wtt_ref_pkg;
  import wtt_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam wide_t LsbPerSecWide = wide_t'(LsbPerSec);
  localparam wide_t Int64Max = (wide_t'(1) <<< 63) - 1;
  localparam wide_t Int64Min = -(wide_t'(1) <<< 63);

  typedef struct {
    logic                     rtt_bad;
    longint                   rtt;
    longint                   delay;
    longint                   offset;
    logic                     offset_wide;
    logic signed [SecWidth:0] offset_sec;
    logic [SubsecWidth-1:0]   offset_subsec;
    logic [63:0]              ratio;
  } ref_result_t;

  // ===========================================================================
  // Time conversions
  // ===========================================================================

  function automatic wide_t subsec_of(wtt_time_t t);
    return wide_t'(t.ns) * 65536 + wide_t'(t.frac);
  endfunction

  function automatic wide_t to_lsb(wtt_time_t t);
    return wide_t'(t.sec) * LsbPerSecWide + subsec_of(t);
  endfunction

  // Non-negative count of LSBs to a timestamp
  function automatic wtt_time_t from_lsb(wide_t v);
    wtt_time_t t;
    wide_t     sec;
    wide_t     sub;
    sec = v / LsbPerSecWide;
    sub = v - sec * LsbPerSecWide;
    if (sub < 0) begin
      sub = sub + LsbPerSecWide;
      sec = sec - 1;
    end
    t.sec  = sec[SecWidth-1:0];
    t.ns   = NsWidth'(sub / 65536);
    t.frac = sub[FracWidth-1:0];
    return t;
  endfunction

  function automatic wtt_time_t add_lsb(wtt_time_t t, wide_t delta);
    return from_lsb(to_lsb(t) + delta);
  endfunction

  // a - b, whole LSB count
  function automatic wide_t diff(wtt_time_t a, wtt_time_t b);
    return (wide_t'(a.sec) - wide_t'(b.sec)) * LsbPerSecWide + (subsec_of(a) - subsec_of(b));
  endfunction

  function automatic logic fits64(wide_t v);
    return (v <= Int64Max) && (v >= Int64Min);
  endfunction

  // ===========================================================================
  // Exchange arithmetic
  // ===========================================================================

  // Q0.64 ratio (1 + alpha) / (2 + alpha), rounded half up
  function automatic logic [63:0] ratio(logic signed [31:0] alpha);
    logic [129:0] num;
    logic [129:0] den;
    logic [129:0] q;
    num = ((130'(1) << 32) + 130'(signed'(alpha))) << 65;
    den = (130'(1) << 33) + 130'(signed'(alpha));
    q   = (num + den) / (den << 1);
    return q[63:0];
  endfunction

  function automatic ref_result_t compute(wtt_time_t t1, wtt_time_t t2, wtt_time_t t3,
                                          wtt_time_t t4, wtt_calib_t calib,
                                          logic [31:0] rtt_max_ns);
    ref_result_t         res;
    wide_t               d41;
    wide_t               d32;
    wide_t               d21;
    wide_t               rtt;
    wide_t               off;
    wide_t               sec;
    logic        [129:0] prod;

    res = '{default: '0};
    d41 = diff(t4, t1);
    d32 = diff(t3, t2);
    d21 = diff(t2, t1);
    rtt = d41 - d32 - wide_t'(calib.tx_fixed) - wide_t'(calib.rx_fixed);
    res.ratio = ratio(calib.alpha);
    res.rtt_bad = !fits64(d41) || !fits64(d32) || (rtt < 0) || (rtt > (wide_t'(rtt_max_ns) <<< 16));
    res.rtt = longint'(rtt);
    if (res.rtt_bad) return res;

    prod = 130'(rtt) * 130'(res.ratio) + (130'(1) << 63);
    res.delay = longint'(prod[127:64]);

    off = d21 - wide_t'(calib.rx_fixed) - wide_t'(res.delay);
    res.offset_wide = !fits64(off);
    if (off > Int64Max) res.offset = longint'(Int64Max);
    else if (off < Int64Min) res.offset = longint'(Int64Min);
    else res.offset = longint'(off);

    sec = off / LsbPerSecWide;
    if (sec * LsbPerSecWide > off) sec = sec - 1;
    res.offset_sec    = sec[SecWidth:0];
    res.offset_subsec = SubsecWidth'(off - sec * LsbPerSecWide);
    return res;
  endfunction

  // ===========================================================================
  // Link words
  // ===========================================================================

  // Marker check character over type and the low eight bits of the number
  localparam logic [7:0] RefMarkerKey = 8'h5A;

  function automatic logic [7:0] ref_marker_check(logic [7:0] type_code, logic [7:0] seq);
    return type_code ^ seq ^ RefMarkerKey;
  endfunction

  // Verdict on one received word by its own four characters: 0 when it is
  // not a marker, 1 when it is a marker that passes its check, 2 when it is a
  // marker that fails it
  function automatic int ref_marker_verdict(logic [31:0] word);
    logic [7:0] type_code;
    type_code = word[15:8];
    if (word[7:0] != CharK28p5) return 0;
    if (type_code != TypeSync && type_code != TypeDelayReq) return 0;
    return (word[31:24] == ref_marker_check(type_code, word[23:16])) ? 1 : 2;
  endfunction

  // DELAY_RESP number: the latest SYNC number sent on the port whose low
  // eight bits equal the DELAY_REQ's number
  function automatic logic [15:0] ref_resp_seq(logic [15:0] last_sent, logic [7:0] seq);
    logic [7:0] back;
    back = last_sent[7:0] - seq;
    return last_sent - 16'(back);
  endfunction

  // Cycles from an entry's open to its timeout for an XCHG_TIMEOUT value
  localparam logic [31:0] RefTimeoutLimit = 32'd983_040;

  function automatic logic [31:0] ref_entry_timeout(logic [31:0] xchg_timeout);
    if (xchg_timeout == 0) return 32'd1;
    if (xchg_timeout > RefTimeoutLimit) return RefTimeoutLimit;
    return xchg_timeout;
  endfunction

  // Core word classes seen by the message receiver
  function automatic bit ref_is_core(logic [7:0] type_code);
    return type_code[7:4] == 4'hE;
  endfunction

  function automatic bit ref_is_header(logic [7:0] type_code);
    return type_code == TypeFollowUp || type_code == TypeDelayResp;
  endfunction

  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] data);
    logic [15:0] c;
    c = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      c = c[15] ? ((c << 1) ^ CrcPoly) : (c << 1);
    end
    return c;
  endfunction

endpackage
