// =============================================================================
// wtt_xchg_slave_formal.sv : formal harness of the slave exchange table
// =============================================================================

module wtt_xchg_slave_formal
  import wtt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           top_slave_run,
    input logic                           top_slave_stepped,
    input logic                           top_slave_tx_free,
    input logic          [EpochWidth-1:0] tb_slave_epoch,
    input logic          [          31:0] regs_slave_timeout,
    input logic                           merger_slave_stamp_valid,
    input wtt_rx_stamp_t                  merger_slave_stamp,
    input logic                           framer_slave_msg_valid,
    input wtt_rx_msg_t                    framer_slave_msg,
    input logic                           framer_slave_stamp_valid,
    input wtt_tx_stamp_t                  framer_slave_stamp,
    input logic                           framer_slave_req_ready,
    input logic                           top_slave_take
);

  logic slave_framer_req_valid;
  wtt_tx_req_t slave_framer_req;
  logic slave_top_ready;
  logic [15:0] slave_top_seq;
  logic [EpochWidth-1:0] slave_top_local_epoch;
  logic [EpochWidth-1:0] slave_top_remote_epoch;
  logic slave_top_coarse;
  wtt_time_t slave_top_t1;
  wtt_time_t slave_top_t2;
  wtt_time_t slave_top_t3;
  wtt_time_t slave_top_t4;
  logic [2:0] slave_top_unknown_seq;
  logic [2:0] slave_top_timeout;
  logic [2:0] slave_top_epoch_bad;
  logic [2:0] slave_top_slot_reuse;
  logic [2:0] slave_top_freed;

  wtt_xchg_slave u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .top_slave_run           (top_slave_run),
      .top_slave_stepped       (top_slave_stepped),
      .top_slave_tx_free       (top_slave_tx_free),
      .tb_slave_epoch          (tb_slave_epoch),
      .regs_slave_timeout      (regs_slave_timeout),
      .merger_slave_stamp_valid(merger_slave_stamp_valid),
      .merger_slave_stamp      (merger_slave_stamp),
      .framer_slave_msg_valid  (framer_slave_msg_valid),
      .framer_slave_msg        (framer_slave_msg),
      .framer_slave_stamp_valid(framer_slave_stamp_valid),
      .framer_slave_stamp      (framer_slave_stamp),
      .framer_slave_req_ready  (framer_slave_req_ready),
      .top_slave_take          (top_slave_take),
      .slave_framer_req_valid  (slave_framer_req_valid),
      .slave_framer_req        (slave_framer_req),
      .slave_top_ready         (slave_top_ready),
      .slave_top_seq           (slave_top_seq),
      .slave_top_local_epoch   (slave_top_local_epoch),
      .slave_top_remote_epoch  (slave_top_remote_epoch),
      .slave_top_coarse        (slave_top_coarse),
      .slave_top_t1            (slave_top_t1),
      .slave_top_t2            (slave_top_t2),
      .slave_top_t3            (slave_top_t3),
      .slave_top_t4            (slave_top_t4),
      .slave_top_unknown_seq   (slave_top_unknown_seq),
      .slave_top_timeout       (slave_top_timeout),
      .slave_top_epoch_bad     (slave_top_epoch_bad),
      .slave_top_slot_reuse    (slave_top_slot_reuse),
      .slave_top_freed         (slave_top_freed)
  );

  // first cycle in reset
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!rst_n);
    end
  end

endmodule
