// V1 of ith_vdwt. A read beat holds one to eight positions of a strip row, and
// each position is lifted down its column one band pair a clock in two lanes
// (even and odd bands). A decoded operation travels beside the lanes to say
// where the results go: buffer A, or at Lxy 2 and 3 the LL1 record queue
// towards the strip engine for the low columns. The feeder may only go on
// while the queue has room for every operation in flight.

module ith_vdwt_v1
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter  int unsigned NumCtx  = 4,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned AddrAW  = CtxIdxW + 2 + 3 + 2 + 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic        [  NumCtx-1:0][       6:0] hc_i,
    input  logic        [  NumCtx-1:0][       3:0] pairs_i,
    input  logic        [  NumCtx-1:0][       1:0] row_lg_i,
    input  filter_e     [  NumCtx-1:0]             filter_i,
    input  logic        [  NumCtx-1:0][  LxyW-1:0] lxy_i,
    input  logic        [  NumCtx-1:0][  CtxW-1:0] ctx_i,
    input  logic                                   feed_i,
    input  vdwt_tag_t                              tag_i,
    input  logic        [AxiDataW-1:0]             data_i,
    output logic                                   credit_o,
    output logic                                   data_pop_o,
    output logic                                   tag_pop_o,
    output logic        [        63:0]             a_we_o,
    output logic        [        63:0][AddrAW-1:0] a_addr_o,
    output logic        [        63:0][ WordW-1:0] a_data_o,
    output logic                                   words_valid_o,
    output logic        [ CtxIdxW-1:0]             words_job_o,
    output logic        [         1:0]             words_ring_o,
    output logic        [         2:0]             words_row_o,
    output logic        [         3:0]             words_o,
    output logic                                   ll1_valid_o,
    input  logic                                   ll1_ready_i,
    output strip_beat_t                            ll1_o
);

  `include "ith_assert.svh"

  localparam int unsigned Latency = LiftLatency;

  // V1 operation, as it travels beside the lanes
  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [7:0]         gc;
    logic [2:0]         col;
    logic [1:0]         pair;
    logic [LineW-1:0]   row;
    logic               raw;
    logic               to_ll1;
    logic               main_out;
    logic               tail_out;
    logic [4:0]         row_main;
    logic [4:0]         row_tail;
    logic [3:0]         words;     // words this op writes to buffer A
  } vop_t;

  // ---------------------------------------------------------------------------
  // Feed
  // ---------------------------------------------------------------------------

  logic [1:0] pair_q, row_lg;
  logic [2:0] beat_q, pos_q, word0;
  logic pair_last, pos_last;
  vop_t vop;
  lift_in_t lane_in[2];
  logic [1:0][WordW-1:0] lane_lo, lane_hi, lane_lo_tail, lane_hi_tail;
  logic [4:0] lane_addr;

  always_comb begin
    logic [CtxIdxW-1:0] jb;
    logic [LineW-1:0] r, j, half;
    logic f97;
    jb = tag_i.job[CtxIdxW-1:0];
    r = tag_i.row + LineW'(beat_q >> row_lg);
    half = LineW'(hc_i[jb] >> 1);
    f97 = (filter_i[jb] == FILTER_97);
    vop = '0;
    vop.job = jb;
    vop.gc = tag_i.gc;
    unique case (row_lg)
      2'd3: vop.col = beat_q;
      2'd2: vop.col = {beat_q[1:0], pos_q[0]};
      2'd1: vop.col = {beat_q[0], pos_q[1:0]};
      default: vop.col = pos_q;
    endcase
    vop.pair = pair_q;
    vop.row = r;
    vop.raw = (lxy_i[jb] == '0);
    vop.to_ll1 = (lxy_i[jb] >= 2'd2) && !vop.col[2];
    lane_in[0] = '0;
    if (vop.raw) lane_in[0].op = LIFT_RAW;
    else if (r == '0) lane_in[0].op = LIFT_FIRST;
    else if ({1'b0, r} == hc_i[jb] - 7'd1) lane_in[0].op = LIFT_LAST;
    else if (r[0]) lane_in[0].op = LIFT_ODD;
    else lane_in[0].op = LIFT_EVEN;
    j = (lane_in[0].op == LIFT_LAST) ? half : (r >> 1);
    lane_in[0].filter = filter_i[jb];
    lane_in[0].first = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == LineW'(1));
    lane_in[0].second = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == LineW'(2));
    vop.main_out = vop.raw || (lane_in[0].op == LIFT_LAST) ||
        ((lane_in[0].op == LIFT_EVEN) && (!f97 || j >= LineW'(2)));
    vop.tail_out = (lane_in[0].op == LIFT_LAST) && f97;
    vop.row_main = 5'(j - (f97 ? LineW'(2) : LineW'(1)));
    vop.row_tail = 5'(half - 1'b1);
    if (vop.raw) vop.words = 4'd2;
    else vop.words = (vop.to_ll1 ? 4'd2 : 4'd4) * (4'(vop.main_out) + 4'(vop.tail_out));
    // a row of one band has no odd band
    lane_in[1]   = lane_in[0];
    lane_in[0].x = data_i[word0*WordW+:WordW];
    lane_in[1].x = (row_lg == '0) ? '0 : data_i[{word0[2:1], 1'b1}*WordW+:WordW];
  end

  // band 2 * pair of position pos sits in word pos * PB + 2 * pair of the beat
  assign row_lg = row_lg_i[tag_i.job[CtxIdxW-1:0]];
  assign word0 = 3'((pos_q << row_lg) + {pair_q, 1'b0});
  assign pair_last = ({2'b00, pair_q} == pairs_i[tag_i.job[CtxIdxW-1:0]] - 1'b1);
  assign pos_last = (pos_q == 3'(4'd7 >> row_lg));
  assign data_pop_o = feed_i && pair_last && pos_last;
  assign tag_pop_o = data_pop_o && (beat_q == tag_i.beats_m1);
  assign lane_addr = {vop.col, pair_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      pos_q  <= '0;
      beat_q <= '0;
    end else if (feed_i) begin
      pair_q <= pair_last ? '0 : pair_q + 1'b1;
      if (pair_last) pos_q <= pos_last ? '0 : pos_q + 1'b1;
      if (data_pop_o) beat_q <= (beat_q == tag_i.beats_m1) ? '0 : beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < 2; l++) begin : g_lane
    ith_hdwt_lift #(
        .Depth(32)
    ) u_lift (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (feed_i),
        .addr_i   (lane_addr),
        .in_i     (lane_in[l]),
        .lo_o     (lane_lo[l]),
        .hi_o     (lane_hi[l]),
        .lo_tail_o(lane_lo_tail[l]),
        .hi_tail_o(lane_hi_tail[l])
    );
  end

  vop_t vo;
  logic vo_valid;
  logic [Latency-1:0] vop_valid;

  ith_delay #(
      .Width($bits(vop_t)),
      .Depth(Latency)
  ) u_vop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (feed_i),
      .data_i       (vop),
      .stage_valid_o(vop_valid),
      .valid_o      (vo_valid),
      .data_o       (vo)
  );

  // ---------------------------------------------------------------------------
  // Buffer A
  // ---------------------------------------------------------------------------

  logic [3:0] a_words;

  always_comb begin
    a_words = '0;
    for (int b = 0; b < 64; b++) begin
      logic [5:0] bi;
      logic y1;
      logic [2:0] gr;
      logic lane;
      bi = 6'(b);
      lane = bi[2];
      a_we_o[b] = 1'b0;
      a_data_o[b] = '0;
      y1 = 1'b0;
      gr = '0;
      if (vo_valid && bi[5:3] == vo.col) begin
        if (vo.raw) begin
          if (bi[1] == vo.row[2] && bi[0] == vo.row[0]) begin
            a_we_o[b] = 1'b1;
            a_data_o[b] = lane_lo[lane];
            y1 = vo.row[1];
            gr = vo.row[5:3];
          end
        end else begin
          // low rows at y 0 to 3, high rows at 4 to 7
          if (vo.main_out && bi[0] == vo.row_main[0] && !(bi[1] == 1'b0 && vo.to_ll1)) begin
            a_we_o[b] = 1'b1;
            a_data_o[b] = bi[1] ? lane_hi[lane] : lane_lo[lane];
            y1 = vo.row_main[1];
            gr = vo.row_main[4:2];
          end else if (vo.tail_out && bi[0] == vo.row_tail[0] &&
                       !(bi[1] == 1'b0 && vo.to_ll1)) begin
            a_we_o[b] = 1'b1;
            a_data_o[b] = bi[1] ? lane_hi_tail[lane] : lane_lo_tail[lane];
            y1 = vo.row_tail[1];
            gr = vo.row_tail[4:2];
          end
        end
      end
      a_addr_o[b] = {vo.job, vo.gc[1:0], gr, vo.pair, y1};
      a_words     = a_words + 4'(a_we_o[b]);
    end
  end

  // main and tail rows of a result share their group row
  assign words_valid_o = vo_valid;
  assign words_job_o = vo.job;
  assign words_ring_o = vo.gc[1:0];
  assign words_o = vo.words;

  always_comb begin
    if (vo.raw) words_row_o = vo.row[5:3];
    else if (vo.main_out) words_row_o = vo.row_main[4:2];
    else words_row_o = vo.row_tail[4:2];
  end

  // ---------------------------------------------------------------------------
  // LL1 records
  // ---------------------------------------------------------------------------

  logic ll_push;
  assign ll_push = vo_valid && !vo.raw && vo.to_ll1 && (vo.main_out || vo.tail_out);

  ith_vdwt_ll_queue #(
      .ColBits(ColW),
      .Stages (Latency)
  ) u_ll1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inflight_i (vop_valid),
      .credit_o   (credit_o),
      .push_i     (ll_push),
      .main_i     (vo.main_out),
      .tail_i     (vo.tail_out),
      .ctx_i      (ctx_i[vo.job]),
      .filter_i   (filter_i[vo.job]),
      .row_main_i (vo.row_main),
      .row_tail_i (vo.row_tail),
      .col_i      (ColW'({vo.gc, vo.col[1:0]})),
      .band_i     ({vo.pair, 1'b0}),
      .main_coef_i(lane_lo),
      .tail_coef_i(lane_lo_tail),
      .out_valid_o(ll1_valid_o),
      .out_ready_i(ll1_ready_i),
      .out_o      (ll1_o)
  );

  `ITH_ASSERT(a_words_match, vo_valid |-> a_words == vo.words)

endmodule
