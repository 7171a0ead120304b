// Slope histograms of ith_rda, one bank per segment. Finalize adds each rate
// step to its bin by a read, a registered old count and a write, and the walk
// scans a bank from the top bin down, clearing each bin as it reads it. After
// reset every bank is swept to zero before the first cutoff is taken.

module ith_rda_hist
  import ith_pkg::*;
  import ith_rda_pkg::*;
#(
    parameter int unsigned Segs    = 8,
    parameter int unsigned SegIdxW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_o,

    input logic               add_valid_i,
    input logic [SegIdxW-1:0] add_seg_i,
    input logic [ SlopeW-1:0] add_bin_i,
    input logic [  RateW-1:0] add_step_i,

    input  logic [SegIdxW-1:0] scan_seg_i,
    input  logic               scan_re_i,
    input  logic [ SlopeW-1:0] scan_bin_i,
    input  logic               scan_clear_i,
    input  logic [ SlopeW-1:0] scan_clear_bin_i,
    output logic [  RateW-1:0] scan_count_o
);

  `include "ith_assert.svh"

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------

  logic init_q;
  logic [SlopeW-1:0] init_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_bin_q <= '0;
    end else if (init_q) begin
      init_bin_q <= init_bin_q + 1'b1;
      if (init_bin_q == BinMax) init_q <= 1'b0;
    end
  end

  assign init_o = init_q;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [Segs-1:0] hist_re, hist_we;
  logic [Segs-1:0][SlopeW-1:0] hist_raddr, hist_waddr;
  logic [Segs-1:0][RateW-1:0] hist_wdata, hist_rdata;

  for (genvar s = 0; s < Segs; s++) begin : g_hist
    ith_ram_1r1w #(
        .Depth(SlopeBins),
        .Width(RateW)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (hist_we[s]),
        .waddr_i(hist_waddr[s]),
        .wdata_i(hist_wdata[s]),
        .re_i   (hist_re[s]),
        .raddr_i(hist_raddr[s]),
        .rdata_o(hist_rdata[s])
    );
  end

  assign scan_count_o = hist_rdata[scan_seg_i];

  // ---------------------------------------------------------------------------
  // Add
  // ---------------------------------------------------------------------------

  // Histogram add of a finalized step: read, register the old count, then
  // write the sum. The count is registered because the macro read data and a
  // 32-bit add do not fit in one cycle. Points of a group have falling bins,
  // and groups are at least three clocks apart, so a bin is never read before
  // its write.
  logic hist_add_q, hist_write_q;
  logic [SlopeW-1:0] hist_bin_q, hist_write_bin_q;
  logic [RateW-1:0] hist_step_q, hist_write_step_q, hist_old_q;
  logic [SegIdxW-1:0] hist_seg_q, hist_write_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_add_q <= 1'b0;
      hist_bin_q <= '0;
      hist_step_q <= '0;
      hist_seg_q <= '0;
      hist_write_q <= 1'b0;
      hist_write_bin_q <= '0;
      hist_write_step_q <= '0;
      hist_write_seg_q <= '0;
      hist_old_q <= '0;
    end else begin
      hist_add_q <= add_valid_i;
      hist_bin_q <= add_bin_i;
      hist_step_q <= add_step_i;
      hist_seg_q <= add_seg_i;

      hist_write_q <= hist_add_q;
      hist_write_bin_q <= hist_bin_q;
      hist_write_step_q <= hist_step_q;
      hist_write_seg_q <= hist_seg_q;
      hist_old_q <= hist_rdata[hist_seg_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < Segs; s++) begin
      hist_re[s] = 1'b0;
      hist_raddr[s] = hist_bin_q;
      hist_we[s] = 1'b0;
      hist_waddr[s] = hist_bin_q;
      hist_wdata[s] = '0;
    end
    // finalize owns the segment it adds to, the walk the one it scans
    hist_re[add_seg_i] = add_valid_i;
    hist_raddr[add_seg_i] = add_bin_i;
    if (hist_write_q) begin
      hist_we[hist_write_seg_q] = 1'b1;
      hist_waddr[hist_write_seg_q] = hist_write_bin_q;
      hist_wdata[hist_write_seg_q] = hist_old_q + hist_write_step_q;
    end
    if (scan_re_i) begin
      hist_re[scan_seg_i] = 1'b1;
      hist_raddr[scan_seg_i] = scan_bin_i;
    end
    if (scan_clear_i) begin
      hist_we[scan_seg_i] = 1'b1;
      hist_waddr[scan_seg_i] = scan_clear_bin_i;
      hist_wdata[scan_seg_i] = '0;
    end
    if (init_q) begin
      for (int s = 0; s < Segs; s++) begin
        hist_we[s] = 1'b1;
        hist_waddr[s] = init_bin_q;
        hist_wdata[s] = '0;
      end
    end
  end

  `ITH_ASSERT(
      hist_no_read_of_pending_bin,
      hist_write_q && hist_re[hist_write_seg_q] |-> hist_raddr[hist_write_seg_q] != hist_write_bin_q)
  // the scan starts only after the last add of its segment is written
  `ITH_ASSERT(
      scan_after_adds,
      scan_re_i |-> !(add_valid_i && add_seg_i == scan_seg_i) && !(hist_add_q && hist_seg_q == scan_seg_i) && !(hist_write_q && hist_write_seg_q == scan_seg_i))
  `ITH_ASSERT(hist_no_read_of_bin_in_add,
              hist_add_q && hist_re[hist_seg_q] |-> hist_raddr[hist_seg_q] != hist_bin_q)

endmodule
