// Testbench of ith_vdwt with the strip engine of ith_hdwt and a client-level
// memory model

module tb_vdwt;

  import ith_pkg::*;
  import ith_dwt_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam longint Watchdog = 3_000_000;
  // Clocks from taking a job to its first read request with no strip in
  // progress: the job register, the two clocks of the charge pipeline and the
  // reader's three stages and request queue, with room to spare.
  localparam longint StartSlack = 16;
  localparam longint BurstSlack = 16;
  localparam logic [31:0] Poison = 32'hDEAD_BEEF;
  // V1 rate of the specification, coefficients a clock
  localparam real V1Rate = 2.0;
  // Memory of the top bench's slot runs, and the read bursts a BIP context may
  // have in flight there (the quota of ith_mem)
  localparam int MemLatencyMin = 100;
  localparam int MemLatencyMax = 115;
  localparam int ReadQuota = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic job_valid, job_ready, done_valid, done_ready;
  vdwt_job_t  job;
  vdwt_done_t done;
  logic rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t   rd_req;
  mem_rdata_t rd_data;
  logic wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready, wr_done;
  mem_req_t   wr_req;
  mem_wdata_t wr_data;
  logic ll1_valid, ll1_ready, h2_valid, h2_ready, ll2_valid, ll2_ready, h3_valid, h3_ready;
  strip_beat_t ll1, h2, ll2, h3;
  geom_t [NumCtx-1:0] geom;
  logic [NumCtx-1:0] ctx_enable;
  logic [NumCtx-1:0][7:0] weight;
  logic lending;
  int kind;
  coef_beat_t beat_zero;
  mem_req_t hw_req;
  mem_wdata_t hw_data;
  seg_flushed_t hflushed;
  logic hin_ready, hflushed_valid, hw_req_valid, hw_data_valid;

  assign beat_zero = '0;

  ith_vdwt #(
      .NumCtx(NumCtx)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctx_enable_i   (ctx_enable),
      .weight_i       (weight),
      .share_lending_i(lending),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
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

  ith_hdwt #(
      .NumCtx(NumCtx)
  ) u_strip (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .geom_i             (geom),
      .in_valid_i         (1'b0),
      .in_ready_o         (hin_ready),
      .in_i               (beat_zero),
      .seg_flushed_valid_o(hflushed_valid),
      .seg_flushed_ready_i(1'b1),
      .seg_flushed_o      (hflushed),
      .wr_req_valid_o     (hw_req_valid),
      .wr_req_ready_i     (1'b1),
      .wr_req_o           (hw_req),
      .wr_data_valid_o    (hw_data_valid),
      .wr_data_ready_i    (1'b1),
      .wr_data_o          (hw_data),
      .wr_done_i          (1'b0),
      .wr_err_i           (1'b0),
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

  // stimulus and expected values
  `include "tb_dwt_vectors.svh"

  typedef struct {
    vdwt_job_t job;
    int seg;
    int lines;
  } job_rec_t;

  typedef struct {
    int nwords;
    logic [31:0] words[int];
  } exp_t;

  job_rec_t jobs[NumCtx][$];
  exp_t exps[NumCtx][$];
  // job k of a context is offered its delay plus k periods into the run at the
  // earliest
  int period[NumCtx];
  int delay[NumCtx];
  logic [31:0] segbuf[longint];
  string dir;
  int seed;

  function automatic longint key(int store, int ctx, int slot, int off);
    return (longint'(store) << 44) | (longint'(ctx) << 40) | (longint'(slot) << 36) | longint'(off);
  endfunction

  // the segment buffer image is kept per segment, as runs reuse slots
  function automatic longint seg_key(int ctx, int s, int off);
    return (longint'(ctx) << 56) | (longint'(s) << 40) | longint'(off);
  endfunction

  task automatic load_run(input int r);
    int fd, code, n, c, w8m1, nbm1, lxy, wt, en, lend, per, del;
    string tag;
    for (int i = 0; i < int'(NumCtx); i++) begin
      jobs[i].delete();
      exps[i].delete();
    end
    segbuf.delete();
    fd = $fopen($sformatf("%s/run%0d.cfg", dir, r), "r");
    if (fd == 0) $fatal(1, "cannot open run%0d.cfg", r);
    code = $fscanf(fd, "%d %d", kind, lend);
    lending = lend[0];
    for (int i = 0; i < int'(NumCtx); i++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d", c, w8m1, nbm1, lxy, wt, en, per, del);
      if (code != 8) $fatal(1, "run%0d.cfg: bad context line", r);
      geom[c] = make_geom(w8m1, nbm1, lxy);
      weight[c] = 8'(wt);
      ctx_enable[c] = en[0];
      period[c] = per;
      delay[c] = del;
    end
    $fclose(fd);
    fd   = $fopen($sformatf("%s/run%0d.jobs", dir, r), "r");
    code = $fscanf(fd, "%d", n);
    for (int i = 0; i < n; i++) begin
      int ctx, s, h;
      job_rec_t jr;
      jr.job = read_job(fd, ctx, s, h);
      jr.job.geom = geom[ctx];
      jr.seg = s;
      jr.lines = h;
      jobs[ctx].push_back(jr);
    end
    $fclose(fd);
    fd = $fopen($sformatf("%s/run%0d.seg", dir, r), "r");
    forever begin
      int ctx, s, slot, nw, off;
      logic [31:0] val;
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      code = $fscanf(fd, "%d %d %d %d", ctx, s, slot, nw);
      for (int i = 0; i < nw; i++) begin
        code = $fscanf(fd, "%h %h", off, val);
        segbuf[seg_key(ctx, s, off)] = val;
      end
    end
    $fclose(fd);
    fd = $fopen($sformatf("%s/run%0d.exp", dir, r), "r");
    begin
      int ji[NumCtx];
      for (int i = 0; i < int'(NumCtx); i++) ji[i] = 0;
      // expected blocks come in job order of the jobs file
      for (int c2 = 0; c2 < int'(NumCtx); c2++) begin
        for (int k = 0; k < jobs[c2].size(); k++) begin
          exp_t e;
          int nw, off;
          logic [31:0] val;
          code = $fscanf(fd, "%s %d", tag, nw);
          e.nwords = nw;
          for (int i = 0; i < nw; i++) begin
            code = $fscanf(fd, "%h %h", off, val);
            e.words[off] = val;
          end
          exps[c2].push_back(e);
        end
      end
    end
    $fclose(fd);
  endtask

  task automatic peek_kind(input int r);
    int fd, code, lend;
    fd = $fopen($sformatf("%s/run%0d.cfg", dir, r), "r");
    if (fd == 0) $fatal(1, "cannot open run%0d.cfg", r);
    code = $fscanf(fd, "%d %d", kind, lend);
    $fclose(fd);
  endtask

  // memory model
  typedef struct {
    int ctx;
    int slot;
    int offset;
    int beats;
    int got;
  } burst_t;

  typedef struct {
    longint due;
    int ctx;
    mem_rdata_t beat;
  } rbeat_t;

  typedef struct {
    longint due;
    int ctx;
  } done_t;

  logic [31:0] coef[longint];
  int coef_count[NumCtx];
  burst_t wbursts[$];
  rbeat_t rbeats[$];
  done_t dones[$];
  int pending[NumCtx];
  int next_job[NumCtx];
  int done_cnt[NumCtx];
  int cur;
  longint cycle;
  bit gaps;
  bit failed;
  longint first_job, last_done;
  longint ctx_done_at[NumCtx];
  longint play_start;
  longint coefs_done;

  // clocks from taking a job of a context with a period to its first read
  // request
  longint taken_at[NumCtx];
  bit start_wait[NumCtx];
  longint start_max[NumCtx];
  int start_late[NumCtx];

  // coefficients read from the segment buffer, and the clocks from the first
  // read request to the last
  longint coefs_read, first_read, last_read;

  // Read time of a job: from its first read request to its last beat back,
  // when the job could give its segment-buffer slot back. With slow_reads
  // memory answers in MemLatencyMin to MemLatencyMax clocks and takes at most
  // ReadQuota bursts at a time.
  bit slow_reads;
  int reads_in_flight;
  longint job_first_read[NumCtx], job_last_beat[NumCtx];
  int read_misses;

  // Clocks from the first V1 operation of a run to its last. V1 takes one band
  // pair of one column a clock, so at two coefficients a clock it never idles
  // in between. This looks inside the design.
  longint clocks, v1_first, v1_last;
  always @(posedge clk) begin
    clocks = clocks + 1;
    if (rst_n && dut.feed) begin
      if (v1_first < 0) v1_first = clocks;
      v1_last = clocks;
    end
  end

  // Strip starts of a run as context and clock from the run's start. This looks
  // inside the design.
  typedef struct {
    int ctx;
    longint at;
  } strip_start_t;
  strip_start_t strip_starts[$];

  always @(posedge clk) begin
    if (rst_n && dut.start) begin
      strip_start_t st;
      st.ctx = int'(dut.pick);
      st.at  = cycle - play_start;
      strip_starts.push_back(st);
    end
  end

  // Group rows of the group buffers that hold words, per context: a row holds
  // words from its first counted word until it has left for the store. This
  // looks inside the design and only feeds the printed figure.
  int rows_held_max[NumCtx];

  task automatic count_rows_held();
    for (int c = 0; c < int'(NumCtx); c++) begin
      int held;
      held = 0;
      for (int r = 0; r < 4; r++) begin
        for (int g = 0; g < 8; g++) held += (dut.row_cnt_q[c][r][g] != '0);
      end
      if (held > rows_held_max[c]) rows_held_max[c] = held;
    end
  endtask

  // vdwt cycles of each context while every context with work is backlogged:
  // a read beat holds V1 for one clock per band pair of every position in it
  longint share_cycles[NumCtx];
  longint window_start, window_end;

  function automatic int job_bands(input int c);
    int left;
    left = int'(geom[c].nb_m1) + 1 - 8 * int'(jobs[c][next_job[c]-1].job.band_blk);
    if (left > 8) left = 8;
    return left;
  endfunction

  function automatic int job_pairs(input int c);
    return (job_bands(c) + 1) / 2;
  endfunction

  // positions of a strip row in one read beat: 8 over the bands a row keeps
  function automatic int beat_positions(input int c);
    int nb;
    nb = int'(geom[c].nb_m1) + 1;
    if (nb >= 5) return 1;
    if (nb >= 3) return 2;
    return 8 / nb;
  endfunction

  function automatic bit all_started();
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (jobs[i].size() > 0 && next_job[i] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit any_last_issued();
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (jobs[i].size() > 0 && next_job[i] == jobs[i].size()) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A context whose bucket is zero or more when its job comes waits at most for
  // one strip of every other context, 8 Hc P cycles each, before its own starts.
  function automatic longint start_bound(input int c);
    longint bound;
    bound = StartSlack;
    for (int j = 0; j < int'(NumCtx); j++) begin
      int strip, bands;
      if (j == c || jobs[j].size() == 0) continue;
      bands = int'(geom[j].nb_m1) + 1;
      if (bands > 8) bands = 8;
      strip = 0;
      foreach (jobs[j][k]) begin
        int cost;
        cost = 8 * ((jobs[j][k].lines + 7) / 8 * 8) * ((bands + 1) / 2);
        if (cost > strip) strip = cost;
      end
      bound += strip;
    end
    return bound;
  endfunction

  task automatic fail(input string msg);
    if (failed) return;
    $display("TEST FAILED: %s", msg);
    failed = 1'b1;
    $finish;
  endtask

  task automatic reset_model();
    coef.delete();
    wbursts.delete();
    rbeats.delete();
    dones.delete();
    for (int i = 0; i < int'(NumCtx); i++) begin
      pending[i] = 0;
      next_job[i] = 0;
      done_cnt[i] = 0;
      coef_count[i] = 0;
      job_first_read[i] = -1;
      job_last_beat[i] = -1;
    end
    reads_in_flight = 0;
    cur = -1;
  endtask

  function automatic bit run_done();
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (done_cnt[i] != jobs[i].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_job(input int c);
    job_rec_t jr;
    exp_t e;
    int nmem;
    jr = jobs[c][done_cnt[c]];
    e  = exps[c][done_cnt[c]];
    if (done.ctx != jr.job.ctx || done.epoch != jr.job.epoch ||
        done.coef_slot != jr.job.coef_slot || done.band_blk != jr.job.band_blk ||
        done.last_blk != jr.job.last_blk) begin
      fail($sformatf("done record %p, expected the job %p", done, jr.job));
    end
    if (pending[c] != 0) fail($sformatf("ctx %0d done with %0d writes pending", c, pending[c]));
    foreach (e.words[off]) begin
      longint kk;
      kk = key(1, c, int'(jr.job.coef_slot), off);
      if (!coef.exists(kk)) begin
        fail($sformatf(
             "ctx %0d seg %0d bb %0d (W %0d NB %0d Lxy %0d H %0d %s) offset 0x%0h never written",
             c,
             jr.seg,
             jr.job.band_blk,
             (geom[c].w8_m1 + 1) * 8,
             geom[c].nb_m1 + 1,
             geom[c].lxy,
             jr.lines,
             jr.job.filter == FILTER_97 ? "9/7" : "5/3",
             off
             ));
      end else if (coef[kk] !== e.words[off]) begin
        fail($sformatf(
             "ctx %0d seg %0d bb %0d (W %0d NB %0d Lxy %0d H %0d %s) offset 0x%0h (group %0d index %0d y %0d x %0d): expected %08h seen %08h",
             c,
             jr.seg,
             jr.job.band_blk,
             (geom[c].w8_m1 + 1) * 8,
             geom[c].nb_m1 + 1,
             geom[c].lxy,
             jr.lines,
             jr.job.filter == FILTER_97 ? "9/7" : "5/3",
             off,
             off / (256 * (geom[c].nb_m1 + 1)),
             (off / 256) % (geom[c].nb_m1 + 1),
             (off / 32) % 8,
             (off / 4) % 8,
             e.words[off],
             coef[kk]
             ));
      end
    end
    if (coef_count[c] != e.nwords)
      fail($sformatf("ctx %0d: %0d words written, expected %0d", c, coef_count[c], e.nwords));
    coef_count[c] = 0;
    foreach (e.words[off]) coef.delete(key(1, c, int'(jr.job.coef_slot), off));
  endtask

  int rd_lat;
  bit high_first;

  // A job's reads must keep V1 at its rate: they may take its V1 cycles,
  // 8 Hc P a strip, and two memory round trips.
  task automatic check_read_time(input int c);
    job_rec_t jr;
    longint span, v1_cycles, bound;
    int bands;
    jr = jobs[c][done_cnt[c]];
    bands = int'(geom[c].nb_m1) + 1 - 8 * int'(jr.job.band_blk);
    if (bands > 8) bands = 8;
    v1_cycles = longint'(geom[c].w8_m1 + 1) * 8 * ((jr.lines + 7) / 8 * 8) * ((bands + 1) / 2);
    bound = v1_cycles + 2 * MemLatencyMax;
    span = job_last_beat[c] - job_first_read[c] + 1;
    $display("%sctx %0d seg %0d (W %0d NB %0d Lxy %0d H %0d): reads took %0d clocks, bound %0d",
             span > bound ? "READ MISS: " : "", c, jr.seg, (geom[c].w8_m1 + 1) * 8,
             geom[c].nb_m1 + 1, geom[c].lxy, jr.lines, span, bound);
    if (span > bound) read_misses++;
    job_first_read[c] = -1;
  endtask

  task automatic env_step();
    // jobs
    if (job_valid && job_ready) begin
      if (first_job < 0) first_job = cycle;
      taken_at[cur]   = cycle;
      start_wait[cur] = 1'b1;
      next_job[cur]++;
      cur = -1;
    end
    if (!job_valid || job_ready) begin
      int cand[$];
      job_valid <= 1'b0;
      // jobs of a context wait for the done of the one before, as sched sends
      // them, except in the back-to-back runs
      for (int i = 0; i < int'(NumCtx); i++) begin
        if (next_job[i] < jobs[i].size() && (next_job[i] == done_cnt[i] || kind == 6) &&
            cycle - play_start >= longint'(delay[i]) + longint'(next_job[i]) * period[i]) begin
          cand.push_back(i);
        end
      end
      if (cand.size() > 0 && !(gaps && $urandom_range(0, 99) < 30)) begin
        // The order and burst runs offer jobs lowest context first, so that both
        // runs of a pair play alike, or highest first where the burst test asks.
        if (high_first) cur = cand[$];
        else if (kind >= 9) cur = cand[0];
        else cur = cand[$urandom_range(0, cand.size()-1)];
        job_valid <= 1'b1;
        job <= jobs[cur][next_job[cur]].job;
      end
    end

    // share window
    if (window_start < 0 && all_started()) window_start = cycle;
    if (window_start >= 0 && window_end < 0 && any_last_issued()) window_end = cycle;

    // reads: data in issue order after a random latency, no backpressure
    if (rd_req_valid && rd_req_ready) begin
      longint due;
      if (window_start >= 0 && window_end < 0) begin
        share_cycles[rd_req.ctx] += longint'(rd_req.beats_m1 + 1) *
            beat_positions(int'(rd_req.ctx)) * job_pairs(int'(rd_req.ctx));
      end
      if (first_read < 0) first_read = cycle;
      last_read = cycle;
      if (job_first_read[rd_req.ctx] < 0) job_first_read[rd_req.ctx] = cycle;
      reads_in_flight++;
      if (start_wait[rd_req.ctx]) begin
        int c;
        longint wait_clocks, bound;
        c = int'(rd_req.ctx);
        wait_clocks = cycle - taken_at[c];
        bound = start_bound(c);
        start_wait[c] = 1'b0;
        if (wait_clocks > start_max[c]) start_max[c] = wait_clocks;
        if (period[c] != 0 && wait_clocks > bound) begin
          $display("ctx %0d job %0d: first read %0d clocks after the job was taken, bound %0d", c,
                   next_job[c] - 1, wait_clocks, bound);
          start_late[c]++;
        end
      end
      coefs_read += longint'(rd_req.beats_m1 + 1) * beat_positions(
          int'(rd_req.ctx)
      ) * job_bands(
          int'(rd_req.ctx)
      );
      if (rd_req.store != STORE_SEGBUF) fail("read of a store other than STORE_SEGBUF");
      // aligned to its length rounded up to a power of two
      if (rd_req.offset % (32 << $clog2(int'(rd_req.beats_m1) + 1)) != 0) begin
        fail($sformatf("unaligned read of %0d beats at 0x%0h", rd_req.beats_m1 + 1, rd_req.offset));
      end
      if (next_job[rd_req.ctx] == 0 ||
          rd_req.slot != jobs[rd_req.ctx][next_job[rd_req.ctx]-1].job.seg_slot) begin
        fail($sformatf("ctx %0d read of a segment buffer slot it holds no job for", rd_req.ctx));
      end
      if (slow_reads) due = cycle + $urandom_range(MemLatencyMin, MemLatencyMax);
      else due = cycle + (gaps ? $urandom_range(2, rd_lat) : 2);
      if (rbeats.size() > 0 && rbeats[$].due >= due) due = rbeats[$].due + 1;
      for (int b = 0; b <= int'(rd_req.beats_m1); b++) begin
        rbeat_t rb;
        rb.due = due + b;
        rb.ctx = int'(rd_req.ctx);
        rb.beat = '0;
        rb.beat.last = (b == int'(rd_req.beats_m1));
        for (int i = 0; i < 8; i++) begin
          longint kk;
          kk = seg_key(
              int'(rd_req.ctx),
              jobs[rd_req.ctx][next_job[rd_req.ctx]-1].seg,
              int'(rd_req.offset) + b * 32 + i * 4
          );
          if (!segbuf.exists(kk)) begin
            fail($sformatf(
                 "read of an unwritten segment buffer word: ctx %0d slot %0d offset 0x%0h",
                 rd_req.ctx,
                 rd_req.slot,
                 int'(rd_req.offset) + b * 32 + i * 4
                 ));
          end
          rb.beat.data[i*32+:32] = segbuf.exists(kk) ? segbuf[kk] : Poison;
        end
        rbeats.push_back(rb);
      end
    end
    rd_data_valid <= 1'b0;
    rd_data <= 'x;
    if (rbeats.size() > 0 && rbeats[0].due <= cycle) begin
      rd_data_valid <= 1'b1;
      rd_data <= rbeats[0].beat;
      job_last_beat[rbeats[0].ctx] = cycle;
      if (rbeats[0].beat.last) reads_in_flight--;
      void'(rbeats.pop_front());
    end
    if (slow_reads) rd_req_ready <= reads_in_flight < ReadQuota;
    else rd_req_ready <= !gaps || ($urandom_range(0, 99) < 70);

    // writes
    if (wr_req_valid && wr_req_ready) begin
      burst_t br;
      if (wr_req.store != STORE_COEF) fail("write to a store other than STORE_COEF");
      if (wr_req.beats_m1 != 3'd7) fail("coefficient burst not 8 beats");
      if (wr_req.offset % 256 != 0) fail($sformatf("unaligned burst at 0x%0h", wr_req.offset));
      br.ctx = wr_req.ctx;
      br.slot = wr_req.slot;
      br.offset = wr_req.offset;
      br.beats = 8;
      br.got = 0;
      wbursts.push_back(br);
      pending[br.ctx]++;
    end
    if (wr_data_valid && wr_data_ready) begin
      if (wbursts.size() == 0) fail("write data with no accepted request");
      else begin
        burst_t br;
        br = wbursts[0];
        if (wr_data.strb !== '1) fail("write strobes not all ones");
        for (int i = 0; i < 8; i++) begin
          longint kk;
          kk = key(1, br.ctx, br.slot, br.offset + br.got * 32 + i * 4);
          if (coef.exists(kk))
            fail($sformatf("coefficient word 0x%0h written twice", br.offset + br.got * 32 + i * 4
                 ));
          coef[kk] = wr_data.data[i*32+:32];
          coef_count[br.ctx]++;
        end
        br.got++;
        if (wr_data.last !== (br.got == br.beats)) fail("write last flag misplaced");
        if (br.got == br.beats) begin
          done_t d;
          void'(wbursts.pop_front());
          d.due = cycle + (gaps ? $urandom_range(1, 80) : 1);
          if (dones.size() > 0 && dones[$].due > d.due) d.due = dones[$].due;
          d.ctx = br.ctx;
          dones.push_back(d);
        end else begin
          wbursts[0] = br;
        end
      end
    end
    wr_done <= 1'b0;
    if (dones.size() > 0 && dones[0].due <= cycle) begin
      wr_done <= 1'b1;
      pending[dones[0].ctx]--;
      void'(dones.pop_front());
    end
    wr_req_ready  <= !gaps || ($urandom_range(0, 99) < 70);
    wr_data_ready <= !gaps || ($urandom_range(0, 99) < 70);

    // job completions
    if (done_valid && done_ready) begin
      int c;
      c = int'(done.ctx);
      if (done_cnt[c] >= jobs[c].size() || done_cnt[c] >= next_job[c] ||
          (kind != 6 && next_job[c] != done_cnt[c] + 1)) begin
        fail($sformatf("unexpected done of ctx %0d", c));
      end else begin
        check_job(c);
        if (slow_reads) check_read_time(c);
        coefs_done += 64 * (((jobs[c][done_cnt[c]].lines + 7) / 8) * (geom[c].w8_m1 + 1)) *
            ((geom[c].nb_m1 + 1 - 8 * int'(done.band_blk)) >= 8 ? 8 :
             (geom[c].nb_m1 + 1 - 8 * int'(done.band_blk)));
        done_cnt[c]++;
        last_done = cycle;
        ctx_done_at[c] = cycle - play_start;
      end
    end
    done_ready <= !gaps || ($urandom_range(0, 99) < 60);
  endtask

  task automatic play(input int r, input bit with_gaps, input longint stop_after);
    longint start;
    load_run(r);
    reset_model();
    gaps = with_gaps;
    first_job = -1;
    play_start = cycle;
    for (int i = 0; i < int'(NumCtx); i++) begin
      ctx_done_at[i] = 0;
      share_cycles[i] = 0;
      start_wait[i] = 1'b0;
      start_max[i] = 0;
      start_late[i] = 0;
    end
    window_start = -1;
    window_end = -1;
    v1_first = -1;
    v1_last = -1;
    last_done = -1;
    coefs_done = 0;
    coefs_read = 0;
    first_read = -1;
    last_read = -1;
    for (int i = 0; i < int'(NumCtx); i++) rows_held_max[i] = 0;
    strip_starts.delete();
    start = cycle;
    while (!run_done()) begin
      @(posedge clk);
      cycle++;
      env_step();
      count_rows_held();
      if (stop_after > 0 && cycle - start >= stop_after) break;
      if (cycle - start > Watchdog) begin
        for (int i = 0; i < int'(NumCtx); i++) begin
          $display("ctx %0d: %0d of %0d jobs issued, %0d done", i, next_job[i], jobs[i].size(),
                   done_cnt[i]);
        end
        $fatal(1, "TEST FAILED: watchdog after %0d cycles in run %0d", Watchdog, r);
      end
    end
  endtask

  task automatic apply_reset(input int len);
    rst_n <= 1'b0;
    job_valid <= 1'b0;
    rd_data_valid <= 1'b0;
    wr_done <= 1'b0;
    repeat (len) begin
      @(posedge clk);
      cycle++;
    end
    reset_model();
    rst_n <= 1'b1;
  endtask

  // no port takes a transfer while in reset
  always @(posedge clk) begin
    if (!rst_n && (job_ready || done_valid || rd_req_valid || wr_req_valid || wr_data_valid ||
                   ll1_ready || h2_ready || ll2_ready || h3_ready)) begin
      fail("a port is active while rst_ni is asserted");
    end
  end

  // Shares are checked against w / S of the enabled contexts, within 5% of
  // the share. A lone context is held to its share in strict mode and must get
  // nine tenths of the window in lending mode. Beside a context that sends a
  // job a period, a backlogged context must still draw its share of the window,
  // and every strip of the periodic context must start within its bound.
  task automatic check_share(input int r);
    int sum_w;
    longint total, span;
    sum_w = 0;
    total = 0;
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (ctx_enable[i]) sum_w += int'(weight[i]);
      total += share_cycles[i];
    end
    span = window_end - window_start;
    if (window_end < 0 || span <= 0 || total == 0) fail($sformatf("run %0d: no share window", r));
    for (int i = 0; i < int'(NumCtx); i++) begin
      real want, seen;
      string mode;
      if (jobs[i].size() == 0) continue;
      if (lending) mode = "lending";
      else mode = "strict";
      want = real'(weight[i]) / real'(sum_w);
      if (kind == 3) seen = real'(share_cycles[i]) / real'(total);
      else seen = real'(share_cycles[i]) / real'(span);
      $display(
          "run %0d (%s): ctx %0d weight %0d, %0d vdwt cycles of %0d (window %0d clocks), share %0.4f, weight share %0.4f",
          r, mode, i, weight[i], share_cycles[i], total, span, seen, want);
      if (kind == 3 && (seen > want * 1.05 || seen < want * 0.95)) begin
        fail($sformatf("run %0d: ctx %0d share %0.4f, not within 5%% of %0.4f", r, i, seen, want));
      end
      if (kind == 4 && seen > want * 1.05) begin
        fail($sformatf("run %0d: lone ctx %0d drew %0.4f, above its share %0.4f", r, i, seen, want
             ));
      end
      if (kind == 5 && seen < 0.9) begin
        fail($sformatf("run %0d: lone ctx %0d drew %0.4f in lending mode", r, i, seen));
      end
      if (kind == 7 && period[i] == 0 && (seen > want * 1.05 || seen < want * 0.95)) begin
        fail($sformatf(
             "run %0d: backlogged ctx %0d share %0.4f, not within 5%% of %0.4f", r, i, seen, want));
      end
    end
    if (kind != 7) return;
    for (int i = 0; i < int'(NumCtx); i++) begin
      longint bound;
      if (period[i] == 0 || jobs[i].size() == 0) continue;
      bound = start_bound(i);
      $display(
          "run %0d: ctx %0d, %0d jobs every %0d clocks, first read at most %0d clocks after taking a job, bound %0d",
          r, i, jobs[i].size(), period[i], start_max[i], bound);
      if (start_late[i] != 0) begin
        fail($sformatf(
             "run %0d: ctx %0d: %0d of %0d strips started later than %0d clocks",
             r,
             i,
             start_late[i],
             jobs[i].size(),
             bound
             ));
      end
    end
  endtask

  // The V1 rate over a run must reach the specification's two coefficients a
  // clock. A miss is counted, and the bench goes on to print the other runs.
  int rate_misses;

  task automatic check_v1_rate(input int r);
    longint span;
    real rate;
    span = v1_last - v1_first + 1;
    rate = real'(coefs_done) / real'(span);
    $display(
        "run %0d: V1 %0d coefficients from its first operation to its last, %0d clocks, %0.4f coefficients per clock",
        r, coefs_done, span, rate);
    if (rate < V1Rate) begin
      $display(
          "RATE MISS: run %0d: V1 at %0.4f coefficients per clock, below %0.1f (%0d idle clocks)",
          r, rate, V1Rate, span - coefs_done / 2);
      rate_misses++;
    end
  endtask

  initial begin
    int nruns, fd, code;
    bit jobs_test, read_test, order_test, burst_test;
    rst_n = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failed = 1'b0;
    cycle = 0;
    job_valid = 1'b0;
    job = '0;
    rd_req_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    wr_done = 1'b0;
    done_ready = 1'b0;
    geom = '0;
    ctx_enable = '0;
    weight = '0;
    lending = 1'b0;
    rd_lat = 120;
    fd = $fopen($sformatf("%s/runs.txt", dir), "r");
    code = $fscanf(fd, "%d", nruns);
    $fclose(fd);
    rate_misses = 0;
    high_first = 1'b0;
    jobs_test = $test$plusargs("test=jobs_back_to_back");
    burst_test = $test$plusargs("test=isolation_burst");
    read_test = $test$plusargs("test=segment_read_nb2");
    order_test = $test$plusargs("test=order_history_free");
    slow_reads = 1'b0;
    read_misses = 0;
    clocks = 0;

    // one context's jobs back to back
    if (jobs_test) begin
      int played;
      played = 0;
      repeat (3) @(posedge clk);
      for (int r = 1; r < nruns; r++) begin
        peek_kind(r);
        if (kind != 6) continue;
        apply_reset(2);
        play(r, 1'b0, 0);
        $display(
            "run %0d: 1 context, W %0d NB %0d Lxy %0d, %0d jobs back to back, %0d coefficients in %0d clocks, %0.3f coefficients per clock",
            r, (geom[0].w8_m1 + 1) * 8, geom[0].nb_m1 + 1, geom[0].lxy, jobs[0].size(), coefs_done,
            last_done - first_job + 1, real'(coefs_done) / real'(last_done - first_job + 1));
        check_v1_rate(r);
        played++;
      end
      if (played == 0) fail("no back-to-back run in runs.txt");
      if (rate_misses != 0)
        fail($sformatf("%0d of %0d runs below the V1 rate", rate_misses, played));
      if (!failed) $display("TEST PASSED");
      $finish;
    end

    // segments of W 16 and NB 2 at the memory latency of the top
    if (read_test) begin
      int played, jobs_played;
      played = 0;
      jobs_played = 0;
      slow_reads = 1'b1;
      repeat (3) @(posedge clk);
      for (int r = 1; r < nruns; r++) begin
        peek_kind(r);
        if (kind != 8) continue;
        apply_reset(2);
        play(r, 1'b0, 0);
        played++;
        jobs_played += jobs[0].size();
      end
      if (played == 0) fail("no read time run in runs.txt");
      if (read_misses != 0)
        fail($sformatf("%0d of %0d jobs read slower than V1 takes them", read_misses, jobs_played));
      if (!failed) $display("TEST PASSED");
      $finish;
    end

    // Strips of contexts 0 and 2 after two histories: the order runs differ only
    // in the context whose strip is being read when 2 and then 0 take their
    // jobs, so every strip of 0 and 2 must start in the same clock in both. Jobs
    // taken during the same strip are served lowest context first.
    if (order_test) begin
      strip_start_t first[$], starts[$];
      int played;
      played = 0;
      repeat (3) @(posedge clk);
      for (int r = 1; r < nruns; r++) begin
        peek_kind(r);
        if (kind != 9) continue;
        apply_reset(2);
        play(r, 1'b0, 0);
        starts.delete();
        foreach (strip_starts[k]) begin
          if (strip_starts[k].ctx == 0 || strip_starts[k].ctx == 2)
            starts.push_back(strip_starts[k]);
        end
        foreach (strip_starts[k]) begin
          $display("run %0d: strip %0d of ctx %0d starts at %0d", r, k, strip_starts[k].ctx,
                   strip_starts[k].at);
        end
        if (played == 0) begin
          first = starts;
        end else if (starts.size() != first.size()) begin
          fail($sformatf(
               "run %0d: %0d strips of contexts 0 and 2, %0d in the first order run",
               r,
               starts.size(),
               first.size()
               ));
        end else begin
          foreach (starts[k]) begin
            if (starts[k].ctx != first[k].ctx || starts[k].at != first[k].at) begin
              fail($sformatf(
                   "run %0d: strip %0d of contexts 0 and 2 is ctx %0d at %0d, ctx %0d at %0d in the first order run",
                   r,
                   k,
                   starts[k].ctx,
                   starts[k].at,
                   first[k].ctx,
                   first[k].at
                   ));
            end
          end
        end
        played++;
      end
      if (played < 2) fail("fewer than two order runs in runs.txt");
      if (first.size() == 0 || first[0].ctx != 0)
        fail("the first strip of contexts 0 and 2 is not context 0's");
      if (!failed) $display("TEST PASSED");
      $finish;
    end

    // Strips of contexts 0, 2 and 3 beside a context that loses a segment, with
    // the jobs of each burst offered in the other order. A strip may start a
    // few clocks later than in the first run, because its job can be offered
    // up to three clocks later, but never a strip later.
    if (burst_test) begin
      strip_start_t first[$], starts[$];
      int played;
      played = 0;
      repeat (3) @(posedge clk);
      for (int r = 1; r < nruns; r++) begin
        peek_kind(r);
        if (kind != 10) continue;
        apply_reset(2);
        high_first = (played != 0);
        play(r, 1'b0, 0);
        high_first = 1'b0;
        starts.delete();
        foreach (strip_starts[k]) begin
          $display("run %0d: strip %0d of ctx %0d starts at %0d", r, k, strip_starts[k].ctx,
                   strip_starts[k].at);
          if (strip_starts[k].ctx != 1) starts.push_back(strip_starts[k]);
        end
        if (played == 0) begin
          first = starts;
        end else begin
          for (int c = 0; c < int'(NumCtx); c++) begin
            longint reference[$], measured[$];
            if (c == 1) continue;
            foreach (first[k]) if (first[k].ctx == c) reference.push_back(first[k].at);
            foreach (starts[k]) if (starts[k].ctx == c) measured.push_back(starts[k].at);
            if (reference.size() != measured.size()) begin
              fail($sformatf(
                   "run %0d: ctx %0d has %0d strips, %0d in the first run",
                   r,
                   c,
                   measured.size(),
                   reference.size()
                   ));
              continue;
            end
            foreach (measured[k]) begin
              if (measured[k] > reference[k] + BurstSlack) begin
                fail($sformatf(
                     "run %0d: strip %0d of ctx %0d starts at %0d, %0d clocks after the first run",
                     r,
                     k,
                     c,
                     measured[k],
                     measured[k] - reference[k]
                     ));
              end
            end
          end
        end
        played++;
      end
      if (played < 2) fail("fewer than two burst runs in runs.txt");
      if (!failed) $display("TEST PASSED");
      $finish;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // reset in mid-traffic, then the same run from its start
    play(0, 1'b1, longint'($urandom_range(3000, 9000)));
    apply_reset(3);
    play(0, 1'b1, 0);
    $display("run 0 passed after a reset in mid-traffic");

    for (int r = 1; r < nruns; r++) begin
      bit timed;
      peek_kind(r);
      if (kind == 6 || kind >= 8) continue;
      apply_reset(2);
      timed = (kind != 0);
      play(r, !timed, 0);
      if (kind >= 3) begin
        check_share(r);
      end else if (kind == 1) begin
        int active;
        active = 0;
        for (int i = 0; i < int'(NumCtx); i++) active += (jobs[i].size() > 0);
        $display(
            "run %0d: %0d context(s), W %0d NB %0d Lxy %0d %s, %0d coefficients in %0d clocks, %0.3f coefficients per clock; read %0.3f per clock over %0d clocks; at most %0d of 32 group rows held by context 0",
            r, active, (geom[0].w8_m1 + 1) * 8, geom[0].nb_m1 + 1, geom[0].lxy,
            jobs[0][0].job.filter == FILTER_97 ? "9/7" : "5/3", coefs_done,
            last_done - first_job + 1, real'(coefs_done) / real'(last_done - first_job + 1),
            real'(coefs_read) / real'(last_read - first_read + 1), last_read - first_read + 1,
            rows_held_max[0]);
        check_v1_rate(r);
      end else if (kind == 2) begin
        // the small contexts must not wait for the wide band block
        $display("run %0d: W 256 job done at %0d, small contexts done at %0d and %0d", r,
                 ctx_done_at[0], ctx_done_at[1], ctx_done_at[3]);
        if (ctx_done_at[1] > ctx_done_at[0] / 2 || ctx_done_at[3] > ctx_done_at[0] / 2) begin
          fail("small contexts waited for the wide band block");
        end
      end else begin
        $display("run %0d passed", r);
      end
    end
    if (rate_misses != 0) fail($sformatf("%0d rate runs below the V1 rate", rate_misses));
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
