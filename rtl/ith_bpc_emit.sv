// Bin emitter of one lane: sends the pending bins of each visited node, one
// per clock, counts them against the bin cap and stops right after the bin
// that reaches it. A node that ends its chunk offers the cut once its bins
// are sent.

module ith_bpc_emit
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       group_init_i,
    input  logic                       kill_i,
    input  logic                       lossless_i,
    input  logic       [BinCountW-1:0] cap_i,
    input  logic                       node_valid_i,
    output logic                       node_ready_o,
    input  node_bins_t                 node_i,
    output logic                       bin_valid_o,
    input  logic                       bin_ready_i,
    output logic       [   MqCtxW-1:0] bin_cx_o,
    output logic                       bin_o,
    output logic                       cut_valid_o,
    input  logic                       cut_take_i,
    output logic                       dist_valid_o,
    output dist_kind_e                 dist_kind_o,
    output logic       [       UW-1:0] dist_u_o,
    output logic                       busy_o,
    output logic                       cap_hit_o
);

  `include "ith_assert.svh"

  logic fifo_valid, fifo_pop, fifo_in_ready, bypass;
  node_bins_t fifo_node;
  node_bins_t cur_q;
  logic stopped_q;

  // an idle emitter takes a node straight from the walker, which saves a
  // clock at the start of every chunk
  logic cur_empty;
  assign cur_empty = (cur_q.pend == '0) && !cur_q.cut;
  assign bypass = node_valid_i && !fifo_valid && cur_empty && !stopped_q && !kill_i;
  assign node_ready_o = bypass || fifo_in_ready;

  ith_fifo #(
      .Width($bits(node_bins_t)),
      .Depth(4)
  ) u_node_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i || group_init_i),
      .in_valid_i (node_valid_i && !bypass),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (node_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_node),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  logic [BinCountW-1:0] left_q;
  logic [1:0] sel;
  logic [3:0] sel_onehot, pend_next;
  logic accept, hit;

  always_comb begin
    sel = SLOT_GRAND;
    for (int i = 3; i >= 0; i--) if (cur_q.pend[i]) sel = 2'(i);
    sel_onehot = 4'b0001 << sel;
  end

  assign pend_next = cur_q.pend & ~sel_onehot;
  assign bin_valid_o = (cur_q.pend != '0) && !stopped_q;
  assign accept = bin_valid_o && bin_ready_i;
  // bins left before the cap, so the stop decision is a compare with one
  assign hit = accept && !lossless_i && (left_q == BinCountW'(1));
  assign cut_valid_o = cur_q.cut && (cur_q.pend == '0) && !stopped_q;
  assign fifo_pop = fifo_valid && !stopped_q && !kill_i &&
      (cur_empty || (accept && (pend_next == '0) && !hit && !cur_q.cut) || cut_take_i);

  always_comb begin
    unique case (sel)
      SLOT_MAG:  bin_cx_o = cur_q.mag_cx;
      SLOT_SIGN: bin_cx_o = MqCtxW'(8);
      SLOT_DESC: bin_cx_o = MqCtxW'(11) + MqCtxW'(cur_q.q);
      default:   bin_cx_o = MqCtxW'(15) + MqCtxW'(cur_q.q);
    endcase
  end
  assign bin_o = cur_q.bits[sel];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q     <= '0;
      stopped_q <= 1'b0;
      left_q    <= '0;
    end else if (group_init_i) begin
      cur_q     <= '0;
      stopped_q <= 1'b0;
      left_q    <= cap_i;
    end else begin
      if (kill_i || hit) begin
        cur_q.pend <= '0;
        cur_q.cut  <= 1'b0;
      end else if (fifo_pop) begin
        cur_q <= fifo_node;
      end else if (bypass) begin
        cur_q <= node_i;
      end else if (cut_take_i) begin
        cur_q.cut <= 1'b0;
      end else if (accept) begin
        cur_q.pend <= pend_next;
      end
      if (accept) left_q <= left_q - 1'b1;
      if (hit) stopped_q <= 1'b1;
    end
  end

  assign dist_valid_o = accept && (sel == SLOT_MAG);
  assign dist_kind_o = cur_q.kind;
  assign dist_u_o = cur_q.u;
  assign busy_o = fifo_valid || !cur_empty;
  assign cap_hit_o = stopped_q;

  `ITH_ASSERT(no_bin_after_cap, stopped_q |-> !bin_valid_o)
  `ITH_ASSERT(node_has_bin, fifo_pop |-> fifo_node.pend[SLOT_MAG] || fifo_node.cut)
  `ITH_ASSERT(cut_when_offered, cut_take_i |-> cut_valid_o)
  `ITH_ASSERT(bypass_keeps_order, bypass |-> !fifo_valid && !fifo_pop)
  `ITH_ASSERT(count_below_cap, bin_valid_o && !lossless_i |-> left_q != '0)
  `ITH_ASSERT(bin_hold, bin_valid_o && !bin_ready_i && !kill_i |=> bin_valid_o)
  `ITH_ASSERT(bin_stable, bin_valid_o && !bin_ready_i && !kill_i |=> $stable({bin_cx_o, bin_o}))
  `ITH_ASSERT_KNOWN(bin_valid_known, bin_valid_o)

endmodule
