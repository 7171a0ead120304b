// Job fields, ports and instance of ith_pack, shared by the pack benches;
// the including module sets NumCtx and Archive

  // job fields as written by gen.py and gen_archive.py
  localparam int unsigned FCtx = 0, FSlot = 1, FSeg = 2, FLines = 3, FFlags = 4, FSat = 5;
  localparam int unsigned FStuck = 6, FW8 = 7, FNb = 8, FLs = 9, FLxy = 10, FProg = 11;
  localparam int unsigned FFilter = 12, FLossless = 13, FLayers = 14, FRoi = 15, FBudget = 16;
  localparam int unsigned FBinCap = 17, FGc0 = 18, FGc1 = 19, FGr0 = 20, FGr1 = 21;
  localparam int unsigned FGroups = 22, FAlloc = 23, FImage = 24, FImageBeats = 25;
  localparam int unsigned FExpect = 26, FExpectBeats = 27, FBytes = 28, FKind = 29;
  localparam int unsigned KindFull = 0, KindHead = 1, KindStub = 2, KindLarge = 3;

  // DUT ports
  region_t [NumCtx-1:0] region;
  logic [NumCtx-1:0] ctx_job_start;
  logic [NumCtx-1:0] ctx_draining;
  logic job_valid, job_ready;
  pack_job_t job;
  logic alloc_valid, alloc_ready;
  alloc_t alloc;
  logic [NumCtx-1:0][31:0] ring_read, ring_write;
  logic [NumCtx-1:0] ring_wait;
  logic done_valid, done_ready;
  pack_done_t done;
  logic rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t   rd_req;
  mem_rdata_t rd_data;
  logic wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready, wr_done;
  mem_req_t   wr_req;
  mem_wdata_t wr_data;
  logic err_valid, err_ready;
  err_evt_t err;

  ith_pack #(
      .NumCtx (NumCtx),
      .Archive(Archive)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .region_i       (region),
      .ctx_job_start_i(ctx_job_start),
      .ctx_draining_i (ctx_draining),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .alloc_valid_i  (alloc_valid),
      .alloc_ready_o  (alloc_ready),
      .alloc_i        (alloc),
      .ring_read_i    (ring_read),
      .ring_write_o   (ring_write),
      .ring_wait_o    (ring_wait),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_o         (done),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_o       (wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_done_i      (wr_done),
      .wr_err_i       (1'b0),
      .err_valid_o    (err_valid),
      .err_ready_i    (err_ready),
      .err_o          (err)
  );
