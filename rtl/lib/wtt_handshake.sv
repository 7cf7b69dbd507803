// =============================================================================
// wtt_handshake.sv : request/acknowledge crossing with held data
// =============================================================================

module wtt_handshake #(
    parameter int unsigned Width = 8
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [Width-1:0] src_data,
    output logic             src_drop,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    output logic [Width-1:0] dst_data
);

  // Each side is reset by its own reset alone. The other side learns of it
  // only through the level synchronizers below, and the two sides restart the
  // crossing in step. The source lowers its request and holds, the destination
  // drops its state and answers with down and acked both high and the hold's
  // epoch, the source releases, and the destination comes up again through a
  // state with acked alone. The epoch changes with every hold, so an answer
  // that is still in flight from an earlier hold is never taken for this one.
  // Apart from a reset, every change of the destination levels flips one bit,
  // and the source releases the hold only when two samples agree. An up level
  // seen for one edge while a reset changes two bits can at worst start an
  // item that is dropped and counted in the next cycle.

  typedef enum logic [1:0] {
    SRC_HOLD = 2'd0,
    SRC_WAIT = 2'd1,
    SRC_UP   = 2'd2
  } src_state_e;

  typedef enum logic [1:0] {
    DST_RESTART = 2'd0,
    DST_FROZEN  = 2'd1,
    DST_LEAVE   = 2'd2,
    DST_UP      = 2'd3
  } dst_state_e;

  // ===========================================================================
  // Crossing levels
  // ===========================================================================

  logic src_hold_q;
  logic src_epoch_q;
  logic src_req_q;
  logic dst_down_q;
  logic dst_acked_q;
  logic dst_epoch_q;
  logic dst_ack_q;

  logic src_down_sync;
  logic src_acked_sync;
  logic src_epoch_sync;
  logic src_ack_sync;
  logic dst_hold_sync;
  logic dst_epoch_sync;
  logic dst_req_sync;

  wtt_sync_bit u_sync_down (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .d_async(dst_down_q),
      .q_sync (src_down_sync)
  );

  wtt_sync_bit u_sync_acked (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .d_async(dst_acked_q),
      .q_sync (src_acked_sync)
  );

  wtt_sync_bit u_sync_epoch_src (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .d_async(dst_epoch_q),
      .q_sync (src_epoch_sync)
  );

  wtt_sync_bit u_sync_ack (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .d_async(dst_ack_q),
      .q_sync (src_ack_sync)
  );

  wtt_sync_bit u_sync_hold (
      .clk    (dst_clk),
      .rst_n  (dst_rst_n),
      .d_async(src_hold_q),
      .q_sync (dst_hold_sync)
  );

  wtt_sync_bit u_sync_epoch_dst (
      .clk    (dst_clk),
      .rst_n  (dst_rst_n),
      .d_async(src_epoch_q),
      .q_sync (dst_epoch_sync)
  );

  wtt_sync_bit u_sync_req (
      .clk    (dst_clk),
      .rst_n  (dst_rst_n),
      .d_async(src_req_q),
      .q_sync (dst_req_sync)
  );

  // ===========================================================================
  // Source side
  // ===========================================================================

  src_state_e             src_state_q;
  src_state_e             src_state_d;
  logic       [      2:0] src_peer;
  logic       [      2:0] src_peer_q;
  logic                   src_peer_steady;
  logic                   src_frozen;
  logic                   src_peer_up;
  logic                   src_peer_restart;
  logic                   src_up;
  logic                   src_accept;
  logic                   src_complete;
  logic                   src_lost;
  logic       [Width-1:0] src_data_q;

  assign src_peer         = {src_down_sync, src_acked_sync, src_epoch_sync};
  assign src_peer_steady  = src_peer == src_peer_q;
  assign src_frozen       = src_peer_steady && (src_peer == {2'b11, src_epoch_q});
  assign src_peer_up      = src_peer == {2'b00, src_epoch_q};
  assign src_peer_restart = src_down_sync && !src_acked_sync;

  assign src_up           = (src_state_q == SRC_UP) || ((src_state_q == SRC_WAIT) && src_peer_up);
  assign src_ready        = src_up && src_peer_up && !src_req_q && !src_ack_sync;
  assign src_accept       = src_valid && src_ready;
  assign src_complete     = src_req_q && src_ack_sync;
  assign src_lost         = src_req_q && !src_ack_sync && !src_peer_up;

  always_comb begin
    src_state_d = src_state_q;
    unique case (src_state_q)
      SRC_HOLD: begin
        if (src_frozen && !src_req_q) begin
          src_state_d = SRC_WAIT;
        end
      end
      SRC_WAIT: begin
        if (src_peer_restart) begin
          src_state_d = SRC_HOLD;
        end else if (src_peer_up) begin
          src_state_d = SRC_UP;
        end
      end
      SRC_UP: begin
        if (!src_peer_up) begin
          src_state_d = SRC_HOLD;
        end
      end
      default: src_state_d = SRC_HOLD;
    endcase
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_state_q <= SRC_HOLD;
      src_hold_q  <= 1'b1;
      src_epoch_q <= 1'b0;
      src_peer_q  <= '0;
    end else begin
      src_state_q <= src_state_d;
      src_hold_q  <= src_state_d == SRC_HOLD;
      src_peer_q  <= src_peer;
      if (src_state_q != SRC_HOLD && src_state_d == SRC_HOLD) begin
        src_epoch_q <= !src_epoch_q;
      end
    end
  end

  // Four-phase request, so a reset that clears it is only ever seen as a
  // withdrawal and never as a new item.
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= 1'b1;
    end else if (src_complete || src_lost || src_state_q == SRC_HOLD) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_drop <= 1'b0;
    end else begin
      src_drop <= src_lost;
    end
  end

  // The held word has no reset, because the destination samples it without a
  // synchronizer and a reset must never change it under that sample. It is
  // offered only while the request is high, and a reset clears the request.
  always_ff @(posedge src_clk) begin
    if (src_accept) begin
      src_data_q <= src_data;
    end
  end

  // ===========================================================================
  // Destination side
  // ===========================================================================

  dst_state_e dst_state_q;
  dst_state_e dst_state_d;
  logic       dst_take;

  assign dst_take = (dst_state_q == DST_UP) && !dst_hold_sync && dst_req_sync && !dst_ack_q;

  always_comb begin
    dst_state_d = dst_state_q;
    unique case (dst_state_q)
      DST_RESTART: begin
        if (dst_hold_sync) begin
          dst_state_d = DST_FROZEN;
        end
      end
      DST_FROZEN: begin
        if (!dst_hold_sync) begin
          dst_state_d = DST_LEAVE;
        end
      end
      DST_LEAVE: begin
        dst_state_d = DST_UP;
      end
      DST_UP: begin
        if (dst_hold_sync) begin
          dst_state_d = DST_RESTART;
        end
      end
      default: dst_state_d = DST_RESTART;
    endcase
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_state_q <= DST_RESTART;
      dst_down_q  <= 1'b1;
      dst_acked_q <= 1'b0;
      dst_epoch_q <= 1'b0;
    end else begin
      dst_state_q <= dst_state_d;
      dst_down_q  <= (dst_state_d == DST_RESTART) || (dst_state_d == DST_FROZEN);
      dst_acked_q <= (dst_state_d == DST_FROZEN) || (dst_state_d == DST_LEAVE);
      if (dst_state_d == DST_FROZEN) begin
        dst_epoch_q <= dst_epoch_sync;
      end
    end
  end

  // four-phase acknowledge, dropped while not up
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q <= 1'b0;
    end else if (dst_take) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req_sync || dst_state_q != DST_UP) begin
      dst_ack_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_valid <= 1'b0;
    end else begin
      dst_valid <= dst_take;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_data <= '0;
    end else if (dst_take) begin
      dst_data <= src_data_q;
    end
  end

endmodule
