// Packet writer bench: jobs and allocation records in, a client-level memory
// model for the coded store and the rings, and software that checks every
// packet in the ring before it moves RING_READ. With +test=ring_room the bench
// hands out jobs through the scheduler's ring-room gate instead, and software
// leaves one ring unread until the other context has finished. With
// +test=drain contexts 2 and 3 drain throughout and their rings are never read
// (that of context 3 starts full): each of their packets is written if it
// fits, else dropped with its entries. With +test=throughput memory answers
// every read in 100 to 115 cycles and never stalls, and each job must finish
// within its write beats plus RoundTrips round trips of 115 cycles.

module tb_pack;
  import ith_pkg::*;

  localparam int unsigned NumCtx = 4;
  // a run of 48 jobs takes about 130,000 cycles
  localparam longint unsigned Watchdog = 3_000_000;
  localparam int unsigned MaxCoded = 1 << 18;
  localparam int unsigned MaxExpect = 1 << 16;
  localparam int unsigned MaxRing = 1 << 18;
  localparam int unsigned NumFields = 32;
  localparam bit Archive = 1'b0;

  // job fields past those of tb_pack_dut.svh
  localparam int unsigned FStride = 30, FTable = 31;
  // contexts of the ring-room run, as in gen.py
  localparam int RoomStalled = 2, RoomFlowing = 1;
  // Throughput bound: one round trip for the length reads of the sizing
  // pass, one for the first portion data, one for the B response of the
  // last ring write, and one for the job's own steps.
  localparam int unsigned RoundTrips = 4;
  localparam int unsigned RoundTrip = 115;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_pack_dut.svh"

  assign ctx_job_start = '0;

  // contexts that drain in the drain run
  localparam logic [NumCtx-1:0] DrainCtx = 4'b1100;
  assign ctx_draining = drain_test ? DrainCtx : '0;

  // drop entries of the current job, dropped packets, and packets written
  // while their context drained
  int drop_entries_of_job;
  int drops_done = 0, drain_written = 0, drop_kinds[4] = '{default: 0};

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  `include "tb_pack_bench.svh"

  int unsigned ring_size[NumCtx];
  string test;
  logic room_test;
  logic drain_test;
  logic perf_test;

  `include "tb_pack_records.svh"

  task automatic load();
    int fd, r, n_coded, n_expect;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "";
    room_test  = (test == "ring_room");
    drain_test = (test == "drain");
    perf_test  = (test == "throughput");
    if (test != "" && !room_test && !drain_test && !perf_test) fail({"unknown test ", test});
    fd = $fopen({dir, room_test ? "/jobs_room.txt" : perf_test ? "/jobs_throughput.txt" :
                 "/jobs.txt"}, "r");
    if (fd == 0) fail("cannot open the job file");
    r = $fscanf(fd, "%d %d %d", num_jobs, n_coded, n_expect);
    if (n_coded > int'(MaxCoded) || n_expect > int'(MaxExpect)) fail("vectors too large");
    for (int c = 0; c < int'(NumCtx); c++) r = $fscanf(fd, "%h", ring_size[c]);
    load_rest(fd, perf_test ? "_throughput" : "", n_coded, n_expect);
  endtask

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned ctx;
    int unsigned slot;
    int unsigned offset;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  longint unsigned b_due[$];
  int unsigned b_outstanding;

  logic [7:0] ring_mem[NumCtx][MaxRing];
  int unsigned write_seen[NumCtx];
  int unsigned read_next[NumCtx];
  longint unsigned read_due[NumCtx];
  logic read_pending[NumCtx];

  int next_job;  // next job to present
  int cur_job;  // job accepted by the DUT, -1 when none
  int alloc_next, alloc_end;
  logic published;
  int   jobs_done;
  int errors_expected, errors_seen;
  // jobs flagged truncated, by kind
  int area_jobs[4] = '{default: 0};
  longint unsigned job_start;
  longint unsigned busy_cycles;
  longint unsigned wait_cycles;
  int waits_seen;
  int resets_done;
  int reset_job[2];
  int reset_delay[2];
  longint unsigned reset_at;
  int reset_left;
  int ring_bytes_checked;
  logic wait_before;
  int error_job;
  logic error_armed;
  logic error_burst;
  logic writes_started;
  logic error_of_job;
  logic just_released;

  task automatic clear_inputs();
    job_valid = 1'b0;
    job = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    rd_req_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    wr_done = 1'b0;
    done_ready = 1'b0;
    err_ready = 1'b0;
  endtask

  // state after rst_ni: every pointer back to 0, outstanding work forgotten
  task automatic restart();
    reads.delete();
    writes.delete();
    b_due.delete();
    b_outstanding = 0;
    for (int c = 0; c < int'(NumCtx); c++) begin
      write_seen[c] = 0;
      read_pending[c] = 1'b0;
      ring_read[c] = 0;
    end
    if (cur_job >= 0) begin
      if (jobs[cur_job][FKind] == KindLarge && !error_of_job) errors_expected--;
      next_job = cur_job;
    end
    cur_job = -1;
    alloc_next = 0;
    alloc_end = 0;
    published = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one packet in the ring
  // ---------------------------------------------------------------------------

  task automatic check_packet(input int c, input int unsigned old_write,
                              input int unsigned new_write);
    int j;
    int unsigned beats, expect_at, position;
    j = cur_job;
    if (j < 0 || int'(jobs[j][FCtx]) != c) begin
      fail($sformatf(
           "RING_WRITE of context %0d moved from %0d to %0d with no packet of it",
           c,
           old_write,
           new_write
           ));
    end
    if (published) fail($sformatf("RING_WRITE of context %0d moved twice for job %0d", c, j));
    beats = jobs[j][FExpectBeats];
    if (new_write != (old_write + 32 * beats) % ring_size[c]) begin
      fail($sformatf(
           "job %0d: RING_WRITE moved from %0d to %0d, expected %0d (%0d beats)",
           j,
           old_write,
           new_write,
           (old_write + 32 * beats) % ring_size[c],
           beats
           ));
    end
    if (b_outstanding != 0 || writes.size() != 0) begin
      fail($sformatf("job %0d: RING_WRITE moved with %0d bursts unanswered", j, b_outstanding));
    end
    expect_at = jobs[j][FExpect];
    position  = old_write;
    if (debug) $display("%0d: job %0d published, %0d beats at %0d", cycle, j, beats, old_write);
    // after a read error only the header is known
    if (j == error_job && !error_armed) beats = 1;
    for (int b = 0; b < int'(beats); b++) begin
      for (int i = 0; i < 32; i++) begin
        logic [7:0] seen, want;
        seen = ring_mem[c][position];
        want = expect_mem[expect_at+b][8*i+:8];
        if (seen !== want) begin
          fail($sformatf(
               "job %0d (ctx %0d seg %0d kind %0d): packet byte %0d is %02x, expected %02x",
               j,
               c,
               jobs[j][FSeg],
               jobs[j][FKind],
               32 * b + i,
               seen,
               want
               ));
        end
        position = (position + 1) % ring_size[c];
        ring_bytes_checked++;
      end
    end
    published = 1'b1;
  endtask

  // A dropped packet: its context drains, it did not fit the free room (the
  // ring is never read while it drains), nothing was written, and its entries
  // are in.
  task automatic check_drop(input int j);
    int c;
    longint unsigned used, free;
    c = int'(jobs[j][FCtx]);
    if (!ctx_draining[c]) fail($sformatf("job %0d of context %0d dropped without a drain", j, c));
    if (published || writes_started || ring_write[c] != write_seen[c])
      fail($sformatf("job %0d: dropped packet wrote to the ring", j));
    used = (longint'(write_seen[c]) + ring_size[c] - ring_read[c]) % ring_size[c];
    free = ring_size[c] - 32 - used;
    if (32 * longint'(jobs[j][FExpectBeats]) <= free)
      fail($sformatf("job %0d: packet of %0d beats dropped with %0d bytes free", j,
                     jobs[j][FExpectBeats], free));
    if (drop_entries_of_job != 1)
      fail($sformatf("job %0d: %0d PACKET_DROPPED entries before the report", j,
                     drop_entries_of_job));
    if (jobs[j][FKind] == KindLarge && !error_of_job)
      fail($sformatf("job %0d: dropped stub without its PACKET_TOO_LARGE entry", j));
    drops_done++;
    drop_kinds[jobs[j][FKind]]++;
  endtask

  // ---------------------------------------------------------------------------
  // Ring-room gate of the scheduler
  // ---------------------------------------------------------------------------

  // A job goes to pack only when its ring is empty or has room for a packet
  // of the whole budget, rounded up to 32 bytes, plus 32.
  function automatic logic has_room(input int c, input int j);
    longint unsigned used, free, need;
    used = (longint'(ring_write[c]) + ring_size[c] - ring_read[c]) % ring_size[c];
    if (used == 0) return 1'b1;
    free = (ring_size[c] > used + 32) ? ring_size[c] - used - 32 : 0;
    need = (longint'(jobs[j][FBudget]) + 63) / 32 * 32;
    if (need < 64) need = 64;
    return free >= need;
  endfunction

  int room_queue[NumCtx][$];
  int room_rr = 0;
  logic stalled = 1'b1;
  logic stalled_held;
  int held_cycles = 0;
  int flowed_while_held = 0;
  int stalled_written = 0;

  int pads_seen = 0, drops_seen = 0;
  // read bursts of the current job, and jobs over the throughput bound
  int perf_bursts = 0, perf_over = 0;
  string perf_misses = "";
  longint unsigned full_cycles = 0, full_groups = 0, full_bytes = 0, job_wait = 0;
  logic debug;
  initial debug = $test$plusargs("debug");

  // Phases of a throughput job: sizing pass, room decision, writing pass and
  // the wait for the last B response, with the read beats of each pass.
  longint unsigned phase_at[4];
  int unsigned size_beats = 0, write_beats_read = 0;
  logic in_writing = 1'b0;
  always @(posedge clk) begin
    if (rst_n && perf_test) begin
      if (dut.walk_size_start) phase_at[0] <= cycle;
      if (dut.table_done && !dut.table_writing) phase_at[1] <= cycle;
      if (dut.ring_start) phase_at[2] <= cycle;
      if (dut.ring_finished) phase_at[3] <= cycle;
      if (dut.ring_start) in_writing <= 1'b1;
      if (dut.walk_size_start) begin
        in_writing <= 1'b0;
        size_beats <= 0;
        write_beats_read <= 0;
      end else if (rd_data_valid) begin
        if (in_writing) write_beats_read <= write_beats_read + 1;
        else size_beats <= size_beats + 1;
      end
    end
  end

  // Probe of the ring writer: beats padded or dropped after the read error.
  always @(posedge clk) begin
    if (rst_n && dut.u_ring.pad_beat && dut.u_ring.buf_in_ready) pads_seen++;
    if (rst_n && dut.u_ring.drop_beat) drops_seen++;
  end

  // ---------------------------------------------------------------------------
  // Main loop, at the falling edge
  // ---------------------------------------------------------------------------

  // the archive instance runs on its own
  tb_pack_archive u_archive ();

  initial begin
    if ($test$plusargs("test=archive")) wait (0);
    load();
    for (int c = 0; c < int'(NumCtx); c++) begin
      region[c] = '0;
      region[c].ring_size = ring_size[c];
      region[c].ring_base = 40'(c) << 24;
      region[c].work_size = 32'hFFFF_F000;
      for (int i = 0; i < int'(MaxRing); i++) ring_mem[c][i] = 8'hEE;
    end
    void'($urandom(seed));
    clear_inputs();
    next_job = 0;
    cur_job = -1;
    jobs_done = 0;
    errors_expected = 0;
    errors_seen = 0;
    busy_cycles = 0;
    wait_cycles = 0;
    waits_seen = 0;
    resets_done = 0;
    reset_left = 0;
    ring_bytes_checked = 0;
    wait_before = 1'b0;
    // Read errors with junk data on every length-table burst of the writing
    // pass of one packet (W 416 at 20 classes, too wide for pack to keep its
    // lengths, so they are read again), so that it reads back shorter (even
    // seeds) or longer (odd seeds) than it was sized.
    error_job = (room_test || perf_test) ? -1 : num_jobs / 2;
    error_armed = 1'b1;
    error_burst = 1'b0;
    writes_started = 1'b0;
    error_of_job = 1'b0;
    just_released = 1'b0;
    restart();
    // In the drain run the ring of context 3 starts full, holding 480 bytes
    // from offset 32 round to 0, so that every packet of it is dropped.
    if (drain_test) ring_read[3] = 32;
    // one reset while a packet is written, one at a random point of a job
    // no rst_ni in the drain run, so that the undrained rings fill up
    reset_job[0] = (room_test || drain_test || perf_test) ? -1 : num_jobs / 3;
    reset_delay[0] = -1;
    reset_job[1] = (room_test || drain_test || perf_test) ? -1 : (2 * num_jobs) / 3;
    reset_delay[1] = 20 + int'(urand(3000));
    reset_at = 0;

    for (int j = 0; j < num_jobs; j++) room_queue[jobs[j][FCtx]].push_back(j);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      if (cycle > Watchdog) begin
        $display("TEST FAILED at cycle %0d: watchdog, %0d of %0d jobs done", cycle, jobs_done,
                 num_jobs);
        $fatal(1, "watchdog");
      end

      // reset in progress
      if (reset_left > 0) begin
        if (job_ready || alloc_ready || done_valid || err_valid || rd_req_valid ||
            wr_req_valid || wr_data_valid) begin
          fail("a port is active while rst_ni is asserted");
        end
        reset_left--;
        if (reset_left == 0) begin
          rst_n = 1'b1;
          just_released = 1'b1;
        end
        continue;
      end

      // --- handshakes of the last rising edge ---
      if (job_hs) begin
        cur_job = next_job;
        next_job++;
        alloc_next = int'(jobs[cur_job][FAlloc]);
        alloc_end = alloc_next + int'(jobs[cur_job][FLines] == 0 ? 0 : jobs[cur_job][FGroups]);
        published = 1'b0;
        error_of_job = 1'b0;
        drop_entries_of_job = 0;
        writes_started = 1'b0;
        job_wait = 0;
        job_start = cycle;
        if (jobs[cur_job][FKind] == KindLarge) errors_expected++;
        if (resets_done < 2 && cur_job == reset_job[resets_done] && reset_delay[resets_done] >= 0)
          reset_at = cycle + longint'(reset_delay[resets_done]);
      end
      job_valid = job_valid && !job_hs;

      if (alloc_hs) alloc_next++;
      alloc_valid = alloc_valid && !alloc_hs;

      if (rd_hs) begin
        burst_t r;
        int j;
        j = cur_job;
        if (j < 0) fail("read with no job");
        if (rd_req_q.store != STORE_CODED || int'(rd_req_q.ctx) != int'(jobs[j][FCtx]) ||
            int'(rd_req_q.slot) != int'(jobs[j][FSlot])) begin
          fail($sformatf(
               "job %0d: read of store %0d ctx %0d slot %0d",
               j,
               rd_req_q.store,
               rd_req_q.ctx,
               rd_req_q.slot
               ));
        end
        if (rd_req_q.offset[4:0] != 0 || int'(rd_req_q.offset[7:5]) + int'(rd_req_q.beats_m1) > 7)
          fail($sformatf(
               "read burst at %0h of %0d beats leaves its block",
               rd_req_q.offset,
               rd_req_q.beats_m1 + 1
               ));
        if ((rd_req_q.offset >> 5) + rd_req_q.beats_m1 + 1 > jobs[j][FImageBeats])
          fail($sformatf("job %0d: read at %0h past the coded slot", j, rd_req_q.offset));
        r.ctx = rd_req_q.ctx;
        r.slot = rd_req_q.slot;
        r.offset = rd_req_q.offset;
        r.beats = rd_req_q.beats_m1 + 1;
        r.sent = 0;
        r.due = cycle + (perf_test ? RoundTrip - 15 + longint'(urand(16)) :
                         100 + longint'(urand(30)));
        perf_bursts++;
        reads.push_back(r);
      end

      if (wr_hs) begin
        burst_t w;
        int j;
        j = cur_job;
        if (j < 0) fail("ring write with no job");
        if (wr_req_q.store != STORE_RING || int'(wr_req_q.ctx) != int'(jobs[j][FCtx]))
          fail($sformatf("job %0d: write to store %0d ctx %0d", j, wr_req_q.store, wr_req_q.ctx));
        if (wr_req_q.offset[4:0] != 0 || int'(wr_req_q.offset[7:5]) + int'(wr_req_q.beats_m1) > 7)
          fail($sformatf(
               "write burst at %0h of %0d beats leaves its block",
               wr_req_q.offset,
               wr_req_q.beats_m1 + 1
               ));
        w.ctx = wr_req_q.ctx;
        w.slot = 0;
        w.offset = wr_req_q.offset;
        w.beats = wr_req_q.beats_m1 + 1;
        w.sent = 0;
        w.due = 0;
        writes.push_back(w);
        b_outstanding++;
      end

      if (wd_hs) begin
        int c, j;
        int unsigned at, used, start, size, beats, distance;
        j = cur_job;
        if (writes.size() == 0) fail("write data before its request");
        c = writes[0].ctx;
        size = ring_size[c];
        at = writes[0].offset + 32 * writes[0].sent;
        if (at + 32 > size) fail($sformatf("ring write at %0d past the ring end %0d", at, size));
        // distance this packet, and the packet distance the free space
        start = write_seen[c];
        beats = jobs[j][FExpectBeats];
        distance = (at + size - start) % size;
        if (distance >= 32 * beats)
          fail($sformatf(
               "job %0d: ring write at %0d outside the packet at %0d (%0d beats)",
               j,
               at,
               start,
               beats
               ));
        used = (start + size - ring_read[c]) % size;
        if (32 * beats > size - 32 - used)
          fail($sformatf(
               "job %0d: packet of %0d beats written with %0d bytes used of %0d",
               j,
               beats,
               used,
               size
               ));
        if (wr_data_q.strb != '1) fail("ring write with partial strobes");
        writes_started = 1'b1;
        for (int i = 0; i < 32; i++) ring_mem[c][at+i] = wr_data_q.data[8*i+:8];
        if (debug) $display("%0d: ring %0d write at %0d: %h", cycle, c, at, wr_data_q.data);
        writes[0].sent++;
        if (wr_data_q.last != (writes[0].sent == writes[0].beats))
          fail("write last flag misplaced");
        if (writes[0].sent == writes[0].beats) begin
          void'(writes.pop_front());
          b_due.push_back(cycle + (perf_test ? RoundTrip - 15 + longint'(urand(16)) :
                                   10 + longint'(urand(100))));
        end
        if (resets_done < 2 && j == reset_job[resets_done] && reset_delay[resets_done] < 0 &&
            reset_at == 0)
          reset_at = cycle + 1 + longint'(urand(8));
      end

      if (done_hs) begin
        int j;
        int unsigned want_bytes;
        logic want_stub;
        j = cur_job;
        if (j < 0) fail("done with no job");
        if (!published && done_q.written)
          fail($sformatf("job %0d: done before RING_WRITE moved", j));
        if (!done_q.written) check_drop(j);
        else if (drain_test && ctx_draining[jobs[j][FCtx]]) drain_written++;
        want_stub  = (jobs[j][FKind] == KindStub || jobs[j][FKind] == KindLarge);
        want_bytes = want_stub ? 8 : (jobs[j][FKind] == KindHead ? 32 : jobs[j][FBytes]);
        if (done_q.budget_stub != (jobs[j][FKind] == KindStub) || done_q.refused)
          fail($sformatf("job %0d: done budget stub %0d refused %0d", j, done_q.budget_stub,
                         done_q.refused));
        if (int'(done_q.ctx) != int'(jobs[j][FCtx]) || int'(done_q.slot) != int'(jobs[j][FSlot]) ||
            done_q.bytes != want_bytes || done_q.stub != want_stub) begin
          fail($sformatf(
               "job %0d: done ctx %0d slot %0d bytes %0d stub %0d, expected %0d %0d %0d %0d",
               j,
               done_q.ctx,
               done_q.slot,
               done_q.bytes,
               done_q.stub,
               jobs[j][FCtx],
               jobs[j][FSlot],
               want_bytes,
               want_stub
               ));
        end
        // the job's truncated flag, set by a coded-area stop, goes to the
        // packet and the report, and pack raises no entry for it
        if (done_q.flags.truncated != (jobs[j][FFlags][7] || jobs[j][FKind] == KindLarge))
          fail($sformatf("job %0d: done truncated flag %0d, job flags %02h kind %0d", j,
                         done_q.flags.truncated, jobs[j][FFlags], jobs[j][FKind]));
        if (jobs[j][FFlags][7]) area_jobs[jobs[j][FKind]]++;
        busy_cycles += cycle - job_start;
        if (jobs[j][FKind] == KindFull && jobs[j][FGroups] >= 64) begin
          $display(
              "job %0d: %0d groups, %0d classes or layers, %0d bytes in %0d cycles, %0d cycles per group",
              j, jobs[j][FGroups],
              jobs[j][FProg] != 0 ? jobs[j][FLayers] + 1 : (jobs[j][FLs] + 1) * (jobs[j][FLxy] + 1),
              jobs[j][FBytes], cycle - job_start - job_wait,
              (cycle - job_start - job_wait) / jobs[j][FGroups]);
        end
        if (jobs[j][FKind] == KindFull) begin
          full_cycles += cycle - job_start - job_wait;
          full_groups += jobs[j][FGroups];
          full_bytes += jobs[j][FBytes];
        end
        if (perf_test) begin
          longint unsigned taken, bound;
          taken = cycle - job_start;
          bound = longint'(jobs[j][FExpectBeats]) + RoundTrips * RoundTrip;
          $display(
              "throughput job %0d: W %0d NB %0d %s, %0d groups, %0d bytes, %0d write beats, %0d read bursts, %0d cycles from accept to done, bound %0d",
              j, 8 * jobs[j][FW8], jobs[j][FNb], jobs[j][FProg] != 0 ? "quality" : "resolution",
              jobs[j][FGroups], jobs[j][FBytes], jobs[j][FExpectBeats], perf_bursts, taken, bound);
          $display(
              "throughput job %0d: setup %0d, sizing %0d (%0d beats read), decision %0d, writing %0d (%0d beats read), report %0d cycles",
              j, phase_at[0] - job_start, phase_at[1] - phase_at[0], size_beats,
              phase_at[2] - phase_at[1], phase_at[3] - phase_at[2], write_beats_read,
              cycle - phase_at[3]);
          if (taken > bound) begin
            perf_over++;
            perf_misses = {perf_misses, $sformatf(" job %0d %0d > %0d", j, taken, bound)};
          end
          perf_bursts = 0;
        end
        if (room_test && int'(jobs[j][FCtx]) == RoomFlowing && stalled_held) flowed_while_held++;
        if (room_test && int'(jobs[j][FCtx]) == RoomStalled && stalled) stalled_written++;
        jobs_done++;
        cur_job = -1;
      end

      if (err_hs && err_q.code == ERR_PACKET_DROPPED) begin
        int j;
        j = cur_job;
        if (j < 0 || !ctx_draining[jobs[j][FCtx]])
          fail("PACKET_DROPPED entry with no job of a draining context");
        if (int'(err_q.ctx) != int'(jobs[j][FCtx]) || err_q.seg_num != jobs[j][FSeg][23:0] ||
            err_q.detail != 32 * jobs[j][FExpectBeats])
          fail($sformatf("job %0d: PACKET_DROPPED entry ctx %0d seg %0d detail %0d", j,
                         err_q.ctx, err_q.seg_num, err_q.detail));
        if (jobs[j][FKind] == KindLarge && !error_of_job)
          fail($sformatf("job %0d: PACKET_DROPPED before PACKET_TOO_LARGE", j));
        drop_entries_of_job++;
      end else if (err_hs) begin
        int j;
        j = cur_job;
        if (j < 0 || jobs[j][FKind] != KindLarge)
          fail($sformatf("unexpected error entry code %0d", err_q.code));
        if (err_q.code != ERR_PACKET_TOO_LARGE || int'(err_q.ctx) != int'(jobs[j][FCtx]) ||
            err_q.seg_num != jobs[j][FSeg][23:0] || err_q.detail != jobs[j][FBytes]) begin
          fail($sformatf(
               "job %0d: error entry %0d ctx %0d seg %0d detail %0d",
               j,
               err_q.code,
               err_q.ctx,
               err_q.seg_num,
               err_q.detail
               ));
        end
        errors_seen++;
        error_of_job = 1'b1;
      end

      // --- software: check published packets, then consume them later ---
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (ring_write[c] != write_seen[c]) begin
          check_packet(c, write_seen[c], ring_write[c]);
          write_seen[c] = ring_write[c];
          read_pending[c] = 1'b1;
          read_next[c] = ring_write[c];
          // software is sometimes late, long enough for the next packet to wait
          // software is sometimes late, long enough for the next packet to
          // wait, and always late on context 2
          read_due[c] = cycle +
              (urand(3) == 0 || c == 2 ? 1000 + longint'(urand(8000)) : longint'(urand(200)));
          if (room_test) read_due[c] = cycle + longint'(urand(200));
          if (perf_test) read_due[c] = cycle;
          if (room_test && c == RoomStalled && stalled) read_due[c] = '1;
          if (ctx_draining[c]) read_due[c] = '1;
        end
        if (read_pending[c] && cycle >= read_due[c]) begin
          ring_read[c] = read_next[c];
          read_pending[c] = 1'b0;
        end
        if (ring_wait[c]) begin
          if (cur_job < 0 || int'(jobs[cur_job][FCtx]) != c) fail("ring wait of an idle context");
          if (ctx_draining[c])
            fail($sformatf("job %0d of draining context %0d waits for room", cur_job, c));
          if (room_test)
            fail($sformatf(
                 "job %0d of context %0d waits for ring room inside pack after passing the gate",
                 cur_job,
                 c
                 ));
          wait_cycles++;
          job_wait++;
        end
      end
      if (ring_wait != '0 && !wait_before) waits_seen++;
      wait_before = (ring_wait != '0);

      // --- reset in mid-packet ---
      if (reset_at != 0 && cycle >= reset_at) begin
        $display("reset at cycle %0d during job %0d", cycle, cur_job);
        reset_at = 0;
        resets_done++;
        rst_n = 1'b0;
        reset_left = 3;
        clear_inputs();
        restart();
        continue;
      end

      // --- drive ---
      if (room_test) begin
        stalled_held = stalled && room_queue[RoomStalled].size() != 0 &&
            !has_room(RoomStalled, room_queue[RoomStalled][0]);
        if (stalled_held) held_cycles++;

        // one job of a context at a time, round robin over those with room
        if (!job_valid && cur_job < 0) begin
          for (int step = 1; step <= int'(NumCtx); step++) begin
            int c;
            c = (room_rr + step) % int'(NumCtx);
            if (!job_valid && room_queue[c].size() != 0 && has_room(c, room_queue[c][0])) begin
              next_job = room_queue[c].pop_front();
              job_valid = 1'b1;
              job = job_record(next_job);
              room_rr = c;
            end
          end
        end

        // the other context is done: software catches up on the full ring
        if (stalled && room_queue[RoomFlowing].size() == 0 && cur_job < 0 && !job_valid) begin
          if (room_queue[RoomStalled].size() == 0 || flowed_while_held == 0) begin
            fail($sformatf(
                 "ring of context %0d never held a packet while context %0d ran (%0d held cycles)",
                 RoomStalled,
                 RoomFlowing,
                 held_cycles
                 ));
          end
          $display(
              "ring %0d full after %0d packets with %0d jobs held for %0d cycles; context %0d wrote %0d packets meanwhile",
              RoomStalled, stalled_written, room_queue[RoomStalled].size(), held_cycles,
              RoomFlowing, flowed_while_held);
          stalled = 1'b0;
          stalled_held = 1'b0;
          if (read_pending[RoomStalled]) read_due[RoomStalled] = cycle;
        end
      end
      if (!room_test && !job_valid && next_job < num_jobs && cur_job < 0 &&
          (urand(4) == 0 || just_released || perf_test)) begin
        job_valid = 1'b1;
        job = job_record(next_job);
      end
      if (!room_test && !perf_test && !job_valid && next_job < num_jobs && cur_job >= 0 &&
          urand(8) == 0) begin
        // the next job may wait at the port while this one is packed
        job_valid = 1'b1;
        job = job_record(next_job);
      end
      if (!alloc_valid && cur_job >= 0 && alloc_next < alloc_end && (perf_test || urand(3) != 0))
      begin
        alloc_valid = 1'b1;
        alloc = alloc_record(alloc_next);
      end

      just_released = 1'b0;
      rd_req_ready  = perf_test || urand(4) != 0;
      rd_data_valid = 1'b0;
      if (reads.size() != 0 && cycle >= reads[0].due && (perf_test || urand(10) != 0)) begin
        int j;
        int unsigned beat;
        j = cur_job;
        beat = jobs[j][FImage] + (reads[0].offset >> 5) + reads[0].sent;
        rd_data_valid = 1'b1;
        rd_data.data = coded_mem[beat];
        rd_data.err = 1'b0;
        if (reads[0].sent == 0 && j == error_job && writes_started &&
            reads[0].offset % jobs[j][FStride] >= jobs[j][FTable]) begin
          if (error_armed) $display("read errors injected from cycle %0d in job %0d", cycle, j);
          error_armed = 1'b0;
          error_burst = 1'b1;
        end
        if (error_burst) begin
          for (int w = 0; w < 8; w++) rd_data.data[32*w+:32] = 32'(urand(seed % 2 == 0 ? 4 : 256));
          rd_data.err = 1'b1;
        end
        reads[0].sent++;
        rd_data.last = (reads[0].sent == reads[0].beats);
        if (rd_data.last) begin
          void'(reads.pop_front());
          error_burst = 1'b0;
        end
      end

      wr_req_ready = perf_test || urand(4) != 0;
      wr_data_ready = writes.size() != 0 && (perf_test || urand(5) != 0);
      wr_done = 1'b0;
      if (b_due.size() != 0 && cycle >= b_due[0]) begin
        wr_done = 1'b1;
        void'(b_due.pop_front());
        b_outstanding--;
      end
      done_ready = perf_test || urand(3) != 0;
      err_ready  = perf_test || urand(3) != 0;

      if (room_test && jobs_done == num_jobs && cur_job < 0 && !job_valid) begin
        $display("jobs %0d, ring bytes checked %0d, waits inside pack %0d", jobs_done,
                 ring_bytes_checked, waits_seen);
        $display("TEST PASSED");
        $finish;
      end
      if (perf_test && next_job == num_jobs && cur_job < 0 && !job_valid) begin
        if (perf_over != 0) begin
          fail($sformatf("%0d of %0d jobs took longer than their write beats and %0d round trips:%s",
                         perf_over, jobs_done, RoundTrips, perf_misses));
        end else begin
          $display("TEST PASSED");
          $finish;
        end
      end
      if (!room_test && !perf_test && next_job == num_jobs && cur_job < 0 && !job_valid) begin
        if (waits_seen == 0 && !drain_test) fail("no packet ever waited for ring space");
        if (drain_test) begin
          $display("drain: %0d packets dropped (%0d full, %0d header-only, %0d budget stubs, %0d too large), %0d written while draining",
                   drops_done, drop_kinds[KindFull], drop_kinds[KindHead], drop_kinds[KindStub],
                   drop_kinds[KindLarge], drain_written);
          if (drops_done == 0 || drain_written == 0 || drop_kinds[KindFull] == 0)
            fail("the drain run dropped no full packet or wrote none");
        end
        if (errors_seen != errors_expected)
          fail($sformatf("%0d error entries seen, %0d expected", errors_seen, errors_expected));
        $display("truncated jobs: %0d full, %0d header-only, %0d budget stubs, %0d too large",
                 area_jobs[KindFull], area_jobs[KindHead], area_jobs[KindStub],
                 area_jobs[KindLarge]);
        if (area_jobs[KindFull] == 0 || area_jobs[KindStub] == 0)
          fail("no full packet or budget stub of a job flagged truncated");
        $display("jobs %0d, resets %0d, ring bytes checked %0d, ring waits %0d (%0d cycles)",
                 jobs_done, resets_done, ring_bytes_checked, waits_seen, wait_cycles);
        $display("after the read error: %0d beats padded, %0d dropped", pads_seen, drops_seen);
        $display("cycles %0d, busy cycles per job %0d", cycle, busy_cycles / longint'(jobs_done));
        $display(
            "full packets: %0d groups, %0d bytes, %0d cycles without ring waits (%0d.%02d cycles per group, %0d.%02d bytes per cycle)",
            full_groups, full_bytes, full_cycles, full_cycles / full_groups,
            (100 * full_cycles / full_groups) % 100, full_bytes / full_cycles,
            (100 * full_bytes / full_cycles) % 100);
        $display("TEST PASSED");
        $finish;
      end
    end
  end

endmodule
