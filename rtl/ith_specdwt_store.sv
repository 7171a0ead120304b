// Word ring of the spectral transform: one or two words written a cycle at the
// write pointer, one or two consecutive words read a cycle at the read pointer.
// Two one-read one-write RAM banks hold the even and the odd word addresses, so
// any two consecutive words sit in different banks. Read data comes one cycle
// after the request, word rp on rd_w0_o and word rp + 1 on rd_w1_o.
//
// No flow control: the owner reserves room before anything is written and reads
// only words that are written.

module ith_specdwt_store
  import ith_pkg::*;
#(
    parameter  int unsigned Depth = 512,
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we0_i,
    input  logic             we1_i,
    input  logic [WordW-1:0] wdata0_i,
    input  logic [WordW-1:0] wdata1_i,
    input  logic [      1:0] rd_n_i,
    output logic [WordW-1:0] rd_w0_o,
    output logic [WordW-1:0] rd_w1_o
);

  localparam int unsigned BankDepth = Depth / 2;
  localparam int unsigned BankW = PtrW - 1;

  logic [PtrW-1:0] wp_q, rp_q;
  logic [BankW-1:0] wp_hi1, rp_hi1;  // (pointer + 1) >> 1 for an odd pointer
  assign wp_hi1 = wp_q[PtrW-1:1] + BankW'(1);
  assign rp_hi1 = rp_q[PtrW-1:1] + BankW'(1);

  logic [1:0] bank_we;
  logic [1:0][BankW-1:0] bank_waddr, bank_raddr;
  logic [1:0][WordW-1:0] bank_wdata, bank_rdata;
  logic re;

  // word wp goes to bank wp[0], word wp + 1 to the other one
  always_comb begin
    if (!wp_q[0]) begin
      bank_we[0] = we0_i;
      bank_waddr[0] = wp_q[PtrW-1:1];
      bank_wdata[0] = wdata0_i;
      bank_we[1] = we1_i;
      bank_waddr[1] = wp_q[PtrW-1:1];
      bank_wdata[1] = wdata1_i;
    end else begin
      bank_we[1] = we0_i;
      bank_waddr[1] = wp_q[PtrW-1:1];
      bank_wdata[1] = wdata0_i;
      bank_we[0] = we1_i;
      bank_waddr[0] = wp_hi1;
      bank_wdata[0] = wdata1_i;
    end
  end

  assign re = (rd_n_i != 2'd0);
  assign bank_raddr[1] = rp_q[PtrW-1:1];
  assign bank_raddr[0] = rp_q[0] ? rp_hi1 : rp_q[PtrW-1:1];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ith_ram_1r1w #(
        .Depth(BankDepth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (re),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  logic rsel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_q   <= '0;
      rp_q   <= '0;
      rsel_q <= 1'b0;
    end else begin
      wp_q <= wp_q + PtrW'(we0_i) + PtrW'(we1_i);
      rp_q <= rp_q + PtrW'(rd_n_i);
      if (re) rsel_q <= rp_q[0];
    end
  end

  assign rd_w0_o = rsel_q ? bank_rdata[1] : bank_rdata[0];
  assign rd_w1_o = rsel_q ? bank_rdata[0] : bank_rdata[1];

  `include "ith_assert.svh"
  `ITH_ASSERT(second_word_after_first, we1_i |-> we0_i)
  `ITH_ASSERT(read_at_most_two, rd_n_i != 2'd3)
  `ITH_ASSERT_INIT(depth_pow2, Depth >= 4 && (1 << PtrW) == Depth)

endmodule
