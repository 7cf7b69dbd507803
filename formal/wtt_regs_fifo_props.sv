// =============================================================================
// wtt_regs_fifo_props.sv : event FIFO order and count properties
// =============================================================================

module wtt_regs_fifo_props
  import wtt_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pps_fifo_push,
    input wtt_event_cap_t                     pps_fifo_entry,
    input logic                               pop_read,
    input wtt_event_cap_t                     head,
    input logic           [$clog2(Depth)-1:0] wr_ptr_q,
    input logic           [$clog2(Depth)-1:0] rd_ptr_q,
    input logic           [  $clog2(Depth):0] level_q,
    input wtt_event_cap_t [        Depth-1:0] mem_word_q,
    input logic                               fifo_irq_not_empty,
    input logic                               fifo_irq_overflow
);

  // verilator lint_off SYNCASYNCNET

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned LevelWidth = PtrWidth + 1;
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(Depth);

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  logic [LevelWidth-1:0] chk_level_q;
  logic                  chk_pop;
  logic                  chk_push;
  logic                  chk_drop;

  assign chk_pop  = pop_read && (chk_level_q != '0);
  assign chk_push = pps_fifo_push && ((chk_level_q != LevelFull) || chk_pop);
  assign chk_drop = pps_fifo_push && !chk_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_level_q <= '0;
    end else begin
      chk_level_q <= chk_level_q + LevelWidth'(chk_push) - LevelWidth'(chk_pop);
    end
  end

  // ===========================================================================
  // One watched capture, chosen freely among the accepted ones
  // ===========================================================================

  logic                            chk_pick;
  logic                            chk_watch_q;
  wtt_event_cap_t                  chk_watch_data_q;
  logic           [LevelWidth-1:0] chk_watch_ahead_q;
  logic                            chk_watch_out;

`ifdef FORMAL
  (* anyseq *) logic formal_pick;
  assign chk_pick = formal_pick;
`else
  logic chk_pick_q;

  always_ff @(posedge clk) begin
    chk_pick_q <= 1'($urandom);
  end

  assign chk_pick = chk_pick_q;
`endif

  assign chk_watch_out = chk_watch_q && chk_pop && (chk_watch_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_watch_q       <= 1'b0;
      chk_watch_data_q  <= '0;
      chk_watch_ahead_q <= '0;
    end else if (chk_watch_q) begin
      if (chk_watch_out) begin
        chk_watch_q <= 1'b0;
      end else if (chk_pop) begin
        chk_watch_ahead_q <= chk_watch_ahead_q - 1'b1;
      end
    end else if (chk_push && chk_pick) begin
      chk_watch_q       <= 1'b1;
      chk_watch_data_q  <= pps_fifo_entry;
      chk_watch_ahead_q <= chk_level_q - LevelWidth'(chk_pop);
    end
  end

  // Helper invariants locate the watched capture in storage, which holds for
  // a power-of-two depth, and make the proof inductive.
  wtt_event_cap_t chk_watch_stored;

  assign chk_watch_stored = mem_word_q[PtrWidth'(rd_ptr_q+PtrWidth'(chk_watch_ahead_q))];

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      // the watched capture leaves in its turn, unchanged
      f_order : assert (!chk_watch_out || head == chk_watch_data_q);
      // fill level follows the reference, with push and pop together
      f_level : assert (level_q == chk_level_q);
      f_level_max : assert (level_q <= LevelFull);
      // only a push to a full FIFO without a pop is dropped
      f_drop_newest : assert (fifo_irq_overflow == chk_drop);
      f_not_empty : assert (fifo_irq_not_empty == (chk_level_q != '0));
      // helpers
      f_pointers : assert (PtrWidth'(wr_ptr_q - rd_ptr_q) == PtrWidth'(level_q));
      f_watch_inside : assert (!chk_watch_q || chk_watch_ahead_q < chk_level_q);
      f_watch_stored : assert (!chk_watch_q || chk_watch_stored == chk_watch_data_q);
      // reachability
      f_cover_push_pop_full : cover (pps_fifo_push && chk_pop && (chk_level_q == LevelFull));
      f_cover_drop : cover (chk_drop);
      f_cover_watch_last : cover (chk_watch_out && (chk_level_q == LevelFull));
    end
  end
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) chk_watch_out |-> head == chk_watch_data_q);

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level_q == chk_level_q);

  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level_q <= LevelFull);

  a_drop_newest :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_irq_overflow == chk_drop);

  a_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_irq_not_empty == (chk_level_q != '0));

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    PtrWidth'(wr_ptr_q - rd_ptr_q) == PtrWidth'(level_q));

  a_watch_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_watch_q |-> chk_watch_ahead_q < chk_level_q);

  a_watch_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_watch_q |-> chk_watch_stored == chk_watch_data_q);

  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    pps_fifo_push && chk_pop && (chk_level_q == LevelFull));
`endif

  // verilator lint_on SYNCASYNCNET

endmodule

bind wtt_regs_fifo wtt_regs_fifo_props #(
    .Depth(Depth)
) u_regs_fifo_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .pps_fifo_push     (pps_fifo_push),
    .pps_fifo_entry    (pps_fifo_entry),
    .pop_read          (pop_read),
    .head              (head),
    .wr_ptr_q          (wr_ptr_q),
    .rd_ptr_q          (rd_ptr_q),
    .level_q           (level_q),
    .mem_word_q        (u_ram.mem_word_q),
    .fifo_irq_not_empty(fifo_irq_not_empty),
    .fifo_irq_overflow (fifo_irq_overflow)
);
