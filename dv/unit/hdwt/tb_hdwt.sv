// Testbench of the hdwt line engine with a client-level memory model

module tb_hdwt;

  import ith_pkg::*;
  import ith_dwt_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned Watchdog = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  geom_t [NumCtx-1:0] geom;
  logic in_valid, in_ready;
  coef_beat_t in_beat;
  logic flushed_valid, flushed_ready;
  seg_flushed_t flushed;
  logic wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready, wr_done;
  mem_req_t wr_req;
  mem_wdata_t wr_data;
  strip_beat_t strip_zero;

  assign strip_zero = '0;

  ith_hdwt #(
      .NumCtx(NumCtx)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .geom_i             (geom),
      .in_valid_i         (in_valid),
      .in_ready_o         (in_ready),
      .in_i               (in_beat),
      .seg_flushed_valid_o(flushed_valid),
      .seg_flushed_ready_i(flushed_ready),
      .seg_flushed_o      (flushed),
      .wr_req_valid_o     (wr_req_valid),
      .wr_req_ready_i     (wr_req_ready),
      .wr_req_o           (wr_req),
      .wr_data_valid_o    (wr_data_valid),
      .wr_data_ready_i    (wr_data_ready),
      .wr_data_o          (wr_data),
      .wr_done_i          (wr_done),
      .wr_err_i           (1'b0),
      .ll1_valid_i        (1'b0),
      .ll1_ready_o        (),
      .ll1_i              (strip_zero),
      .h2_valid_o         (),
      .h2_ready_i         (1'b0),
      .h2_o               (),
      .ll2_valid_i        (1'b0),
      .ll2_ready_o        (),
      .ll2_i              (strip_zero),
      .h3_valid_o         (),
      .h3_ready_i         (1'b0),
      .h3_o               ()
  );

  // stimulus and expected values
  `include "tb_dwt_vectors.svh"

  typedef struct {
    int k;
    int slot;
    int h;
    logic [31:0] words[int];
  } seg_t;

  beat_t beats[NumCtx][$];
  seg_t segs[NumCtx][$];
  int nseg[NumCtx];
  string dir;
  int seed;

  task automatic load_run(input int r);
    int fd, n, c, w8m1, nbm1, lxy, ns, code;
    string line;
    for (int i = 0; i < int'(NumCtx); i++) begin
      beats[i].delete();
      segs[i].delete();
    end
    fd = $fopen($sformatf("%s/run%0d.cfg", dir, r), "r");
    if (fd == 0) $fatal(1, "cannot open run%0d.cfg", r);
    for (int i = 0; i < int'(NumCtx); i++) begin
      code = $fscanf(fd, "%d %d %d %d %d", c, w8m1, nbm1, lxy, ns);
      geom[c] = make_geom(w8m1, nbm1, lxy);
      nseg[c] = ns;
    end
    $fclose(fd);
    for (int i = 0; i < int'(NumCtx); i++) begin
      fd   = $fopen($sformatf("%s/run%0d_ctx%0d.beats", dir, r, i), "r");
      code = $fscanf(fd, "%d", n);
      for (int k = 0; k < n; k++) beats[i].push_back(read_beat(fd));
      $fclose(fd);
    end
    fd = $fopen($sformatf("%s/run%0d.exp", dir, r), "r");
    forever begin
      string tag;
      int ctx, k, slot, h, nw, off;
      logic [31:0] val;
      code = $fscanf(fd, "%s", tag);
      if (tag == "E" || code != 1) break;
      code = $fscanf(fd, "%d %d %d %d %d", ctx, k, slot, h, nw);
      begin
        seg_t s;
        s.k = k;
        s.slot = slot;
        s.h = h;
        for (int i = 0; i < nw; i++) begin
          code = $fscanf(fd, "%h %h", off, val);
          s.words[off] = val;
        end
        segs[ctx].push_back(s);
      end
    end
    $fclose(fd);
  endtask

  // memory model state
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
    int slot;
  } done_t;

  logic [31:0] mem[longint];
  burst_t bursts[$];
  done_t dones[$];
  int pending[NumCtx][2];
  int seg_bursts[NumCtx][2];
  int flushed_cnt[NumCtx];
  int ptr[NumCtx];
  int cur;
  longint cycle;
  bit gaps;
  int rd_pct, wr_pct, done_lat;
  longint first_acc, last_acc;
  longint coefs_acc;
  bit failed;

  function automatic longint key(int ctx, int slot, int off);
    return (longint'(ctx) << 40) | (longint'(slot) << 36) | longint'(off);
  endfunction

  // bands a segment buffer row keeps
  function automatic int row_bands(int c);
    int nb;
    nb = int'(geom[c].nb_m1) + 1;
    if (nb > 4) return 8;
    if (nb > 2) return 4;
    return nb;
  endfunction

  task automatic fail(input string msg);
    if (failed) return;
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    failed = 1'b1;
    $finish;
  endtask

  task automatic reset_model();
    mem.delete();
    bursts.delete();
    dones.delete();
    for (int i = 0; i < int'(NumCtx); i++) begin
      pending[i][0] = 0;
      pending[i][1] = 0;
      seg_bursts[i][0] = 0;
      seg_bursts[i][1] = 0;
      flushed_cnt[i] = 0;
      ptr[i] = 0;
    end
    cur = -1;
  endtask

  function automatic bit eligible(int c);
    if (ptr[c] >= beats[c].size()) return 1'b0;
    return beats[c][ptr[c]].seg < flushed_cnt[c] + 2;
  endfunction

  function automatic bit run_done();
    for (int i = 0; i < int'(NumCtx); i++) begin
      if (flushed_cnt[i] != nseg[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // check a flushed segment against its expected image
  task automatic check_segment(input int c, input int s);
    seg_t e;
    int   nmem;
    int   rows;
    e = segs[c][flushed_cnt[c]];
    if (e.slot != s)
      fail($sformatf("ctx %0d seg %0d flushed slot %0d, expected %0d", c, e.k, s, e.slot));
    if (pending[c][s] != 0)
      fail($sformatf("ctx %0d slot %0d flushed with %0d writes pending", c, s, pending[c][s]));
    // one burst a row of every line, group column and band block
    rows = e.h * (geom[c].w8_m1 + 1) * ((geom[c].nb_m1 + 8) / 8);
    if (seg_bursts[c][s] != rows)
      fail($sformatf(
           "ctx %0d seg %0d (H %0d W %0d NB %0d): %0d bursts, expected %0d",
           c,
           e.k,
           e.h,
           (geom[c].w8_m1 + 1) * 8,
           geom[c].nb_m1 + 1,
           seg_bursts[c][s],
           rows
           ));
    seg_bursts[c][s] = 0;
    foreach (e.words[off]) begin
      longint kk;
      kk = key(c, s, off);
      if (!mem.exists(kk)) begin
        fail($sformatf(
             "ctx %0d seg %0d (H %0d) offset 0x%0h never written, expected %08h",
             c,
             e.k,
             e.h,
             off,
             e.words[off]
             ));
      end else if (mem[kk] !== e.words[off]) begin
        fail($sformatf(
             "ctx %0d seg %0d (H %0d W %0d NB %0d Lxy %0d) offset 0x%0h: expected %08h seen %08h",
             c,
             e.k,
             e.h,
             (geom[c].w8_m1 + 1) * 8,
             geom[c].nb_m1 + 1,
             geom[c].lxy,
             off,
             e.words[off],
             mem[kk]
             ));
      end
    end
    nmem = 0;
    foreach (mem[kk]) begin
      if ((kk >> 40) == c && ((kk >> 36) & 1) == s) begin
        nmem++;
      end
    end
    if (nmem != e.words.size())
      fail($sformatf(
           "ctx %0d seg %0d: %0d words written, expected %0d", c, e.k, nmem, e.words.size()));
    foreach (e.words[off]) mem.delete(key(c, s, off));
  endtask

  // one clock of the environment
  task automatic env_step();
    // input beats
    if (in_valid && in_ready) begin
      beat_t b;
      b = beats[cur][ptr[cur]];
      if (first_acc < 0) first_acc = cycle;
      last_acc = cycle;
      if (!b.beat.seg_end) coefs_acc += b.beat.two ? 2 : 1;
      ptr[cur]++;
      if (b.blk_end) cur = -1;
    end
    if (!in_valid || in_ready) begin
      if (cur < 0) begin
        int cand[$];
        for (int i = 0; i < int'(NumCtx); i++) if (eligible(i)) cand.push_back(i);
        if (cand.size() > 0) cur = cand[$urandom_range(0, cand.size()-1)];
      end
      if (cur >= 0 && eligible(cur) && !(gaps && $urandom_range(0, 99) < 20)) begin
        in_valid <= 1'b1;
        in_beat  <= beats[cur][ptr[cur]].beat;
      end else begin
        in_valid <= 1'b0;
        in_beat  <= 'x;
      end
    end

    // write requests
    if (wr_req_valid && wr_req_ready) begin
      burst_t br;
      int nbb, slot_bytes, bytes;
      if (wr_req.store != STORE_SEGBUF) fail("write request to a store other than STORE_SEGBUF");
      if (int'(wr_req.beats_m1) + 1 != row_bands(wr_req.ctx))
        fail($sformatf(
             "write burst of %0d beats, a row keeps %0d bands",
             wr_req.beats_m1 + 1,
             row_bands(
                 wr_req.ctx
             )
             ));
      bytes = (int'(wr_req.beats_m1) + 1) * 32;
      if (wr_req.offset % bytes != 0) fail($sformatf("unaligned burst at 0x%0h", wr_req.offset));
      nbb = (geom[wr_req.ctx].nb_m1 + 8) / 8;
      slot_bytes = 64 * nbb * (geom[wr_req.ctx].w8_m1 + 1) * 32 * row_bands(wr_req.ctx);
      if (wr_req.offset + bytes > slot_bytes)
        fail($sformatf("burst past the slot at 0x%0h", wr_req.offset));
      br.ctx = wr_req.ctx;
      br.slot = wr_req.slot;
      br.offset = wr_req.offset;
      br.beats = int'(wr_req.beats_m1) + 1;
      br.got = 0;
      bursts.push_back(br);
      pending[br.ctx][br.slot]++;
      seg_bursts[br.ctx][br.slot]++;
    end
    if (wr_data_valid && wr_data_ready) begin
      if (bursts.size() == 0) fail("write data with no accepted request");
      else begin
        burst_t br;
        br = bursts[0];
        if (wr_data.strb !== '1) fail("write strobes not all ones");
        for (int i = 0; i < 8; i++) begin
          mem[key(br.ctx, br.slot, br.offset+br.got*32+i*4)] = wr_data.data[i*32+:32];
        end
        br.got++;
        if (wr_data.last !== (br.got == br.beats)) fail("write last flag misplaced");
        if (br.got == br.beats) begin
          done_t d;
          void'(bursts.pop_front());
          d.due = cycle + $urandom_range(1, done_lat);
          if (dones.size() > 0 && dones[$].due > d.due) d.due = dones[$].due;
          d.ctx  = br.ctx;
          d.slot = br.slot;
          dones.push_back(d);
        end else begin
          bursts[0] = br;
        end
      end
    end
    wr_done <= 1'b0;
    if (dones.size() > 0 && dones[0].due <= cycle) begin
      wr_done <= 1'b1;
      pending[dones[0].ctx][dones[0].slot]--;
      void'(dones.pop_front());
    end
    wr_req_ready  <= !gaps || ($urandom_range(0, 99) < wr_pct);
    wr_data_ready <= !gaps || ($urandom_range(0, 99) < wr_pct);

    // segment flushes
    if (flushed_valid && flushed_ready) begin
      int c, s;
      c = int'(flushed.ctx);
      s = int'(flushed.slot);
      if (flushed_cnt[c] >= nseg[c]) fail($sformatf("unexpected flush of ctx %0d", c));
      else begin
        check_segment(c, s);
        flushed_cnt[c]++;
      end
    end
    flushed_ready <= !gaps || ($urandom_range(0, 99) < 60);
  endtask

  task automatic play(input int r, input bit with_gaps, input longint stop_after, output bit done);
    longint start;
    load_run(r);
    reset_model();
    gaps = with_gaps;
    first_acc = -1;
    last_acc = -1;
    coefs_acc = 0;
    start = cycle;
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      cycle++;
      env_step();
      if (run_done()) done = 1'b1;
      if (stop_after > 0 && cycle - start >= stop_after) break;
      if (cycle - start > Watchdog) begin
        for (int i = 0; i < int'(NumCtx); i++) begin
          $display("ctx %0d: beat %0d of %0d, %0d of %0d segments flushed", i, ptr[i],
                   beats[i].size(), flushed_cnt[i], nseg[i]);
        end
        $fatal(1, "TEST FAILED: watchdog after %0d cycles in run %0d", Watchdog, r);
      end
    end
  endtask

  task automatic apply_reset(input int len);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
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
    if (!rst_n && (in_ready || wr_req_valid || wr_data_valid || flushed_valid)) begin
      fail("a port is active while rst_ni is asserted");
    end
  end

  initial begin
    int nruns, nlayout, fd, code;
    bit done;
    rst_n = 1'b0;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failed = 1'b0;
    cycle = 0;
    in_valid = 1'b0;
    in_beat = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    wr_done = 1'b0;
    flushed_ready = 1'b0;
    geom = '0;
    fd = $fopen($sformatf("%s/runs.txt", dir), "r");
    code = $fscanf(fd, "%d %d", nruns, nlayout);
    $fclose(fd);
    wr_pct   = 70;
    done_lat = 60;

    // the segment buffer image of rows below 8 bands, under random stalls
    if ($test$plusargs("test=segbuf_layout")) begin
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      for (int r = nruns - nlayout; r < nruns; r++) begin
        apply_reset(2);
        play(r, 1'b1, 0, done);
        for (int c = 0; c < int'(NumCtx); c++) begin
          if (nseg[c] != 0) begin
            $display("run %0d: ctx %0d W %0d NB %0d Lxy %0d, %0d bands a row, %0d segments", r, c,
                     (geom[c].w8_m1 + 1) * 8, geom[c].nb_m1 + 1, geom[c].lxy, row_bands(c),
                     nseg[c]);
          end
        end
      end
      if (!failed) $display("TEST PASSED");
      $finish;
    end

    // reset in mid-traffic, then the same run from its start
    load_run(0);
    repeat (3) begin
      @(posedge clk);
    end
    rst_n <= 1'b1;
    if (!$test$plusargs("noreset")) begin
      play(0, 1'b1, longint'($urandom_range(2000, 6000)), done);
      apply_reset(3);
    end
    play(0, 1'b1, 0, done);
    $display("run 0 passed after a reset in mid-traffic");

    for (int r = 1; r < nruns - nlayout; r++) begin
      bit timed;
      timed = (r >= 4);
      apply_reset(2);
      play(r, !timed, 0, done);
      if (timed) begin
        real rate;
        rate = real'(coefs_acc) / real'(last_acc - first_acc + 1);
        $display(
            "run %0d: W %0d NB %0d, %0d coefficients in %0d clocks, %0.3f coefficients per clock",
            r, (geom[0].w8_m1 + 1) * 8, geom[0].nb_m1 + 1, coefs_acc, last_acc - first_acc + 1,
            rate);
      end else begin
        $display("run %0d passed", r);
      end
    end
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
