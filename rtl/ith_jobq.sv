// Archive job queues. Every queue keeps its own bookkeeping, but the queues
// share one descriptor fetch engine, one read issuer and one record writer:
// descriptors and records come once per job, and the issuer reads 8-beat
// bursts far faster than the ports take them, so one copy of each saves the
// area of seven. Only the word FIFOs and serializers are per context, so that
// every port can take a beat each clock.

module ith_jobq
  import ith_pkg::*;
  import ith_jobq_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic          [NumCtx-1:0]                ctx_enable_i,
    input  ctx_state_e    [NumCtx-1:0]                ctx_state_i,
    input  logic          [NumCtx-1:0]                ctx_mem_idle_i,
    input  region_t       [NumCtx-1:0]                region_i,
    input  queue_cfg_t    [NumCtx-1:0]                queue_cfg_i,
    input  logic          [NumCtx-1:0][QueueIdxW-1:0] queue_tail_i,
    input  logic          [NumCtx-1:0][QueueIdxW-1:0] queue_entries_i,
    input  logic          [NumCtx-1:0]                queue_abort_i,
    output queue_status_t [NumCtx-1:0]                queue_status_o,
    output logic          [NumCtx-1:0]                queue_done_o,
    output logic                                      job_start_valid_o,
    input  logic                                      job_start_ready_i,
    output job_start_t                                job_start_o,
    input  logic                                      job_ack_valid_i,
    input  logic                                      job_ack_ok_i,
    input  logic          [  CtxW-1:0]                job_ack_ctx_i,
    input  logic          [NumCtx-1:0]                slot_avail_i,
    input  logic          [NumCtx-1:0]                open_room_i,
    input  logic          [NumCtx-1:0]                seg_opened_i,
    output logic          [NumCtx-1:0]                src_tvalid_o,
    input  logic          [NumCtx-1:0]                src_tready_i,
    output logic          [NumCtx-1:0][    WordW-1:0] src_tdata_o,
    output logic          [NumCtx-1:0][          1:0] src_tuser_o,
    output logic          [NumCtx-1:0]                close_o,
    input  logic                                      packet_valid_i,
    input  pack_done_t                                packet_i,
    input  logic                                      log_valid_i,
    input  err_evt_t                                  log_i,
    input  logic          [NumCtx-1:0]                log_pending_i,
    output logic                                      err_valid_o,
    input  logic                                      err_ready_i,
    output err_evt_t                                  err_o,
    output logic                                      rd_req_valid_o,
    input  logic                                      rd_req_ready_i,
    output mem_req_t                                  rd_req_o,
    input  logic                                      rd_data_valid_i,
    input  mem_rdata_t                                rd_data_i,
    output logic                                      wr_req_valid_o,
    input  logic                                      wr_req_ready_i,
    output mem_req_t                                  wr_req_o,
    output logic                                      wr_data_valid_o,
    input  logic                                      wr_data_ready_i,
    output mem_wdata_t                                wr_data_o,
    input  logic                                      wr_done_i,
    input  logic                                      wr_err_i
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // the log entries matter by context and code only
  logic unused_log;
  assign unused_log = ^{log_i.seg_num, log_i.detail};

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] fetch_want, fetch_take, fetch_done;
  logic [NumCtx-1:0][QueueIdxW-1:0] fetch_index;
  desc_t fetch_desc;
  logic [NumCtx-1:0] start_want, start_take, ack;
  desc_t [NumCtx-1:0] queue_job;
  logic [NumCtx-1:0] stream_start, stream_run, stream_done, stream_idle;
  logic [NumCtx-1:0] packet, log_hit;
  logic [NumCtx-1:0] rec_want, rec_take, rec_done;
  record_t [NumCtx-1:0] rec;

  // A packet reaches its queue a clock after pack reports it, which keeps the
  // port off the job's byte and packet counts. The job can then end a clock
  // later, which only gives the packet's error entries more time to come in.
  logic packet_valid_q;
  pack_done_t packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_valid_q <= 1'b0;
      packet_q <= '0;
    end else begin
      packet_valid_q <= packet_valid_i;
      if (packet_valid_i) packet_q <= packet_i;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_queue
    assign ack[c] = job_ack_valid_i && (32'(job_ack_ctx_i) == c);
    assign packet[c] = packet_valid_q && (32'(packet_q.ctx) == c);
    assign log_hit[c] = log_valid_i && (32'(log_i.ctx) == c);

    ith_jobq_queue #(
        .CtxIndex(c)
    ) u_queue (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (ctx_enable_i[c]),
        .state_i       (ctx_state_i[c]),
        .mem_idle_i    (ctx_mem_idle_i[c]),
        .entries_i     (queue_cfg_i[c].entries),
        .entries_next_i(queue_entries_i[c]),
        .tail_i        (queue_tail_i[c]),
        .abort_i       (queue_abort_i[c]),
        .status_o      (queue_status_o[c]),
        .done_o        (queue_done_o[c]),
        .fetch_want_o  (fetch_want[c]),
        .fetch_index_o (fetch_index[c]),
        .fetch_take_i  (fetch_take[c]),
        .fetch_done_i  (fetch_done[c]),
        .desc_i        (fetch_desc),
        .start_want_o  (start_want[c]),
        .desc_o        (queue_job[c]),
        .start_take_i  (start_take[c]),
        .ack_valid_i   (ack[c]),
        .ack_ok_i      (job_ack_ok_i),
        .stream_start_o(stream_start[c]),
        .stream_run_o  (stream_run[c]),
        .stream_done_i (stream_done[c]),
        .stream_idle_i (stream_idle[c]),
        .opened_i      (seg_opened_i[c]),
        .packet_i      (packet[c]),
        .packet_info_i (packet_q),
        .log_i         (log_hit[c]),
        .log_code_i    (log_i.code),
        .log_pending_i (log_pending_i[c]),
        .rec_want_o    (rec_want[c]),
        .rec_o         (rec[c]),
        .rec_take_i    (rec_take[c]),
        .rec_done_i    (rec_done[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Output windows
  // ---------------------------------------------------------------------------

  // csr shows RING_BASE and RING_SIZE as latched at enable until a context's
  // first job starts, and the job buffer from then on, so we keep the window
  // for the buffer check from the cycle the context is enabled.
  region_t [NumCtx-1:0] window_q;
  logic [NumCtx-1:0] enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      enable_q <= '0;
    end else begin
      enable_q <= ctx_enable_i;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_enable_i[c] && !enable_q[c]) window_q[c] <= region_i[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job start channel, one start held until csr takes it
  // ---------------------------------------------------------------------------

  logic start_valid_q;
  job_start_t start_q;
  logic [CtxIdxW-1:0] start_pointer_q;
  logic start_found;
  logic [CtxIdxW-1:0] start_ctx;
  logic start_free;

  assign start_free = !start_valid_q || job_start_ready_i;

  always_comb begin
    start_found = 1'b0;
    start_ctx   = '0;
    for (int unsigned k = 0; k < NumCtx; k++) begin
      int unsigned index;
      index = 32'(start_pointer_q) + k;
      if (index >= NumCtx) index = index - NumCtx;
      if (!start_found && start_want[index]) begin
        start_found = 1'b1;
        start_ctx   = CtxIdxW'(index);
      end
    end
  end

  always_comb begin
    start_take = '0;
    start_take[start_ctx] = start_free && start_found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
      start_q <= '0;
      start_pointer_q <= '0;
    end else if (start_free) begin
      start_valid_q <= start_found;
      if (start_found) begin
        start_q <= '{
            ctx: CtxW'(start_ctx),
            geom: queue_job[start_ctx].geom,
            cfg: queue_job[start_ctx].cfg,
            out_base: queue_job[start_ctx].out_base,
            out_size: queue_job[start_ctx].out_size
        };
        start_pointer_q <= (32'(start_ctx) == NumCtx - 1) ? '0 : start_ctx + 1'b1;
      end
    end
  end

  assign job_start_valid_o = start_valid_q;
  assign job_start_o = start_q;

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------

  logic fetch_req_valid, fetch_req_ready;
  mem_req_t fetch_req;
  logic fetch_data_valid;

  ith_jobq_fetch #(
      .NumCtx(NumCtx)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .want_i      (fetch_want),
      .index_i     (fetch_index),
      .queue_cfg_i (queue_cfg_i),
      .region_i    (window_q),
      .take_o      (fetch_take),
      .req_valid_o (fetch_req_valid),
      .req_ready_i (fetch_req_ready),
      .req_o       (fetch_req),
      .data_valid_i(fetch_data_valid),
      .data_i      (rd_data_i),
      .done_o      (fetch_done),
      .desc_o      (fetch_desc)
  );

  // ---------------------------------------------------------------------------
  // Memory source
  // ---------------------------------------------------------------------------

  logic source_req_valid, source_req_ready;
  mem_req_t source_req;
  logic [NumCtx-1:0] source_push;
  stream_t stream;

  always_comb begin
    stream = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (stream_start[c]) stream = queue_job[c].stream;
    end
  end

  ith_jobq_source #(
      .NumCtx(NumCtx)
  ) u_source (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (stream_start),
      .stream_i    (stream),
      .run_i       (stream_run),
      .slot_avail_i(slot_avail_i),
      .open_room_i (open_room_i),
      .tvalid_o    (src_tvalid_o),
      .tready_i    (src_tready_i),
      .tdata_o     (src_tdata_o),
      .tuser_o     (src_tuser_o),
      .close_o     (close_o),
      .done_o      (stream_done),
      .idle_o      (stream_idle),
      .req_valid_o (source_req_valid),
      .req_ready_i (source_req_ready),
      .req_o       (source_req),
      .push_i      (source_push),
      .push_data_i (rd_data_i.data),
      .push_err_i  (rd_data_i.err)
  );

  // ---------------------------------------------------------------------------
  // Read requests and the order of their data
  // ---------------------------------------------------------------------------

  // A request is loaded into the output register, and its tag queued, in one
  // step: data of one ID return in request order, so the tag queue tells
  // where each beat goes.
  logic out_valid_q;
  mem_req_t out_q;
  logic out_free;
  logic tag_ready;
  logic load_fetch, load_source;
  logic tag_valid;
  read_tag_t tag_in, tag_head;
  logic [BeatsW-1:0] beat_q;
  logic tag_pop;

  assign out_free = (!out_valid_q || rd_req_ready_i) && tag_ready;
  assign load_fetch = out_free && fetch_req_valid;
  assign load_source = out_free && !fetch_req_valid && source_req_valid;
  assign fetch_req_ready = load_fetch;
  assign source_req_ready = load_source;
  assign tag_in = load_fetch ?
      '{desc: 1'b1, ctx: fetch_req.ctx, beats_m1: fetch_req.beats_m1} :
      '{desc: 1'b0, ctx: source_req.ctx, beats_m1: source_req.beats_m1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      if (load_fetch || load_source) begin
        out_valid_q <= 1'b1;
        out_q <= load_fetch ? fetch_req : source_req;
      end else if (rd_req_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = out_valid_q;
  assign rd_req_o = out_q;

  ith_fifo #(
      .Width($bits(read_tag_t)),
      .Depth(TagDepth)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load_fetch || load_source),
      .in_ready_o (tag_ready),
      .in_data_i  (tag_in),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (tag_head),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign tag_pop = rd_data_valid_i && rd_data_i.last;
  assign fetch_data_valid = rd_data_valid_i && tag_head.desc;

  always_comb begin
    source_push = '0;
    source_push[tag_head.ctx[CtxIdxW-1:0]] = rd_data_valid_i && !tag_head.desc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rd_data_valid_i) begin
      beat_q <= rd_data_i.last ? '0 : beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------

  logic rec_valid, rec_ready;
  record_t rec_pick;
  logic [CtxIdxW-1:0] rec_ctx;

  always_comb begin
    rec_valid = 1'b0;
    rec_ctx   = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (rec_want[c]) begin
        rec_valid = 1'b1;
        rec_ctx   = CtxIdxW'(c);
      end
    end
  end

  assign rec_pick = rec[rec_ctx];

  always_comb begin
    rec_take = '0;
    rec_take[rec_ctx] = rec_valid && rec_ready;
  end

  ith_jobq_record #(
      .NumCtx(NumCtx)
  ) u_record (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec_pick),
      .done_o         (rec_done),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_done_i      (wr_done_i),
      .wr_err_i       (wr_err_i),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_o          (err_o)
  );

  `ITH_ASSERT_INIT(num_ctx_range, NumCtx >= 1 && NumCtx <= MaxCtx)
  `ITH_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT_HANDSHAKE(job_start_hs, job_start_valid_o, job_start_ready_i, job_start_o)
  `ITH_ASSERT(data_has_tag, rd_data_valid_i |-> tag_valid)
  `ITH_ASSERT(data_last_matches,
              rd_data_valid_i |-> rd_data_i.last == (beat_q == tag_head.beats_m1))
  `ITH_ASSERT(ack_single, $onehot0(stream_start))
  `ITH_ASSERT(out_stage_ready, (load_fetch || load_source) |-> tag_ready)

endmodule
