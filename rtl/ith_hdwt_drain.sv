// Write-combining buffer of the line engine and its drain. Finished rows wait
// in one queue; each becomes one write request of as many beats as the row
// keeps bands (1, 2, 4 or 8), read from the 32 word banks with bands past NB
// forced to zero. A segment end travels through the queue, and seg_flushed
// goes out once every request issued before it has its wr_done. The job being
// read sits in a register, and every bank has its own read address and enable
// flops.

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
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  geom_t        [  NumCtx-1:0]            geom_i,
    input  logic         [        31:0]            bank_we_i,
    input  logic         [        31:0][ EntryW:0] bank_addr_i,
    input  logic         [        31:0][WordW-1:0] bank_data_i,
    input  logic                                   unit_push_i,
    input  line_unit_t                             unit_i,
    output logic         [UnitCntW-1:0]            unit_count_o,
    output logic                                   clr_valid_o,
    output logic         [ CtxIdxW-1:0]            clr_ctx_o,
    output logic                                   seg_flushed_valid_o,
    input  logic                                   seg_flushed_ready_i,
    output seg_flushed_t                           seg_flushed_o,
    output logic                                   wr_req_valid_o,
    input  logic                                   wr_req_ready_i,
    output mem_req_t                               wr_req_o,
    output logic                                   wr_data_valid_o,
    input  logic                                   wr_data_ready_i,
    output mem_wdata_t                             wr_data_o,
    input  logic                                   wr_done_i,
    input  logic                                   wr_err_i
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
    logic [1:0]         row_lg;  // log2 of the bands the row keeps
    logic [3:0]         bands;
  } job_t;

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [SlotW-1:0]     slot;
    logic [BurstCntW-1:0] target;
  } flush_t;

  // word banks {position bit 2, rotated band, position bit 0}
  logic [31:0] bank_re_q;
  logic [31:0][EntryW:0] bank_raddr_q;
  logic [31:0][WordW-1:0] bank_rdata;

  for (genvar b = 0; b < 32; b++) begin : g_bank
    ith_ram_1r1w #(
        .Depth(NumEntries * 2),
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

  // row queue
  logic unit_valid, unit_pop, unit_in_ready;
  line_unit_t unit_head;

  ith_fifo_ram #(
      .Width($bits(line_unit_t)),
      .Depth(FifoDepth)
  ) u_unit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (unit_push_i),
      .in_ready_o (unit_in_ready),
      .in_data_i  (unit_i),
      .out_valid_o(unit_valid),
      .out_ready_i(unit_pop),
      .out_data_o (unit_head),
      .count_o    (unit_count_o)
  );

  // take a row while the request pipeline has room
  logic room;
  logic [2:0] pipe_valid_q;
  logic [ReqCntW-1:0] req_count, job_count, jobs_open, queue_count;
  logic job_valid_q;
  logic [ReqCntW:0] pipe_load;

  // the job being read counts with those queued
  assign jobs_open = job_count + ReqCntW'(job_valid_q);
  assign queue_count = (jobs_open > req_count) ? jobs_open : req_count;
  assign pipe_load = (ReqCntW + 1)'(queue_count) + (ReqCntW + 1)'(pipe_valid_q[0]) +
      (ReqCntW + 1)'(pipe_valid_q[1]) + (ReqCntW + 1)'(pipe_valid_q[2]);
  assign room = pipe_load < (ReqCntW + 1)'(ReqDepth);
  assign unit_pop = room && unit_valid;

  // offset ((bb * W8 + gc) * 64 + line) * 32 PB, in three stages
  line_unit_t p_unit_q[3];
  logic [13:0] strip_q;
  logic [OffsetW-1:0] offset_q;
  logic [1:0] row_lg_q[2];
  logic [3:0] bands_q[2];
  logic [7:0] nb_m1, w8_m1;
  logic [8:0] nb;
  logic [9:0] bands_left;
  logic [8:0] w8;

  assign nb_m1 = geom_i[p_unit_q[0].ctx[CtxIdxW-1:0]].nb_m1;
  assign w8_m1 = geom_i[p_unit_q[0].ctx[CtxIdxW-1:0]].w8_m1;
  assign nb = {1'b0, nb_m1} + 9'd1;
  assign bands_left = {1'b0, nb} - {2'b00, p_unit_q[0].bb, 3'b000};
  assign w8 = {1'b0, w8_m1} + 9'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], unit_pop};
    end
  end

  always_ff @(posedge clk_i) begin
    p_unit_q[0] <= unit_head;
    p_unit_q[1] <= p_unit_q[0];
    p_unit_q[2] <= p_unit_q[1];
    strip_q <= 14'(p_unit_q[0].bb * w8) + 14'(p_unit_q[0].gc);
    row_lg_q[0] <= row_bands_lg(nb_m1);
    row_lg_q[1] <= row_lg_q[0];
    bands_q[0] <= (bands_left >= 10'd8) ? 4'd8 : bands_left[3:0];
    bands_q[1] <= bands_q[0];
    offset_q <= OffsetW'({strip_q, p_unit_q[1].line, 5'b00000}) << row_lg_q[0];
  end

  req_t req_in, req_head;
  job_t job_in, job_head;
  logic req_push, req_valid, req_pop, job_valid, job_pop, job_in_ready, req_in_ready;

  // verilator lint_off UNUSEDSIGNAL
  // line, band block and group column went into the offset already, and an
  // entry has no bits past EntryW
  line_unit_t u;
  // verilator lint_on UNUSEDSIGNAL
  assign u = p_unit_q[2];

  always_comb begin
    req_in.marker = u.marker;
    req_in.ctx = u.ctx;
    req_in.slot = u.slot;
    req_in.offset = offset_q;
    req_in.beats_m1 = 3'((4'd1 << row_lg_q[1]) - 4'd1);
    job_in.ctx = u.ctx[CtxIdxW-1:0];
    job_in.entry = u.entry[EntryW-1:0];
    job_in.row_lg = row_lg_q[1];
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
  job_t job_q;
  logic [2:0] beat_q;
  logic [ReqCntW:0] accepted_q;
  logic rd_issue, rd_last, job_load;
  logic [1:0] rd_pend_q, rd_last_q;
  logic [OutCntW-1:0] out_count;
  logic out_in_ready;
  logic [1:0][7:0][4:0] rd_sel_q;
  logic [1:0][7:0] rd_on_q;
  logic clr_valid_q;
  logic [CtxIdxW-1:0] clr_ctx_q;
  mem_wdata_t out_in;

  assign rd_issue = job_valid_q && (accepted_q != '0) &&
      ((OutCntW + 1)'(out_count) + (OutCntW + 1)'(rd_pend_q[0]) + (OutCntW + 1)'(rd_pend_q[1]) <
       (OutCntW + 1)'(OutDepth));
  assign rd_last = (beat_q == 3'((4'd1 << job_q.row_lg) - 4'd1));
  assign job_load = !job_valid_q || (rd_issue && rd_last);
  assign job_pop = job_load && job_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      beat_q <= '0;
    end else if (job_load) begin
      job_valid_q <= job_valid;
      job_q <= job_head;
      beat_q <= '0;
    end else if (rd_issue) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Word k of beat b holds position p and band j of the row: (b, k) with 8
  // bands, ({b, k[2]}, k[1:0]) with 4, ({b, k[2:1]}, k[0]) with 2 and (k, 0)
  // with 1. Bands past NB are not read, and a bank's address loads only with
  // its own read, so that synthesis cannot merge the copies of different banks.
  logic [7:0][4:0] word_bank;
  logic [7:0] word_on, word_pos1;
  logic [31:0] bank_rd, bank_pos1;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      logic [2:0] p, band, kk;
      kk = 3'(k);
      unique case (job_q.row_lg)
        2'd3: begin
          p = beat_q;
          band = kk;
        end
        2'd2: begin
          p = {beat_q[1:0], kk[2]};
          band = {1'b0, kk[1:0]};
        end
        2'd1: begin
          p = {beat_q[0], kk[2:1]};
          band = {2'b00, kk[0]};
        end
        default: begin
          p = kk;
          band = 3'd0;
        end
      endcase
      word_bank[k] = {p[2], band ^ {p[1], 2'b00}, p[0]};
      word_pos1[k] = p[1];
      word_on[k]   = ({1'b0, band} < job_q.bands);
    end
    bank_rd   = '0;
    bank_pos1 = '0;
    for (int k = 0; k < 8; k++) begin
      if (rd_issue && word_on[k]) begin
        bank_rd[word_bank[k]]   = 1'b1;
        bank_pos1[word_bank[k]] = word_pos1[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_re_q <= '0;
    else bank_re_q <= bank_rd;
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 32; b++) begin
      if (bank_rd[b]) bank_raddr_q[b] <= {job_q.entry, bank_pos1[b]};
    end
  end

  assign clr_valid_o = clr_valid_q;
  assign clr_ctx_o   = clr_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      rd_pend_q <= '0;
      rd_last_q <= '0;
      rd_sel_q <= '0;
      rd_on_q <= '0;
      clr_valid_q <= 1'b0;
      clr_ctx_q <= '0;
    end else begin
      accepted_q <= accepted_q + (ReqCntW + 1)'(req_fire) - (ReqCntW + 1)'(rd_issue && rd_last);
      rd_pend_q <= {rd_pend_q[0], rd_issue};
      rd_last_q <= {rd_last_q[0], rd_last};
      rd_sel_q <= {rd_sel_q[0], word_bank};
      rd_on_q <= {rd_on_q[0], word_on};
      clr_valid_q <= rd_issue && rd_last;
      clr_ctx_q <= job_q.ctx;
    end
  end

  always_comb begin
    out_in.strb = '1;
    out_in.last = rd_last_q[1];
    for (int k = 0; k < 8; k++) begin
      out_in.data[k*WordW+:WordW] = rd_on_q[1][k] ? bank_rdata[rd_sel_q[1][k]] : '0;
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

  `ITH_ASSERT(unit_fifo_never_full, unit_push_i |-> unit_in_ready)
  `ITH_ASSERT(req_fifo_never_full, req_push |-> req_in_ready)
  `ITH_ASSERT(job_fifo_never_full, req_push && !req_in.marker |-> job_in_ready)
  `ITH_ASSERT(out_fifo_never_full, rd_pend_q[1] |-> out_in_ready)
  `ITH_ASSERT(read_job_accepted, rd_issue |-> accepted_q != '0)
  `ITH_ASSERT(done_not_ahead, wr_done_i |-> done_q != issued_q)
  `ITH_ASSERT(accepted_in_range, accepted_q <= (ReqCntW + 1)'(ReqDepth))
  `ITH_ASSERT(read_banks_differ, rd_issue |-> $countones(bank_rd) == $countones(word_on))
  `ITH_ASSERT_HANDSHAKE(wr_req_hs, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data_hs, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `ITH_ASSERT_HANDSHAKE(flushed_hs, seg_flushed_valid_o, seg_flushed_ready_i, seg_flushed_o)

endmodule
