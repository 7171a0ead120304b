// Unit testbench of ith_specdwt.
//
// gen.py writes the phases, the input beats and the expected output beats (an
// independent model of the spectral transform). Each phase sets the geometry
// of the four contexts, drives its beats with random gaps and takes the output
// with random backpressure, checking every output beat in order. Reset phases
// pulse rst_ni in mid-traffic and check that nothing comes out afterwards; the
// next phase then runs clean. Throughput phases run with no gaps and no
// backpressure and measure beats and samples per clock over a window of whole
// pixels in the middle of a long run.

module tb_specdwt;
  import ith_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned MaxPhases = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  geom_t [NumCtx-1:0] geom;
  logic in_valid, in_ready, out_valid, out_ready;
  smp_beat_t  in_beat;
  coef_beat_t out_beat;

  ith_specdwt #(
      .NumCtx(NumCtx)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .geom_i     (geom),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_beat)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  smp_beat_t in_mem[$];
  coef_beat_t exp_mem[$];
  int exp_src[$];

  typedef struct {
    int kind;
    int n_in, n_out, gap, bp, reset_after;
    int win[4];
    int nb_m1[NumCtx];
    int ls[NumCtx];
    string label;
  } phase_t;

  phase_t phases[$];

  task automatic load(input string dir);
    int fd, r;
    smp_beat_t b;
    coef_beat_t e;
    int src;
    phase_t p;
    fd = $fopen({dir, "/in.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/in.hex", dir);
    while (!$feof(
        fd
    )) begin
      r = $fscanf(fd, "%h\n", b);
      if (r == 1) in_mem.push_back(b);
    end
    $fclose(fd);
    fd = $fopen({dir, "/exp.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/exp.hex", dir);
    while (!$feof(
        fd
    )) begin
      r = $fscanf(fd, "%h %h\n", e, src);
      if (r == 2) begin
        exp_mem.push_back(e);
        exp_src.push_back(src);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/phases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/phases.txt", dir);
    while (!$feof(
        fd
    )) begin
      r = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          p.kind,
          p.n_in,
          p.n_out,
          p.gap,
          p.bp,
          p.reset_after,
          p.win[0],
          p.win[1],
          p.win[2],
          p.win[3]
      );
      if (r != 10) break;
      for (int c = 0; c < int'(NumCtx); c++) begin
        r = $fscanf(fd, "%d %d", p.nb_m1[c], p.ls[c]);
      end
      r = $fscanf(fd, "%s\n", p.label);
      phases.push_back(p);
    end
    $fclose(fd);
    $display("loaded %0d phases, %0d input beats, %0d expected beats", phases.size(),
             in_mem.size(), exp_mem.size());
  endtask

  // ---------------------------------------------------------------------------
  // Driver and monitor (sample on the rising edge, drive with non-blocking)
  // ---------------------------------------------------------------------------

  int cycle = 0;
  bit drv_en = 1'b0;
  int in_idx = 0, in_end = 0;
  int out_idx = 0, out_end = 0;
  int gap_pct = 0, bp_pct = 0;
  bit checking = 1'b1;
  int in_cyc[$];  // handshake cycle of each input beat of the phase
  int out_cyc[$];
  int n_checked = 0, n_failed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    automatic int nxt = in_idx;
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        nxt = in_idx + 1;
        in_cyc.push_back(cycle);
      end
      in_idx <= nxt;
      if (in_valid && !in_ready) begin
        // hold
      end else if (drv_en && nxt < in_end && ($urandom_range(99) >= gap_pct)) begin
        in_valid <= 1'b1;
        in_beat  <= in_mem[nxt];
      end else begin
        in_valid <= 1'b0;
        in_beat  <= 'x;
      end
    end
  end

  function automatic string fmt(input coef_beat_t b);
    return $sformatf(
        "ctx %0d slot %0d filt %0d seg_end %0d line %0d col %0d band %0d two %0d last %0d c0 %0d c1 %0d",
        b.ctx,
        b.slot,
        b.filter,
        b.seg_end,
        b.line,
        b.col,
        b.band,
        b.two,
        b.pix_last,
        $signed(
            b.coef0
        ),
        $signed(
            b.coef1
        )
    );
  endfunction

  function automatic string fmt_in(input smp_beat_t b);
    return $sformatf(
        "ctx %0d slot %0d filt %0d seg_end %0d line %0d col %0d band %0d two %0d last %0d s0 %0d s1 %0d",
        b.ctx,
        b.slot,
        b.filter,
        b.seg_end,
        b.line,
        b.col,
        b.band,
        b.two,
        b.pix_last,
        b.smp0,
        b.smp1
    );
  endfunction

  task automatic report_mismatch(input coef_beat_t seen);
    int src;
    src = exp_src[out_idx];
    $display("MISMATCH at output beat %0d (phase beat %0d)", out_idx, out_end - out_idx);
    $display("  expected: %s", fmt(exp_mem[out_idx]));
    $display("  seen:     %s", fmt(seen));
    $display("  pixel input from beat %0d:", src);
    for (int i = src; i < in_mem.size() && i < src + 6; i++) begin
      $display("    in[%0d] %s", i, fmt_in(in_mem[i]));
      if (in_mem[i].pix_last || in_mem[i].seg_end) break;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      out_cyc.push_back(cycle);
      if (!checking) begin
        // after a reset, nothing may come out
        $display("TEST FAILED: output beat after reset: %s", fmt(out_beat));
        n_failed++;
      end else if (out_idx >= out_end) begin
        $display("TEST FAILED: unexpected output beat: %s", fmt(out_beat));
        n_failed++;
      end else begin
        n_checked++;
        if (out_beat !== exp_mem[out_idx]) begin
          n_failed++;
          report_mismatch(out_beat);
          $display("TEST FAILED");
          $finish;
        end
        out_idx <= out_idx + 1;
      end
    end
    out_ready <= (bp_pct == 0) || ($urandom_range(99) >= bp_pct);
  end

  // no transfer during reset (from the first edge on: the flops take the
  // power-on reset there)
  always @(posedge clk) begin
    if (!rst_n && cycle > 0 && (in_ready || out_valid)) begin
      $display("TEST FAILED: handshake signal high during reset (ready %0d valid %0d)", in_ready,
               out_valid);
      n_failed++;
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  int in_base = 0, out_base = 0;

  task automatic set_geom(input phase_t p);
    for (int c = 0; c < int'(NumCtx); c++) begin
      geom[c] = '0;
      geom[c].nb_m1 = 8'(p.nb_m1[c]);
      geom[c].ls = 3'(p.ls[c]);
      geom[c].w8_m1 = 8'($urandom_range(255));
      geom[c].lxy = 2'($urandom_range(3));
    end
  endtask

  task automatic run_phase(input int k);
    phase_t p;
    int t0, limit, stop_at;
    real rin, rout, sin, sout;
    int smp;
    p = phases[k];
    @(negedge clk);
    set_geom(p);
    repeat (3) @(negedge clk);  // the unit registers the geometry
    in_cyc.delete();
    out_cyc.delete();
    in_idx = in_base;
    in_end = in_base + p.n_in;
    out_idx = out_base;
    out_end = out_base + p.n_out;
    gap_pct = p.gap;
    bp_pct = p.bp;
    checking = 1'b1;
    drv_en = 1'b1;
    t0 = cycle;
    limit = 40 * (p.n_in + p.n_out) + 4000;
    if (p.kind == 1) begin
      // reset in mid-traffic
      while (in_idx < in_base + p.reset_after) @(negedge clk);
      repeat ($urandom_range(60)) @(negedge clk);
      stop_at = out_idx;
      drv_en = 1'b0;
      rst_n = 1'b0;
      checking = 1'b0;
      repeat (1 + $urandom_range(4)) @(negedge clk);
      rst_n = 1'b1;
      repeat (400) @(negedge clk);  // anything left inside would have come out
      $display("phase %0d %-16s reset after %0d of %0d input beats, %0d of %0d outputs checked", k,
               p.label, in_idx - in_base, p.n_in, stop_at - out_base, p.n_out);
    end else begin
      while (out_idx < out_end) begin
        @(negedge clk);
        if (cycle - t0 > limit) begin
          $display("TEST FAILED: watchdog in phase %0d (%s): %0d of %0d inputs, %0d of %0d outputs",
                   k, p.label, in_idx - in_base, p.n_in, out_idx - out_base, p.n_out);
          $finish;
        end
      end
      if (in_idx != in_end) begin
        $display("TEST FAILED: phase %0d: all outputs seen before all inputs taken", k);
        $finish;
      end
      repeat (20) @(negedge clk);  // nothing extra
      if (p.kind == 2) begin
        smp = 0;
        for (int i = p.win[0]; i < p.win[1]; i++) smp += 1 + int'(in_mem[in_base+i].two);
        rin = real'(p.win[1] - p.win[0]) / real'(in_cyc[p.win[1]] - in_cyc[p.win[0]]);
        sin = real'(smp) / real'(in_cyc[p.win[1]] - in_cyc[p.win[0]]);
        smp = 0;
        for (int i = p.win[2]; i < p.win[3]; i++) smp += 1 + int'(exp_mem[out_base+i].two);
        rout = real'(p.win[3] - p.win[2]) / real'(out_cyc[p.win[3]] - out_cyc[p.win[2]]);
        sout = real'(smp) / real'(out_cyc[p.win[3]] - out_cyc[p.win[2]]);
        $display(
            "THROUGHPUT %-14s %-14s: in %.3f samples/clk (%.3f beats/clk), out %.3f samples/clk (%.3f beats/clk)",
            p.label, (p.label.substr(0, 6) == "tput_nb") ? $sformatf
            ("NB %0d Ls %0d", p.nb_m1[0] + 1, p.ls[0]) : "mixed contexts", sin, rin, sout, rout);
        // one beat a cycle in steady state, whatever NB: 2 samples a cycle for even NB
        if (rin < 0.999 || rout < 0.999) begin
          $display("TEST FAILED: throughput below one beat per clock in %s", p.label);
          n_failed++;
        end
        if (p.label.substr(
                0, 6
            ) == "tput_nb" && p.nb_m1[0] >= 7 && p.nb_m1[0] % 2 == 1 &&
                (sin < 1.999 || sout < 1.999)) begin
          $display("TEST FAILED: below 2 samples per clock for NB %0d", p.nb_m1[0] + 1);
          n_failed++;
        end
      end else begin
        $display("phase %0d %-16s %6d beats in %7d cycles, gaps %0d%%, backpressure %0d%%", k,
                 p.label, p.n_in, cycle - t0, p.gap, p.bp);
      end
    end
    drv_en = 1'b0;
    in_base += p.n_in;
    out_base += p.n_out;
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    load(dir);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    for (int c = 0; c < int'(NumCtx); c++) geom[c] = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    for (int k = 0; k < phases.size(); k++) run_phase(k);
    if (n_failed == 0 && n_checked > 0) begin
      $display("TEST PASSED: %0d output beats checked in %0d phases", n_checked, phases.size());
    end else begin
      $display("TEST FAILED: %0d errors", n_failed);
    end
    $finish;
  end

endmodule
