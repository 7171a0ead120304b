// Testbench of ith_hdwt and ith_vdwt together: the line engine fills the
// segment buffer of a client-level memory model, every flushed segment becomes
// vdwt jobs, and the strip engine of the same ith_hdwt serves vdwt meanwhile.

module tb_dwt;

  import ith_pkg::*;
  import ith_dwt_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam longint Watchdog = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  geom_t [NumCtx-1:0] geom;
  logic in_valid, in_ready, flushed_valid, flushed_ready;
  coef_beat_t   in_beat;
  seg_flushed_t flushed;
  logic hw_req_valid, hw_req_ready, hw_data_valid, hw_data_ready, hw_done;
  mem_req_t   hw_req;
  mem_wdata_t hw_data;
  logic job_valid, job_ready, done_valid, done_ready;
  vdwt_job_t  job;
  vdwt_done_t done;
  logic rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t   rd_req;
  mem_rdata_t rd_data;
  logic vw_req_valid, vw_req_ready, vw_data_valid, vw_data_ready, vw_done;
  mem_req_t   vw_req;
  mem_wdata_t vw_data;
  logic ll1_valid, ll1_ready, h2_valid, h2_ready, ll2_valid, ll2_ready, h3_valid, h3_ready;
  strip_beat_t ll1, h2, ll2, h3;

  ith_hdwt #(
      .NumCtx(NumCtx)
  ) u_hdwt (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .geom_i             (geom),
      .in_valid_i         (in_valid),
      .in_ready_o         (in_ready),
      .in_i               (in_beat),
      .seg_flushed_valid_o(flushed_valid),
      .seg_flushed_ready_i(flushed_ready),
      .seg_flushed_o      (flushed),
      .wr_req_valid_o     (hw_req_valid),
      .wr_req_ready_i     (hw_req_ready),
      .wr_req_o           (hw_req),
      .wr_data_valid_o    (hw_data_valid),
      .wr_data_ready_i    (hw_data_ready),
      .wr_data_o          (hw_data),
      .wr_done_i          (hw_done),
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

  ith_vdwt #(
      .NumCtx(NumCtx)
  ) u_vdwt (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctx_enable_i   ('1),
      .weight_i       ({NumCtx{8'd1}}),
      .share_lending_i(1'b1),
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
      .wr_req_valid_o (vw_req_valid),
      .wr_req_ready_i (vw_req_ready),
      .wr_req_o       (vw_req),
      .wr_data_valid_o(vw_data_valid),
      .wr_data_ready_i(vw_data_ready),
      .wr_data_o      (vw_data),
      .wr_done_i      (vw_done),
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

  `include "tb_dwt_vectors.svh"

  typedef struct {
    vdwt_job_t job;
    int seg;
    int nwords;
    logic [31:0] words[int];
  } job_rec_t;

  typedef struct {
    int ctx;
    int slot;
    int offset;
    int beats;
    int got;
  } burst_t;

  typedef struct {
    longint due;
    mem_rdata_t beat;
  } rbeat_t;

  beat_t beats[NumCtx][$];
  job_rec_t jobs[NumCtx][$];
  int nseg[NumCtx];
  int ptr[NumCtx];
  int seg_freed[NumCtx];
  int flushed_cnt[NumCtx];
  int jobs_ready[NumCtx];
  int next_job[NumCtx];
  int done_cnt[NumCtx];
  int coef_count[NumCtx];
  logic [31:0] segbuf[longint];
  logic [31:0] coef[longint];
  burst_t hbursts[$], vbursts[$];
  longint hdones[$], vdones[$];
  rbeat_t rbeats[$];
  int cur, jcur;
  longint cycle;
  bit failed;
  string dir;
  int seed;

  function automatic longint key(int ctx, int slot, int off);
    return (longint'(ctx) << 40) | (longint'(slot) << 36) | longint'(off);
  endfunction

  task automatic fail(input string msg);
    if (failed) return;
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    failed = 1'b1;
    $finish;
  endtask

  task automatic load();
    int fd, code, n, c, w8m1, nbm1, lxy, ns;
    string tag;
    fd = $fopen($sformatf("%s/dwt.cfg", dir), "r");
    for (int i = 0; i < int'(NumCtx); i++) begin
      code = $fscanf(fd, "%d %d %d %d %d", c, w8m1, nbm1, lxy, ns);
      geom[c] = make_geom(w8m1, nbm1, lxy);
      nseg[c] = ns;
    end
    $fclose(fd);
    for (int i = 0; i < int'(NumCtx); i++) begin
      fd   = $fopen($sformatf("%s/ctx%0d.beats", dir, i), "r");
      code = $fscanf(fd, "%d", n);
      for (int k = 0; k < n; k++) beats[i].push_back(read_beat(fd));
      $fclose(fd);
    end
    fd   = $fopen($sformatf("%s/dwt.jobs", dir), "r");
    code = $fscanf(fd, "%d", n);
    for (int i = 0; i < n; i++) begin
      int ctx, s, h;
      job_rec_t jr;
      jr.job = read_job(fd, ctx, s, h);
      jr.job.geom = geom[ctx];
      jr.seg = s;
      jobs[ctx].push_back(jr);
    end
    $fclose(fd);
    fd = $fopen($sformatf("%s/dwt.exp", dir), "r");
    for (int c2 = 0; c2 < int'(NumCtx); c2++) begin
      for (int k = 0; k < jobs[c2].size(); k++) begin
        int nw, off;
        logic [31:0] val;
        code = $fscanf(fd, "%s %d", tag, nw);
        jobs[c2][k].nwords = nw;
        for (int i = 0; i < nw; i++) begin
          code = $fscanf(fd, "%h %h", off, val);
          jobs[c2][k].words[off] = val;
        end
      end
    end
    $fclose(fd);
  endtask

  function automatic bit eligible(int c);
    if (ptr[c] >= beats[c].size()) return 1'b0;
    return beats[c][ptr[c]].seg < seg_freed[c] + 2;
  endfunction

  function automatic bit all_done();
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (done_cnt[i] != jobs[i].size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic take_write(input mem_req_t req, inout burst_t q[$]);
    burst_t br;
    br.ctx = req.ctx;
    br.slot = req.slot;
    br.offset = req.offset;
    br.beats = int'(req.beats_m1) + 1;
    br.got = 0;
    q.push_back(br);
  endtask

  task automatic take_data(input mem_wdata_t d, inout burst_t q[$], inout longint dq[$],
                           input bit to_coef);
    burst_t br;
    if (q.size() == 0) begin
      fail("write data with no accepted request");
      return;
    end
    br = q[0];
    for (int i = 0; i < 8; i++) begin
      longint kk;
      kk = key(br.ctx, br.slot, br.offset + br.got * 32 + i * 4);
      if (to_coef) begin
        coef[kk] = d.data[i*32+:32];
        coef_count[br.ctx]++;
      end else begin
        segbuf[kk] = d.data[i*32+:32];
      end
    end
    br.got++;
    if (d.last !== (br.got == br.beats)) fail("write last flag misplaced");
    if (br.got == br.beats) begin
      longint due;
      void'(q.pop_front());
      due = cycle + $urandom_range(1, 60);
      if (dq.size() > 0 && dq[$] > due) due = dq[$];
      dq.push_back(due);
    end else begin
      q[0] = br;
    end
  endtask

  task automatic check_job(input int c);
    job_rec_t jr;
    jr = jobs[c][done_cnt[c]];
    if (done.ctx != jr.job.ctx || done.band_blk != jr.job.band_blk ||
        done.coef_slot != jr.job.coef_slot || done.last_blk != jr.job.last_blk) begin
      fail($sformatf("done record %p, expected the job %p", done, jr.job));
    end
    foreach (jr.words[off]) begin
      longint kk;
      kk = key(c, int'(jr.job.coef_slot), off);
      if (!coef.exists(kk) || coef[kk] !== jr.words[off]) begin
        fail($sformatf(
             "ctx %0d seg %0d bb %0d (W %0d NB %0d Lxy %0d H %0d) offset 0x%0h: expected %08h seen %08h",
             c,
             jr.seg,
             jr.job.band_blk,
             (geom[c].w8_m1 + 1) * 8,
             geom[c].nb_m1 + 1,
             geom[c].lxy,
             jr.job.lines,
             off,
             jr.words[off],
             coef.exists(
                 kk
             ) ? coef[kk] : 32'hx
             ));
      end
    end
    if (coef_count[c] != jr.nwords)
      fail($sformatf("ctx %0d: %0d words written, expected %0d", c, coef_count[c], jr.nwords));
    coef_count[c] = 0;
    foreach (jr.words[off]) coef.delete(key(c, int'(jr.job.coef_slot), off));
    if (jr.job.last_blk) begin
      seg_freed[c]++;
    end
  endtask

  task automatic env_step();
    // coefficient beats into hdwt
    if (in_valid && in_ready) begin
      if (beats[cur][ptr[cur]].blk_end) begin
        ptr[cur]++;
        cur = -1;
      end else begin
        ptr[cur]++;
      end
    end
    if (!in_valid || in_ready) begin
      if (cur < 0) begin
        int cand[$];
        for (int i = 0; i < int'(NumCtx); i++) if (eligible(i)) cand.push_back(i);
        if (cand.size() > 0) cur = cand[$urandom_range(0, cand.size()-1)];
      end
      if (cur >= 0 && eligible(cur) && $urandom_range(0, 99) < 85) begin
        in_valid <= 1'b1;
        in_beat  <= beats[cur][ptr[cur]].beat;
      end else begin
        in_valid <= 1'b0;
      end
    end

    // flushed segments release their jobs
    if (flushed_valid && flushed_ready) begin
      int c;
      c = int'(flushed.ctx);
      flushed_cnt[c]++;
      for (int k = 0; k < jobs[c].size(); k++) begin
        if (jobs[c][k].seg == flushed_cnt[c] - 1) jobs_ready[c] = k + 1;
      end
    end
    flushed_ready <= ($urandom_range(0, 99) < 60);

    // jobs into vdwt
    if (job_valid && job_ready) begin
      next_job[jcur]++;
      jcur = -1;
    end
    if (!job_valid || job_ready) begin
      int cand[$];
      job_valid <= 1'b0;
      for (int i = 0; i < int'(NumCtx); i++) begin
        if (next_job[i] < jobs_ready[i] && next_job[i] == done_cnt[i]) cand.push_back(i);
      end
      if (cand.size() > 0) begin
        jcur = cand[$urandom_range(0, cand.size()-1)];
        job_valid <= 1'b1;
        job <= jobs[jcur][next_job[jcur]].job;
      end
    end
    if (done_valid && done_ready) begin
      int c;
      c = int'(done.ctx);
      check_job(c);
      done_cnt[c]++;
    end
    done_ready <= ($urandom_range(0, 99) < 60);

    // memory: two write clients and one read client
    if (hw_req_valid && hw_req_ready) take_write(hw_req, hbursts);
    if (hw_data_valid && hw_data_ready) take_data(hw_data, hbursts, hdones, 1'b0);
    if (vw_req_valid && vw_req_ready) take_write(vw_req, vbursts);
    if (vw_data_valid && vw_data_ready) take_data(vw_data, vbursts, vdones, 1'b1);
    hw_done <= 1'b0;
    if (hdones.size() > 0 && hdones[0] <= cycle) begin
      hw_done <= 1'b1;
      void'(hdones.pop_front());
    end
    vw_done <= 1'b0;
    if (vdones.size() > 0 && vdones[0] <= cycle) begin
      vw_done <= 1'b1;
      void'(vdones.pop_front());
    end
    hw_req_ready  <= ($urandom_range(0, 99) < 70);
    hw_data_ready <= ($urandom_range(0, 99) < 70);
    vw_req_ready  <= ($urandom_range(0, 99) < 70);
    vw_data_ready <= ($urandom_range(0, 99) < 70);

    if (rd_req_valid && rd_req_ready) begin
      longint due;
      due = cycle + $urandom_range(2, 100);
      if (rbeats.size() > 0 && rbeats[$].due >= due) due = rbeats[$].due + 1;
      for (int b = 0; b <= int'(rd_req.beats_m1); b++) begin
        rbeat_t rb;
        rb.due = due + b;
        rb.beat = '0;
        rb.beat.last = (b == int'(rd_req.beats_m1));
        for (int i = 0; i < 8; i++) begin
          longint kk;
          kk = key(int'(rd_req.ctx), int'(rd_req.slot), int'(rd_req.offset) + b * 32 + i * 4);
          if (!segbuf.exists(kk)) fail("read of a segment buffer word never written");
          rb.beat.data[i*32+:32] = segbuf.exists(kk) ? segbuf[kk] : 32'hDEAD_BEEF;
        end
        rbeats.push_back(rb);
      end
    end
    rd_data_valid <= 1'b0;
    if (rbeats.size() > 0 && rbeats[0].due <= cycle) begin
      rd_data_valid <= 1'b1;
      rd_data <= rbeats[0].beat;
      void'(rbeats.pop_front());
    end
    rd_req_ready <= ($urandom_range(0, 99) < 70);
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failed = 1'b0;
    cycle = 0;
    cur = -1;
    jcur = -1;
    in_valid = 1'b0;
    in_beat = '0;
    job_valid = 1'b0;
    job = '0;
    flushed_ready = 1'b0;
    done_ready = 1'b0;
    hw_req_ready = 1'b0;
    hw_data_ready = 1'b0;
    hw_done = 1'b0;
    vw_req_ready = 1'b0;
    vw_data_ready = 1'b0;
    vw_done = 1'b0;
    rd_req_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    geom = '0;
    for (int i = 0; i < int'(NumCtx); i++) begin
      ptr[i] = 0;
      seg_freed[i] = 0;
      flushed_cnt[i] = 0;
      jobs_ready[i] = 0;
      next_job[i] = 0;
      done_cnt[i] = 0;
      coef_count[i] = 0;
    end
    load();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!all_done()) begin
      @(posedge clk);
      cycle++;
      env_step();
      if (cycle > Watchdog) begin
        for (int i = 0; i < int'(NumCtx); i++) begin
          $display("ctx %0d: beat %0d of %0d, %0d flushed, %0d of %0d jobs done", i, ptr[i],
                   beats[i].size(), flushed_cnt[i], done_cnt[i], jobs[i].size());
        end
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", Watchdog);
      end
    end
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (flushed_cnt[i] != nseg[i])
        fail($sformatf("ctx %0d: %0d flushes for %0d segments", i, flushed_cnt[i], nseg[i]));
    end
    $display("%0d jobs checked in %0d clocks",
             jobs[0].size() + jobs[1].size() + jobs[2].size() + jobs[3].size(), cycle);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
