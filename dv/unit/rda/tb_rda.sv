// Rate allocation bench: cutoff records in, allocation records checked against
// the hull, threshold and fill of gen.py.

module tb_rda;
  import ith_pkg::*;

  localparam longint unsigned Watchdog = 4_000_000;
  // memory latency of each burst, drawn from the range, bursts in order
  int latency_min = 30, latency_max = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic
      cut_valid, cut_ready, job_valid, job_ready, done_valid, done_ready, alloc_valid, alloc_ready;
  cutoff_t cut;
  rda_job_t job;
  seg_flushed_t done;
  alloc_t alloc;
  logic rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t   rd_req;
  mem_rdata_t rd_data;
  logic wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready, wr_done;
  mem_req_t wr_req;
  mem_wdata_t wr_data;
  logic err_valid;
  err_evt_t err;
  logic [3:0] pack_room = '1;

  ith_rda dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .pack_room_i(pack_room),
      .cut_valid_i(cut_valid),
      .cut_ready_o(cut_ready),
      .cut_i(cut),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready),
      .alloc_o(alloc),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o(rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i(rd_data),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready),
      .wr_req_o(wr_req),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o(wr_data),
      .wr_done_i(wr_done),
      .wr_err_i(1'b0),
      .err_valid_o(err_valid),
      .err_ready_i(1'b1),
      .err_o(err)
  );

  task automatic fail(input string what);
    $display("TEST FAILED: %s", what);
    $fatal(1);
  endtask

  // test data
  int num_segs;
  int
      seg_ctx[16],
      seg_slot[16],
      seg_groups[16],
      seg_ls[16],
      seg_lxy[16],
      seg_prog[16],
      seg_layers[16];
  longint seg_budget[16];
  typedef struct {
    int seg, group, top, empty, chunk, last;
    longint rate, distortion;
  } cut_line_t;
  cut_line_t cut_lines[$];
  int seg_of[8];
  int exp_top[16][$];
  int exp_cut[16][$][4];
  // hull points of each group in order: chunk, bin and rate
  typedef struct {
    int seg, group, points;
    int chunk[$];
    int bin[$];
    longint rate[$];
  } hull_line_t;
  hull_line_t hull_lines[$];
  int hull_points[16][int];

  task automatic load(input string suffix);
    int fd, s, g, t, e, c, l, c0, c1, c2, c3;
    longint r, d;
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    cut_lines.delete();
    foreach (exp_top[i]) exp_top[i].delete();
    foreach (exp_cut[i]) exp_cut[i].delete();
    fd = $fopen({dir, "/segments", suffix, ".txt"}, "r");
    if (fd == 0) fail({"no segments", suffix, ".txt"});
    void'($fscanf(fd, "%d", num_segs));
    for (int i = 0; i < num_segs; i++)
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          seg_ctx[i],
          seg_slot[i],
          seg_groups[i],
          seg_ls[i],
          seg_lxy[i],
          seg_prog[i],
          seg_layers[i],
          seg_budget[i]
      ));
    $fclose(fd);
    fd = $fopen({dir, "/cuts", suffix, ".txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d %d", s, g, t, e, c, r, d, l
    ) == 8) begin
      cut_line_t x;
      x.seg = s;
      x.group = g;
      x.top = t;
      x.empty = e;
      x.chunk = c;
      x.rate = r;
      x.distortion = d;
      x.last = l;
      cut_lines.push_back(x);
    end
    $fclose(fd);
    hull_lines.delete();
    foreach (hull_points[i]) hull_points[i].delete();
    fd = $fopen({dir, "/hull", suffix, ".txt"}, "r");
    if (fd == 0) fail({"no hull", suffix, ".txt"});
    while ($fscanf(
        fd, "%d %d %d", s, g, c
    ) == 3) begin
      hull_line_t h;
      h.seg = s;
      h.group = g;
      h.points = c;
      for (int k = 0; k < c; k++) begin
        void'($fscanf(fd, "%d %d %d", c0, c1, r));
        h.chunk.push_back(c0);
        h.bin.push_back(c1);
        h.rate.push_back(r);
      end
      hull_lines.push_back(h);
      hull_points[s][g] = c;
    end
    $fclose(fd);
    fd = $fopen({dir, "/alloc", suffix, ".txt"}, "r");
    while ($fscanf(
        fd, "%d %d %d %d %d %d %d", s, g, t, c0, c1, c2, c3
    ) == 7) begin
      exp_top[s].push_back(t);
      exp_cut[s].push_back('{c0, c1, c2, c3});
    end
    $fclose(fd);
  endtask

  // RD table memory: 32-byte beats per (context, slot, beat offset)
  logic [AxiDataW-1:0] memory[longint];
  typedef struct {
    longint due;
    longint key;
    int beats;
  } read_t;
  read_t reads[$];
  int read_beat;
  int writes_pending;
  longint read_bursts, read_beats, write_beats;
  longint write_done_due[$];
  mem_req_t wr_held[$];

  function automatic longint mem_key(input mem_req_t req, input int beat);
    return (longint'(req.ctx) << 40) | (longint'(req.slot) << 36) | longint'((req.offset >> 5) + beat);
  endfunction

  function automatic int table_stride(input int s);
    int classes;
    classes = (seg_ls[s] + 1) * (seg_lxy[s] + 1);
    return ((classes * 208 + 8 + 255) / 256) * 256;
  endfunction

  // Groups whose RD table writes fail: memory is left as it was, as after a
  // SLVERR or DECERR answer. rda itself never sees the response.
  bit failing;
  bit spoiled [16][int];

  function automatic bit write_fails(input mem_req_t req);
    int s;
    if (!failing) return 1'b0;
    s = seg_of[{req.ctx[1:0], req.slot}];
    return spoiled[s].exists(int'(req.offset) / table_stride(s));
  endfunction

  always @(posedge clk) begin
    rd_req_ready <= ($urandom_range(0, 2) != 0);
    wr_req_ready <= ($urandom_range(0, 2) != 0);
    wr_data_ready <= ($urandom_range(0, 2) != 0);
    rd_data_valid <= 1'b0;
    wr_done <= 1'b0;
    if (!rst_n) begin
      reads.delete();
      read_beat <= 0;
      wr_held.delete();
      write_done_due.delete();
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_t x;
        if (rd_req.store != STORE_RDTAB) fail("bad RD table read");
        begin
          int s, stride, first, last;
          s = seg_of[{rd_req.ctx[1:0], rd_req.slot}];
          stride = table_stride(s);
          first = int'(rd_req.offset) / stride;
          last = (int'(rd_req.offset) + 32 * (int'(rd_req.beats_m1) + 1) - 1) / stride;
          if (first != last || first >= seg_groups[s])
            fail($sformatf(
                 "segment %0d: RD table read of %0d beats at %0h outside a group's area",
                 s,
                 int'(rd_req.beats_m1) + 1,
                 rd_req.offset
                 ));
        end
        x.due = cycle + longint'($urandom_range(latency_max, latency_min));
        if (reads.size() > 0 && x.due < reads[$].due) x.due = reads[$].due;
        x.key   = mem_key(rd_req, 0);
        x.beats = int'(rd_req.beats_m1) + 1;
        reads.push_back(x);
        read_bursts++;
        read_beats += x.beats;
      end
      if (reads.size() > 0 && reads[0].due <= cycle) begin
        rd_data_valid <= 1'b1;
        rd_data.data <= memory.exists(
            reads[0].key + read_beat
        ) ? memory[reads[0].key+read_beat] : '0;
        rd_data.last <= (read_beat == reads[0].beats - 1);
        rd_data.err <= 1'b0;
        if (read_beat == reads[0].beats - 1) begin
          read_beat <= 0;
          void'(reads.pop_front());
        end else begin
          read_beat <= read_beat + 1;
        end
      end
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req.store != STORE_RDTAB || wr_req.beats_m1 != 3'd0) fail("bad RD table write");
        wr_held.push_back(wr_req);
      end
      if (wr_data_valid && wr_data_ready) begin
        mem_req_t req;
        if (wr_held.size() == 0) fail("write data before its request");
        req = wr_held.pop_front();
        if (!write_fails(req)) memory[mem_key(req, 0)] = wr_data.data;
        begin
          longint due;
          due = cycle + longint'($urandom_range(latency_max, latency_min));
          if (write_done_due.size() > 0 && due < write_done_due[$]) due = write_done_due[$];
          write_done_due.push_back(due);
        end
        write_beats++;
      end
      if (write_done_due.size() > 0 && write_done_due[0] <= cycle) begin
        wr_done <= 1'b1;
        void'(write_done_due.pop_front());
      end
    end
  end

  always @(posedge clk)
    if (rst_n && done_valid && done_ready && $test$plusargs("trace"))
      $display(
          "%0d done seg ctx %0d slot %0d threshold %0d layers %0d %0d %0d %0d avail %0d sum %0d left targets %0d %0d %0d",
          cycle,
          done.ctx,
          done.slot,
          dut.threshold_q,
          dut.layer_threshold_q[0],
          dut.layer_threshold_q[1],
          dut.layer_threshold_q[2],
          dut.layer_threshold_q[3],
          dut.avail_q,
          dut.sum_q,
          dut.target_q[0],
          dut.target_q[1],
          dut.target_q[2]
      );
  // The record of a segment whose table may hold anything: a top bitplane in
  // range or empty, chunks of the group only, and nested layer cuts.
  task automatic check_range(input int s, input int g, input alloc_t a);
    int chunks, layer_last;
    string what;
    chunks = (seg_ls[s] + 1) * (seg_lxy[s] + 1) * (int'(a.top) + 1);
    layer_last = (seg_prog[s] == int'(PROG_QUAL)) ? seg_layers[s] : 0;
    what = $sformatf(
        "segment %0d group %0d: top %0d cuts %0d %0d %0d %0d",
        s,
        g,
        a.top,
        a.layer_cut[0],
        a.layer_cut[1],
        a.layer_cut[2],
        a.layer_cut[3]
    );
    if (a.top >= BitplaneW'(MaxBitplanes) && a.top != TopEmpty) fail({what, ", top out of range"});
    for (int l = 0; l < 4; l++) begin
      if (a.layer_cut[l] == ChunkNone) continue;
      if (a.top == TopEmpty || int'(a.layer_cut[l]) >= chunks || l > layer_last)
        fail({what, $sformatf(", cut %0d not a chunk of the group", l)});
      if (l < layer_last && (a.layer_cut[l+1] == ChunkNone || a.layer_cut[l] > a.layer_cut[l+1]))
        fail({what, $sformatf(", cuts %0d and %0d not nested", l, l + 1)});
    end
  endtask

  // allocation checks
  int next_group[16];
  int done_seen[16];
  int allocs_seen;
  longint last_alloc_cycle[16];

  always @(posedge clk) begin
    alloc_ready <= ($urandom_range(0, 3) != 0);
    done_ready  <= ($urandom_range(0, 3) != 0);
    if (rst_n && done_valid && done_ready) begin
      int s;
      s = seg_of[{done.ctx[1:0], done.slot}];
      if (next_group[s] != 0) fail("done after allocation records");
      done_seen[s] = 1;
    end
    if (rst_n && alloc_valid && alloc_ready) begin
      int s, g;
      s = seg_of[{alloc.ctx[1:0], alloc.slot}];
      g = next_group[s];
      if (!done_seen[s]) fail("allocation before done");
      if (alloc.group != GroupW'(g))
        fail($sformatf("segment %0d: group %0d out of order (expected %0d)", s, alloc.group, g));
      if (spoiled[s].size() != 0) begin
        check_range(s, g, alloc);
      end else if (alloc.top != BitplaneW'(exp_top[s][g])) begin
        fail($sformatf(
             "segment %0d group %0d: top %0d, expected %0d", s, g, alloc.top, exp_top[s][g]));
      end
      for (int l = 0; l < 4 && spoiled[s].size() == 0; l++) begin
        if (alloc.layer_cut[l] != ChunkW'(exp_cut[s][g][l]))
          fail($sformatf(
               "segment %0d group %0d layer %0d: cut %0d, expected %0d",
               s,
               g,
               l,
               alloc.layer_cut[l],
               exp_cut[s][g][l]
               ));
      end
      if (alloc.last != (g == seg_groups[s] - 1)) fail("last flag");
      if (alloc.last) last_alloc_cycle[s] = cycle;
      next_group[s]++;
      allocs_seen++;
    end
  end

  task automatic send_jobs();
    for (int s = 0; s < num_segs; s++) begin
      rda_job_t j;
      j = '0;
      j.ctx = CtxW'(seg_ctx[s]);
      j.slot = SlotW'(seg_slot[s]);
      j.groups = (GroupW + 1)'(seg_groups[s]);
      j.geom.ls = LsW'(seg_ls[s]);
      j.geom.lxy = LxyW'(seg_lxy[s]);
      j.geom.prog = prog_e'(seg_prog[s]);
      j.cfg.layers_m1 = LayerW'(seg_layers[s]);
      j.cfg.budget = 32'(seg_budget[s]);
      job <= j;
      seg_of[{seg_ctx[s][1:0], seg_slot[s][0]}] = s;
      next_group[s] = 0;
      done_seen[s] = 0;
      job_valid <= 1'b1;
      @(posedge clk);
    end
    job_valid <= 1'b0;
  endtask

  // cutoff acceptance: clocks with a record offered, and those it waited
  longint offered_clocks, waited_clocks;

  task automatic send_cuts(input int limit, input bit gaps);
    for (int i = 0; i < cut_lines.size() && i < limit; i++) begin
      cut_line_t x;
      cutoff_t   c;
      x = cut_lines[i];
      c = '0;
      c.ctx = CtxW'(seg_ctx[x.seg]);
      c.slot = SlotW'(seg_slot[x.seg]);
      c.group = GroupW'(x.group);
      c.top = BitplaneW'(x.top);
      c.empty = x.empty[0];
      c.chunk = ChunkW'(x.chunk);
      c.rate = RateW'(x.rate);
      c.distortion = DistW'(x.distortion);
      c.last = x.last[0];
      // drive at the falling edge and sample ready there, which is the value
      // the next rising edge sees
      @(negedge clk);
      cut = c;
      cut_valid = 1'b1;
      forever begin
        #0.5;
        offered_clocks++;
        if (cut_ready) break;
        waited_clocks++;
        @(negedge clk);
      end
      if (gaps) begin
        @(negedge clk);
        cut_valid = 1'b0;
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
    end
    @(negedge clk);
    cut_valid = 1'b0;
  endtask

  task automatic wait_allocations(input longint deadline = Watchdog, input bit check_table = 1'b1);
    int total = 0;
    for (int s = 0; s < num_segs; s++) total += seg_groups[s];
    while (allocs_seen < total) begin
      @(posedge clk);
      if (cycle > deadline)
        fail($sformatf(
             "only %0d of %0d allocation records by cycle %0d", allocs_seen, total, deadline));
    end
    if (check_table) check_rd_table();
  endtask

  // Every group's RD table in memory against gen.py's hull: entry 0 holds the
  // point count and the top bitplane, entry k the chunk, bin and rate of
  // point k.
  function automatic longint table_key(input int s, input int g, input int k);
    mem_req_t req;
    req = '0;
    req.ctx = CtxW'(seg_ctx[s]);
    req.slot = SlotW'(seg_slot[s]);
    req.offset = OffsetW'(g * table_stride(s) + (k / 4) * 32);
    return mem_key(req, 0);
  endfunction

  function automatic logic [63:0] rd_entry(input int s, input int g, input int k);
    logic [AxiDataW-1:0] beat;
    longint key;
    key  = table_key(s, g, k);
    beat = memory.exists(key) ? memory[key] : 'x;
    return beat[64*(k%4)+:64];
  endfunction

  task automatic check_rd_table();
    foreach (hull_lines[i]) begin
      hull_line_t h;
      logic [63:0] e;
      h = hull_lines[i];
      e = rd_entry(h.seg, h.group, 0);
      if (e[9:0] !== 10'(h.points) || e[14:10] !== 5'(exp_top[h.seg][h.group]))
        fail($sformatf(
             "segment %0d group %0d: RD table header %h, expected %0d points, top %0d",
             h.seg,
             h.group,
             e,
             h.points,
             exp_top[h.seg][h.group]
             ));
      for (int k = 1; k <= h.points; k++) begin
        e = rd_entry(h.seg, h.group, k);
        if (e[9:0] !== 10'(h.chunk[k-1]) || e[18:10] !== 9'(h.bin[k-1]) ||
            e[63:32] !== 32'(h.rate[k-1]))
          fail($sformatf(
               "segment %0d group %0d point %0d: RD table entry %h, expected chunk %0d bin %0d rate %0d",
               h.seg,
               h.group,
               k,
               e,
               h.chunk[k-1],
               h.bin[k-1],
               h.rate[k-1]
               ));
      end
    end
  endtask

  // What a failed write leaves in a group's table area
  typedef enum int {
    SPOIL_STALE,
    SPOIL_RANDOM,
    SPOIL_COUNT,
    SPOIL_FLAT,
    SPOIL_CHUNKS
  } spoil_e;

  int spoil_kinds[5];

  function automatic void put_entry(input int s, input int g, input int k,
                                    input logic [63:0] value);
    longint key;
    logic [AxiDataW-1:0] beat;
    key = table_key(s, g, k);
    beat = memory.exists(key) ? memory[key] : '0;
    beat[64*(k%4)+:64] = value;
    memory[key] = beat;
  endfunction

  function automatic logic [63:0] point_entry(input int chunk, input int bin, input int rate);
    return {32'(rate), 13'd0, 9'(bin), 10'(chunk)};
  endfunction

  // About half the groups of each listed segment get a table that their own
  // writes will not replace: the stale one, random bits, random points under a
  // count above the real one, bins that never fall, or falling bins whose
  // chunks run past the group's own.
  task automatic spoil_tables(input int segments[$]);
    foreach (segments[i]) begin
      int s, entries, chunks;
      s = segments[i];
      entries = table_stride(s) / 8;
      for (int g = 0; g < seg_groups[s]; g++) begin
        spoil_e kind;
        int count, top;
        if ($urandom_range(1, 0) == 0) continue;
        kind = spoil_e'($urandom_range(4, 0));
        spoiled[s][g] = 1'b1;
        spoil_kinds[kind]++;
        count = $urandom_range(1023, (hull_points[s].exists(g) ? hull_points[s][g] : 0) + 1);
        top = $urandom_range(25, 0);
        chunks = (seg_ls[s] + 1) * (seg_lxy[s] + 1) * (top + 1);
        unique case (kind)
          SPOIL_STALE: ;
          SPOIL_RANDOM, SPOIL_COUNT: begin
            for (int k = 0; k < entries; k++) put_entry(s, g, k, {$urandom, $urandom});
            if (kind == SPOIL_COUNT) put_entry(s, g, 0, 64'({5'(top), 10'(count)}));
          end
          SPOIL_FLAT: begin
            put_entry(s, g, 0, 64'({5'(top), 10'(count)}));
            for (int k = 1; k < entries; k++) begin
              put_entry(s, g, k, point_entry((k - 1) % chunks, SlopeBins - 1, 16 * k));
            end
          end
          SPOIL_CHUNKS: begin
            put_entry(s, g, 0, 64'({5'(top), 10'(count)}));
            for (int k = 1; k < entries; k++) begin
              put_entry(s, g, k, point_entry(k - 1, (k < SlopeBins) ? SlopeBins - k : 0, 8 * k));
            end
          end
        endcase
      end
    end
  endtask

  // groups whose walk dropped further bursts not yet handed to it
  longint discards;
  always @(posedge clk)
    if (rst_n && dut.u_walk.supply_state_q.name() == "SUPPLY_DISCARD" && dut.u_walk.ext_valid_i &&
        dut.u_walk.ext_left_q == 1)
      discards++;

  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    memory.delete();
    allocs_seen = 0;
    // the histogram sweep after reset
    repeat (520) @(posedge clk);
  endtask

  task automatic back_to_back(input string what);
    offered_clocks = 0;
    waited_clocks  = 0;
    send_jobs();
    send_cuts(1 << 30, 1'b0);
    wait_allocations();
    $display("%s back to back: %0d records in %0d clocks, %.3f a clock, %0d clocks waited", what,
             cut_lines.size(), offered_clocks, real'(cut_lines.size()) / real'(offered_clocks),
             waited_clocks);
  endtask

  // Allocation speed of one geometry. The cutoffs of eight segments are taken
  // while pack_room_i holds every allocation back, and the clocks from its
  // release to the last allocation record of the last segment give the clocks
  // per segment. A segment may take no more than one histogram scan, two
  // clocks per group and per hull point, and a fixed 256 clocks for the memory
  // round trips that start it, so no step may wait for one round trip per
  // group.
  task automatic alloc_speed(input string name);
    longint start, first_done, finish, points, groups, bound;
    real per_segment;
    restart();
    load({"_", name});
    read_bursts = 0;
    read_beats  = 0;
    write_beats = 0;
    pack_room   = '0;
    send_jobs();
    send_cuts(1 << 30, 1'b0);
    // every hull finalized and written
    repeat (2000) @(posedge clk);
    start = cycle;
    pack_room = '1;
    wait_allocations();
    first_done = last_alloc_cycle[0];
    finish = 0;
    for (int s = 0; s < num_segs; s++) begin
      if (last_alloc_cycle[s] > finish) finish = last_alloc_cycle[s];
      if (last_alloc_cycle[s] < first_done) first_done = last_alloc_cycle[s];
    end
    points = 0;
    groups = 0;
    foreach (hull_lines[i]) points += hull_lines[i].points;
    for (int s = 0; s < num_segs; s++) groups += seg_groups[s];
    per_segment = real'(finish - start) / real'(num_segs);
    bound = SlopeBins + (2 * (groups + points) / num_segs) + 256;
    $display(
        "%s: %0d segments of %0d groups and %0.1f hull points: first %0d clocks, %0.1f clocks a segment (bound %0d), %0d RD table reads of %0d beats, %0d beats written",
        name, num_segs, groups / num_segs, real'(points) / real'(num_segs), first_done - start,
        per_segment, bound, read_bursts, read_beats, write_beats);
    if (per_segment > real'(bound))
      fail($sformatf("%s: %0.1f clocks a segment, above the bound of %0d", name, per_segment, bound
           ));
  endtask

  initial begin
    cut_valid   = 1'b0;
    job_valid   = 1'b0;
    allocs_seen = 0;
    #1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("test=back_to_back")) begin
      // The model's cutoffs back to back, which must be taken one a clock once
      // the histogram sweep after reset is over. The sweep is timed apart and
      // may take no more than a clock a bin.
      int sweep;
      sweep = 1;
      while (!cut_ready) begin
        @(posedge clk);
        sweep++;
        if (sweep > 512 + 8) fail($sformatf("cut_ready still low %0d clocks after reset", sweep));
      end
      $display("histogram sweep after reset: cut_ready high after %0d clocks", sweep);
      load("_model");
      back_to_back("model cutoffs");
      if (waited_clocks != 0)
        fail($sformatf("%0d clocks waited for the cutoff input", waited_clocks));
      $display("TEST PASSED: %0d cutoffs of the model taken one a clock", cut_lines.size());
      $finish;
    end

    if ($test$plusargs("test=table_garbage")) begin
      // Tables of the model's segments first, so that stale areas hold points
      // of other segments in another layout. Then the random set with failed
      // writes in contexts 0 and 3, and the random set again as the next
      // segments, which must be exact. A walk may take at most two clocks per
      // entry of every table area, plus a scan and 256 clocks a segment.
      int spoil_segments[$] = '{0, 4, 7};
      longint start, deadline, took;
      latency_min = 2;
      latency_max = 115;
      load("_model");
      send_jobs();
      send_cuts(1 << 30, 1'b0);
      wait_allocations();

      load("");
      spoil_tables(spoil_segments);
      deadline = 0;
      for (int s = 0; s < num_segs; s++) begin
        deadline += SlopeBins + 256 + 2 * seg_groups[s] * table_stride(s) / 8;
      end
      failing = 1'b1;
      allocs_seen = 0;
      send_jobs();
      send_cuts(1 << 30, 1'b0);
      start = cycle;
      wait_allocations(start + deadline, 1'b0);
      took = cycle - start;
      failing = 1'b0;
      foreach (spoiled[s]) spoiled[s].delete();

      allocs_seen = 0;
      send_jobs();
      send_cuts(1 << 30, 1'b0);
      wait_allocations();
      $display(
          "spoiled tables: %0d stale, %0d random, %0d with a count above the real one, %0d with flat bins, %0d with chunks past the group; last record %0d clocks after the last cutoff (bound %0d); further bursts dropped in %0d groups",
          spoil_kinds[SPOIL_STALE], spoil_kinds[SPOIL_RANDOM], spoil_kinds[SPOIL_COUNT],
          spoil_kinds[SPOIL_FLAT], spoil_kinds[SPOIL_CHUNKS], took, deadline, discards);
      if (discards == 0) fail("no walk dropped a further burst");
      $display(
          "TEST PASSED: records of the spoiled segments in range, the other segments and the next ones equal to gen.py's");
      $finish;
    end

    if ($test$plusargs("test=alloc_speed")) begin
      latency_min = 100;
      latency_max = 115;
      alloc_speed("w8_lossless");
      alloc_speed("w16_2bpppb");
      alloc_speed("w64_1bpppb");
      $display("TEST PASSED: allocation speed within its bound in every geometry");
      $finish;
    end

    // a first pass cut short by rst_ni in mid-traffic
    load("");
    send_jobs();
    send_cuts(150, 1'b1);
    restart();

    // records with random gaps
    send_jobs();
    send_cuts(1 << 30, 1'b1);
    wait_allocations();
    restart();

    back_to_back("random cutoffs");
    restart();
    load("_model");
    back_to_back("model cutoffs");

    $display("TEST PASSED: allocations of every pass equal to gen.py's");
    $finish;
  end

  initial begin
    #(2 * Watchdog + 1000);
    fail("watchdog: no end after the cycle bound");
  end

endmodule
