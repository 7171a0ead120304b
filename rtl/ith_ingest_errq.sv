// Error entry queue of one port, taking up to two entries per cycle. An entry
// that finds the queue full is lost, as at the error log, because an error
// storm must never hold the port.

module ith_ingest_errq
  import ith_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     first_valid_i,
    input  err_evt_t first_i,
    input  logic     second_valid_i,
    input  err_evt_t second_i,
    output logic     valid_o,
    input  logic     ready_i,
    output err_evt_t err_o
);

  `include "ith_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = $clog2(Depth + 1);

  err_evt_t mem_q[Depth];
  logic [PtrW-1:0] wr_q, rd_q;
  logic [CntW-1:0] count_q;
  logic pop;
  logic [CntW-1:0] free;
  logic take_first, take_second;

  assign pop = valid_o && ready_i;
  assign free = CntW'(Depth) - count_q;
  assign take_first = first_valid_i && (free != '0);
  assign take_second = second_valid_i && (free > CntW'(take_first));
  assign valid_o = (count_q != '0);
  assign err_o = mem_q[rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      wr_q <= wr_q + PtrW'(take_first) + PtrW'(take_second);
      rd_q <= rd_q + PtrW'(pop);
      count_q <= count_q + CntW'(take_first) + CntW'(take_second) - CntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_first) begin
      mem_q[wr_q] <= first_i;
    end
    if (take_second) begin
      mem_q[wr_q+PtrW'(take_first)] <= second_i;
    end
  end

  `ITH_ASSERT_INIT(depth_power_of_two, (Depth >= 2) && ((Depth & (Depth - 1)) == 0))
  `ITH_ASSERT(count_in_range, count_q <= CntW'(Depth))

endmodule
