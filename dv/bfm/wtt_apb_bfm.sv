// =============================================================================
// wtt_apb_bfm.sv : APB4 master with the firmware calls
// =============================================================================

module wtt_apb_bfm
  import wtt_pkg::*;
  import wtt_tb_pkg::*;
(
    input  logic                 pclk,
    output logic [AddrWidth-1:0] paddr,
    output logic                 psel,
    output logic                 penable,
    output logic                 pwrite,
    output logic [         31:0] pwdata,
    output logic [          3:0] pstrb,
    output logic [          2:0] pprot,
    input  logic [         31:0] prdata,
    input  logic                 pready,
    input  logic                 pslverr
);

  localparam int unsigned ReadyLimit = 20_000;

  localparam int unsigned EnServo = 1;
  localparam int unsigned EnPps = 2;
  localparam int unsigned EnEvents = 4;


  bit          busy;
  int unsigned accesses;
  int unsigned errors;
  int unsigned unexpected;

  initial begin
    busy       = 1'b0;
    accesses   = 0;
    errors     = 0;
    unexpected = 0;
    paddr      = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
  end

  // ===========================================================================
  // Bus accesses
  // ===========================================================================

  // One process drives the bus; callers queue behind the busy flag
  logic                 req_pending;
  logic [AddrWidth-1:0] req_addr;
  logic                 req_write;
  logic [         31:0] req_wdata;
  logic [         31:0] resp_rdata;
  logic                 resp_err;

  // Requests are waited for on their edges, because Verilator re-evaluates a
  // wait() condition on every pass of its scheduler, many times per clock edge.
  initial begin
    int unsigned waits;
    req_pending = 1'b0;
    forever begin
      while (!req_pending) @(req_pending);
      @(posedge pclk);
      paddr   <= req_addr;
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= req_write;
      pwdata  <= req_write ? req_wdata : 32'h0;
      pstrb   <= req_write ? 4'hF : 4'h0;
      pprot   <= 3'b000;
      @(posedge pclk);
      penable <= 1'b1;
      waits = 0;
      do begin
        @(posedge pclk);
        waits++;
        if (waits > ReadyLimit) $fatal(1, "%m: PREADY stuck low at address %h", req_addr);
      end while (!pready);
      resp_rdata = prdata;
      resp_err   = pslverr;
      psel    <= 1'b0;
      penable <= 1'b0;
      accesses++;
      if (resp_err) errors++;
      req_pending = 1'b0;
    end
  end

  task automatic access (input logic [AddrWidth-1:0] addr, input logic write,
                         input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    /*verilator no_inline_task*/
    while (busy) @(posedge pclk);
    busy        = 1'b1;
    req_addr    = addr;
    req_write   = write;
    req_wdata   = wdata;
    req_pending = 1'b1;
    while (req_pending) @(req_pending);
    rdata = resp_rdata;
    err   = resp_err;
    busy  = 1'b0;
  endtask

  task automatic apb_write(input logic [AddrWidth-1:0] addr, input logic [31:0] data,
                           output logic err);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    access (addr, 1'b1, data, unused, err);
  endtask

  task automatic apb_read(input logic [AddrWidth-1:0] addr, output logic [31:0] data,
                          output logic err);
    /*verilator no_inline_task*/
    access (addr, 1'b0, 32'h0, data, err);
  endtask

  // Accesses that must succeed
  task automatic wr(input logic [AddrWidth-1:0] addr, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic err;
    apb_write(addr, data, err);
    if (err) begin
      unexpected++;
      $display("%0t ERROR %m: write %h to %h gave PSLVERR", $time, data, addr);
    end
  endtask

  task automatic rd(input logic [AddrWidth-1:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic err;
    apb_read(addr, data, err);
    if (err) begin
      unexpected++;
      $display("%0t ERROR %m: read of %h gave PSLVERR", $time, addr);
    end
  endtask

  task automatic rd64(input logic [AddrWidth-1:0] addr, output longint value);
    /*verilator no_inline_task*/
    logic [31:0] lo;
    logic [31:0] hi;
    rd(addr, lo);
    rd(addr + 12'h4, hi);
    value = longint'({hi, lo});
  endtask

  // ===========================================================================
  // Firmware calls
  // ===========================================================================

  task automatic tt_set_role(input int unsigned port, input wtt_role_e role, output logic err);
    /*verilator no_inline_task*/
    logic [31:0] roles;
    apb_read(RegRoles, roles, err);
    if (err) return;
    roles[2*port+:2] = role;
    apb_write(RegRoles, roles, err);
  endtask

  task automatic tt_set_roles(input wtt_role_e role0, input wtt_role_e role1, output logic err);
    /*verilator no_inline_task*/
    apb_write(RegRoles, {28'h0, role1, role0}, err);
  endtask

  task automatic tt_set_calib(input int unsigned port, input logic [31:0] tx_fixed,
                              input logic [31:0] rx_fixed, input logic [31:0] alpha);
    /*verilator no_inline_task*/
    logic [AddrWidth-1:0] base;
    base = RegCalBase + 12'(port) * RegCalStride;
    wr(base + CalTxFixed, tx_fixed);
    wr(base + CalRxFixed, rx_fixed);
    wr(base + CalAlpha, alpha);
    wr(base + CalCommit, 32'h1);
  endtask

  task automatic tt_enable(input logic [31:0] mask);
    /*verilator no_inline_task*/
    wr(RegCtrl, mask);
  endtask

  task automatic tt_wait_lock(input longint timeout_fs, output logic freq_locked,
                              output logic phase_locked);
    /*verilator no_inline_task*/
    logic   [31:0] status;
    longint        deadline;
    deadline     = longint'($time) + timeout_fs;
    freq_locked  = 1'b0;
    phase_locked = 1'b0;
    while (longint'($time) < deadline && !phase_locked) begin
      rd(RegStatus, status);
      freq_locked  = freq_locked | status[6];
      phase_locked = status[7];
      repeat (50) @(posedge pclk);
    end
  endtask

  task automatic tt_read_record(output apb_rec_t rec);
    /*verilator no_inline_task*/
    logic [31:0] word;
    logic [31:0] hi;
    rd(RegRecSeq, word);
    rec.seq          = word[15:0];
    rec.local_epoch  = word[23:16];
    rec.remote_epoch = word[31:24];
    rd(RegRecFlags, word);
    rec.coarse      = word[0];
    rec.offset_wide = word[1];
    rd64(RegRecDelayLo, rec.delay);
    rd64(RegRecOffsetLo, rec.offset);
    rd64(RegRecRttLo, rec.rtt);
    rd64(RegRecOffSecLo, rec.offset_sec);
    rd64(RegRecOffSubLo, rec.offset_subsec);
    for (int i = 0; i < 4; i++) begin
      rd(RegRecT1 + 12'(i) * RegRecTStride, word);
      rd(RegRecT1 + 12'(i) * RegRecTStride + 12'h4, hi);
      rec.t[i].sec = {hi[15:0], word};
      rd(RegRecT1 + 12'(i) * RegRecTStride + 12'h8, word);
      rec.t[i].ns = word[NsWidth-1:0];
      rd(RegRecT1 + 12'(i) * RegRecTStride + 12'hC, word);
      rec.t[i].frac = word[FracWidth-1:0];
    end
  endtask

  task automatic tt_read_offset(output longint offset);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    rd(RegRecSeq, unused);
    rd64(RegRecOffsetLo, offset);
  endtask

  task automatic tt_read_time(output wtt_time_t t, output logic [7:0] epoch);
    /*verilator no_inline_task*/
    logic [31:0] word;
    logic [31:0] hi;
    rd(RegTimeSecLo, word);
    rd(RegTimeSecHi, hi);
    t.sec = {hi[15:0], word};
    rd(RegTimeNs, word);
    t.ns = word[NsWidth-1:0];
    rd(RegTimeFrac, word);
    t.frac = word[FracWidth-1:0];
    epoch  = word[23:16];
  endtask

  task automatic tt_pop_event(input int unsigned index, output logic valid,
                              output wtt_event_cap_t cap);
    /*verilator no_inline_task*/
    logic [AddrWidth-1:0] base;
    logic [         31:0] word;
    logic [         31:0] hi;
    base = RegEventBase + 12'(index) * RegEventStride;
    rd(base + EvData0, word);
    rd(base + EvData1, hi);
    valid = hi[31];
    cap.rising = hi[30];
    cap.stamp.epoch = hi[23:16];
    cap.stamp.value.sec = {hi[15:0], word};
    rd(base + EvData2, word);
    cap.stamp.value.ns = word[NsWidth-1:0];
    rd(base + EvData3, word);
    cap.stamp.value.frac = word[FracWidth-1:0];
  endtask

  task automatic read_count(input int unsigned port, input int unsigned index,
                            output logic [31:0] value);
    /*verilator no_inline_task*/
    rd(RegCountBase + 12'(port) * RegCountStride + 12'(4 * index), value);
  endtask

  // Relative step of the time base
  task automatic tt_step(input longint sec, input longint subsec, input logic absolute);
    /*verilator no_inline_task*/
    logic [47:0] s;
    logic [46:0] sub;
    s   = sec[47:0];
    sub = subsec[46:0];
    wr(RegStepSecLo, s[31:0]);
    wr(RegStepSecHi, {16'h0, s[47:32]});
    wr(RegStepSubLo, sub[31:0]);
    wr(RegStepSubHi, {17'h0, sub[46:32]});
    wr(RegStepCmd, absolute ? 32'h2 : 32'h1);
  endtask

endmodule
