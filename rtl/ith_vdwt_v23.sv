// V2 and V3 of ith_vdwt in one pair of lanes. H2 and H3 rows from the strip
// engine are lifted down their columns, one beat (two bands) per clock, H3
// first. A V2 or V3 column lives inside one strip, so its state is addressed by
// level, column modulo 4, low or high half and band pair. LL2 rows go back to
// the strip engine at Lxy 3; all other results go to group buffer B.

module ith_vdwt_v23
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter  int unsigned NumCtx  = 4,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned AddrBW  = CtxIdxW + 2 + 2 + 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic        [ NumCtx-1:0][       6:0]      hc_i,
    input  logic        [ NumCtx-1:0][       8:0]      w8_i,
    input  logic        [ NumCtx-1:0]                  lxy3_i,
    input  logic        [ NumCtx-1:0][       3:0]      par_i,
    input  logic        [ NumCtx-1:0][       3:0][3:0] drained_i,
    input  logic                                       h2_valid_i,
    output logic                                       h2_ready_o,
    input  strip_beat_t                                h2_i,
    input  logic                                       h3_valid_i,
    output logic                                       h3_ready_o,
    input  strip_beat_t                                h3_i,
    output logic                                       ll2_valid_o,
    input  logic                                       ll2_ready_i,
    output strip_beat_t                                ll2_o,
    output logic        [       63:0]                  b_we_o,
    output logic        [       63:0][AddrBW-1:0]      b_addr_o,
    output logic        [       63:0][ WordW-1:0]      b_data_o,
    output logic                                       words_valid_o,
    output logic        [CtxIdxW-1:0]                  words_job_o,
    output logic        [        1:0]                  words_ring_o,
    output logic        [        2:0]                  row_main_o,
    output logic        [        3:0]                  words_main_o,
    output logic        [        2:0]                  row_tail_o,
    output logic        [        3:0]                  words_tail_o
);

  `include "ith_assert.svh"

  localparam int unsigned Latency = LiftLatency;

  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [CtxW-1:0]    ctx;
    filter_e            filter;
    logic               level3;
    logic               high;
    logic [8:0]         index;     // column inside its half
    logic [2:0]         band;
    logic               to_ll2;
    logic               main_out;
    logic               tail_out;
    logic [4:0]         row_main;
    logic [4:0]         row_tail;
    logic [3:0]         words;     // words of one result row in buffer B
  } op_t;

  logic alive_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // a beat with its column inside its half, found before the queue
  typedef struct packed {
    strip_beat_t beat;
    logic        high;
    logic [8:0]  index;
  } beat_t;

  // H2 and H3 beats land in two-entry queues, so that the ready of either
  // channel comes from a register and not from the slot checks below
  logic h2_push, h3_push, h2_in_ready, h3_in_ready, h2_valid, h3_valid;
  logic take3, take2, credit;
  beat_t h2_in, h3_in, h2, h3;
  logic [1:0] h2_count, h3_count;

  always_comb begin
    logic [ColW-1:0] w2, w3;
    w2 = ColW'({w8_i[h2_i.ctx[CtxIdxW-1:0]], 1'b0});
    w3 = ColW'(w8_i[h3_i.ctx[CtxIdxW-1:0]]);
    h2_in.beat = h2_i;
    h2_in.high = (h2_i.col >= w2);
    h2_in.index = h2_in.high ? 9'(h2_i.col - w2) : 9'(h2_i.col);
    h3_in.beat = h3_i;
    h3_in.high = (h3_i.col >= w3);
    h3_in.index = h3_in.high ? 9'(h3_i.col - w3) : 9'(h3_i.col);
  end

  assign h2_ready_o = alive_q && h2_in_ready;
  assign h3_ready_o = alive_q && h3_in_ready;
  assign h2_push = h2_valid_i && h2_ready_o;
  assign h3_push = h3_valid_i && h3_ready_o;

  ith_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_h2_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (h2_push),
      .in_ready_o (h2_in_ready),
      .in_data_i  (h2_in),
      .out_valid_o(h2_valid),
      .out_ready_i(take2),
      .out_data_o (h2),
      .count_o    (h2_count)
  );

  ith_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_h3_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (h3_push),
      .in_ready_o (h3_in_ready),
      .in_data_i  (h3_in),
      .out_valid_o(h3_valid),
      .out_ready_i(take3),
      .out_data_o (h3),
      .count_o    (h3_count)
  );

  // pick a beat, H3 first
  beat_t pick;
  strip_beat_t in;
  op_t op;
  lift_in_t lane_in[2];
  logic [5:0] lane_addr;

  // The newer column of a slot writes only group rows its older column has
  // drained. The two differ in bit 2 of the group column (index / 2 for V2,
  // index for V3), and rows up to row / 2 (V3) or row / 4 (V2) bound the
  // group rows a beat can reach.
  logic ok2, ok3;
  always_comb begin
    logic [CtxIdxW-1:0] j2, j3;
    logic [2:0] g2, g3;
    j2  = h2.beat.ctx[CtxIdxW-1:0];
    j3  = h3.beat.ctx[CtxIdxW-1:0];
    g2  = h2.index[3:1];
    g3  = h3.index[2:0];
    ok2 = (g2[2] == par_i[j2][g2[1:0]]) || (4'(h2.beat.row >> 2) < drained_i[j2][g2[1:0]]);
    ok3 = (g3[2] == par_i[j3][g3[1:0]]) || (4'(h3.beat.row >> 1) < drained_i[j3][g3[1:0]]);
  end

  assign take3 = alive_q && h3_valid && ok3;
  assign take2 = alive_q && !take3 && h2_valid && credit && ok2;
  assign pick = take3 ? h3 : h2;
  assign in = pick.beat;

  always_comb begin
    logic [CtxIdxW-1:0] jb;
    logic [5:0] rows, half, j;
    logic f97;
    jb = in.ctx[CtxIdxW-1:0];
    rows = take3 ? 6'(hc_i[jb] >> 2) : 6'(hc_i[jb] >> 1);
    half = rows >> 1;
    f97 = (in.filter == FILTER_97);
    op = '0;
    op.job = jb;
    op.ctx = in.ctx;
    op.filter = in.filter;
    op.level3 = take3;
    op.high = pick.high;
    op.index = pick.index;
    op.band = in.band;
    op.to_ll2 = !take3 && !op.high && lxy3_i[jb];
    lane_in[0] = '0;
    if (in.row == '0) lane_in[0].op = LIFT_FIRST;
    else if (6'(in.row) == rows - 6'd1) lane_in[0].op = LIFT_LAST;
    else if (in.row[0]) lane_in[0].op = LIFT_ODD;
    else lane_in[0].op = LIFT_EVEN;
    j = (lane_in[0].op == LIFT_LAST) ? half : 6'(in.row >> 1);
    lane_in[0].filter = in.filter;
    lane_in[0].first = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == 6'd1);
    lane_in[0].second = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == 6'd2);
    op.main_out = ((lane_in[0].op == LIFT_EVEN) && (!f97 || j >= 6'd2)) ||
        ((lane_in[0].op == LIFT_LAST) && (!f97 || j >= 6'd2));
    op.tail_out = (lane_in[0].op == LIFT_LAST) && f97;
    op.row_main = 5'(j - (f97 ? 6'd2 : 6'd1));
    op.row_tail = 5'(half - 6'd1);
    op.words = op.to_ll2 ? 4'd2 : 4'd4;
    lane_in[1] = lane_in[0];
    lane_in[0].x = in.coef0;
    lane_in[1].x = in.coef1;
  end

  assign lane_addr = {op.level3, op.index[1:0], op.high, op.band[2:1]};

  logic [1:0][WordW-1:0] lane_lo, lane_hi, lane_lo_tail, lane_hi_tail;
  for (genvar l = 0; l < 2; l++) begin : g_lane
    ith_hdwt_lift #(
        .Depth(64)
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

  op_t o;
  logic o_valid;
  logic [Latency-1:0] op_valid;

  ith_delay #(
      .Width($bits(op_t)),
      .Depth(Latency)
  ) u_op (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (take2 || take3),
      .data_i       (op),
      .stage_valid_o(op_valid),
      .valid_o      (o_valid),
      .data_o       (o)
  );

  // results into buffer B: bank {x[1:0], band parity, y[1:0], gr[0]}
  logic [1:0] o_ring;
  // ring slot of the group column: index for V3, index / 2 for V2
  assign o_ring = o.level3 ? o.index[1:0] : o.index[2:1];

  logic [3:0] b_words;

  always_comb begin
    b_words = '0;
    for (int b = 0; b < 64; b++) begin
      logic [5:0] bi;
      logic lane;
      logic [1:0] x;
      logic [4:0] row;
      logic [1:0] gr_high;
      logic hit, upper;
      bi = 6'(b);
      lane = bi[3];
      b_we_o[b] = 1'b0;
      b_data_o[b] = '0;
      gr_high = '0;
      hit = 1'b0;
      upper = 1'b0;
      row = '0;
      if (o.level3) begin
        // LL3 (0, 0), HL3 (0, 1), LH3 (1, 0), HH3 (1, 1)
        x = {1'b0, o.high};
        if (bi[5:4] == x && bi[2] == 1'b0) begin
          upper = bi[1];
          if (o.main_out && bi[0] == o.row_main[0]) begin
            hit = 1'b1;
            row = o.row_main;
          end else if (o.tail_out && bi[0] == o.row_tail[0]) begin
            hit = 1'b1;
            row = o.row_tail;
          end
          gr_high = row[2:1];
        end
      end else begin
        // LL2 and HL2 in rows 0 and 1, LH2 and HH2 in rows 2 and 3
        x = {o.high, o.index[0]};
        if (bi[5:4] == x && !(bi[2] == 1'b0 && o.to_ll2)) begin
          upper = bi[2];
          if (o.main_out && bi[1] == o.row_main[0]) begin
            hit = 1'b1;
            row = o.row_main;
          end else if (o.tail_out && bi[1] == o.row_tail[0]) begin
            hit = 1'b1;
            row = o.row_tail;
          end
          gr_high = row[3:2];
          hit = hit && (bi[0] == row[1]);
        end
      end
      if (o_valid && hit) begin
        b_we_o[b] = 1'b1;
        if (row == o.row_main && o.main_out) begin
          b_data_o[b] = upper ? lane_hi[lane] : lane_lo[lane];
        end else begin
          b_data_o[b] = upper ? lane_hi_tail[lane] : lane_lo_tail[lane];
        end
      end
      b_addr_o[b] = {o.job, o_ring, gr_high, o.band[2:1]};
      b_words = b_words + 4'(b_we_o[b]);
    end
  end

  // group rows: one L3 row (V3) or two L2 rows (V2) each
  assign words_valid_o = o_valid;
  assign words_job_o = o.job;
  assign words_ring_o = o_ring;
  assign words_main_o = o.main_out ? o.words : '0;
  assign words_tail_o = o.tail_out ? o.words : '0;
  assign row_main_o = o.level3 ? o.row_main[2:0] : o.row_main[3:1];
  assign row_tail_o = o.level3 ? o.row_tail[2:0] : o.row_tail[3:1];

  // LL2 rows back to the strip engine
  logic ll_push;
  assign ll_push = o_valid && o.to_ll2 && (o.main_out || o.tail_out);

  ith_vdwt_ll_queue #(
      .ColBits(9),
      .Stages (Latency)
  ) u_ll2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inflight_i (op_valid),
      .credit_o   (credit),
      .push_i     (ll_push),
      .main_i     (o.main_out),
      .tail_i     (o.tail_out),
      .ctx_i      (o.ctx),
      .filter_i   (o.filter),
      .row_main_i (o.row_main),
      .row_tail_i (o.row_tail),
      .col_i      (o.index),
      .band_i     (o.band),
      .main_coef_i(lane_lo),
      .tail_coef_i(lane_lo_tail),
      .out_valid_o(ll2_valid_o),
      .out_ready_i(ll2_ready_i),
      .out_o      (ll2_o)
  );

  // verilator lint_off UNUSEDSIGNAL
  // the column travels as its half and index
  logic unused;
  assign unused = ^{h2_count, h3_count, in.col};
  // verilator lint_on UNUSEDSIGNAL

  `ITH_ASSERT(b_words_match, o_valid |-> b_words == words_main_o + words_tail_o)
  `ITH_ASSERT(h2_beat_even, h2_push |-> !h2_i.band[0])
  `ITH_ASSERT(h3_beat_even, h3_push |-> !h3_i.band[0])

endmodule
