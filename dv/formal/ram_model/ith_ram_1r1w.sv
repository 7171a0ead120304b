// RAM of free contents for the mutant miters. Each instance reads the free
// word of the key that the harness binds into it (ith_formal_ram_key), from
// the harness input that ITH_RAM_WORDS names, so the same instance of both
// copies reads the same word. The harness asserts that both copies drive the
// same reads and writes, and two real RAMs would then return the same word.
module ith_ram_1r1w #(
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

  assign rdata_o = Width'(`ITH_RAM_WORDS[u_key.Key]);

endmodule
