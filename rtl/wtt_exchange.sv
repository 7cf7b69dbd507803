// =============================================================================
// wtt_exchange.sv : exchange engine, port sequencers and arithmetic
// =============================================================================

module wtt_exchange
  import wtt_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic            [NumPorts*2-1:0] regs_xchg_roles,
    input  logic            [           4:0] regs_xchg_sync_log2,
    input  logic            [          31:0] regs_xchg_timeout,
    input  logic            [          31:0] regs_xchg_rtt_max,
    input  wtt_calib_t      [  NumPorts-1:0] regs_xchg_calib,
    // Only the epoch of the time is used here.
    // verilator lint_off UNUSEDSIGNAL
    input  wtt_stamp_t                       tb_xchg_now,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             tb_xchg_stepped,
    input  logic            [  NumPorts-1:0] framer_xchg_link_up,
    input  logic            [  NumPorts-1:0] merger_xchg_stamp_valid,
    input  wtt_rx_stamp_t   [  NumPorts-1:0] merger_xchg_stamp,
    input  logic            [  NumPorts-1:0] framer_xchg_msg_valid,
    input  wtt_rx_msg_t     [  NumPorts-1:0] framer_xchg_msg,
    input  logic            [  NumPorts-1:0] framer_xchg_stamp_valid,
    input  wtt_tx_stamp_t   [  NumPorts-1:0] framer_xchg_stamp,
    output logic            [  NumPorts-1:0] xchg_framer_req_valid,
    output wtt_tx_req_t     [  NumPorts-1:0] xchg_framer_req,
    input  logic            [  NumPorts-1:0] framer_xchg_req_ready,
    output logic                             xchg_all_rec_valid,
    output wtt_xrec_t                        xchg_all_rec,
    output wtt_port_count_t [  NumPorts-1:0] xchg_regs_count
);

  localparam int unsigned PortIndexWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned CountNumWidth = 3;
  localparam int unsigned WordWidth = 32;
  localparam int unsigned LimitShift = 16;  // ns to 2^-16 ns

  typedef logic [PortIndexWidth-1:0] port_t;

  // ===========================================================================
  // Roles
  // ===========================================================================

  wtt_role_e [NumPorts-1:0] role_in;
  logic                     slave_present_in;
  port_t                    slave_port_in;
  wtt_role_e [NumPorts-1:0] role_now_q;
  logic                     slave_present_now_q;
  port_t                    slave_port_now_q;
  port_t                    slave_port_q;
  logic      [NumPorts-1:0] master_role_q;
  logic                     slave_role_run_q;
  logic                     slave_run;
  port_t                    slave_req_port_q;
  logic                     slave_req_valid;
  logic                     slave_tx_free;

  // With both ports set to SLAVE, the lower port is served.
  always_comb begin
    slave_present_in = 1'b0;
    slave_port_in    = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      role_in[p] = wtt_role_e'(regs_xchg_roles[2*p+:2]);
      if (role_in[p] == ROLE_SLAVE) begin
        slave_present_in = 1'b1;
        slave_port_in    = port_t'(p);
      end
    end
  end

  // The engine acts on the roles one cycle late, and the role part of each
  // run gate is decided a cycle ahead, because the gates fan out into the
  // table and its counts. Every part of the engine sees the same delayed
  // roles, so a change is handled and counted as a whole.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_now_q          <= {NumPorts{ROLE_DISABLED}};
      slave_present_now_q <= 1'b0;
      slave_port_now_q    <= '0;
      slave_port_q        <= '0;
      master_role_q       <= '0;
      slave_role_run_q    <= 1'b0;
    end else begin
      role_now_q          <= role_in;
      slave_present_now_q <= slave_present_in;
      slave_port_now_q    <= slave_port_in;
      slave_port_q        <= slave_port_now_q;
      for (int p = 0; p < NumPorts; p++) begin
        master_role_q[p] <= (role_in[p] == ROLE_MASTER) && (role_now_q[p] == ROLE_MASTER);
      end
      slave_role_run_q <= slave_present_in && slave_present_now_q &&
                          (slave_port_in == slave_port_now_q);
    end
  end

  // A role change stops the port for at least one cycle, so its state is freed.
  assign slave_run = slave_role_run_q && framer_xchg_link_up[slave_port_q];

  // ===========================================================================
  // Master sequencers
  // ===========================================================================

  logic        [NumPorts-1:0]                    master_run;
  logic        [NumPorts-1:0]                    master_req_valid;
  wtt_tx_req_t [NumPorts-1:0]                    master_req;
  logic        [NumPorts-1:0]                    master_tx_free;
  logic        [NumPorts-1:0][CountNumWidth-1:0] master_resp_drop;
  logic        [NumPorts-1:0]                    master_unknown_seq;

  for (genvar p = 0; p < NumPorts; p++) begin : g_master
    assign master_run[p] = master_role_q[p] && framer_xchg_link_up[p];
    assign master_tx_free[p] = !(slave_req_valid && (slave_req_port_q == port_t'(p)));

    wtt_xchg_master #(
        .CountNumWidth(CountNumWidth)
    ) u_master (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .top_master_role          (master_role_q[p]),
        .top_master_run           (master_run[p]),
        .top_master_tx_free       (master_tx_free[p]),
        .regs_master_sync_log2    (regs_xchg_sync_log2),
        .regs_master_tx_fixed     (regs_xchg_calib[p].tx_fixed),
        .regs_master_rx_fixed     (regs_xchg_calib[p].rx_fixed),
        .regs_master_timeout      (regs_xchg_timeout),
        .merger_master_stamp_valid(merger_xchg_stamp_valid[p]),
        .merger_master_stamp      (merger_xchg_stamp[p]),
        .framer_master_stamp_valid(framer_xchg_stamp_valid[p]),
        .framer_master_stamp      (framer_xchg_stamp[p]),
        .master_framer_req_valid  (master_req_valid[p]),
        .master_framer_req        (master_req[p]),
        .framer_master_req_ready  (framer_xchg_req_ready[p]),
        .master_top_resp_drop     (master_resp_drop[p]),
        .master_top_unknown_seq   (master_unknown_seq[p])
    );
  end

  // ===========================================================================
  // Slave table
  // ===========================================================================
  wtt_tx_req_t                     slave_req;
  logic                            slave_ready;
  logic                            slave_take;
  logic                            calc_idle;
  wtt_seq_t                        slave_seq;
  logic        [   EpochWidth-1:0] slave_local_epoch;
  logic        [   EpochWidth-1:0] slave_remote_epoch;
  logic                            slave_coarse;
  wtt_time_t                       slave_t1;
  wtt_time_t                       slave_t2;
  wtt_time_t                       slave_t3;
  wtt_time_t                       slave_t4;
  logic        [CountNumWidth-1:0] slave_unknown_seq;
  logic        [CountNumWidth-1:0] slave_timeout;
  logic        [CountNumWidth-1:0] slave_epoch_bad;
  logic        [CountNumWidth-1:0] slave_slot_reuse;
  logic        [CountNumWidth-1:0] slave_freed;

  wtt_xchg_slave #(
      .CountNumWidth(CountNumWidth)
  ) u_slave (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .top_slave_run           (slave_run),
      .top_slave_tx_free       (slave_tx_free),
      .top_slave_stepped       (tb_xchg_stepped),
      .tb_slave_epoch          (tb_xchg_now.epoch),
      .regs_slave_timeout      (regs_xchg_timeout),
      .merger_slave_stamp_valid(merger_xchg_stamp_valid[slave_port_q]),
      .merger_slave_stamp      (merger_xchg_stamp[slave_port_q]),
      .framer_slave_msg_valid  (framer_xchg_msg_valid[slave_port_q]),
      .framer_slave_msg        (framer_xchg_msg[slave_port_q]),
      .framer_slave_stamp_valid(framer_xchg_stamp_valid[slave_port_q]),
      .framer_slave_stamp      (framer_xchg_stamp[slave_port_q]),
      .slave_framer_req_valid  (slave_req_valid),
      .slave_framer_req        (slave_req),
      .framer_slave_req_ready  (framer_xchg_req_ready[slave_port_q]),
      .slave_top_ready         (slave_ready),
      .top_slave_take          (calc_idle),
      .slave_top_seq           (slave_seq),
      .slave_top_local_epoch   (slave_local_epoch),
      .slave_top_remote_epoch  (slave_remote_epoch),
      .slave_top_coarse        (slave_coarse),
      .slave_top_t1            (slave_t1),
      .slave_top_t2            (slave_t2),
      .slave_top_t3            (slave_t3),
      .slave_top_t4            (slave_t4),
      .slave_top_unknown_seq   (slave_unknown_seq),
      .slave_top_timeout       (slave_timeout),
      .slave_top_epoch_bad     (slave_epoch_bad),
      .slave_top_slot_reuse    (slave_slot_reuse),
      .slave_top_freed         (slave_freed)
  );

  // ===========================================================================
  // Transmit requests
  // ===========================================================================

  assign slave_tx_free = !master_req_valid[slave_port_q];

  // The slave's request stays on the port it was presented on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_req_port_q <= '0;
    end else if (!slave_req_valid) begin
      slave_req_port_q <= slave_port_q;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_request
    logic slave_here;

    assign slave_here = slave_req_valid && (slave_req_port_q == port_t'(p));

    assign xchg_framer_req_valid[p] = master_req_valid[p] || slave_here;
    assign xchg_framer_req[p] = master_req_valid[p] ? master_req[p] : (slave_here ? slave_req : '0);
  end

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  typedef enum logic [1:0] {
    CALC_IDLE,
    CALC_ARITH,
    CALC_CHECK,
    CALC_PUBLISH
  } calc_state_e;

  calc_state_e                     calc_state_q;
  port_t                           calc_port_q;
  wtt_seq_t                        calc_seq_q;
  logic          [ EpochWidth-1:0] calc_local_epoch_q;
  logic          [ EpochWidth-1:0] calc_remote_epoch_q;
  logic                            calc_coarse_q;
  wtt_time_t                       calc_t1_q;
  wtt_time_t                       calc_t2_q;
  wtt_time_t                       calc_t3_q;
  wtt_time_t                       calc_t4_q;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                            arith_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic                            arith_done;
  logic                            arith_rtt_bad_range;
  wtt_interval_t                   arith_rtt;
  wtt_interval_t                   arith_delay;
  wtt_interval_t                   arith_offset;
  logic                            arith_offset_wide;
  logic signed   [     SecWidth:0] arith_offset_sec;
  logic          [SubsecWidth-1:0] arith_offset_subsec;

  // CALC_IDLE already implies an idle arithmetic (a_take_idle checks it), so its
  // busy flag stays out of the dispatch path, which is timing critical.
  assign calc_idle  = calc_state_q == CALC_IDLE;
  assign slave_take = calc_idle && slave_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_state_q <= CALC_IDLE;
    end else begin
      unique case (calc_state_q)
        CALC_IDLE:  calc_state_q <= slave_take ? CALC_ARITH : CALC_IDLE;
        CALC_ARITH: calc_state_q <= arith_done ? CALC_CHECK : CALC_ARITH;
        CALC_CHECK: calc_state_q <= CALC_PUBLISH;
        default:    calc_state_q <= CALC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_port_q         <= '0;
      calc_seq_q          <= '0;
      calc_local_epoch_q  <= '0;
      calc_remote_epoch_q <= '0;
      calc_coarse_q       <= 1'b0;
      calc_t1_q           <= '0;
      calc_t2_q           <= '0;
      calc_t3_q           <= '0;
      calc_t4_q           <= '0;
    end else if (slave_take) begin
      calc_port_q         <= slave_port_q;
      calc_seq_q          <= slave_seq;
      calc_local_epoch_q  <= slave_local_epoch;
      calc_remote_epoch_q <= slave_remote_epoch;
      calc_coarse_q       <= slave_coarse;
      calc_t1_q           <= slave_t1;
      calc_t2_q           <= slave_t2;
      calc_t3_q           <= slave_t3;
      calc_t4_q           <= slave_t4;
    end
  end

  wtt_xchg_arith u_arith (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .engine_arith_start        (slave_take),
      .engine_arith_t1           (slave_t1),
      .engine_arith_t2           (slave_t2),
      .engine_arith_t3           (slave_t3),
      .engine_arith_t4           (slave_t4),
      .engine_arith_calib        (regs_xchg_calib[slave_port_q]),
      .arith_engine_busy         (arith_busy),
      .arith_engine_done         (arith_done),
      .arith_engine_rtt_bad_range(arith_rtt_bad_range),
      .arith_engine_rtt          (arith_rtt),
      .arith_engine_delay        (arith_delay),
      .arith_engine_offset       (arith_offset),
      .arith_engine_offset_wide  (arith_offset_wide),
      .arith_engine_offset_sec   (arith_offset_sec),
      .arith_engine_offset_subsec(arith_offset_subsec)
  );

  // ===========================================================================
  // Round-trip checks, split into 32-bit compares
  // ===========================================================================

  logic [2*WordWidth-1:0] rtt_limit;
  logic                   check_negative_q;
  logic                   check_high_above_q;
  logic                   check_high_equal_q;
  logic                   check_low_above_q;
  logic                   check_range_bad_q;
  logic                   rtt_bad;

  assign rtt_limit = {{(WordWidth - LimitShift) {1'b0}}, regs_xchg_rtt_max, {LimitShift{1'b0}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_negative_q   <= 1'b0;
      check_high_above_q <= 1'b0;
      check_high_equal_q <= 1'b0;
      check_low_above_q  <= 1'b0;
      check_range_bad_q  <= 1'b0;
    end else if (calc_state_q == CALC_CHECK) begin
      check_negative_q <= arith_rtt[IntervalWidth-1];
      check_high_above_q <= arith_rtt[2*WordWidth-1:WordWidth] > rtt_limit[2*WordWidth-1:WordWidth];
      check_high_equal_q <= arith_rtt[2*WordWidth-1:WordWidth] == rtt_limit[2*WordWidth-1:WordWidth];
      check_low_above_q <= arith_rtt[WordWidth-1:0] > rtt_limit[WordWidth-1:0];
      check_range_bad_q <= arith_rtt_bad_range;
    end
  end

  assign rtt_bad = check_range_bad_q || check_negative_q || check_high_above_q ||
                   (check_high_equal_q && check_low_above_q);

  // ===========================================================================
  // Record
  // ===========================================================================

  logic publish;
  logic publish_bad;
  logic record_pending_q;

  assign publish = (calc_state_q == CALC_PUBLISH) && !rtt_bad;
  assign publish_bad = (calc_state_q == CALC_PUBLISH) && rtt_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending_q <= 1'b0;
    end else begin
      record_pending_q <= publish;
    end
  end

  // The record is read straight from the exchange registers and the
  // arithmetic results, which both hold until the next dispatch. That comes no
  // earlier than the cycle of the valid pulse, so the record is whole while
  // valid is high.
  always_comb begin
    xchg_all_rec               = '0;
    xchg_all_rec.seq           = calc_seq_q;
    xchg_all_rec.local_epoch   = calc_local_epoch_q;
    xchg_all_rec.coarse        = calc_coarse_q;
    xchg_all_rec.offset_wide   = arith_offset_wide;
    xchg_all_rec.t1            = calc_t1_q;
    xchg_all_rec.t2            = calc_t2_q;
    xchg_all_rec.t3            = calc_t3_q;
    xchg_all_rec.t4            = calc_t4_q;
    xchg_all_rec.remote_epoch  = calc_remote_epoch_q;
    xchg_all_rec.rtt           = arith_rtt;
    xchg_all_rec.delay         = arith_delay;
    xchg_all_rec.offset        = arith_offset;
    xchg_all_rec.offset_sec    = arith_offset_sec;
    xchg_all_rec.offset_subsec = arith_offset_subsec;
  end

  // A record whose exchange saw a local step since dispatch still appears, with
  // its own local epoch, and the servo drops it.
  assign xchg_all_rec_valid = record_pending_q;

  // ===========================================================================
  // Counts
  // ===========================================================================

  // DELAY_REQ received by a port that is not a running master
  logic  [NumPorts-1:0] foreign_request;

  // The table registers its counts, so they are steered by the slave port
  // of the cycle before. A flush is counted on the port that lost the role.
  port_t                count_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_port_q <= '0;
    end else begin
      count_port_q <= slave_port_q;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_foreign
    assign foreign_request[p] = merger_xchg_stamp_valid[p] &&
                                (merger_xchg_stamp[p].kind == KIND_DELAY_REQ) && !master_run[p];
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_count
    logic                     slave_here;
    logic                     calc_here;
    logic [CountNumWidth-1:0] slave_unknown_seq_here;
    logic [CountNumWidth-1:0] port_unknown_seq_here;
    logic [CountNumWidth-1:0] slave_timeout_here;
    logic [CountNumWidth-1:0] slave_epoch_bad_here;
    logic [CountNumWidth-1:0] slave_slot_reuse_here;
    logic [CountNumWidth-1:0] slave_freed_here;
    logic [CountNumWidth-1:0] freed_here;
    logic [CountNumWidth-1:0] rtt_bad_here;
    logic [CountNumWidth-1:0] resp_drop_here;
    logic [CountNumWidth-1:0] exchange_ok_here;

    assign slave_here = count_port_q == port_t'(p);
    assign calc_here = calc_port_q == port_t'(p);

    assign slave_unknown_seq_here = slave_here ? slave_unknown_seq : '0;
    assign port_unknown_seq_here = CountNumWidth'(master_unknown_seq[p]) +
                                   CountNumWidth'(foreign_request[p]);
    assign slave_timeout_here = slave_here ? slave_timeout : '0;
    assign slave_epoch_bad_here = slave_here ? slave_epoch_bad : '0;
    assign slave_slot_reuse_here = slave_here ? slave_slot_reuse : '0;
    assign slave_freed_here = slave_here ? slave_freed : '0;

    assign freed_here = slave_freed_here;
    assign rtt_bad_here = CountNumWidth'(calc_here && publish_bad);
    assign resp_drop_here = master_resp_drop[p];
    assign exchange_ok_here = CountNumWidth'(calc_here && xchg_all_rec_valid);

    wtt_xchg_count #(
        .CountNumWidth(CountNumWidth)
    ) u_count (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .xchg_count_unknown_seq     (slave_unknown_seq_here),
        .xchg_count_port_unknown_seq(port_unknown_seq_here),
        .xchg_count_timeout         (slave_timeout_here),
        .xchg_count_epoch_bad       (slave_epoch_bad_here),
        .xchg_count_rtt_bad         (rtt_bad_here),
        .xchg_count_slot_reuse      (slave_slot_reuse_here),
        .xchg_count_freed           (freed_here),
        .xchg_count_resp_drop       (resp_drop_here),
        .xchg_count_exchange_ok     (exchange_ok_here),
        .count_regs_pulse           (xchg_regs_count[p])
    );
  end

endmodule
