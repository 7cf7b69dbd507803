// =============================================================================
// wtt_ram_flop.sv : flop-based memory, asynchronous read
// =============================================================================

module wtt_ram_flop #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [        Width-1:0] wr_data,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [        Width-1:0] rd_data
);

  logic [Depth-1:0][Width-1:0] mem_word_q;

  for (genvar w = 0; w < Depth; w++) begin : g_word
    logic word_write;

    assign word_write = wr_en && (wr_addr == w[$clog2(Depth)-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mem_word_q[w] <= '0;
      end else if (word_write) begin
        mem_word_q[w] <= wr_data;
      end
    end
  end

  assign rd_data = mem_word_q[rd_addr];

endmodule
