// Ports and instance of ith_csr, shared by the csr benches; the including
// module sets NumCtx, NumErrSrc and Archive

  logic [LiteAddrW-1:0] awaddr, araddr;
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [LiteDataW-1:0] wdata, rdata;
  logic [LiteDataW/8-1:0] wstrb;
  logic [1:0] bresp, rresp;
  logic [NumCtx-1:0] ctx_enable, ctx_cfg_ok, ctx_reset_req, ctx_resume;
  geom_t [NumCtx-1:0] geom;
  logic [NumCtx-1:0][7:0] weight;
  region_t [NumCtx-1:0] region;
  layout_t [NumCtx-1:0] layout;
  segcfg_t [NumCtx-1:0] segcfg;
  logic [NumCtx-1:0] layout_change;
  logic share_lending;
  logic [NumLanes-1:0] lane_enable;
  logic [31:0] line_timeout;
  ctx_state_e [NumCtx-1:0] ctx_state;
  logic [NumCtx-1:0][EpochW-1:0] ctx_epoch;
  logic [NumCtx-1:0] ctx_drain_done;
  logic [NumCtx-1:0][31:0] ring_write, ring_read;
  logic [NumCtx-1:0] ring_wait;
  ingest_evt_t [NumCtx-1:0] ingest_evt;
  logic packet_valid;
  pack_done_t packet;
  logic [NumErrSrc-1:0] err_valid, err_ready;
  err_evt_t [NumErrSrc-1:0] err;
  queue_cfg_t [NumCtx-1:0] queue_cfg;
  logic [NumCtx-1:0][QueueIdxW-1:0] queue_tail, queue_entries;
  logic [NumCtx-1:0] queue_abort, queue_done;
  queue_status_t [NumCtx-1:0] queue_status;
  logic job_start_valid, job_start_ready, job_ack_valid, job_ack_ok;
  job_start_t job_start;
  logic [CtxW-1:0] job_ack_ctx;
  logic [NumCtx-1:0] ctx_job_start;
  logic irq;

  ith_csr #(
      .NumCtx   (NumCtx),
      .NumErrSrc(NumErrSrc),
      .Archive  (Archive)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awprot_i  (3'b000),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (wstrb),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (bready),
      .s_axil_araddr_i  (araddr),
      .s_axil_arprot_i  (3'b000),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (rready),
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
      .packet_valid_i   (packet_valid),
      .packet_i         (packet),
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
      .irq_o            (irq)
  );

  // idle inputs of the payload ports
  function automatic void idle_inputs();
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    ctx_state = '0;
    ctx_epoch = '0;
    ctx_drain_done = '0;
    ring_write = '0;
    ring_wait = '0;
    ingest_evt = '0;
    packet_valid = 1'b0;
    packet = '0;
    err_valid = '0;
    err = '0;
  endfunction
