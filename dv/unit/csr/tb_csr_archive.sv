// Archive instance of ith_csr (eight contexts, job queues), run by tb_csr
// with +test=archive

`timescale 1ns / 1ps

module tb_csr_archive;

  import ith_pkg::*;

  localparam int unsigned NumCtx = 8;
  localparam int unsigned NumErrSrc = 2;
  localparam longint unsigned WatchdogCycles = 200_000;
  localparam int unsigned DrainCycles = 12;
  localparam bit Archive = 1'b1;

  `include "tb_csr_regs.svh"

  // stored bits of the twelve queue words, from the specification's table
  localparam logic [31:0] QueueMask[12] = '{
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'hFFFF_F000,
      32'h0000_00FF,
      32'hFFFF_F000
  };

  logic run;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  string test_name = "setup";

  initial begin
    run = $test$plusargs("test=archive");
    if (run) forever #5 clk = ~clk;
  end

  `include "tb_csr_bench.svh"

  // DUT
  `include "tb_csr_dut.svh"

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver, one access at a time, inputs at the falling edge
  // ---------------------------------------------------------------------------

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    bit aw_done = 0, w_done = 0;
    awaddr  = addr;
    awvalid = 1'b1;
    wdata   = data;
    wstrb   = strb;
    wvalid  = 1'b1;
    bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (aw_done) awvalid = 1'b0;
      if (w_done) wvalid = 1'b0;
    end
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    araddr  = addr;
    arvalid = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    if (rresp !== AxiRespOkay) fail($sformatf("read %h answered %0d", addr, rresp));
    @(negedge clk);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [1:0] expected = AxiRespOkay, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    if (resp !== expected) begin
      fail($sformatf(
           "write %h <= %h strb %b: resp %0d, expected %0d", addr, data, strb, resp, expected));
    end
  endtask

  task automatic expect_rd(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s (%h): read %h, expected %h", what, addr, data, expected));
  endtask

  function automatic logic [15:0] qaddr(input int queue, input logic [15:0] offset);
    return 16'h1000 + 16'(32'h40 * queue) + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler stand-in and pulse counters
  // ---------------------------------------------------------------------------

  int drain_left[NumCtx];
  bit drain_by_reset[NumCtx];
  int reset_pulses[NumCtx], abort_pulses[NumCtx], start_pulses[NumCtx];
  int abort_with_reset;
  // what the queue sees in the cycle of its abort pulse
  logic [QueueIdxW-1:0] tail_at_abort[NumCtx];
  logic [QueueIdxW-1:0] entries_at_abort[NumCtx];

  `include "tb_csr_sched.svh"

  always @(negedge clk) begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_drain_done[i] = 1'b0;
      if (ctx_reset_req[i]) reset_pulses[i]++;
      // the job queue raises its flag in the cycle after the pulse
      if (queue_abort[i]) begin
        abort_pulses[i]++;
        queue_status[i].aborting = 1'b1;
        tail_at_abort[i] = queue_tail[i];
        entries_at_abort[i] = queue_entries[i];
      end
      if (queue_abort[i] && ctx_reset_req[i]) abort_with_reset++;
      if (ctx_job_start[i]) start_pulses[i]++;
      if (!rst_n) begin
        ctx_state[i] = CTX_DISABLED;
      end else begin
        if (ctx_state[i] != CTX_HALTED) begin
          ctx_state[i] = sched_next(i, ctx_state[i]);
        end else if (!ctx_enable[i]) begin
          ctx_state[i] = CTX_DISABLED;
        end
      end
    end
  end

  // queue settings software wrote, as the job queue must see them
  function automatic queue_cfg_t cfg_written(input logic [31:0] base_lo, input logic [31:0] base_hi,
                                             input logic [31:0] entries, input logic [31:0] in_lo,
                                             input logic [31:0] in_hi, input logic [31:0] in_size);
    queue_cfg_t c;
    c.queue_base = {base_hi[7:0], base_lo[31:6], 6'h00};
    c.entries = entries[15:0];
    c.in_base = {in_hi[7:0], in_lo[31:12], 12'h000};
    c.in_size = in_size & 32'hFFFF_F000;
    return c;
  endfunction

  task automatic setup_queue(input int q, input logic [31:0] entries, input logic [7:0] wt,
                             input logic [31:0] ring_size, input logic [31:0] work_size,
                             output queue_cfg_t expected);
    logic [31:0] base_lo, base_hi, in_lo, in_hi, in_size;
    base_lo = $urandom;
    base_hi = $urandom;
    in_lo   = $urandom;
    in_hi   = $urandom;
    in_size = $urandom;
    wr(qaddr(q, QBaseLo), base_lo);
    wr(qaddr(q, QBaseHi), base_hi);
    wr(qaddr(q, QEntries), entries);
    wr(qaddr(q, QInBaseLo), in_lo);
    wr(qaddr(q, QInBaseHi), in_hi);
    wr(qaddr(q, QInSize), in_size);
    wr(caddr(q, CtxWeight), 32'(wt));
    wr(caddr(q, CtxRingSize), ring_size);
    wr(caddr(q, CtxWorkSize), work_size);
    expected = cfg_written(base_lo, base_hi, entries, in_lo, in_hi, in_size);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // every queue word: reset value, stored bits, read-only words, unmapped words
  task automatic test_queue_words();
    logic [31:0] model[8][12];
    test_name = "queue_words";
    expect_rd(RegConfig, 32'h0000_0188, "CONFIG");
    for (int q = 0; q < 8; q++) begin
      for (int w = 0; w < 16; w++) expect_rd(qaddr(q, 16'(4 * w)), 32'h0, "queue word at reset");
      for (int w = 0; w < 12; w++) model[q][w] = '0;
    end
    for (int q = 0; q < 8; q++) begin
      for (int w = 0; w < 12; w++) begin
        logic [31:0] value;
        logic [ 3:0] strb;
        // Q_CTRL starts an abort even on a disabled queue, so the abort test writes it
        if (w == 3 || w == 5) continue;
        for (int k = 0; k < 3; k++) begin
          logic [31:0] bits;
          value = (k == 0) ? '1 : $urandom;
          strb  = (k == 2) ? 4'($urandom) : 4'hF;
          for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{strb[b]}};
          wr(qaddr(q, 16'(4 * w)), value, AxiRespOkay, strb);
          model[q][w] = (model[q][w] & ~(bits & QueueMask[w])) | (value & bits & QueueMask[w]);
          expect_rd(qaddr(q, 16'(4 * w)), model[q][w], $sformatf("queue %0d word %0d", q, w));
        end
      end
      for (int w = 12; w < 16; w++) begin
        wr(qaddr(q, 16'(4 * w)), '1);
        expect_rd(qaddr(q, 16'(4 * w)), 32'h0, "unmapped queue word");
      end
    end
    expect_rd(16'h1200, 32'h0, "past the last queue");
    expect_rd(16'h2000, 32'h0, "past the queue block");
    wr(caddr(7, CtxWeight), 32'hA5);
    expect_rd(caddr(7, CtxWeight), 32'hA5, "context 7 WEIGHT");
    wr(caddr(7, CtxWeight), 32'h0);
  endtask

  // Q_TAIL accepted only below Q_ENTRIES, and below the latched count while enabled
  task automatic test_tail();
    queue_cfg_t expected;
    test_name = "tail";
    for (int q = 0; q < 8; q++) begin
      wr(qaddr(q, QEntries), 32'h0);
      wr(qaddr(q, QTail), 32'h0, AxiRespSlvErr);
      expect_rd(qaddr(q, QTail), 32'h0, "Q_TAIL after a refused write");
    end
    wr(qaddr(2, QEntries), 32'hFFFF);
    wr(qaddr(2, QTail), 32'hFFFF, AxiRespSlvErr);
    wr(qaddr(2, QTail), 32'hFFFE);
    expect_rd(qaddr(2, QTail), 32'hFFFE, "Q_TAIL at Q_ENTRIES - 1");
    if (queue_tail[2] !== 16'hFFFE) fail("queue_tail_o does not follow Q_TAIL");
    wr(qaddr(2, QEntries), 32'h5);
    wr(qaddr(2, QTail), 32'h5, AxiRespSlvErr);
    expect_rd(qaddr(2, QTail), 32'hFFFE, "Q_TAIL after a refused write");
    wr(qaddr(2, QTail), 32'h1234_0003);
    expect_rd(qaddr(2, QTail), 32'h3, "Q_TAIL keeps 16 bits");
    wr(qaddr(2, QTail), 32'h0000_0100, AxiRespSlvErr, 4'b0010);
    wr(qaddr(2, QTail), 32'h0000_0004, AxiRespOkay, 4'b0001);
    expect_rd(qaddr(2, QTail), 32'h4, "Q_TAIL byte write");
    if (queue_tail[2] !== 16'h4) fail("queue_tail_o does not follow Q_TAIL");

    // enabled with 5 entries, then Q_ENTRIES raised: the ring still has 5
    setup_queue(2, 32'd5, 8'd1, 32'h1000, 32'hFFFF_F000, expected);
    wr(caddr(2, CtxCtrl), 32'h1);
    wait_state(2, CTX_RUNNING);
    wr(qaddr(2, QEntries), 32'h10);
    wr(qaddr(2, QTail), 32'h7, AxiRespSlvErr);
    wr(qaddr(2, QTail), 32'h2);
    expect_rd(qaddr(2, QTail), 32'h2, "Q_TAIL while enabled");
    wr(caddr(2, CtxCtrl), 32'h0);
    wait_state(2, CTX_DISABLED);
    wr(qaddr(2, QTail), 32'h7);
    expect_rd(qaddr(2, QTail), 32'h7, "Q_TAIL after disable");
  endtask

  // queue state from the job queue
  task automatic test_status();
    test_name = "status";
    for (int k = 0; k < 16; k++) begin
      int q = $urandom_range(NumCtx - 1);
      queue_status_t s;
      s = queue_status_t'({$urandom, $urandom, $urandom, $urandom});
      s.aborting = 1'b0;
      queue_status[q] = s;
      expect_rd(qaddr(q, QHead), 32'(s.head), "Q_HEAD");
      expect_rd(qaddr(q, QStatus), {16'b0, s.last_status, 6'b0, s.waiting, s.busy}, "Q_STATUS");
      expect_rd(qaddr(q, QJobs), s.jobs, "Q_JOBS");
      expect_rd(qaddr(q, QSkipped), s.skipped, "Q_SKIPPED");
      expect_rd(qaddr(q, QCtrl), 32'h0, "Q_CTRL");
      queue_status[q].aborting = 1'b1;
      expect_rd(qaddr(q, QCtrl), 32'h1, "Q_CTRL while aborting");
      queue_status[q] = '0;
    end
  endtask

  // contexts halted by test_enable and their failed checks
  int expected_cfg_err[3][2] = '{'{1, 32'h20}, '{3, 32'h100}, '{4, 32'h80}};

  // the enable check leaves out the geometry and needs two entries or more
  task automatic test_enable();
    queue_cfg_t expected;
    logic [31:0] data;
    test_name = "enable";
    // Ls 7 and a work region of 4 KiB: both left out
    wr(caddr(0, CtxGeometry), 32'h0077_FFFF);
    wr(caddr(0, CtxRingBaseLo), 32'h1234_5600);
    wr(caddr(0, CtxRingBaseHi), 32'h0000_0012);
    setup_queue(0, 32'd8, 8'd3, 32'h0001_0000, 32'h0000_1000, expected);
    wr(caddr(0, CtxCtrl), 32'h1);
    wait_state(0, CTX_RUNNING);
    if (queue_cfg[0] !== expected)
      fail($sformatf("queue_cfg_o %h, expected %h", queue_cfg[0], expected));
    if (region[0].ring_base !== 40'h12_1234_5600 || region[0].ring_size !== 32'h0001_0000)
      fail("the ring is not the output window before the first job");
    if (geom[0] !== '0 || layout[0] !== '0 || segcfg[0] !== '0)
      fail("geometry, layout or settings latched from the registers at enable");
    expect_rd(caddr(0, CtxWorkNeeded), 32'h0, "WORK_NEEDED before the first job");
    wr(qaddr(0, QBaseLo), 32'hFFFF_FFFF);
    wr(qaddr(0, QInSize), 32'h0);
    cycles(3);
    if (queue_cfg[0] !== expected) fail("queue_cfg_o changed while enabled");

    // one failed check each: weight, entries, ring size; two entries pass
    setup_queue(1, 32'd8, 8'd0, 32'h0001_0000, 32'hFFFF_F000, expected);
    setup_queue(3, 32'd1, 8'd1, 32'h0001_0000, 32'hFFFF_F000, expected);
    setup_queue(4, 32'd8, 8'd1, 32'h0000_0100, 32'hFFFF_F000, expected);
    setup_queue(5, 32'd2, 8'd1, 32'h0000_0200, 32'h0000_1000, expected);
    for (int q = 1; q < 6; q++) if (q != 2) wr(caddr(q, CtxCtrl), 32'h1);
    wait_state(5, CTX_RUNNING);
    foreach (expected_cfg_err[k]) begin
      int q = expected_cfg_err[k][0];
      wait_state(q, CTX_HALTED);
      axil_read(RegErrlogData0, data);
      if (data !== {4'(ERR_CONFIG_INVALID), 1'b0, 3'(q), 24'h0}) begin
        fail($sformatf("CONFIG_INVALID entry %h for context %0d", data, q));
      end
      expect_rd(RegErrlogData1, expected_cfg_err[k][1], $sformatf("failed checks of context %0d", q
                ));
    end
    expect_rd(RegErrlogStatus, 32'h0, "error log after the pops");
  endtask

  // job starts: layout of the job's geometry against the latched work region
  task automatic test_jobs();
    int fd, n_cases;
    logic [31:0] v[12];
    queue_cfg_t expected;
    test_name = "jobs";
    fd = $fopen({dir, "/archive_jobs.txt"}, "r");
    if (fd == 0) fail("cannot open archive_jobs.txt");
    void'($fscanf(fd, "%d", n_cases));
    for (int c = 0; c < n_cases; c++) begin
      int q = 6 + c % 2;
      logic [31:0] geometry, work;
      layout_t want;
      bit ok;
      job_start_t job;
      geom_t geom_before;
      segcfg_t segcfg_before;
      region_t region_before;
      layout_t layout_before;
      int starts;
      for (int k = 0; k < 12; k++) void'($fscanf(fd, "%h", v[k]));
      {geometry, work} = {v[0], v[1]};
      want.segbuf_slot = v[2];
      want.coef_slot = v[3];
      want.coded_slot = v[4];
      want.rdtab_slot = v[5];
      want.segbuf_base = v[6];
      want.coef_base = v[7];
      want.coded_base = v[8];
      want.rdtab_base = v[9];
      want.needed = v[10];
      ok = v[11][0];

      setup_queue(q, 32'd4, 8'(1 + c), 32'h0010_0000, work, expected);
      wr(caddr(q, CtxCtrl), 32'h1);
      wait_state(q, CTX_RUNNING);
      geom_before = geom[q];
      segcfg_before = segcfg[q];
      region_before = region[q];
      layout_before = layout[q];
      starts = start_pulses[q];

      job = job_start_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      job.ctx = CtxW'(q);
      job.geom.w8_m1 = geometry[7:0];
      job.geom.nb_m1 = geometry[15:8];
      job.geom.ls = geometry[18:16];
      job.geom.lxy = geometry[21:20];
      job.geom.order = order_e'(geometry[24]);
      job.geom.prog = prog_e'(geometry[25]);
      job.out_base[7:0] = '0;
      job.out_size[4:0] = '0;
      job_start = job;
      job_start_valid = 1'b1;
      do @(posedge clk); while (!job_start_ready);
      @(negedge clk);
      job_start_valid = 1'b0;
      job_start = job_start_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      while (!job_ack_valid) begin
        if (ctx_job_start != '0) fail("context job start before the answer");
        @(negedge clk);
      end
      if (job_ack_ok !== ok || job_ack_ctx !== CtxW'(q)) begin
        fail($sformatf(
             "case %0d geometry %h work %h: answer ok %0b ctx %0d, expected %0b %0d",
             c,
             geometry,
             work,
             job_ack_ok,
             job_ack_ctx,
             ok,
             q
             ));
      end
      if (ok) begin
        if (ctx_job_start !== NumCtx'(1) << q) fail("no context job start with the ok answer");
        if (geom[q] !== job.geom || segcfg[q] !== job.cfg) fail("job settings not latched");
        if (region[q].ring_base !== job.out_base || region[q].ring_size !== job.out_size ||
            region[q].work_base !== region_before.work_base ||
            region[q].work_size !== region_before.work_size) begin
          fail("job buffer not latched as the ring, or the work region changed");
        end
        if (layout[q] !== want)
          fail($sformatf("case %0d: layout %h, expected %h", c, layout[q], want));
        if (weight[q] !== 8'(1 + c)) fail("weight changed at a job start");
      end else begin
        if (ctx_job_start !== '0) fail("context job start with a refused job");
        if (geom[q] !== geom_before || segcfg[q] !== segcfg_before ||
            region[q] !== region_before || layout[q] !== layout_before) begin
          fail("a refused job changed the latched fields");
        end
      end
      @(negedge clk);
      if (job_ack_valid || ctx_job_start != '0) fail("answer longer than one cycle");
      if (start_pulses[q] != starts + int'(ok)) fail("context job start count");
      expect_rd(caddr(q, CtxWorkNeeded), ok ? want.needed : layout_before.needed, "WORK_NEEDED");
      wr(caddr(q, CtxCtrl), 32'h0);
      wait_state(q, CTX_DISABLED);
    end
    $fclose(fd);
  endtask

  // ABORT: the drain request and the queue pulse in the same cycle, once
  task automatic test_abort();
    queue_cfg_t expected;
    int resets, aborts, together;
    logic [31:0] data;
    test_name = "abort";
    resets = reset_pulses[0];
    aborts = abort_pulses[0];
    together = abort_with_reset;
    wr(qaddr(0, QCtrl), 32'h1);
    expect_rd(qaddr(0, QCtrl), 32'h1, "Q_CTRL after ABORT");
    expect_rd(caddr(0, CtxCtrl), 32'h3, "CTRL while the abort drains");
    if (reset_pulses[0] != resets + 1 || abort_pulses[0] != aborts + 1 ||
        abort_with_reset != together + 1) begin
      fail($sformatf(
           "ABORT gave %0d drain requests and %0d abort pulses, %0d together",
           reset_pulses[0] - resets,
           abort_pulses[0] - aborts,
           abort_with_reset - together
           ));
    end
    wr(qaddr(0, QCtrl), 32'h1);
    cycles(3);
    if (reset_pulses[0] != resets + 1 || abort_pulses[0] != aborts + 1)
      fail("a second ABORT during the abort had an effect");
    wait_state(0, CTX_RUNNING);
    expect_rd(qaddr(0, QCtrl), 32'h1, "Q_CTRL until the queue is done");
    queue_status[0].aborting = 1'b0;
    expect_rd(qaddr(0, QCtrl), 32'h0, "Q_CTRL after the abort");
    expect_rd(caddr(0, CtxCtrl), 32'h1, "CTRL after the drain");

    // written with 0: nothing; on a disabled context: the queue's skip, no drain
    wr(qaddr(0, QCtrl), 32'h0);
    cycles(3);
    if (reset_pulses[0] != resets + 1 || abort_pulses[0] != aborts + 1)
      fail("ABORT pulse from a write of 0");
    wr(qaddr(6, QCtrl), 32'h1);
    cycles(3);
    if (abort_pulses[6] != 1 || reset_pulses[6] != 0)
      fail($sformatf(
           "ABORT of a disabled queue gave %0d abort pulses and %0d drain requests",
           abort_pulses[6],
           reset_pulses[6]
           ));
    expect_rd(qaddr(6, QCtrl), 32'h1, "Q_CTRL of a disabled queue while it skips");
    queue_status[6].aborting = 1'b0;
    axil_read(qaddr(6, QCtrl), data);
    if (data !== 32'h0) fail("Q_CTRL of a disabled queue after the skip");
  endtask

  // Q_TAIL written right before and right after ABORT, on a disabled queue
  // whose Q_ENTRIES changed after its last enable: the pulse sees the tail of
  // the write before it and the ring as written.
  task automatic test_tail_abort();
    int q = 7;
    test_name = "tail_abort";
    wr(qaddr(q, QEntries), 32'd16);
    wr(qaddr(q, QTail), 32'd3);
    wr(qaddr(q, QEntries), 32'd20);
    if (queue_entries[q] !== 16'd20) fail("queue_entries_o does not follow Q_ENTRIES");
    wr(qaddr(q, QTail), 32'd4);
    wr(qaddr(q, QCtrl), 32'h1);
    wr(qaddr(q, QTail), 32'd6);
    cycles(3);
    if (tail_at_abort[q] !== 16'd4 || entries_at_abort[q] !== 16'd20) begin
      fail($sformatf(
           "abort pulse with Q_TAIL %0d and Q_ENTRIES %0d, expected 4 and 20",
           tail_at_abort[q],
           entries_at_abort[q]
           ));
    end
    if (queue_tail[q] !== 16'd6) fail("queue_tail_o after the abort");
    queue_status[q].aborting = 1'b0;
    cycles(2);
  endtask

  // IRQ_PENDING: [7:0] completion records, [15:8] context errors
  task automatic test_irq();
    test_name = "irq";
    wr(RegIrqEnable, 32'h0003_FFFF);
    expect_rd(RegIrqEnable, 32'h0003_FFFF, "IRQ_ENABLE");
    expect_rd(RegIrqPending, 32'h0000_1A00, "IRQ_PENDING of the halted contexts");
    wr(RegIrqPending, 32'h0000_FF00);
    expect_rd(RegIrqPending, 32'h0, "IRQ_PENDING after the clear");
    if (irq) fail("irq_o with nothing pending");

    // packets count but do not raise the queue bits
    packet = '0;
    packet.ctx = 3'd2;
    packet.bytes = 32'd1234;
    packet.written = 1'b1;
    packet_valid = 1'b1;
    @(negedge clk);
    packet.ctx = 3'd2;
    packet.bytes = 32'd77;
    packet.written = 1'b0;
    @(negedge clk);
    packet_valid = 1'b0;
    expect_rd(caddr(2, CtxPackets), 32'd1, "PACKETS counts written packets");
    expect_rd(caddr(2, CtxLastBytes), 32'd1234, "LAST_BYTES of the written packet");
    expect_rd(RegIrqPending, 32'h0, "IRQ_PENDING after packets");

    for (int q = 0; q < 8; q++) begin
      queue_done[q] = 1'b1;
      @(negedge clk);
      queue_done[q] = 1'b0;
      expect_rd(RegIrqPending, 32'(1) << q, "IRQ_PENDING after a completion record");
      cycles(2);
      if (!irq) fail("irq_o low with a completion pending");
      wr(RegIrqPending, 32'(1) << q);
    end

    err[1] = '{code: ERR_FIREWALL, ctx: 3'd7, seg_num: 24'd0, detail: 32'h40};
    err_valid[1] = 1'b1;
    do @(posedge clk); while (!err_ready[1]);
    @(negedge clk);
    err_valid[1] = 1'b0;
    cycles(2);
    expect_rd(RegIrqPending, 32'h0001_8000, "IRQ_PENDING after an error of context 7");
    expect_rd(caddr(7, CtxErrors), 32'd1, "ERRORS of context 7");
    expect_rd(RegErrlogData0, {4'(ERR_FIREWALL), 1'b0, 3'd7, 24'h0}, "error entry");
    expect_rd(RegErrlogData1, 32'h40, "error detail");
    wr(RegIrqPending, 32'h0000_8000);
    expect_rd(RegIrqPending, 32'h0, "IRQ_PENDING at the end");
  endtask

  // LINE_TIMEOUT has no effect; the shadow set and COMMIT are plain storage
  task automatic test_unused();
    segcfg_t segcfg_seen;
    test_name = "unused";
    wr(RegLineTimeout, 32'h0000_0040);
    expect_rd(RegLineTimeout, 32'h0000_0040, "LINE_TIMEOUT reads as written");
    if (line_timeout !== '0) fail("line_timeout_o not 0 in the archive variant");
    wr(caddr(0, CtxBudget), 32'h0);
    expect_rd(caddr(0, CtxBudget), 32'h0, "BUDGET reads as written");
    segcfg_seen = segcfg[0];
    wr(caddr(0, CtxSegMode), 32'h1F);
    wr(caddr(0, CtxCommit), 32'h1);
    cycles(2);
    if (segcfg[0] !== segcfg_seen) fail("COMMIT changed the settings of an archive context");
  endtask

  // An enable with Q_HEAD or Q_TAIL not below Q_ENTRIES is refused with
  // CONFIG_INVALID bit 9, and an enable written while an abort of the disabled
  // queue skips waits for the skip.
  task automatic expect_config_invalid(input int q, input logic [31:0] detail);
    logic [31:0] data;
    wait_state(q, CTX_HALTED);
    if (ctx_cfg_ok[q]) fail($sformatf("context %0d halted with its check passed", q));
    axil_read(RegErrlogData0, data);
    if (data !== {4'(ERR_CONFIG_INVALID), 1'b0, 3'(q), 24'h0})
      fail($sformatf("CONFIG_INVALID entry %h for context %0d", data, q));
    expect_rd(RegErrlogData1, detail, $sformatf("failed checks of context %0d", q));
  endtask

  task automatic test_queue_index();
    queue_cfg_t expected;
    int q = 6;
    int n;
    test_name = "queue_index";
    // Q_HEAD of the queue above the new Q_ENTRIES
    setup_queue(q, 32'd8, 8'd1, 32'h0001_0000, 32'hFFFF_F000, expected);
    wr(qaddr(q, QTail), 32'd2);
    queue_status[q].head = 16'd9;
    wr(caddr(q, CtxCtrl), 32'h1);
    expect_config_invalid(q, 32'h200);
    wr(caddr(q, CtxCtrl), 32'h0);
    wait_state(q, CTX_DISABLED);
    // Q_TAIL written before Q_ENTRIES was made smaller
    queue_status[q].head = 16'd1;
    wr(qaddr(q, QTail), 32'd7);
    wr(qaddr(q, QEntries), 32'd4);
    wr(caddr(q, CtxCtrl), 32'h1);
    expect_config_invalid(q, 32'h200);
    wr(caddr(q, CtxCtrl), 32'h0);
    wait_state(q, CTX_DISABLED);
    // the enable waits while the queue skips, then finds Q_HEAD inside the ring
    wr(qaddr(q, QTail), 32'd3);
    queue_status[q].head = 16'd9;
    queue_status[q].aborting = 1'b1;
    wr(caddr(q, CtxCtrl), 32'h1);
    cycles(60);
    if (ctx_state[q] != CTX_DISABLED) fail("enable taken while the queue still skips");
    queue_status[q].head = 16'd3;
    queue_status[q].aborting = 1'b0;
    wait_state(q, CTX_RUNNING);
    if (queue_cfg[q].entries !== 16'd4) fail("Q_ENTRIES not latched at the enable");
    wr(caddr(q, CtxCtrl), 32'h0);
    wait_state(q, CTX_DISABLED);
    queue_status[q] = '0;
    expect_rd(RegErrlogStatus, 32'h0, "error log after the pops");
  endtask

  string dir;
  int seed;

  initial begin
    wait (run === 1'b1 || run === 1'b0);
    if (!run) wait (0);
    idle_inputs();
    queue_status = '0;
    queue_done = '0;
    job_start_valid = 1'b0;
    job_start = '0;
    abort_with_reset = 0;
    for (int i = 0; i < NumCtx; i++) begin
      reset_pulses[i] = 0;
      abort_pulses[i] = 0;
      start_pulses[i] = 0;
      drain_left[i]   = 0;
    end
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cycles(4);
    #2 rst_n = 1'b1;
    cycles(4);

    test_queue_words();
    test_tail();
    test_status();
    test_enable();
    test_jobs();
    test_abort();
    test_tail_abort();
    test_irq();
    test_unused();
    test_queue_index();

    $display("TEST PASSED: csr archive seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

endmodule
