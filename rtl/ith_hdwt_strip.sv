// Strip engine: H2 on LL1 rows and H3 on LL2 rows for ith_vdwt. The rows of a
// band block arrive strip by strip, so the lifting state of every (context,
// level, row, band) lives in RAM between strips and vdwt may switch context at
// any strip boundary. A beat of either level is issued only when the output
// queue of that level has room for everything already in flight, and LL2 goes
// first, so the V1, H2, V2, H3, V3 chain never waits on itself.

module ith_hdwt_strip
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  geom_t       [NumCtx-1:0] geom_i,
    input  logic                     ll1_valid_i,
    output logic                     ll1_ready_o,
    input  strip_beat_t              ll1_i,
    output logic                     h2_valid_o,
    input  logic                     h2_ready_i,
    output strip_beat_t              h2_o,
    input  logic                     ll2_valid_i,
    output logic                     ll2_ready_o,
    input  strip_beat_t              ll2_i,
    output logic                     h3_valid_o,
    input  logic                     h3_ready_i,
    output strip_beat_t              h3_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned Depth = NumCtx * 256;
  localparam int unsigned Latency = LiftLatency;
  localparam int unsigned RecDepth = 48;
  localparam int unsigned RecCntW = $clog2(RecDepth + 1);

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    filter_e          filter;
    logic             level3;
    logic [LineW-1:0] row;
    logic [2:0]       band;
    logic             main_out;
    logic             tail_out;
    logic [ColW-1:0]  col_main;
    logic [ColW-1:0]  half;
  } op_t;

  // one issued beat and its results
  typedef struct packed {
    op_t                   op;
    logic [7:0][WordW-1:0] coef;  // main low, main high, tail low, tail high; two bands each
  } rec_t;

  logic alive_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // issue, LL2 first
  logic credit2, credit3, take2, take3;
  strip_beat_t in;
  op_t op;
  lift_in_t lane_in[2];
  logic [$clog2(Depth)-1:0] lane_addr;

  assign take3 = alive_q && ll2_valid_i && credit3;
  assign take2 = alive_q && !take3 && ll1_valid_i && credit2;
  assign ll2_ready_o = take3;
  assign ll1_ready_o = take2;
  assign in = take3 ? ll2_i : ll1_i;

  always_comb begin
    logic [CtxIdxW-1:0] c;
    logic [ColW-1:0] width, j;
    logic f97;
    c = in.ctx[CtxIdxW-1:0];
    width = take3 ? ColW'({geom_i[c].w8_m1, 1'b0}) + ColW'(2) :
        ColW'({geom_i[c].w8_m1, 2'b00}) + ColW'(4);
    f97 = (in.filter == FILTER_97);
    op = '0;
    op.ctx = in.ctx;
    op.filter = in.filter;
    op.level3 = take3;
    op.row = in.row;
    op.band = in.band;
    op.half = width >> 1;
    lane_in[0] = '0;
    if (in.col == '0) lane_in[0].op = LIFT_FIRST;
    else if (in.col == width - 1'b1) lane_in[0].op = LIFT_LAST;
    else if (in.col[0]) lane_in[0].op = LIFT_ODD;
    else lane_in[0].op = LIFT_EVEN;
    j = (lane_in[0].op == LIFT_LAST) ? op.half : (in.col >> 1);
    lane_in[0].filter = in.filter;
    lane_in[0].first = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == ColW'(1));
    lane_in[0].second = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == ColW'(2));
    op.main_out = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (!f97 || j >= ColW'(2));
    op.tail_out = (lane_in[0].op == LIFT_LAST) && f97;
    op.col_main = j - (f97 ? ColW'(2) : ColW'(1));
    lane_in[1] = lane_in[0];
    lane_in[0].x = in.coef0;
    lane_in[1].x = in.coef1;
  end

  assign lane_addr = $clog2(Depth)'({in.ctx[CtxIdxW-1:0], take3, in.row[4:0], in.band[2:1]});

  logic [1:0][WordW-1:0] lane_lo, lane_hi, lane_lo_tail, lane_hi_tail;
  for (genvar l = 0; l < 2; l++) begin : g_lane
    ith_hdwt_lift #(
        .Depth(Depth)
    ) u_lift (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (take2 || take3),
        .addr_i   (lane_addr),
        .in_i     (lane_in[l]),
        .lo_o     (lane_lo[l]),
        .hi_o     (lane_hi[l]),
        .lo_tail_o(lane_lo_tail[l]),
        .hi_tail_o(lane_hi_tail[l])
    );
  end

  op_t op_q[Latency];
  logic [Latency-1:0] valid2_q, valid3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= '0;
      valid3_q <= '0;
    end else begin
      valid2_q <= {valid2_q[Latency-2:0], take2};
      valid3_q <= {valid3_q[Latency-2:0], take3};
    end
  end

  always_ff @(posedge clk_i) begin
    op_q[0] <= op;
    for (int i = 1; i < int'(Latency); i++) op_q[i] <= op_q[i-1];
  end

  rec_t rec;
  assign rec.op = op_q[Latency-1];
  assign rec.coef = {
    lane_hi_tail[1],
    lane_hi_tail[0],
    lane_lo_tail[1],
    lane_lo_tail[0],
    lane_hi[1],
    lane_hi[0],
    lane_lo[1],
    lane_lo[0]
  };

  // per level: record queue and serializer
  logic [RecCntW:0] inflight2, inflight3;
  always_comb begin
    inflight2 = '0;
    inflight3 = '0;
    for (int i = 0; i < int'(Latency); i++) begin
      inflight2 = inflight2 + (RecCntW + 1)'(valid2_q[i]);
      inflight3 = inflight3 + (RecCntW + 1)'(valid3_q[i]);
    end
  end

  logic [1:0] push, in_ready, out_valid, pop;
  logic [1:0][RecCntW-1:0] count;
  rec_t head[2];
  logic [1:0][1:0] part_q;
  strip_beat_t out_beat[2];
  logic [1:0] out_ready;

  assign push[0] = valid2_q[Latency-1] && (rec.op.main_out || rec.op.tail_out);
  assign push[1] = valid3_q[Latency-1] && (rec.op.main_out || rec.op.tail_out);
  assign credit2 = ((RecCntW + 1)'(count[0]) + inflight2) < (RecCntW + 1)'(RecDepth - 1);
  assign credit3 = ((RecCntW + 1)'(count[1]) + inflight3) < (RecCntW + 1)'(RecDepth - 1);
  assign h2_valid_o = out_valid[0];
  assign h3_valid_o = out_valid[1];
  assign h2_o = out_beat[0];
  assign h3_o = out_beat[1];
  assign out_ready[0] = h2_ready_i;
  assign out_ready[1] = h3_ready_i;

  for (genvar v = 0; v < 2; v++) begin : g_level
    ith_fifo_ram #(
        .Width($bits(rec_t)),
        .Depth(RecDepth)
    ) u_rec_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push[v]),
        .in_ready_o (in_ready[v]),
        .in_data_i  (rec),
        .out_valid_o(out_valid[v]),
        .out_ready_i(pop[v]),
        .out_data_o (head[v]),
        .count_o    (count[v])
    );

    // parts in order: main low, main high, tail low, tail high
    logic [1:0] part;
    logic last_part;
    assign part = head[v].op.main_out ? part_q[v] : (part_q[v] | 2'b10);
    assign last_part = head[v].op.tail_out ? (part == 2'd3) : (part == 2'd1);
    assign pop[v] = out_valid[v] && out_ready[v] && last_part;

    always_comb begin
      out_beat[v].ctx = head[v].op.ctx;
      out_beat[v].filter = head[v].op.filter;
      out_beat[v].row = head[v].op.row;
      out_beat[v].band = head[v].op.band;
      if (!part[1]) begin
        out_beat[v].col = head[v].op.col_main + (part[0] ? head[v].op.half : '0);
      end else begin
        out_beat[v].col = head[v].op.half - 1'b1 + (part[0] ? head[v].op.half : '0);
      end
      out_beat[v].coef0 = head[v].coef[{part, 1'b0}];
      out_beat[v].coef1 = head[v].coef[{part, 1'b1}];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) part_q[v] <= '0;
      else if (out_valid[v] && out_ready[v]) part_q[v] <= last_part ? '0 : part + 1'b1;
    end

    `ITH_ASSERT(rec_room, push[v] |-> in_ready[v])
  end

  `ITH_ASSERT_HANDSHAKE(h2_hs, h2_valid_o, h2_ready_i, h2_o)
  `ITH_ASSERT_HANDSHAKE(h3_hs, h3_valid_o, h3_ready_i, h3_o)
  `ITH_ASSERT(ll1_band_even, ll1_valid_i && ll1_ready_o |-> !ll1_i.band[0])
  `ITH_ASSERT(ll2_band_even, ll2_valid_i && ll2_ready_o |-> !ll2_i.band[0])
  `ITH_ASSERT(row_in_range, take2 || take3 |-> in.row < LineW'(32))

endmodule
