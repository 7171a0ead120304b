// Unit testbench of ith_ingest in the archive variant. Two ports are fed as a
// job queue feeds them: a beat only with tready, the first beat of a segment
// only with a free slot and open room, and a close after the last line of a
// partial last segment. The consumer is slow, so the input FIFOs fill. The
// bench checks that no beat is dropped, that every sample comes out once at
// its line, column and band, the segment records of every job, and that a
// job start numbers the segments from 0 again.

module tb_ingest_archive;

  import ith_pkg::*;

  localparam int unsigned NumCtx = 2;
  localparam longint MaxCycles = 3_000_000;
  localparam int unsigned FreeDelay = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [NumCtx-1:0] s_tvalid, s_tready;
  logic [NumCtx-1:0][31:0] s_tdata;
  logic [NumCtx-1:0][ 1:0] s_tuser;
  logic [NumCtx-1:0] job_start, close, open_room;
  ctx_state_e [NumCtx-1:0] ctx_state;
  geom_t [NumCtx-1:0] geom;
  segcfg_t [NumCtx-1:0] segcfg;
  logic [NumCtx-1:0] slot_avail;
  logic [NumCtx-1:0][SlotW-1:0] slot_id;
  logic [NumCtx-1:0] slot_pair;
  logic seg_open_valid, seg_open_ready;
  seg_open_t seg_open;
  logic seg_close_valid, seg_close_ready;
  seg_close_t seg_close;
  logic out_valid, out_ready;
  smp_beat_t out;
  ingest_evt_t [NumCtx-1:0] evt;
  logic [NumCtx-1:0][23:0] last_seg_num;
  logic err_valid;
  err_evt_t err;
  logic stage_wr_req_valid, stage_wr_data_valid, stage_rd_req_valid;
  mem_req_t stage_wr_req, stage_rd_req;
  mem_wdata_t stage_wr_data;

  ith_ingest #(
      .NumCtx   (NumCtx),
      .ReadyHold(0),
      .Archive  (1'b1)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .s_tvalid_i           (s_tvalid),
      .s_tready_o           (s_tready),
      .s_tdata_i            (s_tdata),
      .s_tuser_i            (s_tuser),
      .job_start_i          (job_start),
      .close_i              (close),
      .open_room_o          (open_room),
      .ctx_state_i          (ctx_state),
      .geom_i               (geom),
      .segcfg_i             (segcfg),
      .line_timeout_i       (32'd0),
      .slot_avail_i         (slot_avail),
      .slot_id_i            (slot_id),
      .slot_pair_i          (slot_pair),
      .seg_open_valid_o     (seg_open_valid),
      .seg_open_ready_i     (seg_open_ready),
      .seg_open_o           (seg_open),
      .seg_close_valid_o    (seg_close_valid),
      .seg_close_ready_i    (seg_close_ready),
      .seg_close_o          (seg_close),
      .out_valid_o          (out_valid),
      .out_ready_i          (out_ready),
      .out_o                (out),
      .evt_o                (evt),
      .last_seg_num_o       (last_seg_num),
      .err_valid_o          (err_valid),
      .err_ready_i          (1'b1),
      .err_o                (err),
      .stage_wr_req_valid_o (stage_wr_req_valid),
      .stage_wr_req_ready_i (1'b0),
      .stage_wr_req_o       (stage_wr_req),
      .stage_wr_data_valid_o(stage_wr_data_valid),
      .stage_wr_data_ready_i(1'b0),
      .stage_wr_data_o      (stage_wr_data),
      .stage_wr_done_i      (1'b0),
      .stage_wr_err_i       (1'b0),
      .stage_rd_req_valid_o (stage_rd_req_valid),
      .stage_rd_req_ready_i (1'b0),
      .stage_rd_req_o       (stage_rd_req),
      .stage_rd_data_valid_i(1'b0),
      .stage_rd_data_i      ('0)
  );

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR [cycle %0d]: %s", cycle, msg);
  endfunction

  // sample at a position of a job, a hash of all its coordinates
  function automatic logic [15:0] sample (int c, int job, int line, int col, int band);
    longint unsigned x;
    x = longint'(line) * 64'h9E37_79B9_7F4A_7C15 + longint'(col * 613 + band * 37 + job * 7919 +
                                                             c * 131 + 5);
    x = x ^ (x >> 31);
    return 16'(x);
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs of each port
  // ---------------------------------------------------------------------------

  int job_lines[NumCtx][$];
  int width[NumCtx];
  int bands[NumCtx];
  int job_index[NumCtx];
  longint beat_index[NumCtx];
  longint job_beats[NumCtx];
  bit feeding[NumCtx];
  bit close_due[NumCtx];
  int out_ready_pct = 10;

  // expected and seen segments of the job in progress
  int exp_opens[NumCtx][$];
  int exp_lines[NumCtx][$];
  int seg_base_line[NumCtx][$];
  int seg_job[NumCtx][$];
  int opened[NumCtx];
  int closed[NumCtx];
  longint samples_seen[NumCtx];
  longint samples_due[NumCtx];
  longint overrun_beats = 0;
  longint held_beats[NumCtx];

  // position of beat k of a BIP line: samples 2k and 2k + 1
  function automatic void beat_position(int c, longint k, output int line, output int col,
                                        output int band);
    longint per_line = longint'(width[c]) * bands[c] / 2;
    longint s = 2 * (k % per_line);
    line = int'(k / per_line);
    col  = int'(s / bands[c]);
    band = int'(s % bands[c]);
  endfunction

  function automatic void start_job(int c);
    int lines = job_lines[c][0];
    job_beats[c] = longint'(lines) * width[c] * bands[c] / 2;
    beat_index[c] = 0;
    feeding[c] = 1'b1;
    for (int s = 0; s * 64 < lines; s++) begin
      int h = (lines - s * 64 > 64) ? 64 : lines - s * 64;
      exp_opens[c].push_back(s);
      exp_lines[c].push_back(h);
      seg_base_line[c].push_back(s * 64);
      seg_job[c].push_back(job_index[c]);
      samples_due[c] += longint'(h) * width[c] * bands[c];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Feeder, as the job queue source drives a port
  // ---------------------------------------------------------------------------

  always @(negedge clk) begin
    out_ready <= ($urandom_range(0, 99) < out_ready_pct);
    seg_open_ready <= ($urandom_range(0, 99) < 60);
    seg_close_ready <= ($urandom_range(0, 99) < 60);
    for (int c = 0; c < NumCtx; c++) begin
      int line, col, band;
      bit first_of_line, first_of_seg;
      close[c] <= 1'b0;
      if (close_due[c]) begin
        close[c] <= 1'b1;
        close_due[c] = 1'b0;
      end
      if (feeding[c] && beat_index[c] < job_beats[c]) begin
        beat_position(c, beat_index[c], line, col, band);
        first_of_line = (col == 0 && band == 0);
        first_of_seg  = first_of_line && (line % 64 == 0);
        s_tvalid[c] <= !first_of_seg || (slot_avail[c] && open_room[c]);
        s_tuser[c] <= {first_of_seg, first_of_line};
        s_tdata[c] <= {
          sample (c, job_index[c], line, col + (band + 1) / bands[c], (band + 1) % bands[c]),
          sample (c, job_index[c], line, col, band)
        };
      end else begin
        s_tvalid[c] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (s_tvalid[c] && s_tready[c]) begin
          beat_index[c]++;
          if (beat_index[c] == job_beats[c]) begin
            feeding[c]   = 1'b0;
            close_due[c] = (job_lines[c][0] % 64) != 0;
          end
        end
        if (evt[c].overrun_beat) overrun_beats++;
        if (s_tvalid[c] && !s_tready[c]) held_beats[c]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sched model: two slots per context, a slot free again a while after its
  // close record
  // ---------------------------------------------------------------------------

  bit busy[NumCtx][2];
  longint free_at[NumCtx][$];
  int free_slot[NumCtx][$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (seg_open_valid && seg_open_ready) begin
        int c;
        int want;
        c = int'(seg_open.ctx);
        busy[c][seg_open.slot] = 1'b1;
        if (exp_opens[c].size() == 0) begin
          fail($sformatf("ctx %0d opens a segment that no job holds", c));
        end else begin
          want = exp_opens[c][opened[c]];
          if (int'(seg_open.seg_num) != want) begin
            fail($sformatf("ctx %0d segment number %0d, expected %0d", c, seg_open.seg_num, want));
          end
        end
        opened[c]++;
      end
      if (seg_close_valid && seg_close_ready) begin
        int c;
        c = int'(seg_close.ctx);
        if (closed[c] >= exp_lines[c].size()) begin
          fail($sformatf("ctx %0d closes a segment that no job holds", c));
        end else begin
          seg_flags_t flags_want;
          flags_want = '0;
          flags_want.partial = (exp_lines[c][closed[c]] != 64);
          if (int'(seg_close.lines) != exp_lines[c][closed[c]] || seg_close.flags != flags_want) begin
            fail($sformatf(
                 "ctx %0d close %0d with %0d lines flags %h, expected %0d lines flags %h",
                 c,
                 closed[c],
                 seg_close.lines,
                 seg_close.flags,
                 exp_lines[c][closed[c]],
                 flags_want
                 ));
          end
        end
        closed[c]++;
        free_at[c].push_back(cycle + FreeDelay);
        free_slot[c].push_back(int'(seg_close.slot));
      end
      for (int c = 0; c < NumCtx; c++) begin
        while (free_at[c].size() != 0 && free_at[c][0] <= cycle) begin
          busy[c][free_slot[c][0]] = 1'b0;
          void'(free_at[c].pop_front());
          void'(free_slot[c].pop_front());
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      slot_avail[c] <= !busy[c][0] || !busy[c][1];
      slot_id[c] <= busy[c][0] ? 1'b1 : 1'b0;
      slot_pair[c] <= !busy[c][0] && !busy[c][1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output: each sample once, at its position, for the lines of its segment
  // ---------------------------------------------------------------------------

  int out_seg[NumCtx];
  bit [NumCtx-1:0][1:0] slot_seen;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int c;
      int base;
      int job;
      c = int'(out.ctx);
      if (out.seg_end) begin
        out_seg[c]++;
      end else if (out_seg[c] >= seg_base_line[c].size()) begin
        fail($sformatf("ctx %0d samples after its last segment", c));
      end else begin
        base = seg_base_line[c][out_seg[c]];
        job  = seg_job[c][out_seg[c]];
        if (int'(out.line) < exp_lines[c][out_seg[c]]) begin
          logic [15:0] want0, want1;
          want0 = sample (c, job, base + int'(out.line), int'(out.col), int'(out.band));
          want1 = sample (c, job, base + int'(out.line), int'(out.col), int'(out.band) + 1);
          if (out.smp0 !== want0 || (out.two && out.smp1 !== want1)) begin
            fail($sformatf(
                 "ctx %0d segment %0d line %0d col %0d band %0d: %h %h, expected %h %h",
                 c,
                 out_seg[c],
                 out.line,
                 out.col,
                 out.band,
                 out.smp0,
                 out.smp1,
                 want0,
                 want1
                 ));
          end
          samples_seen[c] += out.two ? 2 : 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  task automatic wait_done(int c);
    longint start = cycle;
    while (closed[c] < exp_lines[c].size() || out_seg[c] < exp_lines[c].size() || feeding[c]) begin
      @(negedge clk);
      if (cycle - start > MaxCycles) begin
        fail($sformatf(
             "ctx %0d stalls: %0d beats fed of %0d, %0d opens %0d closes %0d ends",
             c,
             beat_index[c],
             job_beats[c],
             opened[c],
             closed[c],
             out_seg[c]
             ));
        break;
      end
    end
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_ingest_archive seed %0d", seed);

    // port 0: W 16, NB 4, a 150-line job then a 10-line job; port 1: W 8,
    // NB 2, one 64-line job
    width = '{16, 8};
    bands = '{4, 2};
    job_lines[0] = '{150, 10};
    job_lines[1] = '{64};
    for (int c = 0; c < NumCtx; c++) begin
      geom[c] = '0;
      geom[c].w8_m1 = 8'(width[c] / 8 - 1);
      geom[c].nb_m1 = 8'(bands[c] - 1);
      segcfg[c] = '0;
      segcfg[c].budget = 32'd1000;
      segcfg[c].stuck_band = '0;
      segcfg[c].sat_level = 16'hFFFF;
      ctx_state[c] = CTX_DISABLED;
      s_tvalid[c] = 1'b0;
      job_start[c] = 1'b0;
      close[c] = 1'b0;
      busy[c] = '{1'b0, 1'b0};
      job_index[c] = 0;
      opened[c] = 0;
      closed[c] = 0;
      out_seg[c] = 0;
      samples_seen[c] = 0;
      samples_due[c] = 0;
      held_beats[c] = 0;
      feeding[c] = 1'b0;
      close_due[c] = 1'b0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    for (int c = 0; c < NumCtx; c++) ctx_state[c] = CTX_RUNNING;
    repeat (5) @(negedge clk);

    // a job start pulse, as csr gives it, before each job
    for (int c = 0; c < NumCtx; c++) job_start[c] = 1'b1;
    @(negedge clk);
    job_start = '0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < NumCtx; c++) start_job(c);
    fork
      wait_done(0);
      wait_done(1);
    join
    $display(
        "first jobs: %0d and %0d samples out, %0d and %0d due, beats held by tready %0d and %0d cycles",
        samples_seen[0], samples_seen[1], samples_due[0], samples_due[1], held_beats[0],
        held_beats[1]);
    if (held_beats[0] == 0) fail("the slow consumer never filled port 0's input FIFO");

    // the next job of port 0 numbers its segments from 0, at full consumer speed
    out_ready_pct = 100;
    void'(job_lines[0].pop_front());
    job_index[0] = 1;
    job_start[0] = 1'b1;
    @(negedge clk);
    job_start[0] = 1'b0;
    repeat (3) @(negedge clk);
    start_job(0);
    wait_done(0);

    for (int c = 0; c < NumCtx; c++) begin
      if (samples_seen[c] != samples_due[c]) begin
        fail($sformatf("ctx %0d: %0d samples out, %0d due", c, samples_seen[c], samples_due[c]));
      end
    end
    if (overrun_beats != 0) fail($sformatf("%0d beats dropped", overrun_beats));
    $display(
        "segments: port 0 %0d opened %0d closed, port 1 %0d opened %0d closed; %0d beats dropped",
        opened[0], closed[0], opened[1], closed[1], overrun_beats);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
