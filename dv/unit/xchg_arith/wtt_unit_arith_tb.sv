// =============================================================================
// wtt_unit_arith_tb.sv : exchange arithmetic unit test
// =============================================================================

module wtt_unit_arith_tb
  import wtt_pkg::*;
;

  typedef logic signed [191:0] wide_t;

  localparam wide_t LsbSec = wide_t'(LsbPerSec);
  localparam wide_t I64Max = (wide_t'(1) <<< 63) - 1;
  localparam wide_t I64Min = -(wide_t'(1) <<< 63);
  localparam wide_t Sec49Max = (wide_t'(1) <<< 48) - 1;
  localparam wide_t Sec49Min = -(wide_t'(1) <<< 48);
  localparam int unsigned DoneTimeout = 5000;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic                            clk;
  logic                            rst_n;
  logic                            start;
  wtt_time_t                       t1;
  wtt_time_t                       t2;
  wtt_time_t                       t3;
  wtt_time_t                       t4;
  wtt_calib_t                      calib;
  logic                            busy;
  logic                            done;
  logic                            rtt_bad_range;
  wtt_interval_t                   rtt;
  wtt_interval_t                   delay;
  wtt_interval_t                   offset;
  logic                            offset_wide;
  logic signed   [     SecWidth:0] offset_sec;
  logic          [SubsecWidth-1:0] offset_subsec;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  wtt_xchg_arith u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .engine_arith_start        (start),
      .engine_arith_t1           (t1),
      .engine_arith_t2           (t2),
      .engine_arith_t3           (t3),
      .engine_arith_t4           (t4),
      .engine_arith_calib        (calib),
      .arith_engine_busy         (busy),
      .arith_engine_done         (done),
      .arith_engine_rtt_bad_range(rtt_bad_range),
      .arith_engine_rtt          (rtt),
      .arith_engine_delay        (delay),
      .arith_engine_offset       (offset),
      .arith_engine_offset_wide  (offset_wide),
      .arith_engine_offset_sec   (offset_sec),
      .arith_engine_offset_subsec(offset_subsec)
  );

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  typedef struct {
    logic  range_bad;
    wide_t rtt;
    wide_t ratio;
    wide_t delay;
    wide_t offset_full;
    wide_t offset_sat;
    logic  offset_wide;
    wide_t offset_sec;
    wide_t offset_subsec;
  } expect_t;

  function automatic wide_t lsb_count(wtt_time_t t);
    return wide_t'(t.sec) * LsbSec + wide_t'(t.ns) * 65536 + wide_t'(t.frac);
  endfunction

  function automatic wtt_time_t time_of(wide_t v);
    wtt_time_t t;
    wide_t     sec;
    wide_t     sub;
    sec = v / LsbSec;
    sub = v % LsbSec;
    if (sub < 0) begin
      sub = sub + LsbSec;
      sec = sec - 1;
    end
    t.sec  = SecWidth'(sec);
    t.ns   = NsWidth'(sub / 65536);
    t.frac = FracWidth'(sub % 65536);
    return t;
  endfunction

  function automatic logic in_i64(wide_t v);
    return (v >= I64Min) && (v <= I64Max);
  endfunction

  // floor(a / b) for b > 0
  function automatic wide_t floor_div(wide_t a, wide_t b);
    wide_t q;
    q = a / b;
    if (q * b > a) q = q - 1;
    return q;
  endfunction

  function automatic expect_t reference(wtt_time_t a1, wtt_time_t a2, wtt_time_t a3, wtt_time_t a4,
                                        wtt_calib_t c);
    expect_t e;
    wide_t   d41;
    wide_t   d32;
    wide_t   d21;
    wide_t   alpha;
    wide_t   den;
    d41 = lsb_count(a4) - lsb_count(a1);
    d32 = lsb_count(a3) - lsb_count(a2);
    d21 = lsb_count(a2) - lsb_count(a1);
    e.rtt = d41 - d32 - wide_t'(c.tx_fixed) - wide_t'(c.rx_fixed);
    e.range_bad = !in_i64(d41) || !in_i64(d32) || !in_i64(e.rtt);

    alpha = wide_t'(c.alpha);
    den = (wide_t'(1) <<< 33) + alpha;
    e.ratio = floor_div(((wide_t'(1) <<< 32) + alpha) * (wide_t'(1) <<< 65) + den, den * 2);
    e.delay = (e.rtt * e.ratio + (wide_t'(1) <<< 63)) >>> 64;

    e.offset_full = d21 - wide_t'(c.rx_fixed) - e.delay;
    e.offset_wide = !in_i64(e.offset_full);
    e.offset_sat = e.offset_full > I64Max ? I64Max : e.offset_full < I64Min ? I64Min :
        e.offset_full;
    e.offset_sec = floor_div(e.offset_full, LsbSec);
    e.offset_subsec = e.offset_full - e.offset_sec * LsbSec;
    return e;
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  // Uniform below n (n > 0)
  function automatic wide_t rand_below(wide_t n);
    wide_t r;
    r = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    if (r < 0) r = -r;
    return r % n;
  endfunction

  function automatic wide_t rand_range(wide_t lo, wide_t hi);
    return lo + rand_below(hi - lo + 1);
  endfunction

  // Value with a random magnitude scale up to 2^max_bits, random sign if signed
  function automatic wide_t rand_scaled(int max_bits, bit with_sign);
    wide_t v;
    int    bits;
    bits = $urandom_range(max_bits, 0);
    v = rand_below(wide_t'(1) <<< bits);
    if (with_sign && $urandom_range(1, 0) == 1) v = -v;
    return v;
  endfunction

  function automatic wtt_time_t rand_time(bit near_rollover, bit small_sec);
    wtt_time_t t;
    wide_t     sub;
    t.sec = small_sec ? SecWidth'($urandom_range(3, 0)) : SecWidth'(rand64());
    case ($urandom_range(
        3, 0
    ))
      0: t.sec = '1 - SecWidth'($urandom_range(2, 0));
      default: ;
    endcase
    if (near_rollover) begin
      sub = $urandom_range(1, 0) == 1 ? LsbSec - 1 - rand_below(200000) : rand_below(200000);
    end else begin
      sub = rand_below(LsbSec);
    end
    t.ns   = NsWidth'(sub / 65536);
    t.frac = FracWidth'(sub % 65536);
    return t;
  endfunction

  // Time shifted by d LSBs, kept inside 0 .. 2^48 s
  function automatic wtt_time_t shift(wtt_time_t t, wide_t d);
    wide_t v;
    wide_t top;
    top = (wide_t'(1) <<< SecWidth) * LsbSec;
    v   = (lsb_count(t) + d) % top;
    if (v < 0) v = v + top;
    return time_of(v);
  endfunction

  function automatic logic signed [31:0] rand_alpha();
    case ($urandom_range(
        9, 0
    ))
      0: return 32'sh8000_0000;
      1: return 32'sh7FFF_FFFF;
      2: return 32'sd0;
      3: return -32'sd1;
      4: return 32'(rand_scaled(20, 1'b1));
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [31:0] rand_fixed();
    case ($urandom_range(
        7, 0
    ))
      0: return 32'd0;
      1: return 32'hFFFF_FFFF;
      2: return 32'(rand_scaled(32, 1'b0));
      default: return $urandom_range(200_000_000, 0);
    endcase
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  int    n_total;
  int    n_range_bad;
  int    n_wide;
  int    n_neg_rtt;
  int    n_big_rtt;
  int    n_errors;
  int    n_sec_unrepresentable;
  int    n_delay_exact;
  int    n_offset_exact;
  int    n_delay_1lsb;
  int    n_offset_1lsb;
  int    n_ref_pkg_checked;
  longint cycles_max;
  longint cycles_min;
  string kind_name;

  task automatic error(string what);
    n_errors++;
    if (n_errors <= 20) begin
      $display("ERROR [%s #%0d] %s", kind_name, n_total, what);
      $display("  t1 %0d.%0d.%0d t2 %0d.%0d.%0d t3 %0d.%0d.%0d t4 %0d.%0d.%0d", t1.sec, t1.ns,
               t1.frac, t2.sec, t2.ns, t2.frac, t3.sec, t3.ns, t3.frac, t4.sec, t4.ns, t4.frac);
      $display("  tx %0d rx %0d alpha %0d", calib.tx_fixed, calib.rx_fixed, calib.alpha);
    end
  endtask

  function automatic wide_t absolute(wide_t v);
    return v < 0 ? -v : v;
  endfunction

  // The shared exchange model covers round trips from 0 to the largest rtt_max
  task automatic cross_check(wtt_time_t a1, wtt_time_t a2, wtt_time_t a3, wtt_time_t a4,
                             wtt_calib_t c, expect_t e);
    wtt_ref_pkg::ref_result_t r;
    if (e.range_bad || e.rtt < 0 || e.rtt > (wide_t'(32'hFFFF_FFFF) <<< 16)) return;
    r = wtt_ref_pkg::compute(a1, a2, a3, a4, c, 32'hFFFF_FFFF);
    n_ref_pkg_checked++;
    if (r.rtt_bad || wide_t'(r.delay) != e.delay || wide_t'(r.offset) != e.offset_sat ||
        r.offset_wide !== e.offset_wide || r.offset_sec !== e.offset_sec[SecWidth:0] ||
        wide_t'(r.offset_subsec) != e.offset_subsec) begin
      error($sformatf(
            "shared model gives delay %0d offset %0d, unit model %0d %0d",
            r.delay,
            r.offset,
            e.delay,
            e.offset_sat
            ));
    end
  endtask

  // One exchange: start, scramble inputs while busy, check every output
  task automatic run_one(wtt_time_t a1, wtt_time_t a2, wtt_time_t a3, wtt_time_t a4, wtt_calib_t c);
    expect_t e;
    longint  waited;
    wide_t   dd;
    wide_t   od;
    e = reference(a1, a2, a3, a4, c);
    n_total++;
    cross_check(a1, a2, a3, a4, c, e);

    @(negedge clk);
    t1 = a1;
    t2 = a2;
    t3 = a3;
    t4 = a4;
    calib = c;
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    waited = 1;

    // Inputs are latched at start, so garbage here must not matter
    while (!done) begin
      t1 = rand_time(1'b0, 1'b0);
      t2 = rand_time(1'b0, 1'b0);
      t3 = rand_time(1'b0, 1'b0);
      t4 = rand_time(1'b0, 1'b0);
      calib = {$urandom, $urandom, $urandom};
      if (!busy) error("busy low before done");
      @(negedge clk);
      waited++;
      if (waited > longint'(DoneTimeout)) begin
        error("no done");
        return;
      end
    end
    if (waited > cycles_max) cycles_max = waited;
    if (waited < cycles_min) cycles_min = waited;
    if (busy) error("busy high with done");

    if (e.rtt < 0) n_neg_rtt++;
    if (e.rtt > wide_t'(64'sd2_162_688_000)) n_big_rtt++;
    if (rtt_bad_range !== e.range_bad) begin
      error($sformatf("rtt_bad_range %0b expected %0b", rtt_bad_range, e.range_bad));
    end
    if (e.range_bad) begin
      n_range_bad++;
    end else begin
      if (wide_t'(rtt) != e.rtt) error($sformatf("rtt %0d expected %0d", rtt, e.rtt));

      dd = absolute(wide_t'(delay) - e.delay);
      if (dd == 0) n_delay_exact++;
      else if (dd == 1) n_delay_1lsb++;
      else error($sformatf("delay %0d expected %0d", delay, e.delay));

      if (e.offset_wide) n_wide++;
      if (offset_wide !== e.offset_wide) begin
        error($sformatf(
              "offset_wide %0b expected %0b (offset %0d)", offset_wide, e.offset_wide, e.offset_full
              ));
      end
      od = absolute(wide_t'(offset) - e.offset_sat);
      if (od == 0) n_offset_exact++;
      else if (od == 1 && !e.offset_wide) n_offset_1lsb++;
      else error($sformatf("offset %0d expected %0d", offset, e.offset_sat));

      // The pair may differ from the exact one by the one LSB allowed on the offset
      if (e.offset_sec > Sec49Max || e.offset_sec < Sec49Min) begin
        n_sec_unrepresentable++;
      end else begin
        od = (wide_t'(offset_sec) * LsbSec + wide_t'(offset_subsec)) - e.offset_full;
        if (wide_t'(offset_subsec) >= LsbSec) begin
          error($sformatf("offset_subsec %0d out of range", offset_subsec));
        end else if (absolute(od) > 1) begin
          error($sformatf(
                "offset pair %0d/%0d expected %0d/%0d",
                offset_sec,
                offset_subsec,
                e.offset_sec,
                e.offset_subsec
                ));
        end
      end
    end

    // Outputs hold after done
    repeat ($urandom_range(3, 1)) @(negedge clk);
    if (done) error("done longer than one cycle");
    if (!e.range_bad && (wide_t'(rtt) != e.rtt || offset_wide !== e.offset_wide)) begin
      error("outputs changed after done");
    end
  endtask

  task automatic run_parts(wtt_time_t a1, wide_t path_ms, wide_t path_sm, wide_t offs, wide_t dwell,
                           wtt_calib_t c);
    wtt_time_t a2;
    wtt_time_t a3;
    wtt_time_t a4;
    a2 = shift(a1, path_ms + offs);
    a3 = shift(a2, dwell);
    a4 = shift(a3, path_sm - offs);
    run_one(a1, a2, a3, a4, c);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int         count;
    int         seed;
    wtt_calib_t c;
    wide_t      rtt_target;
    wide_t      ms;
    wtt_time_t  a1;
    wtt_time_t  a2;
    wtt_time_t  a3;
    wtt_time_t  a4;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("COUNT=%d", count)) count = 1500;
    void'($urandom(seed));
    n_total = 0;
    n_errors = 0;
    n_ref_pkg_checked = 0;
    cycles_max = 0;
    cycles_min = 1 << 30;
    start = 1'b0;
    t1 = '0;
    t2 = '0;
    t3 = '0;
    t4 = '0;
    calib = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (busy || done) error("busy or done after reset");

    // Directed corners
    kind_name = "directed";
    c = '{tx_fixed: 0, rx_fixed: 0, alpha: 0};
    a1 = '{sec: 0, ns: 0, frac: 0};
    run_one(a1, a1, a1, a1, c);
    run_parts(a1, 100, 100, 0, 0, c);
    run_parts(a1, 1, 0, 0, 0, c);
    run_parts(a1, 3, 0, 0, 0, c);
    c.alpha = 32'sh8000_0000;
    run_parts(a1, wide_t'(64'sd3_211_264_000), wide_t'(64'sd3_211_264_000), 0, 1_000_000, c);
    c.alpha = 32'sh7FFF_FFFF;
    run_parts(a1, wide_t'(64'sd3_211_264_000), wide_t'(64'sd3_211_264_000), 0, 1_000_000, c);
    c  = '{tx_fixed: 32'hFFFF_FFFF, rx_fixed: 32'hFFFF_FFFF, alpha: -32'sd1};
    a1 = '{sec: '1, ns: 999_999_999, frac: 16'hFFFF};
    run_parts(a1, 0, 0, 0, 0, c);
    run_parts(a1, 1, 1, 0, 0, c);
    c  = '{tx_fixed: 0, rx_fixed: 0, alpha: 32'sh4000_0000};
    a1 = '{sec: 5, ns: 999_999_999, frac: 16'hFFFF};
    run_parts(a1, 1, 1, 0, 1, c);
    run_parts(a1, 1, 1, LsbSec * 100000, 1, c);
    // Round trip at the int64 limit and just past it
    c  = '{tx_fixed: 0, rx_fixed: 0, alpha: 32'sh7FFF_FFFF};
    a1 = '{sec: 10, ns: 0, frac: 0};
    run_parts(a1, I64Max, 0, 0, 0, c);
    run_parts(a1, I64Max - 1000, 0, 0, 0, c);
    run_parts(a1, I64Max + 1, 0, 0, 0, c);
    run_parts(a1, I64Max - LsbSec + 1, 0, 0, LsbSec, c);
    c.alpha = 32'sh8000_0000;
    run_parts(a1, I64Max, 0, 0, 0, c);
    run_parts(a1, -I64Max, 0, 0, 0, c);
    // rtt in range only after the fixed delays (d41 one past int64 with tx_fixed 1)
    c  = '{tx_fixed: 1, rx_fixed: 0, alpha: 0};
    a1 = '{sec: 0, ns: 0, frac: 0};
    a4 = shift(a1, I64Max + 1);
    run_one(a1, a1, a1, a4, c);
    // rtt out of range only after the fixed delays
    c  = '{tx_fixed: 32'hFFFF_FFFF, rx_fixed: 32'hFFFF_FFFF, alpha: 0};
    a2 = shift(a1, 1000);
    a3 = shift(a2, I64Max);
    a4 = shift(a1, 0);
    run_one(a1, a2, a3, a4, c);
    // Offset just inside and outside int64 (d21 with the minimum rx_fixed)
    c = '{tx_fixed: 0, rx_fixed: 0, alpha: 0};
    run_parts(a1, I64Max, -I64Max, 0, 0, c);
    run_parts(a1, I64Max + 2, -I64Max - 2, 0, 0, c);
    a1 = '{sec: 48'h7FFF_FFFF_FFFF, ns: 123, frac: 0};
    run_parts(a1, 500, 500, I64Min, 0, c);
    run_parts(a1, 500, 500, I64Min - 501, 0, c);
    // Largest seconds differences
    a1 = '{sec: 0, ns: 0, frac: 0};
    a2 = '{sec: '1, ns: 999_999_999, frac: 16'hFFFF};
    run_one(a1, a2, a2, a2, c);
    run_one(a2, a1, a1, a1, c);
    run_one(a1, a2, a2, a1, c);
    if (n_errors != 0) $display("directed corners: %0d errors", n_errors);

    for (int i = 0; i < count; i++) begin
      c.tx_fixed = rand_fixed();
      c.rx_fixed = rand_fixed();
      c.alpha = rand_alpha();
      case (i % 6)
        // Realistic exchange, round trip 0 .. beyond 33 us
        0, 1: begin
          kind_name = "link";
          rtt_target = rand_range(0, wide_t'(64'sd40_000_000_000));
          ms = rand_below(rtt_target + 1);
          a1 = rand_time(i % 3 == 0, i % 5 == 0);
          run_parts(a1, ms + wide_t'(c.rx_fixed), rtt_target - ms + wide_t'(c.tx_fixed),
                    rand_scaled(44, 1'b1), rand_below(wide_t'(64'sd2_000_000_000)), c);
        end
        // Across second rollovers
        2: begin
          kind_name = "rollover";
          a1 = rand_time(1'b1, 1'b0);
          a1.ns = NsWidth'(999_999_999 - $urandom_range(2, 0));
          run_parts(a1, rand_below(wide_t'(300_000)), rand_below(wide_t'(300_000)), rand_scaled(
                    24, 1'b1), rand_below(wide_t'(400_000)), c);
        end
        // Large magnitudes up to the 64-bit limits
        3: begin
          kind_name = "large";
          a1 = rand_time(1'b0, 1'b0);
          run_parts(a1, rand_scaled(63, 1'b1), rand_scaled(63, 1'b1), rand_scaled(64, 1'b1),
                    rand_scaled(63, 1'b1), c);
        end
        // Negative round trips
        4: begin
          kind_name = "negative";
          a1 = rand_time(1'b0, 1'b0);
          run_parts(a1, rand_scaled(40, 1'b0), -rand_scaled(40, 1'b0), rand_scaled(50, 1'b1),
                    rand_scaled(40, 1'b0), c);
        end
        // Unrelated timestamps, mostly outside int64
        default: begin
          kind_name = "unrelated";
          run_one(rand_time(1'b0, 1'b0), rand_time(1'b0, 1'b0), rand_time(1'b0, 1'b0), rand_time(
                  1'b0, 1'b0), c);
        end
      endcase
    end

    $display(
        "arith: %0d exchanges (%0d range bad, %0d negative rtt, %0d rtt above 33 us, %0d offset_wide)",
        n_total, n_range_bad, n_neg_rtt, n_big_rtt, n_wide);
    $display("arith: delay exact %0d, 1 LSB %0d; offset exact %0d, 1 LSB %0d", n_delay_exact,
             n_delay_1lsb, n_offset_exact, n_offset_1lsb);
    $display("arith: %0d exchanges also agree with the shared exchange model", n_ref_pkg_checked);
    $display("arith: latency %0d..%0d cycles from start to done; %0d offset_sec beyond 49 bits",
             cycles_min, cycles_max, n_sec_unrepresentable);
    if (n_errors == 0) $display("PASS unit-arith seed %0d", seed);
    else $display("FAIL unit-arith seed %0d: %0d errors", seed, n_errors);
    $finish;
  end

endmodule
