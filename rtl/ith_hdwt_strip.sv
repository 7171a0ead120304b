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
  // state words per context: 32 LL1 rows and 16 LL2 rows of four band pairs
  localparam int unsigned RowSlots = 48;
  localparam int unsigned Depth = RowSlots << (CtxIdxW + 2);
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

  // issue into an input register, LL2 first
  logic credit2_q, credit3_q, take2, take3;
  logic in_valid_q, in_level3_q;
  strip_beat_t in_q;
  op_t op;
  lift_in_t lane_in[2];
  logic [$clog2(Depth)-1:0] lane_addr;

  assign take3 = alive_q && ll2_valid_i && credit3_q;
  assign take2 = alive_q && !take3 && ll1_valid_i && credit2_q;
  assign ll2_ready_o = take3;
  assign ll1_ready_o = take2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_level3_q <= 1'b0;
    end else begin
      in_valid_q  <= take2 || take3;
      in_level3_q <= take3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take2 || take3) in_q <= take3 ? ll2_i : ll1_i;
  end

  always_comb begin
    logic [CtxIdxW-1:0] c;
    logic [ColW-1:0] width, j;
    logic f97;
    c = in_q.ctx[CtxIdxW-1:0];
    width = in_level3_q ? ColW'({geom_i[c].w8_m1, 1'b0}) + ColW'(2) :
        ColW'({geom_i[c].w8_m1, 2'b00}) + ColW'(4);
    f97 = (in_q.filter == FILTER_97);
    op = '0;
    op.ctx = in_q.ctx;
    op.filter = in_q.filter;
    op.level3 = in_level3_q;
    op.row = in_q.row;
    op.band = in_q.band;
    op.half = width >> 1;
    lane_in[0] = '0;
    if (in_q.col == '0) lane_in[0].op = LIFT_FIRST;
    else if (in_q.col == width - 1'b1) lane_in[0].op = LIFT_LAST;
    else if (in_q.col[0]) lane_in[0].op = LIFT_ODD;
    else lane_in[0].op = LIFT_EVEN;
    j = (lane_in[0].op == LIFT_LAST) ? op.half : (in_q.col >> 1);
    lane_in[0].filter = in_q.filter;
    lane_in[0].first = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == ColW'(1));
    lane_in[0].second = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == ColW'(2));
    op.main_out = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (!f97 || j >= ColW'(2));
    op.tail_out = (lane_in[0].op == LIFT_LAST) && f97;
    op.col_main = j - (f97 ? ColW'(2) : ColW'(1));
    lane_in[1] = lane_in[0];
    lane_in[0].x = in_q.coef0;
    lane_in[1].x = in_q.coef1;
  end

  // state word {row slot, context, band pair}, LL2 rows after the LL1 ones
  logic [5:0] row_slot;
  assign row_slot  = in_level3_q ? {2'b10, in_q.row[3:0]} : {1'b0, in_q.row[4:0]};
  assign lane_addr = {row_slot, in_q.ctx[CtxIdxW-1:0], in_q.band[2:1]};

  logic [1:0][WordW-1:0] lane_lo, lane_hi, lane_lo_tail, lane_hi_tail;
  for (genvar l = 0; l < 2; l++) begin : g_lane
    ith_hdwt_lift #(
        .Depth(Depth)
    ) u_lift (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (in_valid_q),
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
      valid2_q <= {valid2_q[Latency-2:0], in_valid_q && !in_level3_q};
      valid3_q <= {valid3_q[Latency-2:0], in_valid_q && in_level3_q};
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
  //
  // Beats in flight are counted from the take to the end of the lanes. The
  // credit for the next clock compares against one record less, because the
  // queue count it uses is a clock old.
  logic [RecCntW:0] inflight2_q, inflight3_q, inflight2, inflight3;
  logic [1:0][RecCntW-1:0] count;

  assign inflight2 = inflight2_q + (RecCntW + 1)'(take2) - (RecCntW + 1)'(valid2_q[Latency-1]);
  assign inflight3 = inflight3_q + (RecCntW + 1)'(take3) - (RecCntW + 1)'(valid3_q[Latency-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight2_q <= '0;
      inflight3_q <= '0;
      credit2_q   <= 1'b0;
      credit3_q   <= 1'b0;
    end else begin
      inflight2_q <= inflight2;
      inflight3_q <= inflight3;
      credit2_q   <= ((RecCntW + 1)'(count[0]) + inflight2) < (RecCntW + 1)'(RecDepth - 2);
      credit3_q   <= ((RecCntW + 1)'(count[1]) + inflight3) < (RecCntW + 1)'(RecDepth - 2);
    end
  end

  logic [1:0] push, in_ready, out_valid, pop;
  rec_t head[2];
  logic [1:0][1:0] part_q;
  strip_beat_t out_beat[2];
  logic [1:0] out_ready;

  assign push[0] = valid2_q[Latency-1] && (rec.op.main_out || rec.op.tail_out);
  assign push[1] = valid3_q[Latency-1] && (rec.op.main_out || rec.op.tail_out);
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
  `ITH_ASSERT(row_in_range, in_valid_q |-> in_q.row < (in_level3_q ? LineW'(16) : LineW'(32)))
  `ITH_ASSERT(inflight2_in_range, inflight2_q <= (RecCntW + 1)'(Latency + 1))
  `ITH_ASSERT(inflight3_in_range, inflight3_q <= (RecCntW + 1)'(Latency + 1))

endmodule
