// =============================================================================
// wtt_tb_pkg.sv : testbench types
// =============================================================================

package wtt_tb_pkg;
  import wtt_pkg::*;

  // Exchange record as read over APB
  typedef struct {
    logic [15:0] seq;
    logic [7:0]  local_epoch;
    logic [7:0]  remote_epoch;
    logic        coarse;
    logic        offset_wide;
    longint      delay;
    longint      offset;
    longint      rtt;
    longint      offset_sec;
    longint      offset_subsec;
    wtt_time_t   t[4];
  } apb_rec_t;

endpackage
