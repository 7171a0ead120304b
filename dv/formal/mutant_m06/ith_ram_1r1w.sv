// RAM of free contents for the M06 miter. Each stuck bank returns its own free
// word from the harness, picked by the bank number that the harness binds into
// the instance, so bank b of both copies reads the same word. The harness
// asserts that both copies drive the same reads and writes.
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

  assign rdata_o = Width'(ith_mutant_m06_formal.stuck_word[u_bank.Bank]);

endmodule
