// =============================================================================
// wtt_cov_points.sv : test plan cover points, bound into wtt_core
// =============================================================================

module wtt_cov_points
  import wtt_pkg::*;
#(
    parameter int unsigned Log2N = 14
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         dmtd_clk,
    input logic                                         dmtd_rst_n,
    input logic             [NumPorts*2-1:0]            roles,
    input logic             [  NumPorts-1:0]            link_up,
    input logic                                         tb_second,
    input logic                                         rec_valid,
    input logic             [  SecWidth-1:0]            rec_t1_sec,
    input logic             [  SecWidth-1:0]            rec_t2_sec,
    input logic             [  SecWidth-1:0]            rec_t3_sec,
    input logic             [  SecWidth-1:0]            rec_t4_sec,
    input wtt_servo_state_e                             servo_state,
    input logic                                         rail_high,
    input logic                                         rail_low,
    input logic             [           3:0]            slave_slot_valid,
    input logic             [           3:0]            slave_opened,
    input logic             [           3:0]            slave_write1,
    input logic             [           3:0]            slave_write2,
    input logic             [  NumPorts-1:0]            beat_valid,
    input logic             [  NumPorts-1:0]            beat_prev_ok,
    input logic             [  NumPorts-1:0][Log2N-1:0] beat_phase,
    input logic             [  NumPorts-1:0][Log2N-1:0] beat_phase_prev,
    input logic             [  NumPorts-1:0]            merger_take,
    input logic             [  NumPorts-1:0]            merger_fine_ok,
    input wtt_ddmtd_t       [  NumPorts-1:0]            ddmtd_result,
    input logic             [  NumPorts-1:0]            tx_busy,
    input logic             [  NumPorts-1:0]            tx_is_msg,
    input logic             [  NumPorts-1:0]            tx_done,
    input logic             [  NumPorts-1:0]            tx_slot,
    input logic             [ NumEvents-1:0]            fifo_drop
);

  // A frame of 530 words takes 1060 cycles, so a marker that waited this
  // long was held behind a frame of at least 500 words.
  localparam int unsigned MarkerHoldCycles = 1000;
  localparam int unsigned WaitWidth = 16;

  // ===========================================================================
  // DDMTD beat phase across the wrap
  // ===========================================================================

  logic beat_wrap;

  always_comb begin
    beat_wrap = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (beat_valid[p] && beat_prev_ok[p] &&
          (((beat_phase[p][Log2N-1-:2] == 2'b11) && (beat_phase_prev[p][Log2N-1-:2] == 2'b00)) ||
           ((beat_phase[p][Log2N-1-:2] == 2'b00) && (beat_phase_prev[p][Log2N-1-:2] == 2'b11)))) begin
        beat_wrap = 1'b1;
      end
    end
  end

  c_ddmtd_phase_across_wrap :
  cover property (@(posedge dmtd_clk) disable iff (!dmtd_rst_n) beat_wrap);

  // ===========================================================================
  // Merger stamps within 1/16 period of the wrap
  // ===========================================================================

  logic stamp_below_wrap;
  logic stamp_above_wrap;

  always_comb begin
    stamp_below_wrap = 1'b0;
    stamp_above_wrap = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (merger_take[p] && merger_fine_ok[p]) begin
        stamp_below_wrap |= ddmtd_result[p].phase[PhaseWidth-1-:4] == 4'hF;
        stamp_above_wrap |= ddmtd_result[p].phase[PhaseWidth-1-:4] == 4'h0;
      end
    end
  end

  c_merger_stamp_below_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) stamp_below_wrap);

  c_merger_stamp_above_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) stamp_above_wrap);

  // ===========================================================================
  // Marker held behind a maximum-length frame
  // ===========================================================================

  logic [NumPorts-1:0][WaitWidth-1:0] marker_wait_q;
  logic                               marker_held_long;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_wait_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!tx_busy[p] || tx_is_msg[p] || tx_done[p] || tx_slot[p]) begin
          marker_wait_q[p] <= '0;
        end else if (marker_wait_q[p] != '1) begin
          marker_wait_q[p] <= marker_wait_q[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    marker_held_long = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (tx_slot[p] && !tx_is_msg[p] && (marker_wait_q[p] >= WaitWidth'(MarkerHoldCycles))) begin
        marker_held_long = 1'b1;
      end
    end
  end

  c_marker_behind_max_frame :
  cover property (@(posedge clk) disable iff (!rst_n) marker_held_long);

  // ===========================================================================
  // Seconds rollover during an exchange
  // ===========================================================================

  c_rollover_in_record :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_valid && ((rec_t1_sec != rec_t4_sec) || (rec_t2_sec != rec_t3_sec)));

  c_rollover_entry_open :
  cover property (@(posedge clk) disable iff (!rst_n) tb_second && (|slave_slot_valid));

  // ===========================================================================
  // DAC at a rail under servo control
  // ===========================================================================

  logic servo_steering;

  assign servo_steering = (servo_state == SERVO_FREQ) || (servo_state == SERVO_PHASE);

  c_dac_rail_high :
  cover property (@(posedge clk) disable iff (!rst_n) servo_steering && rail_high);

  c_dac_rail_low :
  cover property (@(posedge clk) disable iff (!rst_n) servo_steering && rail_low);

  // ===========================================================================
  // Slave link drop with an exchange open
  // ===========================================================================

  logic [NumPorts-1:0] link_up_q;
  logic                slave_link_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= '0;
    end else begin
      link_up_q <= link_up;
    end
  end

  always_comb begin
    slave_link_drop = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if ((roles[2*p+:2] == ROLE_SLAVE) && link_up_q[p] && !link_up[p]) begin
        slave_link_drop = 1'b1;
      end
    end
  end

  c_link_drop_mid_exchange :
  cover property (@(posedge clk) disable iff (!rst_n) slave_link_drop && (|slave_slot_valid));

  // ===========================================================================
  // FOLLOW_UP ahead of its SYNC stamp
  // ===========================================================================

  c_followup_opens_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(slave_opened & slave_write1 & ~slave_write2));

  // the SYNC stamp joins an entry that its FOLLOW_UP opened
  c_sync_stamp_after_followup :
  cover property (@(posedge clk) disable iff (!rst_n) |(slave_write2 & ~slave_opened));

  // ===========================================================================
  // Event FIFO overflow
  // ===========================================================================

  c_event_fifo_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) |fifo_drop);

