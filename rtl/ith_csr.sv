// Register block: AXI4-Lite registers, per-context configuration, counters,
// error log and interrupt. The register words live here; ith_csr_ctx latches
// them at enable, ith_csr_queue holds the archive queue words, and the error
// log and the counters have modules of their own.

module ith_csr
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned NumErrSrc = 4,
    // cycles the port stays closed after reset release; 0 where the reset
    // already comes from a synchronizer that provides the window
    parameter int unsigned ReadyHold = 2,
    // eight job queues in place of the sensor ports
    parameter bit Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic [LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic [          2:0] s_axil_awprot_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,

    input  logic [  LiteDataW-1:0] s_axil_wdata_i,
    input  logic [LiteDataW/8-1:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,

    output logic [1:0] s_axil_bresp_o,
    output logic       s_axil_bvalid_o,
    input  logic       s_axil_bready_i,

    input  logic [LiteAddrW-1:0] s_axil_araddr_i,
    input  logic [          2:0] s_axil_arprot_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,

    output logic [LiteDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // latched configuration
    output logic    [  NumCtx-1:0]      ctx_enable_o,
    output logic    [  NumCtx-1:0]      ctx_cfg_ok_o,
    output geom_t   [  NumCtx-1:0]      geom_o,
    output logic    [  NumCtx-1:0][7:0] weight_o,
    output region_t [  NumCtx-1:0]      region_o,
    output layout_t [  NumCtx-1:0]      layout_o,
    output segcfg_t [  NumCtx-1:0]      segcfg_o,
    output logic    [  NumCtx-1:0]      layout_change_o,
    output logic                        share_lending_o,
    output logic    [NumLanes-1:0]      lane_enable_o,
    output logic    [        31:0]      line_timeout_o,

    // context control
    output logic       [NumCtx-1:0]             ctx_reset_req_o,
    output logic       [NumCtx-1:0]             ctx_resume_o,
    input  ctx_state_e [NumCtx-1:0]             ctx_state_i,
    input  logic       [NumCtx-1:0][EpochW-1:0] ctx_epoch_i,
    input  logic       [NumCtx-1:0]             ctx_drain_done_i,

    // ring pointers
    input  logic [NumCtx-1:0][31:0] ring_write_i,
    input  logic [NumCtx-1:0]       ring_wait_i,
    output logic [NumCtx-1:0][31:0] ring_read_o,

    // events and errors
    input  ingest_evt_t [   NumCtx-1:0] ingest_evt_i,
    input  logic                        packet_valid_i,
    input  pack_done_t                  packet_i,
    input  logic        [NumErrSrc-1:0] err_valid_i,
    output logic        [NumErrSrc-1:0] err_ready_o,
    input  err_evt_t    [NumErrSrc-1:0] err_i,

    // archive job queues
    output queue_cfg_t    [NumCtx-1:0]                queue_cfg_o,
    output logic          [NumCtx-1:0][QueueIdxW-1:0] queue_tail_o,
    output logic          [NumCtx-1:0][QueueIdxW-1:0] queue_entries_o,
    output logic          [NumCtx-1:0]                queue_abort_o,
    input  queue_status_t [NumCtx-1:0]                queue_status_i,
    input  logic          [NumCtx-1:0]                queue_done_i,
    input  logic                                      job_start_valid_i,
    output logic                                      job_start_ready_o,
    input  job_start_t                                job_start_i,
    output logic                                      job_ack_valid_o,
    output logic                                      job_ack_ok_o,
    output logic          [  CtxW-1:0]                job_ack_ctx_o,
    output logic          [NumCtx-1:0]                ctx_job_start_o,

    output logic irq_o
);

  import ith_csr_pkg::*;

  `include "ith_assert.svh"

  localparam int unsigned NumLogSrc = NumErrSrc + 1;
  localparam int unsigned CfgSrc = NumErrSrc;
  localparam logic [LiteDataW-1:0] CtxBits = LiteDataW'((64'd1 << NumCtx) - 1);
  localparam logic [LiteDataW-1:0] IrqMask = CtxBits << IrqPacketLsb | CtxBits << IrqCtxErrLsb |
      (32'd1 << IrqLogBit) | (32'd1 << IrqOverflowBit);
  // AXI4-Lite front end
  logic wr_valid;
  reg_wr_t wr;
  logic wr_refused;
  logic rd_valid;
  reg_sel_t rd_sel;
  logic [LiteDataW-1:0] rd_data;

  ith_csr_axil #(
      .NumCtx   (NumCtx),
      .ReadyHold(ReadyHold),
      .Archive  (Archive)
  ) u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_valid_o      (wr_valid),
      .wr_o            (wr),
      .wr_refused_i    (wr_refused),
      .rd_valid_o      (rd_valid),
      .rd_sel_o        (rd_sel),
      .rd_data_i       (rd_data)
  );

  // Write decode
  logic glb_wr;
  logic [NumCtx-1:0] ctx_wr;
  logic [LiteDataW-1:0] wr_ones;

  assign glb_wr  = wr_valid && wr.sel.glb;
  assign ctx_wr  = wr_valid ? wr.sel.ctx[NumCtx-1:0] : '0;
  assign wr_ones = wr.data & wr.mask;

  function automatic logic [LiteDataW-1:0] merge(input logic [LiteDataW-1:0] old,
                                                 input logic [LiteDataW-1:0] data,
                                                 input logic [LiteDataW-1:0] bits);
    merge = (old & ~bits) | (data & bits);
  endfunction

  // Global registers
  logic share_lending_q;
  logic [NumLanes-1:0] lane_enable_q;
  logic [LiteDataW-1:0] line_timeout_q;
  logic [LiteDataW-1:0] irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_lending_q <= 1'b0;
      lane_enable_q <= '1;
      line_timeout_q <= LineTimeoutReset;
      irq_enable_q <= '0;
    end else if (glb_wr) begin
      unique case (wr.sel.word)
        GlbCtrl: begin
          share_lending_q <= wr.mask[0] ? wr.data[0] : share_lending_q;
          for (int l = 0; l < NumLanes; l++) begin
            if (wr.mask[CtrlLaneLsb+l]) lane_enable_q[l] <= wr.data[CtrlLaneLsb+l];
          end
        end
        GlbLineTimeout: line_timeout_q <= merge(line_timeout_q, wr.data, wr.mask);
        GlbIrqEnable: irq_enable_q <= merge(irq_enable_q, wr.data, wr.mask & IrqMask);
        default: ;
      endcase
    end
  end

  // an archive job never waits for its source, so no dropout timeout
  assign share_lending_o = share_lending_q;
  assign lane_enable_o   = lane_enable_q;
  assign line_timeout_o  = Archive ? '0 : line_timeout_q;

  // Context register words
  ctx_words_t [NumCtx-1:0] words_q;
  logic [NumCtx-1:0] budget_refused;
  logic [NumCtx-1:0] enable_bit;

  for (genvar i = 0; i < NumCtx; i++) begin : g_budget
    logic [LiteDataW-1:0] budget_next;
    assign budget_next = merge(words_q[i][CtxBudget], wr.data, wr.mask);
    // the archive variant keeps BUDGET as plain storage, read as written
    assign budget_refused[i] = !Archive && ctx_wr[i] && (wr.sel.word == CtxBudget) &&
        (budget_next < BudgetMin);
    assign enable_bit[i] = words_q[i][CtxCtrl][CtrlEnableBit];
  end

  logic tail_refused;
  assign wr_refused = |budget_refused || tail_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCtx; i++) begin
        for (int unsigned w = 0; w < NumCtxWords; w++) begin
          if (ctx_wr[i] && (wr.sel.word == WordIdxW'(w)) && !budget_refused[i]) begin
            words_q[i][w] <= merge(words_q[i][w], wr.data, wr.mask & CtxRwMask[w]);
          end
        end
      end
    end
  end

  // Contexts: enable sequence, layout, job starts and control pulses
  logic [NumCtx-1:0] commit, reset_write, resume_write, abort_write, entries_short;
  logic [NumCtx-1:0] index_outside, queue_busy;
  logic [NumCtx-1:0] latch, reset_pending, cfg_invalid;
  logic cfg_src_valid, cfg_src_ready;
  err_evt_t cfg_src;

  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx_write
    logic ctrl_write;
    assign ctrl_write = ctx_wr[i] && (wr.sel.word == CtxCtrl);
    assign commit[i] = !Archive && ctx_wr[i] && (wr.sel.word == CtxCommit) && wr_ones[0];
    assign reset_write[i] = ctrl_write && wr_ones[CtrlResetBit];
    assign resume_write[i] = ctrl_write && wr_ones[CtrlResumeBit];
  end

  ith_csr_ctx #(
      .NumCtx (NumCtx),
      .Archive(Archive)
  ) u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .words_i          (words_q),
      .enable_bit_i     (enable_bit),
      .commit_i         (commit),
      .reset_write_i    (reset_write),
      .resume_write_i   (resume_write),
      .abort_write_i    (abort_write),
      .entries_short_i  (entries_short),
      .index_outside_i  (index_outside),
      .queue_busy_i     (queue_busy),
      .ctx_enable_o     (ctx_enable_o),
      .latch_o          (latch),
      .cfg_ok_o         (ctx_cfg_ok_o),
      .cfg_invalid_o    (cfg_invalid),
      .geom_o           (geom_o),
      .weight_o         (weight_o),
      .region_o         (region_o),
      .layout_o         (layout_o),
      .segcfg_o         (segcfg_o),
      .layout_change_o  (layout_change_o),
      .ctx_reset_req_o  (ctx_reset_req_o),
      .ctx_resume_o     (ctx_resume_o),
      .reset_pending_o  (reset_pending),
      .ctx_state_i      (ctx_state_i),
      .ctx_drain_done_i (ctx_drain_done_i),
      .job_start_valid_i(job_start_valid_i),
      .job_start_ready_o(job_start_ready_o),
      .job_start_i      (job_start_i),
      .job_ack_valid_o  (job_ack_valid_o),
      .job_ack_ok_o     (job_ack_ok_o),
      .job_ack_ctx_o    (job_ack_ctx_o),
      .ctx_job_start_o  (ctx_job_start_o),
      .cfg_err_valid_o  (cfg_src_valid),
      .cfg_err_ready_i  (cfg_src_ready),
      .cfg_err_o        (cfg_src)
  );

  // STATUS[8], set by COMMIT and by the commit of an enable, cleared by the
  // open that latched the new set. A port latches the committed set two
  // clocks after it changes here, and its open event arrives a clock after
  // the latch, so an open event within two clocks of a COMMIT latched the set
  // before it and leaves the flag set.
  logic [NumCtx-1:0] set_write, set_write_1_q, set_write_2_q, set_pending_q;

  assign set_write = commit | (Archive ? '0 : latch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_write_1_q <= '0;
      set_write_2_q <= '0;
      set_pending_q <= '0;
    end else begin
      set_write_1_q <= set_write;
      set_write_2_q <= set_write_1_q;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (set_write[i]) begin
          set_pending_q[i] <= 1'b1;
        end else if (ingest_evt_i[i].cfg_latch && !set_write_1_q[i] && !set_write_2_q[i]) begin
          set_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // Queue registers
  logic [LiteDataW-1:0] queue_rd_data;

  if (Archive) begin : g_queues
    ith_csr_queue #(
        .NumCtx(NumCtx)
    ) u_queue (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .wr_valid_i     (wr_valid),
        .wr_i           (wr),
        .tail_refused_o (tail_refused),
        .rd_sel_i       (rd_sel),
        .rd_data_o      (queue_rd_data),
        .latch_i        (latch),
        .ctx_on_i       (ctx_enable_o),
        .abort_write_o  (abort_write),
        .queue_cfg_o    (queue_cfg_o),
        .queue_tail_o   (queue_tail_o),
        .queue_entries_o(queue_entries_o),
        .queue_abort_o  (queue_abort_o),
        .queue_status_i (queue_status_i),
        .entries_short_o(entries_short),
        .index_outside_o(index_outside),
        .busy_o         (queue_busy)
    );
  end else begin : g_no_queues
    logic unused_queues;
    assign unused_queues = ^{queue_status_i, latch};
    assign tail_refused = 1'b0;
    assign queue_rd_data = '0;
    assign abort_write = '0;
    assign entries_short = '0;
    assign index_outside = '0;
    assign queue_busy = '0;
    assign queue_cfg_o = '0;
    assign queue_tail_o = '0;
    assign queue_entries_o = '0;
    assign queue_abort_o = '0;
  end

  // Error log
  logic [NumLogSrc-1:0] log_valid, log_ready;
  err_evt_t [NumLogSrc-1:0] log_src;
  logic log_evt_valid;
  err_evt_t log_evt;
  logic log_pop;
  err_evt_t log_head;
  logic [ErrlogCountW-1:0] log_count;
  logic log_overflow, overflow_clr;

  assign log_valid = {cfg_src_valid, err_valid_i};
  assign err_ready_o = log_ready[NumErrSrc-1:0];
  assign cfg_src_ready = log_ready[CfgSrc];

  always_comb begin
    log_src = '0;
    log_src[NumErrSrc-1:0] = err_i;
    log_src[CfgSrc] = cfg_src;
  end

  assign log_pop = rd_valid && rd_sel.glb && (rd_sel.word == GlbErrlogData1);
  assign overflow_clr = glb_wr && (wr.sel.word == GlbIrqPending) && wr_ones[IrqOverflowBit];

  ith_csr_errlog #(
      .NumSrc(NumLogSrc)
  ) u_errlog (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   (log_valid),
      .src_ready_o   (log_ready),
      .src_i         (log_src),
      .evt_valid_o   (log_evt_valid),
      .evt_o         (log_evt),
      .pop_i         (log_pop),
      .head_o        (log_head),
      .count_o       (log_count),
      .overflow_clr_i(overflow_clr),
      .overflow_o    (log_overflow)
  );

  // Counters and interrupt
  logic [NumCtx-1:0] clear_packet, clear_error;
  logic [NumCtx-1:0][LiteDataW-1:0] stat_rd_word;
  logic [LiteDataW-1:0] irq_pending;

  for (genvar i = 0; i < NumCtx; i++) begin : g_clear
    assign clear_packet[i] = glb_wr && (wr.sel.word == GlbIrqPending) && wr_ones[IrqPacketLsb+i];
    assign clear_error[i]  = glb_wr && (wr.sel.word == GlbIrqPending) && wr_ones[IrqCtxErrLsb+i];
  end

  ith_csr_stats #(
      .NumCtx (NumCtx),
      .Archive(Archive)
  ) u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ingest_evt_i   (ingest_evt_i),
      .packet_valid_i (packet_valid_i),
      .packet_i       (packet_i),
      .queue_done_i   (queue_done_i),
      .log_evt_valid_i(log_evt_valid),
      .log_evt_i      (log_evt),
      .ctx_state_i    (ctx_state_i),
      .ring_write_i   (ring_write_i),
      .clear_packet_i (clear_packet),
      .clear_error_i  (clear_error),
      .log_count_i    (log_count),
      .log_overflow_i (log_overflow),
      .irq_enable_i   (irq_enable_q),
      .rd_word_i      (rd_sel.word),
      .rd_data_o      (stat_rd_word),
      .irq_pending_o  (irq_pending),
      .irq_o          (irq_o)
  );

  for (genvar i = 0; i < NumCtx; i++) begin : g_ring_read
    assign ring_read_o[i] = words_q[i][CtxRingRead];
  end

  // Read mux, on the registered decode
  function automatic logic [LiteDataW-1:0] glb_word(input logic [WordIdxW-1:0] word);
    unique case (word)
      GlbId: glb_word = IdValue;
      GlbVersion: glb_word = VersionValue;
      GlbConfig: glb_word = {23'b0, Archive, 4'(NumLanes), 4'(NumCtx)};
      GlbCtrl: glb_word = {16'b0, lane_enable_q, 7'b0, share_lending_q};
      GlbLineTimeout: glb_word = line_timeout_q;
      GlbIrqPending: glb_word = irq_pending;
      GlbIrqEnable: glb_word = irq_enable_q;
      GlbErrlogStatus: glb_word = {23'b0, log_overflow, 2'b0, log_count};
      GlbErrlogData0: glb_word = {log_head.code, 1'b0, log_head.ctx, log_head.seg_num};
      GlbErrlogData1: glb_word = log_head.detail;
      default: glb_word = '0;
    endcase
  endfunction

  logic [NumCtx-1:0][LiteDataW-1:0] ctx_rd_word;

  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx_read
    always_comb begin
      unique case (rd_sel.word)
        CtxCtrl: ctx_rd_word[i] = {30'b0, reset_pending[i], enable_bit[i]};
        CtxStatus:
        ctx_rd_word[i] = {
          23'b0, set_pending_q[i], ctx_epoch_i[i], ring_wait_i[i], cfg_invalid[i], ctx_state_i[i]
        };
        CtxRingWrite, CtxSegments, CtxPackets, CtxOverrunBeats, CtxShortLines, CtxDropouts,
            CtxErrors, CtxLastBytes:
        ctx_rd_word[i] = stat_rd_word[i];
        CtxWorkNeeded: ctx_rd_word[i] = layout_o[i].needed;
        default: begin
          ctx_rd_word[i] = (rd_sel.word < WordIdxW'(NumCtxWords)) ?
              words_q[i][rd_sel.word[4:0]] : '0;
        end
      endcase
    end
  end

  always_comb begin
    rd_data = rd_sel.glb ? glb_word(rd_sel.word) : queue_rd_data;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (rd_sel.ctx[i]) rd_data = rd_data | ctx_rd_word[i];
    end
  end

  // Checks
  `ITH_ASSERT_INIT(ctx_count_in_range, NumCtx >= 1 && NumCtx <= MaxCtx)
  `ITH_ASSERT_INIT(err_sources_present, NumErrSrc >= 1)
  `ITH_ASSERT(read_sel_onehot, $onehot0({rd_sel.glb, rd_sel.ctx, rd_sel.job_queue}))
  `ITH_ASSERT_KNOWN(outputs_known, {ctx_enable_o, ctx_cfg_ok_o, ctx_reset_req_o, ctx_resume_o,
                                    err_ready_o, irq_o})

endmodule
