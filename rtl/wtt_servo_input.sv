// =============================================================================
// wtt_servo_input.sv : slave port selection and servo event buffers
// =============================================================================

module wtt_servo_input
  import wtt_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            regs_servo_en,
    input  logic          [ NumPorts*2-1:0] regs_servo_roles,
    input  logic          [   NumPorts-1:0] framer_servo_link_up,
    input  wtt_ddmtd_t    [   NumPorts-1:0] ddmtd_servo_result,
    input  logic          [   NumPorts-1:0] ddmtd_servo_update,
    input  logic                            xchg_servo_rec_valid,
    input  wtt_xrec_t                       xchg_servo_rec,
    input  logic          [ EpochWidth-1:0] tb_servo_epoch,
    input  logic                            link_lost_take,
    input  logic                            rec_take,
    input  logic                            frq_take,
    output logic                            input_servo_link_ok,
    output logic                            input_servo_link_lost,
    output wtt_ddmtd_t                      input_servo_slave,
    output logic                            input_servo_slave_update,
    output logic                            input_servo_rec_pending,
    output logic                            input_servo_rec_old,
    output logic                            input_servo_rec_coarse,
    output logic                            input_servo_work_wide,
    output wtt_interval_t                   input_servo_work_offset,
    output logic signed   [     SecWidth:0] input_servo_work_offset_sec,
    output logic          [SubsecWidth-1:0] input_servo_work_offset_subsec,
    output logic                            input_servo_frq_pending,
    output wtt_freq_t                       input_servo_frq,
    output wtt_freq_t                       input_servo_freq_error
);

  // ===========================================================================
  // Slave port and link
  // ===========================================================================

  logic       slave_present;
  logic       slave_port;
  logic       slave_present_q;
  logic       slave_port_q;
  logic       link_ok;
  logic       link_ok_q;
  logic       link_lost_q;
  logic       link_lost_now;
  wtt_ddmtd_t slave_ddmtd;
  logic       slave_update;

  always_comb begin
    slave_present = 1'b0;
    slave_port    = 1'b0;
    if (regs_servo_roles[1:0] == ROLE_SLAVE) begin
      slave_present = 1'b1;
    end else if (regs_servo_roles[3:2] == ROLE_SLAVE) begin
      slave_present = 1'b1;
      slave_port    = 1'b1;
    end
  end

  assign link_ok = slave_present && framer_servo_link_up[slave_port];
  assign slave_ddmtd = ddmtd_servo_result[slave_port];
  assign slave_update = slave_present && ddmtd_servo_update[slave_port] && slave_ddmtd.freq_valid;

  assign link_lost_now = (link_ok_q && !link_ok)
                       || (slave_present_q && (slave_port_q != slave_port));

  // Link loss and role change stay noted until the sequencer looks. A change
  // in the cycle of a look is seen by that look and is not kept, so it cannot
  // act a second time after a HOLDOVER exit decided in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_present_q <= 1'b0;
      slave_port_q    <= 1'b0;
      link_ok_q       <= 1'b0;
      link_lost_q     <= 1'b0;
    end else begin
      slave_present_q <= slave_present;
      slave_port_q    <= slave_port;
      link_ok_q       <= link_ok;
      if (link_lost_take) begin
        link_lost_q <= 1'b0;
      end else if (link_lost_now) begin
        link_lost_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Event buffers
  // ===========================================================================

  typedef struct packed {
    logic                     old;
    logic                     coarse;
    logic                     wide;
    wtt_interval_t            offset;
    logic signed [SecWidth:0] offset_sec;
    logic [SubsecWidth-1:0]   offset_subsec;
  } rec_buf_t;

  logic      rec_pending_q;
  rec_buf_t  rec_q;
  rec_buf_t  work_q;
  logic      frq_pending_q;
  wtt_freq_t frq_q;
  wtt_freq_t freq_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_pending_q <= 1'b0;
      rec_q         <= '0;
    end else if (xchg_servo_rec_valid) begin
      rec_pending_q       <= 1'b1;
      rec_q.old           <= xchg_servo_rec.local_epoch != tb_servo_epoch;
      rec_q.coarse        <= xchg_servo_rec.coarse;
      rec_q.wide          <= xchg_servo_rec.offset_wide;
      rec_q.offset        <= xchg_servo_rec.offset;
      rec_q.offset_sec    <= xchg_servo_rec.offset_sec;
      rec_q.offset_subsec <= xchg_servo_rec.offset_subsec;
    end else if (rec_take) begin
      rec_pending_q <= 1'b0;
    end
  end

  // record under work, safe from a newer arrival
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= '0;
    end else if (rec_take && regs_servo_en) begin
      work_q <= rec_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frq_pending_q <= 1'b0;
      frq_q         <= '0;
      freq_error_q  <= '0;
    end else if (slave_update) begin
      frq_pending_q <= 1'b1;
      frq_q         <= slave_ddmtd.freq;
      freq_error_q  <= slave_ddmtd.freq;
    end else if (frq_take) begin
      frq_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign input_servo_link_ok            = link_ok;
  assign input_servo_link_lost          = link_lost_q || link_lost_now;
  assign input_servo_slave              = slave_ddmtd;
  assign input_servo_slave_update       = slave_update;
  assign input_servo_rec_pending        = rec_pending_q;
  assign input_servo_rec_old            = rec_q.old;
  assign input_servo_rec_coarse         = rec_q.coarse;
  assign input_servo_work_wide          = work_q.wide;
  assign input_servo_work_offset        = work_q.offset;
  assign input_servo_work_offset_sec    = work_q.offset_sec;
  assign input_servo_work_offset_subsec = work_q.offset_subsec;
  assign input_servo_frq_pending        = frq_pending_q;
  assign input_servo_frq                = frq_q;
  assign input_servo_freq_error         = freq_error_q;

  // record fields the servo does not use
  logic unused_record;
  assign unused_record = ^{work_q.old, work_q.coarse, xchg_servo_rec};

endmodule
