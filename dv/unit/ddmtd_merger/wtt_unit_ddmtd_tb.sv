// =============================================================================
// wtt_unit_ddmtd_tb.sv : DDMTD detector and merger unit test
// =============================================================================

module wtt_unit_ddmtd_tb
  import wtt_pkg::*;
#(
    parameter int unsigned Log2N = 10
);

  // Monitors below update their statistics in the cycle they sample
  /* verilator lint_off BLKSEQ */

  typedef logic signed [127:0] wide_t;

  localparam int unsigned N = 1 << Log2N;
  localparam real PeriodFs = 1_875_000.0;
  localparam real HelperFs = PeriodFs * real'(N + 1) / real'(N);
  localparam real LsbFs = PeriodFs / 122880.0;
  localparam real PhaseUnitFs = PeriodFs / 16384.0;
  localparam real FreqUnit = 1099511627776.0;  // 2^40
  localparam real TwoPi = 6.283185307179586;
  localparam real SqrtPi = 1.7724538509055159;
  localparam wide_t LsbSec = wide_t'(LsbPerSec);
  localparam wide_t TimeWrap = (wide_t'(1) <<< SecWidth) * LsbSec;
  localparam int unsigned RingSize = 256;
  localparam logic [EpochWidth-1:0] Epoch = 8'h3C;

  typedef enum int {
    EXPECT_EITHER,
    EXPECT_FINE,
    EXPECT_COARSE
  } expect_e;

  // ===========================================================================
  // Settings
  // ===========================================================================

  real               jitter_fs;
  real               ppm_rx0;
  real               ppm_rx1;
  int unsigned       avg_log2;
  int unsigned       phase_tol;
  int                seed;

  // ===========================================================================
  // Clocks with white Gaussian edge jitter
  // ===========================================================================

  logic              clk;
  logic              dmtd_clk;
  logic        [1:0] rx_clk;
  longint            clk_edges;
  longint            rx_edges;
  real               clk_origin;
  real               rx_period     [       2];
  real               rx_shift;
  real               rx_ideal_ring [RingSize];
  real               rx_actual_ring[RingSize];

  real               gauss_spare;
  bit                gauss_have;

  function automatic real gauss();
    real u1;
    real u2;
    real r;
    if (gauss_have) begin
      gauss_have = 1'b0;
      return gauss_spare;
    end
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    r = $sqrt(-2.0 * $ln(u1));
    gauss_spare = r * $sin(TwoPi * u2);
    gauss_have = 1'b1;
    return r * $cos(TwoPi * u2);
  endfunction

  function automatic real jitter();
    return jitter_fs * gauss();
  endfunction

  function automatic int ring(longint edge_index);
    return int'(edge_index % longint'(RingSize));
  endfunction

  function automatic real fabs(real v);
    return v < 0.0 ? -v : v;
  endfunction

  // The target is moved at least 1 fs ahead, so the delay is never zero
  /* verilator lint_off ZERODLY */
  task automatic wait_until(real t_fs);
    longint target;
    target = longint'(t_fs);
    if (target <= $time) target = $time + 1;
    #(target - $time);
  endtask
  /* verilator lint_on ZERODLY */

  // Local clock: rising edge m ideally at clk_origin + m x PeriodFs
  initial begin
    real t_rise;
    clk = 1'b0;
    clk_edges = 0;
    forever begin
      t_rise = clk_origin + real'(clk_edges + 1) * PeriodFs;
      wait_until(t_rise + jitter());
      clk_edges = clk_edges + 1;
      clk = 1'b1;
      wait_until(t_rise + PeriodFs / 2.0 + jitter());
      clk = 1'b0;
    end
  end

  // Helper clock at N/(N+1) of the local clock
  initial begin
    real t_rise;
    dmtd_clk = 1'b0;
    #1;
    t_rise = clk_origin + 0.37 * PeriodFs;
    forever begin
      wait_until(t_rise + jitter());
      dmtd_clk = 1'b1;
      wait_until(t_rise + HelperFs / 2.0 + jitter());
      dmtd_clk = 1'b0;
      t_rise   = t_rise + HelperFs;
    end
  end

  // Receive clock of port 0; rx_shift moves its phase once, at the next edge
  initial begin
    real t_rise;
    rx_clk[0] = 1'b0;
    rx_edges  = 0;
    rx_shift  = 0.0;
    #1;
    t_rise = clk_origin + (4.0 + real'($urandom_range(9999, 0)) / 10000.0) * PeriodFs;
    forever begin
      t_rise   = t_rise + rx_shift;
      rx_shift = 0.0;
      wait_until(t_rise + jitter());
      rx_edges = rx_edges + 1;
      rx_ideal_ring[ring(rx_edges)] = t_rise;
      rx_actual_ring[ring(rx_edges)] = real'($time);
      rx_clk[0] = 1'b1;
      wait_until(t_rise + rx_period[0] / 2.0 + jitter());
      rx_clk[0] = 1'b0;
      t_rise = t_rise + rx_period[0];
    end
  end

  // Receive clock of port 1, free running
  initial begin
    real t_rise;
    rx_clk[1] = 1'b0;
    #1;
    t_rise = clk_origin + 0.71 * PeriodFs;
    forever begin
      wait_until(t_rise + jitter());
      rx_clk[1] = 1'b1;
      wait_until(t_rise + rx_period[1] / 2.0 + jitter());
      rx_clk[1] = 1'b0;
      t_rise = t_rise + rx_period[1];
    end
  end

  // True phase of receive clock 0 in periods, 0 .. 1
  function automatic real true_phase();
    real x;
    x = (rx_ideal_ring[ring(rx_edges)] - clk_origin) / PeriodFs;
    return x - $floor(x);
  endfunction

  // Move receive clock 0 to phase target (periods); the jump is forward by less than a period
  task automatic set_rx_phase(real target);
    real delta;
    delta = target - true_phase();
    delta = delta - $floor(delta);
    rx_shift = delta * PeriodFs;
    @(posedge rx_clk[0]);
    @(posedge rx_clk[0]);
  endtask

  // ===========================================================================
  // Resets, time base model and units
  // ===========================================================================

  logic                           rst_n;
  logic                           dmtd_rst_n;
  logic                           rx_rst_n;
  logic                           clk_rst_n_sync;
  logic                           dmtd_rst_n_sync;
  wtt_stamp_t                     now;
  wide_t                          time_origin;
  wtt_ddmtd_t      [NumPorts-1:0] ddmtd_result;
  logic            [NumPorts-1:0] ddmtd_update;
  logic                           event_toggle;
  wtt_rx_event_t                  event_desc;
  logic                           event_ack;
  logic                           stamp_valid;
  wtt_rx_stamp_t                  stamp;
  wtt_port_count_t                merger_count;

  wtt_sync_reset u_sync_reset_clk (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(clk_rst_n_sync)
  );

  wtt_sync_reset u_sync_reset_dmtd (
      .clk      (dmtd_clk),
      .rst_in_n (dmtd_rst_n),
      .rst_out_n(dmtd_rst_n_sync)
  );

  function automatic wide_t lsb_count(wtt_time_t t);
    return wide_t'(t.sec) * LsbSec + wide_t'(t.ns) * 65536 + wide_t'(t.frac);
  endfunction

  function automatic wtt_time_t time_of(wide_t v);
    wtt_time_t t;
    wide_t     w;
    wide_t     sub;
    w = v % TimeWrap;
    if (w < 0) w = w + TimeWrap;
    sub    = w % LsbSec;
    t.sec  = SecWidth'(w / LsbSec);
    t.ns   = NsWidth'(sub / 65536);
    t.frac = FracWidth'(sub % 65536);
    return t;
  endfunction

  // T(m) during the cycle that starts at rising edge m
  always @(posedge clk) begin
    now.epoch <= Epoch;
    now.value <= time_of(time_origin + wide_t'(clk_edges) * wide_t'(PeriodLsb));
  end

  wtt_ddmtd #(
      .PortsBuilt(2),
      .Log2N     (Log2N)
  ) u_ddmtd (
      .dmtd_clk            (dmtd_clk),
      .dmtd_rst_n          (dmtd_rst_n_sync),
      .clk                 (clk),
      .rst_n               (clk_rst_n_sync),
      .clk_sample          (clk),
      .rx_clk_sample       (rx_clk),
      .regs_ddmtd_avg_log2 (3'(avg_log2)),
      .regs_ddmtd_phase_tol(8'(phase_tol)),
      .ddmtd_all_result    (ddmtd_result),
      .ddmtd_servo_update  (ddmtd_update)
  );

  wtt_merger u_merger (
      .clk                       (clk),
      .rst_n                     (clk_rst_n_sync),
      .rx_rst_n                  (rx_rst_n),
      .framer_merger_event_toggle(event_toggle),
      .framer_merger_event       (event_desc),
      .merger_framer_event_ack   (event_ack),
      .tb_merger_now             (now),
      .ddmtd_merger_result       (ddmtd_result[0]),
      .merger_xchg_stamp_valid   (stamp_valid),
      .merger_xchg_stamp         (stamp),
      .merger_regs_count         (merger_count)
  );

  // ===========================================================================
  // Error budget
  // ===========================================================================

  // Noise of one edge tag, in helper cycles: the 50 % point of a transition
  // whose width is the relative jitter of the sampled clock and the helper
  // clock, swept at the beat rate, counted over unit samples.
  function automatic real tag_sigma(real y);
    real slip_fs;
    real edge_hc;
    slip_fs = PeriodFs / real'(N) * (1.0 + real'(N + 1) * y);
    edge_hc = $sqrt(2.0) * jitter_fs / slip_fs;
    return $sqrt(edge_hc / SqrtPi + 1.0 / 12.0);
  endfunction

  // One frequency result: two local and two rx tags over a window of 2^k rx beats
  function automatic real freq_sigma(real y);
    real beats_hc;
    beats_hc = real'(1 << avg_log2) * real'(N) / (1.0 + real'(N + 1) * y);
    return $sqrt(2.0 * tag_sigma(0.0) ** 2 + 2.0 * tag_sigma(y) ** 2) / (real'(N + 1) * beats_hc);
  endfunction

  // A valid phase needs every consecutive difference of a window within the
  // tolerance, so their mean (end minus start over 2^k) as well. Its noise is
  // two tags at each end.
  function automatic bit phase_forbidden(real y);
    real drift_units;
    real sigma_units;
    drift_units = fabs(real'(N + 1) * y * 16384.0);
    sigma_units = 2.0 * tag_sigma(y) / real'(1 << avg_log2) * 16384.0 / real'(N);
    return drift_units > real'(phase_tol) + 6.0 * sigma_units;
  endfunction

  // One phase result: mean over 2^k beats of rx tag minus local tag, in fs
  function automatic real phase_sigma_fs();
    return $sqrt(2.0 * tag_sigma(0.0) ** 2 / real'(1 << avg_log2)) * PeriodFs / real'(N);
  endfunction

  // ===========================================================================
  // DDMTD result checks
  // ===========================================================================

  int n_errors;
  int n_freq[2];
  real freq_sum[2];
  real freq_sq[2];
  real freq_worst[2];
  int n_phase;
  real phase_sum;
  real phase_sq;
  real phase_worst;
  int updates_since_move;
  int valid_since_move;
  bit phase_checks_on;
  real phase_target;

  task automatic error(string what);
    n_errors++;
    if (n_errors <= 20) $display("ERROR %0t fs: %s", $time, what);
  endtask

  function automatic real wrap_half(real v);
    return v - $floor(v + 0.5);
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_freq_check
    always @(posedge clk) begin
      real y_true;
      real y_seen;
      real err;
      if (clk_rst_n_sync) begin
        if (ddmtd_result[p].phase_valid && !ddmtd_result[p].freq_valid) begin
          error($sformatf("port %0d phase_valid without freq_valid", p));
        end
        if (ddmtd_update[p]) begin
          if (!ddmtd_result[p].freq_valid)
            error($sformatf("port %0d update without freq_valid", p));
        end
        // A phase move of rx 0 disturbs the beat periods of the windows around it
        if (ddmtd_update[p] && (p == 1 || updates_since_move >= 2)) begin
          y_true = (p == 0 ? ppm_rx0 : ppm_rx1) * 1.0e-6;
          y_seen = real'(ddmtd_result[p].freq) / FreqUnit;
          err = y_seen - y_true;
          n_freq[p]++;
          freq_sum[p] += err;
          freq_sq[p] += err * err;
          if (fabs(err) > freq_worst[p]) freq_worst[p] = fabs(err);
          if (fabs(err) > 6.0 * freq_sigma(y_true) + 2.0 / FreqUnit) begin
            error($sformatf(
                  "port %0d frequency %.4f ppm, true %.4f ppm, bound %.4f ppm",
                  p,
                  y_seen * 1.0e6,
                  y_true * 1.0e6,
                  (6.0 * freq_sigma(
                      y_true
                  ) + 2.0 / FreqUnit) * 1.0e6
                  ));
          end
          if (phase_forbidden(y_true) && ddmtd_result[p].phase_valid) begin
            error($sformatf("port %0d phase_valid at %.1f ppm", p, y_true * 1.0e6));
          end
        end
      end
    end
  end

  // A freq_ok window keeps freq_valid set while its divide runs; only a bad
  // window, a dead channel or a reset clears it. Port 1 and a drifting port 0
  // are never disturbed, so once valid they stay valid.
  bit freq_held[2];
  int freq_held_count[2];

  for (genvar p = 0; p < 2; p++) begin : g_freq_held
    always @(posedge clk) begin
      if (!clk_rst_n_sync) begin
        freq_held[p] <= 1'b0;
        freq_held_count[p] <= 0;
      end else begin
        if (freq_held[p]) begin
          if (ddmtd_update[p]) freq_held_count[p] <= freq_held_count[p] + 1;
          if (!ddmtd_result[p].freq_valid) begin
            error($sformatf("port %0d freq_valid fell on an undisturbed channel", p));
            freq_held[p] <= 1'b0;
          end
        end
        if (ddmtd_update[p] && (p == 1 || ppm_rx0 != 0.0)) freq_held[p] <= 1'b1;
      end
    end
  end

  // Results since the last phase move, counted after the checks of their cycle
  always @(negedge clk) begin
    if (clk_rst_n_sync && ddmtd_update[0]) begin
      updates_since_move++;
      if (ddmtd_result[0].phase_valid) valid_since_move++;
      else valid_since_move = 0;
    end
  end

  always @(posedge clk) begin
    real err_fs;
    if (clk_rst_n_sync && ddmtd_update[0]) begin
      // The third result after a move is the first whose window lies wholly after it
      if (phase_checks_on && updates_since_move >= 2 && ddmtd_result[0].phase_valid) begin
        err_fs = wrap_half(real'(ddmtd_result[0].phase) / 16384.0 - phase_target) * PeriodFs;
        n_phase++;
        phase_sum += err_fs;
        phase_sq += err_fs * err_fs;
        if (fabs(err_fs) > phase_worst) phase_worst = fabs(err_fs);
        if (fabs(err_fs) > 6.0 * phase_sigma_fs() + PhaseUnitFs) begin
          error($sformatf(
                "phase %0d at true %.5f: error %.2f ps, bound %.2f ps",
                ddmtd_result[0].phase,
                phase_target,
                err_fs / 1000.0,
                (6.0 * phase_sigma_fs() + PhaseUnitFs) / 1000.0
                ));
        end
      end
    end
  end

  // ===========================================================================
  // Framer model: toggle launched RxEventLatency rx cycles after the edge E
  // ===========================================================================

  typedef struct {
    wtt_kind_e   kind;
    logic [15:0] seq;
    int          corr;
    real         t_ideal;
    real         t_actual;
    real         t_launch;
    expect_e     want;
  } pending_t;

  logic          [1:0] ack_rx_sync;
  longint              launch_edge;
  wtt_rx_event_t       next_desc;
  expect_e             next_want;
  pending_t            pending     [$];

  always @(posedge rx_clk[0]) begin
    pending_t item;
    ack_rx_sync <= {ack_rx_sync[0], event_ack};
    if (rx_edges == launch_edge) begin
      event_toggle <= ~event_toggle;
      event_desc   <= next_desc;
      item.kind = next_desc.kind;
      item.seq = next_desc.seq;
      item.corr = int'(next_desc.corr);
      item.t_ideal = rx_ideal_ring[ring(rx_edges-longint'(RxEventLatency))];
      item.t_actual = rx_actual_ring[ring(rx_edges-longint'(RxEventLatency))];
      item.t_launch = real'($time);
      item.want = next_want;
      pending.push_back(item);
      launch_edge = -1;
    end
  end

  logic [15:0] seq_next;
  logic [ 4:0] bitslip_now;

  task automatic send_event(expect_e want, bit new_bitslip);
    int lane;
    wait (launch_edge < 0 && ack_rx_sync[1] == event_toggle);
    @(posedge rx_clk[0]);
    if (new_bitslip) bitslip_now = 5'((int'(bitslip_now) + $urandom_range(19, 1)) % 20);
    lane = $urandom_range(1, 0);
    next_desc.kind = wtt_kind_e'($urandom_range(1, 0));
    next_desc.seq = seq_next;
    next_desc.lane = lane[0];
    next_desc.bitslip = bitslip_now;
    next_desc.corr = CorrWidth'(lane * int'(CharLsb) - int'(bitslip_now) * 6144);
    next_want = want;
    seq_next = seq_next + 16'd1;
    launch_edge = rx_edges + longint'($urandom_range(24, 1)) + longint'(RxEventLatency);
    wait (launch_edge < 0);
  endtask

  // ===========================================================================
  // Merger stamp checks
  // ===========================================================================

  int  n_stamps;
  int  n_fine;
  int  n_coarse;
  int  n_wrap_low;
  int  n_wrap_high;
  real fine_sum;
  real fine_sq;
  real fine_worst;
  real actual_sum;
  real actual_sq;
  real latency_min;
  real latency_max;
  real coarse_min;
  real coarse_max;

  // Expected arrival, in LSB relative to the time origin, of an edge at t_fs
  function automatic real local_time_lsb(real t_fs);
    return (t_fs - clk_origin) / PeriodFs * real'(PeriodLsb);
  endfunction

  always @(posedge clk) begin
    pending_t item;
    wide_t    seen;
    real      err_fs;
    real      err_actual_fs;
    real      stamp_bound;
    if (merger_count != '0) error("merger count pulses");
    if (stamp_valid) begin
      n_stamps++;
      if (pending.size() == 0) begin
        error("stamp with no event");
      end else begin
        item = pending.pop_front();
        if (real'($time) - item.t_launch > latency_max) latency_max = real'($time) - item.t_launch;
        if (real'($time) - item.t_launch < latency_min) latency_min = real'($time) - item.t_launch;
        if (stamp.kind != item.kind || stamp.seq != item.seq) begin
          error(
              $sformatf(
              "stamp kind %0d seq %0d, expected %0d %0d", stamp.kind, stamp.seq, item.kind, item.seq
              ));
        end
        if (stamp.stamp.epoch != Epoch) error("stamp epoch");
        seen = lsb_count(stamp.stamp.value) - time_origin;
        if (seen > TimeWrap / 2) seen = seen - TimeWrap;
        if (seen < -TimeWrap / 2) seen = seen + TimeWrap;
        err_fs = (real'(seen) - local_time_lsb(item.t_ideal) - real'(item.corr)) * LsbFs;
        err_actual_fs = (real'(seen) - local_time_lsb(item.t_actual) - real'(item.corr)) * LsbFs;
        if (item.want == EXPECT_FINE && stamp.coarse) error("coarse stamp where fine expected");
        if (item.want == EXPECT_COARSE && !stamp.coarse) error("fine stamp where coarse expected");
        if (stamp.coarse) begin
          // Rising capture, no fine phase: the last local edge at or before E
          n_coarse++;
          if (err_fs < coarse_min) coarse_min = err_fs;
          if (err_fs > coarse_max) coarse_max = err_fs;
          if (err_fs < -PeriodFs - 8.0 * jitter_fs || err_fs > 8.0 * jitter_fs) begin
            error($sformatf("coarse stamp error %.1f ps", err_fs / 1000.0));
          end
        end else begin
          n_fine++;
          fine_sum += err_fs;
          fine_sq += err_fs * err_fs;
          actual_sum += err_actual_fs;
          actual_sq += err_actual_fs * err_actual_fs;
          if (fabs(err_fs) > fine_worst) fine_worst = fabs(err_fs);
          if (ddmtd_result[0].phase < 14'd64) n_wrap_low++;
          if (ddmtd_result[0].phase > 14'd16319) n_wrap_high++;
          stamp_bound = 6.0 * phase_sigma_fs() + PhaseUnitFs + 2.0 * LsbFs;
          if (fabs(err_fs) > stamp_bound) begin
            error($sformatf(
                  "stamp at phase %.5f (phase %0d): error %.2f ps, bound %.2f ps",
                  phase_target,
                  ddmtd_result[0].phase,
                  err_fs / 1000.0,
                  stamp_bound / 1000.0
                  ));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  longint rx_reset_edge;

  task automatic wait_updates(int count);
    repeat (count) begin
      @(posedge clk);
      while (!ddmtd_update[0]) @(posedge clk);
    end
  endtask

  // After a move, wait for three results with a valid phase and the holdoff
  task automatic settle();
    int guard;
    guard = 0;
    while (!(valid_since_move >= 3 && updates_since_move >= 3 &&
             clk_edges > rx_reset_edge + 70000)) begin
      @(posedge clk);
      if (ddmtd_update[0]) guard++;
      if (guard > 40) begin
        error($sformatf("phase never settled at %.5f", phase_target));
        return;
      end
    end
  endtask

  task automatic move_phase(real target);
    phase_target = target - $floor(target);
    set_rx_phase(phase_target);
    updates_since_move = 0;
    valid_since_move   = 0;
  endtask

  // Near the wrap the reported phase falls on either side, so several results are used
  task automatic sweep_point(real target, int events, bit new_bitslip);
    move_phase(target);
    if (new_bitslip) begin
      send_event(EXPECT_COARSE, 1'b1);
      rx_reset_edge = clk_edges;
    end
    settle();
    repeat (events) send_event(EXPECT_FINE, 1'b0);
    if (fabs(wrap_half(phase_target)) < 0.001) begin
      repeat (3) begin
        wait_updates(1);
        repeat (2) send_event(EXPECT_FINE, 1'b0);
      end
    end
  endtask

  initial begin
    int    updates;
    int    sweep;
    int    events;
    real   fine_mean;
    real   fine_rms;
    real   sigma_ph;
    real   points[$];
    real   ppm_arg;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("PPM=%f", ppm_arg)) ppm_arg = 0.0;
    if (!$value$plusargs("UPDATES=%d", updates)) updates = 8;
    if (!$value$plusargs("SWEEP=%d", sweep)) sweep = 0;
    if (!$value$plusargs("EVENTS=%d", events)) events = 6;
    if (!$value$plusargs("AVG=%d", avg_log2)) avg_log2 = Log2N >= 14 ? 1 : 3;
    if (!$value$plusargs("TOL=%d", phase_tol)) phase_tol = 255;
    jitter_fs = 5000.0;
    ppm_rx0 = ppm_arg;
    ppm_rx1 = ppm_arg == 0.0 ? 7.0 : -ppm_arg / 2.0;
    rx_period[0] = PeriodFs / (1.0 + ppm_rx0 * 1.0e-6);
    rx_period[1] = PeriodFs / (1.0 + ppm_rx1 * 1.0e-6);
    clk_origin = 100_000.0 + real'($urandom_range(999_999, 0));
    gauss_have = 1'b0;
    // A second rollover falls inside the run
    time_origin = wide_t'($urandom_range(32'hFFFF_FFFF, 0)) * LsbSec + LsbSec -
        wide_t'(PeriodLsb) * wide_t'($urandom_range(900_000, 200_000));
    n_errors = 0;
    latency_min = 1.0e12;
    latency_max = 0.0;
    coarse_min = 1.0e12;
    coarse_max = -1.0e12;
    event_toggle = 1'b0;
    event_desc = '0;
    ack_rx_sync = '0;
    launch_edge = -1;
    seq_next = 16'(seed * 1000);
    bitslip_now = 5'($urandom_range(19, 0));
    phase_checks_on = 1'b0;
    phase_target = true_phase();
    updates_since_move = 0;
    valid_since_move = 0;
    rx_reset_edge = 0;

    rst_n = 1'b0;
    dmtd_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n = 1'b1;
    dmtd_rst_n = 1'b1;
    repeat (5) @(posedge clk);
    rx_rst_n = 1'b1;
    rx_reset_edge = clk_edges;
    $display(
        "ddmtd: N %0d, avg_log2 %0d, phase_tol %0d, jitter %.1f ps, rx0 %.2f ppm, rx1 %.2f ppm", N,
        avg_log2, phase_tol, jitter_fs / 1000.0, ppm_rx0, ppm_rx1);
    $display("ddmtd: budget per result: phase %.2f ps, frequency %.4f ppm (1 sigma)",
             phase_sigma_fs() / 1000.0, freq_sigma(ppm_rx0 * 1.0e-6) * 1.0e6);

    // Events before the first valid phase are coarse
    send_event(EXPECT_COARSE, 1'b0);
    wait_updates(1);
    send_event(EXPECT_EITHER, 1'b0);

    if (ppm_rx0 != 0.0) begin
      // Phase drifts: results and stamps are checked for frequency and coarse rule
      wait_updates(updates);
      repeat (events)
      send_event(phase_forbidden(ppm_rx0 * 1.0e-6) ? EXPECT_COARSE : EXPECT_EITHER, 1'b0);
    end else begin
      phase_target = true_phase();
      phase_checks_on = 1'b1;
      // Whole period, quarter boundaries of the capture rule, and the wrap
      if (sweep == 1) begin
        for (int i = 0; i < 16; i++) points.push_back((real'(i) + 0.5) / 16.0);
        points.push_back(0.2495);
        points.push_back(0.2505);
        points.push_back(0.4995);
        points.push_back(0.5005);
        points.push_back(0.7495);
        points.push_back(0.7505);
        points.push_back(0.9995);
        points.push_back(0.00005);
        points.push_back(0.99995);
        points.push_back(0.0005);
        points.push_back(0.99999);
        points.push_back(0.00001);
      end else begin
        points.push_back(0.00005);
        points.push_back(0.99995);
        points.push_back(0.2505);
        points.push_back(0.7495);
      end
      foreach (points[i]) sweep_point(points[i], events, i % 6 == 2);
      wait_updates(updates);
    end
    repeat (40) @(posedge clk);
    if (pending.size() != 0) error($sformatf("%0d events without stamp", pending.size()));

    // Summary and statistical bounds
    $display("ddmtd: freq_valid held across %0d / %0d results (port 0 / 1)", freq_held_count[0],
             freq_held_count[1]);
    if (freq_held_count[1] == 0) error("freq_valid hold never checked on port 1");
    for (int p = 0; p < 2; p++) begin
      if (n_freq[p] == 0) begin
        error($sformatf("port %0d: no frequency result", p));
      end else begin
        $display(
            "ddmtd: port %0d frequency: %0d results, mean error %.4f ppm, RMS %.4f ppm, worst %.4f ppm",
            p, n_freq[p], freq_sum[p] / n_freq[p] * 1.0e6, $sqrt(freq_sq[p] / n_freq[p]) * 1.0e6,
            freq_worst[p] * 1.0e6);
        if (fabs(
                freq_sum[p] / n_freq[p]
            ) > 4.0 * freq_sigma(
                (p == 0 ? ppm_rx0 : ppm_rx1) * 1.0e-6
            ) / $sqrt(
                real'(n_freq[p])
            ) + 2.0 / FreqUnit) begin
          error($sformatf("port %0d mean frequency error outside the budget", p));
        end
      end
    end
    sigma_ph = phase_sigma_fs();
    if (n_phase > 0) begin
      $display("ddmtd: phase: %0d results, mean error %.3f ps, RMS %.3f ps, worst %.3f ps",
               n_phase, phase_sum / n_phase / 1000.0, $sqrt(phase_sq / n_phase) / 1000.0,
               phase_worst / 1000.0);
    end
    $display("merger: %0d stamps, %0d fine, %0d coarse; latency %.2f .. %.2f cycles after launch",
             n_stamps, n_fine, n_coarse, latency_min / PeriodFs, latency_max / PeriodFs);
    $display("merger: fine stamps with phase below 64: %0d, above 16319: %0d", n_wrap_low,
             n_wrap_high);
    if (n_coarse > 0) begin
      $display("merger: coarse error %.1f .. %.1f ps", coarse_min / 1000.0, coarse_max / 1000.0);
    end
    if (ppm_rx0 == 0.0) begin
      if (n_phase == 0) error("no phase result checked");
      if (n_fine == 0) begin
        error("no fine stamp");
      end else begin
        fine_mean = fine_sum / n_fine;
        fine_rms  = $sqrt(fine_sq / n_fine);
        $display("merger: fine error to the ideal edge: mean %.3f ps, RMS %.3f ps, worst %.3f ps",
                 fine_mean / 1000.0, fine_rms / 1000.0, fine_worst / 1000.0);
        $display("merger: fine error to the jittered edge: mean %.3f ps, RMS %.3f ps",
                 actual_sum / n_fine / 1000.0, $sqrt(actual_sq / n_fine) / 1000.0);
        // Stamps of one point share one phase result, so points count as samples
        if (fabs(fine_mean) > 4.0 * sigma_ph / $sqrt(real'(points.size())) + PhaseUnitFs) begin
          error($sformatf("mean stamp error %.3f ps outside the budget", fine_mean / 1000.0));
        end
        if (fine_rms > 1.6 * sigma_ph + PhaseUnitFs) begin
          error($sformatf("stamp RMS error %.3f ps outside the budget", fine_rms / 1000.0));
        end
      end
    end
    if (n_errors == 0)
      $display("PASS unit-ddmtd N %0d ppm %.1f sweep %0d seed %0d", N, ppm_rx0, sweep, seed);
    else
      $display(
          "FAIL unit-ddmtd N %0d ppm %.1f sweep %0d seed %0d: %0d errors",
          N,
          ppm_rx0,
          sweep,
          seed,
          n_errors
      );
    $finish;
  end

  // Run-time guard
  initial begin
    #(64'd40_000_000_000_000);
    $display("FAIL unit-ddmtd: time limit");
    $finish;
  end

endmodule
