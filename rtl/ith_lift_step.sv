// One fixed-point lifting step, y = t + ((c * (a + b) + 32768) >> 16), with c
// chosen by the filter (the 5/3 steps are the same step with c = -32768 or
// 16384). keep_i passes a value through unchanged: it selects c = 0 when the
// step has a target t, and c = 65536 (the identity) for a scaling step. The
// constants are expanded in canonical signed digits at elaboration, and the
// shifted terms, t and the rounding constant are reduced by a carry-save tree
// in this module, so that the second stage is a single 32-bit add. There is no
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
  localparam int CKeep = UseT ? 0 : (1 << Frac);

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

  function automatic bit used_digit(input int unsigned k);
    return csd_digit(C97, k) != 0 || csd_digit(C53, k) != 0 || csd_digit(CKeep, k) != 0;
  endfunction

  function automatic int unsigned num_slots();
    int unsigned s;
    s = 0;
    for (int unsigned k = 0; k < NumDig; k++) begin
      if (used_digit(k)) s++;
    end
    return s;
  endfunction

  // bit position of slot j
  function automatic int unsigned slot_pos(input int unsigned j);
    int unsigned s, p;
    s = 0;
    p = 0;
    for (int unsigned k = 0; k < NumDig; k++) begin
      if (used_digit(k)) begin
        if (s == j) p = k;
        s++;
      end
    end
    return p;
  endfunction

  // A term of digit -1 at k adds (~x) << k, whose low k bits are zero, so the
  // missing 2^k of each such term goes into the constant.
  function automatic logic [AccW-1:0] round_const(input int c, input int unsigned num_in);
    logic [AccW-1:0] r;
    r = AccW'(1 << (Frac - 1));
    for (int unsigned k = 0; k < NumDig; k++) begin
      if (csd_digit(c, k) < 0) r = r + AccW'(num_in << k);
    end
    return r;
  endfunction

  // operands left after lv levels of 3:2 compressors
  function automatic int unsigned csa_count(input int unsigned n0, input int unsigned lv);
    int unsigned n;
    n = n0;
    for (int unsigned i = 0; i < lv; i++) begin
      n = 2 * (n / 3) + (n % 3);
    end
    return n;
  endfunction

  function automatic int unsigned csa_levels(input int unsigned n0);
    int unsigned n, l;
    n = n0;
    l = 0;
    while (n > 2) begin
      n = 2 * (n / 3) + (n % 3);
      l++;
    end
    return l;
  endfunction

  localparam int unsigned NumSlots = num_slots();
  localparam int unsigned NumIn = UseB ? 2 : 1;
  localparam int unsigned NumTerms = NumSlots * NumIn + (UseT ? 1 : 0) + 1;
  localparam int unsigned NumLv = csa_levels(NumTerms);
  localparam logic [AccW-1:0] K97 = round_const(C97, NumIn);
  localparam logic [AccW-1:0] K53 = round_const(C53, NumIn);
  localparam logic [AccW-1:0] KKeep = round_const(CKeep, NumIn);

  `include "ith_assert.svh"
  `ITH_ASSERT_INIT(
      const_range,
      C97 > -(1 << (NumDig - 2)) && C97 < (1 << (NumDig - 2)) && C53 > -(1 << (NumDig - 2)) && C53 < (1 << (NumDig - 2)))

  // Shifted terms
  logic [NumIn-1:0][AccW-1:0] ops;
  logic [NumTerms-1:0][AccW-1:0] terms;

  assign ops[0] = {{(AccW - WordW) {a_i[WordW-1]}}, a_i};
  if (UseB) begin : g_b
    assign ops[NumIn-1] = {{(AccW - WordW) {b_i[WordW-1]}}, b_i};
  end

  for (genvar i = 0; i < int'(NumIn); i++) begin : g_in
    for (genvar j = 0; j < int'(NumSlots); j++) begin : g_slot
      localparam int unsigned K = slot_pos(j);
      localparam int D97 = csd_digit(C97, K);
      localparam int D53 = csd_digit(C53, K);
      localparam int DKeep = csd_digit(CKeep, K);
      logic [AccW-1:0] shifted, inverted;
      logic pos, neg;
      assign shifted = ops[i] << K;
      assign inverted = (~ops[i]) << K;
      always_comb begin
        if (keep_i) begin
          pos = DKeep > 0;
          neg = DKeep < 0;
        end else if (filter_i == FILTER_97) begin
          pos = D97 > 0;
          neg = D97 < 0;
        end else begin
          pos = D53 > 0;
          neg = D53 < 0;
        end
      end
      assign terms[i*NumSlots+j] = pos ? shifted : (neg ? inverted : '0);
    end
  end

  if (UseT) begin : g_t
    assign terms[NumSlots*NumIn] = {t_i, {Frac{1'b0}}};
  end
  assign terms[NumTerms-1] = keep_i ? KKeep : ((filter_i == FILTER_97) ? K97 : K53);

  // Carry-save tree, modulo 2^AccW
  logic [AccW-1:0] cs[NumLv+1][NumTerms]  /* verilator split_var */;

  for (genvar n = 0; n < int'(NumTerms); n++) begin : g_cs_in
    assign cs[0][n] = terms[n];
  end

  for (genvar lv = 0; lv < int'(NumLv); lv++) begin : g_lv
    localparam int unsigned Ni = csa_count(NumTerms, lv);
    localparam int unsigned Ng = Ni / 3;
    localparam int unsigned Nr = Ni % 3;
    localparam int unsigned No = 2 * Ng + Nr;
    for (genvar g = 0; g < int'(Ng); g++) begin : g_fa
      logic [AccW-1:0] x, y, z;
      assign x = cs[lv][3*g];
      assign y = cs[lv][3*g+1];
      assign z = cs[lv][3*g+2];
      assign cs[lv+1][2*g] = x ^ y ^ z;
      assign cs[lv+1][2*g+1] = {
        ((x[AccW-2:0] & y[AccW-2:0]) | (x[AccW-2:0] & z[AccW-2:0]) | (y[AccW-2:0] & z[AccW-2:0])),
        1'b0
      };
    end
    for (genvar r = 0; r < int'(Nr); r++) begin : g_pass
      assign cs[lv+1][2*Ng+r] = cs[lv][3*Ng+r];
    end
    for (genvar u = int'(No); u < int'(NumTerms); u++) begin : g_unused
      assign cs[lv+1][u] = '0;
    end
  end

  // Stage 1 also adds the 16 fraction bits, which only give a carry into the
  // result, so that stage 2 is one 32-bit add with a carry in.
  logic [AccW-1:0] cs_sum, cs_carry;
  logic [Frac:0] low;
  logic [WordW-1:0] sum_q, carry_q;
  logic cin_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordW:0] total;  // bit 0 only carries cin into the sum
  /* verilator lint_on UNUSEDSIGNAL */

  assign cs_sum = cs[NumLv][0];
  assign cs_carry = cs[NumLv][1];
  assign low = {1'b0, cs_sum[Frac-1:0]} + {1'b0, cs_carry[Frac-1:0]};

  always_ff @(posedge clk_i) begin
    sum_q   <= cs_sum[AccW-1:Frac];
    carry_q <= cs_carry[AccW-1:Frac];
    cin_q   <= low[Frac];
  end

  assign total = {sum_q, 1'b1} + {carry_q, cin_q};

  always_ff @(posedge clk_i) begin
    y_o <= total[WordW:1];
  end

endmodule
