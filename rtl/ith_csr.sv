// Register block: AXI4-Lite registers, per-context configuration, counters,
// error log and interrupt. A context is enabled in steps: when ENABLE is set
// and the scheduler reports the context disabled, we latch its geometry,
// region, weight and shadow set, run the shared layout calculator, and only
// then raise ctx_enable_o with the result of the configuration check. The
// latched copies and the committed set never change while the context runs,
// except for a COMMIT, which replaces the committed set in one cycle.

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
    output logic                        share_lending_o,
    output logic    [NumLanes-1:0]      lane_enable_o,
    output logic    [        31:0]      line_timeout_o,

    // context control
    output logic       [NumCtx-1:0]             ctx_reset_req_o,
    output logic       [NumCtx-1:0]             ctx_resume_o,
    input  ctx_state_e [NumCtx-1:0]             ctx_state_i,
    input  logic       [NumCtx-1:0][EpochW-1:0] ctx_epoch_i,
    input  logic       [NumCtx-1:0]             ctx_drain_done_i,
    input  logic       [NumCtx-1:0]             ctx_seg_pending_i,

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
  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam logic [LiteDataW-1:0] CtxBits = LiteDataW'((64'd1 << NumCtx) - 1);
  localparam logic [LiteDataW-1:0] IrqMask = CtxBits << IrqPacketLsb | CtxBits << IrqCtxErrLsb |
      (32'd1 << IrqLogBit) | (32'd1 << IrqOverflowBit);
  // the archive variant checks the geometry per descriptor, not at enable
  localparam logic [NumCfgChecks-1:0] ArchiveEnableChecks = NumCfgChecks'(
      (1 << CfgErrWeight) | (1 << CfgErrRingSize));

  typedef logic [NumCtxWords-1:0][LiteDataW-1:0] ctx_words_t;

  typedef enum logic [1:0] {
    EnOff,
    EnWait,
    EnCalc,
    EnOn
  } en_state_e;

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

  // verilator lint_off UNUSEDSIGNAL
  // reserved GEOMETRY bits
  function automatic geom_t geom_from(input logic [LiteDataW-1:0] word);
    // verilator lint_on UNUSEDSIGNAL
    geom_from.w8_m1 = word[7:0];
    geom_from.nb_m1 = word[15:8];
    geom_from.ls = word[18:16];
    geom_from.lxy = word[21:20];
    geom_from.order = order_e'(word[24]);
    geom_from.prog = prog_e'(word[25]);
  endfunction

  function automatic region_t region_from(input ctx_words_t words);
    region_from.work_base = {words[CtxWorkBaseHi][7:0], words[CtxWorkBaseLo][31:12], 12'h000};
    region_from.work_size = words[CtxWorkSize];
    region_from.ring_base = {words[CtxRingBaseHi][7:0], words[CtxRingBaseLo][31:8], 8'h00};
    region_from.ring_size = words[CtxRingSize];
  endfunction

  function automatic segcfg_t segcfg_from(input ctx_words_t words);
    segcfg_from.filter = filter_e'(words[CtxSegMode][0]);
    segcfg_from.lossless = words[CtxSegMode][1];
    segcfg_from.layers_m1 = words[CtxSegMode][3:2];
    segcfg_from.roi_en = words[CtxSegMode][4];
    segcfg_from.budget = words[CtxBudget];
    segcfg_from.bin_cap = words[CtxBinCap][BinCapW-1:0];
    segcfg_from.roi_gc0 = words[CtxRoiCols][7:0];
    segcfg_from.roi_gc1 = words[CtxRoiCols][15:8];
    segcfg_from.roi_gr0 = words[CtxRoiRows][2:0];
    segcfg_from.roi_gr1 = words[CtxRoiRows][10:8];
    segcfg_from.sat_level = words[CtxSatLevel][SampleW-1:0];
    segcfg_from.stuck_band = words[CtxStuckBand][BandW-1:0];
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

  // Enable sequence and layout
  en_state_e [NumCtx-1:0] en_state_q;
  logic [NumCtx-1:0] calc_request, calc_grant;
  logic [CtxIdxW-1:0] grant_idx, calc_ctx_q;
  logic calc_busy, calc_done, calc_ok;
  layout_t calc_layout;
  logic [NumCfgChecks-1:0] calc_err;

  for (genvar i = 0; i < NumCtx; i++) begin : g_request
    assign calc_request[i] = (en_state_q[i] == EnWait) && enable_bit[i] &&
        (ctx_state_i[i] == CTX_DISABLED);
  end

  always_comb begin
    calc_grant = '0;
    grant_idx  = '0;
    if (!calc_busy) begin
      for (int i = NumCtx - 1; i >= 0; i--) begin
        if (calc_request[i]) begin
          calc_grant = '0;
          calc_grant[i] = 1'b1;
          grant_idx = CtxIdxW'(i);
        end
      end
    end
  end

  // Job starts share the calculator and wait for enables. The job's own
  // geometry is laid out against the work region latched at enable.
  logic job_grant, job_busy_q, job_done, job_ok;
  job_start_t job_q;
  logic [CtxIdxW-1:0] job_idx;
  region_t [NumCtx-1:0] region_q;

  assign job_start_ready_o = Archive && !calc_busy && (calc_request == '0) && !job_busy_q;
  assign job_grant = job_start_valid_i && job_start_ready_o;
  assign job_idx = CtxIdxW'(job_start_i.ctx);
  assign job_done = calc_done && job_busy_q;
  assign job_ok = !calc_err[CfgErrWorkSize];

  geom_t calc_geom;
  logic [7:0] calc_weight;
  logic [OffsetW-1:0] calc_work_size, calc_ring_size;

  always_comb begin
    if (job_grant) begin
      calc_geom = job_start_i.geom;
      calc_weight = 8'd1;
      calc_work_size = region_q[job_idx].work_size;
      calc_ring_size = RingSizeMin;
    end else begin
      calc_geom = geom_from(words_q[grant_idx][CtxGeometry]);
      calc_weight = words_q[grant_idx][CtxWeight][7:0];
      calc_work_size = words_q[grant_idx][CtxWorkSize];
      calc_ring_size = words_q[grant_idx][CtxRingSize];
    end
  end

  ith_csr_layout u_layout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    ((|calc_grant) || job_grant),
      .geom_i     (calc_geom),
      .weight_i   (calc_weight),
      .work_size_i(calc_work_size),
      .ring_size_i(calc_ring_size),
      .busy_o     (calc_busy),
      .done_o     (calc_done),
      .layout_o   (calc_layout),
      .cfg_ok_o   (calc_ok),
      .cfg_err_o  (calc_err)
  );

  // checks at enable, with Q_ENTRIES and without the geometry in the archive variant
  logic [NumCtx-1:0] entries_short;
  logic entries_short_q;
  logic [NumCfgChecks-1:0] enable_err;
  logic enable_ok;

  always_comb begin
    enable_err = calc_err;
    if (Archive) begin
      enable_err = calc_err & ArchiveEnableChecks;
      enable_err[CfgErrEntries] = entries_short_q;
    end
  end

  assign enable_ok = Archive ? (enable_err == '0) : calc_ok;

  geom_t [NumCtx-1:0] geom_q;
  logic [NumCtx-1:0][7:0] weight_q;
  layout_t [NumCtx-1:0] layout_q;
  segcfg_t [NumCtx-1:0] segcfg_q;
  logic [NumCtx-1:0] cfg_ok_q, cfg_invalid_q;
  logic [NumCtx-1:0] cfg_err_req_q;
  logic [NumCtx-1:0][NumCfgChecks-1:0] cfg_err_detail_q;
  logic [NumCtx-1:0] calc_finish, commit, job_latch;

  for (genvar i = 0; i < NumCtx; i++) begin : g_finish
    assign calc_finish[i] = calc_done && !job_busy_q && (calc_ctx_q == CtxIdxW'(i)) &&
        (en_state_q[i] == EnCalc) && enable_bit[i];
    assign commit[i] = !Archive && ctx_wr[i] && (wr.sel.word == CtxCommit) && wr_ones[0];
    assign job_latch[i] = job_done && job_ok && (job_q.ctx == CtxW'(i));
  end

  logic cfg_src_valid_q, cfg_src_ready;
  logic [CtxIdxW-1:0] cfg_src_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_state_q <= {NumCtx{EnOff}};
      calc_ctx_q <= '0;
      geom_q <= '0;
      weight_q <= '0;
      region_q <= '0;
      layout_q <= '0;
      segcfg_q <= '0;
      cfg_ok_q <= '0;
      cfg_invalid_q <= '0;
      cfg_err_req_q <= '0;
      cfg_err_detail_q <= '0;
      entries_short_q <= 1'b0;
    end else begin
      if (|calc_grant) begin
        calc_ctx_q <= grant_idx;
        entries_short_q <= entries_short[grant_idx];
      end

      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (!enable_bit[i]) begin
          en_state_q[i] <= EnOff;
        end else begin
          unique case (en_state_q[i])
            EnOff:   en_state_q[i] <= EnWait;
            EnWait:  if (calc_grant[i]) en_state_q[i] <= EnCalc;
            EnCalc:  if (calc_finish[i]) en_state_q[i] <= EnOn;
            default: ;
          endcase
        end

        // Enabling latches the geometry group and commits the shadow set. An
        // archive context gets its geometry, settings and job buffer from each
        // job instead, and until its first job the ring is the output window.
        if (calc_grant[i]) begin
          geom_q[i]   <= Archive ? '0 : geom_from(words_q[i][CtxGeometry]);
          weight_q[i] <= words_q[i][CtxWeight][7:0];
          region_q[i] <= region_from(words_q[i]);
          segcfg_q[i] <= Archive ? '0 : segcfg_from(words_q[i]);
        end else if (job_latch[i]) begin
          geom_q[i] <= job_q.geom;
          segcfg_q[i] <= job_q.cfg;
          region_q[i].ring_base <= job_q.out_base;
          region_q[i].ring_size <= job_q.out_size;
          layout_q[i] <= calc_layout;
        end else if (commit[i]) begin
          segcfg_q[i] <= segcfg_from(words_q[i]);
        end

        if (calc_finish[i]) begin
          layout_q[i] <= Archive ? '0 : calc_layout;
          cfg_ok_q[i] <= enable_ok;
          cfg_invalid_q[i] <= !enable_ok;
          cfg_err_detail_q[i] <= enable_err;
        end

        if (calc_finish[i] && !enable_ok) begin
          cfg_err_req_q[i] <= 1'b1;
        end else if (cfg_src_ready && (cfg_src_ctx_q == CtxIdxW'(i))) begin
          cfg_err_req_q[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < NumCtx; i++) begin : g_enable_out
    assign ctx_enable_o[i] = (en_state_q[i] == EnOn);
  end

  // job answers, one cycle after the latch so that the new fields are visible
  logic job_ack_valid_q, job_ack_ok_q;
  logic [  CtxW-1:0] job_ack_ctx_q;
  logic [NumCtx-1:0] ctx_job_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= 1'b0;
      job_q <= '0;
      job_ack_valid_q <= 1'b0;
      job_ack_ok_q <= 1'b0;
      job_ack_ctx_q <= '0;
      ctx_job_start_q <= '0;
    end else begin
      if (job_grant) begin
        job_busy_q <= 1'b1;
        job_q <= job_start_i;
      end else if (job_done) begin
        job_busy_q <= 1'b0;
      end
      job_ack_valid_q <= job_done;
      job_ack_ok_q <= job_done && job_ok;
      if (job_done) job_ack_ctx_q <= job_q.ctx;
      ctx_job_start_q <= job_latch;
    end
  end

  assign job_ack_valid_o = job_ack_valid_q;
  assign job_ack_ok_o = job_ack_ok_q;
  assign job_ack_ctx_o = job_ack_ctx_q;
  assign ctx_job_start_o = ctx_job_start_q;

  assign ctx_cfg_ok_o = cfg_ok_q;
  assign geom_o = geom_q;
  assign weight_o = weight_q;
  assign region_o = region_q;
  assign layout_o = layout_q;
  assign segcfg_o = segcfg_q;

  // CONFIG_INVALID entries, one context at a time
  logic [CtxIdxW-1:0] cfg_pick;

  always_comb begin
    cfg_pick = '0;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      if (cfg_err_req_q[i]) cfg_pick = CtxIdxW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_src_valid_q <= 1'b0;
      cfg_src_ctx_q   <= '0;
    end else if (cfg_src_valid_q) begin
      if (cfg_src_ready) cfg_src_valid_q <= 1'b0;
    end else if (|cfg_err_req_q) begin
      cfg_src_valid_q <= 1'b1;
      cfg_src_ctx_q   <= cfg_pick;
    end
  end

  // Queue registers
  logic [NumCtx-1:0] abort_write, ctx_on;
  logic [LiteDataW-1:0] queue_rd_data;

  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx_on
    assign ctx_on[i] = (en_state_q[i] == EnOn);
  end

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
        .latch_i        (calc_grant),
        .ctx_on_i       (ctx_on),
        .abort_write_o  (abort_write),
        .queue_cfg_o    (queue_cfg_o),
        .queue_tail_o   (queue_tail_o),
        .queue_entries_o(queue_entries_o),
        .queue_abort_o  (queue_abort_o),
        .queue_status_i (queue_status_i),
        .entries_short_o(entries_short)
    );
  end else begin : g_no_queues
    logic unused_queues;
    assign unused_queues = ^{queue_status_i, job_start_valid_i, job_start_i, ctx_on};
    assign tail_refused = 1'b0;
    assign queue_rd_data = '0;
    assign abort_write = '0;
    assign entries_short = '0;
    assign queue_cfg_o = '0;
    assign queue_tail_o = '0;
    assign queue_entries_o = '0;
    assign queue_abort_o = '0;
  end

  // Context control pulses; an ABORT drains the context as a RESET does
  logic [NumCtx-1:0] reset_req_q, resume_q, reset_pending_q;
  logic [NumCtx-1:0] reset_write, resume_write, reset_over;

  for (genvar i = 0; i < NumCtx; i++) begin : g_control
    logic ctrl_write;
    assign ctrl_write = ctx_wr[i] && (wr.sel.word == CtxCtrl);
    assign reset_write[i] = (ctrl_write && wr_ones[CtrlResetBit] || abort_write[i]) &&
        (en_state_q[i] == EnOn);
    assign resume_write[i] = ctrl_write && wr_ones[CtrlResumeBit];
    assign reset_over[i] = ctx_drain_done_i[i] ||
        ((ctx_state_i[i] == CTX_DISABLED) && (en_state_q[i] != EnOn));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_req_q <= '0;
      resume_q <= '0;
      reset_pending_q <= '0;
    end else begin
      reset_req_q <= reset_write;
      resume_q <= resume_write;
      // a new request wins over the end of an earlier drain
      reset_pending_q <= reset_write | (reset_pending_q & ~reset_over);
    end
  end

  assign ctx_reset_req_o = reset_req_q;
  assign ctx_resume_o = resume_q;

  // Error log
  logic [NumLogSrc-1:0] log_valid, log_ready;
  err_evt_t [NumLogSrc-1:0] log_src;
  logic log_evt_valid;
  err_evt_t log_evt;
  logic log_pop;
  err_evt_t log_head;
  logic [ErrlogCountW-1:0] log_count;
  logic log_overflow, overflow_clr;

  assign log_valid = {cfg_src_valid_q, err_valid_i};
  assign err_ready_o = log_ready[NumErrSrc-1:0];
  assign cfg_src_ready = log_ready[CfgSrc];

  always_comb begin
    log_src = '0;
    log_src[NumErrSrc-1:0] = err_i;
    log_src[CfgSrc].code = ERR_CONFIG_INVALID;
    log_src[CfgSrc].ctx = CtxW'(cfg_src_ctx_q);
    log_src[CfgSrc].seg_num = '0;
    log_src[CfgSrc].detail = 32'(cfg_err_detail_q[cfg_src_ctx_q]);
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
        CtxCtrl: ctx_rd_word[i] = {30'b0, reset_pending_q[i], enable_bit[i]};
        CtxStatus:
        ctx_rd_word[i] = {
          23'b0,
          ctx_seg_pending_i[i],
          ctx_epoch_i[i],
          ring_wait_i[i],
          cfg_invalid_q[i],
          ctx_state_i[i]
        };
        CtxRingWrite, CtxSegments, CtxPackets, CtxOverrunBeats, CtxShortLines, CtxDropouts,
            CtxErrors, CtxLastBytes:
        ctx_rd_word[i] = stat_rd_word[i];
        CtxWorkNeeded: ctx_rd_word[i] = layout_q[i].needed;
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
  `ITH_ASSERT(single_calc_grant, $onehot0(calc_grant))
  `ITH_ASSERT(read_sel_onehot, $onehot0({rd_sel.glb, rd_sel.ctx, rd_sel.job_queue}))
  `ITH_ASSERT_HANDSHAKE(job_start_handshake, job_start_valid_i, job_start_ready_o, job_start_i)
  `ITH_ASSERT(job_ack_once, job_ack_valid_o |-> $past(job_busy_q) && !job_busy_q)
  `ITH_ASSERT(job_start_with_ok_ack, (|ctx_job_start_o) |-> job_ack_valid_o && job_ack_ok_o)
  `ITH_ASSERT(job_start_of_acked_ctx,
              job_ack_ok_o |-> ctx_job_start_o == NumCtx'(1) << job_ack_ctx_o[CtxIdxW-1:0])
  `ITH_ASSERT(job_and_enable_apart, !(job_grant && (|calc_grant)))
  `ITH_ASSERT_HANDSHAKE(cfg_src_handshake, cfg_src_valid_q, cfg_src_ready, log_src[CfgSrc])
  `ITH_ASSERT_KNOWN(outputs_known, {ctx_enable_o, ctx_cfg_ok_o, ctx_reset_req_o, ctx_resume_o,
                                    err_ready_o, irq_o})

  for (genvar i = 0; i < NumCtx; i++) begin : g_check
    `ITH_ASSERT(enable_after_calc, $rose(ctx_enable_o[i]) |-> $past(calc_finish[i]))
    `ITH_ASSERT(enable_from_disabled, calc_grant[i] |-> ctx_state_i[i] == CTX_DISABLED)
    `ITH_ASSERT(latched_stable,
                ctx_enable_o[i] && $past(
                    ctx_enable_o[i]
                ) |-> $stable(
                    geom_o[i]
                ) && $stable(
                    weight_o[i]
                ) && $stable(
                    region_o[i]
                ) && $stable(
                    layout_o[i]
                ) || $past(
                    job_latch[i]
                ))
    `ITH_ASSERT(segcfg_changes_on_commit,
                ctx_enable_o[i] && $past(
                    ctx_enable_o[i]
                ) && !$stable(
                    segcfg_o[i]
                ) |-> $past(
                    commit[i] || job_latch[i]
                ))
    `ITH_ASSERT(pulses_single, ctx_reset_req_o[i] |=> !ctx_reset_req_o[i])
  end

endmodule
