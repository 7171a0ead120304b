// One rounded lifting step, y = t + ((c * (a + b) + 32768) >> 16) modulo 2^32,
// with c = C97 or C53 by filter (18-bit signed constants). Five stages: the
// sum, three 11 by 18 partial products (the rounding constant rides on the low
// one), two adds that fold them, and the final add. A scaling step leaves out b
// and t (UseB, UseT = 0).

module ith_hdwt_step
  import ith_pkg::*;
#(
    parameter int C97  = -103949,
    parameter int C53  = -32768,
    parameter bit UseB = 1'b1,
    parameter bit UseT = 1'b1
) (
    input  logic                clk_i,
    input  filter_e             filter_i,
    input  logic    [WordW-1:0] a_i,
    input  logic    [WordW-1:0] b_i,
    input  logic    [WordW-1:0] t_i,
    output logic    [WordW-1:0] y_o
);

  localparam int unsigned KW = 18;
  localparam int unsigned PW = KW + 12;
  localparam logic signed [KW-1:0] K97 = KW'(C97);
  localparam logic signed [KW-1:0] K53 = KW'(C53);

  // sum
  logic signed [WordW:0] sum_q;
  logic signed [ KW-1:0] k_q;
  logic [WordW-1:0] t1_q, t2_q, t3_q, t4_q;

  always_ff @(posedge clk_i) begin
    if (UseB) sum_q <= $signed({a_i[WordW-1], a_i}) + $signed({b_i[WordW-1], b_i});
    else sum_q <= $signed({a_i[WordW-1], a_i});
    k_q  <= (filter_i == FILTER_97) ? K97 : K53;
    t1_q <= UseT ? t_i : '0;
  end

  // partial products of the sum in 11-bit pieces, the top one signed
  logic signed [PW-1:0] p0_q, p1_q, p2_q;

  always_ff @(posedge clk_i) begin
    p0_q <= $signed({1'b0, sum_q[10:0]}) * k_q + PW'(32768);
    p1_q <= PW'($signed({1'b0, sum_q[21:11]}) * k_q);
    p2_q <= PW'($signed(sum_q[32:22]) * k_q);
    t2_q <= t1_q;
  end

  // fold: (p2 << 22 + p1 << 11 + p0) >> 16
  logic signed [PW+11:0] low_q;
  logic signed [PW-1:0] p2_d_q;
  logic [WordW-1:0] step_q;

  always_ff @(posedge clk_i) begin
    low_q  <= ((PW + 12)'(p1_q) <<< 11) + (PW + 12)'(p0_q);
    p2_d_q <= p2_q;
    t3_q   <= t2_q;
  end

  always_ff @(posedge clk_i) begin
    step_q <= WordW'((WordW'(p2_d_q) << 6) + WordW'(low_q >>> 16));
    t4_q   <= t3_q;
  end

  always_ff @(posedge clk_i) begin
    y_o <= t4_q + step_q;
  end

endmodule
