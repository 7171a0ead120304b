// Length store of the walker. The sizing pass writes its length words here one
// after another, and the writing pass reads them back as runs of consecutive
// words, one run per item. A run is read ahead into a small buffer, and the
// RAM's read address and enable are flops decided a cycle early, so no
// handshake of the walker reaches the RAM macros in the cycle it settles.

module ith_pack_lengths
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                we_i,
    input logic [LenAddrW-1:0] waddr_i,
    input logic [  CwLenW-1:0] wdata_i,

    input logic                run_start_i,
    input logic [LenAddrW-1:0] run_first_i,
    input logic [  ClassW-1:0] run_words_i,

    output logic              word_valid_o,
    input  logic              word_ready_i,
    output logic [CwLenW-1:0] word_o
);

  `include "ith_assert.svh"

  // Four entries keep one word a cycle flowing, because a read is decided
  // two cycles before its word can be pushed and the pops of those cycles
  // are not counted.
  localparam int unsigned Depth = 4;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned FillW = $clog2(Depth + 1);

  // read side
  logic read_q;
  logic [LenAddrW-1:0] raddr_q;
  logic [ClassW-1:0] left_q;
  logic arrive_q;
  logic [CwLenW-1:0] rdata;

  ith_ram_1r1w #(
      .Depth(LenSlots),
      .Width(CwLenW)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (read_q),
      .raddr_i(raddr_q),
      .rdata_o(rdata)
  );

  // read-ahead buffer, first word fall-through
  logic [CwLenW-1:0] words_q [Depth];
  logic [IndexW-1:0] head_q;
  logic [ FillW-1:0] count_q;
  logic [IndexW-1:0] tail;
  logic pop, push, room;

  assign tail = head_q + IndexW'(count_q);
  assign word_valid_o = (count_q != '0) || arrive_q;
  assign word_o = (count_q != '0) ? words_q[head_q] : rdata;
  assign pop = word_valid_o && word_ready_i;
  assign push = arrive_q && ((count_q != '0) || !pop);

  // The room check counts every word already read or being read and none of
  // this cycle's pops, so it never waits for the ready.
  assign room = ((FillW + 1)'(count_q) + (FillW + 1)'(arrive_q) + (FillW + 1)'(read_q)) <
      (FillW + 1)'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      raddr_q  <= '0;
      left_q   <= '0;
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= read_q;
      if (run_start_i) begin
        read_q  <= 1'b1;
        raddr_q <= run_first_i;
        left_q  <= run_words_i - 1'b1;
      end else if (left_q != '0 && room) begin
        read_q  <= 1'b1;
        raddr_q <= raddr_q + 1'b1;
        left_q  <= left_q - 1'b1;
      end else begin
        read_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop && count_q != '0) head_q <= head_q + 1'b1;
      count_q <= count_q + FillW'(push) - FillW'(pop && count_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) words_q[tail] <= rdata;
  end

  `ITH_ASSERT(run_starts_empty,
              run_start_i |-> !read_q && !arrive_q && count_q == '0 && left_q == '0)
  `ITH_ASSERT(run_has_words, run_start_i |-> run_words_i != '0)
  `ITH_ASSERT(buffer_never_overflows, push |-> count_q < FillW'(Depth) || pop)
  `ITH_ASSERT(no_pop_when_empty, word_ready_i |-> word_valid_o)
  `ITH_ASSERT(no_read_while_writing, read_q |-> !we_i)

endmodule
