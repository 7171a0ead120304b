// Vertical wavelet transform. Every job is one band block of one segment; the
// active jobs share vdwt strip by strip, where a strip is one group column
// (4 low and 4 high columns of the segment buffer, or 8 columns at Lxy 0) over
// all coded rows, kept as one run of the segment buffer, and a token bucket per
// context holds each to its weight's share. The reader takes a strip in long
// bursts and folds rows past the true line count, V1 runs in two lanes
// (even and odd bands) in ith_vdwt_v1, LL1 rows go to the strip engine in
// ith_hdwt and come back through V2 and V3 (ith_vdwt_v23), and ith_vdwt_write
// writes each group row of a group column to the coefficient store as soon as
// all its words are in. A slot's drained group rows take the next column of
// the slot while V2 and V3 still finish the last rows of the previous one.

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
    output logic        [NumCtx-1:0]      read_done_o,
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
  localparam int unsigned RowCntW = 10;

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
  logic rd_busy, rd_idle, start;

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

  logic [NumCtx-1:0][1:0] row_lg_q;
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
      .hc_i           (hc_q),
      .lines_i        (lines_q),
      .w8_i           (w8_q),
      .bb_i           (bb_q),
      .row_lg_i       (row_lg_q),
      .seg_slot_i     (seg_slot_q),
      .ctx_i          (ctx_q),
      .busy_o         (rd_busy),
      .idle_o         (rd_idle),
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

  // Every strip of the job started and every beat the reader asked for
  // returned, so ingest may refill the segment-buffer slot.
  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_read_done
    assign read_done_o[c] = active_q[c] && (next_gc_q[c] == w8_q[c]) && rd_idle;
  end

  // ---------------------------------------------------------------------------
  // V1
  // ---------------------------------------------------------------------------

  logic feed, v1_credit;
  filter_e [NumCtx-1:0] filter;
  logic [NumCtx-1:0][LxyW-1:0] lxy;
  logic [63:0] a_we;
  logic [63:0][AddrAW-1:0] a_addr;
  logic [63:0][WordW-1:0] a_data;
  logic vo_valid;
  logic [CtxIdxW-1:0] vo_job;
  logic [1:0] vo_ring;
  logic [2:0] vo_row;
  logic [3:0] vo_words;

  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_job_fields
    assign filter[c] = job_q[c].filter;
    assign lxy[c] = job_q[c].geom.lxy;
  end

  // the newer column of a slot takes only group rows its older one has drained
  logic gate_ok;
  logic [CtxIdxW-1:0] gate_job;
  logic [1:0] gate_ring;
  assign gate_job = tag_head.job[CtxIdxW-1:0];
  assign gate_ring = tag_head.gc[1:0];
  assign gate_ok = (slot_gc_q[gate_job][gate_ring] == tag_head.gc) ||
      (newer_q[gate_job][gate_ring] &&
       (4'(tag_head.row >> 3) < drained_q[gate_job][gate_ring]));
  assign feed = data_valid && tag_valid && v1_credit && gate_ok;

  ith_vdwt_v1 #(
      .NumCtx(NumCtx)
  ) u_v1 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hc_i         (hc_q),
      .pairs_i      (pairs_q),
      .row_lg_i     (row_lg_q),
      .filter_i     (filter),
      .lxy_i        (lxy),
      .ctx_i        (ctx_q),
      .feed_i       (feed),
      .tag_i        (tag_head),
      .data_i       (data_head.data),
      .credit_o     (v1_credit),
      .data_pop_o   (data_pop),
      .tag_pop_o    (tag_pop),
      .a_we_o       (a_we),
      .a_addr_o     (a_addr),
      .a_data_o     (a_data),
      .words_valid_o(vo_valid),
      .words_job_o  (vo_job),
      .words_ring_o (vo_ring),
      .words_row_o  (vo_row),
      .words_o      (vo_words),
      .ll1_valid_o  (ll1_valid_o),
      .ll1_ready_i  (ll1_ready_i),
      .ll1_o        (ll1_o)
  );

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
      count_a_job_q <= vo_job;
      count_b_job_q <= v23_job;
      count_a_ring_q <= vo_ring;
      count_b_ring_q <= v23_ring;
      count_a_row_q <= vo_row;
      count_b_main_row_q <= v23_row_main;
      count_b_tail_row_q <= v23_row_tail;
      count_a_words_q <= vo_words;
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
      row_lg_q[job_idx] <= row_bands_lg(job_i.geom.nb_m1);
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
  `ITH_ASSERT(job_lines_legal, job_valid_i |-> job_i.lines != '0 && job_i.lines <= 7'd64)
  `ITH_ASSERT(job_ctx_legal, job_valid_i |-> int'(job_i.ctx) < int'(NumCtx))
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
