// =============================================================================
// wtt_regs_irq.sv : interrupt status and enable
// =============================================================================

module wtt_regs_irq
  import wtt_pkg::*;
#(
    parameter bit Port1En  = 1'b1,
    parameter bit PpsEn    = 1'b1,
    parameter bit EventsEn = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                 bus_irq_access,
    input  logic                 bus_irq_write,
    input  logic [AddrWidth-1:0] bus_irq_addr,
    input  logic [         31:0] bus_irq_wdata,
    output logic                 irq_bus_hit,
    output logic                 irq_bus_err,
    output logic [         31:0] irq_bus_rdata,

    // Sources
    input logic              [NumEvents-1:0] fifo_irq_not_empty,
    input logic              [NumEvents-1:0] fifo_irq_overflow,
    input wtt_servo_status_t                 servo_regs_status,
    input logic              [ NumPorts-1:0] framer_regs_link_up,
    input wtt_port_count_t   [ NumPorts-1:0] core_regs_count,
    input logic                              pps_regs_pulse,
    input logic                              tb_regs_step_done,
    input logic                              tb_regs_step_refused,
    input logic                              tb_servo_step_done,

    // Level toward the bus clock
    output logic irq_regs_level
);

  // ===========================================================================
  // Built sources
  // ===========================================================================

  function automatic logic [IrqWidth-1:0] built_mask();
    logic [IrqWidth-1:0] mask;
    mask = '1;
    if (!EventsEn) begin
      mask[IrqEvent+:NumEvents]         = '0;
      mask[IrqEventOverflow+:NumEvents] = '0;
    end
    if (!PpsEn) begin
      mask[IrqPps] = 1'b0;
    end
    if (!Port1En) begin
      mask[IrqLinkUp+1]   = 1'b0;
      mask[IrqLinkDown+1] = 1'b0;
    end
    return mask;
  endfunction

  localparam logic [IrqWidth-1:0] BuiltMask = built_mask();

  // ===========================================================================
  // Edge detection
  // ===========================================================================

  logic                freq_lock_q;
  logic                phase_lock_q;
  logic                holdover_q;
  logic                rail_q;
  logic [NumPorts-1:0] link_up_q;
  logic                rail;

  assign rail = servo_regs_status.rail_high || servo_regs_status.rail_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_lock_q  <= 1'b0;
      phase_lock_q <= 1'b0;
      holdover_q   <= 1'b0;
      rail_q       <= 1'b0;
      link_up_q    <= '0;
    end else begin
      freq_lock_q  <= servo_regs_status.freq_lock;
      phase_lock_q <= servo_regs_status.phase_lock;
      holdover_q   <= servo_regs_status.holdover;
      rail_q       <= rail;
      link_up_q    <= framer_regs_link_up;
    end
  end

  logic [IrqWidth-1:0] set;
  logic                xchg_error;

  always_comb begin
    xchg_error = 1'b0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      xchg_error = xchg_error || (|core_regs_count[p][PortCountWidth-1:1]);
    end
  end

  always_comb begin
    set                              = '0;
    set[IrqEvent+:NumEvents]         = fifo_irq_not_empty;
    set[IrqEventOverflow+:NumEvents] = fifo_irq_overflow;
    set[IrqFreqLock]                 = servo_regs_status.freq_lock && !freq_lock_q;
    set[IrqPhaseLock]                = servo_regs_status.phase_lock && !phase_lock_q;
    set[IrqHoldover]                 = servo_regs_status.holdover && !holdover_q;
    set[IrqLinkUp+:NumPorts]         = framer_regs_link_up & ~link_up_q;
    set[IrqLinkDown+:NumPorts]       = ~framer_regs_link_up & link_up_q;
    set[IrqXchgError]                = xchg_error;
    set[IrqPps]                      = pps_regs_pulse;
    set[IrqRail]                     = rail && !rail_q;
    set[IrqStepRefused]              = tb_regs_step_refused;
    set[IrqStepDone]                 = tb_regs_step_done || tb_servo_step_done;
    set                              = set & BuiltMask;
  end

  // ===========================================================================
  // Status and enable
  // ===========================================================================

  logic [AddrWidth-1:0] addr;
  logic                 status_write;
  logic                 enable_write;
  logic [ IrqWidth-1:0] status_q;
  logic [ IrqWidth-1:0] enable_q;

  assign addr         = {bus_irq_addr[AddrWidth-1:2], 2'b00};
  assign status_write = bus_irq_access && bus_irq_write && (addr == RegIrqStatus);
  assign enable_write = bus_irq_access && bus_irq_write && (addr == RegIrqEnable);

  // a set in the clearing cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (status_write) begin
      status_q <= (status_q & ~bus_irq_wdata[IrqWidth-1:0]) | set;
    end else begin
      status_q <= status_q | set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (enable_write) begin
      enable_q <= bus_irq_wdata[IrqWidth-1:0] & BuiltMask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_regs_level <= 1'b0;
    end else begin
      irq_regs_level <= |(status_q & enable_q);
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic hit;

  assign hit = (addr == RegIrqStatus) || (addr == RegIrqEnable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_bus_hit   <= 1'b0;
      irq_bus_err   <= 1'b0;
      irq_bus_rdata <= '0;
    end else if (bus_irq_access) begin
      irq_bus_hit <= hit;
      irq_bus_err <= 1'b0;
      if (bus_irq_write || !hit) begin
        irq_bus_rdata <= '0;
      end else if (addr == RegIrqStatus) begin
        irq_bus_rdata <= 32'(status_q);
      end else begin
        irq_bus_rdata <= 32'(enable_q);
      end
    end
  end

  logic unused_irq;
  assign unused_irq = ^{bus_irq_wdata[31:IrqWidth], bus_irq_addr[1:0], servo_regs_status.state,
                        servo_regs_status.dac_word, servo_regs_status.integrator,
                        servo_regs_status.freq_error, servo_regs_status.at_bound};

endmodule
