// =============================================================================
// wtt_vcxo_bfm.sv : VCXO, DAC and DDMTD helper clock model
// =============================================================================

module wtt_vcxo_bfm #(
    parameter int unsigned Log2N = 10
) (
    input  logic        rst_n,
    input  logic [19:0] dac_word,
    input  logic        dac_load,
    output logic        clk,
    output logic        dmtd_clk
);

  localparam real NominalPeriodFs = 1875000.0;
  localparam real PpmPerCode = 50.0 / 524288.0;
  localparam real TwoPi = 6.283185307179586;

  // Settings, written by the tests before time 0 ends or at run time
  real           start_ppm;
  real           pull_limit_ppm;
  real           wander_ppm;
  real           wander_period_fs;
  real           jitter_fs;

  // State
  logic   [19:0] dac_word_latched;
  real           pull_ppm;
  real           wander_now_ppm;
  real           ppm_now;
  real           period_fs;
  longint        edges;

  initial begin
    start_ppm        = 0.0;
    pull_limit_ppm   = 50.0;
    wander_ppm       = 0.0;
    wander_period_fs = 1.0e9;
    jitter_fs        = 0.0;
    dac_word_latched = 20'h80000;
    pull_ppm         = 0.0;
    wander_now_ppm   = 0.0;
    edges            = 0;
    clk              = 1'b0;
    dmtd_clk         = 1'b0;
  end

  // DAC: loads only while the core's clk-domain reset input is released
  always @(posedge clk) begin
    if (dac_load && rst_n) dac_word_latched <= dac_word;
  end

  function automatic real pull_of(logic [19:0] word);
    real p;
    p = PpmPerCode * (real'(int'(word)) - 524288.0);
    if (p > pull_limit_ppm) p = pull_limit_ppm;
    if (p < -pull_limit_ppm) p = -pull_limit_ppm;
    return p;
  endfunction

  // Box-Muller pairs
  real gauss_spare;
  bit  gauss_have;
  initial gauss_have = 1'b0;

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
    if (jitter_fs == 0.0) return 0.0;
    return jitter_fs * gauss();
  endfunction

  task automatic wait_until(real t_fs);
    longint target;
    target = longint'(t_fs);
    if (target <= longint'($time)) target = longint'($time) + 1;
    #(target - longint'($time));
  endtask

  // Local clock
  initial begin
    real t_ideal;
    #1;
    t_ideal = real'($urandom % 1000000) + 1000.0;
    forever begin
      if (edges[9:0] == 0) begin
        wander_now_ppm = wander_ppm * $sin(TwoPi * t_ideal / wander_period_fs);
      end
      pull_ppm  = pull_of(dac_word_latched);
      ppm_now   = start_ppm + pull_ppm + wander_now_ppm;
      period_fs = NominalPeriodFs / (1.0 + ppm_now * 1.0e-6);
      wait_until(t_ideal + jitter());
      clk   = 1'b1;
      edges = edges + 1;
      wait_until(t_ideal + period_fs / 2.0 + jitter());
      clk = 1'b0;
      t_ideal = t_ideal + period_fs;
    end
  end

  // Helper clock at N/(N+1) of the local clock
  initial begin
    real t_ideal;
    real ratio;
    real period_h;
    ratio = real'((1 << Log2N) + 1) / real'(1 << Log2N);
    #2;
    t_ideal = real'($urandom % 1000000) + 1000.0;
    forever begin
      period_h = period_fs * ratio;
      wait_until(t_ideal + jitter());
      dmtd_clk = 1'b1;
      wait_until(t_ideal + period_h / 2.0 + jitter());
      dmtd_clk = 1'b0;
      t_ideal  = t_ideal + period_h;
    end
  end

endmodule
