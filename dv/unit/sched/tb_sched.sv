// Scheduler bench: behavioral ingest, vdwt, treeprep, lanes, rda and pack
// around ith_sched. Checks that every group of every segment is dispatched
// exactly once, packets come out in segment order per context, drains and
// halts complete, measures the fair share of lane cycles (target 2) in
// strict-share mode, the idle share of a context without work, one context
// alone in lending mode, the lane-enable mask, the wait bound, two opens
// back to back on the pair offer, a RESET of a halted context, a RESUME
// written while a halt still drains, the estimate
// after a job start and an open that arrives after its context was disabled.
// A group goes only to a lane whose work ahead is within its estimate of the
// least (an eighth of it for a segment's last group), and some groups must be
// held for such a lane.
// Lanes of contexts 1 and 2 report a coded-area stop now and then: such a
// segment must get the truncated flag and exactly one CODED_AREA_FULL entry,
// logged before its pack job, and no other segment either. The lanes report
// their cutoffs to rda before their results to sched, as the real ones do
// while the store drains, and rda must be able to start a segment in between.
// A segment-buffer slot comes back when vdwt's reads of the segment's last
// band block have returned, and no segment may open in a slot with reads
// still out; some must open in a slot given back before vdwt was done.
// Bursts answered with an error are marked now and then on a segment-buffer
// slot during reception and on a coding slot at a lane result, and once on
// staging as context 1 halts: exactly the segments holding those slots, and
// the one being received at the staging mark, must reach pack with the
// error flag.

