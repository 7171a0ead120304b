// One fixed-point lifting step, y = t + ((c * (a + b) + 32768) >> 16), with c
// chosen by the filter (the 5/3 steps are the same step with c = -32768 or
// 16384). Both constants are expanded in canonical signed digits at
// elaboration, and the shifted terms, t and the rounding constant are reduced
// by a carry-save tree, so the second stage is a single 32-bit add. keep_i
// forces c = 0, which lets a value pass through a step unchanged. There is no
// reset because this is datapath only.

module ith_lift_step
  import ith_pkg::*;
#(
    parameter int C97  = -103949,
    parameter int C53  = -32768,
    parameter bit UseB = 1'b1,
    parameter bit UseT = 1'b1
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  filter_e             filter_i,
    input  logic                keep_i,
    input  logic    [WordW-1:0] a_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // unused when the step has no second neighbour or no target (scaling)
    input  logic    [WordW-1:0] b_i,
    input  logic    [WordW-1:0] t_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [WordW-1:0] y_o
);

  localparam int unsigned Frac = 16;
  localparam int unsigned AccW = WordW + Frac;
  localparam int unsigned NumDig = 20;

  // canonical signed digit k of c: -1, 0 or 1
  function automatic int csd_digit(input int c, input int unsigned k);
    int n, d;
    n = c;
    d = 0;
    for (int unsigned i = 0; i <= k; i++) begin
      d = 0;
      if ((n & 1) != 0) begin
        d = 2 - (n & 3);
        n = n - d;
      end
      n = n >>> 1;
    end
    return d;
  endfunction

  function automatic int unsigned num_slots();
    int unsigned s;
    s = 0;
    for (int unsigned k = 0; k < NumDig; k++) begin
      if (csd_digit(C97, k) != 0 || csd_digit(C53, k) != 0) s++;
    end
    return s;
  endfunction

  // bit position of slot j
  function automatic int unsigned slot_pos(input int unsigned j);
    int unsigned s, p;
    s = 0;
    p = 0;
    for (int unsigned k = 0; k < NumDig; k++) begin
      if (csd_digit(C97, k) != 0 || csd_digit(C53, k) != 0) begin
        if (s == j) p = k;
        s++;
      end
    end
    return p;
  endfunction

  function automatic int unsigned num_neg(input int c);
    int unsigned s;
    s = 0;
    for (int unsigned k = 0; k < NumDig; k++) begin
      if (csd_digit(c, k) < 0) s++;
    end
    return s;
  endfunction

  localparam int unsigned NumSlots = num_slots();
  localparam int unsigned NumIn = UseB ? 2 : 1;
  localparam int unsigned NumTerms = NumSlots * NumIn + (UseT ? 1 : 0) + 1;
  localparam logic [AccW-1:0] K97 = AccW'((1 << (Frac - 1)) + num_neg(C97) * NumIn);
  localparam logic [AccW-1:0] K53 = AccW'((1 << (Frac - 1)) + num_neg(C53) * NumIn);

  `include "ith_assert.svh"
  `ITH_ASSERT_INIT(
      const_range,
      C97 > -(1 << (NumDig - 2)) && C97 < (1 << (NumDig - 2)) && C53 > -(1 << (NumDig - 2)) && C53 < (1 << (NumDig - 2)))

  logic [NumTerms-1:0][AccW-1:0] terms;
  logic [NumIn-1:0][AccW-1:0] ops;
  assign ops[0] = {{(AccW - WordW) {a_i[WordW-1]}}, a_i};
  if (UseB) begin : g_b
    assign ops[NumIn-1] = {{(AccW - WordW) {b_i[WordW-1]}}, b_i};
  end

  for (genvar i = 0; i < int'(NumIn); i++) begin : g_in
    for (genvar j = 0; j < int'(NumSlots); j++) begin : g_slot
      localparam int unsigned K = slot_pos(j);
      localparam int D97 = csd_digit(C97, K);
      localparam int D53 = csd_digit(C53, K);
      logic [AccW-1:0] shifted;
      logic pos, neg;
      assign shifted = ops[i] << K;
      assign pos = !keep_i && ((filter_i == FILTER_97) ? (D97 > 0) : (D53 > 0));
      assign neg = !keep_i && ((filter_i == FILTER_97) ? (D97 < 0) : (D53 < 0));
      assign terms[i*NumSlots+j] = pos ? shifted : (neg ? ~shifted : '0);
    end
  end

  if (UseT) begin : g_t
    assign terms[NumSlots*NumIn] = {t_i, {Frac{1'b0}}};
  end
  localparam logic [AccW-1:0] KHalf = AccW'(1 << (Frac - 1));
  assign terms[NumTerms-1] = keep_i ? KHalf : ((filter_i == FILTER_97) ? K97 : K53);

  logic [AccW-1:0] cs_sum, cs_carry;
  ith_specdwt_csa #(
      .N(NumTerms),
      .W(AccW)
  ) u_csa (
      .in_i   (terms),
      .sum_o  (cs_sum),
      .carry_o(cs_carry)
  );

  // Stage 1 also adds the 16 fraction bits, which only give a carry into the
  // result, so that stage 2 is one 32-bit add with a carry in.
  logic [Frac:0] low;
  logic [WordW-1:0] sum_q, carry_q;
  logic cin_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordW:0] total;  // bit 0 only carries cin into the sum
  /* verilator lint_on UNUSEDSIGNAL */

  assign low = {1'b0, cs_sum[Frac-1:0]} + {1'b0, cs_carry[Frac-1:0]};

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sum_q   <= cs_sum[AccW-1:Frac];
      carry_q <= cs_carry[AccW-1:Frac];
      cin_q   <= low[Frac];
    end
  end

  assign total = {sum_q, 1'b1} + {carry_q, cin_q};

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      y_o <= total[WordW:1];
    end
  end

endmodule
