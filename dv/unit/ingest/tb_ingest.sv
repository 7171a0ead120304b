// Unit testbench of ith_ingest. The four sensor ports are driven from the
// command streams of gen.py; a small model of sched hands out and frees slots.
// The merged output is checked per context against the expected beats, and the
// segment records, error entries and counter pulses against their lists.

module tb_ingest;

  import ith_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned JunkCycles = 1500;
  localparam logic [SampleW-1:0] Fill = 16'h8000;
  localparam int unsigned RateCycles = 400;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [NumCtx-1:0] s_tvalid, s_tready;
  logic [NumCtx-1:0][31:0] s_tdata;
  logic [NumCtx-1:0][1:0] s_tuser;
  ctx_state_e [NumCtx-1:0] ctx_state;
  geom_t [NumCtx-1:0] geom;
  segcfg_t [NumCtx-1:0] segcfg;
  logic [31:0] line_timeout;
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
  logic err_valid, err_ready;
  err_evt_t err;
  logic stage_wr_req_valid, stage_wr_req_ready;
  mem_req_t stage_wr_req;
  logic stage_wr_data_valid, stage_wr_data_ready;
  mem_wdata_t stage_wr_data;
  logic stage_wr_done, stage_wr_err;
  logic stage_rd_req_valid, stage_rd_req_ready;
  mem_req_t stage_rd_req;
  logic stage_rd_data_valid;
  mem_rdata_t stage_rd_data;

  ith_ingest #(
      .NumCtx(NumCtx)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .s_tvalid_i           (s_tvalid),
      .s_tready_o           (s_tready),
      .s_tdata_i            (s_tdata),
      .s_tuser_i            (s_tuser),
      .job_start_i          ('0),
      .close_i              ('0),
      .open_room_o          (),
      .ctx_state_i          (ctx_state),
      .geom_i               (geom),
      .segcfg_i             (segcfg),
      .line_timeout_i       (line_timeout),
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
      .err_ready_i          (err_ready),
      .err_o                (err),
      .stage_wr_req_valid_o (stage_wr_req_valid),
      .stage_wr_req_ready_i (stage_wr_req_ready),
      .stage_wr_req_o       (stage_wr_req),
      .stage_wr_data_valid_o(stage_wr_data_valid),
      .stage_wr_data_ready_i(stage_wr_data_ready),
      .stage_wr_data_o      (stage_wr_data),
      .stage_wr_done_i      (stage_wr_done),
      .stage_wr_err_i       (stage_wr_err),
      .stage_rd_req_valid_o (stage_rd_req_valid),
      .stage_rd_req_ready_i (stage_rd_req_ready),
      .stage_rd_req_o       (stage_rd_req),
      .stage_rd_data_valid_i(stage_rd_data_valid),
      .stage_rd_data_i      (stage_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Test data
  // ---------------------------------------------------------------------------

  string dir;
  int errors = 0;
  int cycle = 0;

  string stim[NumCtx][$];
  string exp_out[NumCtx][$];
  string exp_close[NumCtx][$];
  string exp_err[NumCtx][$];
  int exp_open_num[NumCtx][$];
  segcfg_t exp_open_cfg[NumCtx][$];
  int exp_count[NumCtx][4];
  int exp_left[NumCtx];

  function automatic void load(input string path, output string lines[$]);
    int fd;
    string line;
    lines = {};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line == "END") break;
      lines.push_back(line);
    end
    $fclose(fd);
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR [cycle %0d]: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Sched model: two slots per context, freed once both the close record and
  // the end marker of a segment have been seen, unless the stimulus keeps the
  // context's slots and frees them one at a time
  // ---------------------------------------------------------------------------

  bit busy[NumCtx][2];
  bit block[NumCtx];
  bit keep[NumCtx];
  int opens_seen[NumCtx];
  int closes_seen[NumCtx];
  int markers_seen[NumCtx];
  int freed[NumCtx];
  int seg_slot[NumCtx][$];
  int out_slot[NumCtx][$];
  int free_at[NumCtx][$];
  int free_slot[NumCtx][$];

  typedef struct {
    bit valid;
    int ctx;
    int slot;
  } pending_t;

  pending_t pend_open;

  function automatic void update_slots();
    for (int c = 0; c < NumCtx; c++) begin
      slot_avail[c] = !block[c] && (!busy[c][0] || !busy[c][1]);
      slot_id[c] = busy[c][0] ? 1'b1 : 1'b0;
      slot_pair[c] = !block[c] && !busy[c][0] && !busy[c][1];
    end
  endfunction

  function automatic void try_free(int c);
    // segments are freed in order
    while (!keep[c] && freed[c] + free_at[c].size() < opens_seen[c] &&
           freed[c] + free_at[c].size() < closes_seen[c] &&
           freed[c] + free_at[c].size() < markers_seen[c]) begin
      int k = freed[c] + free_at[c].size();
      free_at[c].push_back(cycle + $urandom_range(1, 8));
      free_slot[c].push_back(seg_slot[c][k]);
    end
  endfunction

  function automatic void sched_tick();
    if (pend_open.valid) begin
      busy[pend_open.ctx][pend_open.slot] = 1'b1;
      pend_open.valid = 1'b0;
    end
    for (int c = 0; c < NumCtx; c++) begin
      while (free_at[c].size() > 0 && free_at[c][0] <= cycle) begin
        busy[c][free_slot[c][0]] = 1'b0;
        void'(free_at[c].pop_front());
        void'(free_slot[c].pop_front());
        freed[c]++;
      end
    end
    update_slots();
  endfunction

  // ---------------------------------------------------------------------------
  // Memory behind the BIL staging clients: random readiness and latency, writes
  // answered in order, reads returned in order with gaps between beats. It
  // checks the staging store rules: single-beat writes and 8-beat reads inside
  // the slot, no read of a line with writes unanswered, and no write to a line
  // while a read of it is still returning. Its own generator keeps the
  // bench's random sequence as it was.
  // ---------------------------------------------------------------------------

  typedef struct {
    mem_req_t req;
    int due;
  } mem_txn_t;

  logic [AxiDataW-1:0] stage_mem[longint];
  mem_txn_t wr_wait_data[$];
  mem_txn_t wr_wait_done[$];
  mem_txn_t rd_wait[$];
  int rd_beat;
  int wr_open[int];
  int rd_open[int];
  longint stage_wr_beats;
  longint stage_rd_beats;
  longint bil_samples;
  longint unsigned mem_rng = 64'h9E37_79B9_7F4A_7C15;
  int mem_ready_pct = 70;
  int mem_latency = 40;
  // A case may fix the latency, keep every channel ready and give each context
  // a quota of bursts in flight per direction, as mem does.
  bit mem_fixed = 1'b0;
  int mem_quota = 0;
  // and take every output beat
  bit out_always = 1'b0;
  int wr_flight[NumCtx];
  int rd_flight[NumCtx];

  function automatic int mem_rand(int range);
    mem_rng ^= mem_rng << 13;
    mem_rng ^= mem_rng >> 7;
    mem_rng ^= mem_rng << 17;
    return int'(mem_rng % longint'(range));
  endfunction

  function automatic longint stage_key(mem_req_t r, int beat);
    return (longint'(r.ctx) << 40) | (longint'(r.slot) << 36) | longint'((r.offset >> 5) + beat);
  endfunction

  // lines a staging slot holds: 512 / P between 1 and 16, P = W NB with both
  // rounded down to powers of two
  function automatic int stage_lines(int c);
    int w = 8 * (int'(geom[c].w8_m1) + 1);
    int nb = int'(geom[c].nb_m1) + 1;
    int p = 1;
    while (2 * p <= w) p *= 2;
    for (int q = 1; 2 * q <= nb; q *= 2) p *= 2;
    if (p >= 512) return 1;
    return (512 / p > 16) ? 16 : 512 / p;
  endfunction

  // staging slot size of a context: lines of ceil(W / 16) tiles of NBB 256-byte units
  function automatic int stage_slot_bytes(int c);
    int w8 = int'(geom[c].w8_m1) + 1;
    int nbb = int'(geom[c].nb_m1[7:3]) + 1;
    return stage_lines(c) * ((w8 + 1) / 2) * nbb * 256;
  endfunction

  // a line's place in the store: context, slot and line of the slot, from a
  // burst offset; tile t of line k starts at (t NL + k) NBB 256-byte units
  function automatic int stage_line_key(mem_req_t r);
    int nbb = int'(geom[r.ctx%NumCtx].nb_m1[7:3]) + 1;
    int k = (int'(r.offset) / (nbb * 256)) % stage_lines(r.ctx % NumCtx);
    return ((int'(r.ctx) % NumCtx) * 2 + int'(r.slot)) * 64 + k;
  endfunction

  function automatic int open_count(ref int counts[int], input int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  function automatic void check_stage_req(mem_req_t r, bit is_read);
    int c = r.ctx;
    int bytes = (int'(r.beats_m1) + 1) * BeatBytes;
    if (c >= NumCtx || r.store != STORE_STAGE || (is_read ? r.beats_m1 != 7 : r.beats_m1 != 0) ||
        r.offset % bytes != 0 || r.offset + bytes > stage_slot_bytes(
            c
        ))
      fail($sformatf("staging %s request %p", is_read ? "read" : "write", r));
  endfunction

  function automatic void mem_reset();
    wr_wait_data = {};
    wr_wait_done = {};
    rd_wait = {};
    rd_beat = 0;
    wr_open.delete();
    rd_open.delete();
    wr_flight = '{default: 0};
    rd_flight = '{default: 0};
    stage_wr_req_ready = 1'b0;
    stage_wr_data_ready = 1'b0;
    stage_rd_req_ready = 1'b0;
    stage_wr_done = 1'b0;
    stage_wr_err = 1'b0;
    stage_rd_data_valid = 1'b0;
    stage_rd_data = '0;
  endfunction

  function automatic void mem_step();
    mem_txn_t t;
    int lat;
    int key;
    // transfers of the coming edge
    stage_wr_req_ready = (mem_rand(100) < mem_ready_pct);
    stage_wr_data_ready = (mem_rand(100) < mem_ready_pct) && (wr_wait_data.size() > 0);
    stage_rd_req_ready = (mem_rand(100) < mem_ready_pct);
    lat = mem_latency / 2 + mem_rand(mem_latency);
    if (mem_fixed) begin
      stage_wr_req_ready = 1'b1;
      stage_wr_data_ready = (wr_wait_data.size() > 0);
      stage_rd_req_ready = 1'b1;
      lat = mem_latency;
    end
    if (mem_quota > 0) begin
      if (wr_flight[stage_wr_req.ctx%NumCtx] >= mem_quota) stage_wr_req_ready = 1'b0;
      if (rd_flight[stage_rd_req.ctx%NumCtx] >= mem_quota) stage_rd_req_ready = 1'b0;
    end
    if (stage_wr_req_valid && stage_wr_req_ready) begin
      check_stage_req(stage_wr_req, 1'b0);
      key = stage_line_key(stage_wr_req);
      if (open_count(rd_open, key) != 0)
        fail($sformatf(
             "ctx %0d: staging write to slot %0d at %h while its line is read",
             stage_wr_req.ctx,
             stage_wr_req.slot,
             stage_wr_req.offset
             ));
      wr_open[key] = open_count(wr_open, key) + 1;
      wr_flight[stage_wr_req.ctx%NumCtx]++;
      t.req = stage_wr_req;
      t.due = 0;
      wr_wait_data.push_back(t);
    end
    if (stage_wr_data_valid && stage_wr_data_ready) begin
      logic [AxiDataW-1:0] word;
      longint key;
      t = wr_wait_data.pop_front();
      key = stage_key(t.req, 0);
      word = stage_mem.exists(key) ? stage_mem[key] : '0;
      for (int i = 0; i < AxiStrbW; i++) begin
        if (stage_wr_data.strb[i]) word[i*8+:8] = stage_wr_data.data[i*8+:8];
      end
      stage_mem[key] = word;
      if (!stage_wr_data.last) fail("staging write beat without last");
      stage_wr_beats++;
      t.due = cycle + lat;
      if (wr_wait_done.size() > 0 && wr_wait_done[$].due > t.due) t.due = wr_wait_done[$].due;
      wr_wait_done.push_back(t);
    end
    if (stage_rd_req_valid && stage_rd_req_ready) begin
      check_stage_req(stage_rd_req, 1'b1);
      key = stage_line_key(stage_rd_req);
      if (open_count(wr_open, key) != 0)
        fail($sformatf(
             "ctx %0d: staging read of slot %0d at %h before its line's writes are answered",
             stage_rd_req.ctx,
             stage_rd_req.slot,
             stage_rd_req.offset
             ));
      rd_open[key] = open_count(rd_open, key) + 1;
      rd_flight[stage_rd_req.ctx%NumCtx]++;
      t.req = stage_rd_req;
      t.due = cycle + lat;
      if (rd_wait.size() > 0 && rd_wait[$].due > t.due) t.due = rd_wait[$].due;
      rd_wait.push_back(t);
    end
    // responses for the coming edge
    stage_wr_done = 1'b0;
    stage_wr_err  = 1'b0;
    if (wr_wait_done.size() > 0 && wr_wait_done[0].due <= cycle) begin
      t = wr_wait_done.pop_front();
      wr_open[stage_line_key(t.req)]--;
      wr_flight[t.req.ctx%NumCtx]--;
      stage_wr_done = 1'b1;
    end
    stage_rd_data_valid = 1'b0;
    if (rd_wait.size() > 0 && rd_wait[0].due <= cycle && (mem_rand(100) < 85 || mem_fixed)) begin
      longint key = stage_key(rd_wait[0].req, rd_beat);
      stage_rd_data_valid = 1'b1;
      stage_rd_data.data  = stage_mem.exists(key) ? stage_mem[key] : {8{32'hDEAD_BEEF}};
      stage_rd_data.err   = 1'b0;
      stage_rd_data.last  = (rd_beat == int'(rd_wait[0].req.beats_m1));
      stage_rd_beats++;
      if (stage_rd_data.last) begin
        rd_open[stage_line_key(rd_wait[0].req)]--;
        rd_flight[rd_wait[0].req.ctx%NumCtx]--;
        void'(rd_wait.pop_front());
        rd_beat = 0;
      end else begin
        rd_beat++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Port drivers
  // ---------------------------------------------------------------------------

  int pc[NumCtx];
  int gap_left[NumCtx];
  bit gap_set[NumCtx];
  int idle_left[NumCtx];
  bit idle_set[NumCtx];
  int max_gap[NumCtx];
  // exact pacing: pace_num beats every pace_den clocks
  int pace_num[NumCtx];
  int pace_den[NumCtx];
  int pace_credit[NumCtx];
  // staging drain of a burst: samples sent on from its first to its last
  string drain_name[NumCtx];
  int drain_left[NumCtx];
  int drain_samples[NumCtx];
  int drain_first[NumCtx];
  int drain_min[NumCtx];
  bit taken[NumCtx];
  bit done[NumCtx];
  int reached[NumCtx];
  bit first_beat[NumCtx];
  bit hold;
  bit open_hold;
  int rate_left;
  int rate_beats;
  int rate_windows;

  function automatic void drive_port(int p);
    string cmd;
    int value;
    logic [31:0] word;
    logic [94:0] cfg_word;
    if (taken[p]) begin
      taken[p]   = 1'b0;
      gap_set[p] = 1'b0;
      pc[p]++;
    end
    s_tvalid[p] = 1'b0;
    forever begin
      if (pc[p] >= stim[p].size()) begin
        done[p] = 1'b1;
        reached[p] = 1 << 20;
        return;
      end
      cmd = stim[p][pc[p]];
      case (cmd[0])
        "B": begin
          if (pace_den[p] != 0) begin
            pace_credit[p] += pace_num[p];
            if (pace_credit[p] < pace_den[p]) return;
            pace_credit[p] -= pace_den[p];
            gap_set[p] = 1'b1;
            gap_left[p] = 0;
            first_beat[p] = 1'b0;
          end
          if (!gap_set[p]) begin
            gap_left[p] = first_beat[p] ? 0 : $urandom_range(0, max_gap[p]);
            first_beat[p] = 1'b0;
            gap_set[p] = 1'b1;
          end
          if (gap_left[p] > 0) begin
            gap_left[p]--;
            return;
          end
          void'($sscanf(cmd, "B %h %d", word, value));
          s_tvalid[p] = 1'b1;
          s_tdata[p] = word;
          s_tuser[p] = 2'(value);
          taken[p] = s_tready[p];
          return;
        end
        "I": begin
          if (!idle_set[p]) begin
            void'($sscanf(cmd, "I %d", value));
            idle_left[p] = value;
            idle_set[p]  = 1'b1;
          end
          if (idle_left[p] > 0) begin
            idle_left[p]--;
            return;
          end
          idle_set[p] = 1'b0;
        end
        "S": begin
          void'($sscanf(cmd, "S %d", value));
          ctx_state[p] = ctx_state_e'(value);
        end
        "C": begin
          void'($sscanf(cmd, "C %h", cfg_word));
          segcfg[p] = segcfg_t'(cfg_word);
        end
        "G": begin
          void'($sscanf(cmd, "G %h", value));
          geom[p] = geom_t'(value);
        end
        "P": begin
          void'($sscanf(cmd, "P %d", value));
          max_gap[p] = value;
        end
        "A": begin
          void'($sscanf(cmd, "A %d %d", pace_num[p], pace_den[p]));
          pace_credit[p] = 0;
        end
        "V": begin
          void'($sscanf(cmd, "V %s %d %d", drain_name[p], drain_left[p], drain_min[p]));
          drain_samples[p] = 0;
          drain_first[p]   = -1;
        end
        "N": begin
          void'($sscanf(cmd, "N %h", value));
          if (last_seg_num[p] !== 24'(value))
            fail($sformatf("ctx %0d: last segment opened %0d, expected %0d", p, last_seg_num[p],
                           value));
        end
        "T": begin
          void'($sscanf(cmd, "T %d", value));
          line_timeout = 32'(value);
        end
        "X": begin
          void'($sscanf(cmd, "X %d", value));
          block[p] = value[0];
          update_slots();
        end
        "F": begin
          void'($sscanf(cmd, "F %d", value));
          keep[p] = value[0];
          try_free(p);
        end
        "R": begin
          void'($sscanf(cmd, "R %d", value));
          if (closes_seen[p] < value || markers_seen[p] < value) return;
        end
        "U": begin
          int k = freed[p] + free_at[p].size();
          if (k >= closes_seen[p] || k >= markers_seen[p])
            fail($sformatf("ctx %0d: kept slot freed before its segment is out", p));
          else begin
            busy[p][seg_slot[p][k]] = 1'b0;
            freed[p]++;
            update_slots();
          end
        end
        "H": begin
          void'($sscanf(cmd, "H %d", value));
          // after an overflow the FIFO is full: it must drain at one beat per
          // clock while the output is ready
          if (hold && !value[0]) begin
            rate_left  = RateCycles;
            rate_beats = 0;
          end
          hold = value[0];
        end
        "Q": begin
          void'($sscanf(cmd, "Q %d", value));
          open_hold = value[0];
        end
        "W": begin
          void'($sscanf(cmd, "W %d", value));
          if (freed[p] < value) return;
        end
        "Y": begin
          bit all;
          void'($sscanf(cmd, "Y %d", value));
          reached[p] = value;
          all = 1'b1;
          for (int q = 0; q < NumCtx; q++) all &= (reached[q] >= value);
          if (!all) return;
        end
        default: $fatal(1, "bad command '%s'", cmd);
      endcase
      pc[p]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  // overflowing segment: where the FIFO overflowed is found from the output
  bit v_active[NumCtx];
  int v_beats_per_line[NumCtx];
  int v_lines[NumCtx];
  bit v_fill[NumCtx];
  int v_fill_line[NumCtx];
  int v_fill_offset[NumCtx];
  int v_cur_line[NumCtx];
  int v_line_samples[NumCtx];
  bit v_known[NumCtx];
  int v_h[NumCtx];
  int v_k[NumCtx];
  seg_close_t v_close[NumCtx];
  bit v_close_seen[NumCtx];
  string v_close_exp[NumCtx];
  err_evt_t v_err[NumCtx];
  bit v_err_seen[NumCtx];
  string v_err_exp[NumCtx];
  int out_filter_bad[NumCtx];

  function automatic void check_marker(int c, smp_beat_t b);
    if (b.line != 0 || b.col != 0 || b.band != 0 || b.two || b.pix_last || b.smp0 != 0 ||
        b.smp1 != 0)
      fail($sformatf("ctx %0d: marker with payload %p", c, b));
  endfunction

  function automatic void check_data_fields(int c, smp_beat_t b, string e, output int s0,
                                            output int s1);
    int y, x, band, two, last;
    void'($sscanf(e, "D %d %d %d %d %d %h %h", y, x, band, two, last, s0, s1));
    if (b.seg_end || b.line != LineW'(y) || b.col != ColW'(x) || b.band != BandW'(band) ||
        b.two != two[0] || b.pix_last != last[0])
      fail($sformatf(
           "ctx %0d: beat line %0d col %0d band %0d two %0d last %0d end %0d, expected %s",
           c,
           b.line,
           b.col,
           b.band,
           b.two,
           b.pix_last,
           b.seg_end,
           e
           ));
  endfunction

  function automatic void check_segment_tags(int c, smp_beat_t b);
    int k = markers_seen[c];
    if (out_slot[c].size() <= k) out_slot[c].push_back(b.slot);
    else if (out_slot[c][k] != b.slot)
      fail($sformatf("ctx %0d: slot changes inside segment %0d", c, k));
    if (k < exp_open_cfg[c].size() && b.filter != exp_open_cfg[c][k].filter) out_filter_bad[c]++;
  endfunction

  function automatic void check_v_beat(int c, smp_beat_t b);
    string e;
    int s0, s1;
    int got[2];
    int exp_smp[2];
    if (b.seg_end) begin
      // overflow point
      if (v_fill[c]) begin
        v_h[c] = v_fill_line[c];
        if (v_fill_offset[c] % 2 != 0)
          fail($sformatf("ctx %0d: overflow fill starts inside a word", c));
        v_k[c] = v_fill_line[c] * v_beats_per_line[c] + v_fill_offset[c] / 2;
        if (exp_out[c].size() > 0 && exp_out[c][0][0] == "D") begin
          int y;
          void'($sscanf(exp_out[c][0], "D %d", y));
          if (y == v_fill_line[c]) fail($sformatf("ctx %0d: overflow line not completed", c));
        end
      end else begin
        v_h[c] = v_cur_line[c] + (v_line_samples[c] > 0 ? 1 : 0);
        if (v_line_samples[c] != 0 && v_line_samples[c] != 2 * v_beats_per_line[c])
          fail($sformatf("ctx %0d: overflow segment ends inside a line", c));
        v_k[c] = v_h[c] * v_beats_per_line[c];
      end
      while (exp_out[c].size() > 0 && exp_out[c][0] != "M") void'(exp_out[c].pop_front());
      if (exp_out[c].size() > 0) void'(exp_out[c].pop_front());
      check_marker(c, b);
      v_active[c] = 1'b0;
      v_known[c]  = 1'b1;
      if (v_k[c] >= v_lines[c] * v_beats_per_line[c])
        fail($sformatf("ctx %0d: overflow segment did not overflow", c));
      $display("ctx %0d: overflow after %0d beats, %0d lines", c, v_k[c], v_h[c]);
      return;
    end
    if (exp_out[c].size() == 0 || exp_out[c][0][0] != "D") begin
      fail($sformatf("ctx %0d: unexpected beat in overflow segment", c));
      return;
    end
    e = exp_out[c].pop_front();
    check_data_fields(c, b, e, s0, s1);
    if (b.line != v_cur_line[c]) begin
      v_cur_line[c] = b.line;
      v_line_samples[c] = 0;
    end
    if (v_fill[c] && b.line != v_fill_line[c])
      fail($sformatf("ctx %0d: overflow segment goes on after the filled line", c));
    got[0] = b.smp0;
    got[1] = b.smp1;
    exp_smp[0] = s0;
    exp_smp[1] = s1;
    for (int i = 0; i < (b.two ? 2 : 1); i++) begin
      if (!v_fill[c]) begin
        if (got[i] != exp_smp[i]) begin
          if (got[i] == Fill) begin
            v_fill[c] = 1'b1;
            v_fill_line[c] = b.line;
            v_fill_offset[c] = v_line_samples[c];
          end else begin
            fail($sformatf(
                 "ctx %0d: overflow segment sample %h, expected %h (%s)", c, got[i], exp_smp[i], e
                 ));
          end
        end
      end else if (got[i] != Fill) begin
        fail($sformatf("ctx %0d: overflow fill sample %h", c, got[i]));
      end
      v_line_samples[c]++;
    end
  endfunction

  function automatic void check_out(smp_beat_t b);
    int c = b.ctx;
    string e;
    int s0, s1;
    if (c >= NumCtx) begin
      fail($sformatf("beat for context %0d", c));
      return;
    end
    check_segment_tags(c, b);
    if (v_active[c]) begin
      check_v_beat(c, b);
      if (b.seg_end) markers_seen[c]++;
      try_free(c);
      return;
    end
    if (exp_out[c].size() == 0) begin
      fail($sformatf("ctx %0d: unexpected beat %p", c, b));
      return;
    end
    if (exp_out[c][0][0] == "V") begin
      e = exp_out[c].pop_front();
      void'($sscanf(e, "V %d %d", v_beats_per_line[c], v_lines[c]));
      v_active[c] = 1'b1;
      v_fill[c] = 1'b0;
      v_cur_line[c] = 0;
      v_line_samples[c] = 0;
      check_v_beat(c, b);
      if (b.seg_end) markers_seen[c]++;
      try_free(c);
      return;
    end
    e = exp_out[c].pop_front();
    if (e == "M") begin
      if (!b.seg_end) fail($sformatf("ctx %0d: data beat where the segment ends", c));
      else check_marker(c, b);
      markers_seen[c]++;
      try_free(c);
      return;
    end
    check_data_fields(c, b, e, s0, s1);
    if (geom[c].order == ORDER_BIL) bil_samples += b.two ? 2 : 1;
    if (drain_left[c] > 0) begin
      if (drain_first[c] < 0) drain_first[c] = cycle;
      drain_samples[c] += b.two ? 2 : 1;
      drain_left[c] -= b.two ? 2 : 1;
      if (drain_left[c] <= 0) begin
        real rate = real'(drain_samples[c]) / real'(cycle - drain_first[c] + 1);
        $display("staging drain %s: %0d samples in %0d cycles, %.3f samples a clock",
                 drain_name[c], drain_samples[c], cycle - drain_first[c] + 1, rate);
        if (rate * 1000.0 < real'(drain_min[c]))
          fail($sformatf(
               "staging drain %s below %.3f samples a clock",
               drain_name[c],
               real'(drain_min[c]) / 1000.0
               ));
      end
    end
    if (b.smp0 != SampleW'(s0) || b.smp1 != SampleW'(s1))
      fail($sformatf("ctx %0d: samples %h %h, expected %s", c, b.smp0, b.smp1, e));
  endfunction

  function automatic void check_open(seg_open_t o);
    int c = o.ctx;
    if (c >= NumCtx) begin
      fail("open for a context out of range");
      return;
    end
    if (busy[c][o.slot]) fail($sformatf("ctx %0d: open takes busy slot %0d", c, o.slot));
    if (block[c]) fail($sformatf("ctx %0d: open while no slot offered", c));
    if (exp_open_num[c].size() == 0) begin
      fail($sformatf("ctx %0d: unexpected open %p", c, o));
      return;
    end
    if (o.seg_num != SegNumW'(exp_open_num[c][0]) || o.cfg != exp_open_cfg[c][opens_seen[c]])
      fail($sformatf(
           "ctx %0d: open seg %0d cfg %h, expected seg %0d cfg %h",
           c,
           o.seg_num,
           o.cfg,
           exp_open_num[c][0],
           exp_open_cfg[c][opens_seen[c]]
           ));
    void'(exp_open_num[c].pop_front());
    seg_slot[c].push_back(o.slot);
    opens_seen[c]++;
    pend_open = '{valid: 1'b1, ctx: c, slot: o.slot};
    try_free(c);
  endfunction

  function automatic void check_close(seg_close_t z);
    int c = z.ctx;
    string e;
    int lines, flags, sat, stuck;
    if (c >= NumCtx) begin
      fail("close for a context out of range");
      return;
    end
    if (closes_seen[c] >= opens_seen[c]) fail($sformatf("ctx %0d: close before its open", c));
    else if (z.slot != seg_slot[c][closes_seen[c]])
      fail($sformatf(
           "ctx %0d: close slot %0d, opened on %0d", c, z.slot, seg_slot[c][closes_seen[c]]));
    if (exp_close[c].size() == 0) begin
      fail($sformatf("ctx %0d: unexpected close %p", c, z));
      return;
    end
    e = exp_close[c].pop_front();
    if (e[0] == "V") begin
      v_close[c] = z;
      v_close_seen[c] = 1'b1;
      v_close_exp[c] = e;
    end else begin
      void'($sscanf(e, "Z %d %h %h %h", lines, flags, sat, stuck));
      if (z.lines != LineCntW'(lines) || z.flags != 8'(flags) || z.sat_count != CountW'(sat) ||
          z.stuck_count != 16'(stuck))
        fail($sformatf(
             "ctx %0d: close lines %0d flags %h sat %h stuck %h, expected %s",
             c,
             z.lines,
             z.flags,
             z.sat_count,
             z.stuck_count,
             e
             ));
    end
    closes_seen[c]++;
    try_free(c);
  endfunction

  function automatic void check_err(err_evt_t r);
    int c = r.ctx;
    string e;
    int code, num, detail;
    if (c >= NumCtx) begin
      fail("error entry for a context out of range");
      return;
    end
    if (exp_err[c].size() == 0) begin
      fail($sformatf("ctx %0d: unexpected error entry %p", c, r));
      return;
    end
    e = exp_err[c].pop_front();
    if (e[0] == "V") begin
      v_err[c] = r;
      v_err_seen[c] = 1'b1;
      v_err_exp[c] = e;
      return;
    end
    void'($sscanf(e, "E %d %h %h", code, num, detail));
    if (r.code != err_code_e'(code) || r.seg_num != 24'(num) || r.detail != 32'(detail))
      fail($sformatf(
           "ctx %0d: error %0d seg %h detail %0d, expected %s", c, r.code, r.seg_num, r.detail, e));
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  int got_count[NumCtx][4];

  function automatic void count_events();
    for (int c = 0; c < NumCtx; c++) begin
      got_count[c][0] += int'(evt[c].segment);
      got_count[c][1] += int'(evt[c].overrun_beat);
      got_count[c][2] += int'(evt[c].short_line);
      got_count[c][3] += int'(evt[c].dropout);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle, at the falling edge: every input is driven for the coming
  // rising edge and every transfer of that edge is taken here
  // ---------------------------------------------------------------------------

  bit ready_checked;

  function automatic void step();
    seg_open_t  o;
    seg_close_t z;
    err_evt_t   r;
    smp_beat_t  b;
    sched_tick();
    mem_step();
    for (int p = 0; p < NumCtx; p++) drive_port(p);

    seg_open_ready = !open_hold && ($urandom_range(0, 9) < 7);
    seg_close_ready = ($urandom_range(0, 9) < 7);
    err_ready = ($urandom_range(0, 9) < 6);
    out_ready = !hold && ((rate_left > 0) || ($urandom_range(0, 19) < 17) || out_always);
    if (rate_left > 0) begin
      // the first cycle after the release still has the stalled beat
      if (rate_left < RateCycles) rate_beats += int'(out_valid);
      rate_left--;
      if (rate_left == 0) begin
        rate_windows++;
        $display("output rate after overflow: %0d beats in %0d cycles", rate_beats, RateCycles - 1);
        if (rate_beats < RateCycles - 1) fail("output does not drain at one beat per clock");
      end
    end

    if (seg_open_valid && seg_open_ready) begin
      o = seg_open;
      check_open(o);
    end
    if (seg_close_valid && seg_close_ready) begin
      z = seg_close;
      check_close(z);
    end
    if (err_valid && err_ready) begin
      r = err;
      check_err(r);
    end
    if (out_valid && out_ready) begin
      b = out;
      check_out(b);
    end
    count_events();
    if (ready_checked && s_tready != '1) fail("tready dropped after reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic before the reset: nothing is checked
  // ---------------------------------------------------------------------------

  function automatic void junk_step();
    for (int p = 0; p < NumCtx; p++) begin
      if (!s_tvalid[p] || s_tready[p]) begin
        s_tvalid[p] = ($urandom_range(0, 3) == 0);
        s_tdata[p] = $urandom;
        s_tuser[p] = ($urandom_range(0, 99) == 0) ?
            2'b11 : ($urandom_range(0, 9) == 0) ? 2'b01 : 2'b00;
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      slot_avail[c] = $urandom_range(0, 1);
      slot_id[c] = $urandom_range(0, 1);
      slot_pair[c] = slot_avail[c] && (slot_id[c] == '0);
    end
    seg_open_ready = $urandom_range(0, 1);
    seg_close_ready = $urandom_range(0, 1);
    err_ready = $urandom_range(0, 1);
    out_ready = $urandom_range(0, 1);
    mem_step();
  endfunction

  // ---------------------------------------------------------------------------
  // Final checks
  // ---------------------------------------------------------------------------

  function automatic bit all_consumed();
    for (int c = 0; c < NumCtx; c++) begin
      if (!done[c] || exp_out[c].size() > 0 || exp_close[c].size() > 0 ||
          exp_err[c].size() > 0 || exp_open_num[c].size() > 0 || v_active[c])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void final_checks();
    for (int c = 0; c < NumCtx; c++) begin
      int extra = 0;
      if (exp_out[c].size() > 0)
        fail($sformatf(
             "ctx %0d: %0d expected beats missing, next %s", c, exp_out[c].size(), exp_out[c][0]));
      if (exp_close[c].size() > 0)
        fail($sformatf(
             "ctx %0d: %0d closes missing, next %s", c, exp_close[c].size(), exp_close[c][0]));
      if (exp_err[c].size() > 0)
        fail($sformatf(
             "ctx %0d: %0d error entries missing, next %s", c, exp_err[c].size(), exp_err[c][0]));
      if (exp_open_num[c].size() > 0)
        fail($sformatf("ctx %0d: %0d opens missing", c, exp_open_num[c].size()));
      if (!done[c]) fail($sformatf("ctx %0d: stimulus stopped at %s", c, stim[c][pc[c]]));

      // overflowing segment
      if (v_close_seen[c] || v_err_seen[c]) begin
        int flags, count, code, num, beats;
        int sat_table[$], stuck_table[$];
        if (!v_known[c]) fail($sformatf("ctx %0d: overflow segment output not seen", c));
        if (v_close_seen[c]) begin
          int pos, val;
          string tail;
          void'($sscanf(v_close_exp[c], "V %h %d", flags, count));
          // read the two tables word by word
          tail = v_close_exp[c];
          pos  = 0;
          for (int i = 0, n = 0; i <= tail.len(); i++) begin
            if (i == tail.len() || tail[i] == " ") begin
              if (n >= 3) begin
                val = tail.substr(pos, i - 1).atohex();
                if (sat_table.size() <= count) sat_table.push_back(val);
                else stuck_table.push_back(val);
              end
              n++;
              pos = i + 1;
            end
          end
          if (v_close[c].lines != LineCntW'(v_h[c]) || v_close[c].flags != 8'(flags) ||
              v_close[c].sat_count != CountW'(sat_table[v_h[c]]) ||
              v_close[c].stuck_count != 16'(stuck_table[v_h[c]]))
            fail($sformatf(
                 "ctx %0d: overflow close %p, expected %0d lines flags %h sat %h stuck %h",
                 c,
                 v_close[c],
                 v_h[c],
                 flags,
                 sat_table[v_h[c]],
                 stuck_table[v_h[c]]
                 ));
        end
        if (v_err_seen[c]) begin
          void'($sscanf(v_err_exp[c], "V %d %h %d", code, num, beats));
          if (v_err[c].code != err_code_e'(code) || v_err[c].seg_num != 24'(num) ||
              v_err[c].detail != 32'(v_h[c]))
            fail($sformatf(
                 "ctx %0d: overflow error %p, expected line count %0d", c, v_err[c], v_h[c]));
          extra = beats - v_k[c];
        end
      end

      if (got_count[c][0] != exp_count[c][0] || got_count[c][1] != exp_count[c][1] + extra ||
          got_count[c][2] != exp_count[c][2] || got_count[c][3] != exp_count[c][3])
        fail($sformatf(
             "ctx %0d: counters seg %0d over %0d short %0d drop %0d, expected %0d %0d %0d %0d",
             c,
             got_count[c][0],
             got_count[c][1],
             got_count[c][2],
             got_count[c][3],
             exp_count[c][0],
             exp_count[c][1] + extra,
             exp_count[c][2],
             exp_count[c][3]
             ));

      for (int k = 0; k < out_slot[c].size() && k < seg_slot[c].size(); k++)
      if (out_slot[c][k] != seg_slot[c][k])
        fail($sformatf(
             "ctx %0d: segment %0d output on slot %0d, opened on %0d",
             c,
             k,
             out_slot[c][k],
             seg_slot[c][k]
             ));
      if (out_filter_bad[c] > 0)
        fail($sformatf("ctx %0d: %0d beats with the wrong filter", c, out_filter_bad[c]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    string cfg_lines[$];
    int seed;
    int timeout;
    string test;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    // a case of its own reads its files from a subfolder
    if ($value$plusargs("test=%s", test)) dir = {dir, "/", test};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    load({dir, "/", "config.txt"}, cfg_lines);
    void'($sscanf(cfg_lines[0], "T %d", timeout));
    foreach (cfg_lines[i]) begin
      if (cfg_lines[i][0] == "M") begin
        void'($sscanf(cfg_lines[i], "M %d %d", mem_latency, mem_quota));
        mem_fixed  = 1'b1;
        out_always = 1'b1;
        $display(
            "memory: fixed latency %0d, quota %0d bursts a context each way; output always ready",
            mem_latency, mem_quota);
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      string lines[$];
      load({dir, "/", $sformatf("stim_%0d.txt", c)}, stim[c]);
      load({dir, "/", $sformatf("out_%0d.txt", c)}, exp_out[c]);
      load({dir, "/", $sformatf("close_%0d.txt", c)}, exp_close[c]);
      load({dir, "/", $sformatf("err_%0d.txt", c)}, exp_err[c]);
      lines = {};
      load({dir, "/", $sformatf("open_%0d.txt", c)}, lines);
      foreach (lines[i]) begin
        int num;
        logic [94:0] cfg_word;
        void'($sscanf(lines[i], "O %h %h", num, cfg_word));
        exp_open_num[c].push_back(num);
        exp_open_cfg[c].push_back(segcfg_t'(cfg_word));
      end
      lines = {};
      load({dir, "/", $sformatf("count_%0d.txt", c)}, lines);
      void'($sscanf(
          lines[0],
          "K %d %d %d %d %d",
          exp_count[c][0],
          exp_count[c][1],
          exp_count[c][2],
          exp_count[c][3],
          exp_left[c]
      ));
    end

    // traffic before the reset
    s_tvalid = '0;
    s_tdata = '0;
    s_tuser = '0;
    line_timeout = 32'(timeout);
    for (int c = 0; c < NumCtx; c++) begin
      ctx_state[c] = CTX_RUNNING;
      geom[c] = geom_t'({8'd1, 8'd2, 7'd0});
      segcfg[c] = segcfg_t'({$urandom, $urandom, $urandom});
    end
    slot_avail = '0;
    slot_id = '0;
    slot_pair = '0;
    mem_reset();
    seg_open_ready = 1'b0;
    seg_close_ready = 1'b0;
    err_ready = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (JunkCycles) begin
      @(negedge clk);
      junk_step();
    end
    if (!out_valid) $display("note: output idle when reset hits");

    // reset in mid traffic, asserted between clock edges
    #2 rst_n = 1'b0;
    @(negedge clk);
    if (s_tready != '0) fail("tready high during reset");
    for (int c = 0; c < NumCtx; c++) begin
      ctx_state[c] = CTX_DISABLED;
      busy[c] = '{1'b0, 1'b0};
      block[c] = 1'b0;
      keep[c] = 1'b0;
      first_beat[c] = 1'b1;
      reached[c] = 0;
    end
    s_tvalid = '0;
    update_slots();
    mem_reset();
    stage_mem.delete();
    stage_wr_beats = 0;
    stage_rd_beats = 0;
    bil_samples = 0;
    seg_open_ready = 1'b0;
    seg_close_ready = 1'b0;
    err_ready = 1'b0;
    out_ready = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (s_tready != '0) fail("tready high during reset");
    end

    // Release. Port 0 offers its first beat in the first cycle after it; the
    // beat must be refused at the next two edges and taken at the third.
    rst_n = 1'b1;
    for (int i = 0; i < 3; i++) begin
      if (i > 0) begin
        @(negedge clk);
        cycle++;
      end
      step();
      if (s_tready != ((i == 2) ? '1 : '0))
        fail($sformatf("tready %b in cycle %0d after reset", s_tready, i + 1));
      // only the main plan starts with a beat
      if (test == "") begin
        if (!s_tvalid[0]) fail("first beat after reset not offered");
        if (taken[0] != (i == 2))
          fail($sformatf("first beat taken %0d in cycle %0d", taken[0], i + 1));
      end
    end
    ready_checked = 1'b1;

    while (!all_consumed() && cycle < MaxCycles) begin
      @(negedge clk);
      cycle++;
      step();
    end
    repeat (100) begin
      @(negedge clk);
      cycle++;
      step();
    end
    if (cycle >= MaxCycles) fail("timeout");
    if (test == "" && rate_windows != 1) fail("output rate not measured");

    // SHORT_LINES leaves out a line cut off by an early close, and the counter
    // check above only means that with such lines in the plan
    begin
      int left = 0;
      foreach (exp_left[c]) left += exp_left[c];
      $display("%0d lines left incomplete by early closes, none of them in SHORT_LINES", left);
      if (test == "" && left == 0) fail("no line left incomplete by an early close");
    end
    final_checks();
    if (wr_wait_data.size() != 0 || wr_wait_done.size() != 0 || rd_wait.size() != 0)
      fail("staging transfers left open");
    if (bil_samples > 0)
      $display(
          "staging traffic: %0d samples out of BIL contexts, %.2f bytes written and %.2f bytes read per sample",
          bil_samples,
          real'(stage_wr_beats * BeatBytes) / real'(bil_samples),
          real'(stage_rd_beats * BeatBytes) / real'(bil_samples)
      );
    $display("%0d cycles", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