module tb_sched;
  import ith_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam longint unsigned Watchdog = 8_000_000;
  localparam int unsigned W8 = 16;
  // Treeprep loads a group in 32 NB clocks. At NB 2 the lanes' costs of 800 to
  // 1,200 cycles a lossy group are about 8 lane cycles a coefficient, as at the
  // top, so the lanes and not treeprep bound the rate.
  localparam int unsigned Nb = 2;
  // NB of context 2 after its job start
  localparam int unsigned JobStartNb = 16;
  localparam int unsigned MaxLaneCost = 2400;
  localparam int unsigned MeasureClocks = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] ctx_enable, ctx_cfg_ok, ctx_reset_req, ctx_resume, ctx_halt_req, ctx_mem_idle;
  logic [NumCtx-1:0] ctx_job_start;
  geom_t [NumCtx-1:0] geom;
  logic [NumCtx-1:0][7:0] weight;
  logic share_lending;
  logic [NumLanes-1:0] lane_enable;
  ctx_state_e [NumCtx-1:0] ctx_state;
  logic [NumCtx-1:0][EpochW-1:0] ctx_epoch;
  logic [NumCtx-1:0] ctx_drain_done;
  logic [NumCtx-1:0][23:0] last_seg_num;
  logic [NumCtx-1:0] slot_avail;
  logic [NumCtx-1:0][SlotW-1:0] slot_id;
  logic [NumCtx-1:0] slot_pair;
  logic
      seg_open_valid,
      seg_open_ready,
      seg_close_valid,
      seg_close_ready,
      seg_flushed_valid,
      seg_flushed_ready;
  seg_open_t seg_open;
  seg_close_t seg_close;
  seg_flushed_t seg_flushed;
  logic vdwt_job_valid, vdwt_job_ready, vdwt_done_valid, vdwt_done_ready;
  vdwt_job_t  vdwt_job;
  vdwt_done_t vdwt_done;
  logic [NumCtx-1:0] vdwt_read_done;
  logic prep_job_valid, prep_job_ready;
  lane_job_t prep_job;
  logic [NumLanes-1:0] bank_free;
  logic lane_done_valid, lane_done_ready;
  lane_done_t lane_done;
  logic rda_job_valid, rda_job_ready, rda_done_valid, rda_done_ready;
  rda_job_t rda_job;
  seg_flushed_t rda_done;
  logic pack_job_valid, pack_job_ready, pack_done_valid, pack_done_ready;
  pack_job_t  pack_job;
  pack_done_t pack_done;
  logic err_valid, err_ready;
  err_evt_t err;
  logic [NumCtx-1:0] pack_room;
  logic [NumCtx-1:0] ring_wait;
  logic [NumCtx-1:0] ctx_draining;
  logic [NumCtx-1:0][31:0] ring_free;
  err_mark_t [NumCtx-1:0] rd_mark, wr_mark;

  // Rings: every ring has room for any packet unless the bench holds its reads,
  // when it takes exactly one unread packet (64 bytes, a budget of 0).
  bit ring_held[NumCtx];
  int unread[NumCtx];
  int order_stuck;
  // allocations taken while a packet of the same context was being packed
  int overlapped;
  logic [NumCtx-1:0][31:0] ring_size;

  // An exact ring counts its free bytes. The bench takes a packet's 64 bytes
  // as it reports the packet, and sched gets the count three clocks late, as
  // from ith_sched_ring. The copies are taken on the falling edge so that the
  // bench processes can write the count at any rising edge.
  bit ring_exact[NumCtx];
  int exact_free[NumCtx];
  int exact_written[NumCtx];
  bit report_hold[NumCtx];
  logic [NumCtx-1:0][2:0][31:0] exact_late;

  always @(negedge clk) begin
    for (int c = 0; c < NumCtx; c++) exact_late[c] <= {exact_late[c][1:0], 32'(exact_free[c])};
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ring_free[c] = ring_held[c] ? ((unread[c] > 0) ? 32'd0 : 32'd64) : 32'h0010_0000;
      ring_size[c] = ring_held[c] ? 32'd96 : 32'h0010_0020;
      if (ring_exact[c]) begin
        ring_free[c] = exact_late[c][2];
        ring_size[c] = 32'h0000_1000;
      end
    end
  end

  // In an exact ring every packet from the oldest unwritten one up to the
  // one taken must fit, 64 bytes each.
  task automatic check_exact_room(input int c, input int seg, input string what);
    int ahead;
    ahead = seg - exact_written[c] + 1;
    if (ring_exact[c] && 64 * ahead > exact_free[c])
      fail($sformatf("context %0d: %s of segment %0d with %0d free bytes for %0d packets",
                     c, what, seg, exact_free[c], ahead));
  endtask

  ith_sched #(
      .NumCtx(NumCtx)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ctx_enable_i(ctx_enable),
      .ctx_cfg_ok_i(ctx_cfg_ok),
      .geom_i(geom),
      .weight_i(weight),
      .share_lending_i(share_lending),
      .lane_enable_i(lane_enable),
      .ctx_reset_req_i(ctx_reset_req),
      .ctx_resume_i(ctx_resume),
      .ctx_halt_req_i(ctx_halt_req),
      .ctx_mem_idle_i(ctx_mem_idle),
      .ctx_job_start_i(ctx_job_start),
      .ctx_state_o(ctx_state),
      .ctx_epoch_o(ctx_epoch),
      .ctx_drain_done_o(ctx_drain_done),
      .ctx_draining_o(ctx_draining),
      .last_seg_num_i(last_seg_num),
      .slot_avail_o(slot_avail),
      .slot_id_o(slot_id),
      .slot_pair_o(slot_pair),
      .seg_open_valid_i(seg_open_valid),
      .seg_open_ready_o(seg_open_ready),
      .seg_open_i(seg_open),
      .seg_close_valid_i(seg_close_valid),
      .seg_close_ready_o(seg_close_ready),
      .seg_close_i(seg_close),
      .seg_flushed_valid_i(seg_flushed_valid),
      .seg_flushed_ready_o(seg_flushed_ready),
      .seg_flushed_i(seg_flushed),
      .vdwt_job_valid_o(vdwt_job_valid),
      .vdwt_job_ready_i(vdwt_job_ready),
      .vdwt_job_o(vdwt_job),
      .vdwt_done_valid_i(vdwt_done_valid),
      .vdwt_done_ready_o(vdwt_done_ready),
      .vdwt_done_i(vdwt_done),
      .vdwt_read_done_i(vdwt_read_done),
      .prep_job_valid_o(prep_job_valid),
      .prep_job_ready_i(prep_job_ready),
      .prep_job_o(prep_job),
      .bank_free_i(bank_free),
      .lane_done_valid_i(lane_done_valid),
      .lane_done_ready_o(lane_done_ready),
      .lane_done_i(lane_done),
      .rd_mark_i(rd_mark),
      .wr_mark_i(wr_mark),
      .rda_job_valid_o(rda_job_valid),
      .rda_job_ready_i(rda_job_ready),
      .rda_job_o(rda_job),
      .rda_done_valid_i(rda_done_valid),
      .rda_done_ready_o(rda_done_ready),
      .rda_done_i(rda_done),
      .ring_free_i(ring_free),
      .ring_size_i(ring_size),
      .pack_room_o(pack_room),
      .ring_wait_o(ring_wait),
      .pack_job_valid_o(pack_job_valid),
      .pack_job_ready_i(pack_job_ready),
      .pack_job_o(pack_job),
      .pack_done_valid_i(pack_done_valid),
      .pack_done_ready_o(pack_done_ready),
      .pack_done_i(pack_done),
      .err_valid_o(err_valid),
      .err_ready_i(err_ready),
      .err_o(err)
  );

  task automatic fail(input string what);
    $display("TEST FAILED: %s", what);
    $fatal(1);
  endtask

  // the log sometimes takes nothing for a clock, as when other units win it
  always @(posedge clk) err_ready <= ($urandom_range(0, 3) != 0);

  // RESET_DRAIN entries and completed reset drains per context
  int reset_entries[NumCtx];
  int drains_done[NumCtx];

  // CODED_AREA_FULL entries per context and segment number, with DATA1, and
  // the groups whose lane reported an area stop per context and coding slot
  int area_entries[NumCtx][int];
  int area_detail[NumCtx][int];
  int area_groups[NumCtx][2];
  int allocated_seg[NumCtx][2];
  int lane_reports[NumCtx];
  int area_segments, plain_segments;

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_valid && err_ready && err.code == ERR_RESET_DRAIN) begin
        reset_entries[err.ctx]++;
        if (err.seg_num != last_seg_num[err.ctx])
          fail($sformatf("RESET_DRAIN of context %0d names segment %0d, last opened %0d", err.ctx,
                         err.seg_num, last_seg_num[err.ctx]));
      end
      if (err_valid && err_ready && err.code == ERR_CODED_AREA_FULL) begin
        int key;
        key = int'(err.seg_num);
        area_entries[err.ctx][key] = area_entries[err.ctx].exists(key) ?
            area_entries[err.ctx][key] + 1 : 1;
        area_detail[err.ctx][key] = int'(err.detail);
      end
      for (int c = 0; c < NumCtx; c++) if (ctx_drain_done[c]) drains_done[c]++;
    end
  end

  // the estimate charged at each dispatch, taken at the treeprep handshake
  longint charged_at[$];
  int charged_ctx[$];
  int charged[$];

  always @(posedge clk) begin
    if (rst_n && prep_job_valid && prep_job_ready) begin
      charged_at.push_back(cycle);
      charged_ctx.push_back(int'(prep_job.ctx));
      charged.push_back(int'(dut.u_dispatch.prep_estimate_q));
    end
  end
  assign ctx_mem_idle = '1;
  initial ctx_cfg_ok = '1;

  // estimate moves of a watched context while its coding head is on a free
  // record, other than those made by its own reports
  int watch_ctx = -1;
  int free_head_clocks, free_head_moves;
  logic [CycleW-1:0] estimate_last;
  bit reported_last;

  always @(posedge clk) begin
    if (rst_n && watch_ctx >= 0) begin
      if (dut.u_estimate.seeded_q[watch_ctx] &&
          dut.rec[watch_ctx][dut.code_ptr[watch_ctx]].stage == ith_sched_pkg::SEG_FREE &&
          !reported_last) begin
        free_head_clocks++;
        if (dut.u_estimate.estimate_q[watch_ctx] != estimate_last) free_head_moves++;
      end
      estimate_last = dut.u_estimate.estimate_q[watch_ctx];
      reported_last = dut.u_estimate.error_valid_q && int'(dut.u_estimate.error_ctx_q) == watch_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Ingest model: one process per context, events queued onto the shared
  // channels one per cycle
  // ---------------------------------------------------------------------------

  seg_open_t    open_q     [     $];
  seg_close_t   close_q    [     $];
  seg_flushed_t flushed_q  [     $];
  int           lines_plan [NumCtx] [$];  // line counts to use, else 64
  bit           stop_ingest[NumCtx];
  int opened[NumCtx], packed_count[NumCtx];
  int pair_left[NumCtx];  // pair offers to take, else none
  int pairs_taken;
  int next_pack_seg[NumCtx];

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_open_valid <= 1'b0;
      seg_close_valid <= 1'b0;
      seg_flushed_valid <= 1'b0;
    end else begin
      seg_open_valid <= 1'b0;
      seg_close_valid <= 1'b0;
      seg_flushed_valid <= 1'b0;
      if (open_q.size() > 0) begin
        seg_open_valid <= 1'b1;
        seg_open <= open_q.pop_front();
      end
      if (close_q.size() > 0) begin
        seg_close_valid <= 1'b1;
        seg_close <= close_q.pop_front();
      end
      if (flushed_q.size() > 0) begin
        seg_flushed_valid <= 1'b1;
        seg_flushed <= flushed_q.pop_front();
      end
    end
  end

  // segments opened before a mid-traffic rst_ni are dropped, since sched forgets them
  int resets = 0;

  // number of the last segment ingest opened
  always_comb begin
    for (int c = 0; c < NumCtx; c++) last_seg_num[c] = (opened[c] > 0) ? 24'(opened[c] - 1) : '0;
  end

  task automatic ingest(input int c);
    forever begin
      seg_open_t o;
      seg_close_t cl;
      seg_flushed_t f;
      int lines;
      int opened_in;
      bit pair;
      // wait for a slot, take it, and let the event reach the DUT before looking again
      do
      @(posedge clk);
      while (!(rst_n && slot_avail[c] && ctx_state[c] == CTX_RUNNING && !stop_ingest[c]));
      pair = slot_pair[c] && (pair_left[c] > 0);
      o = '0;
      o.ctx = CtxW'(c);
      o.slot = slot_id[c];
      o.seg_num = SegNumW'(opened[c]);
      o.cfg.bin_cap = 12'h040;
      o.cfg.lossless = (c == 3);
      open_q.push_back(o);
      opened[c]++;
      opened_in = resets;
      if (pair) begin
        seg_open_t second;
        // A one-beat first line: the next start of segment opens in the other
        // slot the cycle after, before the offer names it, and the first
        // segment closes empty.
        second = o;
        second.slot = ~o.slot;
        second.seg_num = SegNumW'(opened[c]);
        open_q.push_back(second);
        opened[c]++;
        pair_left[c]--;
        pairs_taken++;
        repeat (3) @(posedge clk);
        cl = '0;
        cl.ctx = CtxW'(c);
        cl.slot = o.slot;
        cl.flags.partial = 1'b1;
        cl.flags.dropout = 1'b1;
        close_q.push_back(cl);
        repeat ($urandom_range(5, 40)) @(posedge clk);
        f.ctx  = CtxW'(c);
        f.slot = o.slot;
        flushed_q.push_back(f);
        o = second;
      end
      repeat (3) @(posedge clk);
      lines = 64;
      if (lines_plan[c].size() > 0) lines = lines_plan[c].pop_front();
      receiving_seg[c] = int'(o.seg_num);
      // receive, unless a drain closes it at once with no lines
      for (int t = 0; t < 200 + $urandom_range(0, 200); t++) begin
        @(posedge clk);
        if (ctx_state[c] != CTX_RUNNING) begin
          lines = 0;
          break;
        end
        if (t == 100 && $urandom_range(0, 5) == 0) mark_segbuf(c, o.slot, int'(o.seg_num));
      end
      receiving_seg[c] = -1;
      cl = '0;
      cl.ctx = CtxW'(c);
      cl.slot = o.slot;
      cl.lines = LineCntW'(lines);
      cl.flags.partial = (lines != 64);
      cl.flags.reset = (lines == 0) && (ctx_state[c] == CTX_DRAINING);
      if (opened_in != resets) continue;
      close_q.push_back(cl);
      // a mark may meet the close, or come after it
      if ($urandom_range(0, 7) == 0) mark_segbuf(c, o.slot, int'(o.seg_num));
      repeat ($urandom_range(5, 40)) @(posedge clk);
      if (opened_in != resets) continue;
      f.ctx  = CtxW'(c);
      f.slot = o.slot;
      flushed_q.push_back(f);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error marks of the memory unit, a clock after they are asked for
  // ---------------------------------------------------------------------------

  typedef struct {
    int ctx;
    err_mark_t mark;
    bit write;
  } mark_req_t;
  mark_req_t mark_q[$];
  // segments that must reach pack with the error flag, and those that may
  bit err_seg[NumCtx][int];
  bit err_may[NumCtx][int];
  bit err_slot[NumCtx][2];
  int receiving_seg[NumCtx] = '{default: -1};
  int lane_marks, segbuf_marks, flagged_packets;

  task automatic mark_segbuf(input int c, input logic [SlotW-1:0] slot, input int seg);
    mark_req_t m;
    m.ctx = c;
    m.mark = '0;
    m.mark.segbuf[slot] = 1'b1;
    m.write = $urandom_range(0, 1);
    mark_q.push_back(m);
    err_seg[c][seg] = 1'b1;
    segbuf_marks++;
  endtask

  always @(posedge clk) begin
    rd_mark <= '0;
    wr_mark <= '0;
    if (!rst_n) begin
      mark_q.delete();
    end else begin
      // one lane result in 400 marks its coding slot, as a failed coded-store write
      if (lane_done_valid && (lane_reports[lane_done.ctx] % 400 == 77)) begin
        mark_req_t m;
        m.ctx = int'(lane_done.ctx);
        m.mark = '0;
        m.mark.code[lane_done.slot] = 1'b1;
        m.write = 1'b1;
        mark_q.push_back(m);
        err_slot[lane_done.ctx][lane_done.slot] = 1'b1;
        lane_marks++;
      end
      while (mark_q.size() > 0) begin
        mark_req_t m;
        m = mark_q.pop_front();
        if (m.write) wr_mark[m.ctx] <= wr_mark[m.ctx] | m.mark;
        else rd_mark[m.ctx] <= rd_mark[m.ctx] | m.mark;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // vdwt model
  // ---------------------------------------------------------------------------

  assign vdwt_job_ready = 1'b1;
  vdwt_done_t vdwt_pending[$];
  longint vdwt_due[$];
  int blocks_seen[NumCtx];
  // The reads of a job are back halfway between its start and its done, which
  // comes 60 to 120 clocks after the start; the read flag stays up in between.
  // A segment-buffer slot whose reads are still out must never be opened.
  bit job_live[NumCtx];
  longint read_due[NumCtx];
  bit reads_out[NumCtx][2];
  bit reads_back[NumCtx][2];
  int early_opens;

  always @(posedge clk) begin
    vdwt_done_valid <= 1'b0;
    if (!rst_n) begin
      vdwt_pending.delete();
      vdwt_due.delete();
      vdwt_read_done <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        job_live[c]   = 1'b0;
        reads_out[c]  = '{0, 0};
        reads_back[c] = '{0, 0};
      end
    end else begin
      if (seg_open_valid && seg_open_ready) begin
        if (reads_out[seg_open.ctx][seg_open.slot])
          fail($sformatf("context %0d opened segment %0d in buffer slot %0d with vdwt reads out",
                         seg_open.ctx, seg_open.seg_num, seg_open.slot));
        if (reads_back[seg_open.ctx][seg_open.slot]) early_opens++;
      end
      if (vdwt_job_valid && vdwt_job_ready) begin
        vdwt_done_t d;
        if (vdwt_job.lines == '0) fail("vdwt job for an empty segment");
        d.ctx = vdwt_job.ctx;
        d.epoch = vdwt_job.epoch;
        d.coef_slot = vdwt_job.coef_slot;
        d.band_blk = vdwt_job.band_blk;
        d.last_blk = vdwt_job.last_blk;
        vdwt_pending.push_back(d);
        vdwt_due.push_back(cycle + 60 + $urandom_range(0, 60));
        job_live[vdwt_job.ctx] = 1'b1;
        read_due[vdwt_job.ctx] = (cycle + vdwt_due[$]) / 2;
        reads_out[vdwt_job.ctx][vdwt_job.seg_slot] = 1'b1;
      end
      for (int c = 0; c < NumCtx; c++) begin
        if (job_live[c] && read_due[c] <= cycle && !vdwt_read_done[c]) begin
          vdwt_read_done[c] <= 1'b1;
          reads_out[c] = '{0, 0};
          if (dut.u_seg.blk_next_q[c] == dut.u_seg.band_blocks[c])
            reads_back[c][dut.u_seg.rec_q[c][dut.u_seg.xform_ptr_q[c]].buf_slot] = 1'b1;
        end
      end
      if (vdwt_pending.size() > 0 && vdwt_due[0] <= cycle) begin
        vdwt_done_valid <= 1'b1;
        vdwt_done <= vdwt_pending[0];
        job_live[vdwt_pending[0].ctx] = 1'b0;
        vdwt_read_done[vdwt_pending[0].ctx] <= 1'b0;
        reads_back[vdwt_pending[0].ctx] = '{0, 0};
        void'(vdwt_pending.pop_front());
        void'(vdwt_due.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // treeprep and lanes
  // ---------------------------------------------------------------------------

  typedef struct {
    lane_job_t job;
    int cost;
  } lane_item_t;
  lane_item_t lane_q[NumLanes][$];
  longint lane_busy_until[NumLanes];
  longint lane_start[NumLanes];
  bit prep_busy;
  longint prep_until;
  lane_job_t prep_held;
  int prep_cost;
  lane_done_t done_q[$];
  // results waiting for the store drain, and the groups whose cutoffs are in
  lane_done_t drain_q[NumLanes][$];
  longint drain_due[NumLanes][$];
  int cut_groups[NumCtx][2];

  // fairness record: dispatch times and lane busy intervals per context
  longint dispatch_time[$];
  int dispatch_ctx[$];
  int dispatch_lane[$];
  longint job_begin[$], job_end[$];
  int job_ctx[$];
  bit record_fairness;
  bit cheap_groups;

  // exactly once: groups dispatched per (context, segment slot generation)
  int group_seen[NumCtx][2][int];

  // A bank is taken in the clock treeprep hands the group over, the clock
  // before treeprep is ready again, and the lane shows it in a registered flag.
  // In the first clock treeprep is ready the flag still reads free, so the
  // scheduler must not trust it then.
  assign prep_job_ready = !prep_busy;

  always @(posedge clk) begin
    lane_done_valid <= 1'b0;
    for (int l = 0; l < NumLanes; l++) bank_free[l] <= (lane_q[l].size() < 2);
    if (!rst_n) begin
      prep_busy <= 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        lane_q[l].delete();
        drain_q[l].delete();
        drain_due[l].delete();
      end
      for (int c = 0; c < NumCtx; c++) cut_groups[c] = '{0, 0};
      done_q.delete();
    end else begin
      if (prep_job_valid && prep_job_ready) begin
        if (lane_q[prep_job.lane].size() >= 2) fail("job sent to a lane without a free bank");
        if (group_seen[prep_job.ctx][prep_job.slot].exists(prep_job.group))
          fail($sformatf("group %0d of context %0d dispatched twice", prep_job.group, prep_job.ctx
               ));
        group_seen[prep_job.ctx][prep_job.slot][prep_job.group] = 1;
        prep_busy  <= 1'b1;
        prep_held  <= prep_job;
        prep_until <= cycle + 4 * longint'(prep_job.rows) * (longint'(prep_job.nb_m1) + 1);
        dispatch_time.push_back(cycle);
        dispatch_ctx.push_back(prep_job.ctx);
        dispatch_lane.push_back(prep_job.lane);
      end
      if (prep_busy && prep_until <= cycle) begin
        lane_item_t item;
        item.job  = prep_held;
        item.cost = (prep_held.lossless ? 2 : 1) * (800 + $urandom_range(0, 400));
        // contexts 0 and 1 cheap, so that their estimates are far below the
        // groups of contexts 2 and 3
        if (cheap_groups && prep_held.ctx inside {0, 1}) item.cost = $urandom_range(200, 300);
        // One-line segments of context 0 before the share is measured: slot 0
        // has a dear group and slot 1 is cheap, so a younger segment can finish
        // coding before an older one.
        if (prep_held.rows == 4'd1 && prep_held.ctx == '0 && !record_fairness) begin
          item.cost = (prep_held.slot == '0 && prep_held.group == '0) ? 4000 :
              $urandom_range(100, 300);
        end
        lane_q[prep_held.lane].push_back(item);
        if (lane_q[prep_held.lane].size() == 0) lane_busy_until[prep_held.lane] = 0;
        prep_busy <= 1'b0;
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_q[l].size() > 0) begin
          if (lane_start[l] < 0) begin
            lane_start[l] = cycle;
            lane_busy_until[l] = cycle + lane_q[l][0].cost;
          end else if (lane_busy_until[l] <= cycle) begin
            lane_item_t item;
            lane_done_t d;
            item = lane_q[l].pop_front();
            d.lane = LaneW'(l);
            d.ctx = item.job.ctx;
            d.epoch = item.job.epoch;
            d.slot = item.job.slot;
            d.group = item.job.group;
            d.cycles = CycleW'(item.cost);
            // about one group in 97 of contexts 1 and 2
            d.area_full = (item.job.ctx inside {1, 2}) &&
                (lane_reports[item.job.ctx] % 97 == 13);
            lane_reports[item.job.ctx]++;
            cut_groups[item.job.ctx][item.job.slot]++;
            drain_due[l].push_back(drain_due[l].size() > 0 ?
                                   drain_due[l][$] + 1 : cycle + $urandom_range(0, 200));
            drain_q[l].push_back(d);
            if (record_fairness) begin
              job_begin.push_back(lane_start[l]);
              job_end.push_back(cycle);
              job_ctx.push_back(item.job.ctx);
            end
            lane_start[l] = -1;
          end
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (drain_q[l].size() > 0 && drain_due[l][0] <= cycle) begin
          done_q.push_back(drain_q[l].pop_front());
          void'(drain_due[l].pop_front());
        end
      end
      if (done_q.size() > 0) begin
        lane_done_valid <= 1'b1;
        lane_done <= done_q.pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // rda and pack models
  // ---------------------------------------------------------------------------

  assign rda_job_ready  = 1'b1;
  assign pack_job_ready = 1'b1;
  rda_job_t rda_jobs[$];
  int coded_groups[NumCtx][2];
  // allocations that rda started before the segment's last lane result, all
  // of them and those of segments with an area stop
  bit early_start[NumCtx][2];
  int early_allocations, early_area_allocations;
  seg_flushed_t rda_out[$];
  pack_job_t pack_held[$];
  longint pack_due[$];
  longint rda_walk_until;

  always @(posedge clk) begin
    rda_done_valid  <= 1'b0;
    pack_done_valid <= 1'b0;
    if (!rst_n) begin
      rda_jobs.delete();
      rda_out.delete();
      pack_held.delete();
      pack_due.delete();
      rda_walk_until = 0;
      for (int c = 0; c < NumCtx; c++) begin
        coded_groups[c] = '{0, 0};
        area_groups[c]  = '{0, 0};
        area_entries[c].delete();
        area_detail[c].delete();
        allocated_seg[c] = '{-1, -1};
      end
    end else begin
      if (rda_job_valid && rda_job_ready) begin
        foreach (rda_jobs[j]) begin
          if (rda_jobs[j].ctx == rda_job.ctx && rda_jobs[j].slot == rda_job.slot)
            fail($sformatf(
                 "slot %0d of context %0d registered with rda twice", rda_job.slot, rda_job.ctx));
        end
        rda_jobs.push_back(rda_job);
      end
      if (lane_done_valid) begin
        coded_groups[lane_done.ctx][lane_done.slot]++;
        if (lane_done.area_full) area_groups[lane_done.ctx][lane_done.slot]++;
      end
      // Like ith_rda, one segment is walked at a time, and of the complete
      // segments whose ring has room the one of the lowest context and slot
      // is taken first, whatever its age.
      if (rda_walk_until <= cycle) begin
        int pick;
        pick = -1;
        for (int j = 0; j < rda_jobs.size(); j++) begin
          if (cut_groups[rda_jobs[j].ctx][rda_jobs[j].slot] == int'(rda_jobs[j].groups) &&
              pack_room[rda_jobs[j].ctx] &&
              (pick < 0 || 2 * rda_jobs[j].ctx + rda_jobs[j].slot <
               2 * rda_jobs[pick].ctx + rda_jobs[pick].slot))
            pick = j;
        end
        if (pick >= 0) begin
          seg_flushed_t r;
          check_exact_room(int'(rda_jobs[pick].ctx), int'(rda_jobs[pick].seg_num), "allocation");
          foreach (pack_held[h]) if (pack_held[h].ctx == rda_jobs[pick].ctx) overlapped++;
          r.ctx = rda_jobs[pick].ctx;
          r.slot = rda_jobs[pick].slot;
          early_start[r.ctx][r.slot] = (coded_groups[r.ctx][r.slot] < int'(rda_jobs[pick].groups));
          cut_groups[r.ctx][r.slot] = 0;
          group_seen[r.ctx][r.slot].delete();
          allocated_seg[r.ctx][r.slot] = int'(rda_jobs[pick].seg_num);
          rda_out.push_back(r);
          rda_jobs.delete(pick);
          rda_walk_until = cycle + $urandom_range(20, 600);
        end
      end
      if (rda_out.size() > 0 && $urandom_range(0, 3) == 0) begin
        rda_done_valid <= 1'b1;
        rda_done <= rda_out.pop_front();
      end
      if (pack_job_valid && pack_job_ready) begin
        if (ring_held[pack_job.ctx]) unread[pack_job.ctx]++;
        check_exact_room(int'(pack_job.ctx), int'(pack_job.seg_num), "pack job");
        if (pack_job.seg_num != SegNumW'(next_pack_seg[pack_job.ctx]))
          fail($sformatf(
               "context %0d packed segment %0d, expected %0d",
               pack_job.ctx,
               pack_job.seg_num,
               next_pack_seg[pack_job.ctx]
               ));
        next_pack_seg[pack_job.ctx]++;
        begin
          int key;
          bit expect_err;
          key = int'(pack_job.seg_num);
          expect_err = err_seg[pack_job.ctx].exists(key) ||
              (pack_job.lines != '0 && err_slot[pack_job.ctx][pack_job.slot]);
          if (pack_job.flags.error != expect_err && !err_may[pack_job.ctx].exists(key))
            fail($sformatf("context %0d segment %0d (%0d lines): error flag %0d, expected %0d",
                           pack_job.ctx, key, pack_job.lines, pack_job.flags.error, expect_err));
          if (pack_job.flags.error) flagged_packets++;
          err_seg[pack_job.ctx].delete(key);
          err_may[pack_job.ctx].delete(key);
          if (pack_job.lines != '0) err_slot[pack_job.ctx][pack_job.slot] = 1'b0;
        end
        if (pack_job.lines != '0) begin
          int key, stops;
          key = int'(pack_job.seg_num);
          stops = area_groups[pack_job.ctx][pack_job.slot];
          if (allocated_seg[pack_job.ctx][pack_job.slot] != key)
            fail($sformatf("context %0d packed segment %0d before its allocation",
                           pack_job.ctx, key));
          if (coded_groups[pack_job.ctx][pack_job.slot] != group_count(pack_job))
            fail($sformatf("context %0d segment %0d packed with %0d of %0d lane results",
                           pack_job.ctx, key, coded_groups[pack_job.ctx][pack_job.slot],
                           group_count(pack_job)));
          if (pack_job.flags.truncated != (stops > 0))
            fail($sformatf("context %0d segment %0d: truncated flag %0d with %0d area stops",
                           pack_job.ctx, key, pack_job.flags.truncated, stops));
          check_area_entry(int'(pack_job.ctx), key, stops);
          if (early_start[pack_job.ctx][pack_job.slot]) begin
            early_allocations++;
            if (stops > 0) early_area_allocations++;
          end
          allocated_seg[pack_job.ctx][pack_job.slot] = -1;
          coded_groups[pack_job.ctx][pack_job.slot] = 0;
          area_groups[pack_job.ctx][pack_job.slot] = 0;
        end else if (pack_job.flags.truncated) begin
          fail($sformatf("context %0d: header-only segment %0d flagged truncated", pack_job.ctx,
                         pack_job.seg_num));
        end
        pack_held.push_back(pack_job);
        pack_due.push_back(cycle + $urandom_range(30, 1500));
      end
      if (pack_held.size() > 0 && pack_due[0] <= cycle && !report_hold[pack_held[0].ctx]) begin
        pack_job_t p;
        p = pack_held.pop_front();
        void'(pack_due.pop_front());
        if (ring_exact[p.ctx]) begin
          exact_free[p.ctx] -= 64;
          exact_written[p.ctx]++;
        end
        pack_done_valid <= 1'b1;
        pack_done.ctx   <= p.ctx;
        pack_done.slot  <= p.slot;
        pack_done.bytes <= 32'd100;
        pack_done.stub  <= 1'b0;
        packed_count[p.ctx]++;
      end
    end
  end

  function automatic int group_count(input pack_job_t job);
    return ((int'(job.lines) + 7) / 8) * (int'(job.geom.w8_m1) + 1);
  endfunction

  // At its pack job a segment with n area stops has exactly one entry, with
  // DATA1 = n, and a segment without has none.
  task automatic check_area_entry(input int c, input int seg, input int stops);
    int seen;
    seen = area_entries[c].exists(seg) ? area_entries[c][seg] : 0;
    if (stops > 0) begin
      area_segments++;
      if (seen != 1)
        fail($sformatf("context %0d segment %0d: %0d area stops, %0d CODED_AREA_FULL entries before its pack job",
                       c, seg, stops, seen));
      if (area_detail[c][seg] != stops)
        fail($sformatf("context %0d segment %0d: CODED_AREA_FULL DATA1 %0d, %0d groups stopped",
                       c, seg, area_detail[c][seg], stops));
    end else begin
      plain_segments++;
      if (seen != 0)
        fail($sformatf("context %0d segment %0d: %0d CODED_AREA_FULL entries without an area stop",
                       c, seg, seen));
    end
  endtask

  // A full ring holds back only its own context: the next allocation in pack
  // order never waits for ring room, and STATUS[3] is raised only for a ring
  // without room.
  always @(posedge clk) begin
    if (!rst_n) begin
      order_stuck <= 0;
    end else begin
      if (dut.u_room.order_valid && ring_free[dut.u_room.order_head.ctx] == '0) order_stuck <= order_stuck + 1;
      else order_stuck <= 0;
      if (order_stuck > 2000)
        fail($sformatf(
             "allocation of context %0d waits for its full ring ahead of the others",
             dut.u_room.order_head.ctx
             ));
      for (int c = 0; c < NumCtx; c++) begin
        if (ring_wait[c] && !ring_held[c] && !ring_exact[c])
          fail($sformatf("STATUS[3] of context %0d with room", c));
        if (ring_wait[c] && ctx_draining[c])
          fail($sformatf("STATUS[3] of context %0d while it drains", c));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fair share: lane cycles per context inside each window of 256 dispatches
  // ---------------------------------------------------------------------------

  int worst_ctx;

  task automatic check_fair_share(input int first, output real worst);
    real weight_sum;
    worst = 0.0;
    weight_sum = 0.0;
    for (int c = 0; c < NumCtx; c++) weight_sum += real'(weight[c]);
    for (int w = first; w + 255 < dispatch_time.size(); w += 8) begin
      longint from, to;
      real share [NumCtx];
      real total;
      from = dispatch_time[w];
      to = dispatch_time[w+255];
      total = 0.0;
      for (int c = 0; c < NumCtx; c++) share[c] = 0.0;
      for (int j = 0; j < job_begin.size(); j++) begin
        longint a, b;
        a = (job_begin[j] > from) ? job_begin[j] : from;
        b = (job_end[j] < to) ? job_end[j] : to;
        if (b > a) begin
          share[job_ctx[j]] += real'(b - a);
          total += real'(b - a);
        end
      end
      for (int c = 0; c < NumCtx; c++) begin
        real error;
        error = (share[c] / total) / (real'(weight[c]) / weight_sum) - 1.0;
        if (error < 0) error = -error;
        if (error > worst) begin
          worst = error;
          worst_ctx = c;
        end
      end
    end
  endtask

  // lane cycles of each context inside [from, to], from the jobs reported so far
  task automatic lane_cycles(input longint from, input longint to, output real cycles[NumCtx]);
    for (int c = 0; c < NumCtx; c++) cycles[c] = 0.0;
    for (int j = 0; j < job_begin.size(); j++) begin
      longint a, b;
      a = (job_begin[j] > from) ? job_begin[j] : from;
      b = (job_end[j] < to) ? job_end[j] : to;
      if (b > a) cycles[job_ctx[j]] += real'(b - a);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Wait bound in strict-share mode: a context with a group ready and a
  // non-negative bucket is dispatched within (S - w + K) * D + 8 clocks,
  // D = max(T, J) + 4, with T the treeprep job and J the lane job of this bench
  // ---------------------------------------------------------------------------

  localparam longint LoadClocks = 32 * JobStartNb + 4;
  localparam longint JobClocks = MaxLaneCost + NumLanes + 8;
  localparam longint DispatchClocks = ((LoadClocks > JobClocks) ? LoadClocks : JobClocks) + 4;
  longint wait_now[NumCtx], wait_max[NumCtx], wait_bound[NumCtx];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCtx; c++) wait_now[c] = 0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        longint bound;
        bound = (longint'(dut.u_dispatch.weight_sum) - longint'(weight[c]) + longint'(dut.u_dispatch.active_count)) *
            DispatchClocks + 8;
        if (dut.u_dispatch.u_pick.waiting[c] && !(prep_job_valid && prep_job_ready && prep_job.ctx == CtxW'(c))) begin
          if (wait_now[c] == 0 || bound > wait_bound[c]) wait_bound[c] = bound;
          wait_now[c]++;
        end else begin
          wait_now[c] = 0;
        end
        if (wait_now[c] > wait_max[c]) wait_max[c] = wait_now[c];
        if (wait_now[c] > wait_bound[c])
          fail(
              $sformatf(
              "context %0d waited %0d clocks, above the bound of %0d", c, wait_now[c], wait_bound[c]
              ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lane choice. The dispatcher's fit flags are a few clocks old, so the limit
  // here takes the largest least work ahead and estimate of the last clocks.
  // ---------------------------------------------------------------------------

  localparam int unsigned FitHistory = 8;

  int holds, holds_last, holds_longest, hold_now, hold_phase;
  longint least_seen[FitHistory];
  longint estimate_seen[FitHistory][NumCtx];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_now = 0;
      least_seen = '{default: 0};
      estimate_seen = '{default: 0};
    end else begin
      int c;
      longint least, limit, margin, work;
      logic last;
      c = int'(dut.u_dispatch.lane_rr_q);

      if (dut.u_dispatch.can_dispatch) begin
        limit = 0;
        margin = 0;
        for (int h = 0; h < FitHistory; h++) begin
          if (least_seen[h] > limit) limit = least_seen[h];
          if (estimate_seen[h][c] > margin) margin = estimate_seen[h][c];
        end
        last = (dut.u_dispatch.group_next_q[c] + 1 == dut.u_dispatch.group_total_q[c]);
        if (last) margin = margin >> 3;
        work = longint'(dut.u_dispatch.lane_work_q[dut.u_dispatch.lane_free]);
        if (work > limit + margin + FitHistory)
          fail($sformatf(
               "group of context %0d%s sent to lane %0d with %0d clocks of work ahead, limit %0d",
               c,
               last ? " (last of its segment)" : "",
               dut.u_dispatch.lane_free,
               work,
               limit + margin
               ));
      end

      if (dut.u_dispatch.lane_hold) begin
        if (hold_now == 0) begin
          holds++;
          hold_phase++;
          if (dut.u_dispatch.last_group[c]) holds_last++;
        end
        hold_now++;
        if (hold_now > holds_longest) holds_longest = hold_now;
      end
      if (dut.u_dispatch.can_dispatch || !dut.u_dispatch.pick_eligible) hold_now = 0;

      least = longint'(1) << 40;
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_enable[l] && longint'(dut.u_dispatch.lane_work_q[l]) < least)
          least = longint'(dut.u_dispatch.lane_work_q[l]);
      end
      for (int h = FitHistory - 1; h > 0; h--) begin
        least_seen[h] = least_seen[h-1];
        estimate_seen[h] = estimate_seen[h-1];
      end
      least_seen[0] = least;
      for (int e = 0; e < NumCtx; e++) estimate_seen[0][e] = longint'(dut.estimate[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle % 20000 == 0 && $test$plusargs("trace")) begin
      $display(
          "%0d: dispatches %0d prep_busy %0d rr %0d order %0d head %0d/%0d count %0d pack valid %0d",
          cycle, dispatch_time.size(), prep_busy, dut.u_dispatch.lane_rr_q, dut.u_room.order_valid,
          dut.u_room.order_head.ctx, dut.u_room.order_head.slot, dut.u_room.order_count, dut.u_room.pack_job_valid_q);
      for (int c = 0; c < NumCtx; c++)
      $display(
          "  ctx %0d state %0d stages %0d %0d %0d %0d ptrs o%0d c%0d f%0d x%0d k%0d p%0d next %0d total %0d deficit %0d want %0d",
          c,
          ctx_state[c],
          dut.rec[c][0].stage,
          dut.rec[c][1].stage,
          dut.rec[c][2].stage,
          dut.rec[c][3].stage,
          dut.u_seg.open_ptr_q[c],
          dut.u_seg.close_ptr_q[c],
          dut.u_seg.flush_ptr_q[c],
          dut.u_seg.xform_ptr_q[c],
          dut.u_seg.code_ptr_q[c],
          dut.u_seg.pack_ptr_q[c],
          dut.u_dispatch.group_next_q[c],
          dut.u_dispatch.group_total_q[c],
          dut.u_dispatch.u_pick.deficit_q[c],
          dut.u_dispatch.group_want[c]
      );
      for (int c = 0; c < NumCtx; c++)
      $display(
          "  ctx %0d slots %0d %0d %0d %0d lines %0d %0d %0d %0d",
          c,
          dut.rec[c][0].code_slot,
          dut.rec[c][1].code_slot,
          dut.rec[c][2].code_slot,
          dut.rec[c][3].code_slot,
          dut.rec[c][0].lines,
          dut.rec[c][1].lines,
          dut.rec[c][2].lines,
          dut.rec[c][3].lines
      );
    end
  end

  task automatic wait_state(input int c, input ctx_state_e state, input int bound);
    for (int t = 0; t < bound; t++) begin
      @(posedge clk);
      if (ctx_state[c] == state) return;
    end
    fail($sformatf("context %0d did not reach state %0d", c, state));
  endtask

  string missed[$];

  initial begin
    real worst;
    int  first_window;
    int  packed_before;
    ctx_enable = '0;
    ctx_job_start = '0;
    ctx_reset_req = '0;
    ctx_resume = '0;
    ctx_halt_req = '0;
    weight = {8'd1, 8'd1, 8'd2, 8'd4};
    share_lending = 1'b0;
    lane_enable = '1;
    for (int c = 0; c < NumCtx; c++) begin
      geom[c] = '0;
      geom[c].w8_m1 = 8'(W8 - 1);
      geom[c].nb_m1 = 8'(Nb - 1);
      geom[c].ls = 3'd3;
      geom[c].lxy = 2'd3;
      lane_start[c] = -1;
      next_pack_seg[c] = 0;
    end
    for (int l = 0; l < NumLanes; l++) lane_start[l] = -1;
    // a few partial and empty segments early on
    lines_plan[1]   = '{64, 17, 0, 64};
    lines_plan[2]   = '{1, 64};
    // one-line segments back to back, so that two of them can be complete at once
    lines_plan[0]   = '{1, 1, 1, 1, 1, 1, 64};
    pair_left       = '{default: 0};
    pairs_taken     = 0;
    record_fairness = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    ctx_enable <= '1;
    for (int c = 0; c < NumCtx; c++) begin
      automatic int cc = c;
      fork
        ingest(cc);
      join_none
    end

    // backlogged phase: measure the share once every context is busy
    repeat (20000) @(posedge clk);
    record_fairness = 1'b1;
    first_window = dispatch_time.size();
    repeat (200000) @(posedge clk);
    check_fair_share(first_window, worst);
    $display(
        "fair share: worst relative error %0.3f over windows of 256 dispatches (target 0.05), weights 4:2:1:1, context 3 lossless",
        worst);
    $display("fair share: worst window error in context %0d, %0d dispatches measured", worst_ctx,
             dispatch_time.size() - first_window);
    if (dispatch_time.size() - first_window < 1000) fail("too few dispatches to measure");
    if (worst > 0.05) begin
      $display("FAIR SHARE TARGET MISSED: %0.3f", worst);
    end

    // strict share: context 0 runs out of work and its share stays idle
    stop_ingest[0] = 1'b1;
    for (int t = 0; t < 2000000 && dut.ctx_empty[0] !== 1'b1; t++) @(posedge clk);
    if (dut.ctx_empty[0] !== 1'b1) fail("context 0 did not run out of work");
    repeat (20000) @(posedge clk);
    begin
      longint from, to;
      real cycles[NumCtx];
      real used;
      from = cycle;
      repeat (MeasureClocks) @(posedge clk);
      to = cycle;
      repeat (2 * MaxLaneCost + 100) @(posedge clk);
      lane_cycles(from, to, cycles);
      used = 0.0;
      for (int c = 0; c < NumCtx; c++) begin
        real share, error;
        share = cycles[c] / (real'(NumLanes) * real'(to - from));
        used += share;
        error = share / (real'(weight[c]) / 8.0) - 1.0;
        if (c == 0) error = share;
        if (error < 0) error = -error;
        $display("idle share: context %0d took %0.4f of the lanes, weight share %0.4f", c, share,
                 (c == 0) ? 0.0 : real'(weight[c]) / 8.0);
        if (error > 0.05)
          missed.push_back($sformatf("idle share of context %0d: error %0.3f", c, error));
      end
      $display("idle share: lanes busy %0.3f, at most %0.3f without lending", used, 4.0 / 8.0);
      if (used > 0.5 * 1.05) missed.push_back($sformatf("idle share lent: lanes busy %0.3f", used));
    end

    // lending mode: context 0 alone takes every lane
    share_lending = 1'b1;
    stop_ingest   = '{1'b0, 1'b1, 1'b1, 1'b1};
    for (int t = 0; t < 3000000 && dut.ctx_empty[3:1] !== 3'b111; t++) @(posedge clk);
    if (dut.ctx_empty[3:1] !== 3'b111) fail("contexts 1 to 3 did not run out of work");
    repeat (20000) @(posedge clk);
    begin
      longint from, to;
      real cycles[NumCtx];
      real busy;
      from = cycle;
      repeat (MeasureClocks / 2) @(posedge clk);
      to = cycle;
      repeat (2 * MaxLaneCost + 100) @(posedge clk);
      lane_cycles(from, to, cycles);
      busy = cycles[0] / (real'(NumLanes) * real'(to - from));
      $display("lending: context 0 alone kept %0.3f of the lanes busy (others %0.0f cycles)", busy,
               cycles[1] + cycles[2] + cycles[3]);
      if (busy < 0.9)
        missed.push_back($sformatf("lending: one context kept only %0.3f busy", busy));
    end

    // Context 0 alone sends one-line segments of cheap groups back to back, so
    // that its next allocation can start while pack holds its previous packet.
    begin
      int packed_before;
      record_fairness = 1'b0;
      packed_before = packed_count[0];
      repeat (12) lines_plan[0].push_back(1);
      for (int t = 0; t < 1000000 && packed_count[0] < packed_before + 12; t++) @(posedge clk);
      if (packed_count[0] < packed_before + 12)
        fail("context 0 did not pack its one-line segments");
    end

    // strict share on one enabled lane; disabled lanes finish their groups
    share_lending = 1'b0;
    stop_ingest   = '{default: 1'b0};
    repeat (5000) @(posedge clk);
    begin
      longint change;
      int first, on_lane;
      lane_enable <= 8'b0000_0100;
      change = cycle;
      first  = dispatch_time.size();
      repeat (60000) @(posedge clk);
      on_lane = 0;
      for (int d = first; d < dispatch_time.size(); d++) begin
        if (dispatch_time[d] > change + 2) begin
          if (dispatch_lane[d] != 2)
            fail($sformatf("group sent to disabled lane %0d", dispatch_lane[d]));
          on_lane++;
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (l != 2 && lane_q[l].size() != 0)
          fail($sformatf("disabled lane %0d kept its groups", l));
      end
      $display("one lane: %0d groups dispatched to lane 2 in 60000 clocks", on_lane);
      if (on_lane < 10) fail("too few groups on the one enabled lane");
      lane_enable <= '1;
    end
    repeat (20000) @(posedge clk);

    // Two lanes, and cheap groups in contexts 0 and 1. A lane with one group of
    // context 2 or 3 then often does not fit theirs, while the other lane
    // codes a dear group for longer than their estimate. They must wait for
    // the other lane rather than queue behind the dear group.
    begin
      hold_phase = 0;
      lane_enable <= 8'b0000_0011;
      cheap_groups = 1'b1;
      repeat (150000) @(posedge clk);
      cheap_groups = 1'b0;
      lane_enable <= '1;
      $display("cheap groups: %0d groups held for a fitting lane in 150000 clocks on two lanes",
               hold_phase);
      if (hold_phase == 0) fail("cheap groups: no group held for a fitting lane");
    end
    repeat (20000) @(posedge clk);

    // reset drain of context 2 in mid-traffic
    ctx_reset_req[2] <= 1'b1;
    @(posedge clk);
    ctx_reset_req[2] <= 1'b0;
    wait_state(2, CTX_DRAINING, 10);
    wait_state(2, CTX_RUNNING, 1500000);
    $display("context 2 drained and running again, %0d packets", packed_count[2]);

    // Halt of context 1 on a staging error, then resume. The segment being
    // received must keep the flag on its header-only packet; the older ones
    // still on their way to the segment buffer may have it.
    for (int t = 0; t < 100000 && receiving_seg[1] < 0; t++) @(posedge clk);
    if (receiving_seg[1] < 0) fail("context 1 receives no segment");
    begin
      mark_req_t m;
      m.ctx = 1;
      m.mark = '0;
      m.mark.stage = 1'b1;
      m.write = 1'b1;
      mark_q.push_back(m);
      err_seg[1][receiving_seg[1]] = 1'b1;
      for (int seg = next_pack_seg[1]; seg < receiving_seg[1]; seg++) err_may[1][seg] = 1'b1;
    end
    ctx_halt_req[1] <= 1'b1;
    @(posedge clk);
    ctx_halt_req[1] <= 1'b0;
    wait_state(1, CTX_HALTED, 10);
    for (int t = 0; t < 1500000 && dut.ctx_empty[1] !== 1'b1; t++) @(posedge clk);
    if (dut.ctx_empty[1] !== 1'b1) fail("halted context 1 did not drain");
    ctx_resume[1] <= 1'b1;
    @(posedge clk);
    ctx_resume[1] <= 1'b0;
    wait_state(1, CTX_RUNNING, 10);
    repeat (20000) @(posedge clk);

    // A RESUME written while the halt still drains takes effect once the
    // context has settled. One held across a RESET is gone after it, and one
    // written while the configuration is invalid is dropped.
    for (int step = 0; step < 3; step++) begin
      ctx_halt_req[1] <= 1'b1;
      @(posedge clk);
      ctx_halt_req[1] <= 1'b0;
      wait_state(1, CTX_HALTED, 10);
      repeat (5) @(posedge clk);
      if (dut.u_drain.settled[1] === 1'b1) fail("context 1 settled before the RESUME under test");
      if (step == 2) ctx_cfg_ok[1] <= 1'b0;
      ctx_resume[1] <= 1'b1;
      @(posedge clk);
      ctx_resume[1] <= 1'b0;
      if (step == 1) begin
        repeat (5) @(posedge clk);
        ctx_reset_req[1] <= 1'b1;
        @(posedge clk);
        ctx_reset_req[1] <= 1'b0;
        wait_state(1, CTX_DRAINING, 10);
      end
      if (step < 2) begin
        wait_state(1, CTX_RUNNING, 1500000);
        $display("held resume: context 1 runs again after its drain (case %0d)", step);
        repeat (20000) @(posedge clk);
      end else begin
        for (int t = 0; t < 1500000 && dut.ctx_empty[1] !== 1'b1; t++) @(posedge clk);
        if (dut.ctx_empty[1] !== 1'b1) fail("halted context 1 did not drain");
        repeat (100) @(posedge clk);
        if (ctx_state[1] != CTX_HALTED) fail("RESUME with an invalid configuration took effect");
        ctx_cfg_ok[1] <= 1'b1;
        repeat (100) @(posedge clk);
        if (ctx_state[1] != CTX_HALTED) fail("RESUME of an invalid configuration was kept");
        ctx_resume[1] <= 1'b1;
        @(posedge clk);
        ctx_resume[1] <= 1'b0;
        wait_state(1, CTX_RUNNING, 10);
        repeat (20000) @(posedge clk);
      end
    end

    // RESET of a halted context drains it as it would a running one, and the
    // context runs again without a RESUME
    begin
      logic [EpochW-1:0] epoch_before;
      int entries_before, drains_before;
      ctx_halt_req[1] <= 1'b1;
      @(posedge clk);
      ctx_halt_req[1] <= 1'b0;
      wait_state(1, CTX_HALTED, 10);
      repeat (50) @(posedge clk);
      epoch_before = ctx_epoch[1];
      entries_before = reset_entries[1];
      drains_before = drains_done[1];
      ctx_reset_req[1] <= 1'b1;
      @(posedge clk);
      ctx_reset_req[1] <= 1'b0;
      for (int t = 0; t < 10 && ctx_state[1] != CTX_DRAINING; t++) @(posedge clk);
      if (ctx_state[1] != CTX_DRAINING) begin
        // the bench goes on after a RESUME
        $display("MISSED: RESET of halted context 1 did not drain it");
        missed.push_back("RESET of halted context 1 did not drain it");
        for (int t = 0; t < 1500000 && dut.ctx_empty[1] !== 1'b1; t++) @(posedge clk);
        ctx_resume[1] <= 1'b1;
        @(posedge clk);
        ctx_resume[1] <= 1'b0;
        wait_state(1, CTX_RUNNING, 10);
      end else begin
        if (ctx_epoch[1] != epoch_before + 1'b1) fail("RESET of halted context 1 kept its epoch");
        wait_state(1, CTX_RUNNING, 1500000);
        repeat (5) @(posedge clk);
        if (reset_entries[1] != entries_before + 1)
          fail("RESET of halted context 1 logged no RESET_DRAIN entry");
        if (drains_done[1] != drains_before + 1)
          fail("RESET of halted context 1 did not report its drain done");
        $display("halted reset: context 1 drained with epoch %0d and runs again", ctx_epoch[1]);
      end
    end
    repeat (20000) @(posedge clk);

    // rst_ni in mid-traffic, then a job in the first cycles after
    resets++;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int c = 0; c < NumCtx; c++) begin
      opened[c] = 0;
      next_pack_seg[c] = 0;
      group_seen[c][0].delete();
      group_seen[c][1].delete();
      err_seg[c].delete();
      err_may[c].delete();
      err_slot[c] = '{0, 0};
    end
    open_q.delete();
    close_q.delete();
    flushed_q.delete();
    ctx_enable <= '0;
    rst_n <= 1'b1;
    @(posedge clk);
    if (ctx_state != '0 || vdwt_job_valid || prep_job_valid || rda_job_valid || pack_job_valid)
      fail("outputs not idle after reset");
    ctx_enable <= '1;

    // Context 0 codes one segment after rst_ni and then waits, so its coding
    // head moves on to a record never used since. That record's settings are
    // zero, and the estimate learned from the reports must hold there.
    for (int t = 0; t < 1000 && opened[0] == 0; t++) @(posedge clk);
    stop_ingest[0] = 1'b1;
    free_head_clocks = 0;
    free_head_moves = 0;
    watch_ctx = 0;
    for (int t = 0; t < 200000 && free_head_clocks < 5000; t++) @(posedge clk);
    watch_ctx = -1;
    stop_ingest[0] = 1'b0;
    $display("free head: context 0 seeded with its head on a free record for %0d clocks, estimate moved %0d times",
             free_head_clocks, free_head_moves);
    if (free_head_clocks < 5000) fail("context 0 never waited seeded on a free coding head");
    if (free_head_moves != 0)
      fail($sformatf("estimate of context 0 moved %0d times on a free coding head, now %0d",
                     free_head_moves, dut.u_estimate.estimate_q[0]));

    repeat (30000) @(posedge clk);
    for (int c = 0; c < NumCtx; c++) begin
      if (packed_count[c] == 0) fail($sformatf("context %0d wrote no packet", c));
    end
    $display("packets per context: %0d %0d %0d %0d", packed_count[0], packed_count[1],
             packed_count[2], packed_count[3]);
    $display("overlap: %0d allocations taken while the context's previous packet was packed",
             overlapped);
    if (overlapped == 0)
      missed.push_back("no allocation overlapped the packing of its context's previous packet");
    for (int c = 0; c < NumCtx; c++) begin
      $display("wait: context %0d (weight %0d) waited at most %0d clocks, bound %0d", c, weight[c],
               wait_max[c], wait_bound[c]);
    end

    // Ring of context 1 takes one unread packet: a 17-line segment fills it,
    // then a header-only packet and a full segment queue behind it.
    stop_ingest[1] = 1'b1;
    for (int t = 0; t < 1000000 && dut.ctx_empty[1] !== 1'b1; t++) @(posedge clk);
    if (dut.ctx_empty[1] !== 1'b1) fail("context 1 did not run out of work");
    packed_before = next_pack_seg[1];
    ring_held[1] = 1'b1;
    unread[1] = 0;
    lines_plan[1] = '{17, 0, 64};
    stop_ingest[1] = 1'b0;
    for (int t = 0; t < 1000000 && !ring_wait[1]; t++) @(posedge clk);
    if (!ring_wait[1]) fail("STATUS[3] of context 1 never rose at its full ring");
    // the full segment is coded while the header-only packet waits
    begin
      bit coded;
      coded = 1'b0;
      for (int t = 0; t < 2000000 && !coded; t++) begin
        @(posedge clk);
        for (int r = 0; r < 4; r++) begin
          if (dut.rec[1][r].stage == 4'd8 && dut.rec[1][r].lines == 7'd64) coded = 1'b1;
        end
      end
      if (!coded) fail("full segment of context 1 was not coded");
    end
    repeat (200) @(posedge clk);
    if (!ring_wait[1]) fail("STATUS[3] of context 1 low while its allocation waits");
    // one packet read: the header-only packet takes the room, and the coded
    // segment must wait in rda rather than in pack order
    unread[1]--;
    repeat (10000) @(posedge clk);
    if (!ring_wait[1]) fail("STATUS[3] of context 1 low while its allocation waits");
    $display("full ring: context 1 held %0d unread packet, others packed on (%0d %0d %0d)",
             unread[1], packed_count[0], packed_count[2], packed_count[3]);
    unread[1] = 0;
    repeat (5) @(posedge clk);
    ring_held[1] = 1'b0;
    repeat (20000) @(posedge clk);
    if (next_pack_seg[1] < packed_before + 3)
      fail("context 1 did not pack its segments after the read");

    // A RESET of context 1 while its ring is full and software never reads
    // it: the allocations and pack jobs of the drain go out without room, and
    // the drain completes.
    begin
      longint reset_at;
      stop_ingest[1] = 1'b1;
      for (int t = 0; t < 1000000 && dut.ctx_empty[1] !== 1'b1; t++) @(posedge clk);
      if (dut.ctx_empty[1] !== 1'b1) fail("context 1 did not run out of work");
      packed_before = next_pack_seg[1];
      ring_held[1] = 1'b1;
      unread[1] = 1;
      lines_plan[1] = '{64, 64, 64, 64};
      stop_ingest[1] = 1'b0;
      // Wait until a coded segment waits for room and two more are held. The
      // next one stays short of its last group until the first is allocated.
      begin
        int waiting, held;
        waiting = 0;
        held = 0;
        for (int t = 0; t < 2000000 && !(waiting > 0 && held >= 3); t++) begin
          @(posedge clk);
          waiting = 0;
          held = 0;
          for (int r = 0; r < 4; r++) begin
            if (dut.rec[1][r].stage == ith_sched_pkg::SEG_ALLOC && !dut.rec[1][r].allocated &&
                dut.rec[1][r].lines == 7'd64)
              waiting++;
            if (dut.rec[1][r].stage != ith_sched_pkg::SEG_FREE) held++;
          end
        end
        if (!(waiting > 0 && held >= 3))
          fail("context 1 did not code a segment and hold two more behind its full ring");
      end
      if (next_pack_seg[1] != packed_before) fail("context 1 packed with its ring full");
      repeat (500) @(posedge clk);
      if (!ring_wait[1]) fail("STATUS[3] of context 1 low while its allocation waits");
      stop_ingest[1] = 1'b1;
      reset_at = cycle;
      ctx_reset_req[1] <= 1'b1;
      @(posedge clk);
      ctx_reset_req[1] <= 1'b0;
      wait_state(1, CTX_DRAINING, 10);
      wait_state(1, CTX_RUNNING, 1500000);
      if (unread[1] == 1) fail("the drain of context 1 completed with no pack job");
      if (dut.ctx_empty[1] !== 1'b1) fail("context 1 completed its drain holding a segment");
      $display("full-ring drain: context 1 drained in %0d clocks with its ring never read, %0d pack jobs issued without room",
               cycle - reset_at, next_pack_seg[1] - packed_before);
      ring_held[1] = 1'b0;
      unread[1] = 0;
      stop_ingest[1] = 1'b0;
    end

    // Room boundary on context 1. Its ring holds one packet of 64 bytes and
    // 32 to spare. The report of the first packet is held until the second
    // segment waits for room, so that the second meets the late free bytes as
    // soon as the first leaves the sums. A read then leaves exactly 64 bytes,
    // which is room for the second.
    begin
      int first_seg, opened_before;
      longint read_at, room_at;
      stop_ingest[1] = 1'b1;
      for (int t = 0; t < 1000000 && dut.ctx_empty[1] !== 1'b1; t++) @(posedge clk);
      if (dut.ctx_empty[1] !== 1'b1) fail("context 1 did not run out of work");
      first_seg = next_pack_seg[1];
      exact_written[1] = first_seg;
      exact_free[1] = 96;
      ring_exact[1] = 1'b1;
      report_hold[1] = 1'b1;
      repeat (5) @(posedge clk);
      opened_before = opened[1];
      lines_plan[1] = '{64, 64};
      stop_ingest[1] = 1'b0;
      for (int t = 0; t < 1000000 && opened[1] < opened_before + 2; t++) @(posedge clk);
      stop_ingest[1] = 1'b1;

      // the second segment is coded and waits behind the unreported first
      begin
        bit waiting;
        waiting = 1'b0;
        for (int t = 0; t < 2000000 && !waiting; t++) begin
          @(posedge clk);
          for (int r = 0; r < 4; r++) begin
            if (dut.rec[1][r].stage == ith_sched_pkg::SEG_ALLOC && !dut.rec[1][r].allocated &&
                dut.rec[1][r].seg_num == SegNumW'(first_seg + 1))
              waiting = 1'b1;
          end
        end
        if (!waiting) fail("second segment of context 1 did not wait for room");
      end
      if (next_pack_seg[1] != first_seg + 1) fail("first packet of context 1 not with pack");
      repeat (200) @(posedge clk);
      report_hold[1] = 1'b0;
      for (int t = 0; t < 100000 && exact_written[1] == first_seg; t++) @(posedge clk);
      if (exact_written[1] == first_seg) fail("first packet of context 1 not reported");
      repeat (3000) @(posedge clk);
      if (next_pack_seg[1] != first_seg + 1) fail("context 1 packed with 32 free bytes");
      if (!ring_wait[1]) fail("STATUS[3] of context 1 low while its allocation waits");

      // exactly the room of the second packet
      read_at = cycle;
      exact_free[1] = 64;
      room_at = -1;
      for (int t = 0; t < 1000 && room_at < 0; t++) begin
        @(posedge clk);
        if (pack_room[1]) room_at = cycle;
      end
      if (room_at < 0) fail("64 free bytes were not room for a packet of 64 bytes");
      for (int t = 0; t < 100000 && exact_written[1] < first_seg + 2; t++) @(posedge clk);
      if (exact_written[1] != first_seg + 2) fail("second packet of context 1 not written");
      $display("room boundary: context 1 held its second packet with 32 free bytes, and 64 were room %0d clocks after the read",
               room_at - read_at);
      repeat (10) @(posedge clk);
      ring_exact[1] = 1'b0;
      stop_ingest[1] = 1'b0;
    end

    // Twice, context 2 runs empty and then opens two segments back to back
    // on the pair offer.
    for (int round = 0; round < 2; round++) begin
      stop_ingest[2] = 1'b1;
      for (int t = 0; t < 1000000 && dut.ctx_empty[2] !== 1'b1; t++) @(posedge clk);
      if (dut.ctx_empty[2] !== 1'b1) fail("context 2 did not run out of work");
      packed_before = next_pack_seg[2];
      pair_left[2] = 1;
      stop_ingest[2] = 1'b0;
      for (int t = 0; t < 1000000 && next_pack_seg[2] < packed_before + 3; t++) @(posedge clk);
      if (next_pack_seg[2] < packed_before + 3)
        fail("context 2 did not pack its segments after the pair");
    end
    $display("slot pair: %0d second opens taken in the other slot before the offer named it",
             pairs_taken);
    if (pairs_taken != 2) fail("the pair offer of context 2 was not taken twice");

    // A job start gives context 2 a new NB, and its first group is charged
    // the worst case of the new geometry: min(4096 NB, 8 C NB) in lossy mode
    // with the bin cap register C = 0x040.
    begin
      int first, expected, found;
      stop_ingest[2] = 1'b1;
      stop_ingest[1] = 1'b1;
      for (int t = 0; t < 1000000 && dut.ctx_empty[2] !== 1'b1; t++) @(posedge clk);
      if (dut.ctx_empty[2] !== 1'b1) fail("context 2 did not run out of work");
      if (!dut.u_estimate.seeded_q[2]) fail("context 2 had no report before the job start");
      geom[2].nb_m1 = 8'(JobStartNb - 1);
      ctx_job_start[2] <= 1'b1;
      @(posedge clk);
      ctx_job_start[2] <= 1'b0;
      expected = (4096 * JobStartNb < 8 * 'h040 * JobStartNb) ? 4096 * JobStartNb : 8 * 'h040 * JobStartNb;
      first = charged.size();
      stop_ingest[2] = 1'b0;
      found = -1;
      for (int t = 0; t < 1000000 && found < 0; t++) begin
        @(posedge clk);
        for (int d = first; d < charged.size(); d++) begin
          if (found < 0 && charged_ctx[d] == 2) found = charged[d];
        end
      end
      $display("job start: first group of context 2 charged %0d, worst case %0d", found, expected);
      if (found != expected) $display("MISSED: job start estimate %0d, not %0d", found, expected);
      if (found != expected)
        missed.push_back($sformatf(
                         "first group after the job start charged %0d, not %0d", found, expected));
    end

    // An open that ingest made as context 1 left the running state reaches
    // sched after the context is empty. It still gets its header-only packet.
    begin
      seg_open_t o;
      seg_close_t cl;
      seg_flushed_t f;
      int first_seg;
      stop_ingest[1] = 1'b1;
      for (int t = 0; t < 2000000 && !(dut.ctx_empty[1] === 1'b1 && slot_avail[1]); t++)
        @(posedge clk);
      if (!(dut.ctx_empty[1] === 1'b1 && slot_avail[1])) fail("context 1 did not run out of work");
      first_seg = next_pack_seg[1];
      o = '0;
      o.ctx = CtxW'(1);
      o.slot = slot_id[1];
      o.seg_num = SegNumW'(opened[1]);
      o.cfg.bin_cap = 12'h040;
      opened[1]++;
      ctx_enable[1] <= 1'b0;
      repeat (2) @(posedge clk);
      open_q.push_back(o);
      repeat (3) @(posedge clk);
      cl = '0;
      cl.ctx = CtxW'(1);
      cl.slot = o.slot;
      cl.flags.partial = 1'b1;
      cl.flags.reset = 1'b1;
      close_q.push_back(cl);
      repeat (10) @(posedge clk);
      f.ctx  = CtxW'(1);
      f.slot = o.slot;
      flushed_q.push_back(f);
      wait_state(1, CTX_DISABLED, 100000);
      repeat (5) @(posedge clk);
      if (next_pack_seg[1] != first_seg + 1)
        fail("the open in flight at the disable of context 1 got no packet");
      $display("late open: context 1 packed segment %0d after its disable", first_seg);
    end

    $display("buffer slots: %0d segments opened in a slot whose reads were back before vdwt was done",
        early_opens);
    if (early_opens == 0) fail("no segment opened in a slot given back at its last vdwt read");

    $display("error marks: %0d on segment-buffer slots, %0d on coding slots, %0d packets flagged",
             segbuf_marks, lane_marks, flagged_packets);
    if (segbuf_marks < 3 || lane_marks < 3) fail("too few error marks");
    foreach (err_seg[c]) begin
      if (err_seg[c].size() > 0 && ctx_state[c] == CTX_DISABLED)
        fail($sformatf("context %0d: a marked segment reached no pack job", c));
    end
    $display("area stops: %0d segments with a stop, each with one CODED_AREA_FULL entry and the truncated flag; %0d segments without, with neither",
             area_segments, plain_segments);
    if (area_segments < 5 || plain_segments < 5) fail("too few segments with and without an area stop");
    $display("allocations started before the last lane result: %0d, %0d of them with an area stop",
             early_allocations, early_area_allocations);
    if (early_area_allocations == 0)
      fail("no segment with an area stop was allocated before its last lane result");
    $display(
        "lane choice: %0d groups held for a fitting lane, %0d of them the last of a segment, longest %0d clocks",
        holds, holds_last, holds_longest);
    if (holds == 0) missed.push_back("lane choice: no group held for a fitting lane");
    if (worst > 0.05) missed.push_back($sformatf("fair share error %0.3f above 0.05", worst));
    if (missed.size() > 0) begin
      foreach (missed[m]) $display("MISSED: %s", missed[m]);
      $display("TEST FAILED: %0d checks missed", missed.size());
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    fail("watchdog: no end after the cycle bound");
  end

endmodule
