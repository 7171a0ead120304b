// Vertical wavelet transform. Every job is one band block of one segment; the
// active jobs share vdwt strip by strip, where a strip is one group column
// (4 low and 4 high columns of the segment buffer, or 8 columns at Lxy 0) over
// all coded rows, and a token bucket per context holds each to its weight's
// share. The reader folds rows past the true line count, V1 runs in two lanes
// (even and odd bands), LL1 rows go to the strip engine in ith_hdwt and come
// back through V2 and V3 (ith_vdwt_v23), and ith_vdwt_write writes each group
// row of a group column to the coefficient store as soon as all its words are
// in. A slot's drained group rows take the next column of the slot while V2
// and V3 still finish the last rows of the previous one.

module ith_vdwt
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // sharing
    input  logic        [NumCtx-1:0]      ctx_enable_i,
    input  logic        [NumCtx-1:0][7:0] weight_i,
    input  logic                          share_lending_i,
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  vdwt_job_t                     job_i,
    output logic                          done_valid_o,
    input  logic                          done_ready_i,
    output vdwt_done_t                    done_o,
    output logic                          rd_req_valid_o,
    input  logic                          rd_req_ready_i,
    output mem_req_t                      rd_req_o,
    input  logic                          rd_data_valid_i,
    input  mem_rdata_t                    rd_data_i,
    output logic                          wr_req_valid_o,
    input  logic                          wr_req_ready_i,
    output mem_req_t                      wr_req_o,
    output logic                          wr_data_valid_o,
    input  logic                          wr_data_ready_i,
    output mem_wdata_t                    wr_data_o,
    input  logic                          wr_done_i,
    input  logic                          wr_err_i,
    // strip engine
    output logic                          ll1_valid_o,
    input  logic                          ll1_ready_i,
    output strip_beat_t                   ll1_o,
    input  logic                          h2_valid_i,
    output logic                          h2_ready_o,
    input  strip_beat_t                   h2_i,
    output logic                          ll2_valid_o,
    input  logic                          ll2_ready_i,
    output strip_beat_t                   ll2_o,
    input  logic                          h3_valid_i,
    output logic                          h3_ready_o,
    input  strip_beat_t                   h3_i
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned AddrAW = CtxIdxW + 2 + 3 + 2 + 1;
  localparam int unsigned AddrBW = CtxIdxW + 2 + 2 + 2;
  localparam int unsigned Latency = LiftLatency;
  localparam int unsigned RowCntW = 10;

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

  logic alive_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] active_q;
  vdwt_job_t job_q[NumCtx];
  logic [NumCtx-1:0][8:0] w8_q, nb_q;
  logic [NumCtx-1:0][6:0] hc_q;
  logic [NumCtx-1:0][3:0] gr_count_q, bands_q, pairs_q;
  logic [NumCtx-1:0][RowCntW-1:0] row_target_q;
  logic [NumCtx-1:0][8:0] next_gc_q, cols_left_q;
  logic [NumCtx-1:0][7:0] pending_q;
  logic [NumCtx-1:0][3:0] busy_q, newer_q, slot_par;
  logic [NumCtx-1:0][3:0][3:0] queued_q, drained_q;
  logic [NumCtx-1:0][3:0][7:0] row_done_q;
  logic [RowCntW-1:0] row_cnt_q[NumCtx][4][8];
  logic [7:0] slot_gc_q[NumCtx][4];
  logic [NumCtx-1:0][4:0] bb_q;
  logic [NumCtx-1:0] use_b_q, lxy3_q;
  logic [NumCtx-1:0][CtxW-1:0] ctx_q;
  logic [NumCtx-1:0][SlotW-1:0] coef_slot_q;

  logic [CtxIdxW-1:0] job_idx;
  logic job_take;
  logic [8:0] job_nb, job_left;
  logic [3:0] job_bands, job_pairs;
  logic [6:0] job_hc;

  assign job_idx = job_i.ctx[CtxIdxW-1:0];
  assign job_ready_o = alive_q && !active_q[job_idx];
  assign job_take = job_valid_i && job_ready_o;
  assign job_nb = {1'b0, job_i.geom.nb_m1} + 9'd1;
  assign job_left = job_nb - {1'b0, job_i.band_blk, 3'b000};
  assign job_bands = (job_left >= 9'd8) ? 4'd8 : job_left[3:0];
  assign job_hc = (job_i.lines + 7'd7) & 7'h78;
  assign job_pairs = (job_bands + 4'd1) >> 1;

  // write side events
  logic drain_valid, free_valid, wdone_valid, issue_valid;
  logic [CtxIdxW-1:0] drain_job, wdone_job, issue_job;
  logic [1:0] drain_ring;
  logic [2:0] drain_row;

  // finished jobs
  logic [NumCtx-1:0] finished;
  logic done_push, done_in_ready;
  logic [CtxIdxW-1:0] done_idx;
  vdwt_done_t done_in;
  logic [1:0] done_count;

  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_finished
    assign finished[c] = active_q[c] && (cols_left_q[c] == '0) && (pending_q[c] == '0);
  end

  always_comb begin
    done_idx = '0;
    for (int c = int'(NumCtx) - 1; c >= 0; c--) begin
      if (finished[c]) done_idx = CtxIdxW'(c);
    end
  end

  assign done_push = (finished != '0) && done_in_ready;
  assign done_in.ctx = ctx_q[done_idx];
  assign done_in.epoch = job_q[done_idx].epoch;
  assign done_in.coef_slot = job_q[done_idx].coef_slot;
  assign done_in.band_blk = job_q[done_idx].band_blk;
  assign done_in.last_blk = job_q[done_idx].last_blk;

  ith_fifo #(
      .Width($bits(vdwt_done_t)),
      .Depth(2)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (done_push),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (done_count)
  );

  // ---------------------------------------------------------------------------
  // Share
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0][5:0] units_q;
  logic [NumCtx-1:0] can_start;
  logic [CtxIdxW-1:0] pick;
  logic rd_busy, start;

  // a slot holds at most its older column and one newer one
  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_can
    assign can_start[c] = active_q[c] && (next_gc_q[c] != w8_q[c]) &&
        !newer_q[c][next_gc_q[c][1:0]];
  end

  ith_vdwt_share #(
      .NumCtx(NumCtx)
  ) u_share (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_enable_i   (ctx_enable_i),
      .weight_i       (weight_i),
      .share_lending_i(share_lending_i),
      .active_i       (active_q),
      .can_start_i    (can_start),
      .units_i        (units_q),
      .busy_i         (rd_busy),
      .start_o        (start),
      .pick_o         (pick)
  );

  logic [NumCtx-1:0] raw_q;
  logic [NumCtx-1:0][5:0] nbb_q;
  logic [NumCtx-1:0][6:0] lines_q;
  logic [NumCtx-1:0][SlotW-1:0] seg_slot_q;
  vdwt_tag_t tag_head;
  logic tag_valid, tag_pop, data_valid, data_pop;
  mem_rdata_t data_head;

  ith_vdwt_read #(
      .NumCtx(NumCtx)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .start_job_i    (pick),
      .start_gc_i     (next_gc_q[pick][7:0]),
      .raw_i          (raw_q),
      .hc_i           (hc_q),
      .lines_i        (lines_q),
      .w8_i           (w8_q),
      .nbb_i          (nbb_q),
      .bb_i           (bb_q),
      .seg_slot_i     (seg_slot_q),
      .ctx_i          (ctx_q),
      .busy_o         (rd_busy),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .tag_valid_o    (tag_valid),
      .tag_o          (tag_head),
      .tag_pop_i      (tag_pop),
      .data_valid_o   (data_valid),
      .data_o         (data_head),
      .data_pop_i     (data_pop)
  );

  // ---------------------------------------------------------------------------
  // V1
  // ---------------------------------------------------------------------------

  logic [1:0] pair_q;
  logic [2:0] beat_q;
  logic feed, pair_last, ll1_credit;
  vop_t vop;
  lift_in_t lane_in[2];
  logic [1:0][WordW-1:0] lane_lo, lane_hi, lane_lo_tail, lane_hi_tail;
  logic [4:0] lane_addr;

  always_comb begin
    logic [CtxIdxW-1:0] jb;
    logic [LineW-1:0] r, j, half;
    logic f97;
    jb = tag_head.job[CtxIdxW-1:0];
    r = tag_head.row;
    half = LineW'(hc_q[jb] >> 1);
    f97 = (job_q[jb].filter == FILTER_97);
    vop = '0;
    vop.job = jb;
    vop.gc = tag_head.gc;
    vop.col = tag_head.col + beat_q;
    vop.pair = pair_q;
    vop.row = r;
    vop.raw = (job_q[jb].geom.lxy == '0);
    vop.to_ll1 = (job_q[jb].geom.lxy >= 2'd2) && !vop.col[2];
    lane_in[0] = '0;
    if (vop.raw) lane_in[0].op = LIFT_RAW;
    else if (r == '0) lane_in[0].op = LIFT_FIRST;
    else if ({1'b0, r} == hc_q[jb] - 7'd1) lane_in[0].op = LIFT_LAST;
    else if (r[0]) lane_in[0].op = LIFT_ODD;
    else lane_in[0].op = LIFT_EVEN;
    j = (lane_in[0].op == LIFT_LAST) ? half : (r >> 1);
    lane_in[0].filter = job_q[jb].filter;
    lane_in[0].first = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == LineW'(1));
    lane_in[0].second = (lane_in[0].op inside {LIFT_EVEN, LIFT_LAST}) && (j == LineW'(2));
    vop.main_out = vop.raw || (lane_in[0].op == LIFT_LAST) ||
        ((lane_in[0].op == LIFT_EVEN) && (!f97 || j >= LineW'(2)));
    vop.tail_out = (lane_in[0].op == LIFT_LAST) && f97;
    vop.row_main = 5'(j - (f97 ? LineW'(2) : LineW'(1)));
    vop.row_tail = 5'(half - 1'b1);
    if (vop.raw) vop.words = 4'd2;
    else vop.words = (vop.to_ll1 ? 4'd2 : 4'd4) * (4'(vop.main_out) + 4'(vop.tail_out));
    lane_in[1]   = lane_in[0];
    lane_in[0].x = data_head.data[{pair_q, 1'b0}*WordW+:WordW];
    lane_in[1].x = data_head.data[{pair_q, 1'b1}*WordW+:WordW];
  end

  assign pair_last = ({2'b00, pair_q} == pairs_q[tag_head.job[CtxIdxW-1:0]] - 1'b1);
  // the newer column of a slot takes only group rows its older one has drained
  logic gate_ok;
  logic [CtxIdxW-1:0] gate_job;
  logic [1:0] gate_ring;
  assign gate_job = tag_head.job[CtxIdxW-1:0];
  assign gate_ring = tag_head.gc[1:0];
  assign gate_ok = (slot_gc_q[gate_job][gate_ring] == tag_head.gc) ||
      (newer_q[gate_job][gate_ring] &&
       (4'(tag_head.row >> 3) < drained_q[gate_job][gate_ring]));
  assign feed = data_valid && tag_valid && ll1_credit && gate_ok;
  assign data_pop = feed && pair_last;
  assign tag_pop = data_pop && (beat_q == tag_head.beats_m1);
  assign lane_addr = {vop.col, pair_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      beat_q <= '0;
    end else if (feed) begin
      pair_q <= pair_last ? '0 : pair_q + 1'b1;
      if (pair_last) beat_q <= (beat_q == tag_head.beats_m1) ? '0 : beat_q + 1'b1;
    end
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    ith_hdwt_lift #(
        .Depth(32)
    ) u_lift (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (feed),
        .addr_i   (lane_addr),
        .in_i     (lane_in[l]),
        .lo_o     (lane_lo[l]),
        .hi_o     (lane_hi[l]),
        .lo_tail_o(lane_lo_tail[l]),
        .hi_tail_o(lane_hi_tail[l])
    );
  end

  vop_t vop_q[Latency];
  logic [Latency-1:0] vop_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) vop_valid_q <= '0;
    else vop_valid_q <= {vop_valid_q[Latency-2:0], feed};
  end

  always_ff @(posedge clk_i) begin
    vop_q[0] <= vop;
    for (int i = 1; i < int'(Latency); i++) vop_q[i] <= vop_q[i-1];
  end

  // V1 results: buffer A, or the LL1 channel
  vop_t vo;
  logic vo_valid;
  logic [63:0] a_we;
  logic [63:0][AddrAW-1:0] a_addr;
  logic [63:0][WordW-1:0] a_data;
  logic [3:0] a_words;

  assign vo = vop_q[Latency-1];
  assign vo_valid = vop_valid_q[Latency-1];

  always_comb begin
    a_words = '0;
    for (int b = 0; b < 64; b++) begin
      logic [5:0] bi;
      logic y1;
      logic [2:0] gr;
      logic lane;
      bi = 6'(b);
      lane = bi[2];
      a_we[b] = 1'b0;
      a_data[b] = '0;
      y1 = 1'b0;
      gr = '0;
      if (vo_valid && bi[5:3] == vo.col) begin
        if (vo.raw) begin
          if (bi[1] == vo.row[2] && bi[0] == vo.row[0]) begin
            a_we[b] = 1'b1;
            a_data[b] = lane_lo[lane];
            y1 = vo.row[1];
            gr = vo.row[5:3];
          end
        end else begin
          // low rows at y 0 to 3, high rows at 4 to 7
          if (vo.main_out && bi[0] == vo.row_main[0] && !(bi[1] == 1'b0 && vo.to_ll1)) begin
            a_we[b] = 1'b1;
            a_data[b] = bi[1] ? lane_hi[lane] : lane_lo[lane];
            y1 = vo.row_main[1];
            gr = vo.row_main[4:2];
          end else if (vo.tail_out && bi[0] == vo.row_tail[0] &&
                       !(bi[1] == 1'b0 && vo.to_ll1)) begin
            a_we[b] = 1'b1;
            a_data[b] = bi[1] ? lane_hi_tail[lane] : lane_lo_tail[lane];
            y1 = vo.row_tail[1];
            gr = vo.row_tail[4:2];
          end
        end
      end
      a_addr[b] = {vo.job, vo.gc[1:0], gr, vo.pair, y1};
      a_words   = a_words + 4'(a_we[b]);
    end
  end

  // LL1 rows to the strip engine, main and tail records
  typedef struct packed {
    logic                  main;
    logic                  tail;
    logic [CtxW-1:0]       ctx;
    filter_e               filter;
    logic [4:0]            row_main;
    logic [4:0]            row_tail;
    logic [ColW-1:0]       col;
    logic [2:0]            band;
    logic [3:0][WordW-1:0] coef;      // main 0, main 1, tail 0, tail 1
  } ll_rec_t;

  ll_rec_t ll_in, ll_head;
  logic ll_push, ll_valid, ll_pop, ll_in_ready, ll_second_q;
  localparam int unsigned LlDepth = 48;
  localparam int unsigned LlCntW = $clog2(LlDepth + 1);
  logic [LlCntW-1:0] ll_count;
  logic [  LlCntW:0] ll_inflight;

  assign ll_push = vo_valid && !vo.raw && vo.to_ll1 && (vo.main_out || vo.tail_out);
  always_comb begin
    ll_in.main = vo.main_out;
    ll_in.tail = vo.tail_out;
    ll_in.ctx = ctx_q[vo.job];
    ll_in.filter = job_q[vo.job].filter;
    ll_in.row_main = vo.row_main;
    ll_in.row_tail = vo.row_tail;
    ll_in.col = ColW'({vo.gc, vo.col[1:0]});
    ll_in.band = {vo.pair, 1'b0};
    ll_in.coef[0] = lane_lo[0];
    ll_in.coef[1] = lane_lo[1];
    ll_in.coef[2] = lane_lo_tail[0];
    ll_in.coef[3] = lane_lo_tail[1];
  end

  // count every V1 op in flight against the record queue
  always_comb begin
    ll_inflight = '0;
    for (int i = 0; i < int'(Latency); i++) begin
      ll_inflight = ll_inflight + (LlCntW + 1)'(vop_valid_q[i]);
    end
  end
  assign ll1_credit = ((LlCntW + 1)'(ll_count) + ll_inflight) < (LlCntW + 1)'(LlDepth - 1);

  ith_fifo_ram #(
      .Width($bits(ll_rec_t)),
      .Depth(LlDepth)
  ) u_ll1_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ll_push),
      .in_ready_o (ll_in_ready),
      .in_data_i  (ll_in),
      .out_valid_o(ll_valid),
      .out_ready_i(ll_pop),
      .out_data_o (ll_head),
      .count_o    (ll_count)
  );

  // a record gives one beat, or two when it has a tail
  logic ll_use_tail;
  assign ll_use_tail = ll_second_q || !ll_head.main;
  assign ll1_valid_o = ll_valid;
  assign ll1_o.ctx = ll_head.ctx;
  assign ll1_o.filter = ll_head.filter;
  assign ll1_o.row = LineW'(ll_use_tail ? ll_head.row_tail : ll_head.row_main);
  assign ll1_o.col = ll_head.col;
  assign ll1_o.band = ll_head.band;
  assign ll1_o.coef0 = ll_use_tail ? ll_head.coef[2] : ll_head.coef[0];
  assign ll1_o.coef1 = ll_use_tail ? ll_head.coef[3] : ll_head.coef[1];
  assign ll_pop = ll1_valid_o && ll1_ready_i && (ll_use_tail || !ll_head.tail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ll_second_q <= 1'b0;
    else if (ll1_valid_o && ll1_ready_i) ll_second_q <= !ll_pop;
  end

  // ---------------------------------------------------------------------------
  // V2 and V3
  // ---------------------------------------------------------------------------

  logic [63:0] b_we;
  logic [63:0][AddrBW-1:0] b_addr;
  logic [63:0][WordW-1:0] b_data;
  logic v23_valid;
  logic [CtxIdxW-1:0] v23_job;
  logic [1:0] v23_ring;
  logic [2:0] v23_row_main, v23_row_tail;
  logic [3:0] v23_words_main, v23_words_tail;

  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_par
    for (genvar r = 0; r < 4; r++) begin : g_slot
      assign slot_par[c][r] = slot_gc_q[c][r][2];
    end
  end

  ith_vdwt_v23 #(
      .NumCtx(NumCtx)
  ) u_v23 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hc_i         (hc_q),
      .w8_i         (w8_q),
      .h2_valid_i   (h2_valid_i),
      .h2_ready_o   (h2_ready_o),
      .h2_i         (h2_i),
      .h3_valid_i   (h3_valid_i),
      .h3_ready_o   (h3_ready_o),
      .h3_i         (h3_i),
      .ll2_valid_o  (ll2_valid_o),
      .ll2_ready_i  (ll2_ready_i),
      .ll2_o        (ll2_o),
      .lxy3_i       (lxy3_q),
      .par_i        (slot_par),
      .drained_i    (drained_q),
      .b_we_o       (b_we),
      .b_addr_o     (b_addr),
      .b_data_o     (b_data),
      .words_valid_o(v23_valid),
      .words_job_o  (v23_job),
      .words_ring_o (v23_ring),
      .row_main_o   (v23_row_main),
      .words_main_o (v23_words_main),
      .row_tail_o   (v23_row_tail),
      .words_tail_o (v23_words_tail)
  );

  // ---------------------------------------------------------------------------
  // Group rows
  // ---------------------------------------------------------------------------

  // A group row goes to the writer once its count reaches 128 words a band
  // pair. Rows of a slot go in order, and only those of its older column.
  logic row_valid, row_ready, row_last;
  logic [CtxIdxW-1:0] row_job;
  logic [1:0] row_ring;
  logic [2:0] row_gr;

  always_comb begin
    logic found;
    found = 1'b0;
    row_job = '0;
    row_ring = '0;
    for (int c = 0; c < int'(NumCtx); c++) begin
      for (int r = 0; r < 4; r++) begin
        if (!found && busy_q[c][r] && (queued_q[c][r] < gr_count_q[c]) &&
            row_done_q[c][r][queued_q[c][r][2:0]]) begin
          found = 1'b1;
          row_job = CtxIdxW'(c);
          row_ring = 2'(r);
        end
      end
    end
    row_valid = found;
    row_gr = queued_q[row_job][row_ring][2:0];
    row_last = ({1'b0, row_gr} == gr_count_q[row_job] - 4'd1);
  end

  // Word counts reach the slot state a cycle late, as their words reach the
  // group buffers; this also keeps the V1 pipeline off the slot state.
  logic count_a_q, count_b_q;
  logic [CtxIdxW-1:0] count_a_job_q, count_b_job_q;
  logic [1:0] count_a_ring_q, count_b_ring_q;
  logic [2:0] count_a_row_q, count_b_main_row_q, count_b_tail_row_q;
  logic [3:0] count_a_words_q, count_b_main_words_q, count_b_tail_words_q;
  logic [2:0] vo_row;

  // main and tail rows of a V1 result share their group row
  always_comb begin
    if (vo.raw) vo_row = vo.row[5:3];
    else if (vo.main_out) vo_row = vo.row_main[4:2];
    else vo_row = vo.row_tail[4:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_a_q <= 1'b0;
      count_b_q <= 1'b0;
      count_a_job_q <= '0;
      count_b_job_q <= '0;
      count_a_ring_q <= '0;
      count_b_ring_q <= '0;
      count_a_row_q <= '0;
      count_b_main_row_q <= '0;
      count_b_tail_row_q <= '0;
      count_a_words_q <= '0;
      count_b_main_words_q <= '0;
      count_b_tail_words_q <= '0;
    end else begin
      count_a_q <= vo_valid;
      count_b_q <= v23_valid;
      count_a_job_q <= vo.job;
      count_b_job_q <= v23_job;
      count_a_ring_q <= vo.gc[1:0];
      count_b_ring_q <= v23_ring;
      count_a_row_q <= vo_row;
      count_b_main_row_q <= v23_row_main;
      count_b_tail_row_q <= v23_row_tail;
      count_a_words_q <= vo.words;
      count_b_main_words_q <= v23_words_main;
      count_b_tail_words_q <= v23_words_tail;
    end
  end

  // row counts
  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_count
    for (genvar r = 0; r < 4; r++) begin : g_slot
      for (genvar g = 0; g < 8; g++) begin : g_row
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            row_cnt_q[c][r][g]  <= '0;
            row_done_q[c][r][g] <= 1'b0;
          end else begin
            logic [RowCntW-1:0] cnt;
            cnt = row_cnt_q[c][r][g];
            if (drain_valid && drain_job == CtxIdxW'(c) && drain_ring == 2'(r) &&
                drain_row == 3'(g)) begin
              cnt = '0;
            end
            if (count_a_q && count_a_job_q == CtxIdxW'(c) && count_a_ring_q == 2'(r) &&
                count_a_row_q == 3'(g)) begin
              cnt = cnt + RowCntW'(count_a_words_q);
            end
            if (count_b_q && count_b_job_q == CtxIdxW'(c) && count_b_ring_q == 2'(r)) begin
              if (count_b_main_row_q == 3'(g)) cnt = cnt + RowCntW'(count_b_main_words_q);
              if (count_b_tail_row_q == 3'(g)) cnt = cnt + RowCntW'(count_b_tail_words_q);
            end
            row_cnt_q[c][r][g]  <= cnt;
            row_done_q[c][r][g] <= (cnt == row_target_q[c]);
          end
        end

        `ITH_ASSERT(count_bound, row_cnt_q[c][r][g] <= row_target_q[c])
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      next_gc_q <= '0;
      cols_left_q <= '0;
      pending_q <= '0;
      busy_q <= '0;
      newer_q <= '0;
      queued_q <= '0;
      drained_q <= '0;
      for (int c = 0; c < int'(NumCtx); c++) begin
        for (int r = 0; r < 4; r++) slot_gc_q[c][r] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(NumCtx); c++) begin
        logic [7:0] pend;
        pend = pending_q[c];
        if (issue_valid && issue_job == CtxIdxW'(c)) pend = pend + 1'b1;
        if (wdone_valid && wdone_job == CtxIdxW'(c)) pend = pend - 1'b1;
        pending_q[c] <= pend;
        // Slot life: a started column is the slot's older one until its last
        // group row has drained, and then the newer one, if started, takes
        // its place.
        for (int r = 0; r < 4; r++) begin
          logic busy, newer;
          logic [3:0] queued, drained;
          logic [7:0] gc;
          busy = busy_q[c][r];
          newer = newer_q[c][r];
          queued = queued_q[c][r];
          drained = drained_q[c][r];
          gc = slot_gc_q[c][r];
          if (row_valid && row_ready && row_job == CtxIdxW'(c) && row_ring == 2'(r)) begin
            queued = queued + 1'b1;
          end
          if (drain_valid && drain_job == CtxIdxW'(c) && drain_ring == 2'(r)) begin
            drained = drained + 1'b1;
          end
          if (free_valid && drain_job == CtxIdxW'(c) && drain_ring == 2'(r)) begin
            busy = newer;
            newer = 1'b0;
            queued = '0;
            drained = '0;
            gc = gc + 8'd4;
          end
          if (start && pick == CtxIdxW'(c) && next_gc_q[c][1:0] == 2'(r)) begin
            if (busy) begin
              newer = 1'b1;
            end else begin
              busy = 1'b1;
              queued = '0;
              drained = '0;
              gc = next_gc_q[c][7:0];
            end
          end
          busy_q[c][r] <= busy;
          newer_q[c][r] <= newer;
          queued_q[c][r] <= queued;
          drained_q[c][r] <= drained;
          slot_gc_q[c][r] <= gc;
        end
      end
      if (free_valid) cols_left_q[drain_job] <= cols_left_q[drain_job] - 1'b1;
      if (start) next_gc_q[pick] <= next_gc_q[pick] + 1'b1;
      if (done_push) active_q[done_idx] <= 1'b0;
      if (job_take) begin
        active_q[job_idx] <= 1'b1;
        next_gc_q[job_idx] <= '0;
        cols_left_q[job_idx] <= {1'b0, job_i.geom.w8_m1} + 9'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      job_q[job_idx] <= job_i;
      w8_q[job_idx] <= {1'b0, job_i.geom.w8_m1} + 9'd1;
      nb_q[job_idx] <= job_nb;
      hc_q[job_idx] <= job_hc;
      units_q[job_idx] <= 6'(job_hc[6:3] * job_pairs[2:0]);
      gr_count_q[job_idx] <= 4'(job_hc >> 3);
      bands_q[job_idx] <= job_bands;
      pairs_q[job_idx] <= job_pairs;
      row_target_q[job_idx] <= RowCntW'({job_pairs, 7'b0});
      bb_q[job_idx] <= job_i.band_blk;
      raw_q[job_idx] <= (job_i.geom.lxy == '0);
      nbb_q[job_idx] <= {1'b0, job_i.geom.nb_m1[7:3]} + 6'd1;
      lines_q[job_idx] <= job_i.lines;
      seg_slot_q[job_idx] <= job_i.seg_slot;
      use_b_q[job_idx] <= (job_i.geom.lxy >= 2'd2);
      lxy3_q[job_idx] <= (job_i.geom.lxy == 2'd3);
      ctx_q[job_idx] <= job_i.ctx;
      coef_slot_q[job_idx] <= job_i.coef_slot;
    end
  end

  ith_vdwt_write #(
      .NumCtx(NumCtx)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .w8_i           (w8_q),
      .nb_i           (nb_q),
      .bb_i           (bb_q),
      .bands_i        (bands_q),
      .use_b_i        (use_b_q),
      .ctx_i          (ctx_q),
      .slot_i         (coef_slot_q),
      .a_we_i         (a_we),
      .a_addr_i       (a_addr),
      .a_data_i       (a_data),
      .b_we_i         (b_we),
      .b_addr_i       (b_addr),
      .b_data_i       (b_data),
      .row_valid_i    (row_valid),
      .row_ready_o    (row_ready),
      .row_job_i      (row_job),
      .row_ring_i     (row_ring),
      .row_gc_i       (slot_gc_q[row_job][row_ring]),
      .row_gr_i       (row_gr),
      .row_last_i     (row_last),
      .drain_valid_o  (drain_valid),
      .free_valid_o   (free_valid),
      .drain_job_o    (drain_job),
      .drain_ring_o   (drain_ring),
      .drain_row_o    (drain_row),
      .done_valid_o   (wdone_valid),
      .done_job_o     (wdone_job),
      .issue_valid_o  (issue_valid),
      .issue_job_o    (issue_job),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_done_i      (wr_done_i)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Response errors are logged by ith_mem; the burst still counts as done here.
  // Read beats need neither their last nor their error bit.
  logic unused;
  assign unused = wr_err_i ^ data_head.last ^ data_head.err ^ (^done_count) ^ (^job_q[0].geom);
  // verilator lint_on UNUSEDSIGNAL

  `ITH_ASSERT_HANDSHAKE(job_hs, job_valid_i, job_ready_o, job_i)
  `ITH_ASSERT_HANDSHAKE(ll1_hs, ll1_valid_o, ll1_ready_i, ll1_o)
  `ITH_ASSERT(job_lines_legal, job_valid_i |-> job_i.lines != '0 && job_i.lines <= 7'd64)
  `ITH_ASSERT(job_ctx_legal, job_valid_i |-> int'(job_i.ctx) < int'(NumCtx))
  `ITH_ASSERT(ll1_room, ll_push |-> ll_in_ready)
  `ITH_ASSERT(a_words_match, vo_valid |-> a_words == vo.words)
  `ITH_ASSERT(
      drain_in_order,
      drain_valid |-> busy_q[drain_job][drain_ring] && {1'b0, drain_row} == drained_q[drain_job][drain_ring] && drained_q[drain_job][drain_ring] < queued_q[drain_job][drain_ring])
  `ITH_ASSERT(free_last_row,
              free_valid |-> drain_valid && {1'b0, drain_row} == gr_count_q[drain_job] - 4'd1)
  `ITH_ASSERT(start_one_ahead, start |-> !newer_q[pick][next_gc_q[pick][1:0]])
  `ITH_ASSERT(newer_only_when_busy, (newer_q & ~busy_q) == '0)
  `ITH_ASSERT(
      a_row_in_range,
      count_a_q && count_a_words_q != '0 |-> {1'b0, count_a_row_q} < gr_count_q[count_a_job_q])
  `ITH_ASSERT(
      b_main_in_range,
      count_b_q && count_b_main_words_q != '0 |-> {1'b0, count_b_main_row_q} < gr_count_q[count_b_job_q])
  `ITH_ASSERT(
      b_tail_in_range,
      count_b_q && count_b_tail_words_q != '0 |-> {1'b0, count_b_tail_row_q} < gr_count_q[count_b_job_q])

endmodule
