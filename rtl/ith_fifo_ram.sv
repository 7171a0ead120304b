// Synchronous FIFO on a one-read one-write RAM. A two-entry output stage hides
// the RAM read latency, so the output is first word fall-through and a pop can
// happen every cycle.

module ith_fifo_ram #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 1024,
    localparam int unsigned CountW = $clog2(Depth + 3)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "ith_assert.svh"

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RamCntW = $clog2(Depth + 1);

  logic [AddrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [RamCntW-1:0] ram_count_q;
  logic read_pending_q;
  logic ram_re;
  logic [Width-1:0] ram_rdata;

  logic stage_in_ready;
  logic [1:0] stage_count;

  logic push;
  assign push = in_valid_i && in_ready_o;
  assign in_ready_o = (ram_count_q != RamCntW'(Depth));

  // read from the RAM whenever the output stage has room for it, counting the
  // word that is already on its way
  logic [1:0] occupancy;
  assign occupancy = stage_count + 2'(read_pending_q);
  assign ram_re = (ram_count_q != '0) && ((occupancy < 2'd2) || (out_valid_o && out_ready_i));

  ith_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == AddrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (ram_re) rd_ptr_q <= (rd_ptr_q == AddrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + RamCntW'(push) - RamCntW'(ram_re);
      read_pending_q <= ram_re;
    end
  end

  logic [1:0] stage_cnt_raw;

  ith_fifo #(
      .Width(Width),
      .Depth(2)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (stage_in_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (stage_cnt_raw)
  );

  assign stage_count = stage_cnt_raw;
  assign count_o = CountW'(ram_count_q) + CountW'(stage_count) + CountW'(read_pending_q);

  `ITH_ASSERT(stage_never_overflows, read_pending_q |-> stage_in_ready)

endmodule
