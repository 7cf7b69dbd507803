// =============================================================================
// wtt_truetime_mon.sv : node true time from clock edges
// =============================================================================

module wtt_truetime_mon
  import wtt_pkg::*;
  import wtt_ref_pkg::*;
(
    input logic       clk,
    input wtt_stamp_t now
);

  localparam int unsigned Depth = 1 << 18;

  longint       edge_fs    [Depth];
  wide_t        edge_lsb   [Depth];
  logic   [7:0] edge_epoch [Depth];
  longint       count;
  longint       pending_fs;

  initial begin
    count      = 0;
    pending_fs = 0;
  end

  // Edge m is stamped at its rising edge, its value T(m) read mid-cycle
  always @(posedge clk) pending_fs = longint'($time);

  always @(negedge clk) begin
    int unsigned i;
    i             = 32'(count % Depth);
    edge_fs[i]    = pending_fs;
    edge_lsb[i]   = to_lsb(now.value);
    edge_epoch[i] = now.epoch;
    count         = count + 1;
  end

  // Latest edge at or before t_fs, by absolute edge count
  function automatic longint find_edge(longint t_fs);
    longint lo;
    longint hi;
    longint mid;
    if (count == 0) return -1;
    lo = (count > Depth) ? count - Depth : 0;
    hi = count - 1;
    if (edge_fs[lo%Depth] > t_fs) return -1;
    while (lo < hi) begin
      mid = (lo + hi + 1) / 2;
      if (edge_fs[mid%Depth] <= t_fs) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  // Time at an instant, as whole LSBs of the edge before it plus a fraction
  function automatic bit true_at(input longint t_fs, output wide_t base, output real frac);
    longint m;
    longint period;
    m = find_edge(t_fs);
    base = '0;
    frac = 0.0;
    if (m < 0) return 1'b0;
    if (m + 1 < count) period = edge_fs[(m+1)%Depth] - edge_fs[m%Depth];
    else if (m > 0) period = edge_fs[m%Depth] - edge_fs[(m-1)%Depth];
    else period = 1875000;
    base = edge_lsb[m%Depth];
    frac = real'(t_fs - edge_fs[m%Depth]) / real'(period) * real'(PeriodLsb);
    return 1'b1;
  endfunction

  // Time at an instant on the scale of one epoch: when a step lies between the
  // instant and the nearest edge of that epoch, extrapolate from that edge
  function automatic bit true_at_epoch(input longint t_fs, input logic [7:0] epoch,
                                       output wide_t base, output real frac);
    longint m;
    longint k;
    if (!true_at(t_fs, base, frac)) return 1'b0;
    m = find_edge(t_fs);
    if (edge_epoch[m%Depth] == epoch) return 1'b1;
    for (k = m + 1; k < count && k <= m + 256; k++) begin
      if (edge_epoch[k%Depth] == epoch) begin
        base = edge_lsb[k%Depth];
        frac = -real'(edge_fs[k%Depth] - t_fs) / 1875000.0 * real'(PeriodLsb);
        return 1'b1;
      end
    end
    for (k = m - 1; k >= 0 && k >= m - 256 && k >= count - Depth; k--) begin
      if (edge_epoch[k%Depth] == epoch) begin
        base = edge_lsb[k%Depth];
        frac = real'(t_fs - edge_fs[k%Depth]) / 1875000.0 * real'(PeriodLsb);
        return 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // Time base value of the edge exactly at t_fs
  function automatic bit stamp_at_edge(input longint t_fs, output wtt_stamp_t stamp);
    longint m;
    m = find_edge(t_fs);
    stamp = '0;
    if (m < 0 || edge_fs[m%Depth] != t_fs) return 1'b0;
    stamp.value = from_lsb(edge_lsb[m%Depth]);
    stamp.epoch = edge_epoch[m%Depth];
    return 1'b1;
  endfunction

  // Nearest rising edge at or before t_fs
  function automatic longint edge_before(longint t_fs);
    longint m;
    m = find_edge(t_fs);
    return (m < 0) ? -1 : edge_fs[m%Depth];
  endfunction

endmodule
