// RAM of free contents for the M14 miter. The same instance in both copies
// returns the same free word, taken from the harness, and the harness asserts
// that both copies drive the same reads and writes, so a real RAM would return
// the same word to both.
module ith_ram_1r1w
  import ith_pkg::*;
#(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  if (Width == $bits(mem_rdata_t)) begin : g_beats
    assign rdata_o = ith_mutant_m14_formal.beat_word;
  end else begin : g_table
    assign rdata_o = ith_mutant_m14_formal.table_word;
  end

endmodule