endmodule

bind wtt_core wtt_cov_points #(
    .Log2N(DdmtdLog2N)
) u_cov_points (
    .clk(clk),
    .rst_n(clk_rst_n_sync),
    .dmtd_clk(dmtd_clk),
    .dmtd_rst_n(dmtd_rst_n_sync),
    .roles(regs_all_cfg.roles),
    .link_up(framer_all_link_up),
    .tb_second(tb_all_second),
    .rec_valid(xchg_all_rec_valid),
    .rec_t1_sec(xchg_all_rec.t1.sec),
    .rec_t2_sec(xchg_all_rec.t2.sec),
    .rec_t3_sec(xchg_all_rec.t3.sec),
    .rec_t4_sec(xchg_all_rec.t4.sec),
    .servo_state(servo_regs_status.state),
    .rail_high(servo_regs_status.rail_high),
    .rail_low(servo_regs_status.rail_low),
    .slave_slot_valid(u_exchange.u_slave.slot_valid),
    .slave_opened(u_exchange.u_slave.opened),
    .slave_write1(u_exchange.u_slave.write1),
    .slave_write2(u_exchange.u_slave.write2),
    .beat_valid({
      u_ddmtd.g_port[1].g_built.u_port.valid_a_q, u_ddmtd.g_port[0].g_built.u_port.valid_a_q
    }),
    .beat_prev_ok({
      u_ddmtd.g_port[1].g_built.u_port.phase_prev_ok_q,
      u_ddmtd.g_port[0].g_built.u_port.phase_prev_ok_q
    }),
    .beat_phase({
      u_ddmtd.g_port[1].g_built.u_port.phase_a_q, u_ddmtd.g_port[0].g_built.u_port.phase_a_q
    }),
    .beat_phase_prev({
      u_ddmtd.g_port[1].g_built.u_port.phase_prev_q, u_ddmtd.g_port[0].g_built.u_port.phase_prev_q
    }),
    .merger_take({g_port[1].g_built.u_merger.take, g_port[0].g_built.u_merger.take}),
    .merger_fine_ok({g_port[1].g_built.u_merger.fine_ok, g_port[0].g_built.u_merger.fine_ok}),
    .ddmtd_result(ddmtd_all_result),
    .tx_busy({
      g_port[1].g_built.u_framer.u_tx.req_busy_q, g_port[0].g_built.u_framer.u_tx.req_busy_q
    }),
    .tx_is_msg({
      g_port[1].g_built.u_framer.u_tx.req_is_msg, g_port[0].g_built.u_framer.u_tx.req_is_msg
    }),
    .tx_done({
      g_port[1].g_built.u_framer.u_tx.words_done_q, g_port[0].g_built.u_framer.u_tx.words_done_q
    }),
    .tx_slot({g_port[1].g_built.u_framer.u_tx.slot, g_port[0].g_built.u_framer.u_tx.slot}),
    .fifo_drop({
      u_regs.g_events.g_fifo[3].u_fifo.drop,
      u_regs.g_events.g_fifo[2].u_fifo.drop,
      u_regs.g_events.g_fifo[1].u_fifo.drop,
      u_regs.g_events.g_fifo[0].u_fifo.drop
    })
);
