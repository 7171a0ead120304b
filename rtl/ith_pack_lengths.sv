// Length store of the walker. The sizing pass writes its length words here one
// after another, and the writing pass reads them back as runs of consecutive
// words, one run per item, issued back to back. Words are read ahead into a
// small buffer, and every RAM port is a flop decided a cycle early, so no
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

    // a run of words, after a zero word when run_zero_i is set
    input  logic                run_valid_i,
    output logic                run_ready_o,
    input  logic [LenAddrW-1:0] run_first_i,
    input  logic [  ClassW-1:0] run_words_i,
    input  logic                run_zero_i,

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

  // Four banks by the top address bits, each with registered ports of its
  // own, so that one address flop drives a quarter of the store's macros.
  localparam int unsigned Banks = 4;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankAddrW = LenAddrW - BankW;

  // walk through the run
  logic issue, issue_zero, issue_read;
  logic [LenAddrW-1:0] issue_addr;
  logic read_q, read_zero_q;
  logic [BankW-1:0] read_bank_q;
  logic [LenAddrW-1:0] next_q;
  logic [ClassW-1:0] left_q;
  logic arrive_q, arrive_zero_q;
  logic [BankW-1:0] arrive_bank_q;
  logic [CwLenW-1:0] rdata;

  // read-ahead buffer
  logic [CwLenW-1:0] words_q[Depth];
  logic [IndexW-1:0] head_q;
  logic [FillW-1:0] count_q;
  logic [IndexW-1:0] tail;
  logic pop, push, room;

  // bank ports
  logic [Banks-1:0] bank_we_q, bank_re_q;
  logic [BankAddrW-1:0] bank_waddr_q[Banks];
  logic [BankAddrW-1:0] bank_raddr_q[Banks];
  logic [CwLenW-1:0] bank_wdata_q[Banks];
  logic [CwLenW-1:0] bank_rdata[Banks];

  logic [BankW-1:0] write_bank, issue_bank;
  assign write_bank = waddr_i[LenAddrW-1-:BankW];
  assign issue_bank = issue_addr[LenAddrW-1-:BankW];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic write_here, read_here;
    assign write_here = we_i && (write_bank == BankW'(b));
    assign read_here  = issue_read && (issue_bank == BankW'(b));

    ith_ram_1r1w #(
        .Depth(LenSlots / Banks),
        .Width(CwLenW)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (bank_we_q[b]),
        .waddr_i(bank_waddr_q[b]),
        .wdata_i(bank_wdata_q[b]),
        .re_i   (bank_re_q[b]),
        .raddr_i(bank_raddr_q[b]),
        .rdata_o(bank_rdata[b])
    );

    // The address copies load for their own bank only, which also keeps
    // synthesis from merging them into one register again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_we_q[b] <= 1'b0;
        bank_re_q[b] <= 1'b0;
        bank_waddr_q[b] <= '0;
        bank_wdata_q[b] <= '0;
        bank_raddr_q[b] <= '0;
      end else begin
        bank_we_q[b] <= write_here;
        bank_re_q[b] <= read_here;
        if (write_here) begin
          bank_waddr_q[b] <= waddr_i[BankAddrW-1:0];
          bank_wdata_q[b] <= wdata_i;
        end
        if (read_here) bank_raddr_q[b] <= issue_addr[BankAddrW-1:0];
      end
    end
  end

  assign rdata = arrive_zero_q ? '0 : bank_rdata[arrive_bank_q];

  // The room check counts every word already read or being read and none of
  // this cycle's pops, so it never waits for the ready.
  assign room = ((FillW + 1)'(count_q) + (FillW + 1)'(arrive_q) + (FillW + 1)'(read_q)) <
      (FillW + 1)'(Depth);

  // Next word, a cycle ahead of the bank ports. A new run is taken in the
  // cycle its first word issues, so one-word runs go out one a cycle. A zero
  // word takes a slot without a read.
  logic take_run;
  assign take_run = run_valid_i && (left_q == '0) && room;
  assign run_ready_o = take_run;
  assign issue = take_run || ((left_q != '0) && room);
  assign issue_zero = take_run && run_zero_i;
  assign issue_read = issue && !issue_zero;
  assign issue_addr = take_run ? run_first_i : next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_zero_q <= 1'b0;
      read_bank_q <= '0;
      next_q <= '0;
      left_q <= '0;
      arrive_q <= 1'b0;
      arrive_zero_q <= 1'b0;
      arrive_bank_q <= '0;
    end else begin
      read_q <= issue;
      read_zero_q <= issue_zero;
      arrive_q <= read_q;
      arrive_zero_q <= read_zero_q;
      arrive_bank_q <= read_bank_q;
      if (issue) begin
        read_bank_q <= issue_bank;
        if (issue_zero) begin
          next_q <= issue_addr;
          left_q <= run_words_i;
        end else begin
          next_q <= issue_addr + 1'b1;
          left_q <= take_run ? run_words_i - 1'b1 : left_q - 1'b1;
        end
      end
    end
  end

  // buffer, first word fall-through
  assign tail = head_q + IndexW'(count_q);
  assign word_valid_o = (count_q != '0) || arrive_q;
  assign word_o = (count_q != '0) ? words_q[head_q] : rdata;
  assign pop = word_valid_o && word_ready_i;
  assign push = arrive_q && ((count_q != '0) || !pop);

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

  `ITH_ASSERT_HANDSHAKE(run, run_valid_i, run_ready_o, {run_first_i, run_words_i, run_zero_i})
  `ITH_ASSERT(run_has_words, run_valid_i |-> run_words_i != '0 || run_zero_i)
  `ITH_ASSERT(buffer_never_overflows, push |-> count_q < FillW'(Depth) || pop)
  `ITH_ASSERT(no_pop_when_empty, word_ready_i |-> word_valid_o)
  `ITH_ASSERT(one_bank_read, $onehot0(bank_re_q) && ((read_q && !read_zero_q) == (bank_re_q != '0)))
  `ITH_ASSERT(no_read_while_writing, read_q |-> !we_i && bank_we_q == '0)

endmodule
