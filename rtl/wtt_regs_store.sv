// =============================================================================
// wtt_regs_store.sv : configuration, status, time and step registers
// =============================================================================

module wtt_regs_store
  import wtt_pkg::*;
#(
    parameter bit          Port1En    = 1'b1,
    parameter bit          PpsEn      = 1'b1,
    parameter bit          EventsEn   = 1'b1,
    parameter int unsigned DdmtdLog2N = 14
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                 bus_store_access,
    input  logic                 bus_store_write,
    input  logic [AddrWidth-1:0] bus_store_addr,
    input  logic [         31:0] bus_store_wdata,
    output logic                 store_bus_hit,
    output logic                 store_bus_err,
    output logic [         31:0] store_bus_rdata,

    // Configuration and commands
    output wtt_cfg_t  store_all_cfg,
    output logic      regs_servo_dac_manual_load,
    output logic      regs_tb_step_valid,
    output wtt_step_t regs_tb_step,
    input  logic      tb_regs_step_done,
    input  logic      tb_regs_step_refused,
    output logic      regs_tb_slew_valid,
    output wtt_slew_t regs_tb_slew,
    input  logic      tb_regs_slew_busy,

    // Status sources
    input wtt_stamp_t                       tb_regs_now,
    input logic              [NumPorts-1:0] framer_regs_link_up,
    input wtt_ddmtd_t        [NumPorts-1:0] ddmtd_regs_result,
    input wtt_servo_status_t                servo_regs_status
);

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam int unsigned AvgLog2Raw = (DdmtdLog2N >= 15) ? 0 : 15 - DdmtdLog2N;
  localparam int unsigned AvgLog2 = (AvgLog2Raw > 7) ? 7 : AvgLog2Raw;

  localparam logic [4:0] SyncLog2Reset = 5'd17;
  localparam logic [4:0] SyncLog2Min = 5'd14;
  localparam logic [4:0] SyncLog2Max = 5'd24;
  localparam logic [31:0] XchgTimeoutReset = 32'h0008_0000;
  localparam logic [31:0] RttMaxReset = 32'd1_000_000;
  localparam wtt_link_cfg_t LinkCfgReset = '{up_run: 8'd16, err_limit: 8'd4, err_window: 8'd1};
  localparam logic [2:0] AvgLog2Reset = 3'(AvgLog2);
  localparam logic [7:0] PhaseTolReset = 8'd255;
  localparam logic [23:0] PpsWidthReset = 24'd53_333;
  localparam logic [7:0] EventEdgesReset = 8'h55;

  localparam wtt_servo_cfg_t ServoCfgReset = '{
      freq_kp: '{mant: 16'd0, shift: 5'd0},
      freq_ki: '{mant: 16'd28_000, shift: 5'd7},
      phase_kp: '{mant: 16'd47_787, shift: 5'd3},
      phase_ki: '{mant: 16'd54_613, shift: 5'd7},
      freq_thresh: 32'h0010_0000,
      freq_unlock_thresh: 32'h0080_0000,
      phase_thresh: 32'h0000_0800,
      phase_unlock_thresh: 32'h0000_4000,
      step_thresh: 32'h0003_0000,
      phase_bound: 16'd4096,
      bound_freq: 32'd429_497,
      entry_thresh: 32'h0004_0000,
      freq_lock_run: 8'd3,
      phase_lock_run: 8'd16,
      unlock_run: 8'd4,
      step_run: 8'd4,
      missed_run: 8'd8
  };

  localparam logic [31:0] Features = {20'd0, 4'(DdmtdLog2N), 5'd0, EventsEn, PpsEn, Port1En};

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic [AddrWidth-1:0] addr;
  logic                 write;
  logic                 read;
  logic [         31:0] wdata;

  assign addr  = {bus_store_addr[AddrWidth-1:2], 2'b00};
  assign write = bus_store_access && bus_store_write;
  assign read  = bus_store_access && !bus_store_write;
  assign wdata = bus_store_wdata;

  logic unused_addr;
  assign unused_addr = ^bus_store_addr[1:0];

  // calibration block of port p
  logic                 cal_hit;
  logic                 cal_port;
  logic [AddrWidth-1:0] cal_offset;
  logic                 cal_built;

  assign cal_hit    = (addr >= RegCalBase) && (addr < RegCalBase + 2 * RegCalStride)
                    && (cal_offset != 12'h01C);
  assign cal_port = addr[5];
  assign cal_offset = {7'd0, addr[4:0]};
  assign cal_built = !cal_port || Port1En;

  // ===========================================================================
  // Writable registers
  // ===========================================================================

  logic                                 servo_en_q;
  logic                                 pps_en_q;
  logic                                 events_en_q;
  logic           [     NumPorts*2-1:0] roles_q;
  logic           [                4:0] sync_log2_q;
  logic           [               31:0] xchg_timeout_q;
  logic           [               31:0] rtt_max_q;
  wtt_link_cfg_t                        link_q;
  logic           [                2:0] avg_log2_q;
  logic           [                7:0] phase_tol_q;
  wtt_calib_t     [       NumPorts-1:0] cal_shadow_q;
  wtt_calib_t     [       NumPorts-1:0] cal_active_q;
  wtt_servo_cfg_t                       servo_q;
  logic           [       DacWidth-1:0] dac_manual_q;
  logic           [               23:0] pps_width_q;
  logic           [    NumEvents*2-1:0] event_edges_q;
  logic           [       SecWidth-1:0] step_sec_q;
  logic           [StepSubsecWidth-1:0] step_sub_q;
  logic signed    [  SlewRateWidth-1:0] slew_rate_q;
  logic signed    [ SlewTotalWidth-1:0] slew_total_q;

  // write checks
  logic           [                1:0] role0_w;
  logic           [                1:0] role1_w;
  logic                                 roles_bad;
  logic                                 sync_bad;
  logic                                 step_cmd_bad;
  logic                                 step_pending_q;

  assign role0_w = wdata[1:0];
  assign role1_w = Port1En ? wdata[3:2] : 2'd0;
  assign roles_bad    = (role0_w == 2'd3) || (role1_w == 2'd3)
                      || ((role0_w == ROLE_SLAVE) && (role1_w == ROLE_SLAVE));
  assign sync_bad = (wdata[4:0] < SyncLog2Min) || (wdata[4:0] > SyncLog2Max);
  assign step_cmd_bad = (wdata[1:0] == 2'b11) || ((wdata[1:0] != 2'b00) && step_pending_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_en_q     <= 1'b0;
      pps_en_q       <= 1'b0;
      events_en_q    <= 1'b0;
      roles_q        <= '0;
      sync_log2_q    <= SyncLog2Reset;
      xchg_timeout_q <= XchgTimeoutReset;
      rtt_max_q      <= RttMaxReset;
      link_q         <= LinkCfgReset;
      avg_log2_q     <= AvgLog2Reset;
      phase_tol_q    <= PhaseTolReset;
      pps_width_q    <= PpsWidthReset;
      event_edges_q  <= EventEdgesReset;
    end else if (write) begin
      unique case (addr)
        RegCtrl: begin
          servo_en_q  <= wdata[0];
          pps_en_q    <= wdata[1] && PpsEn;
          events_en_q <= wdata[2] && EventsEn;
        end
        RegRoles: begin
          if (!roles_bad) begin
            roles_q <= {role1_w, role0_w};
          end
        end
        RegSyncCfg: begin
          if (!sync_bad) begin
            sync_log2_q <= wdata[4:0];
          end
        end
        RegXchgTimeout: xchg_timeout_q <= wdata;
        RegRttMax:      rtt_max_q <= wdata;
        RegLinkCfg: begin
          link_q.up_run     <= wdata[7:0];
          link_q.err_limit  <= wdata[15:8];
          link_q.err_window <= wdata[23:16];
        end
        RegDdmtdCfg: begin
          avg_log2_q  <= wdata[2:0];
          phase_tol_q <= wdata[15:8];
        end
        // A left-out feature keeps its reset value on every write
        RegPpsCfg: begin
          pps_width_q <= PpsEn ? wdata[23:0] : PpsWidthReset;
        end
        RegEventCfg: begin
          event_edges_q <= EventsEn ? wdata[7:0] : EventEdgesReset;
        end
        default:        ;
      endcase
    end
  end

  // gain register: [15:0] mantissa, [20:16] shift
  function automatic wtt_gain_t gain_from_word(input logic [20:0] word);
    wtt_gain_t gain;
    gain.mant  = word[15:0];
    gain.shift = word[20:16];
    return gain;
  endfunction

  function automatic logic [31:0] word_from_gain(input wtt_gain_t gain);
    return {11'd0, gain.shift, gain.mant};
  endfunction

  // servo configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servo_q      <= ServoCfgReset;
      dac_manual_q <= DacNominal;
    end else if (write) begin
      unique case (addr)
        RegFreqKp:      servo_q.freq_kp <= gain_from_word(wdata[20:0]);
        RegFreqKi:      servo_q.freq_ki <= gain_from_word(wdata[20:0]);
        RegPhaseKp:     servo_q.phase_kp <= gain_from_word(wdata[20:0]);
        RegPhaseKi:     servo_q.phase_ki <= gain_from_word(wdata[20:0]);
        RegFreqThresh:  servo_q.freq_thresh <= wdata;
        RegFreqUnlock:  servo_q.freq_unlock_thresh <= wdata;
        RegPhaseThresh: servo_q.phase_thresh <= wdata;
        RegPhaseUnlock: servo_q.phase_unlock_thresh <= wdata;
        RegStepThresh:  servo_q.step_thresh <= wdata;
        RegPhaseBound:  servo_q.phase_bound <= wdata[15:0];
        RegBoundFreq:   servo_q.bound_freq <= wdata;
        RegEntryThresh: servo_q.entry_thresh <= wdata;
        RegRuns: begin
          servo_q.freq_lock_run  <= wdata[7:0];
          servo_q.phase_lock_run <= wdata[15:8];
          servo_q.unlock_run     <= wdata[23:16];
          servo_q.step_run       <= wdata[31:24];
        end
        RegMissedRun:   servo_q.missed_run <= wdata[7:0];
        RegDacManual:   dac_manual_q <= wdata[DacWidth-1:0];
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_servo_dac_manual_load <= 1'b0;
    end else begin
      regs_servo_dac_manual_load <= write && (addr == RegDacManual);
    end
  end

  // ===========================================================================
  // Calibration shadows and commit
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_cal
    logic cal_sel;
    logic commit;

    assign cal_sel = write && cal_hit && (cal_port == p[0]) && cal_built;
    assign commit  = cal_sel && (cal_offset == CalCommit) && wdata[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cal_shadow_q[p] <= '0;
      end else if (cal_sel) begin
        unique case (cal_offset)
          CalTxFixed: cal_shadow_q[p].tx_fixed <= wdata;
          CalRxFixed: cal_shadow_q[p].rx_fixed <= wdata;
          CalAlpha: cal_shadow_q[p].alpha <= wdata;
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cal_active_q[p] <= '0;
      end else if (commit) begin
        cal_active_q[p] <= cal_shadow_q[p];
      end
    end
  end

  // ===========================================================================
  // Time snapshot
  // ===========================================================================

  wtt_stamp_t time_snap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_snap_q <= '0;
    end else if (read && addr == RegTimeSecLo) begin
      time_snap_q <= tb_regs_now;
    end
  end

  // ===========================================================================
  // Step and slew commands
  // ===========================================================================

  logic step_cmd;
  logic step_refused_q;
  logic step_done_q;

  assign step_cmd = write && (addr == RegStepCmd) && !step_cmd_bad && (wdata[1:0] != 2'b00);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sec_q <= '0;
      step_sub_q <= '0;
    end else if (write) begin
      unique case (addr)
        RegStepSecLo: step_sec_q[31:0] <= wdata;
        RegStepSecHi: step_sec_q[SecWidth-1:32] <= wdata[SecWidth-33:0];
        RegStepSubLo: step_sub_q[31:0] <= wdata;
        RegStepSubHi: step_sub_q[StepSubsecWidth-1:32] <= wdata[StepSubsecWidth-33:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_tb_step_valid <= 1'b0;
      regs_tb_step       <= '0;
      step_pending_q     <= 1'b0;
      step_refused_q     <= 1'b0;
      step_done_q        <= 1'b0;
    end else begin
      regs_tb_step_valid <= step_cmd;
      if (step_cmd) begin
        regs_tb_step.absolute <= wdata[1];
        regs_tb_step.sec      <= step_sec_q;
        regs_tb_step.subsec   <= step_sub_q;
        step_pending_q        <= 1'b1;
        step_refused_q        <= 1'b0;
        step_done_q           <= 1'b0;
      end else if (step_pending_q && tb_regs_step_done) begin
        step_pending_q <= 1'b0;
        step_done_q    <= 1'b1;
      end else if (step_pending_q && tb_regs_step_refused) begin
        step_pending_q <= 1'b0;
        step_refused_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_rate_q        <= '0;
      slew_total_q       <= '0;
      regs_tb_slew_valid <= 1'b0;
      regs_tb_slew       <= '0;
    end else begin
      regs_tb_slew_valid <= 1'b0;
      if (write && addr == RegSlewRate) begin
        slew_rate_q <= wdata[SlewRateWidth-1:0];
      end
      if (write && addr == RegSlewTotal) begin
        slew_total_q       <= wdata;
        regs_tb_slew_valid <= 1'b1;
        regs_tb_slew.rate  <= slew_rate_q;
        regs_tb_slew.total <= wdata;
      end
    end
  end

  // ===========================================================================
  // Read data and errors
  // ===========================================================================

  logic [31:0] status_word;
  logic [31:0] phase_word;
  logic [31:0] servo_state_word;

  always_comb begin
    status_word = '0;
    status_word[1:0] = framer_regs_link_up & {Port1En, 1'b1};
    status_word[3:2] = {
      ddmtd_regs_result[1].phase_valid && Port1En, ddmtd_regs_result[0].phase_valid
    };
    status_word[5:4] = {
      ddmtd_regs_result[1].freq_valid && Port1En, ddmtd_regs_result[0].freq_valid
    };
    status_word[6] = servo_regs_status.freq_lock;
    status_word[7] = servo_regs_status.phase_lock;
    status_word[8] = servo_regs_status.holdover;
    status_word[9] = servo_regs_status.rail_high;
    status_word[10] = servo_regs_status.rail_low;
    status_word[14:12] = servo_regs_status.state;
    status_word[15] = step_pending_q;
    status_word[16] = tb_regs_slew_busy;
    status_word[31:24] = tb_regs_now.epoch;
  end

  assign phase_word = {
    2'b00, Port1En ? ddmtd_regs_result[1].phase : 14'd0, 2'b00, ddmtd_regs_result[0].phase
  };
  assign servo_state_word = {
    23'd0,
    servo_regs_status.at_bound,
    servo_regs_status.rail_low,
    servo_regs_status.rail_high,
    servo_regs_status.holdover,
    servo_regs_status.phase_lock,
    servo_regs_status.freq_lock,
    servo_regs_status.state
  };

  logic              hit;
  logic              read_only;
  logic       [31:0] rdata;
  wtt_calib_t        cal_sel_shadow;
  wtt_calib_t        cal_sel_active;

  assign cal_sel_shadow = cal_built ? cal_shadow_q[cal_port] : '0;
  assign cal_sel_active = cal_built ? cal_active_q[cal_port] : '0;

  // Read-only registers of a left-out port ignore writes without error
  always_comb begin
    hit       = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    if (cal_hit) begin
      unique case (cal_offset)
        CalTxFixed: rdata = cal_sel_shadow.tx_fixed;
        CalRxFixed: rdata = cal_sel_shadow.rx_fixed;
        CalAlpha:   rdata = cal_sel_shadow.alpha;
        CalCommit:  rdata = '0;
        CalActiveTx: begin
          rdata     = cal_sel_active.tx_fixed;
          read_only = cal_built;
        end
        CalActiveRx: begin
          rdata     = cal_sel_active.rx_fixed;
          read_only = cal_built;
        end
        CalActiveAlpha: begin
          rdata     = cal_sel_active.alpha;
          read_only = cal_built;
        end
        default:    hit = 1'b0;
      endcase
    end else begin
      unique case (addr)
        RegId: {read_only, rdata} = {1'b1, IdValue};
        RegVersion: {read_only, rdata} = {1'b1, VersionValue};
        RegFeatures: {read_only, rdata} = {1'b1, Features};
        RegCtrl: rdata = {29'd0, events_en_q, pps_en_q, servo_en_q};
        RegRoles: rdata = {28'd0, roles_q};
        RegSyncCfg: rdata = {27'd0, sync_log2_q};
        RegXchgTimeout: rdata = xchg_timeout_q;
        RegRttMax: rdata = rtt_max_q;
        RegLinkCfg: rdata = {8'd0, link_q.err_window, link_q.err_limit, link_q.up_run};
        RegDdmtdCfg: rdata = {16'd0, phase_tol_q, 5'd0, avg_log2_q};
        RegStatus: {read_only, rdata} = {1'b1, status_word};
        RegPhase: {read_only, rdata} = {1'b1, phase_word};
        RegFreq0: {read_only, rdata} = {1'b1, ddmtd_regs_result[0].freq};
        RegFreq1: begin
          read_only = Port1En;
          rdata     = Port1En ? ddmtd_regs_result[1].freq : '0;
        end
        RegFreqKp: rdata = word_from_gain(servo_q.freq_kp);
        RegFreqKi: rdata = word_from_gain(servo_q.freq_ki);
        RegPhaseKp: rdata = word_from_gain(servo_q.phase_kp);
        RegPhaseKi: rdata = word_from_gain(servo_q.phase_ki);
        RegFreqThresh: rdata = servo_q.freq_thresh;
        RegFreqUnlock: rdata = servo_q.freq_unlock_thresh;
        RegPhaseThresh: rdata = servo_q.phase_thresh;
        RegPhaseUnlock: rdata = servo_q.phase_unlock_thresh;
        RegStepThresh: rdata = servo_q.step_thresh;
        RegPhaseBound: rdata = {16'd0, servo_q.phase_bound};
        RegBoundFreq: rdata = servo_q.bound_freq;
        RegEntryThresh: rdata = servo_q.entry_thresh;
        RegRuns: begin
          rdata = {
            servo_q.step_run, servo_q.unlock_run, servo_q.phase_lock_run, servo_q.freq_lock_run
          };
        end
        RegMissedRun: rdata = {24'd0, servo_q.missed_run};
        RegDacManual: rdata = {12'd0, dac_manual_q};
        RegDacWord: {read_only, rdata} = {1'b1, 12'd0, servo_regs_status.dac_word};
        RegIntegrator: {read_only, rdata} = {1'b1, servo_regs_status.integrator};
        RegServoState: {read_only, rdata} = {1'b1, servo_state_word};
        RegFreqError: {read_only, rdata} = {1'b1, servo_regs_status.freq_error};
        RegTimeSecLo: {read_only, rdata} = {1'b1, tb_regs_now.value.sec[31:0]};
        RegTimeSecHi: begin
          read_only = 1'b1;
          rdata     = {16'd0, time_snap_q.value.sec[SecWidth-1:32]};
        end
        RegTimeNs: {read_only, rdata} = {1'b1, 2'd0, time_snap_q.value.ns};
        RegTimeFrac: begin
          read_only = 1'b1;
          rdata     = {8'd0, time_snap_q.epoch, time_snap_q.value.frac};
        end
        RegStepSecLo: rdata = step_sec_q[31:0];
        RegStepSecHi: rdata = {16'd0, step_sec_q[SecWidth-1:32]};
        RegStepSubLo: rdata = step_sub_q[31:0];
        RegStepSubHi: rdata = {17'd0, step_sub_q[StepSubsecWidth-1:32]};
        RegStepCmd: rdata = {29'd0, step_done_q, step_refused_q, step_pending_q};
        RegSlewRate: rdata = {{(32 - SlewRateWidth) {slew_rate_q[SlewRateWidth-1]}}, slew_rate_q};
        RegSlewTotal: rdata = slew_total_q;
        RegPpsCfg: rdata = PpsEn ? {8'd0, pps_width_q} : '0;
        RegEventCfg: rdata = EventsEn ? {24'd0, event_edges_q} : '0;
        default: hit = 1'b0;
      endcase
    end
  end

  logic err;

  assign err = bus_store_write && (read_only
             || (addr == RegRoles && roles_bad)
             || (addr == RegSyncCfg && sync_bad)
             || (addr == RegStepCmd && step_cmd_bad));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_bus_hit   <= 1'b0;
      store_bus_err   <= 1'b0;
      store_bus_rdata <= '0;
    end else if (bus_store_access) begin
      store_bus_hit   <= hit;
      store_bus_err   <= hit && err;
      store_bus_rdata <= bus_store_write ? '0 : rdata;
    end
  end

  // ===========================================================================
  // Configuration out
  // ===========================================================================

  always_comb begin
    store_all_cfg                 = '0;
    store_all_cfg.servo_en        = servo_en_q;
    store_all_cfg.pps_en          = pps_en_q;
    store_all_cfg.events_en       = events_en_q;
    store_all_cfg.roles           = roles_q;
    store_all_cfg.sync_log2       = sync_log2_q;
    store_all_cfg.xchg_timeout    = xchg_timeout_q;
    store_all_cfg.rtt_max         = rtt_max_q;
    store_all_cfg.link            = link_q;
    store_all_cfg.ddmtd_avg_log2  = avg_log2_q;
    store_all_cfg.ddmtd_phase_tol = phase_tol_q;
    store_all_cfg.calib           = cal_active_q;
    store_all_cfg.servo           = servo_q;
    store_all_cfg.dac_manual      = dac_manual_q;
    store_all_cfg.pps_width       = pps_width_q;
    store_all_cfg.event_edges     = event_edges_q;
  end

endmodule
