// =============================================================================
// wtt_xchg_count.sv : exchange count events to one-cycle pulses
// =============================================================================

module wtt_xchg_count
  import wtt_pkg::*;
#(
    parameter int unsigned CountNumWidth = 3
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic            [CountNumWidth-1:0] xchg_count_unknown_seq,
    input  logic            [CountNumWidth-1:0] xchg_count_port_unknown_seq,
    input  logic            [CountNumWidth-1:0] xchg_count_timeout,
    input  logic            [CountNumWidth-1:0] xchg_count_epoch_bad,
    input  logic            [CountNumWidth-1:0] xchg_count_rtt_bad,
    input  logic            [CountNumWidth-1:0] xchg_count_slot_reuse,
    input  logic            [CountNumWidth-1:0] xchg_count_freed,
    input  logic            [CountNumWidth-1:0] xchg_count_resp_drop,
    input  logic            [CountNumWidth-1:0] xchg_count_exchange_ok,
    output wtt_port_count_t                     count_regs_pulse
);

  localparam int unsigned NumCounts = 8;
  localparam int unsigned IndexUnknownSeq = 7;
  localparam int unsigned PendingWidth = 4;
  localparam int unsigned TotalWidth = PendingWidth + 1;

  localparam logic [TotalWidth-1:0] PendingMax = TotalWidth'({PendingWidth{1'b1}});

  logic [    NumCounts-1:0][CountNumWidth-1:0] events;
  logic [    NumCounts-1:0][CountNumWidth-1:0] events_q;
  logic [CountNumWidth-1:0]                    port_unknown_seq_q;
  logic [    NumCounts-1:0][ PendingWidth-1:0] pending_q;
  logic [    NumCounts-1:0]                    pulse_q;

  assign events = {
    xchg_count_unknown_seq,
    xchg_count_timeout,
    xchg_count_epoch_bad,
    xchg_count_rtt_bad,
    xchg_count_slot_reuse,
    xchg_count_freed,
    xchg_count_resp_drop,
    xchg_count_exchange_ok
  };

  // Events are registered first, because they come from deep table logic.
  // The port's own unknown_seq events are added to the table's only behind
  // the register, to keep an adder off the table paths.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q           <= '0;
      port_unknown_seq_q <= '0;
    end else begin
      events_q           <= events;
      port_unknown_seq_q <= xchg_count_port_unknown_seq;
    end
  end

  // Events beyond one per cycle wait here and leave one per cycle.
  for (genvar i = 0; i < NumCounts; i++) begin : g_count
    logic [TotalWidth-1:0] extra;
    logic [TotalWidth-1:0] total;
    logic [TotalWidth-1:0] remaining;

    assign extra     = (i == IndexUnknownSeq) ? TotalWidth'(port_unknown_seq_q) : '0;
    assign total     = TotalWidth'(pending_q[i]) + TotalWidth'(events_q[i]) + extra;
    assign remaining = (total == '0) ? '0 : total - 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[i] <= '0;
        pulse_q[i]   <= 1'b0;
      end else begin
        pending_q[i] <= (remaining > PendingMax) ? PendingMax[PendingWidth-1:0] :
                                                  remaining[PendingWidth-1:0];
        pulse_q[i] <= total != '0;
      end
    end
  end

  always_comb begin
    count_regs_pulse             = '0;
    count_regs_pulse.unknown_seq = pulse_q[IndexUnknownSeq];
    count_regs_pulse.timeout     = pulse_q[6];
    count_regs_pulse.epoch_bad   = pulse_q[5];
    count_regs_pulse.rtt_bad     = pulse_q[4];
    count_regs_pulse.slot_reuse  = pulse_q[3];
    count_regs_pulse.freed       = pulse_q[2];
    count_regs_pulse.resp_drop   = pulse_q[1];
    count_regs_pulse.exchange_ok = pulse_q[0];
  end

endmodule
