// Pipelined product of a signed value and a 12-bit unsigned factor, four stages

module ith_sched_mul #(
    parameter  int unsigned AW   = 26,
    parameter  int unsigned TagW = 4,
    localparam int unsigned BW   = 12,
    localparam int unsigned PW   = AW + BW
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic        [TagW-1:0] tag_i,
    input  logic signed [  AW-1:0] a_i,
    input  logic        [  BW-1:0] b_i,
    output logic                   valid_o,
    output logic        [TagW-1:0] tag_o,
    output logic signed [  PW-1:0] product_o
);

  `include "ith_assert.svh"

  localparam int unsigned Digits = BW / 2;

  logic [3:0] valid_q;
  logic [3:0][TagW-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q   <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
      tag_q   <= {tag_q[2:0], tag_i};
    end
  end

  // two-bit digits of the factor: 0, a, 2a or 3a
  logic signed [PW-1:0] digit_q[Digits];

  always_ff @(posedge clk_i) begin
    for (int d = 0; d < Digits; d++) begin
      logic signed [PW-1:0] a;
      a = PW'(a_i);
      unique case (b_i[2*d+:2])
        2'd0: digit_q[d] <= '0;
        2'd1: digit_q[d] <= a;
        2'd2: digit_q[d] <= a <<< 1;
        default: digit_q[d] <= a + (a <<< 1);
      endcase
    end
  end

  // pairs of digits, then pairs of pairs
  logic signed [PW-1:0] pair_q[3];
  logic signed [PW-1:0] quad_q[2];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 3; p++) begin
      pair_q[p] <= digit_q[2*p] + (digit_q[2*p+1] <<< 2);
    end
    quad_q[0] <= pair_q[0] + (pair_q[1] <<< 4);
    quad_q[1] <= pair_q[2] <<< 8;
    product_o <= quad_q[0] + quad_q[1];
  end

  assign valid_o = valid_q[3];
  assign tag_o   = tag_q[3];

  `ITH_ASSERT_INIT(factor_width, BW == 12)

endmodule
