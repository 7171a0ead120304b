// Unit testbench of the archive job queues, with the memory front end and the
// AXI memory model behind them. The bench plays csr, sched, ingest and pack
// around ith_jobq; the descriptor checks, the beats of every cube and the
// completion records it expects are worked out here from the interface
// specification.

module tb_jobq;
  import ith_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned Quota = 12;
  localparam int unsigned Latency = 115;
  localparam string MemName = "jobq_mem";
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam longint WatchdogCycles = 2_000_000;
  localparam int unsigned Entries = 16;
  localparam longint unsigned InSize = 'h80_0000;
  localparam longint unsigned OutSize = 'h10_0000;

  typedef logic [AxiAddrW-1:0] addr_t;

  // one descriptor of a scenario and what it should give
  typedef struct {
    int ctx;
    int index;
    int lines;
    int w8_m1;
    int nb_m1;
    int ls;
    bit bil;
    int budget;
    addr_t src;
    addr_t out_base;
    longint out_size;
    int reserved13;
    int tag;
    bit csr_refuse;
    bit read_err;
    bit cube_err;
    err_code_e inject;
    bit late_entry;
    bit stub_late;
    int unwritten_seg;
    int unfit_stub_seg;
    int area_seg;
    int refused_seg;
    job_status_e status;
    logic [7:0] failed;
    err_code_e error;
  } job_t;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT, memory front end and memory model
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  bit failed = 1'b0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [NumCtx-1:0] ctx_enable;
  ctx_state_e [NumCtx-1:0] ctx_state;
  logic [NumCtx-1:0] ctx_mem_idle;
  region_t [NumCtx-1:0] region;
  layout_t [NumCtx-1:0] layout;
  queue_cfg_t [NumCtx-1:0] queue_cfg;

  // csr's change pulse: set in the first clock a context's new region or
  // layout is seen, so that mem holds its bursts until the firewall follows
  region_t [NumCtx-1:0] region_seen;
  layout_t [NumCtx-1:0] layout_seen;
  logic [NumCtx-1:0] layout_change;

  always @(posedge clk) begin
    region_seen <= region;
    layout_seen <= layout;
  end
  for (genvar c = 0; c < NumCtx; c++) begin : g_change
    assign layout_change[c] = (region[c] != region_seen[c]) || (layout[c] != layout_seen[c]);
  end

  logic [NumCtx-1:0][QueueIdxW-1:0] queue_tail;
  logic [NumCtx-1:0][QueueIdxW-1:0] queue_entries;
  logic [NumCtx-1:0] queue_abort;
  queue_status_t [NumCtx-1:0] queue_status;
  logic [NumCtx-1:0] queue_done;
  logic job_start_valid, job_start_ready;
  job_start_t job_start;
  logic job_ack_valid, job_ack_ok;
  logic [CtxW-1:0] job_ack_ctx;
  logic [NumCtx-1:0] slot_avail, open_room, seg_opened;
  logic [NumCtx-1:0] src_tvalid, src_tready;
  logic [NumCtx-1:0][WordW-1:0] src_tdata;
  logic [NumCtx-1:0][1:0] src_tuser;
  logic [NumCtx-1:0] close;
  logic packet_valid;
  pack_done_t packet;
  logic log_valid;
  err_evt_t log_entry;
  logic [NumCtx-1:0] log_pending;
  logic jobq_err_valid, jobq_err_ready;
  err_evt_t jobq_err;
  logic mem_err_valid, mem_err_ready;
  err_evt_t mem_err;

  logic [NumRdClients-1:0] rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t [NumRdClients-1:0] rd_req;
  mem_rdata_t rd_data;
  logic [NumWrClients-1:0] wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready;
  logic [NumWrClients-1:0] wr_done, wr_err;
  mem_req_t   [NumWrClients-1:0] wr_req;
  mem_wdata_t [NumWrClients-1:0] wr_data;

  ith_jobq #(
      .NumCtx(NumCtx)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctx_enable_i     (ctx_enable),
      .ctx_state_i      (ctx_state),
      .ctx_mem_idle_i   (ctx_mem_idle),
      .region_i         (region),
      .queue_cfg_i      (queue_cfg),
      .queue_tail_i     (queue_tail),
      .queue_entries_i  (queue_entries),
      .queue_abort_i    (queue_abort),
      .queue_status_o   (queue_status),
      .queue_done_o     (queue_done),
      .job_start_valid_o(job_start_valid),
      .job_start_ready_i(job_start_ready),
      .job_start_o      (job_start),
      .job_ack_valid_i  (job_ack_valid),
      .job_ack_ok_i     (job_ack_ok),
      .job_ack_ctx_i    (job_ack_ctx),
      .slot_avail_i     (slot_avail),
      .open_room_i      (open_room),
      .seg_opened_i     (seg_opened),
      .src_tvalid_o     (src_tvalid),
      .src_tready_i     (src_tready),
      .src_tdata_o      (src_tdata),
      .src_tuser_o      (src_tuser),
      .close_o          (close),
      .packet_valid_i   (packet_valid),
      .packet_i         (packet),
      .log_valid_i      (log_valid),
      .log_i            (log_entry),
      .log_pending_i    (log_pending),
      .err_valid_o      (jobq_err_valid),
      .err_ready_i      (jobq_err_ready),
      .err_o            (jobq_err),
      .rd_req_valid_o   (rd_req_valid[RC_JOBQ]),
      .rd_req_ready_i   (rd_req_ready[RC_JOBQ]),
      .rd_req_o         (rd_req[RC_JOBQ]),
      .rd_data_valid_i  (rd_data_valid[RC_JOBQ]),
      .rd_data_i        (rd_data),
      .wr_req_valid_o   (wr_req_valid[WC_JOBQ]),
      .wr_req_ready_i   (wr_req_ready[WC_JOBQ]),
      .wr_req_o         (wr_req[WC_JOBQ]),
      .wr_data_valid_o  (wr_data_valid[WC_JOBQ]),
      .wr_data_ready_i  (wr_data_ready[WC_JOBQ]),
      .wr_data_o        (wr_data[WC_JOBQ]),
      .wr_done_i        (wr_done[WC_JOBQ]),
      .wr_err_i         (wr_err[WC_JOBQ])
  );

  // the other memory clients stay idle
  for (genvar i = 0; i < NumRdClients; i++) begin : g_rd_idle
    if (i != RC_JOBQ) begin : g_idle
      assign rd_req_valid[i] = 1'b0;
      assign rd_req[i] = '0;
    end
  end
  for (genvar i = 0; i < NumWrClients; i++) begin : g_wr_idle
    if (i != WC_JOBQ) begin : g_idle
      assign wr_req_valid[i] = 1'b0;
      assign wr_req[i] = '0;
      assign wr_data_valid[i] = 1'b0;
      assign wr_data[i] = '0;
    end
  end

  `include "tb_mem_port.svh"

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned range);
    return int'(rand64() % longint'(range));
  endfunction

  function automatic bit chance(int unsigned pct);
    return urand(100) < pct;
  endfunction

  function automatic void fail(string what);
    if (!failed) begin
      $display("TEST FAILED at cycle %0d: %s", cycle, what);
      failed = 1'b1;
      $finish;
    end
  endfunction

  // sample k of a cube: a hash of its context, entry and position
  function automatic logic [15:0] sample (int ctx, int index, longint k);
    longint unsigned x;
    x = longint'(k) * 64'h9E37_79B9_7F4A_7C15 + longint'(ctx * 131 + index * 7919 + 1);
    x = x ^ (x >> 29);
    return 16'(x);
  endfunction

  // ---------------------------------------------------------------------------
  // Windows of each context
  // ---------------------------------------------------------------------------

  function automatic addr_t in_base(int c);
    return 40'h01_0000_0000 + addr_t'(c) * 40'h00_0100_0000;
  endfunction

  function automatic addr_t queue_base(int c);
    return in_base(c) + 40'h10_0000;
  endfunction

  function automatic addr_t cube_base(int c, int index);
    return in_base(c) + 40'h20_0000 + addr_t'(index) * 40'h4_0000;
  endfunction

  function automatic addr_t out_window(int c);
    return 40'h02_0000_0000 + addr_t'(c) * 40'h00_0100_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs, descriptors and the checks of the specification
  // ---------------------------------------------------------------------------

  job_t jobs[$];

  // the latest job of an entry, as the ring wraps
  function automatic int find_job(int ctx, int index);
    int found = -1;
    foreach (jobs[i]) if (jobs[i].ctx == ctx && jobs[i].index == index) found = i;
    return found;
  endfunction

  function automatic int find_by_buffer(int ctx, addr_t out_base);
    int found = -1;
    foreach (jobs[i]) begin
      if (jobs[i].ctx == ctx && jobs[i].out_base == out_base) begin
        found = i;
      end
    end
    return found;
  endfunction

  function automatic job_t new_job(int ctx, int index, int lines, int w8_m1, int nb_m1, int ls);
    job_t j;
    j.ctx = ctx;
    j.index = index;
    j.lines = lines;
    j.w8_m1 = w8_m1;
    j.nb_m1 = nb_m1;
    j.ls = ls;
    j.bil = 1'b0;
    j.budget = 4096;
    j.src = cube_base(ctx, index);
    j.out_base = out_window(ctx) + addr_t'(index) * 40'h1_0000;
    j.out_size = 'h1_0000;
    j.reserved13 = 0;
    j.tag = 'h7A00_0000 + ctx * 'h100 + index;
    j.csr_refuse = 1'b0;
    j.read_err = 1'b0;
    j.cube_err = 1'b0;
    j.inject = ERR_NONE;
    j.late_entry = 1'b0;
    j.stub_late = 1'b0;
    j.unwritten_seg = -1;
    j.unfit_stub_seg = -1;
    j.area_seg = -1;
    j.refused_seg = -1;
    j.status = JOB_DONE;
    j.failed = '0;
    j.error = ERR_NONE;
    return j;
  endfunction

  function automatic longint cube_bytes(job_t j);
    return longint'(j.lines) * longint'(j.w8_m1 + 1) * 8 * longint'(j.nb_m1 + 1) * 2;
  endfunction

  function automatic int line_beats(job_t j);
    return (j.w8_m1 + 1) * 8 * (j.nb_m1 + 1) / 2;
  endfunction

  // failed checks of the interface specification, bit 6 from csr's answer
  // and bit 7 from the read
  function automatic logic [7:0] spec_checks(job_t j);
    logic [7:0] bits = '0;
    int nb = j.nb_m1 + 1;
    int levels = 0;
    while (levels < 5 && (1 << (levels + 1)) <= nb) levels++;
    if (j.lines == 0) bits[0] = 1'b1;
    if (j.ls > levels) bits[1] = 1'b1;
    if (j.budget < 8) bits[2] = 1'b1;
    if (j.reserved13 != 0) bits[3] = 1'b1;
    if (!(j.src >= in_base(
            j.ctx
        ) && longint'(j.src) + cube_bytes(
            j
        ) <= longint'(in_base(
            j.ctx
        )) + longint'(InSize))) begin
      bits[4] = 1'b1;
    end
    if (j.out_base[7:0] != 0 || j.out_size % 32 != 0 || j.out_size < 32 ||
        !(j.out_base >= out_window(
            j.ctx
        ) && longint'(j.out_base) + j.out_size <= longint'(out_window(
            j.ctx
        )) + longint'(OutSize))) begin
      bits[5] = 1'b1;
    end
    // csr only answers for a descriptor that passed the other checks
    if (bits == '0 && !j.read_err && j.csr_refuse) bits[6] = 1'b1;
    if (j.read_err) bits[7] = 1'b1;
    return bits;
  endfunction

  function automatic void write_descriptor(job_t j);
    logic [15:0][31:0] w;
    addr_t entry;
    w = '0;
    w[0] = j.src[31:0] & 32'hFFFF_FFE0;
    w[1] = 32'(j.src[39:32]) | (32'(j.lines) << 16);
    w[2] = 32'(j.w8_m1) | (32'(j.nb_m1) << 8) | (32'(j.ls) << 16) | (32'(j.bil) << 24);
    w[3] = 32'h0100_0000 | 32'h2;
    w[4] = 32'(j.budget);
    w[5] = 32'h0;
    w[6] = 32'h0003_FFFF;
    w[7] = 32'(j.tag);
    w[8] = j.out_base[31:0] & 32'hFFFF_FF00;
    w[9] = 32'(j.out_base[39:32]);
    w[10] = 32'(j.out_size);
    w[13] = 32'(j.reserved13);
    entry = queue_base(j.ctx) + addr_t'(j.index) * 64;
    u_model.preload(entry, w[7:0]);
    u_model.preload(entry + 32, w[15:8]);
    if (j.read_err) u_model.add_error_range(entry, entry + 64, AxiRespSlvErr, 1'b1, 1'b0);
  endfunction

  function automatic void write_cube(job_t j);
    longint words = (cube_bytes(j) + 31) / 32;
    for (longint w = 0; w < words; w++) begin
      logic [AxiDataW-1:0] data;
      for (int s = 0; s < 16; s++) data[s*16+:16] = sample (j.ctx, j.index, w * 16 + s);
      u_model.preload(j.src + addr_t'(w * 32), data);
    end
    if (j.cube_err) begin
      // the second half of the cube answers with SLVERR
      u_model.add_error_range(j.src + addr_t'((words / 2) * 32), j.src + addr_t'(words * 32),
                              AxiRespSlvErr, 1'b1, 1'b0);
    end
  endfunction

  function automatic void add_job(job_t j);
    j.failed = spec_checks(j);
    if (j.failed != '0) begin
      j.status = JOB_REFUSED;
      j.error  = ERR_BAD_DESCRIPTOR;
    end
    write_descriptor(j);
    if (j.failed == '0 || j.csr_refuse) write_cube(j);
    jobs.push_back(j);
  endfunction

  // ---------------------------------------------------------------------------
  // csr: queue registers and the job start answer
  // ---------------------------------------------------------------------------

  int unsigned ack_delay = 3;
  int pending_ack_ctx = -1;
  int pending_ack_job = -1;
  int ack_wait = 0;
  int started_job[NumCtx];
  int unsigned starts_seen[NumCtx];

  function automatic void take_start();
    int c = int'(job_start.ctx);
    int k = find_by_buffer(c, job_start.out_base);
    if (pending_ack_ctx >= 0) fail("job start before the previous answer");
    if (k < 0) begin
      fail($sformatf("job start of ctx %0d for an unknown buffer %h", c, job_start.out_base));
      return;
    end
    if (job_start.geom.w8_m1 != 8'(jobs[k].w8_m1) || job_start.geom.nb_m1 != 8'(jobs[k].nb_m1) ||
        job_start.out_size != 32'(jobs[k].out_size) ||
        job_start.cfg.budget != 32'(jobs[k].budget) || job_start.cfg.bin_cap != 12'h100 ||
        !job_start.cfg.lossless) begin
      fail($sformatf("job start of ctx %0d entry %0d with other settings", c, jobs[k].index));
    end
    if (ctx_state[c] != CTX_RUNNING) fail($sformatf("job start of ctx %0d not running", c));
    pending_ack_ctx = c;
    pending_ack_job = k;
    ack_wait = int'(ack_delay);
    starts_seen[c]++;
  endfunction

  // ---------------------------------------------------------------------------
  // sched, ingest and pack of every context
  // ---------------------------------------------------------------------------

  typedef struct {
    longint due;
    seg_flags_t flags;
    int bytes;
    bit written;
    bit late_entry;
    bit stub_late;
    bit budget_stub;
    bit refused;
  } packet_t;

  // An entry that reaches the log long after its packet. A hidden one is not
  // even raised before it is due.
  typedef struct {
    longint   due;
    bit       hidden;
    err_evt_t entry;
  } late_t;

  int unsigned ready_pct[NumCtx];
  bit seg_open[NumCtx];
  int slots_used[NumCtx];
  int seg_lines[NumCtx];
  int seg_count[NumCtx];
  int line_beat[NumCtx];
  int cur_line_beats[NumCtx];
  int cur_job[NumCtx];
  packet_t packets[NumCtx][$];
  logic [33:0] exp_beats[NumCtx][$];
  longint beats_seen[NumCtx];
  longint first_beat[NumCtx];
  longint last_beat[NumCtx];
  // record parts of the job in progress, from the packets the bench wrote
  int rec_written[NumCtx];
  longint rec_bytes[NumCtx];
  seg_flags_t rec_flags[NumCtx];
  // a packet of the job is a stub that pack made for want of room
  bit rec_large[NumCtx];
  err_code_e rec_first_err[NumCtx];
  bit rec_refused[NumCtx];
  bit sent;
  err_evt_t inject_q[$];
  late_t late_q[$];
  logic [NumCtx-1:0] resume;
  bit [NumCtx-1:0] hold_resume = '0;

  function automatic void end_segment(int c, seg_flags_t flags, int lines);
    packet_t p;
    job_t j = jobs[cur_job[c]];
    p.due = cycle + 150 + longint'(urand(120));
    p.flags = flags;
    p.bytes = 32 + 40 * lines + seg_count[c] * 3 + (j.index % 5);
    p.written = 1'b1;
    p.late_entry = j.late_entry && exp_beats[c].size() == 0;
    // a budget stub whose entry is raised only after the packet is reported
    p.stub_late = j.stub_late && exp_beats[c].size() == 0;
    p.budget_stub = p.stub_late;
    p.refused = (seg_count[c] - 1 == j.refused_seg);
    if (p.stub_late) p.flags.stub = 1'b1;
    if (seg_count[c] - 1 == j.unwritten_seg) begin
      p.written = 1'b0;
      p.flags.stub = 1'b1;
      p.flags.truncated = 1'b1;
    end
    // a budget stub with no room left in the job buffer, whose BUDGET_STUB
    // entry reaches the log only after the packet and its PACKET_TOO_LARGE
    if (seg_count[c] - 1 == j.unfit_stub_seg) begin
      p.written = 1'b0;
      p.flags.stub = 1'b1;
      p.flags.truncated = 1'b1;
      p.budget_stub = 1'b1;
      p.stub_late = 1'b1;
    end
    // A segment with a coded-area stop: sched logs its CODED_AREA_FULL entry
    // before the pack job, so before the packet, which has the truncated flag
    // and is written whole.
    if (seg_count[c] - 1 == j.area_seg) begin
      err_evt_t e;
      p.flags.truncated = 1'b1;
      e.code = ERR_CODED_AREA_FULL;
      e.ctx = CtxW'(c);
      e.seg_num = 24'(seg_count[c] - 1);
      e.detail = 32'd3;
      inject_q.push_back(e);
    end
    packets[c].push_back(p);
    seg_open[c] = 1'b0;
  endfunction

  function automatic void expect_cube(int c, int k);
    job_t j = jobs[k];
    longint beats = cube_bytes(j) / 4;
    int lb = line_beats(j);
    exp_beats[c].delete();
    for (longint b = 0; b < beats; b++) begin
      logic [31:0] data;
      logic sol, sos;
      data = {sample (c, j.index, 2 * b + 1), sample (c, j.index, 2 * b)};
      sol  = (b % lb) == 0;
      sos  = sol && ((b / lb) % 64) == 0;
      exp_beats[c].push_back({sos, sol, data});
    end
    cur_line_beats[c] = lb;
    cur_job[c] = k;
    line_beat[c] = 0;
    seg_lines[c] = 0;
    seg_count[c] = 0;
    rec_written[c] = 0;
    rec_bytes[c] = 0;
    rec_flags[c] = '0;
    rec_large[c] = 1'b0;
    rec_first_err[c] = ERR_NONE;
    rec_refused[c] = 1'b0;
  endfunction

  // a drain or halt: the segment being received ends with no lines
  function automatic void stop_context(int c, bit halt);
    seg_flags_t flags = '0;
    flags.partial = 1'b1;
    flags.reset   = !halt;
    flags.error   = halt;
    if (seg_open[c]) end_segment(c, flags, 0);
    exp_beats[c].delete();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_valid <= 1'b0;
      seg_opened <= '0;
      job_ack_valid <= 1'b0;
      log_valid <= 1'b0;
    end else begin
      packet_valid <= 1'b0;
      seg_opened <= '0;
      job_ack_valid <= 1'b0;
      log_valid <= 1'b0;

      // completion records
      for (int c = 0; c < NumCtx; c++) begin
        if (queue_done[c]) begin
          check_record(c);
          if (32'(queue_status[c].head) != 32'(exp_head[c])) begin
            fail($sformatf("ctx %0d Q_HEAD %0d, expected %0d", c, queue_status[c].head, exp_head[c]
                 ));
          end
        end
      end

      // csr answer
      if (pending_ack_ctx >= 0) begin
        if (ack_wait == 0) begin
          job_ack_valid <= 1'b1;
          job_ack_ctx <= CtxW'(pending_ack_ctx);
          job_ack_ok <= !jobs[pending_ack_job].csr_refuse;
          if (!jobs[pending_ack_job].csr_refuse) begin
            expect_cube(pending_ack_ctx, pending_ack_job);
            // csr shows the job buffer in place of the output window from here
            region[pending_ack_ctx].ring_base <= jobs[pending_ack_job].out_base;
            region[pending_ack_ctx].ring_size <= 32'(jobs[pending_ack_job].out_size);
          end
          started_job[pending_ack_ctx] = pending_ack_job;
          pending_ack_ctx = -1;
        end else begin
          ack_wait--;
        end
      end
      if (job_start_valid && job_start_ready) take_start();

      for (int c = 0; c < NumCtx; c++) begin
        // beats into the ingest port
        if (src_tvalid[c] && src_tready[c]) begin
          logic [33:0] got;
          got = {src_tuser[c], src_tdata[c]};
          if (ctx_state[c] != CTX_RUNNING) begin
            fail($sformatf("ctx %0d beat while not running", c));
          end else if (exp_beats[c].size() == 0) begin
            fail($sformatf("ctx %0d beat %h beyond its cube", c, got));
          end else begin
            logic [33:0] want;
            want = exp_beats[c].pop_front();
            if (got !== want) begin
              fail($sformatf("ctx %0d beat %0d: expected %h seen %h", c, beats_seen[c], want, got));
            end
          end
          if (beats_seen[c] == 0) first_beat[c] = cycle;
          last_beat[c] = cycle;
          beats_seen[c]++;
          if (src_tuser[c][1]) begin
            if (seg_open[c]) fail($sformatf("ctx %0d start of segment with one open", c));
            if (slots_used[c] >= 2) fail($sformatf("ctx %0d start of segment with no slot", c));
            seg_open[c]  = 1'b1;
            seg_lines[c] = 0;
            seg_count[c]++;
            slots_used[c]++;
            seg_opened[c] <= 1'b1;
            // an entry for a job that asks for one, at its first segment
            if (seg_count[c] == 1 && jobs[cur_job[c]].inject != ERR_NONE) begin
              err_evt_t e;
              e.code = jobs[cur_job[c]].inject;
              e.ctx = CtxW'(c);
              e.seg_num = '0;
              e.detail = 32'd8;
              inject_q.push_back(e);
            end
          end else if (!seg_open[c]) begin
            fail($sformatf("ctx %0d beat outside a segment", c));
          end
          if (src_tuser[c][0] != (line_beat[c] == 0)) fail($sformatf("ctx %0d start of line", c));
          line_beat[c]++;
          if (line_beat[c] == cur_line_beats[c]) begin
            line_beat[c] = 0;
            seg_lines[c]++;
            if (seg_lines[c] == SegLines) end_segment(c, '0, SegLines);
          end
        end

        if (close[c]) begin
          seg_flags_t flags;
          flags = '0;
          flags.partial = 1'b1;
          if (!seg_open[c] || line_beat[c] != 0) begin
            fail($sformatf("ctx %0d close with no open segment or mid-line", c));
          end else begin
            end_segment(c, flags, seg_lines[c]);
          end
        end
      end

      // one packet a clock, lowest context first
      sent = 1'b0;
      for (int c = 0; c < NumCtx; c++) begin
        if (!sent && packets[c].size() != 0 && packets[c][0].due <= cycle) begin
          packet_t p;
          p = packets[c].pop_front();
          sent = 1'b1;
          packet_valid <= 1'b1;
          packet.ctx <= CtxW'(c);
          packet.slot <= '0;
          packet.bytes <= 32'(p.bytes);
          packet.stub <= p.flags.stub;
          packet.budget_stub <= p.budget_stub;
          packet.flags <= p.flags;
          packet.written <= p.written;
          packet.refused <= p.refused;
          slots_used[c]--;
          rec_flags[c] = rec_flags[c] | p.flags;
          if (p.flags.stub && (!p.budget_stub || !p.written)) rec_large[c] = 1'b1;
          // words 9 and 10 stop before the first packet with a refused burst
          if (p.refused) rec_refused[c] = 1'b1;
          if (p.written && !rec_refused[c]) begin
            rec_written[c]++;
            rec_bytes[c] += longint'((p.bytes + 31) / 32 * 32);
          end
          // the memory logs the refused burst and halts the context, which
          // ends the segment being read
          if (p.refused) begin
            err_evt_t e;
            e.code = ERR_AXI_RESPONSE;
            e.ctx = CtxW'(c);
            e.seg_num = '0;
            e.detail = 32'h12;
            inject_q.push_back(e);
            ctx_state[c] <= CTX_HALTED;
            stop_context(c, 1'b1);
          end
          // pack raises PACKET_TOO_LARGE with the packet it did not fit
          if (p.flags.stub && (!p.budget_stub || !p.written)) begin
            err_evt_t e;
            e.code = ERR_PACKET_TOO_LARGE;
            e.ctx = CtxW'(c);
            e.seg_num = '0;
            e.detail = 32'(p.bytes);
            inject_q.push_back(e);
          end
          if (p.late_entry || p.stub_late) begin
            late_t l;
            l.due = cycle + 100;
            l.hidden = p.stub_late;
            l.entry.code = ERR_BUDGET_STUB;
            l.entry.ctx = CtxW'(c);
            l.entry.seg_num = '0;
            l.entry.detail = 32'd8;
            late_q.push_back(l);
          end
        end
      end

      // error log: entries of the queues, of the memory and of the bench
      if (jobq_err_valid && jobq_err_ready) begin
        int k;
        k = find_job(int'(jobq_err.ctx), int'(jobq_err.seg_num));
        if (jobq_err.code != ERR_BAD_DESCRIPTOR || k < 0) begin
          fail($sformatf(
               "unexpected entry from the queues: code %0d ctx %0d", jobq_err.code, jobq_err.ctx));
        end else if (jobs[k].status != JOB_REFUSED || (jobq_err.detail != 32'(jobs[k].failed) &&
                                                       !(jobs[k].read_err && jobq_err.detail[7]))) begin
          fail($sformatf(
               "BAD_DESCRIPTOR of ctx %0d entry %0d with detail %h, expected %h",
               jobq_err.ctx,
               jobq_err.seg_num,
               jobq_err.detail,
               jobs[k].failed
               ));
        end
        log_valid <= 1'b1;
        log_entry <= jobq_err;
      end else if (mem_err_valid && mem_err_ready) begin
        int c;
        c = int'(mem_err.ctx);
        if (mem_err.code != ERR_AXI_RESPONSE || !jobs[started_job[c]].cube_err) begin
          fail($sformatf("unexpected memory entry: code %0d ctx %0d", mem_err.code, c));
        end
        log_valid <= 1'b1;
        log_entry <= mem_err;
        // the memory error halts the context, as the core does
        if (ctx_state[c] == CTX_RUNNING) begin
          ctx_state[c] <= CTX_HALTED;
          stop_context(c, 1'b1);
        end
        if (rec_first_err[c] == ERR_NONE) rec_first_err[c] = ERR_AXI_RESPONSE;
      end else if (inject_q.size() != 0) begin
        err_evt_t e;
        e = inject_q.pop_front();
        log_valid <= 1'b1;
        log_entry <= e;
        if (rec_first_err[e.ctx] == ERR_NONE) rec_first_err[e.ctx] = e.code;
      end else if (late_q.size() != 0 && late_q[0].due <= cycle) begin
        err_evt_t e;
        e = late_q.pop_front().entry;
        log_valid <= 1'b1;
        log_entry <= e;
        if (rec_first_err[e.ctx] == ERR_NONE) rec_first_err[e.ctx] = e.code;
      end
    end
  end

  // entries raised and not yet in the log, by context
  always @(negedge clk) begin
    logic [NumCtx-1:0] pending;
    pending = '0;
    if (jobq_err_valid) pending[jobq_err.ctx[CtxIdxW-1:0]] = 1'b1;
    if (mem_err_valid) pending[mem_err.ctx[CtxIdxW-1:0]] = 1'b1;
    foreach (inject_q[i]) pending[inject_q[i].ctx[CtxIdxW-1:0]] = 1'b1;
    foreach (late_q[i]) begin
      if (!late_q[i].hidden || late_q[i].due <= cycle)
        pending[late_q[i].entry.ctx[CtxIdxW-1:0]] = 1'b1;
    end
    log_pending <= pending;
  end

  // sched states: drains end once the context's packets are out and its
  // memory traffic is over
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCtx; c++) begin
        if (ctx_state[c] == CTX_DRAINING && packets[c].size() == 0 && !seg_open[c] &&
            ctx_mem_idle[c]) begin
          ctx_state[c] <= ctx_enable[c] ? CTX_RUNNING : CTX_DISABLED;
        end
        if (ctx_state[c] == CTX_HALTED && resume[c]) ctx_state[c] <= CTX_RUNNING;
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < NumCtx; c++) begin
      src_tready[c] <= chance(ready_pct[c]);
      slot_avail[c] <= (ctx_state[c] == CTX_RUNNING) && (slots_used[c] < 2);
      open_room[c]  <= !seg_open[c];
    end
    job_start_ready <= chance(70);
  end

  always @(negedge clk) begin
    jobq_err_ready <= chance(80);
    mem_err_ready  <= chance(80);
  end

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------

  int exp_head[NumCtx];
  int records[NumCtx];
  int refused_records = 0;
  int status_count[5] = '{default: 0};

  function automatic void check_record(int c);
    int index = exp_head[c];
    int k = find_job(c, index);
    logic [AxiDataW-1:0] beat;
    logic [7:0][31:0] got, want;
    if (k < 0) begin
      fail($sformatf("record of ctx %0d entry %0d, which the bench never wrote", c, index));
      return;
    end
    beat = u_model.peek(queue_base(c) + addr_t'(index) * 64 + 32);
    got  = beat;
    want = '0;
    if (jobs[k].status == JOB_REFUSED) begin
      want[0] = 32'h8000_0000 | (32'(ERR_BAD_DESCRIPTOR) << 8) | 32'(JOB_REFUSED);
      want[4] = 32'(jobs[k].tag);
      want[5] = 32'(jobs[k].failed);
      refused_records++;
    end else begin
      job_status_e status = jobs[k].status;
      err_code_e   first = rec_first_err[c];
      if (status == JOB_DONE && rec_large[c]) status = JOB_TRUNCATED;
      // an entry the bench has not raised yet still belongs to the job
      if (jobs[k].error != ERR_NONE) first = jobs[k].error;
      want[0] = 32'h8000_0000 | (32'(first) << 8) | 32'(status);
      want[1] = 32'(rec_bytes[c]);
      want[2] = 32'(rec_written[c]);
      want[3] = 32'(rec_flags[c]);
      want[4] = 32'(jobs[k].tag);
      if (exp_beats[c].size() != 0 && status inside {JOB_DONE, JOB_TRUNCATED}) begin
        fail($sformatf(
             "ctx %0d entry %0d complete with %0d beats not sent", c, index, exp_beats[c].size()));
      end
    end
    // a read error leaves the tag and the other bits to the data the read
    // returned
    if (jobs[k].read_err) begin
      got[5] = got[5] & 32'h80;
      got[4] = want[4];
    end
    if (got !== want) begin
      fail($sformatf("record of ctx %0d entry %0d: expected %h seen %h", c, index, want, got));
    end
    status_count[want[0][2:0]]++;
    records[c]++;
    exp_head[c] = (index + 1) % Entries;
    exp_beats[c].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic wait_queue(int c, int head, longint limit = 400_000);
    longint start = cycle;
    while (!(32'(queue_status[c].head) == 32'(head) && !queue_status[c].busy &&
             !queue_status[c].aborting)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("ctx %0d did not reach Q_HEAD %0d (at %0d)", c, head, queue_status[c].head));
      end
    end
  endtask

  task automatic set_tail(int c, int tail);
    @(negedge clk);
    queue_tail[c] = QueueIdxW'(tail);
  endtask

  task automatic check_counts(int c, int jobs_done, int skipped);
    if (32'(queue_status[c].jobs) != 32'(jobs_done) ||
        32'(queue_status[c].skipped) != 32'(skipped)) begin
      fail($sformatf(
           "ctx %0d Q_JOBS %0d Q_SKIPPED %0d, expected %0d and %0d",
           c,
           queue_status[c].jobs,
           queue_status[c].skipped,
           jobs_done,
           skipped
           ));
    end
  endtask

  // descriptors good and bad on queue 0, each check bit on its own
  task automatic phase_checks();
    job_t j;
    $display("phase checks");
    ready_pct[0] = 50;
    j = new_job(0, 0, 70, 0, 3, 2);
    add_job(j);
    j = new_job(0, 1, 0, 0, 3, 2);
    add_job(j);
    j = new_job(0, 2, 8, 0, 3, 3);
    add_job(j);
    j = new_job(0, 3, 8, 0, 3, 2);
    j.budget = 7;
    add_job(j);
    j = new_job(0, 4, 8, 0, 3, 2);
    j.reserved13 = 1;
    add_job(j);
    j = new_job(0, 5, 70, 0, 3, 2);
    j.src = in_base(0) + addr_t'(InSize) - 40'h1000;
    add_job(j);
    j = new_job(0, 6, 8, 0, 3, 2);
    j.out_size = 48;
    add_job(j);
    j = new_job(0, 7, 8, 0, 3, 2);
    j.out_base = out_window(0) + addr_t'(OutSize) - 40'h800;
    j.out_size = 'h1000;
    add_job(j);
    j = new_job(0, 8, 8, 0, 3, 2);
    j.csr_refuse = 1'b1;
    add_job(j);
    j = new_job(0, 9, 0, 0, 0, 1);
    j.budget = 0;
    add_job(j);
    j = new_job(0, 10, 64, 1, 1, 1);
    j.inject = ERR_BUDGET_STUB;
    add_job(j);
    j = new_job(0, 11, 128, 0, 3, 2);
    j.unwritten_seg = 1;
    add_job(j);
    set_tail(0, 12);
    wait_queue(0, 12);
    check_counts(0, 12, 0);
    if (queue_status[0].last_status != JOB_TRUNCATED) fail("Q_STATUS last status");
  endtask

  // a descriptor read answered with an error refuses it and halts nothing
  task automatic phase_read_error();
    job_t j;
    $display("phase descriptor read error");
    j = new_job(0, 12, 8, 0, 3, 2);
    j.read_err = 1'b1;
    add_job(j);
    j = new_job(0, 13, 10, 0, 3, 2);
    add_job(j);
    set_tail(0, 14);
    wait_queue(0, 14);
    check_counts(0, 14, 0);
    if (ctx_state[0] != CTX_RUNNING) fail("a descriptor read error halted the context");
  endtask

  // two queues at once, one port always ready and one slow
  task automatic phase_interleaved();
    job_t j;
    $display("phase two queues interleaved");
    ready_pct[1] = 100;
    ready_pct[2] = 40;
    j = new_job(1, 0, 100, 1, 1, 1);
    add_job(j);
    j = new_job(1, 1, 65, 1, 1, 1);
    j.bil = 1'b1;
    add_job(j);
    j = new_job(1, 2, 64, 1, 1, 1);
    add_job(j);
    j = new_job(2, 0, 64, 0, 7, 3);
    add_job(j);
    j = new_job(2, 1, 1, 0, 7, 3);
    add_job(j);
    j = new_job(2, 2, 130, 0, 7, 3);
    j.bil = 1'b1;
    add_job(j);
    @(negedge clk);
    queue_tail[1] = 3;
    queue_tail[2] = 3;
    wait_queue(1, 3);
    wait_queue(2, 3);
    check_counts(1, 3, 0);
    check_counts(2, 3, 0);
  endtask

  // abort in the middle of a job with four entries pending; a tail written in
  // the abort cycle counts after the abort
  task automatic phase_abort();
    job_t j;
    $display("phase abort");
    ready_pct[3] = 30;
    for (int i = 0; i < 5; i++) begin
      j = new_job(3, i, 200, 0, 3, 2);
      if (i == 0) j.status = JOB_ABORTED;
      add_job(j);
    end
    for (int i = 5; i < 7; i++) begin
      j = new_job(3, i, 20, 0, 3, 2);
      add_job(j);
    end
    set_tail(3, 5);
    while (beats_seen[3] < 1500) @(negedge clk);
    if (!queue_status[3].waiting) fail("ctx 3 holds no fetched descriptor at the abort");
    // csr pulses ABORT with the reset of the context, and sched drains from
    // the next cycle
    queue_abort[3] = 1'b1;
    @(negedge clk);
    queue_abort[3] = 1'b0;
    queue_tail[3]  = 7;
    ctx_state[3] <= CTX_DRAINING;
    stop_context(3, 1'b0);
    // entries 1 to 4 are skipped, never read again
    while (queue_status[3].aborting) @(negedge clk);
    if (32'(queue_status[3].head) != 32'd5) fail("Q_HEAD after the abort");
    exp_head[3] = 5;
    check_counts(3, 1, 4);
    wait_queue(3, 7);
    check_counts(3, 3, 4);
  endtask

  // a cube read answered with an error halts the context; the queue waits for
  // RESUME before its next job
  task automatic phase_cube_error();
    job_t j;
    int   starts_before;
    $display("phase cube read error");
    j = new_job(1, 3, 100, 1, 1, 1);
    j.cube_err = 1'b1;
    j.status = JOB_ERROR;
    add_job(j);
    j = new_job(1, 4, 20, 1, 1, 1);
    add_job(j);
    set_tail(1, 5);
    wait_queue(1, 4);
    if (ctx_state[1] != CTX_HALTED) fail("ctx 1 not halted by the read error");
    starts_before = int'(starts_seen[1]);
    repeat (3000) @(negedge clk);
    if (int'(starts_seen[1]) != starts_before) fail("ctx 1 started a job while halted");
    resume[1] = 1'b1;
    @(negedge clk);
    resume[1] = 1'b0;
    wait_queue(1, 5);
    check_counts(1, 5, 0);
  endtask

  // one port always ready takes a cube at full rate, then four at once
  task automatic phase_full_rate();
    job_t j;
    longint start, beats;
    int target[NumCtx];
    real one_rate, all_rate;
    $display("phase full rate");
    for (int c = 0; c < NumCtx; c++) ready_pct[c] = 100;
    j = new_job(2, 3, 64, 3, 7, 3);
    add_job(j);
    beats_seen[2] = 0;
    set_tail(2, 4);
    wait_queue(2, 4);
    one_rate = real'(beats_seen[2]) / real'(last_beat[2] - first_beat[2] + 1);
    $display("full rate: one port, %0d beats in %0d cycles, %.3f beats per clock", beats_seen[2],
             last_beat[2] - first_beat[2] + 1, one_rate);
    for (int c = 0; c < NumCtx; c++) begin
      j = new_job(c, int'(queue_status[c].head), 64, 1, 7, 3);
      add_job(j);
      beats_seen[c] = 0;
    end
    @(negedge clk);
    start = cycle;
    for (int c = 0; c < NumCtx; c++) begin
      target[c] = (exp_head[c] + 1) % Entries;
      queue_tail[c] = QueueIdxW'(target[c]);
    end
    for (int c = 0; c < NumCtx; c++) wait_queue(c, target[c]);
    beats = 0;
    for (int c = 0; c < NumCtx; c++) beats += beats_seen[c];
    begin
      longint first = first_beat[0], last = last_beat[0];
      for (int c = 1; c < NumCtx; c++) begin
        if (first_beat[c] < first) first = first_beat[c];
        if (last_beat[c] > last) last = last_beat[c];
      end
      all_rate = real'(beats) / real'(last - first + 1);
      $display(
          "full rate: four ports, %0d beats in %0d cycles, %.3f beats (%.3f samples) per clock",
          beats, last - first + 1, all_rate, 2.0 * all_rate);
    end
    // the specification's aggregate rate is one sample a clock
    if (one_rate < 0.5 || all_rate < 0.5) fail("source below one sample per clock");
  endtask

  // The last packet's entry reaches the log 100 clocks after the packet, and
  // the record must still name it.
  task automatic phase_late_entry();
    job_t j;
    int   head = int'(queue_status[3].head);
    $display("phase late entry");
    j = new_job(3, head, 70, 0, 3, 2);
    j.late_entry = 1'b1;
    add_job(j);
    set_tail(3, head + 1);
    wait_queue(3, head + 1);
    if (late_q.size() != 0) fail("late entry still waiting after the record");
  endtask

  // Disabling a context in mid-job completes the job as ABORTED once the
  // drain is over; the next entry stays pending until the context is enabled.
  task automatic phase_disable();
    job_t j;
    int head = int'(queue_status[2].head);
    int jobs_before = int'(queue_status[2].jobs);
    int starts_before;
    longint start;
    $display("phase disable");
    ready_pct[2] = 30;
    j = new_job(2, head, 200, 0, 3, 2);
    j.status = JOB_ABORTED;
    add_job(j);
    j = new_job(2, head + 1, 20, 0, 3, 2);
    add_job(j);
    beats_seen[2] = 0;
    set_tail(2, head + 2);
    while (beats_seen[2] < 1500) @(negedge clk);
    ctx_enable[2] = 1'b0;
    ctx_state[2] <= CTX_DRAINING;
    stop_context(2, 1'b0);
    starts_before = int'(starts_seen[2]);
    start = cycle;
    while (32'(queue_status[2].jobs) != 32'(jobs_before + 1)) begin
      @(negedge clk);
      if (cycle - start > 100_000) begin
        fail("no record for the job of the disabled context");
        break;
      end
    end
    repeat (2000) @(negedge clk);
    if (ctx_state[2] != CTX_DISABLED) fail("ctx 2 not disabled after its drain");
    if (32'(queue_status[2].head) != 32'(head + 1)) fail("Q_HEAD after the disabled job");
    if (queue_status[2].last_status != JOB_ABORTED) fail("Q_STATUS after the disabled job");
    if (int'(starts_seen[2]) != starts_before) fail("ctx 2 started a job while disabled");
    // csr latches RING_BASE and RING_SIZE again at the enable
    region[2].ring_base = out_window(2);
    region[2].ring_size = 32'(OutSize);
    ctx_enable[2] = 1'b1;
    ctx_state[2] <= CTX_RUNNING;
    wait_queue(2, head + 2);
    check_counts(2, jobs_before + 2, 0);
  endtask

  // A RESET in mid-job drains the context, which stays enabled: the job is
  // completed as ABORTED and the next entry runs without a skip.
  task automatic phase_reset();
    job_t j;
    int   head = int'(queue_status[2].head);
    int   jobs_before = int'(queue_status[2].jobs);
    int   skipped_before = int'(queue_status[2].skipped);
    $display("phase reset");
    ready_pct[2] = 30;
    j = new_job(2, head, 200, 0, 3, 2);
    j.status = JOB_ABORTED;
    add_job(j);
    j = new_job(2, (head + 1) % Entries, 20, 0, 3, 2);
    add_job(j);
    beats_seen[2] = 0;
    set_tail(2, (head + 2) % Entries);
    while (beats_seen[2] < 1500) @(negedge clk);
    ctx_state[2] <= CTX_DRAINING;
    stop_context(2, 1'b0);
    wait_queue(2, (head + 2) % Entries);
    if (ctx_state[2] != CTX_RUNNING) fail("ctx 2 not running after its drain");
    check_counts(2, jobs_before + 2, skipped_before);
  endtask

  // ABORT of a disabled queue skips its pending entries at once, and the
  // entry added after the enable runs.
  task automatic phase_abort_disabled();
    job_t j;
    int   head = int'(queue_status[1].head);
    int   jobs_before = int'(queue_status[1].jobs);
    int   skipped_before = int'(queue_status[1].skipped);
    $display("phase abort while disabled");
    ctx_enable[1] = 1'b0;
    ctx_state[1] <= CTX_DISABLED;
    for (int i = 0; i < 3; i++) begin
      j = new_job(1, (head + i) % Entries, 20, 1, 1, 1);
      add_job(j);
    end
    set_tail(1, (head + 2) % Entries);
    repeat (20) @(negedge clk);
    queue_abort[1] = 1'b1;
    @(negedge clk);
    queue_abort[1] = 1'b0;
    repeat (50) @(negedge clk);
    if (queue_status[1].aborting) fail("ctx 1 still aborting while disabled");
    if (32'(queue_status[1].head) != 32'((head + 2) % Entries)) fail("Q_HEAD after the abort");
    check_counts(1, jobs_before, skipped_before + 2);
    exp_head[1] = (head + 2) % Entries;
    // csr latches RING_BASE and RING_SIZE again at the enable
    region[1].ring_base = out_window(1);
    region[1].ring_size = 32'(OutSize);
    ctx_enable[1] = 1'b1;
    ctx_state[1] <= CTX_RUNNING;
    set_tail(1, (head + 3) % Entries);
    wait_queue(1, (head + 3) % Entries);
    check_counts(1, jobs_before + 1, skipped_before + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Requests that meet on one queue, each forced in its exact cycle
  // ---------------------------------------------------------------------------

  task automatic wait_idle(int c, longint limit = 100_000);
    longint start = cycle;
    while (queue_status[c].busy || queue_status[c].aborting) begin
      @(negedge clk);
      if (cycle - start > limit) fail($sformatf("ctx %0d still busy or aborting", c));
    end
  endtask

  task automatic enable_again(int c);
    // csr latches RING_BASE and RING_SIZE again at the enable
    region[c].ring_base = out_window(c);
    region[c].ring_size = 32'(OutSize);
    ctx_enable[c] = 1'b1;
    ctx_state[c] <= CTX_RUNNING;
    @(negedge clk);
  endtask

  // A RESET drains the context after csr has taken the job's start and
  // before it answers: the job ends ABORTED with nothing written, and the
  // next entry runs without a skip.
  task automatic phase_reset_at_start();
    job_t j;
    int   c = 2;
    int   head = int'(queue_status[c].head);
    int   jobs_before = int'(queue_status[c].jobs);
    int   skipped_before = int'(queue_status[c].skipped);
    $display("phase reset before the start is answered");
    ready_pct[c] = 100;
    j = new_job(c, head, 20, 0, 3, 2);
    j.status = JOB_ABORTED;
    add_job(j);
    j = new_job(c, (head + 1) % Entries, 20, 0, 3, 2);
    add_job(j);
    // the answer comes long after the drain, which ends once the read of
    // the next descriptor is in
    ack_delay = 400;
    set_tail(c, (head + 2) % Entries);
    while (pending_ack_ctx != c) @(negedge clk);
    ack_delay = 3;
    repeat (5) @(negedge clk);
    ctx_state[c] <= CTX_DRAINING;
    wait_queue(c, (head + 2) % Entries);
    check_counts(c, jobs_before + 2, skipped_before);
  endtask

  // A 200-line job that will end ABORTED, followed by short entries that
  // stay pending, and 1,000 of its beats sent
  task automatic start_long_job(int c, int pending);
    job_t j;
    int   head = int'(queue_status[c].head);
    ready_pct[c] = 30;
    j = new_job(c, head, 200, 0, 3, 2);
    j.status = JOB_ABORTED;
    add_job(j);
    for (int i = 1; i <= pending; i++) add_job(new_job(c, (head + i) % Entries, 20, 0, 3, 2));
    beats_seen[c] = 0;
    set_tail(c, (head + pending + 1) % Entries);
    while (beats_seen[c] < 1000) @(negedge clk);
  endtask

  task automatic check_skip(int c, int head, int jobs_done, int skipped);
    if (32'(queue_status[c].head) != 32'(head % Entries)) begin
      fail($sformatf(
           "ctx %0d Q_HEAD %0d after the abort, expected %0d",
           c,
           queue_status[c].head,
           head % Entries
           ));
    end
    check_counts(c, jobs_done, skipped);
    exp_head[c] = head % Entries;
  endtask

  // ABORT reaches the queue in the cycle its context is disabled: the job
  // ends ABORTED and the pending entries are skipped all the same.
  task automatic phase_abort_at_disable();
    int c = 1;
    int head = int'(queue_status[c].head);
    int jobs_before = int'(queue_status[c].jobs);
    int skipped_before = int'(queue_status[c].skipped);
    $display("phase abort in the cycle of the disable");
    start_long_job(c, 2);
    queue_abort[c] = 1'b1;
    ctx_enable[c]  = 1'b0;
    @(negedge clk);
    queue_abort[c] = 1'b0;
    ctx_state[c] <= CTX_DRAINING;
    stop_context(c, 1'b0);
    wait_idle(c);
    check_skip(c, head + 3, jobs_before + 1, skipped_before + 2);
    while (ctx_state[c] != CTX_DISABLED) @(negedge clk);
    // the skipped entries never run, even with the enable right after the skip
    enable_again(c);
    repeat (3000) @(negedge clk);
    check_counts(c, jobs_before + 1, skipped_before + 2);
  endtask

  // The context is disabled while the drain of an abort runs: the abort
  // still skips the pending entries once the job's record is written.
  task automatic phase_disable_in_abort();
    int c = 1;
    int head = int'(queue_status[c].head);
    int jobs_before = int'(queue_status[c].jobs);
    int skipped_before = int'(queue_status[c].skipped);
    $display("phase disable while an abort runs");
    start_long_job(c, 2);
    queue_abort[c] = 1'b1;
    @(negedge clk);
    queue_abort[c] = 1'b0;
    ctx_state[c] <= CTX_DRAINING;
    stop_context(c, 1'b0);
    // the packet of the open segment keeps the drain going for 150 cycles
    repeat (20) @(negedge clk);
    if (ctx_state[c] != CTX_DRAINING || !queue_status[c].aborting) fail("ctx 1 drain already over");
    ctx_enable[c] = 1'b0;
    wait_idle(c);
    check_skip(c, head + 3, jobs_before + 1, skipped_before + 2);
    while (ctx_state[c] != CTX_DISABLED) @(negedge clk);
    enable_again(c);
  endtask

  // ABORT of a disabled queue whose Q_ENTRIES was rewritten after the disable:
  // the skip is counted in the new ring, which the next enable latches.
  task automatic phase_abort_new_ring();
    int c = 1;
    int head = int'(queue_status[c].head);
    int jobs_before = int'(queue_status[c].jobs);
    int skipped_before = int'(queue_status[c].skipped);
    int ring = Entries + 4;
    int tail = 1;
    $display("phase abort while disabled, Q_ENTRIES rewritten");
    if (head <= tail) fail("phase needs Q_HEAD above 1");
    ctx_enable[c] = 1'b0;
    ctx_state[c] <= CTX_DISABLED;
    repeat (5) @(negedge clk);
    queue_entries[c] = QueueIdxW'(ring);
    queue_tail[c] = QueueIdxW'(tail);
    @(negedge clk);
    queue_abort[c] = 1'b1;
    @(negedge clk);
    queue_abort[c] = 1'b0;
    wait_idle(c, 1000);
    // entries head to ring - 1 and 0 of the new ring
    check_skip(c, tail, jobs_before, skipped_before + (tail + ring - head));
    // back to the bench's ring before the enable latches it
    queue_entries[c] = QueueIdxW'(Entries);
    enable_again(c);
    add_job(new_job(c, tail, 20, 1, 1, 1));
    set_tail(c, tail + 1);
    wait_queue(c, tail + 1);
    check_counts(c, jobs_before + 1, skipped_before + (tail + ring - head));
  endtask

  // Q_TAIL moves in the cycle the abort reaches the queue: that write came
  // before the ABORT write, so its entry is skipped as well; the entry added
  // a cycle later runs after the abort.
  task automatic phase_tail_at_abort();
    int c = 3;
    int head = int'(queue_status[c].head);
    int jobs_before = int'(queue_status[c].jobs);
    int skipped_before = int'(queue_status[c].skipped);
    $display("phase Q_TAIL in the abort cycle");
    for (int i = 3; i < 5; i++) add_job(new_job(c, (head + i) % Entries, 20, 0, 3, 2));
    start_long_job(c, 2);
    queue_abort[c] = 1'b1;
    queue_tail[c]  = QueueIdxW'((head + 4) % Entries);
    @(negedge clk);
    queue_abort[c] = 1'b0;
    queue_tail[c]  = QueueIdxW'((head + 5) % Entries);
    ctx_state[c] <= CTX_DRAINING;
    stop_context(c, 1'b0);
    while (queue_status[c].aborting) @(negedge clk);
    check_skip(c, head + 4, jobs_before + 1, skipped_before + 3);
    wait_queue(c, (head + 5) % Entries);
    check_counts(c, jobs_before + 2, skipped_before + 3);
  endtask

  // Q_TAIL moves in the cycle Q_HEAD moves onto the old tail: the queue is
  // not empty after that cycle and takes the new entry.
  task automatic phase_tail_at_head_move();
    int c = 3;
    int head = int'(queue_status[c].head);
    int jobs_before = int'(queue_status[c].jobs);
    $display("phase Q_TAIL in the cycle Q_HEAD moves");
    ready_pct[c] = 100;
    add_job(new_job(c, head, 20, 0, 3, 2));
    add_job(new_job(c, (head + 1) % Entries, 20, 0, 3, 2));
    set_tail(c, (head + 1) % Entries);
    while (!u_dut.rec_done[c]) @(negedge clk);
    queue_tail[c] = QueueIdxW'((head + 2) % Entries);
    @(negedge clk);
    if (32'(queue_status[c].head) != 32'((head + 1) % Entries)) fail("Q_HEAD did not move");
    wait_queue(c, (head + 2) % Entries, 100_000);
    check_counts(c, jobs_before + 2, int'(queue_status[c].skipped));
  endtask

  // The last packet is a budget stub whose entry is raised 100 cycles after
  // the packet is reported; the record still waits for it and names it.
  task automatic phase_entry_after_packet();
    job_t j;
    int   c = 0;
    int   head = int'(queue_status[c].head);
    $display("phase stub entry after its packet");
    ready_pct[c] = 100;
    j = new_job(c, head, 70, 0, 3, 2);
    j.stub_late = 1'b1;
    j.error = ERR_BUDGET_STUB;
    add_job(j);
    set_tail(c, (head + 1) % Entries);
    wait_queue(c, (head + 1) % Entries);
    if (late_q.size() != 0) fail("stub entry still to come after the record");
  endtask

  // The last packet is a budget stub that found no room in the job buffer:
  // flagged stub and truncated, not written, with PACKET_TOO_LARGE at once and
  // BUDGET_STUB raised 100 cycles later. The record waits for both entries.
  task automatic phase_unfit_stub();
    job_t j;
    int   c = 0;
    int   head = int'(queue_status[c].head);
    int   jobs_before = int'(queue_status[c].jobs);
    $display("phase budget stub with no room, its entry after the packet");
    ready_pct[c] = 100;
    j = new_job(c, head, 70, 0, 3, 2);
    j.unfit_stub_seg = 1;
    j.status = JOB_TRUNCATED;
    add_job(j);
    set_tail(c, (head + 1) % Entries);
    wait_queue(c, (head + 1) % Entries);
    if (late_q.size() != 0) fail("stub entry still to come after the record");
    check_counts(c, jobs_before + 1, int'(queue_status[c].skipped));
  endtask

  // The second packet of a three-segment job comes from a segment with a
  // coded-area stop: its CODED_AREA_FULL entry is in the log before the
  // packet, which has the truncated flag. The record is DONE, names the entry
  // in word 8 and has the flag in word 11.
  task automatic phase_area_stop();
    job_t j;
    int   c = 2;
    int   head = int'(queue_status[c].head);
    int   jobs_before = int'(queue_status[c].jobs);
    $display("phase coded-area stop in the second packet");
    ready_pct[c] = 100;
    j = new_job(c, head, 150, 0, 3, 2);
    j.area_seg = 1;
    add_job(j);
    set_tail(c, (head + 1) % Entries);
    wait_queue(c, (head + 1) % Entries);
    if (queue_status[c].last_status != JOB_DONE) fail("Q_STATUS last status after an area stop");
    check_counts(c, jobs_before + 1, int'(queue_status[c].skipped));
  endtask

  // The second packet of a three-segment job has a write burst refused: the
  // context halts, and the ERROR record counts the first packet only. The
  // queue takes its next job after RESUME.
  task automatic phase_write_refused();
    job_t j;
    int   c = 1;
    int   head = int'(queue_status[c].head);
    $display("phase job buffer write refused");
    ready_pct[c] = 100;
    j = new_job(c, head, 150, 0, 3, 2);
    j.refused_seg = 1;
    j.status = JOB_ERROR;
    add_job(j);
    add_job(new_job(c, (head + 1) % Entries, 20, 0, 3, 2));
    set_tail(c, (head + 2) % Entries);
    wait_queue(c, (head + 1) % Entries);
    if (ctx_state[c] != CTX_HALTED) fail("ctx 1 not halted by the refused write");
    repeat (500) @(negedge clk);
    if (32'(queue_status[c].head) != 32'((head + 1) % Entries)) fail("a job ran while halted");
    resume[c] = 1'b1;
    @(negedge clk);
    resume[c] = 1'b0;
    wait_queue(c, (head + 2) % Entries);
  endtask

  // ABORT of a disabled queue whose Q_ENTRIES was rewritten below Q_HEAD:
  // the entries from Q_HEAD on are outside the ring, so the skip counts the
  // Q_TAIL entries below the tail and Q_HEAD becomes Q_TAIL.
  task automatic phase_abort_shrunk_ring();
    int c = 2;
    int head;
    int jobs_before;
    int skipped_before;
    int ring = 3;
    int tail = 1;
    $display("phase abort while disabled, Q_ENTRIES below Q_HEAD");
    ready_pct[c] = 100;
    head = int'(queue_status[c].head);
    while (head <= ring + tail) begin
      add_job(new_job(c, head, 8, 0, 3, 2));
      set_tail(c, (head + 1) % Entries);
      wait_queue(c, (head + 1) % Entries);
      head = int'(queue_status[c].head);
    end
    jobs_before = int'(queue_status[c].jobs);
    skipped_before = int'(queue_status[c].skipped);
    if (head <= ring + tail) fail("phase needs Q_HEAD above Q_ENTRIES + Q_TAIL");
    ctx_enable[c] = 1'b0;
    ctx_state[c] <= CTX_DISABLED;
    repeat (5) @(negedge clk);
    queue_entries[c] = QueueIdxW'(ring);
    queue_tail[c] = QueueIdxW'(tail);
    @(negedge clk);
    queue_abort[c] = 1'b1;
    @(negedge clk);
    queue_abort[c] = 1'b0;
    wait_idle(c, 1000);
    check_skip(c, tail, jobs_before, skipped_before + tail);
    queue_entries[c] = QueueIdxW'(Entries);
    enable_again(c);
    add_job(new_job(c, tail, 20, 1, 1, 1));
    set_tail(c, tail + 1);
    wait_queue(c, tail + 1);
    check_counts(c, jobs_before + 1, skipped_before + tail);
  endtask

  // A descriptor read waits at the AR port while its context is disabled and
  // the queue's ring and input window shrink under it, as a new enable would
  // latch them. The burst keeps the window it was issued in.
  task automatic phase_window_shrink();
    int c = 3;
    int head = int'(queue_status[c].head);
    queue_cfg_t saved = queue_cfg[c];
    longint start;
    $display("phase smaller window under a read in flight");
    ready_pct[c] = 100;
    add_job(new_job(c, head, 20, 0, 3, 2));
    u_model.set_backpressure(10, 10, 100, 10, 10);
    set_tail(c, (head + 1) % Entries);
    start = cycle;
    while (!(arvalid && arid == 6'(9))) begin
      @(negedge clk);
      if (cycle - start > 1000) begin
        fail("no descriptor read at the AR port");
        break;
      end
    end
    ctx_enable[c] = 1'b0;
    ctx_state[c] <= CTX_DISABLED;
    @(negedge clk);
    queue_cfg[c].entries = QueueIdxW'(head);
    queue_cfg[c].in_size = 32'(queue_base(c) - in_base(c)) + 32'(head * 64);
    repeat (20) @(negedge clk);
    u_model.set_backpressure(10, 10, 10, 10, 10);
    while (arvalid || u_model.reads_open() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    queue_cfg[c] = saved;
    repeat (5) @(negedge clk);
    enable_again(c);
    wait_queue(c, (head + 1) % Entries);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  localparam string MeetingPhases[12] = '{
      "reset_at_start",
      "abort_at_disable",
      "disable_in_abort",
      "abort_new_ring",
      "tail_at_abort",
      "tail_at_head_move",
      "entry_after_packet",
      "window_shrink",
      "unfit_stub",
      "write_refused",
      "abort_shrunk_ring",
      "area_stop"
  };
  string only;

  task automatic run_phase(string name);
    case (name)
      "reset_at_start": phase_reset_at_start();
      "abort_at_disable": phase_abort_at_disable();
      "disable_in_abort": phase_disable_in_abort();
      "abort_new_ring": phase_abort_new_ring();
      "tail_at_abort": phase_tail_at_abort();
      "tail_at_head_move": phase_tail_at_head_move();
      "entry_after_packet": phase_entry_after_packet();
      "window_shrink": phase_window_shrink();
      "unfit_stub": phase_unfit_stub();
      "write_refused": phase_write_refused();
      "abort_shrunk_ring": phase_abort_shrunk_ring();
      "area_stop": phase_area_stop();
      default: fail($sformatf("unknown phase %s", name));
    endcase
  endtask

  initial begin
    longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (seed * 64'h9E37_79B9_7F4A_7C15);
    if (rng_state == 0) rng_state = 1;
    $display("tb_jobq seed %0d", seed);

    for (int c = 0; c < NumCtx; c++) begin
      region[c].work_base = 40'h03_0000_0000 + addr_t'(c) * 40'h100_0000;
      region[c].work_size = 32'h10_0000;
      region[c].ring_base = out_window(c);
      region[c].ring_size = 32'(OutSize);
      layout[c] = '0;
      queue_cfg[c].queue_base = queue_base(c);
      queue_cfg[c].entries = QueueIdxW'(Entries);
      queue_cfg[c].in_base = in_base(c);
      queue_cfg[c].in_size = 32'(InSize);
      queue_tail[c] = '0;
      queue_entries[c] = QueueIdxW'(Entries);
      queue_abort[c] = 1'b0;
      ctx_state[c] <= CTX_DISABLED;
      ready_pct[c] = 100;
      seg_open[c] = 1'b0;
      slots_used[c] = 0;
      beats_seen[c] = 0;
      exp_head[c] = 0;
      records[c] = 0;
      cur_job[c] = 0;
      started_job[c] = 0;
      starts_seen[c] = 0;
      cur_line_beats[c] = 1;
    end
    ctx_enable = '0;
    resume = '0;
    u_model.set_backpressure(10, 10, 10, 10, 10);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    ctx_enable = '1;
    for (int c = 0; c < NumCtx; c++) ctx_state[c] <= CTX_RUNNING;
    repeat (10) @(negedge clk);

    // +test= runs one phase of meeting requests on its own
    if ($value$plusargs("test=%s", only)) begin
      // two short jobs per queue first, so that every Q_HEAD is above 1
      for (int c = 0; c < NumCtx; c++) begin
        for (int i = 0; i < 2; i++) add_job(new_job(c, i, 8, 0, 3, 2));
        queue_tail[c] = 2;
      end
      for (int c = 0; c < NumCtx; c++) wait_queue(c, 2);
      run_phase(only);
      // the last record is checked at the clock after Q_HEAD moves
      repeat (4) @(negedge clk);
    end else begin
      fork
        begin
          phase_checks();
          phase_read_error();
        end
        phase_interleaved();
        phase_abort();
      join
      phase_cube_error();
      phase_full_rate();
      phase_late_entry();
      phase_disable();
      phase_reset();
      phase_abort_disabled();
      foreach (MeetingPhases[i]) run_phase(MeetingPhases[i]);
    end

    if (u_model.protocol_errors != 0) fail("the memory model saw protocol errors");
    $display(
        "records: %0d %0d %0d %0d per queue, %0d refused; status DONE %0d REFUSED %0d ABORTED %0d TRUNCATED %0d ERROR %0d",
        records[0], records[1], records[2], records[3], refused_records, status_count[0],
        status_count[1], status_count[2], status_count[3], status_count[4]);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    for (int c = 0; c < NumCtx; c++) begin
      $display(
          "ctx %0d: state %0d Q_HEAD %0d tail %0d busy %0d waiting %0d aborting %0d jobs %0d, beats %0d left %0d, packets queued %0d, open %0d, slots %0d",
          c, ctx_state[c], queue_status[c].head, queue_tail[c], queue_status[c].busy,
          queue_status[c].waiting, queue_status[c].aborting, queue_status[c].jobs, beats_seen[c],
          exp_beats[c].size(), packets[c].size(), seg_open[c], slots_used[c]);
    end
    fail("watchdog");
  end

endmodule
