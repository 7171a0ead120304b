// Write-combining buffer of the line engine and its drain. Finished units wait
// in two queues (low and high front); each becomes one write request and its
// beats are read from the 32 word banks, bands past NB forced to zero. A
// segment end travels through both queues, and seg_flushed goes out once every
// request issued before it has its wr_done. The job being read sits in a
// register, and every bank has its own read address and enable flops.

module ith_hdwt_drain
  import ith_pkg::*;
  import ith_hdwt_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned NumEntries = 256,
    parameter int unsigned FifoDepth = 512,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned EntryW = $clog2(NumEntries),
    localparam int unsigned UnitCntW = $clog2(FifoDepth + 3)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  geom_t        [  NumCtx-1:0]             geom_i,
    input  logic         [        31:0]             bank_we_i,
    input  logic         [        31:0][EntryW+1:0] bank_addr_i,
    input  logic         [        31:0][ WordW-1:0] bank_data_i,
    input  logic                                    low_push_i,
    input  line_unit_t                              low_unit_i,
    input  logic                                    high_push_i,
    input  line_unit_t                              high_unit_i,
    output logic         [UnitCntW-1:0]             low_count_o,
    output logic         [UnitCntW-1:0]             high_count_o,
    output logic                                    clr_valid_o,
    output logic                                    clr_high_o,
    output logic         [ CtxIdxW-1:0]             clr_ctx_o,
    output logic                                    seg_flushed_valid_o,
    input  logic                                    seg_flushed_ready_i,
    output seg_flushed_t                            seg_flushed_o,
    output logic                                    wr_req_valid_o,
    input  logic                                    wr_req_ready_i,
    output mem_req_t                                wr_req_o,
    output logic                                    wr_data_valid_o,
    input  logic                                    wr_data_ready_i,
    output mem_wdata_t                              wr_data_o,
    input  logic                                    wr_done_i,
    input  logic                                    wr_err_i
);

  `include "ith_assert.svh"

  localparam int unsigned ReqDepth = 8;
  localparam int unsigned ReqCntW = $clog2(ReqDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned FlushDepth = 8;
  localparam int unsigned BurstCntW = 16;

  typedef struct packed {
    logic               marker;
    logic [CtxW-1:0]    ctx;
    logic [SlotW-1:0]   slot;
    logic [OffsetW-1:0] offset;
    logic [BeatsW-1:0]  beats_m1;
  } req_t;

  typedef struct packed {
    logic [CtxIdxW-1:0] ctx;
    logic [EntryW-1:0]  entry;
    logic               high;
    logic [2:0]         first_beat;
    logic [2:0]         last_beat;
    logic [3:0]         bands;
  } job_t;

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [SlotW-1:0]     slot;
    logic [BurstCntW-1:0] target;
  } flush_t;

  // word banks {high, band, column parity}
  logic [31:0] bank_re_q;
  logic [31:0][EntryW+1:0] bank_raddr_q;
  logic [31:0][WordW-1:0] bank_rdata;

  for (genvar b = 0; b < 32; b++) begin : g_bank
    ith_ram_1r1w #(
        .Depth(NumEntries * 4),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we_i[b]),
        .waddr_i(bank_addr_i[b]),
        .wdata_i(bank_data_i[b]),
        .re_i   (bank_re_q[b]),
        .raddr_i(bank_raddr_q[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // unit queues
  logic low_valid, low_pop, high_valid, high_pop;
  line_unit_t low_head, high_head;
  logic low_in_ready, high_in_ready;

  ith_fifo_ram #(
      .Width($bits(line_unit_t)),
      .Depth(FifoDepth)
  ) u_low_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (low_push_i),
      .in_ready_o (low_in_ready),
      .in_data_i  (low_unit_i),
      .out_valid_o(low_valid),
      .out_ready_i(low_pop),
      .out_data_o (low_head),
      .count_o    (low_count_o)
  );

  ith_fifo_ram #(
      .Width($bits(line_unit_t)),
      .Depth(FifoDepth)
  ) u_high_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (high_push_i),
      .in_ready_o (high_in_ready),
      .in_data_i  (high_unit_i),
      .out_valid_o(high_valid),
      .out_ready_i(high_pop),
      .out_data_o (high_head),
      .count_o    (high_count_o)
  );

  // pick a unit; a segment end leaves both queues together
  logic low_ok, high_ok, both_marker, take_low, take_high, take_marker, room;
  logic rr_q;
  logic [2:0] pipe_valid_q;
  logic [ReqCntW-1:0] req_count, job_count, jobs_open, queue_count;
  logic job_valid_q;
  logic [ReqCntW:0] pipe_load;

  assign low_ok = low_valid && !low_head.marker;
  assign high_ok = high_valid && !high_head.marker;
  assign both_marker = low_valid && high_valid && low_head.marker && high_head.marker;
  // the job being read counts with those queued
  assign jobs_open = job_count + ReqCntW'(job_valid_q);
  assign queue_count = (jobs_open > req_count) ? jobs_open : req_count;
  assign pipe_load = (ReqCntW + 1)'(queue_count) + (ReqCntW + 1)'(pipe_valid_q[0]) +
      (ReqCntW + 1)'(pipe_valid_q[1]) + (ReqCntW + 1)'(pipe_valid_q[2]);
  assign room = pipe_load < (ReqCntW + 1)'(ReqDepth);
  assign take_low = room && low_ok && (!high_ok || !rr_q);
  assign take_high = room && high_ok && (!low_ok || rr_q);
  assign take_marker = room && !low_ok && !high_ok && both_marker;
  assign low_pop = take_low || take_marker;
  assign high_pop = take_high || take_marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= 1'b0;
    else if (take_low || take_high) rr_q <= take_low;
  end

  // offset ((line * NBB + bb) * W8 + cb) * 256, in three stages
  line_unit_t p_unit_q[3];
  logic p_high_q[3];
  logic [11:0] row_q;
  logic [20:0] unit_q;
  logic [3:0] bands_q[2];
  logic [7:0] nb_m1, w8_m1;
  logic [5:0] nbb;
  logic [8:0] nb;
  logic [9:0] bands_left;
  logic [8:0] w8, w8_q;

  assign nb_m1 = geom_i[p_unit_q[0].ctx[CtxIdxW-1:0]].nb_m1;
  assign w8_m1 = geom_i[p_unit_q[0].ctx[CtxIdxW-1:0]].w8_m1;
  assign nbb = {1'b0, nb_m1[7:3]} + 6'd1;
  assign nb = {1'b0, nb_m1} + 9'd1;
  assign bands_left = {1'b0, nb} - {2'b00, p_unit_q[0].bb, 3'b000};
  assign w8 = {1'b0, w8_m1} + 9'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], take_low || take_high || take_marker};
    end
  end

  always_ff @(posedge clk_i) begin
    p_unit_q[0] <= take_high ? high_head : low_head;
    p_high_q[0] <= take_high;
    p_unit_q[1] <= p_unit_q[0];
    p_high_q[1] <= p_high_q[0];
    p_unit_q[2] <= p_unit_q[1];
    p_high_q[2] <= p_high_q[1];
    row_q <= 12'(p_unit_q[0].line * nbb) + 12'(p_unit_q[0].bb);
    bands_q[0] <= (bands_left >= 10'd8) ? 4'd8 : bands_left[3:0];
    bands_q[1] <= bands_q[0];
    w8_q <= w8;
    unit_q <= 21'(row_q * w8_q);
  end

  req_t req_in, req_head;
  job_t job_in, job_head;
  logic req_push, req_valid, req_pop, job_valid, job_pop, job_in_ready, req_in_ready;

  // verilator lint_off UNUSEDSIGNAL
  // line and band block went into the offset already, and an entry has no
  // bits past EntryW
  line_unit_t u;
  // verilator lint_on UNUSEDSIGNAL
  assign u = p_unit_q[2];

  always_comb begin
    req_in.marker = u.marker;
    req_in.ctx = u.ctx;
    req_in.slot = u.slot;
    req_in.offset = OffsetW'({unit_q + 21'(u.cb), u.high_half, 7'h00});
    req_in.beats_m1 = (u.low_half || u.high_half) ? 3'd3 : 3'd7;
    job_in.ctx = u.ctx[CtxIdxW-1:0];
    job_in.entry = u.entry[EntryW-1:0];
    job_in.high = p_high_q[2];
    job_in.first_beat = u.high_half ? 3'd4 : 3'd0;
    job_in.last_beat = u.low_half ? 3'd3 : 3'd7;
    job_in.bands = bands_q[1];
  end

  assign req_push = pipe_valid_q[2];

  ith_fifo #(
      .Width($bits(req_t)),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_push),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_in),
      .out_valid_o(req_valid),
      .out_ready_i(req_pop),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  ith_fifo #(
      .Width($bits(job_t)),
      .Depth(ReqDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_push && !req_in.marker),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    (job_count)
  );

  // requests, and segment ends into the flush queue
  logic [BurstCntW-1:0] issued_q, done_q;
  logic flush_in_ready, flush_valid, flush_push;
  logic [$clog2(FlushDepth+1)-1:0] flush_count;
  flush_t flush_in, flush_head;
  logic req_fire;

  assign wr_req_valid_o = req_valid && !req_head.marker;
  assign wr_req_o.ctx = req_head.ctx;
  assign wr_req_o.store = STORE_SEGBUF;
  assign wr_req_o.slot = req_head.slot;
  assign wr_req_o.offset = req_head.offset;
  assign wr_req_o.beats_m1 = req_head.beats_m1;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;
  assign flush_push = req_valid && req_head.marker && flush_in_ready;
  assign req_pop = req_fire || flush_push;

  assign flush_in.ctx = req_head.ctx;
  assign flush_in.slot = req_head.slot;
  assign flush_in.target = issued_q;

  ith_fifo #(
      .Width($bits(flush_t)),
      .Depth(FlushDepth)
  ) u_flush_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (flush_push),
      .in_ready_o (flush_in_ready),
      .in_data_i  (flush_in),
      .out_valid_o(flush_valid),
      .out_ready_i(seg_flushed_ready_i && seg_flushed_valid_o),
      .out_data_o (flush_head),
      .count_o    (flush_count)
  );

  logic [BurstCntW-1:0] flush_gap;
  assign flush_gap = done_q - flush_head.target;
  assign seg_flushed_valid_o = flush_valid && !flush_gap[BurstCntW-1];
  assign seg_flushed_o.ctx = flush_head.ctx;
  assign seg_flushed_o.slot = flush_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      done_q   <= '0;
    end else begin
      if (req_fire) issued_q <= issued_q + 1'b1;
      if (wr_done_i) done_q <= done_q + 1'b1;
    end
  end

  // data beats of accepted requests
  //
  // The head job is copied into job_q and read from there, and the read of a
  // beat is decided one clock before the banks see it, so the job FIFO pointer
  // and the beat count reach only a few flops.
  // verilator lint_off UNUSEDSIGNAL
  // the first beat goes to col_q straight from the FIFO head
  job_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [2:0] col_q;
  logic [ReqCntW:0] accepted_q;
  logic rd_issue, rd_last, job_load;
  logic [1:0] rd_pend_q;
  logic [OutCntW-1:0] out_count;
  logic out_in_ready;
  logic [1:0] rd_high_q, rd_par_q, rd_last_q;
  logic [1:0][3:0] rd_bands_q;
  logic clr_valid_q, clr_high_q;
  logic [CtxIdxW-1:0] clr_ctx_q;
  mem_wdata_t out_in;

  assign rd_issue = job_valid_q && (accepted_q != '0) &&
      ((OutCntW + 1)'(out_count) + (OutCntW + 1)'(rd_pend_q[0]) + (OutCntW + 1)'(rd_pend_q[1]) <
       (OutCntW + 1)'(OutDepth));
  assign rd_last = (col_q == job_q.last_beat);
  assign job_load = !job_valid_q || (rd_issue && rd_last);
  assign job_pop = job_load && job_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      col_q <= '0;
    end else if (job_load) begin
      job_valid_q <= job_valid;
      job_q <= job_head;
      col_q <= job_head.first_beat;
    end else if (rd_issue) begin
      col_q <= col_q + 1'b1;
    end
  end

  // Bands past NB are not read. A bank's address loads only with its own read,
  // so that synthesis cannot merge the copies of different banks.
  logic [31:0] bank_rd;

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      bank_rd[b] = rd_issue && (b[4] == job_q.high) && (b[0] == col_q[0]) &&
          (4'(b[3:1]) < job_q.bands);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_re_q <= '0;
    else bank_re_q <= bank_rd;
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 32; b++) begin
      if (bank_rd[b]) bank_raddr_q[b] <= {job_q.entry, col_q[2:1]};
    end
  end

  assign clr_valid_o = clr_valid_q;
  assign clr_high_o  = clr_high_q;
  assign clr_ctx_o   = clr_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      rd_pend_q <= '0;
      rd_last_q <= '0;
      rd_high_q <= '0;
      rd_par_q <= '0;
      rd_bands_q <= '0;
      clr_valid_q <= 1'b0;
      clr_high_q <= 1'b0;
      clr_ctx_q <= '0;
    end else begin
      accepted_q <= accepted_q + (ReqCntW + 1)'(req_fire) - (ReqCntW + 1)'(rd_issue && rd_last);
      rd_pend_q <= {rd_pend_q[0], rd_issue};
      rd_last_q <= {rd_last_q[0], rd_last};
      rd_high_q <= {rd_high_q[0], job_q.high};
      rd_par_q <= {rd_par_q[0], col_q[0]};
      rd_bands_q <= {rd_bands_q[0], job_q.bands};
      clr_valid_q <= rd_issue && rd_last;
      clr_high_q <= job_q.high;
      clr_ctx_q <= job_q.ctx;
    end
  end

  always_comb begin
    out_in.strb = '1;
    out_in.last = rd_last_q[1];
    for (int j = 0; j < 8; j++) begin
      out_in.data[j*WordW+:WordW] = (4'(j) < rd_bands_q[1]) ?
          bank_rdata[{rd_high_q[1], 3'(j), rd_par_q[1]}] : '0;
    end
  end

  ith_fifo #(
      .Width($bits(mem_wdata_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pend_q[1]),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (wr_data_o),
      .count_o    (out_count)
  );

  // verilator lint_off UNUSED
  // Response errors are logged by ith_mem; a failed burst still retires here.
  logic unused_err;
  assign unused_err = wr_err_i ^ (^flush_count);
  // verilator lint_on UNUSED

  `ITH_ASSERT(low_fifo_never_full, low_push_i |-> low_in_ready)
  `ITH_ASSERT(high_fifo_never_full, high_push_i |-> high_in_ready)
  `ITH_ASSERT(req_fifo_never_full, req_push |-> req_in_ready)
  `ITH_ASSERT(job_fifo_never_full, req_push && !req_in.marker |-> job_in_ready)
  `ITH_ASSERT(out_fifo_never_full, rd_pend_q[1] |-> out_in_ready)
  `ITH_ASSERT(read_job_accepted, rd_issue |-> accepted_q != '0)
  `ITH_ASSERT(done_not_ahead, wr_done_i |-> done_q != issued_q)
  `ITH_ASSERT(accepted_in_range, accepted_q <= (ReqCntW + 1)'(ReqDepth))
  `ITH_ASSERT(
      marker_pairs,
      low_valid && high_valid && low_head.marker && high_head.marker |-> low_head.ctx == high_head.ctx && low_head.slot == high_head.slot)
  `ITH_ASSERT_HANDSHAKE(wr_req_hs, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data_hs, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `ITH_ASSERT_HANDSHAKE(flushed_hs, seg_flushed_valid_o, seg_flushed_ready_i, seg_flushed_o)

endmodule
