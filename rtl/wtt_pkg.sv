// =============================================================================
// wtt_pkg.sv : shared formats, codes and register map
// =============================================================================

package wtt_pkg;

  // ===========================================================================
  // Ports and roles
  // ===========================================================================

  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumEvents = 4;

  typedef enum logic [1:0] {
    ROLE_DISABLED = 2'd0,
    ROLE_MASTER   = 2'd1,
    ROLE_SLAVE    = 2'd2
  } wtt_role_e;

  // ===========================================================================
  // Time formats
  // ===========================================================================

  localparam int unsigned SecWidth = 48;
  localparam int unsigned NsWidth = 30;
  localparam int unsigned FracWidth = 16;
  localparam int unsigned SubsecWidth = NsWidth + FracWidth;  // ns:frac, 2^-16 ns
  localparam int unsigned TimeWidth = SecWidth + SubsecWidth;  // 94
  localparam int unsigned EpochWidth = 8;

  localparam longint unsigned NsPerSec = 64'd1_000_000_000;
  localparam longint unsigned LsbPerSec = 64'd65_536_000_000_000;  // 10^9 x 2^16

  // One local clock period and one character, in 2^-16 ns
  localparam int unsigned PeriodLsb = 122_880;
  localparam int unsigned CharLsb = 61_440;

  typedef struct packed {
    logic [SecWidth-1:0]  sec;
    logic [NsWidth-1:0]   ns;
    logic [FracWidth-1:0] frac;
  } wtt_time_t;

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    wtt_time_t             value;
  } wtt_stamp_t;

  // Interval, offset and delay: signed, 2^-16 ns
  localparam int unsigned IntervalWidth = 64;
  typedef logic signed [IntervalWidth-1:0] wtt_interval_t;

  // Step command. Relative: sec and subsec are signed and added to the time.
  // Absolute: sec and subsec (below 10^9 x 2^16) replace the time.
  localparam int unsigned StepSubsecWidth = SubsecWidth + 1;
  typedef struct packed {
    logic                       absolute;
    logic [SecWidth-1:0]        sec;
    logic [StepSubsecWidth-1:0] subsec;
  } wtt_step_t;

  // Slew command: signed per-cycle amount and signed total, 2^-16 ns
  localparam int unsigned SlewRateWidth = 16;
  localparam int unsigned SlewTotalWidth = 32;
  typedef struct packed {
    logic signed [SlewRateWidth-1:0]  rate;
    logic signed [SlewTotalWidth-1:0] total;
  } wtt_slew_t;

  // ===========================================================================
  // Calibration and DDMTD formats
  // ===========================================================================

  typedef struct packed {
    logic [31:0]        tx_fixed;  // unsigned, 2^-16 ns
    logic [31:0]        rx_fixed;  // unsigned, 2^-16 ns
    logic signed [31:0] alpha;     // signed Q0.32
  } wtt_calib_t;

  localparam int unsigned PhaseWidth = 14;  // 1/16384 of a clock period
  localparam int unsigned FreqWidth = 32;  // signed, 2^-40

  typedef logic [PhaseWidth-1:0] wtt_phase_t;
  typedef logic signed [FreqWidth-1:0] wtt_freq_t;

  localparam int unsigned DacWidth = 20;
  localparam logic [DacWidth-1:0] DacNominal = 20'h80000;

  // ===========================================================================
  // Link characters and core ordered sets
  // ===========================================================================

  localparam logic [7:0] CharK28p5 = 8'hBC;

  // Fill word: K28.5 D21.4 D21.5 D21.5
  localparam logic [7:0] IdleByte1 = 8'h95;
  localparam logic [7:0] IdleByte2 = 8'hB5;
  localparam logic [7:0] IdleByte3 = 8'hB5;

  // Type codes 0xE0 to 0xEF are reserved for the core
  localparam logic [3:0] CoreTypeHigh = 4'hE;
  localparam logic [7:0] TypeSync = 8'hE1;
  localparam logic [7:0] TypeDelayReq = 8'hE2;
  localparam logic [7:0] TypeFollowUp = 8'hE4;
  localparam logic [7:0] TypeDelayResp = 8'hE5;
  localparam logic [7:0] TypeMsgInfo = 8'hE6;
  localparam logic [7:0] TypeMsgCrc = 8'hE7;
  localparam logic [7:0] TypeMsgData = 8'hE8;  // E8 to ED, data word index 0 to 5

  // Markers carry the low bits of the sequence number and a check character
  // over type and number. The key differs from both marker types, so the
  // check of type t and number a never equals a.
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned MarkerSeqWidth = 8;
  localparam logic [7:0] MarkerCheckKey = 8'h5A;

  typedef logic [SeqWidth-1:0] wtt_seq_t;
  typedef logic [MarkerSeqWidth-1:0] wtt_marker_seq_t;

  function automatic logic [7:0] wtt_marker_check(input logic [7:0] code, input wtt_marker_seq_t seq);
    return code ^ seq ^ MarkerCheckKey;
  endfunction

  // Receive timing event leaves the framer this many rx cycles after the
  // edge that sampled the marker's K28.5
  localparam int unsigned RxEventLatency = 6;

  localparam int unsigned MsgDataWords = 6;
  localparam int unsigned MsgWords = 3 + MsgDataWords;  // header, info, data, check

  // CRC-16 over the 24 data characters of header, info and data words
  localparam logic [15:0] CrcPoly = 16'h1021;
  localparam logic [15:0] CrcInit = 16'hFFFF;

  typedef enum logic [1:0] {
    KIND_SYNC       = 2'd0,
    KIND_DELAY_REQ  = 2'd1,
    KIND_FOLLOW_UP  = 2'd2,
    KIND_DELAY_RESP = 2'd3
  } wtt_kind_e;

  // Message flags, carried in the info word
  localparam int unsigned FlagCoarse = 0;

  // ===========================================================================
  // Interfaces between units
  // ===========================================================================

  // Exchange engine to framer: one marker or one whole message
  typedef struct packed {
    wtt_kind_e             kind;
    wtt_seq_t              seq;    // markers send the low bits
    logic [EpochWidth-1:0] epoch;
    logic [7:0]            flags;
    wtt_time_t             value;
  } wtt_tx_req_t;

  // Framer to exchange engine: transmit timestamp of a sent marker
  typedef struct packed {
    wtt_kind_e       kind;
    wtt_marker_seq_t seq;
    wtt_stamp_t      stamp;
  } wtt_tx_stamp_t;

  // Framer to merger: descriptor of one received marker, held stable
  // while its request toggle crosses to clk
  localparam int unsigned CorrWidth = 18;
  typedef struct packed {
    wtt_kind_e            kind;
    wtt_marker_seq_t      seq;
    logic                 lane;
    logic [4:0]           bitslip;
    logic signed [CorrWidth-1:0] corr;  // lane x 61440 - bitslip x 6144
  } wtt_rx_event_t;

  // Merger to exchange engine: receive timestamp of a marker
  typedef struct packed {
    wtt_kind_e       kind;
    wtt_marker_seq_t seq;
    logic            coarse;
    wtt_stamp_t      stamp;
  } wtt_rx_stamp_t;

  // Framer to exchange engine: checked message
  typedef struct packed {
    wtt_kind_e             kind;
    wtt_seq_t              seq;
    logic [EpochWidth-1:0] epoch;
    logic [7:0]            flags;
    wtt_time_t             value;
  } wtt_rx_msg_t;

  // Exchange engine to servo and registers: one completed exchange
  typedef struct packed {
    wtt_seq_t              seq;           // of the FOLLOW_UP
    logic [EpochWidth-1:0] local_epoch;
    logic                  coarse;        // any of t1 to t4 coarse
    logic                  offset_wide;   // offset outside the 64-bit range
    wtt_time_t             t1;
    wtt_time_t             t2;
    wtt_time_t             t3;
    wtt_time_t             t4;
    logic [EpochWidth-1:0] remote_epoch;
    wtt_interval_t         rtt;
    wtt_interval_t         delay;
    wtt_interval_t         offset;
    logic signed [SecWidth:0] offset_sec;     // offset as seconds
    logic [SubsecWidth-1:0]   offset_subsec;  // plus subsecond, below 10^9 x 2^16
  } wtt_xrec_t;

  // DDMTD results for one port, on clk
  typedef struct packed {
    logic       phase_valid;
    wtt_phase_t phase;
    logic       freq_valid;
    wtt_freq_t  freq;
  } wtt_ddmtd_t;

  typedef enum logic [2:0] {
    SERVO_IDLE     = 3'd0,
    SERVO_FREQ     = 3'd1,
    SERVO_STEP     = 3'd2,
    SERVO_PHASE    = 3'd3,
    SERVO_HOLDOVER = 3'd4
  } wtt_servo_state_e;

  typedef struct packed {
    wtt_servo_state_e    state;
    logic                freq_lock;
    logic                phase_lock;
    logic                holdover;
    logic                rail_high;
    logic                rail_low;
    logic                at_bound;    // last phase update held at the bound
    logic [DacWidth-1:0] dac_word;
    logic signed [31:0]  integrator;  // integrator, top 32 bits
    wtt_freq_t           freq_error;  // last frequency error used
  } wtt_servo_status_t;

  // Per-port count pulses toward the counters of the register file
  typedef struct packed {
    logic marker_refused; // marker without code error refused by its check or context
    logic link_down;      // link lost
    logic code_error;     // core word dropped for a code error of its own
    logic msg_bad;        // message dropped: CRC, index or length
    logic event_drop;     // timing event dropped at the crossing
    logic unknown_seq;    // message for an unknown sequence number
    logic timeout;        // exchange entry timed out
    logic epoch_bad;      // complete entry whose epochs do not match
    logic rtt_bad;        // round trip negative or above the maximum
    logic slot_reuse;     // entry claimed by a newer sequence number
    logic freed;          // freed by a step, link loss or role change, or old SYNC stamp
    logic resp_drop;      // master response queue full
    logic exchange_ok;    // exchange completed
  } wtt_port_count_t;

  localparam int unsigned PortCountWidth = $bits(wtt_port_count_t);

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================

  typedef struct packed {
    logic [7:0] up_run;       // clean words before link up
    logic [7:0] err_limit;    // code errors per window before link down
    logic [7:0] err_window;   // window, in units of 256 words
  } wtt_link_cfg_t;

  typedef struct packed {
    logic [15:0] mant;
    logic [4:0]  shift;
  } wtt_gain_t;

  typedef struct packed {
    wtt_gain_t   freq_kp;
    wtt_gain_t   freq_ki;
    wtt_gain_t   phase_kp;
    wtt_gain_t   phase_ki;
    logic [31:0] freq_thresh;         // 2^-40
    logic [31:0] freq_unlock_thresh;  // 2^-40
    logic [31:0] phase_thresh;        // 2^-16 ns
    logic [31:0] phase_unlock_thresh; // 2^-16 ns
    logic [31:0] step_thresh;         // 2^-16 ns
    logic [15:0] phase_bound;         // whole DAC codes
    logic [31:0] bound_freq;          // 2^-40
    logic [31:0] entry_thresh;        // 2^-40
    logic [7:0]  freq_lock_run;
    logic [7:0]  phase_lock_run;
    logic [7:0]  unlock_run;
    logic [7:0]  step_run;
    logic [7:0]  missed_run;          // missed exchanges before holdover
  } wtt_servo_cfg_t;

  typedef struct packed {
    logic                  servo_en;
    logic                  pps_en;
    logic                  events_en;
    logic [NumPorts*2-1:0] roles;             // {port 1, port 0}, wtt_role_e each
    logic [4:0]            sync_log2;         // 14 to 24
    logic [31:0]           xchg_timeout;      // cycles
    logic [31:0]           rtt_max;           // ns
    wtt_link_cfg_t         link;
    logic [2:0]            ddmtd_avg_log2;    // beats per average, 2^k
    logic [7:0]            ddmtd_phase_tol;   // consecutive-phase tolerance, 1/16384
    wtt_calib_t [NumPorts-1:0] calib;         // active set
    wtt_servo_cfg_t        servo;
    logic [DacWidth-1:0]   dac_manual;
    logic [23:0]           pps_width;         // cycles
    logic [NumEvents*2-1:0] event_edges;      // per input: 0 off, 1 rise, 2 fall, 3 both
  } wtt_cfg_t;

  // ===========================================================================
  // Event captures
  // ===========================================================================

  typedef struct packed {
    logic       rising;
    wtt_stamp_t stamp;
  } wtt_event_cap_t;

  // ===========================================================================
  // Register map, byte offsets
  // ===========================================================================

  localparam int unsigned AddrWidth = 12;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegFeatures = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h00C;
  localparam logic [11:0] RegRoles = 12'h010;
  localparam logic [11:0] RegSyncCfg = 12'h014;
  localparam logic [11:0] RegXchgTimeout = 12'h018;
  localparam logic [11:0] RegRttMax = 12'h01C;
  localparam logic [11:0] RegLinkCfg = 12'h020;
  localparam logic [11:0] RegDdmtdCfg = 12'h024;
  localparam logic [11:0] RegStatus = 12'h028;
  localparam logic [11:0] RegIrqStatus = 12'h02C;
  localparam logic [11:0] RegIrqEnable = 12'h030;
  localparam logic [11:0] RegPhase = 12'h034;
  localparam logic [11:0] RegFreq0 = 12'h038;
  localparam logic [11:0] RegFreq1 = 12'h03C;

  // Calibration, port p at RegCalBase + p x RegCalStride
  localparam logic [11:0] RegCalBase = 12'h040;
  localparam logic [11:0] RegCalStride = 12'h020;
  localparam logic [11:0] CalTxFixed = 12'h000;
  localparam logic [11:0] CalRxFixed = 12'h004;
  localparam logic [11:0] CalAlpha = 12'h008;
  localparam logic [11:0] CalCommit = 12'h00C;
  localparam logic [11:0] CalActiveTx = 12'h010;
  localparam logic [11:0] CalActiveRx = 12'h014;
  localparam logic [11:0] CalActiveAlpha = 12'h018;

  // Servo
  localparam logic [11:0] RegFreqKp = 12'h080;
  localparam logic [11:0] RegFreqKi = 12'h084;
  localparam logic [11:0] RegPhaseKp = 12'h088;
  localparam logic [11:0] RegPhaseKi = 12'h08C;
  localparam logic [11:0] RegFreqThresh = 12'h090;
  localparam logic [11:0] RegFreqUnlock = 12'h094;
  localparam logic [11:0] RegPhaseThresh = 12'h098;
  localparam logic [11:0] RegPhaseUnlock = 12'h09C;
  localparam logic [11:0] RegStepThresh = 12'h0A0;
  localparam logic [11:0] RegRuns = 12'h0A4;
  localparam logic [11:0] RegMissedRun = 12'h0A8;
  localparam logic [11:0] RegDacManual = 12'h0AC;
  localparam logic [11:0] RegDacWord = 12'h0B0;
  localparam logic [11:0] RegIntegrator = 12'h0B4;
  localparam logic [11:0] RegServoState = 12'h0B8;
  localparam logic [11:0] RegFreqError = 12'h0BC;

  // Time, snapshot on reading RegTimeSecLo
  localparam logic [11:0] RegTimeSecLo = 12'h0C0;
  localparam logic [11:0] RegTimeSecHi = 12'h0C4;
  localparam logic [11:0] RegTimeNs = 12'h0C8;
  localparam logic [11:0] RegTimeFrac = 12'h0CC;

  // Step and slew commands
  localparam logic [11:0] RegStepSecLo = 12'h0D0;
  localparam logic [11:0] RegStepSecHi = 12'h0D4;
  localparam logic [11:0] RegStepSubLo = 12'h0D8;
  localparam logic [11:0] RegStepSubHi = 12'h0DC;
  localparam logic [11:0] RegStepCmd = 12'h0E0;
  localparam logic [11:0] RegSlewRate = 12'h0E4;
  localparam logic [11:0] RegSlewTotal = 12'h0E8;
  localparam logic [11:0] RegPhaseBound = 12'h0EC;
  localparam logic [11:0] RegPpsCfg = 12'h0F0;
  localparam logic [11:0] RegEventCfg = 12'h0F4;
  localparam logic [11:0] RegBoundFreq = 12'h0F8;
  localparam logic [11:0] RegEntryThresh = 12'h0FC;

  // Last exchange record, snapshot on reading RegRecSeq
  localparam logic [11:0] RegRecSeq = 12'h100;
  localparam logic [11:0] RegRecDelayLo = 12'h104;
  localparam logic [11:0] RegRecDelayHi = 12'h108;
  localparam logic [11:0] RegRecOffsetLo = 12'h10C;
  localparam logic [11:0] RegRecOffsetHi = 12'h110;
  localparam logic [11:0] RegRecRttLo = 12'h114;
  localparam logic [11:0] RegRecRttHi = 12'h118;
  localparam logic [11:0] RegRecOffSecLo = 12'h11C;
  localparam logic [11:0] RegRecOffSecHi = 12'h120;
  localparam logic [11:0] RegRecOffSubLo = 12'h124;
  localparam logic [11:0] RegRecOffSubHi = 12'h128;
  localparam logic [11:0] RegRecFlags = 12'h12C;
  localparam logic [11:0] RegRecT1 = 12'h140;  // t1 to t4, four words each
  localparam logic [11:0] RegRecTStride = 12'h010;

  // Counters, port p at RegCountBase + p x 0x40, one word per count pulse
  localparam logic [11:0] RegCountBase = 12'h180;
  localparam logic [11:0] RegCountStride = 12'h040;

  // Event FIFOs, input i at RegEventBase + i x RegEventStride
  localparam logic [11:0] RegEventBase = 12'h200;
  localparam logic [11:0] RegEventStride = 12'h020;
  localparam logic [11:0] EvStatus = 12'h000;
  localparam logic [11:0] EvData0 = 12'h004;  // read pops into the snapshot
  localparam logic [11:0] EvData1 = 12'h008;
  localparam logic [11:0] EvData2 = 12'h00C;
  localparam logic [11:0] EvData3 = 12'h010;

  localparam logic [31:0] IdValue = 32'h5754_5443;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Interrupt sources
  localparam int unsigned IrqEvent = 0;  // 4 bits, FIFO not empty
  localparam int unsigned IrqEventOverflow = 4;  // 4 bits
  localparam int unsigned IrqFreqLock = 8;
  localparam int unsigned IrqPhaseLock = 9;
  localparam int unsigned IrqHoldover = 10;
  localparam int unsigned IrqLinkUp = 11;  // 2 bits
  localparam int unsigned IrqLinkDown = 13;  // 2 bits
  localparam int unsigned IrqXchgError = 15;
  localparam int unsigned IrqPps = 16;
  localparam int unsigned IrqRail = 17;
  localparam int unsigned IrqStepRefused = 18;
  localparam int unsigned IrqStepDone = 19;
  localparam int unsigned IrqWidth = 20;

endpackage
