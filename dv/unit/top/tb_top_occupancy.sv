// Occupancy of the main units, read through hierarchical probes of the design

module tb_top_occupancy
  import ith_pkg::*;
(
    input logic clk_i
);

  timeunit 1ns; timeprecision 1ps;

  // Totals are kept every Step cycles, so that a window given at the end of a
  // run is measured to within Step cycles at either edge.
  localparam int Step = 64;

  // counters, by index
  localparam int VdwtFed = 0;
  localparam int VdwtOpen = 1;
  localparam int PrepSetup = 2;
  localparam int PrepWaitData = 3;
  localparam int PrepSend = 4;
  localparam int LaneBase = 5;
  localparam int LaneCoding = 0;
  localparam int LaneHolding = 1;
  localparam int LaneClosing = 2;
  localparam int LaneQueued = 3;
  localparam int LaneCounts = 4;
  localparam int RdaTake = LaneBase + LaneCounts * NumLanes;
  localparam int RdaHeld = RdaTake + 1;
  localparam int RdaAllocate = RdaTake + 2;
  localparam int RdaMemory = RdaTake + 3;
  localparam int PackWrite = RdaTake + 4;
  localparam int PackRoom = PackWrite + 1;
  localparam int PackOther = PackWrite + 2;
  localparam int AxiRead = PackWrite + 3;
  localparam int AxiReadHeld = AxiRead + 1;
  localparam int AxiWrite = AxiRead + 2;
  localparam int AxiWriteHeld = AxiRead + 3;
  localparam int NumCounts = AxiRead + 4;

  // vdwt
  logic vdwt_fed, vdwt_open;
  assign vdwt_fed  = tb_top.u_dut.u_core.u_vdwt.feed;
  assign vdwt_open = tb_top.u_dut.u_core.u_vdwt.active_q != '0;

  // Treeprep holds up to eight jobs in its slots. A clock counts as sending
  // when a node pair leaves, else as setup while a job's setup runs, else as
  // waiting for data while any slot is taken; a lane claimed by a job counts
  // as having work queued.
  logic [1:0] prep_nodes;
  logic [1:0] prep_setups;
  logic prep_live;
  logic [NumLanes-1:0] prep_claimed;
  logic prep_setup, prep_wait_data, prep_send;
  assign prep_nodes = tb_top.u_dut.u_core.u_treeprep.node_valid_o;
  assign prep_setups = tb_top.u_dut.u_core.u_treeprep.setup_valid_q;
  assign prep_live = tb_top.u_dut.u_core.u_treeprep.live_count_q != '0;
  assign prep_claimed = tb_top.u_dut.u_core.u_treeprep.claimed_q;
  assign prep_send = prep_nodes != '0;
  assign prep_setup = !prep_send && prep_setups != '0;
  assign prep_wait_data = !prep_send && !prep_setup && prep_live;

  // Lanes. The coder states run from L_INIT0 (1) to L_EMPTY (8), and a bank
  // is BANK_READY (1) or BANK_BUSY (2). After the last bin a lane holds its
  // bank only in L_CUT (6) and L_FLUSH (7), until the walker is seen done.
  logic [NumLanes-1:0] lane_coding, lane_holding, lane_closing, lane_ready;
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic [3:0] state;
    logic [1:0][1:0] banks;
    logic [1:0] close;
    assign state = tb_top.u_dut.u_core.u_bpc.gen_lane[l].u_lane.state_q;
    assign banks = tb_top.u_dut.u_core.u_bpc.gen_lane[l].u_lane.bank_state_q;
    assign close = tb_top.u_dut.u_core.u_bpc.gen_lane[l].u_lane.u_close.state_q;
    assign lane_holding[l] = state inside {4'd6, 4'd7} && (banks[0] == 2'd2 || banks[1] == 2'd2);
    assign lane_coding[l] = state inside {[4'd1 : 4'd8]} && !lane_holding[l];
    assign lane_closing[l] = close != '0;
    assign lane_ready[l] = banks[0] == 2'd1 || banks[1] == 2'd1;
  end

  // rda and pack
  logic rda_valid, rda_ready;
  logic rda_scan, rda_walk, rda_walk_items;
  logic [2:0] pack_state;
  assign rda_valid = tb_top.u_dut.u_core.u_rda.cut_valid_i;
  assign rda_ready = tb_top.u_dut.u_core.u_rda.cut_ready_o;
  assign rda_scan = tb_top.u_dut.u_core.u_rda.scan_state_q != '0;
  assign rda_walk = tb_top.u_dut.u_core.u_rda.u_walk.dec_job_valid;
  assign rda_walk_items = tb_top.u_dut.u_core.u_rda.u_walk.item_valid;
  assign pack_state = tb_top.u_dut.u_core.u_pack.state_q;

  // AXI data channels at the top ports
  logic rvalid, rready, wvalid, wready;
  assign rvalid = tb_top.rvalid;
  assign rready = tb_top.rready;
  assign wvalid = tb_top.wvalid;
  assign wready = tb_top.wready;

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------

  longint cycle = 0;
  int unsigned total[NumCounts];
  // totals at cycles 0, Step, 2 Step and so on, NumCounts entries each
  int unsigned history[$];

  initial foreach (total[i]) total[i] = 0;

  always @(posedge clk_i) cycle++;

  // sampled at the falling edge, after the rising edge's updates have settled
  always @(negedge clk_i) begin
    if (cycle % Step == 0) foreach (total[i]) history.push_back(total[i]);
    if (vdwt_fed) total[VdwtFed]++;
    else if (vdwt_open) total[VdwtOpen]++;
    if (prep_setup) total[PrepSetup]++;
    if (prep_wait_data) total[PrepWaitData]++;
    if (prep_send) total[PrepSend]++;
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_coding[l]) total[LaneBase+LaneCounts*l+LaneCoding]++;
      else if (lane_holding[l]) total[LaneBase+LaneCounts*l+LaneHolding]++;
      else if (lane_closing[l]) total[LaneBase+LaneCounts*l+LaneClosing]++;
      else if (lane_ready[l] || prep_claimed[l]) total[LaneBase+LaneCounts*l+LaneQueued]++;
    end
    if (rda_valid && rda_ready) total[RdaTake]++;
    if (rda_valid && !rda_ready) total[RdaHeld]++;
    if (rda_scan || rda_walk) total[RdaAllocate]++;
    // a segment to walk and no hull point read yet
    if (rda_walk && !rda_walk_items) total[RdaMemory]++;
    // S_WRITE, S_ROOM, and the other states but S_IDLE
    if (pack_state == 3'd5) total[PackWrite]++;
    else if (pack_state == 3'd4) total[PackRoom]++;
    else if (pack_state != 3'd0) total[PackOther]++;
    if (rvalid && rready) total[AxiRead]++;
    if (rvalid && !rready) total[AxiReadHeld]++;
    if (wvalid && wready) total[AxiWrite]++;
    if (wvalid && !wready) total[AxiWriteHeld]++;
  end

  // ---------------------------------------------------------------------------
  // Segment milestones
  // ---------------------------------------------------------------------------

  // Each change of a scheduler record's stage is stamped with its cycle, by run,
  // context and segment number, together with the first and last group handed
  // to treeprep and the rda job. The stamps are read by the bench only.
  localparam int Contexts = 4;
  localparam int Stages = 11;
  localparam int MarkFirstGroup = Stages;
  localparam int MarkLastGroup = Stages + 1;
  localparam int MarkRdaJob = Stages + 2;
  localparam int MarkPackJob = Stages + 3;
  localparam int Marks = Stages + 4;

  ith_sched_pkg::seg_rec_t [Contexts-1:0][ith_sched_pkg::Records-1:0] records, records_last;
  logic prep_fire, rda_job_fire, pack_job_fire;
  lane_job_t prep_job;
  rda_job_t  rda_job;
  pack_job_t pack_job;
  assign records = tb_top.u_dut.u_core.u_sched.rec;
  assign prep_fire = tb_top.u_dut.u_core.prep_job_valid && tb_top.u_dut.u_core.prep_job_ready;
  assign prep_job = tb_top.u_dut.u_core.prep_job;
  assign rda_job_fire = tb_top.u_dut.u_core.rda_job_valid && tb_top.u_dut.u_core.rda_job_ready;
  assign rda_job = tb_top.u_dut.u_core.rda_job;
  assign pack_job_fire = tb_top.u_dut.u_core.pack_job_valid && tb_top.u_dut.u_core.pack_job_ready;
  assign pack_job = tb_top.u_dut.u_core.pack_job;

  longint stamp[longint];

  function automatic longint mark_key(int run, int ctx, int number, int mark);
    return ((longint'(run) * Contexts + ctx) * 65536 + number) * Marks + mark;
  endfunction

  function automatic void mark(int ctx, int number, int which, bit first_only);
    longint key;
    key = mark_key(tb_top.phase, ctx, number, which);
    if (first_only && stamp.exists(key)) return;
    stamp[key] = cycle;
  endfunction

  // The job reaches treeprep a clock after the dispatch, when the coding head may
  // already have moved to the next segment, so a group's segment is looked up
  // by its coding slot.
  function automatic int segment_of(int ctx, int slot);
    for (int r = 0; r < ith_sched_pkg::Records; r++)
    if (records[ctx][r].has_code_slot && int'(records[ctx][r].code_slot) == slot &&
        records[ctx][r].stage inside {ith_sched_pkg::SEG_CODE, ith_sched_pkg::SEG_CODE_WAIT})
      return int'(records[ctx][r].seg_num);
    return -1;
  endfunction

  always @(negedge clk_i) begin
    for (int c = 0; c < Contexts; c++)
    for (int r = 0; r < ith_sched_pkg::Records; r++)
    if (records[c][r].stage != records_last[c][r].stage) begin
      if (records[c][r].stage == ith_sched_pkg::SEG_FREE)
        mark(c, int'(records_last[c][r].seg_num), 0, 1'b0);
      else mark(c, int'(records[c][r].seg_num), int'(records[c][r].stage), 1'b0);
    end
    if (prep_fire) begin
      int c, number;
      c = int'(prep_job.ctx);
      number = segment_of(c, int'(prep_job.slot));
      mark(c, number, MarkFirstGroup, 1'b1);
      mark(c, number, MarkLastGroup, 1'b0);
    end
    if (rda_job_fire) mark(int'(rda_job.ctx), int'(rda_job.seg_num), MarkRdaJob, 1'b0);
    if (pack_job_fire) mark(int'(pack_job.ctx), int'(pack_job.seg_num), MarkPackJob, 1'b0);
    records_last <= records;
  end

  // cycles from origin to each milestone of one segment, -1 where there is none
  function automatic longint milestone(int run, int ctx, int number, int which, longint origin);
    longint key = mark_key(run, ctx, number, which);
    return stamp.exists(key) ? stamp[key] - origin : -1;
  endfunction

  // One line per segment: open, closed, flushed, transform start and end,
  // first group, last group, every group coded, rda job, rda done, pack job
  // and packet written, each in cycles after the segment's last beat.
  function automatic string milestones(int run, int ctx, int number, longint origin);
    return $sformatf(
        "open %0d closed %0d flushed %0d xform %0d xformed %0d first group %0d last group %0d coded %0d rda job %0d rda done %0d pack job %0d written %0d",
        milestone(
            run, ctx, number, 1, origin
        ),
        milestone(
            run, ctx, number, 2, origin
        ),
        milestone(
            run, ctx, number, 3, origin
        ),
        milestone(
            run, ctx, number, 4, origin
        ),
        milestone(
            run, ctx, number, 5, origin
        ),
        milestone(
            run, ctx, number, MarkFirstGroup, origin
        ),
        milestone(
            run, ctx, number, MarkLastGroup, origin
        ),
        milestone(
            run, ctx, number, 8, origin
        ),
        milestone(
            run, ctx, number, MarkRdaJob, origin
        ),
        milestone(
            run, ctx, number, 9, origin
        ),
        milestone(
            run, ctx, number, MarkPackJob, origin
        ),
        milestone(
            run, ctx, number, 0, origin
        )
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Group trace
  // ---------------------------------------------------------------------------

  // With +group_trace every group of the run is printed at the end, with the
  // cycles of its dispatch, the first node treeprep sends for it, the hand-over
  // of its bank, the start of its coding and its report. A lane takes groups in
  // order, so the first node sent to a lane after a dispatch belongs to the
  // oldest group of that lane not yet sent.
  typedef struct {
    int ctx;
    int seg;
    int group;
    int lane;
    longint dispatched;
    longint loading;
    longint handed;
    longint started;
    longint reported;
    longint cycles;
  } group_event_t;

  bit trace_on;
  group_event_t trace[$];
  int unsigned trace_index[longint];
  int unsigned lane_loads[NumLanes][$];
  int unsigned lane_starts[NumLanes][$];

  logic hand_fire, done_fire;
  bank_ready_t hand;
  lane_done_t done;
  logic [1:0] node_sent;
  logic [LaneW-1:0] node_lane;
  logic [NumLanes-1:0] lane_start;

  assign hand_fire = tb_top.u_dut.u_core.bank_ready_valid && tb_top.u_dut.u_core.bank_ready_ready;
  assign hand = tb_top.u_dut.u_core.bank_ready;
  assign done_fire = tb_top.u_dut.u_core.lane_done_valid && tb_top.u_dut.u_core.lane_done_ready;
  assign done = tb_top.u_dut.u_core.lane_done;
  assign node_sent = tb_top.u_dut.u_core.node_valid;
  assign node_lane = tb_top.u_dut.u_core.node_lane;
  for (genvar l = 0; l < NumLanes; l++) begin : g_start
    assign lane_start[l] = tb_top.u_dut.u_core.u_bpc.gen_lane[l].u_lane.state_q == 4'd0 &&
        tb_top.u_dut.u_core.u_bpc.gen_lane[l].u_lane.bank_state_q[
        tb_top.u_dut.u_core.u_bpc.gen_lane[l].u_lane.code_sel_q] == 2'd1;
  end

  initial trace_on = $test$plusargs("group_trace");

  function automatic longint group_key(int run, int ctx, int slot, int group);
    return ((longint'(run) * Contexts + ctx) * 16 + slot) * 65536 + group;
  endfunction

  always @(negedge clk_i) begin
    if (trace_on) begin
      if (prep_fire) begin
        group_event_t entry;
        entry.ctx = int'(prep_job.ctx);
        entry.seg = segment_of(entry.ctx, int'(prep_job.slot));
        entry.group = int'(prep_job.group);
        entry.lane = int'(prep_job.lane);
        entry.dispatched = cycle;
        entry.loading = -1;
        entry.handed = -1;
        entry.started = -1;
        entry.reported = -1;
        entry.cycles = -1;
        trace_index[group_key(tb_top.phase, entry.ctx, int'(prep_job.slot), entry.group)] =
            trace.size();
        lane_loads[entry.lane].push_back(trace.size());
        trace.push_back(entry);
      end
      if (node_sent != '0) begin
        int l;
        l = int'(node_lane);
        if (lane_loads[l].size() != 0 && trace[lane_loads[l][0]].loading < 0)
          trace[lane_loads[l][0]].loading = cycle;
      end
      if (hand_fire) begin
        longint key;
        int l;
        key = group_key(tb_top.phase, int'(hand.job.ctx), int'(hand.job.slot),
                        int'(hand.job.group));
        l = int'(hand.job.lane);
        if (trace_index.exists(key)) begin
          trace[trace_index[key]].handed = cycle;
          lane_starts[l].push_back(trace_index[key]);
        end
        if (lane_loads[l].size() != 0) void'(lane_loads[l].pop_front());
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_start[l] && lane_starts[l].size() != 0) begin
          trace[lane_starts[l][0]].started = cycle;
          void'(lane_starts[l].pop_front());
        end
      end
      if (done_fire) begin
        longint key;
        key = group_key(tb_top.phase, int'(done.ctx), int'(done.slot), int'(done.group));
        if (trace_index.exists(key)) begin
          trace[trace_index[key]].reported = cycle;
          trace[trace_index[key]].cycles = longint'(done.cycles);
          trace_index.delete(key);
        end
      end
    end
  end

  final begin
    if (trace_on)
    foreach (trace[i])
      $display("  group ctx %0d segment %0d group %0d lane %0d dispatched %0d loading %0d handed %0d started %0d reported %0d cycles %0d",
               trace[i].ctx, trace[i].seg, trace[i].group, trace[i].lane, trace[i].dispatched,
               trace[i].loading, trace[i].handed, trace[i].started, trace[i].reported,
               trace[i].cycles);
  end

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  longint low_at, high_at, span;
  int unsigned low_index, high_index;

  function automatic real percent(int index);
    if (span <= 0) return 0.0;
    return 100.0 * real'(history[high_index+index] - history[low_index+index]) / real'(span);
  endfunction

  function automatic string entry(string name, real value);
    return $sformatf("  %s %5.1f", name, value);
  endfunction

  // prints the share of cycles in each state between two cycles of the run
  function automatic void report(longint first, longint last);
    longint snapshots = longint'(history.size() / NumCounts);
    string  line;
    real coding, holding, closing, queued;
    if (first < 0 || last <= first || snapshots < 2) begin
      $display("occupancy: no window (cycles %0d to %0d)", first, last);
      return;
    end
    low_at  = (first + Step / 2) / Step;
    high_at = (last + Step / 2) / Step;
    if (high_at >= snapshots) high_at = snapshots - 1;
    if (low_at >= high_at) low_at = high_at - 1;
    low_index = int'(low_at) * NumCounts;
    high_index = int'(high_at) * NumCounts;
    span = (high_at - low_at) * Step;
    $display("occupancy, %% of cycles %0d to %0d:", low_at * Step, high_at * Step);
    $display("  vdwt      %s%s%s", entry("V1 fed", percent(VdwtFed)), entry("job open", percent(
                                                                            VdwtOpen)), entry(
             "idle", 100.0 - percent(VdwtFed) - percent(VdwtOpen)));
    line = {
      entry("setup", percent(PrepSetup)),
      entry("wait data", percent(PrepWaitData)),
      entry("send nodes", percent(PrepSend))
    };
    $display("  treeprep  %s%s", line, entry("idle", 100.0 - percent(PrepSetup) - percent(
                                             PrepWaitData) - percent(PrepSend)));
    for (int l = 0; l < NumLanes; l++) begin
      coding = percent(LaneBase + LaneCounts * l + LaneCoding);
      holding = percent(LaneBase + LaneCounts * l + LaneHolding);
      closing = percent(LaneBase + LaneCounts * l + LaneClosing);
      queued = percent(LaneBase + LaneCounts * l + LaneQueued);
      line = {
        entry("coding", coding),
        entry("bank held after last bin", holding),
        entry("closing only", closing),
        entry("idle, work queued", queued)
      };
      $display("  lane %0d    %s%s", l, line, entry("idle",
                                                    100.0 - coding - holding - closing - queued));
    end
    $display("  rda       %s%s%s%s", entry("cutoffs taken", percent(RdaTake)), entry(
             "cutoffs held", percent(RdaHeld)), entry("allocating", percent(RdaAllocate)), entry(
             "of which memory", percent(RdaMemory)));
    $display("  pack      %s%s%s%s", entry("writing", percent(PackWrite)), entry(
             "wait ring room", percent(PackRoom)), entry("other", percent(PackOther)), entry(
             "idle", 100.0 - percent(PackWrite) - percent(PackRoom) - percent(PackOther)));
    $display("  axi       %s%s%s%s", entry("R beats", percent(AxiRead)), entry("R held", percent(
                                                                               AxiReadHeld)),
             entry("W beats", percent(AxiWrite)), entry("W held", percent(AxiWriteHeld)));
  endfunction

endmodule
