// Fixed delay of a valid and its payload, with the valid of every stage

module ith_delay #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] data_i,
    output logic [Depth-1:0] stage_valid_o,
    output logic             valid_o,
    output logic [Width-1:0] data_o
);

  `include "ith_assert.svh"

  logic [Depth-1:0] valid_q;
  logic [Width-1:0] data_q[Depth];

  // only the valids are reset, so the payload stages stay plain flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Depth-2:0], valid_i};
  end

  always_ff @(posedge clk_i) begin
    data_q[0] <= data_i;
    for (int i = 1; i < int'(Depth); i++) data_q[i] <= data_q[i-1];
  end

  assign stage_valid_o = valid_q;
  assign valid_o = valid_q[Depth-1];
  assign data_o = data_q[Depth-1];

  `ITH_ASSERT_INIT(depth_two_or_more, Depth >= 2)

endmodule
