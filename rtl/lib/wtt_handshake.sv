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

  // ===========================================================================
  // Crossing resets
  // ===========================================================================

  // The request and acknowledge state of both sides is reset whenever either
  // side is, so the two toggles always restart from a common idle state.
  logic both_rst_n;
  logic src_link_rst_n;
  logic dst_link_rst_n;

  assign both_rst_n = src_rst_n & dst_rst_n;

  wtt_sync_reset u_sync_reset_src (
      .clk      (src_clk),
      .rst_in_n (both_rst_n),
      .rst_out_n(src_link_rst_n)
  );

  wtt_sync_reset u_sync_reset_dst (
      .clk      (dst_clk),
      .rst_in_n (both_rst_n),
      .rst_out_n(dst_link_rst_n)
  );

  // ===========================================================================
  // Source side
  // ===========================================================================

  logic             src_link_up_q;
  logic             src_req_q;
  logic             src_ack_sync;
  logic             src_link_up_sync;
  logic             src_pending_q;
  logic [Width-1:0] src_data_q;
  logic             src_accept;
  logic             src_complete;
  logic             src_lost;

  always_ff @(posedge src_clk or negedge src_link_rst_n) begin
    if (!src_link_rst_n) begin
      src_link_up_q <= 1'b0;
    end else begin
      src_link_up_q <= 1'b1;
    end
  end

  // Accepting only once the synchronized link-up level is also high means
  // that a later low level always comes from a link reset after the accept.
  assign src_ready    = src_link_up_q && src_link_up_sync && !src_pending_q;
  assign src_accept   = src_valid && src_ready;
  assign src_complete = src_link_up_q && src_pending_q && (src_ack_sync == src_req_q);

  // The pending flag lives in the source's own reset domain, so a reset of
  // the destination alone is seen here as a synchronized link-down level.
  wtt_sync_bit u_sync_link_up (
      .clk    (src_clk),
      .rst_n  (src_rst_n),
      .d_async(src_link_up_q),
      .q_sync (src_link_up_sync)
  );

  assign src_lost = src_pending_q && !src_link_up_sync;

  always_ff @(posedge src_clk or negedge src_link_rst_n) begin
    if (!src_link_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_accept) begin
      src_req_q <= !src_req_q;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_pending_q <= 1'b0;
    end else if (src_accept || src_complete || src_lost) begin
      src_pending_q <= src_accept;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_drop <= 1'b0;
    end else begin
      src_drop <= src_lost;
    end
  end

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_data_q <= '0;
    end else if (src_accept) begin
      src_data_q <= src_data;
    end
  end

  // ===========================================================================
  // Destination side
  // ===========================================================================

  logic dst_req_sync;
  logic dst_ack_q;
  logic dst_take;

  wtt_sync_bit u_sync_req (
      .clk    (dst_clk),
      .rst_n  (dst_link_rst_n),
      .d_async(src_req_q),
      .q_sync (dst_req_sync)
  );

  assign dst_take = dst_req_sync != dst_ack_q;

  always_ff @(posedge dst_clk or negedge dst_link_rst_n) begin
    if (!dst_link_rst_n) begin
      dst_ack_q <= 1'b0;
      dst_valid <= 1'b0;
    end else begin
      dst_ack_q <= dst_req_sync;
      dst_valid <= dst_take;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_link_rst_n) begin
    if (!dst_link_rst_n) begin
      dst_data <= '0;
    end else if (dst_take) begin
      dst_data <= src_data_q;
    end
  end

  // acknowledge back to the source
  wtt_sync_bit u_sync_ack (
      .clk    (src_clk),
      .rst_n  (src_link_rst_n),
      .d_async(dst_ack_q),
      .q_sync (src_ack_sync)
  );

endmodule
