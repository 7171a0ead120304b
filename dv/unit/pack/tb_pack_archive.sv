// Archive instance of ith_pack, run by tb_pack with +test=archive: the
// segments of several jobs per context, each job with its own buffer, checked
// packet by packet against gen_archive.py. RING_READ holds junk, which an
// archive context must ignore.

module tb_pack_archive;
  import ith_pkg::*;

  localparam int unsigned NumCtx = 8;
  localparam longint unsigned Watchdog = 200_000;
  localparam int unsigned MaxCoded = 1 << 18;
  localparam int unsigned MaxExpect = 1 << 16;
  localparam int unsigned MaxBuffer = 1 << 16;
  localparam int unsigned NumFields = 38;
  localparam bit Archive = 1'b1;

  // job fields past those of tb_pack_dut.svh
  localparam int unsigned FStart = 32, FSize = 33, FBase = 34, FOffset = 35, FWritten = 36;
  localparam int unsigned FDoneFlags = 37;

  logic run;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  initial begin
    run = $test$plusargs("test=archive");
    if (run) forever #1 clk = !clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_pack_dut.svh"

  // Every context drains throughout. Job buffers never wait for room, so no
  // packet may change.
  assign ctx_draining = '1;

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  `include "tb_pack_bench.svh"
  `include "tb_pack_records.svh"

  task automatic load();
    int fd, r, n_coded, n_expect;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fd = $fopen({dir, "/jobs_archive.txt"}, "r");
    if (fd == 0) fail("cannot open jobs_archive.txt");
    r = $fscanf(fd, "%d %d %d", num_jobs, n_coded, n_expect);
    if (n_coded > int'(MaxCoded) || n_expect > int'(MaxExpect)) fail("vectors too large");
    load_rest(fd, "_archive", n_coded, n_expect);
  endtask

  // ---------------------------------------------------------------------------
  // Memory model: coded-store reads, job buffer writes with delayed B
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned offset;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  longint unsigned b_due[$];
  logic [7:0] buffer[NumCtx][MaxBuffer];
  int cur_job;
  int alloc_next, alloc_end;
  int errors_seen, not_written, stubs_written, full_at_end;
  int waits_seen;

  // one packet's bytes in its buffer, and nothing past it
  task automatic check_buffer(input int j);
    int c = int'(jobs[j][FCtx]);
    int unsigned at = jobs[j][FOffset];
    int unsigned beats = jobs[j][FWritten] != 0 ? jobs[j][FExpectBeats] : 0;
    int unsigned size = jobs[j][FSize];
    for (int b = 0; b < int'(beats); b++) begin
      for (int i = 0; i < 32; i++) begin
        logic [7:0] want = expect_mem[jobs[j][FExpect]+b][8*i+:8];
        if (buffer[c][at+32*b+i] !== want) begin
          fail($sformatf(
               "job %0d (ctx %0d kind %0d): byte %0d is %02x, expected %02x",
               j,
               c,
               jobs[j][FKind],
               32 * b + i,
               buffer[c][at+32*b+i],
               want
               ));
        end
      end
    end
    for (int unsigned i = at + 32 * beats; i < size + 64 && i < MaxBuffer; i++) begin
      if (buffer[c][i] !== 8'hEE) fail($sformatf("job %0d: byte %0d of the buffer written", j, i));
    end
  endtask

  task automatic serve_memory();
    rd_req_ready  = urand(4) != 0;
    rd_data_valid = 1'b0;
    if (reads.size() != 0 && cycle >= reads[0].due && urand(8) != 0) begin
      rd_data_valid = 1'b1;
      rd_data.data  = coded_mem[jobs[cur_job][FImage]+(reads[0].offset>>5)+reads[0].sent];
      rd_data.err   = 1'b0;
      reads[0].sent++;
      rd_data.last = (reads[0].sent == reads[0].beats);
      if (rd_data.last) void'(reads.pop_front());
    end
    wr_req_ready = urand(4) != 0;
    wr_data_ready = writes.size() != 0 && urand(5) != 0;
    wr_done = 1'b0;
    if (b_due.size() != 0 && cycle >= b_due[0]) begin
      wr_done = 1'b1;
      void'(b_due.pop_front());
    end
    done_ready = urand(3) != 0;
    err_ready  = urand(3) != 0;
    for (int c = 0; c < int'(NumCtx); c++) ring_read[c] = $urandom;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  initial begin
    wait (run === 1'b1 || run === 1'b0);
    if (!run) wait (0);
    load();
    void'($urandom(seed));
    region = '0;
    ctx_job_start = '0;
    job_valid = 1'b0;
    job = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    rd_data = '0;
    errors_seen = 0;
    not_written = 0;
    stubs_written = 0;
    full_at_end = 0;
    waits_seen = 0;
    serve_memory();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int j = 0; j < num_jobs; j++) begin
      int c;
      bit done_seen, err_seen, want_err;
      c = int'(jobs[j][FCtx]);
      done_seen = 0;
      err_seen = 0;
      want_err = (jobs[j][FKind] == KindLarge);

      // a new job: its buffer, and RING_WRITE back to 0
      if (jobs[j][FStart] != 0) begin
        region[c].ring_base = {jobs[j][FBase], 8'h00};
        region[c].ring_size = jobs[j][FSize];
        for (int i = 0; i < int'(MaxBuffer); i++) buffer[c][i] = 8'hEE;
        repeat (urand(4)) @(negedge clk);
        ctx_job_start[c] = 1'b1;
        @(negedge clk);
        ctx_job_start[c] = 1'b0;
        @(negedge clk);
        if (ring_write[c] !== 32'h0)
          fail($sformatf("RING_WRITE of context %0d not 0 after a job start", c));
      end
      if (ring_write[c] !== jobs[j][FOffset]) begin
        fail($sformatf(
             "job %0d: RING_WRITE %0d before the packet, expected %0d",
             j,
             ring_write[c],
             jobs[j][FOffset]
             ));
      end

      cur_job = j;
      alloc_next = int'(jobs[j][FAlloc]);
      alloc_end = alloc_next + int'(jobs[j][FLines] == 0 ? 0 : jobs[j][FGroups]);
      job = job_record(j);
      job_valid = 1'b1;
      while (!(done_seen && (err_seen || !want_err))) begin
        @(negedge clk);
        if (cycle > Watchdog) begin
          $display(
              "TEST FAILED at cycle %0d: watchdog in job %0d (pack state %0d, allocs %0d of %0d, reads %0d, writes %0d)",
              cycle, j, dut.state_q, alloc_next, alloc_end, reads.size(), writes.size());
          $fatal(1, "watchdog");
        end
        if (job_hs) job_valid = 1'b0;
        if (alloc_hs) alloc_next++;
        alloc_valid = alloc_valid && !alloc_hs;
        if (!alloc_valid && !job_valid && alloc_next < alloc_end && urand(3) != 0) begin
          alloc_valid = 1'b1;
          alloc = alloc_record(alloc_next);
        end
        if (ring_wait != '0) waits_seen++;

        if (rd_hs) begin
          burst_t r;
          if (rd_req_q.store != STORE_CODED || int'(rd_req_q.ctx) != c)
            fail("read of the wrong store");
          r.offset = rd_req_q.offset;
          r.beats = rd_req_q.beats_m1 + 1;
          r.sent = 0;
          r.due = cycle + 20 + longint'(urand(30));
          reads.push_back(r);
        end
        if (wr_hs) begin
          burst_t w;
          if (wr_req_q.store != STORE_RING || int'(wr_req_q.ctx) != c)
            fail("write of the wrong store");
          if (wr_req_q.offset[4:0] != 0 || int'(wr_req_q.offset[7:5]) + int'(wr_req_q.beats_m1) > 7)
            fail("write burst leaves its block");
          w.offset = wr_req_q.offset;
          w.beats = wr_req_q.beats_m1 + 1;
          w.sent = 0;
          w.due = 0;
          writes.push_back(w);
        end
        if (wd_hs) begin
          int unsigned at;
          if (writes.size() == 0) fail("write data before its request");
          at = writes[0].offset + 32 * writes[0].sent;
          if (at + 32 > jobs[j][FSize]) begin
            fail($sformatf("job %0d: write at %0d past the buffer end %0d", j, at, jobs[j][FSize]));
          end
          for (int i = 0; i < 32; i++) buffer[c][at+i] = wr_data_q.data[8*i+:8];
          writes[0].sent++;
          if (wr_data_q.last != (writes[0].sent == writes[0].beats)) fail("last flag misplaced");
          if (writes[0].sent == writes[0].beats) begin
            void'(writes.pop_front());
            b_due.push_back(cycle + 5 + longint'(urand(60)));
          end
        end
        if (err_hs) begin
          if (!want_err || err_seen) fail($sformatf("job %0d: unexpected error entry", j));
          if (err_q.code != ERR_PACKET_TOO_LARGE || int'(err_q.ctx) != c ||
              err_q.seg_num != jobs[j][FSeg][23:0] || err_q.detail != jobs[j][FBytes]) begin
            fail($sformatf(
                 "job %0d: error entry code %0d ctx %0d seg %0d detail %0d",
                 j,
                 err_q.code,
                 err_q.ctx,
                 err_q.seg_num,
                 err_q.detail
                 ));
          end
          err_seen = 1;
        end
        if (done_hs) begin
          logic want_stub, want_budget;
          int unsigned want_bytes, want_end;
          want_stub  = (jobs[j][FKind] == KindStub || jobs[j][FKind] == KindLarge);
          want_bytes = want_stub ? 8 : (jobs[j][FKind] == KindHead ? 32 : jobs[j][FBytes]);
          want_end   = jobs[j][FOffset] + (jobs[j][FWritten] != 0 ? 32 * jobs[j][FExpectBeats] : 0);
          // a budget stub stays one when the buffer has no room for it
          want_budget = jobs[j][FLines] != 0 && allocs[jobs[j][FAlloc]][9] != 0;
          if (done_q.budget_stub != want_budget || done_q.refused)
            fail($sformatf("job %0d: done budget stub %0d refused %0d, expected %0d 0", j,
                           done_q.budget_stub, done_q.refused, want_budget));
          if (int'(done_q.ctx) != c || done_q.bytes != want_bytes || done_q.stub != want_stub ||
              done_q.written != jobs[j][FWritten][0] || done_q.flags != 8'(jobs[j][FDoneFlags]))
              begin
            fail($sformatf(
                 "job %0d: done bytes %0d stub %0d written %0d flags %02x, expected %0d %0d %0d %02x",
                 j,
                 done_q.bytes,
                 done_q.stub,
                 done_q.written,
                 done_q.flags,
                 want_bytes,
                 want_stub,
                 jobs[j][FWritten],
                 jobs[j][FDoneFlags]
                 ));
          end
          if (b_due.size() != 0 || writes.size() != 0) fail("done with writes unanswered");
          if (ring_write[c] !== want_end) begin
            fail(
                $sformatf(
                "job %0d: RING_WRITE %0d after the packet, expected %0d", j, ring_write[c], want_end
                ));
          end
          if (want_end == jobs[j][FSize]) full_at_end++;
          done_seen = 1;
        end
        serve_memory();
      end
      check_buffer(j);
      if (jobs[j][FWritten] == 0) not_written++;
      else if (jobs[j][FKind] == KindLarge) stubs_written++;
      errors_seen += int'(err_seen);
    end

    if (waits_seen != 0) fail($sformatf("ring_wait_o raised in %0d cycles", waits_seen));
    if (not_written == 0 || stubs_written == 0 || full_at_end == 0)
      fail("a case of the job buffer was not reached");
    $display(
        "archive: %0d packets, %0d stubs written for want of space, %0d not written, RING_WRITE at the buffer end after %0d, %0d PACKET_TOO_LARGE entries",
        num_jobs, stubs_written, not_written, full_at_end, errors_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
