// Testbench of the eight coder lanes against the vectors of gen.py

module tb_bpc;

  import ith_pkg::*;

  localparam longint Watchdog = 20_000_000;
  localparam int unsigned NumPhases = 5;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // DUT ports
  logic [1:0] node_valid_i;
  node_t [1:0] node_i;
  logic [LaneW-1:0] node_lane_i;
  logic bank_ready_valid_i, bank_ready_ready_o;
  bank_ready_t bank_ready_i;
  logic [NumLanes-1:0] bank_free_o;
  logic [NumLanes-1:0] mq_op_valid_o, mq_op_ready_i;
  mq_op_t [NumLanes-1:0] mq_op_o;
  logic [NumLanes-1:0] mq_byte_valid_i, mq_byte_ready_o;
  mq_byte_t [NumLanes-1:0] mq_byte_i;
  logic [NumLanes-1:0] mq_len_valid_i, mq_len_ready_o;
  mq_len_t [NumLanes-1:0] mq_len_i;
  logic [NumLanes-1:0] mq_flush_done_i;

  // the coder side is either the stub below or eight ith_mqc
  bit mqc_mode;
  logic [NumLanes-1:0] so_ready, sb_valid, sl_valid, sf_done;
  mq_byte_t [NumLanes-1:0] sb_data;
  mq_len_t  [NumLanes-1:0] sl_data;
  logic [NumLanes-1:0] cq_op_ready, cq_byte_valid, cq_len_valid, cq_flush_done;
  mq_byte_t [NumLanes-1:0] cq_byte;
  mq_len_t  [NumLanes-1:0] cq_len;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_mqc
    ith_mqc u_mqc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .op_valid_i  (mq_op_valid_o[l] && mqc_mode),
        .op_ready_o  (cq_op_ready[l]),
        .op_i        (mq_op_o[l]),
        .byte_valid_o(cq_byte_valid[l]),
        .byte_ready_i(mq_byte_ready_o[l] && mqc_mode),
        .byte_o      (cq_byte[l]),
        .len_valid_o (cq_len_valid[l]),
        .len_ready_i (mq_len_ready_o[l] && mqc_mode),
        .len_o       (cq_len[l]),
        .flush_done_o(cq_flush_done[l])
    );
  end

  assign mq_op_ready_i = mqc_mode ? cq_op_ready : so_ready;
  assign mq_byte_valid_i = mqc_mode ? cq_byte_valid : sb_valid;
  assign mq_byte_i = mqc_mode ? cq_byte : sb_data;
  assign mq_len_valid_i = mqc_mode ? cq_len_valid : sl_valid;
  assign mq_len_i = mqc_mode ? cq_len : sl_data;
  assign mq_flush_done_i = mqc_mode ? cq_flush_done : sf_done;
  logic wr_req_valid_o, wr_req_ready_i, wr_data_valid_o, wr_data_ready_i, wr_done_i, wr_err_i;
  mem_req_t   wr_req_o;
  mem_wdata_t wr_data_o;
  logic cut_valid_o, cut_ready_i, done_valid_o, done_ready_i;
  cutoff_t cut_o;
  lane_done_t done_o;

  ith_bpc #(.NumCtx(4)) dut (.*);

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  int ng;
  int g_lane[], g_group[], g_slot[], g_ctx[], g_epoch[], g_nbm1[], g_ls[], g_lxy[];
  int g_lossless[], g_prog[], g_cap[], g_top[], g_filter[], g_lt[];
  int g_node_base[], g_class_base[], g_op_base[], g_op_cnt[], g_cut_base[], g_cut_cnt[];
  // a hollow group stopped inside chunk 0 and sends its one cutoff without the coder
  int g_hollow[];
  int n_sign[$], n_mag[$], n_dnb[$], n_gnb[$], class_size[$];
  int op_kind[$], op_cw[$], op_cx[$], op_bin[$], op_chunk[$];
  int cut_k[$], cut_cw[$], cut_len[$], cut_rate[$], cut_last[$];
  longint unsigned cut_dist[$];
  int exp_len[$], exp_rate[$];
  byte unsigned seen_byte[longint];
  int seen_len[longint];
  int mq_group[NumLanes];
  bit trunc_wait[NumLanes];
  int trunc_k[], exp_cnt[];
  bit over_area[];

  function automatic int num_classes(int g);
    return (g_ls[g] + 1) * (g_lxy[g] + 1);
  endfunction

  task automatic load_vectors(string dir);
    int fd, fo, fc, n, v0, v1, v2, v3, v4, r;
    longint unsigned d;
    fd = $fopen({dir, "/stim.txt"}, "r");
    fo = $fopen({dir, "/ops.txt"}, "r");
    fc = $fopen({dir, "/cuts.txt"}, "r");
    if (fd == 0 || fo == 0 || fc == 0) $fatal(1, "TEST FAILED: cannot open vectors in %s", dir);
    r = $fscanf(fd, "%d", ng);
    g_lane = new[ng];
    g_group = new[ng];
    g_slot = new[ng];
    g_ctx = new[ng];
    g_epoch = new[ng];
    g_nbm1 = new[ng];
    g_ls = new[ng];
    g_lxy = new[ng];
    g_lossless = new[ng];
    g_prog = new[ng];
    g_cap = new[ng];
    g_top = new[ng];
    g_filter = new[ng];
    g_lt = new[ng];
    g_node_base = new[ng];
    g_class_base = new[ng];
    g_op_base = new[ng];
    g_op_cnt = new[ng];
    g_cut_base = new[ng];
    g_cut_cnt = new[ng];
    g_hollow = new[ng];
    for (int g = 0; g < ng; g++) begin
      r = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          g_lane[g],
          g_group[g],
          g_slot[g],
          g_ctx[g],
          g_epoch[g],
          g_nbm1[g],
          g_ls[g],
          g_lxy[g],
          g_lossless[g],
          g_prog[g],
          g_cap[g],
          g_top[g],
          g_filter[g],
          g_lt[g]
      );
      g_node_base[g] = n_sign.size();
      for (int a = 0; a < 64 * (g_nbm1[g] + 1); a++) begin
        r = $fscanf(fd, "%d %h %d %d", v0, v1, v2, v3);
        n_sign.push_back(v0);
        n_mag.push_back(v1);
        n_dnb.push_back(v2);
        n_gnb.push_back(v3);
      end
      g_class_base[g] = class_size.size();
      for (int c = 0; c < num_classes(g); c++) begin
        r = $fscanf(fd, "%d", v0);
        class_size.push_back(v0);
      end
      r = $fscanf(fo, "%d", n);
      g_op_base[g] = op_kind.size();
      g_op_cnt[g] = n;
      for (int i = 0; i < n; i++) begin
        r = $fscanf(fo, "%d %d %d %d %d", v0, v1, v2, v3, v4);
        op_kind.push_back(v0);
        op_cw.push_back(v1);
        op_cx.push_back(v2);
        op_bin.push_back(v3);
        op_chunk.push_back(v4);
      end
      r = $fscanf(fc, "%d %d", n, v0);
      g_cut_base[g] = cut_k.size();
      g_cut_cnt[g] = n;
      g_hollow[g] = v0;
      for (int i = 0; i < n; i++) begin
        r = $fscanf(fc, "%d %d %d %d %h %d", v0, v1, v2, v3, d, v4);
        cut_k.push_back(v0);
        cut_cw.push_back(v1);
        cut_len.push_back(v2);
        cut_rate.push_back(v3);
        cut_dist.push_back(d);
        cut_last.push_back(v4);
        exp_len.push_back(v2);
        exp_rate.push_back(v3);
      end
    end
    $fclose(fd);
    $fclose(fo);
    $fclose(fc);
    fd = $fopen({dir, "/stream.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s/stream.txt", dir);
    r = $fscanf(fd, "%d", stream_first);
    $fclose(fd);
    if (stream_first < 1 || stream_first >= ng) $fatal(1, "TEST FAILED: bad stream.txt");
    g_done_at = new[ng];
    g_cycles = new[ng];
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  longint cycle;
  int phase;
  // groups from stream_first on are coded back to back on lane 0 in the last phase
  int stream_first, first_g;
  int stream_bands[3] = '{1, 8, (MaxBands < 32) ? MaxBands : 32};
  longint g_done_at[], g_cycles[];
  bit backpressure;
  int next_g;
  int fill_state, fill_g, fill_addr, fill_gap;
  int lane_groups[NumLanes][$];
  int op_pos[NumLanes];
  int stub_groups[NumLanes][$];
  int stub_state[NumLanes], stub_cut[NumLanes];
  int stub_sent[NumLanes][MaxClasses];
  int stub_total[NumLanes][MaxClasses];
  int cut_pos[];
  int groups_done;
  longint start_cycle[NumLanes];
  longint bins_lane[NumLanes], busy_lane[NumLanes], cur_bins[NumLanes];
  longint big_bins, big_cycles, chunks_all, done_cycles;
  int full_groups, burst_beat;
  longint bursts, long_bursts, beats;
  byte unsigned mem[longint];
  mem_req_t req_q[$];
  mem_wdata_t data_q[$];
  longint resp_due[$];

  function automatic byte unsigned stub_byte(int g, int cw, int pos);
    return byte'((g * 7 + cw * 31 + pos * 13 + 5) & 255);
  endfunction

  function automatic longint byte_key(int g, int cw, int pos);
    return (longint'(g) << 32) | (longint'(cw) << 24) | longint'(pos);
  endfunction

  function automatic int expected_byte(int g, int cw, int pos);
    if (!mqc_mode) return int'(stub_byte(g, cw, pos));
    if (!seen_byte.exists(byte_key(g, cw, pos))) return -1;
    return int'(seen_byte[byte_key(g, cw, pos)]);
  endfunction

  // rate of every cutoff from the lengths, as the specification defines it
  // codeword areas: 4 n_r + 64 bytes per class, the whole group area of
  // 256 NB + 64 R in quality order
  function automatic int areas_total(int g);
    return 256 * (g_nbm1[g] + 1) + 64 * num_classes(g);
  endfunction

  function automatic int area_of(int g, int cw);
    return (g_prog[g] == 1) ? areas_total(g) : 4 * class_size[g_class_base[g]+cw] + 64;
  endfunction

  task automatic compute_rates(int g);
    int cur[MaxClasses], total, width;
    int nb = g_nbm1[g] + 1;
    if (mqc_mode && g_top[g] != 31 && !g_hollow[g]) begin
      // a cutoff past its area ends the group one chunk earlier
      exp_cnt[g] = (trunc_k[g] >= 0) ? trunc_k[g] + 1 : g_cut_cnt[g];
      for (int i = 0; i < exp_cnt[g]; i++) begin
        int j = g_cut_base[g] + i;
        if (!seen_len.exists(longint'(j)))
          fail($sformatf("group %0d: no length for chunk %0d", g, i));
        if (seen_len[longint'(j)] > area_of(g, cut_cw[j])) begin
          exp_cnt[g] = (i == 0) ? 1 : i;
          break;
        end
      end
    end
    for (int c = 0; c < MaxClasses; c++) cur[c] = 0;
    for (int i = 0; i < exp_cnt[g] && g_top[g] != 31; i++) begin
      int j = g_cut_base[g] + i;
      if (mqc_mode && !g_hollow[g]) exp_len[j] = seen_len[longint'(j)];
      if (g_prog[g] == 1) begin
        width = $clog2(64 * nb) + 8;
        total = 8 * exp_len[j] + ((exp_len[j] > 0) ? 4 * width : 0);
      end else begin
        cur[cut_cw[j]] = exp_len[j];
        total = 0;
        for (int c = 0; c < num_classes(g); c++) begin
          total += 8 * cur[c];
          if (cur[c] > 0) total += $clog2(class_size[g_class_base[g]+c]) + 8;
        end
      end
      if (!mqc_mode && total != exp_rate[j]) begin
        fail($sformatf("bench rate %0d differs from gen.py rate %0d", total, exp_rate[j]));
      end
      exp_rate[j] = total;
    end
  endtask

  function automatic int find_group(int ctx, int slot, int group);
    for (int g = 0; g < ng; g++) begin
      if (g_ctx[g] == ctx && g_slot[g] == slot && g_group[g] == group) return g;
    end
    return -1;
  endfunction

  function automatic longint mem_key(int ctx, int slot, longint offset);
    return (longint'(ctx) << 44) | (longint'(slot) << 40) | offset;
  endfunction

  bit failed;
  task automatic fail(string msg);
    if (!failed) $display("TEST FAILED: %s (cycle %0d, phase %0d)", msg, cycle, phase);
    failed = 1'b1;
    $finish;
  endtask

  // expected coded-store content of a finished group
  function automatic int mem_byte(int g, longint off);
    longint key = mem_key(g_ctx[g], g_slot[g], off);
    return mem.exists(key) ? int'(mem[key]) : -1;
  endfunction

  task automatic check_store(int g);
    longint stride, base, off;
    int area, cw, last_len[MaxClasses], nb, ncls, wordv;
    nb = g_nbm1[g] + 1;
    ncls = num_classes(g);
    stride = areas_total(g) + g_lt[g];
    base = longint'(g_group[g]) * stride;
    for (int c = 0; c < MaxClasses; c++) last_len[c] = 0;
    for (int i = 0; i < exp_cnt[g] && g_top[g] != 31; i++) begin
      last_len[cut_cw[g_cut_base[g]+i]] = exp_len[g_cut_base[g]+i];
    end
    area = 0;
    for (int c = 0; c < ncls; c++) begin
      cw = (g_prog[g] == 1) ? 0 : c;
      for (int p = 0; p < last_len[cw] && (g_prog[g] == 0 || c == 0); p++) begin
        off = base + area + p;
        if (mem_byte(g, off) != expected_byte(g, cw, p)) begin
          fail($sformatf(
               "group %0d codeword %0d byte %0d at offset %0d: expected %0d, seen %0d",
               g,
               cw,
               p,
               off,
               expected_byte(
                   g, cw, p
               ),
               mem_byte(
                   g, off
               )
               ));
        end
      end
      if (g_prog[g] == 0) area += 4 * class_size[g_class_base[g]+c] + 64;
    end
    for (int i = 0; i < exp_cnt[g] && g_top[g] != 31; i++) begin
      int j = g_cut_base[g] + i;
      wordv = exp_len[j] | ((i == exp_cnt[g] - 1) << 31);
      for (int b = 0; b < 4; b++) begin
        off = base + areas_total(g) + 4 * cut_k[j] + b;
        if (mem_byte(g, off) != ((wordv >> (8 * b)) & 255)) begin
          fail($sformatf("group %0d table word %0d: expected %08x", g, cut_k[j], wordv));
        end
      end
    end
    for (int b = 0; b < 4; b++) begin
      off = base + areas_total(g) + 4 * 26 * ncls + b;
      if (mem_byte(g, off) != ((g_top[g] >> (8 * b)) & 255)) begin
        fail($sformatf("group %0d top word: expected top %0d", g, g_top[g]));
      end
    end
  endtask

  // every strobed byte of a beat belongs to one group's area or length table
  function automatic bit inside_group(mem_req_t rq, logic [31:0] strb);
    longint lo, hi, first, last;
    first = -1;
    for (int b = 0; b < 32; b++) begin
      if (strb[b]) begin
        if (first < 0) first = longint'(rq.offset) + b;
        last = longint'(rq.offset) + b;
      end
    end
    for (int g = 0; g < ng; g++) begin
      lo = longint'(g_group[g]) * (areas_total(g) + g_lt[g]);
      hi = lo + areas_total(g) + g_lt[g];
      if (g_ctx[g] == int'(rq.ctx) && g_slot[g] == int'(rq.slot) && first >= lo && last < hi) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic clear_state();
    next_g = 0;
    fill_state = 0;
    groups_done = 0;
    for (int l = 0; l < NumLanes; l++) begin
      lane_groups[l].delete();
      stub_groups[l].delete();
      op_pos[l] = 0;
      stub_state[l] = 0;
      bins_lane[l] = 0;
      busy_lane[l] = 0;
      cur_bins[l] = 0;
    end
    for (int g = 0; g < ng; g++) begin
      cut_pos[g]   = 0;
      trunc_k[g]   = -1;
      exp_cnt[g]   = g_cut_cnt[g];
      over_area[g] = 1'b0;
    end
    for (int l = 0; l < NumLanes; l++) trunc_wait[l] = 1'b0;
    for (int j = 0; j < cut_len.size(); j++) begin
      exp_len[j]  = cut_len[j];
      exp_rate[j] = cut_rate[j];
    end
    mem.delete();
    req_q.delete();
    data_q.delete();
    resp_due.delete();
    big_bins = 0;
    big_cycles = 0;
    chunks_all = 0;
    full_groups = 0;
    burst_beat = 0;
    bursts = 0;
    long_bursts = 0;
    beats = 0;
    done_cycles = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus, stubs and checks, all on the rising edge
  // ---------------------------------------------------------------------------

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail("watchdog: no completion within the cycle bound");

    if (!rst_ni) begin
      if (cycle > 1 && (bank_free_o != '0 || bank_ready_ready_o || mq_byte_ready_o != '0 ||
          mq_len_ready_o != '0 || cut_valid_o || done_valid_o || wr_req_valid_o ||
          wr_data_valid_o || mq_op_valid_o != '0)) begin
        fail("a port is ready or valid in reset");
      end
      seen_byte.delete();
      seen_len.delete();
      node_valid_i <= '0;
      bank_ready_valid_i <= 1'b0;
      sb_valid <= '0;
      sl_valid <= '0;
      sf_done <= '0;
      wr_done_i <= 1'b0;
    end else begin
      // coder op monitor and mqc stub
      for (int l = 0; l < NumLanes; l++) begin
        if (mq_op_valid_o[l] && mq_op_ready_i[l]) begin
          automatic int g, j, jj;
          automatic bit group_end, matched;
          if (lane_groups[l].size() == 0) fail($sformatf("lane %0d: op with no group", l));
          g = lane_groups[l][0];
          j = g_op_base[g] + op_pos[l];
          group_end = 1'b0;
          matched = 1'b0;
          if (op_pos[l] >= g_op_cnt[g]) fail($sformatf("lane %0d group %0d: extra op", l, g));

          // with the real coder a full area may end the group early, with a
          // cutoff that closes the current chunk and then the flush
          if (mqc_mode && trunc_wait[l]) begin
            if (mq_op_o[l].op != MQ_FLUSH || int'(mq_op_o[l].chunk) != trunc_k[g]) begin
              fail($sformatf("lane %0d group %0d: flush expected after the early cutoff", l, g));
            end
            trunc_wait[l] = 1'b0;
            matched = 1'b1;
            group_end = 1'b1;
          end else if (mqc_mode && mq_op_o[l].op == MQ_FLUSH && op_kind[j] != 3 && op_pos[l] > 0 &&
                       op_kind[j-1] == 2 && int'(mq_op_o[l].chunk) == op_chunk[j-1]) begin
            trunc_k[g] = op_chunk[j-1];
            matched = 1'b1;
            group_end = 1'b1;
          end else if (mqc_mode && mq_op_o[l].op == MQ_CUT && op_kind[j] != 2) begin
            jj = j;
            while (op_kind[jj] != 2) jj++;
            if (int'(mq_op_o[l].chunk) == op_chunk[jj] && int'(mq_op_o[l].cw) == op_cw[jj]) begin
              trunc_k[g] = op_chunk[jj];
              trunc_wait[l] = 1'b1;
              matched = 1'b1;
            end
          end
          if (!matched && (int'(mq_op_o[l].op) != op_kind[j] || int'(mq_op_o[l].cw) != op_cw[j] ||
              int'(mq_op_o[l].cx) != op_cx[j] || int'(mq_op_o[l].bin) != op_bin[j] ||
              int'(mq_op_o[l].chunk) != op_chunk[j])) begin
            fail($sformatf(
                 "lane %0d group %0d (NB %0d Ls %0d Lxy %0d) op %0d: expected op %0d cw %0d cx %0d bin %0d chunk %0d, seen op %0d cw %0d cx %0d bin %0d chunk %0d",
                 l,
                 g,
                 g_nbm1[g] + 1,
                 g_ls[g],
                 g_lxy[g],
                 op_pos[l],
                 op_kind[j],
                 op_cw[j],
                 op_cx[j],
                 op_bin[j],
                 op_chunk[j],
                 mq_op_o[l].op,
                 mq_op_o[l].cw,
                 mq_op_o[l].cx,
                 mq_op_o[l].bin,
                 mq_op_o[l].chunk
                 ));
          end
          op_pos[l]++;
          if (op_pos[l] == g_op_cnt[g]) group_end = 1'b1;

          if (mq_op_o[l].op == MQ_START) begin
            start_cycle[l] = cycle;
            mq_group[l] = g;
            cur_bins[l] = 0;
          end
          if (mq_op_o[l].op == MQ_BIN) cur_bins[l]++;
          if (mq_op_o[l].op == MQ_CUT) chunks_all++;
          if (mq_op_o[l].op == MQ_FLUSH) begin
            bins_lane[l] += cur_bins[l];
            busy_lane[l] += cycle - start_cycle[l] + 1;
            if (cur_bins[l] >= 20000) begin
              big_bins += cur_bins[l];
              big_cycles += cycle - start_cycle[l] + 1;
            end
          end
          if (group_end) begin
            void'(lane_groups[l].pop_front());
            op_pos[l] = 0;
            if (!mqc_mode) stub_groups[l].push_back(g);
          end
        end
        so_ready[l] <= backpressure ? ($urandom % 4 != 0) : 1'b1;

        // stub: bytes of every codeword, then lengths, then flush done
        sf_done[l]  <= 1'b0;
        if (sb_valid[l] && mq_byte_ready_o[l] && !mqc_mode) begin
          stub_sent[l][sb_data[l].cw]++;
          sb_valid[l] <= 1'b0;
        end
        if (sl_valid[l] && mq_len_ready_o[l] && !mqc_mode) begin
          stub_cut[l]++;
          sl_valid[l] <= 1'b0;
        end
        if (stub_state[l] == 0 && stub_groups[l].size() != 0) begin
          automatic int g = stub_groups[l][0];
          for (int c = 0; c < MaxClasses; c++) begin
            stub_sent[l][c]  = 0;
            stub_total[l][c] = 0;
          end
          for (int i = 0; i < g_cut_cnt[g] && g_top[g] != 31; i++) begin
            automatic int j = g_cut_base[g] + i;
            stub_total[l][cut_cw[j]] = cut_len[j];
          end
          stub_cut[l]   = 0;
          stub_state[l] = (g_top[g] == 31) ? 3 : 1;
        end else if (stub_state[l] == 1) begin
          if (!(sb_valid[l] && !mq_byte_ready_o[l])) begin
            automatic int c, pick;
            pick = -1;
            c = $urandom % MaxClasses;
            for (int i = 0; i < MaxClasses; i++) begin
              if (pick < 0 && stub_sent[l][(c+i)%MaxClasses] < stub_total[l][(c+i)%MaxClasses])
                pick = (c + i) % MaxClasses;
            end
            if (pick < 0) begin
              sb_valid[l] <= 1'b0;
              stub_state[l] = 2;
            end else if ($urandom % 3 != 0) begin
              sb_valid[l] <= 1'b1;
              sb_data[l].cw <= ClassW'(pick);
              sb_data[l].pos <= CwLenW'(stub_sent[l][pick]);
              sb_data[l].data <= stub_byte(stub_groups[l][0], pick, stub_sent[l][pick]);
            end else begin
              sb_valid[l] <= 1'b0;
            end
          end
        end else if (stub_state[l] == 2) begin
          automatic int g = stub_groups[l][0];
          if (stub_cut[l] == g_cut_cnt[g] || g_hollow[g]) begin
            sl_valid[l] <= 1'b0;
            stub_state[l] = 3;
          end else if (!(sl_valid[l] && !mq_len_ready_o[l]) && $urandom % 2 == 0 &&
                       !(sl_valid[l])) begin
            automatic int j = g_cut_base[g] + stub_cut[l];
            sl_valid[l] <= 1'b1;
            sl_data[l].cw <= ClassW'(cut_cw[j]);
            sl_data[l].chunk <= ChunkW'(cut_k[j]);
            sl_data[l].len <= CwLenW'(cut_len[j]);
          end
        end else if (stub_state[l] == 3) begin
          if (g_top[stub_groups[l][0]] != 31) sf_done[l] <= 1'b1;
          void'(stub_groups[l].pop_front());
          stub_state[l] = 0;
        end
      end

      // lengths and bytes of the real coder
      for (int l = 0; l < NumLanes; l++) begin
        if (mqc_mode && mq_byte_valid_i[l] && mq_byte_ready_o[l]) begin
          seen_byte[byte_key(mq_group[l], mq_byte_i[l].cw, mq_byte_i[l].pos)] = mq_byte_i[l].data;
          if (int'(mq_byte_i[l].pos) >= area_of(mq_group[l], mq_byte_i[l].cw)) begin
            over_area[mq_group[l]] = 1'b1;
          end
        end
        if (mqc_mode && mq_len_valid_i[l] && mq_len_ready_o[l]) begin
          automatic int g = mq_group[l];
          if (int'(mq_len_i[l].chunk) >= g_cut_cnt[g] || g_hollow[g]) begin
            fail($sformatf(
                 "lane %0d group %0d: length of chunk %0d past the last cutoff",
                 l,
                 g,
                 mq_len_i[l].chunk
                 ));
          end
          seen_len[longint'(g_cut_base[g]+mq_len_i[l].chunk)] = mq_len_i[l].len;
        end
      end

      // bank fill and ready
      node_valid_i <= '0;
      if (bank_ready_valid_i && bank_ready_ready_o) begin
        bank_ready_valid_i <= 1'b0;
        if (g_top[fill_g] != 31) lane_groups[g_lane[fill_g]].push_back(fill_g);
        fill_state = 0;
      end else if (fill_state == 0 && next_g < ng && bank_free_o[g_lane[next_g]] &&
                   !bank_ready_valid_i) begin
        fill_g = next_g;
        next_g++;
        fill_addr  = 0;
        fill_state = 1;
      end
      if (fill_state == 1) begin
        if (backpressure && ($urandom % 5 == 0)) begin
          node_valid_i <= '0;
        end else begin
          automatic int b = g_node_base[fill_g] + fill_addr;
          node_valid_i <= 2'b11;
          node_lane_i  <= LaneW'(g_lane[fill_g]);
          for (int h = 0; h < 2; h++) begin
            node_i[h].addr <= GaddrW'(fill_addr + h);
            node_i[h].sign <= n_sign[b+h][0];
            node_i[h].mag  <= MagW'(n_mag[b+h]);
            node_i[h].dnb  <= NbitsW'(n_dnb[b+h]);
            node_i[h].gnb  <= NbitsW'(n_gnb[b+h]);
          end
          fill_addr += 2;
          if (fill_addr == 64 * (g_nbm1[fill_g] + 1)) fill_state = 2;
        end
      end else if (fill_state == 2) begin
        automatic int g = fill_g;
        bank_ready_valid_i <= 1'b1;
        bank_ready_i <= '0;
        bank_ready_i.top <= BitplaneW'(g_top[g]);
        bank_ready_i.job.ctx <= CtxW'(g_ctx[g]);
        bank_ready_i.job.epoch <= EpochW'(g_epoch[g]);
        bank_ready_i.job.slot <= SlotW'(g_slot[g]);
        bank_ready_i.job.group <= GroupW'(g_group[g]);
        bank_ready_i.job.rows <= 4'd8;
        bank_ready_i.job.bin_cap <= BinCountW'(g_cap[g]);
        bank_ready_i.job.lossless <= g_lossless[g][0];
        bank_ready_i.job.filter <= filter_e'(g_filter[g][0]);
        bank_ready_i.job.nb_m1 <= 8'(g_nbm1[g]);
        bank_ready_i.job.ls <= LsW'(g_ls[g]);
        bank_ready_i.job.lxy <= LxyW'(g_lxy[g]);
        bank_ready_i.job.prog <= prog_e'(g_prog[g][0]);
        bank_ready_i.job.layers_m1 <= LayerW'(3);
        bank_ready_i.job.lane <= LaneW'(g_lane[g]);
        fill_state = 3;
      end

      // cutoffs
      cut_ready_i <= backpressure ? ($urandom % 3 != 0) : 1'b1;
      if (cut_valid_o && cut_ready_i) begin
        automatic int g, j;
        automatic bit partial, last;
        g = find_group(cut_o.ctx, cut_o.slot, cut_o.group);
        if (g < 0) fail($sformatf("cutoff of unknown group %0d", cut_o.group));
        if (cut_pos[g] == 0) compute_rates(g);
        if (cut_pos[g] >= exp_cnt[g]) fail($sformatf("group %0d: extra cutoff", g));
        j = g_cut_base[g] + cut_pos[g];
        last = (g_top[g] == 31) ? 1'b1 : (cut_pos[g] == exp_cnt[g] - 1);
        // the chunk cut short by a full area has the distortion of its coded bins only
        partial = mqc_mode && (cut_k[j] == trunc_k[g]);
        if (int'(cut_o.chunk) != cut_k[j] || int'(cut_o.rate) != exp_rate[j] ||
            (!partial && cut_o.distortion != cut_dist[j]) || cut_o.last != last ||
            int'(cut_o.top) != g_top[g] || int'(cut_o.empty) != (g_top[g] == 31) ||
            int'(cut_o.epoch) != g_epoch[g]) begin
          fail($sformatf(
               "group %0d cutoff %0d: expected chunk %0d rate %0d dist %0d last %0d top %0d, seen chunk %0d rate %0d dist %0d last %0d top %0d empty %0d",
               g,
               cut_pos[g],
               cut_k[j],
               exp_rate[j],
               cut_dist[j],
               last,
               g_top[g],
               cut_o.chunk,
               cut_o.rate,
               cut_o.distortion,
               cut_o.last,
               cut_o.top,
               cut_o.empty
               ));
        end
        cut_pos[g]++;
      end

      // done records
      done_ready_i <= backpressure ? ($urandom % 2 == 0) : 1'b1;
      if (done_valid_o && done_ready_i) begin
        automatic int g;
        automatic bit full;
        g = find_group(done_o.ctx, done_o.slot, done_o.group);
        if (g < 0) fail($sformatf("done of unknown group %0d", done_o.group));
        full = mqc_mode && (over_area[g] || exp_cnt[g] < g_cut_cnt[g]);
        if (int'(done_o.lane) != g_lane[g] || int'(done_o.epoch) != g_epoch[g] ||
            done_o.area_full != full) begin
          fail($sformatf(
               "group %0d done record: lane %0d epoch %0d area_full %0d, expected %0d",
               g,
               done_o.lane,
               done_o.epoch,
               done_o.area_full,
               full
               ));
        end
        if (cut_pos[g] != exp_cnt[g]) begin
          fail($sformatf("group %0d done after %0d of %0d cutoffs", g, cut_pos[g], exp_cnt[g]));
        end
        check_store(g);
        if (done_o.area_full) full_groups++;
        done_cycles += done_o.cycles;
        g_done_at[g] = cycle;
        g_cycles[g] = longint'(done_o.cycles);
        groups_done++;
      end

      // coded store memory
      wr_req_ready_i  <= backpressure ? ($urandom % 3 != 0) : 1'b1;
      wr_data_ready_i <= backpressure ? ($urandom % 3 != 0) : 1'b1;
      if (wr_req_valid_o && wr_req_ready_i) begin
        automatic int n = int'(wr_req_o.beats_m1) + 1;
        automatic int align = (n > 4) ? 256 : (n > 2) ? 128 : (n > 1) ? 64 : 32;
        if (wr_req_o.store != STORE_CODED || (wr_req_o.offset % align) != 0) begin
          fail($sformatf(
               "bad write request: offset %0d, %0d beats, store %0d",
               wr_req_o.offset,
               n,
               wr_req_o.store
               ));
        end
        req_q.push_back(wr_req_o);
        bursts++;
        if (n > 1) long_bursts++;
      end
      if (wr_data_valid_o && wr_data_ready_i) data_q.push_back(wr_data_o);
      while (req_q.size() != 0 && data_q.size() != 0) begin
        automatic mem_req_t   rq;
        automatic mem_wdata_t wd;
        automatic longint     off;
        rq  = req_q[0];
        wd  = data_q.pop_front();
        off = longint'(rq.offset) + 32 * burst_beat;
        beats++;
        if (wd.last != (burst_beat == int'(rq.beats_m1))) begin
          fail($sformatf(
               "write burst at %0d: last on beat %0d of %0d", rq.offset, burst_beat, rq.beats_m1 + 1
               ));
        end
        rq.offset = OffsetW'(off);
        if (!inside_group(rq, wd.strb)) begin
          fail($sformatf(
               "write at offset %0d strobes %08x outside every group's coded area", off, wd.strb));
        end
        for (int b = 0; b < 32; b++) begin
          if (wd.strb[b]) mem[mem_key(rq.ctx, rq.slot, off+b)] = wd.data[8*b+:8];
        end
        if (wd.last) begin
          void'(req_q.pop_front());
          burst_beat = 0;
          resp_due.push_back(cycle + 2 + ($urandom % 20));
        end else begin
          burst_beat++;
        end
      end
      wr_done_i <= 1'b0;
      if (resp_due.size() != 0 && resp_due[0] <= cycle) begin
        void'(resp_due.pop_front());
        wr_done_i <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases: reset in mid-traffic, full run with backpressure, throughput run
  // ---------------------------------------------------------------------------

  initial begin
    string dir;
    int seed;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(dir);
    cut_pos = new[ng];
    trunc_k = new[ng];
    exp_cnt = new[ng];
    over_area = new[ng];
    cycle = 0;
    wr_err_i = 1'b0;
    node_lane_i = '0;
    node_i = '0;
    bank_ready_i = '0;
    sb_data = '0;
    sl_data = '0;
    so_ready = '0;
    mqc_mode = 1'b0;
    cut_ready_i = 1'b0;
    done_ready_i = 1'b0;
    wr_req_ready_i = 1'b0;
    wr_data_ready_i = 1'b0;

    for (phase = 0; phase < NumPhases; phase++) begin
      @(posedge clk_i);
      rst_ni <= 1'b0;
      backpressure = (phase == 0) || (phase == 1) || (phase == 3);
      mqc_mode = (phase >= 3);
      first_g = 0;
      if (phase == 4) begin
        first_g = stream_first;
        for (int g = first_g; g < ng; g++) g_lane[g] = 0;
      end
      repeat (4) @(posedge clk_i);
      clear_state();
      if (phase == 0) begin
        rst_ni <= 1'b1;
      end else begin
        // first node pair taken on the first edge at which the lane is free
        @(negedge clk_i);
        rst_ni = 1'b1;
        @(negedge clk_i);
        if (!bank_free_o[g_lane[first_g]]) fail("lane not free in the first cycle after reset");
        node_valid_i = 2'b11;
        node_lane_i  = LaneW'(g_lane[first_g]);
        for (int h = 0; h < 2; h++) begin
          automatic int b = g_node_base[first_g] + h;
          node_i[h].addr = GaddrW'(h);
          node_i[h].sign = n_sign[b][0];
          node_i[h].mag  = MagW'(n_mag[b]);
          node_i[h].dnb  = NbitsW'(n_dnb[b]);
          node_i[h].gnb  = NbitsW'(n_gnb[b]);
        end
        fill_g = first_g;
        next_g = first_g + 1;
        fill_addr = 2;
        fill_state = (fill_addr == 64 * (g_nbm1[first_g] + 1)) ? 2 : 1;
      end
      if (phase == 0) begin
        // reset again while lanes are busy
        repeat (3000 + $urandom % 2000) @(posedge clk_i);
        $display("phase 0: reset after %0d groups sent", next_g);
        continue;
      end
      wait (groups_done == ng - first_g);
      @(posedge clk_i);
      if (phase == 4) begin
        // one lane fed back to back, measured between the first and last done
        // records of each band count
        $display("phase 4, ith_mqc in the loop, groups back to back on lane 0, cap 2.0 bins a coefficient");
        foreach (stream_bands[i]) begin
          int n;
          longint first_done, last_done, hold;
          n = 0;
          first_done = 0;
          last_done = 0;
          hold = 0;
          for (int g = first_g; g < ng; g++) begin
            if (g_nbm1[g] + 1 != stream_bands[i]) continue;
            if (n == 0 || g_done_at[g] < first_done) first_done = g_done_at[g];
            if (n == 0 || g_done_at[g] > last_done) last_done = g_done_at[g];
            hold += g_cycles[g];
            n++;
          end
          if (n < 2 || last_done == first_done) begin
            fail($sformatf("one lane back to back, NB %0d: fewer than two groups", stream_bands[i]));
          end else begin
            $display(
                "one lane back to back, NB %0d: %0d groups, %0.0f reported cycles a group, a group every %0.0f clocks, %0.2f groups per 1,000 clocks",
                stream_bands[i], n, real'(hold) / real'(n),
                real'(last_done - first_done) / real'(n - 1),
                1000.0 * real'(n - 1) / real'(last_done - first_done));
          end
        end
      end else if (phase >= 2) begin
        longint b, c;
        b = 0;
        c = 0;
        for (int l = 0; l < NumLanes; l++) begin
          b += bins_lane[l];
          c += busy_lane[l];
        end
        $display("phase %0d, %s", phase, mqc_mode ? "ith_mqc in the loop" : "stub coder");
        $display("throughput: %0d bins and %0d chunks in %0d lane cycles, %0.3f cycles per bin", b,
                 chunks_all, c, real'(c) / real'(b));
        $display("throughput: %0.2f cycles per chunk beyond one per bin",
                 real'(c - b) / real'(chunks_all));
        $display("groups ended by a full codeword area: %0d", full_groups);
        $display("coded store: %0d beats in %0d bursts, %0d of them longer than one beat", beats,
                 bursts, long_bursts);
        $display("per group: %0.1f lane cycles outside coding (setup, lengths, report, writes)",
                 real'(done_cycles - c) / real'(ng));
        $display("throughput, groups of 20000 bins or more: %0d bins, %0.3f cycles per bin",
                 big_bins, real'(big_cycles) / real'(big_bins));
      end else begin
        $display("phase %0d: %0d groups checked", phase, ng);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
