// =============================================================================
// wtt_tb_lib.svh : testbench checks, link access and bring-up
// =============================================================================

  localparam longint CharFs = 937500;
  localparam longint PeriodFs = 1875000;
  localparam real LsbPerPs = 65.536;
  localparam int unsigned CountExchangeOk = 0;
  localparam int unsigned CountRespDrop = 1;
  localparam int unsigned CountFreed = 2;
  localparam int unsigned CountSlotReuse = 3;
  localparam int unsigned CountRttBad = 4;
  localparam int unsigned CountEpochBad = 5;
  localparam int unsigned CountTimeout = 6;
  localparam int unsigned CountUnknownSeq = 7;
  localparam int unsigned CountEventDrop = 8;
  localparam int unsigned CountMsgBad = 9;
  localparam int unsigned CountCodeError = 10;
  localparam int unsigned CountLinkDown = 11;
  localparam int unsigned NumCounts = 12;

  // ===========================================================================
  // Run state
  // ===========================================================================

  string       test_name;
  int unsigned seed;
  int unsigned errors;
  longint      watchdog_cycles;
  int unsigned xport;
  bit          check_truth;
  real         tol_arrival_ps;
  real         tol_offset_ps;
  logic [31:0] rtt_max_ns;
  logic [31:0] xchg_timeout_cycles;
  int          ddmtd_avg_log2;
  wtt_calib_t  cal_m       [NumPorts];
  wtt_calib_t  cal_s       [NumPorts];

  // Records
  int unsigned recs_seen;
  int unsigned recs_exact;
  int unsigned recs_coarse;
  int unsigned recs_truth;
  real         max_err_t2_ps;
  real         max_err_t4_ps;
  real         max_err_off_ps;
  wtt_xrec_t   recs          [$];
  real         truth_t2_ps   [$];
  real         truth_t4_ps   [$];
  longint      truth_sync_fs [$];
  int unsigned truth_slip_s  [$];
  int unsigned truth_slip_m  [$];
  int unsigned rec_count_of  [int];

  initial begin
    errors              = 0;
    watchdog_cycles     = 2_000_000;
    xport               = 0;
    check_truth         = 1'b1;
    tol_arrival_ps      = 30.0;
    tol_offset_ps       = 50.0;
    rtt_max_ns          = 32'd1_000_000;
    xchg_timeout_cycles = 32'd65536;
    ddmtd_avg_log2      = (Log2N <= 10) ? 3 : -1;
    recs_seen           = 0;
    recs_exact          = 0;
    recs_coarse         = 0;
    recs_truth          = 0;
    max_err_t2_ps       = 0.0;
    max_err_t4_ps       = 0.0;
    max_err_off_ps      = 0.0;
    for (int p = 0; p < NumPorts; p++) begin
      cal_m[p] = '0;
      cal_s[p] = '0;
    end
  end

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("%0t ERROR: %s", $time, msg);
  endfunction

  function automatic void expect_true(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  function automatic real absr(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic logic [31:0] fs_to_lsb(longint fs);
    return 32'(longint'(real'(fs) * 0.065536 + 0.5));
  endfunction

  // Watchdog on master clock cycles
  always @(posedge clk_m) begin
    if (u_m.cycles > watchdog_cycles) begin
      $display("TEST %s SEED %0d FAIL (watchdog at %0d cycles)", test_name, seed, u_m.cycles);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Link access by id: 2 x port + direction (0 master to slave, 1 back)
  // ===========================================================================

  function automatic bit lk_rx_mark(int unsigned id, int key, output longint fs,
                                    output int unsigned bitslip);
    fs = 0;
    bitslip = 0;
    case (id)
      0: if (g_link[0].u_ms.rx_mark_fs.exists(key)) begin
        fs = g_link[0].u_ms.rx_mark_fs[key];
        bitslip = g_link[0].u_ms.rx_mark_bitslip[key];
        return 1'b1;
      end
      1: if (g_link[0].u_sm.rx_mark_fs.exists(key)) begin
        fs = g_link[0].u_sm.rx_mark_fs[key];
        bitslip = g_link[0].u_sm.rx_mark_bitslip[key];
        return 1'b1;
      end
      2: if (g_link[1].u_ms.rx_mark_fs.exists(key)) begin
        fs = g_link[1].u_ms.rx_mark_fs[key];
        bitslip = g_link[1].u_ms.rx_mark_bitslip[key];
        return 1'b1;
      end
      3: if (g_link[1].u_sm.rx_mark_fs.exists(key)) begin
        fs = g_link[1].u_sm.rx_mark_fs[key];
        bitslip = g_link[1].u_sm.rx_mark_bitslip[key];
        return 1'b1;
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  function automatic bit lk_tx_mark(int unsigned id, int key, output longint fs,
                                    output wtt_stamp_t stamp);
    fs = 0;
    stamp = '0;
    case (id)
      0: if (g_link[0].u_ms.tx_mark_fs.exists(key)) begin
        fs = g_link[0].u_ms.tx_mark_fs[key];
        stamp = g_link[0].u_ms.tx_mark_stamp[key];
        return 1'b1;
      end
      1: if (g_link[0].u_sm.tx_mark_fs.exists(key)) begin
        fs = g_link[0].u_sm.tx_mark_fs[key];
        stamp = g_link[0].u_sm.tx_mark_stamp[key];
        return 1'b1;
      end
      2: if (g_link[1].u_ms.tx_mark_fs.exists(key)) begin
        fs = g_link[1].u_ms.tx_mark_fs[key];
        stamp = g_link[1].u_ms.tx_mark_stamp[key];
        return 1'b1;
      end
      3: if (g_link[1].u_sm.tx_mark_fs.exists(key)) begin
        fs = g_link[1].u_sm.tx_mark_fs[key];
        stamp = g_link[1].u_sm.tx_mark_stamp[key];
        return 1'b1;
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  function automatic void lk_set(int unsigned id, longint tx_lat, longint rx_lat, longint fiber);
    case (id)
      0: begin
        g_link[0].u_ms.pcs_tx_lat_fs = tx_lat;
        g_link[0].u_ms.pcs_rx_lat_fs = rx_lat;
        g_link[0].u_ms.fiber_fs = fiber;
      end
      1: begin
        g_link[0].u_sm.pcs_tx_lat_fs = tx_lat;
        g_link[0].u_sm.pcs_rx_lat_fs = rx_lat;
        g_link[0].u_sm.fiber_fs = fiber;
      end
      2: begin
        g_link[1].u_ms.pcs_tx_lat_fs = tx_lat;
        g_link[1].u_ms.pcs_rx_lat_fs = rx_lat;
        g_link[1].u_ms.fiber_fs = fiber;
      end
      3: begin
        g_link[1].u_sm.pcs_tx_lat_fs = tx_lat;
        g_link[1].u_sm.pcs_rx_lat_fs = rx_lat;
        g_link[1].u_sm.fiber_fs = fiber;
      end
      default: ;
    endcase
  endfunction

  function automatic void lk_get(int unsigned id, output longint tx_lat, output longint rx_lat,
                                 output longint fiber);
    case (id)
      0: begin
        tx_lat = g_link[0].u_ms.pcs_tx_lat_fs;
        rx_lat = g_link[0].u_ms.pcs_rx_lat_fs;
        fiber = g_link[0].u_ms.fiber_fs;
      end
      1: begin
        tx_lat = g_link[0].u_sm.pcs_tx_lat_fs;
        rx_lat = g_link[0].u_sm.pcs_rx_lat_fs;
        fiber = g_link[0].u_sm.fiber_fs;
      end
      2: begin
        tx_lat = g_link[1].u_ms.pcs_tx_lat_fs;
        rx_lat = g_link[1].u_ms.pcs_rx_lat_fs;
        fiber = g_link[1].u_ms.fiber_fs;
      end
      default: begin
        tx_lat = g_link[1].u_sm.pcs_tx_lat_fs;
        rx_lat = g_link[1].u_sm.pcs_rx_lat_fs;
        fiber = g_link[1].u_sm.fiber_fs;
      end
    endcase
  endfunction

  task automatic lk_realign(int unsigned id, int unsigned hold, int b = -1, int par = -1);
    /*verilator no_inline_task*/
    case (id)
      0: g_link[0].u_ms.realign(hold, b, par);
      1: g_link[0].u_sm.realign(hold, b, par);
      2: g_link[1].u_ms.realign(hold, b, par);
      3: g_link[1].u_sm.realign(hold, b, par);
      default: ;
    endcase
  endtask

  function automatic void lk_set_slip(int unsigned id, int unsigned b, int unsigned par);
    case (id)
      0: begin
        g_link[0].u_ms.bitslip = b;
        g_link[0].u_ms.parity = par;
      end
      1: begin
        g_link[0].u_sm.bitslip = b;
        g_link[0].u_sm.parity = par;
      end
      2: begin
        g_link[1].u_ms.bitslip = b;
        g_link[1].u_ms.parity = par;
      end
      3: begin
        g_link[1].u_sm.bitslip = b;
        g_link[1].u_sm.parity = par;
      end
      default: ;
    endcase
  endfunction

  // Fault arming: 0 drop message, 1 bad CRC, 2 new sequence number, 3 marker code
  // error, 4 message code error, 5 follow-up behind SYNC, 6 fill word code errors
  function automatic void lk_arm(int unsigned id, int unsigned what, wtt_kind_e kind,
                                 int unsigned count = 1, longint tx_fixed = 0);
    case (id)
      0: case (what)
        0: g_link[0].u_ms.drop_msg_arm[kind] = 1'b1;
        1: g_link[0].u_ms.corrupt_msg_arm[kind] = 1'b1;
        2: g_link[0].u_ms.reseq_msg_arm[kind] = 1'b1;
        3: g_link[0].u_ms.code_err_mark_arm[kind] = 1'b1;
        4: g_link[0].u_ms.code_err_msg_arm[kind] = 1'b1;
        5: begin
          g_link[0].u_ms.fu_tx_fixed = tx_fixed;
          g_link[0].u_ms.fu_inject_arm = 1'b1;
        end
        default: g_link[0].u_ms.idle_err_count = count;
      endcase
      1: case (what)
        0: g_link[0].u_sm.drop_msg_arm[kind] = 1'b1;
        1: g_link[0].u_sm.corrupt_msg_arm[kind] = 1'b1;
        2: g_link[0].u_sm.reseq_msg_arm[kind] = 1'b1;
        3: g_link[0].u_sm.code_err_mark_arm[kind] = 1'b1;
        4: g_link[0].u_sm.code_err_msg_arm[kind] = 1'b1;
        5: begin
          g_link[0].u_sm.fu_tx_fixed = tx_fixed;
          g_link[0].u_sm.fu_inject_arm = 1'b1;
        end
        default: g_link[0].u_sm.idle_err_count = count;
      endcase
      2: case (what)
        0: g_link[1].u_ms.drop_msg_arm[kind] = 1'b1;
        1: g_link[1].u_ms.corrupt_msg_arm[kind] = 1'b1;
        2: g_link[1].u_ms.reseq_msg_arm[kind] = 1'b1;
        3: g_link[1].u_ms.code_err_mark_arm[kind] = 1'b1;
        4: g_link[1].u_ms.code_err_msg_arm[kind] = 1'b1;
        5: begin
          g_link[1].u_ms.fu_tx_fixed = tx_fixed;
          g_link[1].u_ms.fu_inject_arm = 1'b1;
        end
        default: g_link[1].u_ms.idle_err_count = count;
      endcase
      3: case (what)
        0: g_link[1].u_sm.drop_msg_arm[kind] = 1'b1;
        1: g_link[1].u_sm.corrupt_msg_arm[kind] = 1'b1;
        2: g_link[1].u_sm.reseq_msg_arm[kind] = 1'b1;
        3: g_link[1].u_sm.code_err_mark_arm[kind] = 1'b1;
        4: g_link[1].u_sm.code_err_msg_arm[kind] = 1'b1;
        5: begin
          g_link[1].u_sm.fu_tx_fixed = tx_fixed;
          g_link[1].u_sm.fu_inject_arm = 1'b1;
        end
        default: g_link[1].u_sm.idle_err_count = count;
      endcase
      default: ;
    endcase
  endfunction

  // Link statistics: 0 follow-ups injected, 1 injections failed, 2 dropped,
  // 3 corrupted, 4 renumbered, 5 code errors placed, 6 markers received,
  // 7 markers sent, 8 last rx rising edge (fs), 9 last marker key received,
  // 10 last marker key sent, 11 sequence number of the last edited message
  function automatic longint lk_stat(int unsigned id, int unsigned what);
    case (id)
      0: case (what)
        0: return g_link[0].u_ms.fu_injected;
        1: return g_link[0].u_ms.fu_inject_failed;
        2: return g_link[0].u_ms.msgs_dropped;
        3: return g_link[0].u_ms.msgs_corrupted;
        4: return g_link[0].u_ms.msgs_reseq;
        5: return g_link[0].u_ms.marks_errored;
        6: return g_link[0].u_ms.rx_markers;
        7: return g_link[0].u_ms.tx_markers;
        9: return g_link[0].u_ms.last_rx_key;
        10: return g_link[0].u_ms.last_tx_key;
        11: return g_link[0].u_ms.last_edit_seq;
        default: return g_link[0].u_ms.last_rx_rise_fs;
      endcase
      1: case (what)
        0: return g_link[0].u_sm.fu_injected;
        1: return g_link[0].u_sm.fu_inject_failed;
        2: return g_link[0].u_sm.msgs_dropped;
        3: return g_link[0].u_sm.msgs_corrupted;
        4: return g_link[0].u_sm.msgs_reseq;
        5: return g_link[0].u_sm.marks_errored;
        6: return g_link[0].u_sm.rx_markers;
        7: return g_link[0].u_sm.tx_markers;
        9: return g_link[0].u_sm.last_rx_key;
        10: return g_link[0].u_sm.last_tx_key;
        11: return g_link[0].u_sm.last_edit_seq;
        default: return g_link[0].u_sm.last_rx_rise_fs;
      endcase
      2: case (what)
        0: return g_link[1].u_ms.fu_injected;
        1: return g_link[1].u_ms.fu_inject_failed;
        2: return g_link[1].u_ms.msgs_dropped;
        3: return g_link[1].u_ms.msgs_corrupted;
        4: return g_link[1].u_ms.msgs_reseq;
        5: return g_link[1].u_ms.marks_errored;
        6: return g_link[1].u_ms.rx_markers;
        7: return g_link[1].u_ms.tx_markers;
        9: return g_link[1].u_ms.last_rx_key;
        10: return g_link[1].u_ms.last_tx_key;
        11: return g_link[1].u_ms.last_edit_seq;
        default: return g_link[1].u_ms.last_rx_rise_fs;
      endcase
      default: case (what)
        0: return g_link[1].u_sm.fu_injected;
        1: return g_link[1].u_sm.fu_inject_failed;
        2: return g_link[1].u_sm.msgs_dropped;
        3: return g_link[1].u_sm.msgs_corrupted;
        4: return g_link[1].u_sm.msgs_reseq;
        5: return g_link[1].u_sm.marks_errored;
        6: return g_link[1].u_sm.rx_markers;
        7: return g_link[1].u_sm.tx_markers;
        9: return g_link[1].u_sm.last_rx_key;
        10: return g_link[1].u_sm.last_tx_key;
        11: return g_link[1].u_sm.last_edit_seq;
        default: return g_link[1].u_sm.last_rx_rise_fs;
      endcase
    endcase
  endfunction

  // Traffic by id: 0 master to slave, 1 back, on port 0; 2 and 3 on port 1
  function automatic void tr_set(int unsigned id, int unsigned permille, bit fixed_max,
                                 int unsigned gap = 1);
    case (id)
      0: begin
        g_link[0].u_tr_ms.frame_permille = permille;
        g_link[0].u_tr_ms.frame_fixed_max = fixed_max;
        g_link[0].u_tr_ms.gap_words = gap;
      end
      1: begin
        g_link[0].u_tr_sm.frame_permille = permille;
        g_link[0].u_tr_sm.frame_fixed_max = fixed_max;
        g_link[0].u_tr_sm.gap_words = gap;
      end
      2: begin
        g_link[1].u_tr_ms.frame_permille = permille;
        g_link[1].u_tr_ms.frame_fixed_max = fixed_max;
        g_link[1].u_tr_ms.gap_words = gap;
      end
      default: begin
        g_link[1].u_tr_sm.frame_permille = permille;
        g_link[1].u_tr_sm.frame_fixed_max = fixed_max;
        g_link[1].u_tr_sm.gap_words = gap;
      end
    endcase
  endfunction

  // 0 frames sent, 1 frames checked, 2 words checked, 3 mismatches
  function automatic int unsigned tr_stat(int unsigned id, int unsigned what);
    case (id)
      0: case (what)
        0: return g_link[0].u_tr_ms.frames_sent;
        1: return g_link[0].u_tr_ms.frames_checked;
        2: return g_link[0].u_tr_ms.words_checked;
        default: return g_link[0].u_tr_ms.mismatches;
      endcase
      1: case (what)
        0: return g_link[0].u_tr_sm.frames_sent;
        1: return g_link[0].u_tr_sm.frames_checked;
        2: return g_link[0].u_tr_sm.words_checked;
        default: return g_link[0].u_tr_sm.mismatches;
      endcase
      2: case (what)
        0: return g_link[1].u_tr_ms.frames_sent;
        1: return g_link[1].u_tr_ms.frames_checked;
        2: return g_link[1].u_tr_ms.words_checked;
        default: return g_link[1].u_tr_ms.mismatches;
      endcase
      default: case (what)
        0: return g_link[1].u_tr_sm.frames_sent;
        1: return g_link[1].u_tr_sm.frames_checked;
        2: return g_link[1].u_tr_sm.words_checked;
        default: return g_link[1].u_tr_sm.mismatches;
      endcase
    endcase
  endfunction

  // ===========================================================================
  // True time
  // ===========================================================================

  // Slave time minus master time at one instant, in LSB
  function automatic real true_offset_lsb(longint t_fs);
    wide_t base_m;
    wide_t base_s;
    real   frac_m;
    real   frac_s;
    void'(u_m.u_true.true_at(t_fs, base_m, frac_m));
    void'(u_s.u_true.true_at(t_fs, base_s, frac_s));
    return real'(base_s - base_m) + frac_s - frac_m;
  endfunction

  // Rx clock phase against the local clock, fraction of a period
  function automatic real rx_phase(bit slave_side, longint rx_rise_fs);
    longint local_fs;
    real    phase;
    if (slave_side) local_fs = u_s.u_true.edge_before(rx_rise_fs);
    else local_fs = u_m.u_true.edge_before(rx_rise_fs);
    phase = real'(rx_rise_fs - local_fs) / real'(PeriodFs);
    while (phase >= 1.0) phase -= 1.0;
    return phase;
  endfunction

  // ===========================================================================
  // Exchange records: reference model and true times
  // ===========================================================================

  function automatic void truth_check(wtt_xrec_t r);
    int          key_sync;
    int          key_req;
    longint      fs;
    longint      sync_rx_fs;
    int unsigned b;
    int unsigned b_sync;
    wtt_stamp_t  stamp;
    wtt_stamp_t  link_stamp;
    wtt_time_t   expect_t1;
    wide_t       base;
    real         frac;
    real         err_t2;
    real         err_t4;
    real         err_off;
    real         drift_ps;
    longint      tx_lat;
    longint      rx_lat;
    longint      fiber;
    wide_t       off_wide;
    wide_t       base_m;
    wide_t       base_s;
    real         frac_m;
    real         frac_s;
    key_sync = int'(KIND_SYNC) * 65536 + int'(r.seq);
    key_req  = int'(KIND_DELAY_REQ) * 65536 + int'(r.seq);

    // t1: SYNC transmit edge plus the master's tx_fixed
    if (!lk_tx_mark(2 * xport, key_sync, fs, link_stamp)) begin
      fail($sformatf("record seq %0d: no SYNC was sent with it", r.seq));
      return;
    end
    if (!u_m.u_true.stamp_at_edge(fs, stamp)) begin
      fail($sformatf("record seq %0d: SYNC edge not in history", r.seq));
      return;
    end
    if (stamp != link_stamp) fail("testbench: link and monitor disagree on T(m)");
    expect_t1 = add_lsb(stamp.value, wide_t'(cal_m[xport].tx_fixed));
    if (r.t1 != expect_t1 || r.remote_epoch != stamp.epoch) begin
      fail($sformatf("record seq %0d: t1 %0d epoch %0d, expected %0d epoch %0d", r.seq,
                     to_lsb(r.t1), r.remote_epoch, to_lsb(expect_t1), stamp.epoch));
    end

    // t3: DELAY_REQ transmit edge
    if (!lk_tx_mark(2 * xport + 1, key_req, fs, link_stamp) ||
        !u_s.u_true.stamp_at_edge(fs, stamp)) begin
      fail($sformatf("record seq %0d: no DELAY_REQ was sent with it", r.seq));
      return;
    end
    if (r.t3 != stamp.value || r.local_epoch != stamp.epoch) begin
      fail($sformatf("record seq %0d: t3 %0d epoch %0d, expected %0d epoch %0d", r.seq,
                     to_lsb(r.t3), r.local_epoch, to_lsb(stamp.value), stamp.epoch));
    end
    if (r.coarse) return;

    // t2: true arrival of the SYNC at the slave
    if (!lk_rx_mark(2 * xport, key_sync, sync_rx_fs, b)) begin
      fail($sformatf("record seq %0d: SYNC never arrived", r.seq));
      return;
    end
    b_sync = b;
    void'(u_s.u_true.true_at_epoch(sync_rx_fs, r.local_epoch, base, frac));
    err_t2 = (real'(to_lsb(r.t2) - base) - frac) / LsbPerPs;

    // t4: true arrival of the DELAY_REQ at the master, less its rx_fixed
    if (!lk_rx_mark(2 * xport + 1, key_req, fs, b)) begin
      fail($sformatf("record seq %0d: DELAY_REQ never arrived", r.seq));
      return;
    end
    void'(u_m.u_true.true_at_epoch(fs, r.remote_epoch, base, frac));
    err_t4 = (real'(to_lsb(r.t4) + wide_t'(cal_m[xport].rx_fixed) - base) - frac) / LsbPerPs;

    // Offset: slave minus master at the SYNC's arrival from the fiber
    lk_get(2 * xport, tx_lat, rx_lat, fiber);
    fs = sync_rx_fs - CharFs - rx_lat;
    void'(u_m.u_true.true_at_epoch(fs, r.remote_epoch, base_m, frac_m));
    void'(u_s.u_true.true_at_epoch(fs, r.local_epoch, base_s, frac_s));
    off_wide = wide_t'(r.offset_sec) * LsbPerSecWide + wide_t'(r.offset_subsec);
    err_off = (real'(off_wide - (base_s - base_m)) - (frac_s - frac_m)) / LsbPerPs;

    recs_truth++;
    truth_t2_ps.push_back(err_t2);
    truth_t4_ps.push_back(err_t4);
    truth_sync_fs.push_back(sync_rx_fs);
    truth_slip_s.push_back(b_sync);
    truth_slip_m.push_back(b);
    if (absr(err_t2) > max_err_t2_ps) max_err_t2_ps = absr(err_t2);
    if (absr(err_t4) > max_err_t4_ps) max_err_t4_ps = absr(err_t4);
    if (absr(err_off) > max_err_off_ps) max_err_off_ps = absr(err_off);
    // The averaged phase is up to a window and its latency old, so a frequency
    // difference between the nodes adds its drift over that age
    drift_ps = absr(u_s.u_vcxo.ppm_now - u_m.u_vcxo.ppm_now) * 1.0e-6 *
        real'((2 ** (ddmtd_avg_log2 < 0 ? 1 : ddmtd_avg_log2) * 2 + 2) * ((1 << Log2N) + 1)) *
        real'(PeriodFs) / 1000.0;
    if (absr(err_t2) > tol_arrival_ps + drift_ps) begin
      fail($sformatf("record seq %0d: t2 is %.1f ps from the true SYNC arrival", r.seq, err_t2));
    end
    if (absr(err_t4) > tol_arrival_ps + drift_ps) begin
      fail($sformatf("record seq %0d: t4 is %.1f ps from the true DELAY_REQ arrival", r.seq,
                     err_t4));
    end
    if (absr(err_off) > tol_offset_ps + drift_ps) begin
      fail($sformatf("record seq %0d: offset is %.1f ps from the true offset", r.seq, err_off));
    end
  endfunction

  function automatic void check_record(wtt_xrec_t r);
    ref_result_t e;
    longint      d_delay;
    longint      d_offset;
    recs_seen++;
    recs.push_back(r);
    if (recs.size() > 4096) void'(recs.pop_front());
    rec_count_of[int'(r.seq)] = rec_count_of.exists(int'(r.seq)) ?
        rec_count_of[int'(r.seq)] + 1 : 1;
    if (r.coarse) recs_coarse++;

    e = compute(r.t1, r.t2, r.t3, r.t4, cal_s[xport], rtt_max_ns);
    if (e.rtt_bad) begin
      fail($sformatf("record seq %0d published, the reference discards it (rtt %0d)", r.seq,
                     e.rtt));
      return;
    end
    d_delay  = r.delay - e.delay;
    d_offset = r.offset - e.offset;
    if (r.rtt != e.rtt) fail($sformatf("record seq %0d: rtt %0d, expected %0d", r.seq, r.rtt,
                                       e.rtt));
    if (d_delay > 1 || d_delay < -1) begin
      fail($sformatf("record seq %0d: delay %0d, expected %0d", r.seq, r.delay, e.delay));
    end
    if (d_offset > 1 || d_offset < -1) begin
      fail($sformatf("record seq %0d: offset %0d, expected %0d", r.seq, r.offset, e.offset));
    end
    if (r.offset_wide != e.offset_wide || r.offset_sec != e.offset_sec ||
        r.offset_subsec != e.offset_subsec) begin
      fail($sformatf("record seq %0d: offset pair %0d s %0d wide %0d, expected %0d s %0d wide %0d",
                     r.seq, r.offset_sec, r.offset_subsec, r.offset_wide, e.offset_sec,
                     e.offset_subsec, e.offset_wide));
    end
    if (d_delay == 0 && d_offset == 0) recs_exact++;
    if (check_truth) truth_check(r);
  endfunction

  // A DELAY_REQ's 8-bit number is extended from the SYNCs sent the other way
  always @(posedge clk_s) begin
    g_link[0].u_sm.peer_sync16 = g_link[0].u_ms.last_sync16;
    g_link[0].u_ms.peer_sync16 = g_link[0].u_sm.last_sync16;
    g_link[1].u_sm.peer_sync16 = g_link[1].u_ms.last_sync16;
    g_link[1].u_ms.peer_sync16 = g_link[1].u_sm.last_sync16;
  end

  // Records count only while the node's clock domain is out of reset
  always @(posedge clk_s) begin
    if (u_s.rec_valid && u_s.rst_n) check_record(u_s.rec);
  end

  always @(posedge clk_m) begin
    if (u_m.rec_valid && u_m.rst_n) fail("the master node published an exchange record");
  end

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  function automatic void lk_enable(int unsigned id, bit on);
    case (id)
      0: begin
        g_link[0].u_ms.enabled = on;
        g_link[0].u_tr_ms.enabled = on;
      end
      1: begin
        g_link[0].u_sm.enabled = on;
        g_link[0].u_tr_sm.enabled = on;
      end
      2: begin
        g_link[1].u_ms.enabled = on;
        g_link[1].u_tr_ms.enabled = on;
      end
      default: begin
        g_link[1].u_sm.enabled = on;
        g_link[1].u_tr_sm.enabled = on;
      end
    endcase
  endfunction

  // Random PCS latencies on every link, fibers on the exchange port, the
  // other port's links stopped unless all_ports
  task automatic setup_links(int unsigned port, longint fiber_ms_fs, longint fiber_sm_fs,
                             bit all_ports = 1'b0);
    /*verilator no_inline_task*/
    for (int unsigned id = 0; id < 2 * NumPorts; id++) begin
      longint fiber;
      lk_enable(id, all_ports || (id / 2 == port));
      fiber = (id == 2 * port) ? fiber_ms_fs : (id == 2 * port + 1) ? fiber_sm_fs : 500_000_000;
      lk_set(id, 15_000_000 + longint'($urandom % 25_000_000),
             15_000_000 + longint'($urandom % 25_000_000), fiber);
      lk_set_slip(id, $urandom % 20, $urandom % 2);
    end
  endtask

  // Calibration that matches the modeled link
  task automatic calib_from_links(int unsigned port);
    /*verilator no_inline_task*/
    longint tx_ms;
    longint rx_ms;
    longint fiber_ms;
    longint tx_sm;
    longint rx_sm;
    longint fiber_sm;
    real    alpha;
    lk_get(2 * port, tx_ms, rx_ms, fiber_ms);
    lk_get(2 * port + 1, tx_sm, rx_sm, fiber_sm);
    cal_m[port].tx_fixed = fs_to_lsb(tx_ms);
    cal_m[port].rx_fixed = fs_to_lsb(CharFs + rx_sm);
    cal_s[port].tx_fixed = fs_to_lsb(tx_sm);
    cal_s[port].rx_fixed = fs_to_lsb(CharFs + rx_ms);
    alpha = (fiber_sm == 0) ? 0.0 : real'(fiber_ms) / real'(fiber_sm) - 1.0;
    cal_s[port].alpha = 32'(longint'(alpha * 4294967296.0));
    cal_m[port].alpha = cal_s[port].alpha;
  endtask

  task automatic release_resets();
    /*verilator no_inline_task*/
    repeat (5) @(posedge clk_m);
    u_m.presetn = 1'b1;
    u_s.presetn = 1'b1;
    u_m.rst_n = 1'b1;
    u_s.rst_n = 1'b1;
    u_m.dmtd_rst_n = 1'b1;
    u_s.dmtd_rst_n = 1'b1;
    u_m.rx_rst_n = '1;
    u_s.rx_rst_n = '1;

    // The bus answers with PSLVERR for a few pclk cycles after the core reset ends
    repeat (40) @(posedge u_m.pclk);
  endtask

  task automatic configure_node(bit slave_node, int unsigned port);
    /*verilator no_inline_task*/
    wtt_role_e  roles[NumPorts];
    logic       err;
    wtt_calib_t cal;
    for (int p = 0; p < NumPorts; p++) roles[p] = ROLE_DISABLED;
    roles[port] = slave_node ? ROLE_SLAVE : ROLE_MASTER;
    cal = slave_node ? cal_s[port] : cal_m[port];
    if (slave_node) begin
      u_s.u_apb.tt_set_calib(port, cal.tx_fixed, cal.rx_fixed, cal.alpha);
      u_s.u_apb.wr(RegSyncCfg, 32'd14);
      u_s.u_apb.wr(RegXchgTimeout, xchg_timeout_cycles);
      u_s.u_apb.wr(RegRttMax, rtt_max_ns);
      if (ddmtd_avg_log2 >= 0) u_s.u_apb.wr(RegDdmtdCfg, {16'h0, 8'd255, 8'(ddmtd_avg_log2)});
      u_s.u_apb.tt_set_roles(roles[0], roles[1], err);
    end else begin
      u_m.u_apb.tt_set_calib(port, cal.tx_fixed, cal.rx_fixed, cal.alpha);
      u_m.u_apb.wr(RegSyncCfg, 32'd14);
      u_m.u_apb.wr(RegXchgTimeout, xchg_timeout_cycles);
      u_m.u_apb.wr(RegRttMax, rtt_max_ns);
      if (ddmtd_avg_log2 >= 0) u_m.u_apb.wr(RegDdmtdCfg, {16'h0, 8'd255, 8'(ddmtd_avg_log2)});
      u_m.u_apb.tt_set_roles(roles[0], roles[1], err);
    end
    if (err) fail($sformatf("role write on the %s node gave PSLVERR",
                            slave_node ? "slave" : "master"));
  endtask

  task automatic wait_link(int unsigned port, longint limit_cycles);
    /*verilator no_inline_task*/
    longint start;
    start = u_m.cycles;
    while (!(user_rx_link_up_s[port] && user_rx_link_up_m[port])) begin
      @(posedge clk_m);
      if (u_m.cycles - start > limit_cycles) begin
        fail($sformatf("link on port %0d not up after %0d cycles", port, limit_cycles));
        return;
      end
    end
  endtask

  task automatic wait_phase_valid(int unsigned port, longint limit_cycles);
    /*verilator no_inline_task*/
    logic [31:0] status_m;
    logic [31:0] status_s;
    longint      start;
    start = u_m.cycles;
    forever begin
      u_m.u_apb.rd(RegStatus, status_m);
      u_s.u_apb.rd(RegStatus, status_s);
      if (status_m[2+port] && status_s[2+port]) return;
      if (u_m.cycles - start > limit_cycles) begin
        fail($sformatf("DDMTD phase on port %0d not valid after %0d cycles (STATUS %h / %h)",
                       port, limit_cycles, status_m, status_s));
        return;
      end
      repeat (100) @(posedge clk_m);
    end
  endtask

  task automatic wait_recs(int unsigned count, longint limit_cycles);
    /*verilator no_inline_task*/
    int unsigned target;
    longint      start;
    target = recs_seen + count;
    start = u_m.cycles;
    while (recs_seen < target) begin
      @(posedge clk_m);
      if (u_m.cycles - start > limit_cycles) begin
        fail($sformatf("%0d exchange records expected within %0d cycles, %0d seen", count,
                       limit_cycles, count - (target - recs_seen)));
        return;
      end
    end
  endtask

  // Wait for count records that pass through the true-time checks
  task automatic wait_truth(int unsigned count, longint limit_cycles);
    /*verilator no_inline_task*/
    int unsigned target;
    longint      start;
    target = recs_truth + count;
    start = u_m.cycles;
    while (recs_truth < target) begin
      @(posedge clk_m);
      if (u_m.cycles - start > limit_cycles) begin
        fail($sformatf("%0d fine exchange records expected within %0d cycles", count,
                       limit_cycles));
        return;
      end
    end
  endtask

  task automatic bring_up(int unsigned port, longint fiber_ms_fs, longint fiber_sm_fs);
    /*verilator no_inline_task*/
    xport = port;
    setup_links(port, fiber_ms_fs, fiber_sm_fs);
    calib_from_links(port);
    release_resets();
    configure_node(1'b0, port);
    configure_node(1'b1, port);
    wait_link(port, 200_000);
  endtask

  task automatic read_counts(bit slave_node, int unsigned port, output int unsigned c[NumCounts]);
    /*verilator no_inline_task*/
    logic [31:0] value;
    for (int unsigned j = 0; j < NumCounts; j++) begin
      if (slave_node) u_s.u_apb.read_count(port, j, value);
      else u_m.u_apb.read_count(port, j, value);
      c[j] = value;
    end
  endtask

  // Index of the last SYNC sent on the exchange port
  function automatic int unsigned syncs_sent();
    return 32'(lk_stat(2 * xport, 7));
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  task automatic finish_test();
    /*verilator no_inline_task*/
    errors += u_m.u_apb.unexpected + u_s.u_apb.unexpected;
    $display("records %0d (exact %0d, coarse %0d, true-time checked %0d)", recs_seen, recs_exact,
             recs_coarse, recs_truth);
    $display("max error t2 %.2f ps, t4 %.2f ps, offset %.2f ps", max_err_t2_ps, max_err_t4_ps,
             max_err_off_ps);
    $display("cycles master %0d slave %0d, simulated %0t fs", u_m.cycles, u_s.cycles, $time);
    if (errors == 0) $display("TEST %s SEED %0d PASS", test_name, seed);
    else $display("TEST %s SEED %0d FAIL (%0d errors)", test_name, seed, errors);
    $finish;
  endtask
