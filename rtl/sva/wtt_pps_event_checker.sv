// =============================================================================
// wtt_pps_event_checker.sv : PPS and event capture assertions
// =============================================================================

module wtt_pps_event_checker
  import wtt_pkg::*;
#(
    parameter bit PpsEn    = 1'b1,
    parameter bit EventsEn = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tb_pps_second,
    input logic                   regs_pps_en,
    input logic                   regs_events_en,
    input logic [NumEvents*2-1:0] regs_event_edges,
    input logic                   pps_out,
    input logic [            8:0] pps_delay_code,
    input logic                   pps_regs_pulse,
    input logic [  NumEvents-1:0] pps_regs_event_valid
);

  // Assertions stop on the reset level, so they also stay off before the first
  // edge of a reset that starts low. Verilator counts that read as a synchronous
  // use of the reset net, although no flop is involved.
  // verilator lint_off SYNCASYNCNET

  localparam logic [8:0] MaxCode = 9'd480;

  // ===========================================================================
  // PPS
  // ===========================================================================

  a_pps_after_second :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pps_out
  ) |-> $past(
      tb_pps_second && regs_pps_en
  ));

  a_pps_pulse_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) pps_regs_pulse |-> pps_out && $past(
      tb_pps_second && regs_pps_en
  ));

  a_pps_code_range :
  assert property (@(posedge clk) disable iff (!rst_n) pps_delay_code <= MaxCode);

  a_pps_code_held :
  assert property (@(posedge clk) disable iff (!rst_n) !pps_regs_pulse |-> $stable(pps_delay_code));

  if (PpsEn) begin : g_pps
    a_pps_starts_on_second :
    assert property (@(posedge clk) disable iff (!rst_n)
      tb_pps_second && regs_pps_en |=> pps_out && pps_regs_pulse);
  end else begin : g_no_pps
    a_pps_absent :
    assert property (@(posedge clk) !pps_out && !pps_regs_pulse && pps_delay_code == '0);
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  for (genvar i = 0; i < NumEvents; i++) begin : g_event
    a_event_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) pps_regs_event_valid[i] |-> $past(
        regs_events_en && regs_event_edges[2*i+:2] != 2'd0
    ));
  end

  if (!EventsEn) begin : g_no_events
    a_events_absent :
    assert property (@(posedge clk) pps_regs_event_valid == '0);
  end

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_pps_event wtt_pps_event_checker #(
    .PpsEn   (PpsEn),
    .EventsEn(EventsEn)
) u_pps_event_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tb_pps_second       (tb_pps_second),
    .regs_pps_en         (regs_pps_en),
    .regs_events_en      (regs_events_en),
    .regs_event_edges    (regs_event_edges),
    .pps_out             (pps_out),
    .pps_delay_code      (pps_delay_code),
    .pps_regs_pulse      (pps_regs_pulse),
    .pps_regs_event_valid(pps_regs_event_valid)
);
