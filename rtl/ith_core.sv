// Core of Ithaca-HSIC, shared by the payload and archive variants. It wires the
// twelve units: ingest feeds the spectral and spatial transforms, vdwt fills the
// coefficient store, sched hands groups to treeprep and the eight coder lanes,
// rda picks each group's cutoffs and pack writes the packets to the rings.
// With Archive set, the job queues read the cubes from memory and feed ingest
// in place of the sensor ports.

module ith_core
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter int unsigned NumCtx  = 4,
    parameter bit          Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumCtx-1:0]            s_sensor_tvalid_i,
    output logic [NumCtx-1:0]            s_sensor_tready_o,
    input  logic [NumCtx-1:0][WordW-1:0] s_sensor_tdata_i,
    input  logic [NumCtx-1:0][      1:0] s_sensor_tuser_i,

    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    input  logic [  LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [  LiteDataW-1:0] s_axil_wdata_i,
    input  logic [LiteDataW/8-1:0] s_axil_wstrb_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    output logic [            1:0] s_axil_bresp_o,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    input  logic [  LiteAddrW-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    output logic [  LiteDataW-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,

    output logic irq_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned ErrIngest = 0;
  localparam int unsigned ErrMem = 1;
  localparam int unsigned ErrRda = 2;
  localparam int unsigned ErrPack = 3;
  localparam int unsigned ErrSched = 4;
  localparam int unsigned ErrJobq = 5;
  localparam int unsigned NumErrSrc = 6;

  // ---------------------------------------------------------------------------
  // Reset tree
  // ---------------------------------------------------------------------------

  // Each unit, and each arithmetic coder, gets its own last synchronizer stage,
  // so the reset net that layout has to buffer is one unit's, and every branch
  // leaves reset in the same cycle, two clocks after rst_ni rises.
  typedef enum int unsigned {
    RST_CSR,
    RST_SCHED,
    RST_INGEST,
    RST_SPECDWT,
    RST_HDWT,
    RST_VDWT,
    RST_TREEPREP,
    RST_BPC,
    RST_RDA,
    RST_PACK,
    RST_JOBQ,
    RST_MEM,
    RST_MQC
  } reset_branch_e;

  localparam int unsigned ResetBranches = RST_MQC + NumLanes;

  logic [ResetBranches-1:0] unit_rst_n;

  ith_reset_sync #(
      .Stages(2),
      .Copies(ResetBranches)
  ) u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(unit_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Configuration and context control
  // ---------------------------------------------------------------------------

  logic        [NumCtx-1:0]             ctx_enable;
  logic        [NumCtx-1:0]             ctx_cfg_ok;
  geom_t       [NumCtx-1:0]             geom;
  logic        [NumCtx-1:0][       7:0] weight;
  region_t     [NumCtx-1:0]             region;
  layout_t     [NumCtx-1:0]             layout;
  segcfg_t     [NumCtx-1:0]             segcfg;
  logic                                 share_lending;
  logic        [      31:0]             line_timeout;
  logic        [NumCtx-1:0]             ctx_reset_req;
  logic        [NumCtx-1:0]             ctx_resume;
  ctx_state_e  [NumCtx-1:0]             ctx_state;
  logic        [NumCtx-1:0][EpochW-1:0] ctx_epoch;
  logic        [NumCtx-1:0]             ctx_drain_done;
  logic        [NumCtx-1:0]             ctx_draining;
  logic        [NumCtx-1:0][      23:0] last_seg_num;
  logic        [NumCtx-1:0]             layout_change;
  logic        [NumCtx-1:0]             ctx_halt_req;
  logic        [NumCtx-1:0]             ctx_mem_idle;
  err_mark_t   [NumCtx-1:0]             rd_mark;
  err_mark_t   [NumCtx-1:0]             wr_mark;

  logic        [NumCtx-1:0][      31:0] ring_write;
  logic        [NumCtx-1:0][      31:0] ring_read;
  logic        [NumCtx-1:0]             ring_wait;
  logic        [NumCtx-1:0]             pack_ring_wait;
  logic        [NumCtx-1:0]             sched_ring_wait;

  ingest_evt_t [NumCtx-1:0]             ingest_evt;
  logic        [NumCtx-1:0]             ingest_seg_opened;

  // free bytes of each ring, a few clocks old
  logic        [NumCtx-1:0][      31:0] ring_free;
  logic        [NumCtx-1:0][      31:0] ring_size;
  logic        [NumCtx-1:0]             pack_room;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ring_size
    assign ring_size[c] = region[c].ring_size;
  end

  // Both pointers are registered before the ring arithmetic, because they
  // come from flops deep in pack and csr and the allocation room in sched
  // takes a compare of its own.
  ith_sched_ring #(
      .NumCtx (NumCtx),
      .Archive(Archive)
  ) u_ring_room (
      .clk_i       (clk_i),
      .rst_ni      (unit_rst_n[RST_SCHED]),
      .ring_write_i(ring_write),
      .ring_read_i (ring_read),
      .ring_size_i (ring_size),
      .ring_free_o (ring_free)
  );

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ingest_seg_opened[c] = ingest_evt[c].segment;
    end
  end

  // an allocation held by sched or a packet held by pack
  assign ring_wait = sched_ring_wait | pack_ring_wait;

  logic          [NumErrSrc-1:0]                err_valid;
  logic          [NumErrSrc-1:0]                err_ready;
  err_evt_t      [NumErrSrc-1:0]                err;

  // ---------------------------------------------------------------------------
  // Archive job queues
  // ---------------------------------------------------------------------------

  queue_cfg_t    [   NumCtx-1:0]                queue_cfg;
  logic          [   NumCtx-1:0][QueueIdxW-1:0] queue_tail;
  logic          [   NumCtx-1:0][QueueIdxW-1:0] queue_entries;
  logic          [   NumCtx-1:0]                queue_abort;
  queue_status_t [   NumCtx-1:0]                queue_status;
  logic          [   NumCtx-1:0]                queue_done;
  logic job_start_valid, job_start_ready;
  job_start_t job_start;
  logic job_ack_valid, job_ack_ok;
  logic [  CtxW-1:0] job_ack_ctx;
  logic [NumCtx-1:0] ctx_job_start;

  // ingest input, from the sensor ports or from the job queues
  logic [NumCtx-1:0] in_tvalid, in_tready;
  logic [NumCtx-1:0][WordW-1:0] in_tdata;
  logic [NumCtx-1:0][1:0] in_tuser;
  logic [NumCtx-1:0] ingest_close;
  logic [NumCtx-1:0] ingest_open_room;

  // error entries as the log takes them, and those still waiting at a source
  logic log_taken;
  err_evt_t log_entry;
  logic [NumCtx-1:0] log_pending;

  always_comb begin
    log_taken = 1'b0;
    log_entry = '0;
    for (int unsigned i = 0; i < NumErrSrc; i++) begin
      if (err_valid[i] && err_ready[i]) begin
        log_taken = 1'b1;
        log_entry = err[i];
      end
    end
  end

  always_comb begin
    log_pending = '0;
    for (int unsigned i = 0; i < NumErrSrc; i++) begin
      if (err_valid[i] && 32'(err[i].ctx) < NumCtx) log_pending[err[i].ctx[CtxIdxW-1:0]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit-to-unit channels
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0]            slot_avail;
  logic [NumCtx-1:0][SlotW-1:0] slot_id;
  logic [NumCtx-1:0]            slot_pair;
  logic seg_open_valid, seg_open_ready;
  seg_open_t seg_open;
  logic seg_close_valid, seg_close_ready;
  seg_close_t seg_close;
  logic seg_flushed_valid, seg_flushed_ready;
  seg_flushed_t seg_flushed;

  logic smp_valid, smp_ready;
  smp_beat_t smp;
  logic coef_valid, coef_ready;
  coef_beat_t coef;

  logic vdwt_job_valid, vdwt_job_ready;
  vdwt_job_t vdwt_job;
  logic vdwt_done_valid, vdwt_done_ready;
  vdwt_done_t vdwt_done;
  logic [NumCtx-1:0] vdwt_read_done;

  logic prep_job_valid, prep_job_ready;
  lane_job_t             prep_job;

  logic      [      1:0] node_valid;
  node_t     [      1:0] node;
  logic      [LaneW-1:0] node_lane;
  logic bank_ready_valid, bank_ready_ready;
  bank_ready_t                bank_ready;
  logic        [NumLanes-1:0] bank_free;
  logic        [NumLanes-1:0] lane_open;
  logic        [NumLanes-1:0] lane_enable;

  logic [NumLanes-1:0] mq_op_valid, mq_op_ready;
  mq_op_t [NumLanes-1:0] mq_op;
  logic [NumLanes-1:0] mq_byte_valid, mq_byte_ready;
  mq_byte_t [NumLanes-1:0] mq_byte;
  logic [NumLanes-1:0] mq_len_valid, mq_len_ready;
  mq_len_t [NumLanes-1:0] mq_len;
  logic    [NumLanes-1:0] mq_flush_done;

  logic cut_valid, cut_ready;
  cutoff_t cut;
  logic lane_done_valid, lane_done_ready;
  lane_done_t lane_done;

  logic rda_job_valid, rda_job_ready;
  rda_job_t rda_job;
  logic rda_done_valid, rda_done_ready;
  seg_flushed_t rda_done;
  logic alloc_valid, alloc_ready;
  alloc_t alloc;

  logic pack_job_valid, pack_job_ready;
  pack_job_t pack_job;
  logic pack_done_valid, pack_done_ready;
  pack_done_t pack_done;

  // A payload packet reported unwritten was dropped by a drain, and no counter
  // or packet interrupt sees it.
  logic packet_counted;
  assign packet_counted = pack_done_valid && pack_done_ready && (pack_done.written || Archive);

  // memory clients
  logic [NumRdClients-1:0] rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t   [NumRdClients-1:0] rd_req;
  mem_rdata_t                    rd_data;
  logic [NumWrClients-1:0] wr_req_valid, wr_req_ready;
  mem_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_data_valid, wr_data_ready;
  mem_wdata_t [NumWrClients-1:0] wr_data;
  logic [NumWrClients-1:0] wr_done, wr_err;

  // A memory error halts its context through the same drain as a reset.
  always_comb begin
    ctx_halt_req = '0;
    if (err_valid[ErrMem] && err_ready[ErrMem] &&
        (err[ErrMem].code inside {ERR_FIREWALL, ERR_AXI_RESPONSE})) begin
      ctx_halt_req[err[ErrMem].ctx[CtxIdxW-1:0]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  ith_csr #(
      .NumCtx   (NumCtx),
      .NumErrSrc(NumErrSrc),
      .ReadyHold(0),
      .Archive  (Archive)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (unit_rst_n[RST_CSR]),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .ctx_enable_o     (ctx_enable),
      .ctx_cfg_ok_o     (ctx_cfg_ok),
      .geom_o           (geom),
      .weight_o         (weight),
      .region_o         (region),
      .layout_o         (layout),
      .segcfg_o         (segcfg),
      .layout_change_o  (layout_change),
      .share_lending_o  (share_lending),
      .lane_enable_o    (lane_enable),
      .line_timeout_o   (line_timeout),
      .ctx_reset_req_o  (ctx_reset_req),
      .ctx_resume_o     (ctx_resume),
      .ctx_state_i      (ctx_state),
      .ctx_epoch_i      (ctx_epoch),
      .ctx_drain_done_i (ctx_drain_done),
      .ring_write_i     (ring_write),
      .ring_wait_i      (ring_wait),
      .ring_read_o      (ring_read),
      .ingest_evt_i     (ingest_evt),
      .packet_valid_i   (packet_counted),
      .packet_i         (pack_done),
      .err_valid_i      (err_valid),
      .err_ready_o      (err_ready),
      .err_i            (err),
      .queue_cfg_o      (queue_cfg),
      .queue_tail_o     (queue_tail),
      .queue_entries_o  (queue_entries),
      .queue_abort_o    (queue_abort),
      .queue_status_i   (queue_status),
      .queue_done_i     (queue_done),
      .job_start_valid_i(job_start_valid),
      .job_start_ready_o(job_start_ready),
      .job_start_i      (job_start),
      .job_ack_valid_o  (job_ack_valid),
      .job_ack_ok_o     (job_ack_ok),
      .job_ack_ctx_o    (job_ack_ctx),
      .ctx_job_start_o  (ctx_job_start),
      .irq_o            (irq_o)
  );

  ith_sched #(
      .NumCtx(NumCtx)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n[RST_SCHED]),
      .ctx_enable_i       (ctx_enable),
      .ctx_cfg_ok_i       (ctx_cfg_ok),
      .geom_i             (geom),
      .weight_i           (weight),
      .share_lending_i    (share_lending),
      .lane_enable_i      (lane_enable),
      .ctx_reset_req_i    (ctx_reset_req),
      .ctx_resume_i       (ctx_resume),
      .ctx_halt_req_i     (ctx_halt_req),
      .ctx_mem_idle_i     (ctx_mem_idle),
      .ctx_job_start_i    (ctx_job_start),
      .ctx_state_o        (ctx_state),
      .ctx_epoch_o        (ctx_epoch),
      .ctx_drain_done_o   (ctx_drain_done),
      .ctx_draining_o     (ctx_draining),
      .last_seg_num_i     (last_seg_num),
      .slot_avail_o       (slot_avail),
      .slot_id_o          (slot_id),
      .slot_pair_o        (slot_pair),
      .seg_open_valid_i   (seg_open_valid),
      .seg_open_ready_o   (seg_open_ready),
      .seg_open_i         (seg_open),
      .seg_close_valid_i  (seg_close_valid),
      .seg_close_ready_o  (seg_close_ready),
      .seg_close_i        (seg_close),
      .seg_flushed_valid_i(seg_flushed_valid),
      .seg_flushed_ready_o(seg_flushed_ready),
      .seg_flushed_i      (seg_flushed),
      .vdwt_job_valid_o   (vdwt_job_valid),
      .vdwt_job_ready_i   (vdwt_job_ready),
      .vdwt_job_o         (vdwt_job),
      .vdwt_done_valid_i  (vdwt_done_valid),
      .vdwt_done_ready_o  (vdwt_done_ready),
      .vdwt_done_i        (vdwt_done),
      .vdwt_read_done_i   (vdwt_read_done),
      .prep_job_valid_o   (prep_job_valid),
      .prep_job_ready_i   (prep_job_ready),
      .prep_job_o         (prep_job),
      .bank_free_i        (lane_open),
      .lane_done_valid_i  (lane_done_valid),
      .lane_done_ready_o  (lane_done_ready),
      .lane_done_i        (lane_done),
      .rd_mark_i          (rd_mark),
      .wr_mark_i          (wr_mark),
      .rda_job_valid_o    (rda_job_valid),
      .rda_job_ready_i    (rda_job_ready),
      .rda_job_o          (rda_job),
      .rda_done_valid_i   (rda_done_valid),
      .rda_done_ready_o   (rda_done_ready),
      .rda_done_i         (rda_done),
      .ring_free_i        (ring_free),
      .ring_size_i        (ring_size),
      .pack_room_o        (pack_room),
      .ring_wait_o        (sched_ring_wait),
      .pack_job_valid_o   (pack_job_valid),
      .pack_job_ready_i   (pack_job_ready),
      .pack_job_o         (pack_job),
      .pack_done_valid_i  (pack_done_valid),
      .pack_done_ready_o  (pack_done_ready),
      .pack_done_i        (pack_done),
      .err_valid_o        (err_valid[ErrSched]),
      .err_ready_i        (err_ready[ErrSched]),
      .err_o              (err[ErrSched])
  );

  ith_ingest #(
      .NumCtx   (NumCtx),
      .ReadyHold(0),
      .Archive  (Archive)
  ) u_ingest (
      .clk_i                (clk_i),
      .rst_ni               (unit_rst_n[RST_INGEST]),
      .s_tvalid_i           (in_tvalid),
      .s_tready_o           (in_tready),
      .s_tdata_i            (in_tdata),
      .s_tuser_i            (in_tuser),
      .job_start_i          (ctx_job_start),
      .close_i              (ingest_close),
      .open_room_o          (ingest_open_room),
      .ctx_state_i          (ctx_state),
      .geom_i               (geom),
      .segcfg_i             (segcfg),
      .line_timeout_i       (line_timeout),
      .slot_avail_i         (slot_avail),
      .slot_id_i            (slot_id),
      .slot_pair_i          (slot_pair),
      .seg_open_valid_o     (seg_open_valid),
      .seg_open_ready_i     (seg_open_ready),
      .seg_open_o           (seg_open),
      .seg_close_valid_o    (seg_close_valid),
      .seg_close_ready_i    (seg_close_ready),
      .seg_close_o          (seg_close),
      .out_valid_o          (smp_valid),
      .out_ready_i          (smp_ready),
      .out_o                (smp),
      .evt_o                (ingest_evt),
      .last_seg_num_o       (last_seg_num),
      .err_valid_o          (err_valid[ErrIngest]),
      .err_ready_i          (err_ready[ErrIngest]),
      .err_o                (err[ErrIngest]),
      .stage_wr_req_valid_o (wr_req_valid[WC_STAGE]),
      .stage_wr_req_ready_i (wr_req_ready[WC_STAGE]),
      .stage_wr_req_o       (wr_req[WC_STAGE]),
      .stage_wr_data_valid_o(wr_data_valid[WC_STAGE]),
      .stage_wr_data_ready_i(wr_data_ready[WC_STAGE]),
      .stage_wr_data_o      (wr_data[WC_STAGE]),
      .stage_wr_done_i      (wr_done[WC_STAGE]),
      .stage_wr_err_i       (wr_err[WC_STAGE]),
      .stage_rd_req_valid_o (rd_req_valid[RC_STAGE]),
      .stage_rd_req_ready_i (rd_req_ready[RC_STAGE]),
      .stage_rd_req_o       (rd_req[RC_STAGE]),
      .stage_rd_data_valid_i(rd_data_valid[RC_STAGE]),
      .stage_rd_data_i      (rd_data)
  );

  ith_specdwt #(
      .NumCtx(NumCtx)
  ) u_specdwt (
      .clk_i      (clk_i),
      .rst_ni     (unit_rst_n[RST_SPECDWT]),
      .geom_i     (geom),
      .in_valid_i (smp_valid),
      .in_ready_o (smp_ready),
      .in_i       (smp),
      .out_valid_o(coef_valid),
      .out_ready_i(coef_ready),
      .out_o      (coef)
  );

  // strip engine channels between vdwt and the hdwt strip engine
  logic ll1_valid, ll1_ready, h2_valid, h2_ready, ll2_valid, ll2_ready, h3_valid, h3_ready;
  strip_beat_t ll1, h2, ll2, h3;


  ith_hdwt #(
      .NumCtx(NumCtx)
  ) u_hdwt (
      .clk_i              (clk_i),
      .rst_ni             (unit_rst_n[RST_HDWT]),
      .geom_i             (geom),
      .in_valid_i         (coef_valid),
      .in_ready_o         (coef_ready),
      .in_i               (coef),
      .seg_flushed_valid_o(seg_flushed_valid),
      .seg_flushed_ready_i(seg_flushed_ready),
      .seg_flushed_o      (seg_flushed),
      .wr_req_valid_o     (wr_req_valid[WC_HDWT]),
      .wr_req_ready_i     (wr_req_ready[WC_HDWT]),
      .wr_req_o           (wr_req[WC_HDWT]),
      .wr_data_valid_o    (wr_data_valid[WC_HDWT]),
      .wr_data_ready_i    (wr_data_ready[WC_HDWT]),
      .wr_data_o          (wr_data[WC_HDWT]),
      .wr_done_i          (wr_done[WC_HDWT]),
      .wr_err_i           (wr_err[WC_HDWT]),
      .ll1_valid_i        (ll1_valid),
      .ll1_ready_o        (ll1_ready),
      .ll1_i              (ll1),
      .h2_valid_o         (h2_valid),
      .h2_ready_i         (h2_ready),
      .h2_o               (h2),
      .ll2_valid_i        (ll2_valid),
      .ll2_ready_o        (ll2_ready),
      .ll2_i              (ll2),
      .h3_valid_o         (h3_valid),
      .h3_ready_i         (h3_ready),
      .h3_o               (h3)
  );

  ith_vdwt #(
      .NumCtx(NumCtx)
  ) u_vdwt (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n[RST_VDWT]),
      .ctx_enable_i   (ctx_enable),
      .weight_i       (weight),
      .share_lending_i(share_lending),
      .job_valid_i    (vdwt_job_valid),
      .job_ready_o    (vdwt_job_ready),
      .job_i          (vdwt_job),
      .done_valid_o   (vdwt_done_valid),
      .done_ready_i   (vdwt_done_ready),
      .done_o         (vdwt_done),
      .read_done_o    (vdwt_read_done),
      .rd_req_valid_o (rd_req_valid[RC_VDWT]),
      .rd_req_ready_i (rd_req_ready[RC_VDWT]),
      .rd_req_o       (rd_req[RC_VDWT]),
      .rd_data_valid_i(rd_data_valid[RC_VDWT]),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid[WC_VDWT]),
      .wr_req_ready_i (wr_req_ready[WC_VDWT]),
      .wr_req_o       (wr_req[WC_VDWT]),
      .wr_data_valid_o(wr_data_valid[WC_VDWT]),
      .wr_data_ready_i(wr_data_ready[WC_VDWT]),
      .wr_data_o      (wr_data[WC_VDWT]),
      .wr_done_i      (wr_done[WC_VDWT]),
      .wr_err_i       (wr_err[WC_VDWT]),
      .ll1_valid_o    (ll1_valid),
      .ll1_ready_i    (ll1_ready),
      .ll1_o          (ll1),
      .h2_valid_i     (h2_valid),
      .h2_ready_o     (h2_ready),
      .h2_i           (h2),
      .ll2_valid_o    (ll2_valid),
      .ll2_ready_i    (ll2_ready),
      .ll2_o          (ll2),
      .h3_valid_i     (h3_valid),
      .h3_ready_o     (h3_ready),
      .h3_i           (h3)
  );

  ith_treeprep #(
      .NumCtx(NumCtx)
  ) u_treeprep (
      .clk_i             (clk_i),
      .rst_ni            (unit_rst_n[RST_TREEPREP]),
      .job_valid_i       (prep_job_valid),
      .job_ready_o       (prep_job_ready),
      .job_i             (prep_job),
      .rd_req_valid_o    (rd_req_valid[RC_TREEPREP]),
      .rd_req_ready_i    (rd_req_ready[RC_TREEPREP]),
      .rd_req_o          (rd_req[RC_TREEPREP]),
      .rd_data_valid_i   (rd_data_valid[RC_TREEPREP]),
      .rd_data_i         (rd_data),
      .node_valid_o      (node_valid),
      .node_o            (node),
      .node_lane_o       (node_lane),
      .bank_ready_valid_o(bank_ready_valid),
      .bank_ready_ready_i(bank_ready_ready),
      .bank_ready_o      (bank_ready),
      .bank_free_i       (bank_free),
      .lane_open_o       (lane_open)
  );

  ith_bpc #(
      .NumCtx(NumCtx)
  ) u_bpc (
      .clk_i             (clk_i),
      .rst_ni            (unit_rst_n[RST_BPC]),
      .node_valid_i      (node_valid),
      .node_i            (node),
      .node_lane_i       (node_lane),
      .bank_ready_valid_i(bank_ready_valid),
      .bank_ready_ready_o(bank_ready_ready),
      .bank_ready_i      (bank_ready),
      .bank_free_o       (bank_free),
      .mq_op_valid_o     (mq_op_valid),
      .mq_op_ready_i     (mq_op_ready),
      .mq_op_o           (mq_op),
      .mq_byte_valid_i   (mq_byte_valid),
      .mq_byte_ready_o   (mq_byte_ready),
      .mq_byte_i         (mq_byte),
      .mq_len_valid_i    (mq_len_valid),
      .mq_len_ready_o    (mq_len_ready),
      .mq_len_i          (mq_len),
      .mq_flush_done_i   (mq_flush_done),
      .wr_req_valid_o    (wr_req_valid[WC_LANES]),
      .wr_req_ready_i    (wr_req_ready[WC_LANES]),
      .wr_req_o          (wr_req[WC_LANES]),
      .wr_data_valid_o   (wr_data_valid[WC_LANES]),
      .wr_data_ready_i   (wr_data_ready[WC_LANES]),
      .wr_data_o         (wr_data[WC_LANES]),
      .wr_done_i         (wr_done[WC_LANES]),
      .wr_err_i          (wr_err[WC_LANES]),
      .cut_valid_o       (cut_valid),
      .cut_ready_i       (cut_ready),
      .cut_o             (cut),
      .done_valid_o      (lane_done_valid),
      .done_ready_i      (lane_done_ready),
      .done_o            (lane_done)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_mqc
    ith_mqc #(
        .NumCw(MaxClasses)
    ) u_mqc (
        .clk_i       (clk_i),
        .rst_ni      (unit_rst_n[RST_MQC+lane]),
        .op_valid_i  (mq_op_valid[lane]),
        .op_ready_o  (mq_op_ready[lane]),
        .op_i        (mq_op[lane]),
        .byte_valid_o(mq_byte_valid[lane]),
        .byte_ready_i(mq_byte_ready[lane]),
        .byte_o      (mq_byte[lane]),
        .len_valid_o (mq_len_valid[lane]),
        .len_ready_i (mq_len_ready[lane]),
        .len_o       (mq_len[lane]),
        .flush_done_o(mq_flush_done[lane])
    );
  end

  ith_rda #(
      .NumCtx(NumCtx)
  ) u_rda (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n[RST_RDA]),
      .pack_room_i    (pack_room),
      .cut_valid_i    (cut_valid),
      .cut_ready_o    (cut_ready),
      .cut_i          (cut),
      .job_valid_i    (rda_job_valid),
      .job_ready_o    (rda_job_ready),
      .job_i          (rda_job),
      .done_valid_o   (rda_done_valid),
      .done_ready_i   (rda_done_ready),
      .done_o         (rda_done),
      .alloc_valid_o  (alloc_valid),
      .alloc_ready_i  (alloc_ready),
      .alloc_o        (alloc),
      .rd_req_valid_o (rd_req_valid[RC_RDA]),
      .rd_req_ready_i (rd_req_ready[RC_RDA]),
      .rd_req_o       (rd_req[RC_RDA]),
      .rd_data_valid_i(rd_data_valid[RC_RDA]),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid[WC_RDA]),
      .wr_req_ready_i (wr_req_ready[WC_RDA]),
      .wr_req_o       (wr_req[WC_RDA]),
      .wr_data_valid_o(wr_data_valid[WC_RDA]),
      .wr_data_ready_i(wr_data_ready[WC_RDA]),
      .wr_data_o      (wr_data[WC_RDA]),
      .wr_done_i      (wr_done[WC_RDA]),
      .wr_err_i       (wr_err[WC_RDA]),
      .err_valid_o    (err_valid[ErrRda]),
      .err_ready_i    (err_ready[ErrRda]),
      .err_o          (err[ErrRda])
  );

  ith_pack #(
      .NumCtx (NumCtx),
      .Archive(Archive)
  ) u_pack (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n[RST_PACK]),
      .region_i       (region),
      .ctx_job_start_i(ctx_job_start),
      .ctx_draining_i (ctx_draining),
      .job_valid_i    (pack_job_valid),
      .job_ready_o    (pack_job_ready),
      .job_i          (pack_job),
      .alloc_valid_i  (alloc_valid),
      .alloc_ready_o  (alloc_ready),
      .alloc_i        (alloc),
      .ring_read_i    (ring_read),
      .ring_write_o   (ring_write),
      .ring_wait_o    (pack_ring_wait),
      .done_valid_o   (pack_done_valid),
      .done_ready_i   (pack_done_ready),
      .done_o         (pack_done),
      .rd_req_valid_o (rd_req_valid[RC_PACK]),
      .rd_req_ready_i (rd_req_ready[RC_PACK]),
      .rd_req_o       (rd_req[RC_PACK]),
      .rd_data_valid_i(rd_data_valid[RC_PACK]),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid[WC_PACK]),
      .wr_req_ready_i (wr_req_ready[WC_PACK]),
      .wr_req_o       (wr_req[WC_PACK]),
      .wr_data_valid_o(wr_data_valid[WC_PACK]),
      .wr_data_ready_i(wr_data_ready[WC_PACK]),
      .wr_data_o      (wr_data[WC_PACK]),
      .wr_done_i      (wr_done[WC_PACK]),
      .wr_err_i       (wr_err[WC_PACK]),
      .err_valid_o    (err_valid[ErrPack]),
      .err_ready_i    (err_ready[ErrPack]),
      .err_o          (err[ErrPack])
  );

  if (Archive) begin : g_jobq
    logic unused_sensor;
    assign unused_sensor = ^{s_sensor_tvalid_i, s_sensor_tdata_i, s_sensor_tuser_i};
    assign s_sensor_tready_o = '0;

    ith_jobq #(
        .NumCtx(NumCtx)
    ) u_jobq (
        .clk_i            (clk_i),
        .rst_ni           (unit_rst_n[RST_JOBQ]),
        .ctx_enable_i     (ctx_enable),
        .ctx_state_i      (ctx_state),
        .ctx_mem_idle_i   (ctx_mem_idle),
        .region_i         (region),
        .queue_cfg_i      (queue_cfg),
        .queue_tail_i     (queue_tail),
        .queue_entries_i  (queue_entries),
        .queue_abort_i    (queue_abort),
        .queue_status_o   (queue_status),
        .queue_done_o     (queue_done),
        .job_start_valid_o(job_start_valid),
        .job_start_ready_i(job_start_ready),
        .job_start_o      (job_start),
        .job_ack_valid_i  (job_ack_valid),
        .job_ack_ok_i     (job_ack_ok),
        .job_ack_ctx_i    (job_ack_ctx),
        .slot_avail_i     (slot_avail),
        .open_room_i      (ingest_open_room),
        .seg_opened_i     (ingest_seg_opened),
        .src_tvalid_o     (in_tvalid),
        .src_tready_i     (in_tready),
        .src_tdata_o      (in_tdata),
        .src_tuser_o      (in_tuser),
        .close_o          (ingest_close),
        .packet_valid_i   (pack_done_valid && pack_done_ready),
        .packet_i         (pack_done),
        .log_valid_i      (log_taken),
        .log_i            (log_entry),
        .log_pending_i    (log_pending),
        .err_valid_o      (err_valid[ErrJobq]),
        .err_ready_i      (err_ready[ErrJobq]),
        .err_o            (err[ErrJobq]),
        .rd_req_valid_o   (rd_req_valid[RC_JOBQ]),
        .rd_req_ready_i   (rd_req_ready[RC_JOBQ]),
        .rd_req_o         (rd_req[RC_JOBQ]),
        .rd_data_valid_i  (rd_data_valid[RC_JOBQ]),
        .rd_data_i        (rd_data),
        .wr_req_valid_o   (wr_req_valid[WC_JOBQ]),
        .wr_req_ready_i   (wr_req_ready[WC_JOBQ]),
        .wr_req_o         (wr_req[WC_JOBQ]),
        .wr_data_valid_o  (wr_data_valid[WC_JOBQ]),
        .wr_data_ready_i  (wr_data_ready[WC_JOBQ]),
        .wr_data_o        (wr_data[WC_JOBQ]),
        .wr_done_i        (wr_done[WC_JOBQ]),
        .wr_err_i         (wr_err[WC_JOBQ])
    );
  end else begin : g_sensors
    logic unused_jobs;
    assign unused_jobs = ^{
      queue_tail,
      queue_entries,
      queue_abort,
      job_start_ready,
      job_ack_valid,
      job_ack_ok,
      job_ack_ctx,
      ingest_open_room,
      ingest_seg_opened,
      log_taken,
      log_entry,
      log_pending,
      rd_req_ready[RC_JOBQ],
      rd_data_valid[RC_JOBQ],
      wr_req_ready[WC_JOBQ],
      wr_data_ready[WC_JOBQ],
      wr_done[WC_JOBQ],
      wr_err[WC_JOBQ],
      unit_rst_n[RST_JOBQ]
    };
    assign in_tvalid = s_sensor_tvalid_i;
    assign in_tdata = s_sensor_tdata_i;
    assign in_tuser = s_sensor_tuser_i;
    assign s_sensor_tready_o = in_tready;
    assign ingest_close = '0;
    assign queue_status = '0;
    assign queue_done = '0;
    assign job_start_valid = 1'b0;
    assign job_start = '0;
    assign err_valid[ErrJobq] = 1'b0;
    assign err[ErrJobq] = '0;
    assign rd_req_valid[RC_JOBQ] = 1'b0;
    assign rd_req[RC_JOBQ] = '0;
    assign wr_req_valid[WC_JOBQ] = 1'b0;
    assign wr_req[WC_JOBQ] = '0;
    assign wr_data_valid[WC_JOBQ] = 1'b0;
    assign wr_data[WC_JOBQ] = '0;
  end

  ith_mem #(
      .NumCtx(NumCtx)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (unit_rst_n[RST_MEM]),
      .region_i       (region),
      .layout_i       (layout),
      .queue_cfg_i    (queue_cfg),
      .layout_change_i(layout_change),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_done_o      (wr_done),
      .wr_err_o       (wr_err),
      .ctx_idle_o     (ctx_mem_idle),
      .rd_mark_o      (rd_mark),
      .wr_mark_o      (wr_mark),
      .err_valid_o    (err_valid[ErrMem]),
      .err_ready_i    (err_ready[ErrMem]),
      .err_o          (err[ErrMem]),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  `ITH_ASSERT(one_halt_source, $onehot0(ctx_halt_req))

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Cross-unit checks
  // ---------------------------------------------------------------------------

  // Ring room. sched keeps a packet's budget in its sums for five clocks
  // after the report and compares RING_WRITE four clocks late, so pack must
  // move RING_WRITE once per packet, a clock or more before the report, and
  // by no more than the room sched counted for the packet.
  logic [NumCtx-1:0][31:0] ring_write_prev_q;
  logic [NumCtx-1:0][31:0] packet_budget_q;
  logic [NumCtx-1:0] ring_moved_q;
  logic [NumCtx-1:0] job_start_prev_q;
  logic [NumCtx-1:0] ring_move;
  logic [NumCtx-1:0] packet_report;
  logic [NumCtx-1:0][32:0] ring_step;
  logic [NumCtx-1:0][32:0] counted_room;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ring_move[c] = (ring_write[c] != ring_write_prev_q[c]) && !job_start_prev_q[c];
      packet_report[c] = pack_done_valid && pack_done_ready &&
          (32'(pack_done.ctx) == c);
      ring_step[c] = (ring_write[c] >= ring_write_prev_q[c]) ?
          {1'b0, ring_write[c] - ring_write_prev_q[c]} :
          {1'b0, ring_write[c]} + {1'b0, ring_size[c]} - {1'b0, ring_write_prev_q[c]};
      // the budget plus 32 bytes, rounded up to 32 bytes
      counted_room[c] = ({1'b0, packet_budget_q[c]} + 33'd63) & ~33'd31;
    end
  end

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_PACK]) begin
    if (!unit_rst_n[RST_PACK]) begin
      ring_write_prev_q <= '0;
      packet_budget_q <= '0;
      ring_moved_q <= '0;
      job_start_prev_q <= '0;
    end else begin
      ring_write_prev_q <= ring_write;
      job_start_prev_q <= Archive ? ctx_job_start : '0;
      if (pack_job_valid && pack_job_ready) begin
        packet_budget_q[pack_job.ctx[CtxIdxW-1:0]] <= pack_job.cfg.budget;
      end
      for (int c = 0; c < NumCtx; c++) begin
        if (ring_move[c]) ring_moved_q[c] <= 1'b1;
        else if (packet_report[c]) ring_moved_q[c] <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ring_check
    `ITH_ASSERT(ring_write_before_report, packet_report[c] |-> !ring_move[c],
                clk_i, unit_rst_n[RST_PACK])
    `ITH_ASSERT(report_of_moved_packet, packet_report[c] |-> ring_moved_q[c] == pack_done.written,
                clk_i, unit_rst_n[RST_PACK])
    `ITH_ASSERT(one_move_per_report, ring_move[c] |-> !ring_moved_q[c], clk_i,
                unit_rst_n[RST_PACK])
    `ITH_ASSERT(move_within_counted_room,
                ring_move[c] && !Archive |-> ring_step[c] <= counted_room[c],
                clk_i, unit_rst_n[RST_PACK])
  end

  // With the room rules above, sched issues a pack job only when its packet
  // fits, so pack itself never waits for a ring.
  `ITH_ASSERT(pack_never_waits_for_ring, pack_ring_wait == '0, clk_i, unit_rst_n[RST_PACK])

  // Drain. sched keeps a context out of the disabled and running states for
  // 2 K_max + 4 clocks after it left the running state, so every open that
  // ingest decided before it saw the change must reach sched within them.
  localparam int unsigned OpenLag = 2 * NumCtx + 4;
  logic [NumCtx-1:0][7:0] since_running_q;

  always_ff @(posedge clk_i or negedge unit_rst_n[RST_SCHED]) begin
    if (!unit_rst_n[RST_SCHED]) begin
      since_running_q <= '1;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (ctx_state[c] == CTX_RUNNING) since_running_q[c] <= '0;
        else if (since_running_q[c] != '1) since_running_q[c] <= since_running_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_open_check
    `ITH_ASSERT(open_within_drain_lag,
                seg_open_valid && seg_open_ready && 32'(seg_open.ctx) == c &&
                    ctx_state[c] != CTX_RUNNING |-> 32'(since_running_q[c]) < OpenLag,
                clk_i, unit_rst_n[RST_SCHED])
    `ITH_COVER(open_after_running,
               seg_open_valid && 32'(seg_open.ctx) == c && ctx_state[c] != CTX_RUNNING, clk_i,
               unit_rst_n[RST_SCHED])
  end
`endif

  // no port takes a transfer while the unit behind it is in reset
  `ITH_ASSERT(no_sensor_ready_in_reset, !unit_rst_n[RST_INGEST] |-> (s_sensor_tready_o == '0))
  `ITH_ASSERT(no_lite_ready_in_reset,
              !unit_rst_n[RST_CSR] |-> !s_axil_awready_o && !s_axil_arready_o && !s_axil_wready_o)

endmodule
