// Finalize of a hull handed over by ith_rda_hull: the points are read from the
// bank bottom to top, one a clock, each adding its rate step to the segment's
// slope histogram and filling one 64-bit entry of the group's RD table. Entry 0
// of the first beat holds the point count and the top bitplane. Full beats go
// to a small queue in front of the RD table writer.

module ith_rda_fin
  import ith_pkg::*;
  import ith_rda_pkg::*;
#(
    parameter int unsigned SegIdxW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    grp_valid_i,
    output logic                    grp_ready_o,
    input  hull_grp_t               grp_i,
    input  logic      [SegIdxW-1:0] grp_seg_i,
    input  logic      [OffsetW-1:0] grp_stride_i,
    output logic                    busy_o,

    output logic                stack_re_o,
    output logic   [StackW-1:0] stack_raddr_o,
    input  point_t              stack_rdata_i,

    output logic               add_valid_o,
    output logic [SegIdxW-1:0] add_seg_o,
    output logic [ SlopeW-1:0] add_bin_o,
    output logic [  RateW-1:0] add_step_o,

    output logic                beat_valid_o,
    input  logic                beat_ready_i,
    output logic [ SegIdxW-1:0] beat_seg_o,
    output logic [ OffsetW-1:0] beat_offset_o,
    output logic [AxiDataW-1:0] beat_data_o,
    output logic                push_o,
    output logic [ SegIdxW-1:0] push_seg_o,

    output logic                 done_o,
    output logic [  SegIdxW-1:0] done_seg_o,
    output logic                 done_empty_o,
    output logic [BitplaneW-1:0] done_top_o
);

  `include "ith_assert.svh"

  typedef enum logic [1:0] {
    FIN_IDLE,
    FIN_RUN,
    FIN_FLUSH,
    FIN_DONE
  } fin_state_e;

  // The group record and the points are read in part.
  // verilator lint_off UNUSEDSIGNAL
  fin_state_e state_q;
  hull_grp_t grp_q;
  logic [SegIdxW-1:0] seg_q;
  logic [OffsetW-1:0] base_q;
  logic [StackW-1:0] next_q, use_index_q;
  logic use_valid_q;
  logic [RateW-1:0] prev_rate_q;
  logic [1:0] lane_q;
  logic [AxiDataW-1:0] beat_q;
  logic [OffsetW-1:0] offset_q;

  assign grp_ready_o = (state_q == FIN_IDLE);
  assign busy_o = (state_q != FIN_IDLE);

  // the point in use: from the bank, or from the hull's window
  point_t point;
  logic   use_last;
  logic [StackW-1:0] banked, from_top;
  // verilator lint_on UNUSEDSIGNAL
  always_comb begin
    banked = grp_q.depth - StackW'(grp_q.held);
    from_top = grp_q.depth - use_index_q;
    point = stack_rdata_i;
    for (int w = 0; w < int'(HullWindow); w++) begin
      if (use_index_q > banked && from_top == StackW'(w)) point = grp_q.window[w];
    end
    use_last = (use_index_q == grp_q.depth);
  end

  logic [AxiDataW-1:0] beat_next;
  always_comb begin
    beat_next = beat_q;
    beat_next[64*lane_q+:64] = {point.rate, 13'd0, point.bin, point.chunk};
  end

  // A full beat, or the last one, needs room in the queue; otherwise the
  // stage stops and the bank keeps its read data.
  logic beat_push, beat_in_ready, stall;
  assign beat_push = (state_q == FIN_RUN && use_valid_q && (lane_q == 2'd3 || use_last)) ||
      (state_q == FIN_FLUSH);
  assign stall = beat_push && !beat_in_ready;

  assign stack_re_o = (state_q == FIN_RUN) && !stall && (next_q <= banked);
  assign stack_raddr_o = next_q;

  assign add_valid_o = (state_q == FIN_RUN) && use_valid_q && !stall;
  assign add_seg_o = seg_q;
  assign add_bin_o = point.bin;
  assign add_step_o = point.rate - prev_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FIN_IDLE;
      grp_q <= '0;
      seg_q <= '0;
      base_q <= '0;
      next_q <= '0;
      use_index_q <= '0;
      use_valid_q <= 1'b0;
      prev_rate_q <= '0;
      lane_q <= '0;
      beat_q <= '0;
      offset_q <= '0;
    end else begin
      unique case (state_q)
        FIN_IDLE: begin
          if (grp_valid_i) begin
            grp_q <= grp_i;
            seg_q <= grp_seg_i;
            base_q <= OffsetW'(grp_i.group) * grp_stride_i;
            next_q <= StackW'(1);
            use_valid_q <= 1'b0;
            prev_rate_q <= '0;
            lane_q <= 2'd1;
            beat_q <= {192'd0, 49'd0, grp_i.top_bitplane, 10'(grp_i.depth)};
            offset_q <= '0;
            state_q <= (grp_i.depth == '0) ? FIN_FLUSH : FIN_RUN;
          end
        end

        FIN_RUN: begin
          if (!stall) begin
            use_valid_q <= (next_q <= grp_q.depth);
            use_index_q <= next_q;
            if (next_q <= grp_q.depth) next_q <= next_q + 1'b1;
            if (use_valid_q) begin
              beat_q <= beat_next;
              prev_rate_q <= point.rate;
              lane_q <= lane_q + 1'b1;
              if (lane_q == 2'd3) begin
                beat_q   <= '0;
                offset_q <= offset_q + OffsetW'(BeatBytes);
              end
              if (use_last) state_q <= FIN_DONE;
            end
          end
        end

        // the header-only beat of a hull without points
        FIN_FLUSH: begin
          if (beat_in_ready) state_q <= FIN_DONE;
        end

        FIN_DONE: begin
          state_q <= FIN_IDLE;
        end

        default: state_q <= FIN_IDLE;
      endcase
    end
  end

  assign done_o = (state_q == FIN_DONE);
  assign done_seg_o = seg_q;
  assign done_empty_o = grp_q.empty;
  assign done_top_o = grp_q.top_bitplane;

  // RD table beats
  localparam int unsigned BeatW = SegIdxW + OffsetW + AxiDataW;
  logic [BeatW-1:0] beat_in, beat_out;
  logic [2:0] beat_count;

  assign beat_in = {seg_q, base_q + offset_q, (state_q == FIN_FLUSH) ? beat_q : beat_next};

  ith_fifo #(
      .Width(BeatW),
      .Depth(4)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  assign {beat_seg_o, beat_offset_o, beat_data_o} = beat_out;
  assign push_o = beat_push && beat_in_ready;
  assign push_seg_o = seg_q;

  `ITH_ASSERT(take_only_when_idle, grp_valid_i && grp_ready_o |-> state_q == FIN_IDLE)
  `ITH_ASSERT(beats_bounded, beat_count <= 3'd4)
  `ITH_ASSERT(points_in_order,
              add_valid_o |-> use_index_q >= StackW'(1) && use_index_q <= grp_q.depth)
  `ITH_ASSERT(steps_never_negative, add_valid_o |-> point.rate >= prev_rate_q)

endmodule
