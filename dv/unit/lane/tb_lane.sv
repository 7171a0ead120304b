// Lane bench: treeprep, bpc and eight mqc against the reference model.

module tb_lane;
  import ith_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned MaxJobs = 96;
  localparam int unsigned CoefBeats = 1 << 15;
  localparam int unsigned MaxReports = 3;
  localparam int unsigned ReadLatency = 40;
  localparam longint HangCycles = 300_000;
  localparam longint Watchdog = 20_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Units, wired as in the core
  // ---------------------------------------------------------------------------

  logic prep_job_valid, prep_job_ready;
  lane_job_t prep_job;
  logic rd_req_valid, rd_req_ready, rd_data_valid;
  mem_req_t rd_req;
  mem_rdata_t rd_data;

  logic [1:0] node_valid;
  node_t [1:0] node;
  logic [LaneW-1:0] node_lane;
  logic bank_ready_valid, bank_ready_ready;
  bank_ready_t bank_ready;
  logic [NumLanes-1:0] bank_free;

  logic [NumLanes-1:0] mq_op_valid, mq_op_ready;
  mq_op_t [NumLanes-1:0] mq_op;
  logic [NumLanes-1:0] mq_byte_valid, mq_byte_ready;
  mq_byte_t [NumLanes-1:0] mq_byte;
  logic [NumLanes-1:0] mq_len_valid, mq_len_ready;
  mq_len_t [NumLanes-1:0] mq_len;
  logic [NumLanes-1:0] mq_flush_done;

  logic wr_req_valid, wr_req_ready, wr_data_valid, wr_data_ready, wr_done, wr_err;
  mem_req_t   wr_req;
  mem_wdata_t wr_data;
  logic cut_valid, cut_ready;
  cutoff_t cut;
  logic lane_done_valid, lane_done_ready;
  lane_done_t lane_done;

  ith_treeprep #(
      .NumCtx(NumCtx)
  ) u_treeprep (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_valid_i       (prep_job_valid),
      .job_ready_o       (prep_job_ready),
      .job_i             (prep_job),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_data_valid_i   (rd_data_valid),
      .rd_data_i         (rd_data),
      .node_valid_o      (node_valid),
      .node_o            (node),
      .node_lane_o       (node_lane),
      .bank_ready_valid_o(bank_ready_valid),
      .bank_ready_ready_i(bank_ready_ready),
      .bank_ready_o      (bank_ready),
      .bank_free_i       (bank_free)
  );

  ith_bpc #(
      .NumCtx(NumCtx)
  ) u_bpc (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .node_valid_i      (node_valid),
      .node_i            (node),
      .node_lane_i       (node_lane),
      .bank_ready_valid_i(bank_ready_valid),
      .bank_ready_ready_o(bank_ready_ready),
      .bank_ready_i      (bank_ready),
      .bank_free_o       (bank_free),
      .mq_op_valid_o     (mq_op_valid),
      .mq_op_ready_i     (mq_op_ready),
      .mq_op_o           (mq_op),
      .mq_byte_valid_i   (mq_byte_valid),
      .mq_byte_ready_o   (mq_byte_ready),
      .mq_byte_i         (mq_byte),
      .mq_len_valid_i    (mq_len_valid),
      .mq_len_ready_o    (mq_len_ready),
      .mq_len_i          (mq_len),
      .mq_flush_done_i   (mq_flush_done),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_data_valid_o   (wr_data_valid),
      .wr_data_ready_i   (wr_data_ready),
      .wr_data_o         (wr_data),
      .wr_done_i         (wr_done),
      .wr_err_i          (wr_err),
      .cut_valid_o       (cut_valid),
      .cut_ready_i       (cut_ready),
      .cut_o             (cut),
      .done_valid_o      (lane_done_valid),
      .done_ready_i      (lane_done_ready),
      .done_o            (lane_done)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_mqc
    ith_mqc #(
        .NumCw(MaxClasses)
    ) u_mqc (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .op_valid_i  (mq_op_valid[lane]),
        .op_ready_o  (mq_op_ready[lane]),
        .op_i        (mq_op[lane]),
        .byte_valid_o(mq_byte_valid[lane]),
        .byte_ready_i(mq_byte_ready[lane]),
        .byte_o      (mq_byte[lane]),
        .len_valid_o (mq_len_valid[lane]),
        .len_ready_i (mq_len_ready[lane]),
        .len_o       (mq_len[lane]),
        .flush_done_o(mq_flush_done[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  int num_jobs;
  string job_name[MaxJobs];
  int job_batch[MaxJobs], job_ctx[MaxJobs], job_epoch[MaxJobs], job_slot[MaxJobs];
  int job_group[MaxJobs], job_rows[MaxJobs], job_cap[MaxJobs], job_lossless[MaxJobs];
  int job_filter[MaxJobs], job_bands[MaxJobs], job_ls[MaxJobs], job_lxy[MaxJobs];
  int job_quality[MaxJobs], job_layers_m1[MaxJobs], job_top[MaxJobs], job_classes[MaxJobs];
  int job_stride[MaxJobs], job_table[MaxJobs], job_top_word[MaxJobs], job_cuts[MaxJobs];
  int job_bins[MaxJobs];
  int job_area_full[MaxJobs], job_ops[MaxJobs], job_codewords[MaxJobs];
  int area_base[MaxJobs][MaxClasses], final_length[MaxJobs][MaxClasses];
  int word_size[MaxJobs][MaxClasses], word_first[MaxJobs][MaxClasses];
  int coef_first[MaxJobs], cut_first[MaxJobs], op_first[MaxJobs];

  logic [AxiDataW-1:0] coef_mem[CoefBeats];
  int cut_chunk[$], cut_last[$], cut_len[$], cut_cw[$];
  longint unsigned cut_rate[$], cut_dist[$];
  byte unsigned word_byte[$];
  int unsigned  op_code  [$];
  string dir, check_script;

  task automatic load_vectors();
    int fd, code, beats, value;
    int ints[24];
    longint unsigned rate, distortion;
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: no jobs.txt in %s", dir);
    code = $fscanf(fd, "%d", num_jobs);
    if (num_jobs > MaxJobs) $fatal(1, "TEST FAILED: %0d jobs, room for %0d", num_jobs, MaxJobs);
    beats = 0;
    for (int j = 0; j < num_jobs; j++) begin
      code = $fscanf(fd, "%s", job_name[j]);
      for (int i = 0; i < 24; i++) code = $fscanf(fd, "%d", ints[i]);
      {job_batch[j], job_ctx[j], job_epoch[j], job_slot[j], job_group[j], job_rows[j]} = {
        ints[0], ints[1], ints[2], ints[3], ints[4], ints[5]
      };
      {job_cap[j], job_lossless[j], job_filter[j], job_bands[j], job_ls[j], job_lxy[j]} = {
        ints[6], ints[7], ints[8], ints[9], ints[10], ints[11]
      };
      {job_quality[j], job_layers_m1[j], job_top[j], job_classes[j], job_stride[j]} = {
        ints[12], ints[13], ints[14], ints[15], ints[16]
      };
      {job_table[j], job_top_word[j], job_cuts[j], job_bins[j]} = {
        ints[17], ints[18], ints[19], ints[20]
      };
      {job_area_full[j], job_ops[j], job_codewords[j]} = {ints[21], ints[22], ints[23]};
      for (int c = 0; c < job_codewords[j]; c++) code = $fscanf(fd, "%d", area_base[j][c]);
      for (int c = 0; c < job_codewords[j]; c++) code = $fscanf(fd, "%d", final_length[j][c]);
      for (int c = 0; c < job_codewords[j]; c++) code = $fscanf(fd, "%d", word_size[j][c]);
      coef_first[j] = beats;
      beats += 8 * job_bands[j];
    end
    $fclose(fd);
    if (beats > CoefBeats) $fatal(1, "TEST FAILED: %0d coefficient beats", beats);
    $readmemh({dir, "/coef.hex"}, coef_mem);

    fd = $fopen({dir, "/cuts.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      cut_first[j] = cut_chunk.size();
      for (int i = 0; i < job_cuts[j]; i++) begin
        int chunk, last, length, cw;
        code = $fscanf(fd, "%d %d %h %d %d %d", chunk, rate, distortion, last, length, cw);
        cut_chunk.push_back(chunk);
        cut_rate.push_back(rate);
        cut_dist.push_back(distortion);
        cut_last.push_back(last);
        cut_len.push_back(length);
        cut_cw.push_back(cw);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/bytes.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      for (int c = 0; c < job_codewords[j]; c++) begin
        word_first[j][c] = word_byte.size();
        for (int p = 0; p < word_size[j][c]; p++) begin
          code = $fscanf(fd, "%h", value);
          word_byte.push_back(byte'(value));
        end
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/ops.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      op_first[j] = op_code.size();
      for (int i = 0; i < job_ops[j]; i++) begin
        code = $fscanf(fd, "%h", value);
        op_code.push_back(value);
      end
    end
    $fclose(fd);

    fd   = $fopen({dir, "/checker.txt"}, "r");
    code = $fscanf(fd, "%s", check_script);
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  longint cycle, last_progress;
  bit backpressure, hung, shared_rda;
  int dispatch_queue[$];
  int offered_job;
  bit job_taken;
  int ready_run;
  logic [NumLanes-1:0] free_seen;
  bit lane_reserved[NumLanes];
  int lane_pointer;

  int job_lane[MaxJobs];
  bit job_sent[MaxJobs], job_loaded[MaxJobs], job_finished[MaxJobs];
  bit op_bad[MaxJobs], byte_bad[MaxJobs];
  int cuts_seen[MaxJobs], bursts_open[MaxJobs];
  longint job_cycles[MaxJobs], job_done_at[MaxJobs];
  int budget_bands[3] = '{1, 8, 32};
  string rda_share[2] = '{"rda taking a cutoff every clock", "rda taking one cutoff in 8 clocks"};
  int budget_misses = 0;
  int global_fails, most_active;

  typedef struct {
    int job;
    int beat;
    int beats;
    longint due;
  } read_t;
  read_t reads[$];
  int read_beat;

  typedef struct {
    int job;
    longint due;
  } response_t;
  mem_req_t   write_reqs [$];
  mem_wdata_t write_beats[$];
  response_t  responses  [$];
  int write_pos, write_job;

  int lane_queue[NumLanes][$];
  int lane_job_now[NumLanes], lane_op_pos[NumLanes];
  bit lane_flushed[NumLanes];

  byte unsigned image[longint];
  byte unsigned coder_bytes[longint];
  longint unsigned coder_lengths[longint];

  function automatic longint image_key(int j, longint offset);
    return (longint'(j) << 32) | offset;
  endfunction

  function automatic string describe(int j);
    string coding, order;
    coding = job_lossless[j] ? "lossless 5/3" : "lossy 9/7";
    if (!job_lossless[j] && !job_filter[j]) coding = "lossy 5/3";
    order = "resolution";
    if (job_quality[j]) order = $sformatf("quality, %0d layers", job_layers_m1[j] + 1);
    return $sformatf(
        "job %0d %s (NB %0d Ls %0d Lxy %0d R %0d, %s, %s, rows %0d, cap %0d, group %0d, lane %0d)",
        j,
        job_name[j],
        job_bands[j],
        job_ls[j],
        job_lxy[j],
        job_classes[j],
        coding,
        order,
        job_rows[j],
        job_cap[j],
        job_group[j],
        job_lane[j]
    );
  endfunction

  // checks, each reported once per group with a count
  typedef enum int {
    CheckLoad,
    CheckTop,
    CheckChunk,
    CheckRate,
    CheckDistortion,
    CheckCoderOps,
    CheckCoderBytes,
    CheckCoderLengths,
    CheckWrites,
    CheckStoreBytes,
    CheckTable,
    CheckDone,
    NumChecks
  } check_e;
  string check_name[NumChecks] = '{
      "coefficient read",
      "top bitplane",
      "cutoff chunk",
      "cutoff rate",
      "cutoff distortion",
      "coder ops",
      "coder bytes",
      "coder lengths",
      "coded-store writes",
      "coded-store bytes",
      "length table",
      "done record"
  };
  int fails[MaxJobs][NumChecks];

  function automatic int fail_count(int j);
    int total = 0;
    for (int c = 0; c < NumChecks; c++) total += fails[j][c];
    return total;
  endfunction

  task automatic report(int j, check_e check, string what);
    if (fails[j][check]++ == 0)
      $display("MISMATCH %s, %s: %s", describe(j), check_name[check], what);
  endtask

  task automatic report_global(string what);
    global_fails++;
    if (global_fails <= MaxReports) $display("MISMATCH %s (cycle %0d)", what, cycle);
  endtask

  function automatic int find_job(int ctx, int slot, int group, int epoch);
    for (int j = 0; j < num_jobs; j++) begin
      if (job_loaded[j] && !job_finished[j] && job_ctx[j] == ctx && job_slot[j] == slot &&
          job_group[j] == group && job_epoch[j] == epoch)
        return j;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs, driven after the falling edge
  // ---------------------------------------------------------------------------

  task automatic drive_job();
    int lane;
    if (job_taken) begin
      job_taken = 1'b0;
      prep_job_valid = 1'b0;
      ready_run = 0;
    end
    if (prep_job_valid || dispatch_queue.size() == 0 || ready_run < 2) return;
    lane = -1;
    for (int i = 0; i < NumLanes; i++) begin
      int l = (lane_pointer + i) % NumLanes;
      if (lane < 0 && free_seen[l] && !lane_reserved[l]) lane = l;
    end
    // the back-to-back groups all go to lane 0
    if (job_batch[dispatch_queue[0]] >= 3) lane = (free_seen[0] && !lane_reserved[0]) ? 0 : -1;
    if (lane < 0) return;
    offered_job = dispatch_queue.pop_front();
    lane_pointer = (lane + 1) % NumLanes;
    job_lane[offered_job] = lane;
    prep_job = '0;
    prep_job.ctx = CtxW'(job_ctx[offered_job]);
    prep_job.epoch = EpochW'(job_epoch[offered_job]);
    prep_job.slot = SlotW'(job_slot[offered_job]);
    prep_job.group = GroupW'(job_group[offered_job]);
    prep_job.rows = 4'(job_rows[offered_job]);
    prep_job.bin_cap = BinCountW'(job_cap[offered_job]);
    prep_job.lossless = job_lossless[offered_job][0];
    prep_job.filter = filter_e'(job_filter[offered_job][0]);
    prep_job.nb_m1 = 8'(job_bands[offered_job] - 1);
    prep_job.ls = LsW'(job_ls[offered_job]);
    prep_job.lxy = LxyW'(job_lxy[offered_job]);
    prep_job.prog = prog_e'(job_quality[offered_job][0]);
    prep_job.layers_m1 = LayerW'(job_layers_m1[offered_job]);
    prep_job.lane = LaneW'(lane);
    prep_job_valid = 1'b1;
  endtask

  task automatic drive_memory();
    rd_req_ready = !backpressure || ($urandom_range(0, 3) != 0);
    rd_data_valid = 1'b0;
    rd_data = '0;
    if (reads.size() != 0 && reads[0].due <= cycle && (!backpressure || $urandom_range(
            0, 4
        ) != 0)) begin
      rd_data_valid = 1'b1;
      rd_data.data  = (reads[0].job >= 0) ? coef_mem[reads[0].beat+read_beat] : '0;
      rd_data.last  = (read_beat == reads[0].beats - 1);
      read_beat++;
      if (read_beat == reads[0].beats) begin
        read_beat = 0;
        void'(reads.pop_front());
      end
      last_progress = cycle;
    end

    wr_req_ready = !backpressure || ($urandom_range(0, 3) != 0);
    wr_data_ready = !backpressure || ($urandom_range(0, 3) != 0);
    wr_err = 1'b0;
    wr_done = 1'b0;
    if (responses.size() != 0 && responses[0].due <= cycle) begin
      wr_done = 1'b1;
      if (responses[0].job >= 0) bursts_open[responses[0].job]--;
      void'(responses.pop_front());
    end

    cut_ready = !backpressure || ($urandom_range(0, 2) != 0);
    if (shared_rda) cut_ready = (cycle % 8 == 0);
    lane_done_ready = !backpressure || ($urandom_range(0, 2) != 0);
  endtask

  // ---------------------------------------------------------------------------
  // Outputs, sampled before the rising edge
  // ---------------------------------------------------------------------------

  task automatic take_read();
    int j;
    longint base;
    j = -1;
    for (int k = 0; k < num_jobs; k++) begin
      base = longint'(job_group[k]) * 256 * job_bands[k];
      if (job_sent[k] && !job_loaded[k] && job_ctx[k] == int'(rd_req.ctx) &&
          job_slot[k] == int'(rd_req.slot) && longint'(rd_req.offset) >= base &&
          longint'(rd_req.offset) < base + 256 * job_bands[k])
        j = k;
    end
    if (j < 0) begin
      report_global($sformatf(
                    "coefficient read of no loading group: ctx %0d slot %0d offset %0d",
                    rd_req.ctx,
                    rd_req.slot,
                    rd_req.offset
                    ));
    end else if (rd_req.store != STORE_COEF || rd_req.beats_m1 != 3'd7 || rd_req.offset[7:0] != 0) begin
      report(j, CheckLoad, $sformatf(
             "coefficient read: expected a 256-byte burst of the coefficient store, seen store %0d offset %0d beats %0d",
             rd_req.store,
             rd_req.offset,
             rd_req.beats_m1 + 1
             ));
    end
    reads.push_back('{job: j,
                    beat:
                    (
                    j < 0
                    ) ?
                    0
                    :
                    coef_first[j]
                    + int'(
                    (longint'(rd_req.offset) - longint'(job_group[j]) * 256 * job_bands[j]) / 32
                    ),
                    beats: int'(rd_req.beats_m1) + 1,
                    due: cycle + ReadLatency + $urandom_range(0, 20)});
  endtask

  task automatic take_bank_ready();
    int j, active;
    j = -1;
    for (int k = 0; k < num_jobs; k++) begin
      if (job_sent[k] && !job_loaded[k] && job_group[k] == int'(bank_ready.job.group) &&
          job_ctx[k] == int'(bank_ready.job.ctx) && job_slot[k] == int'(bank_ready.job.slot))
        j = k;
    end
    if (j < 0) begin
      report_global($sformatf("bank ready for no loading group: group %0d", bank_ready.job.group));
      return;
    end
    if (int'(bank_ready.top) != job_top[j])
      report(j, CheckTop, $sformatf(
             "top bitplane at bank ready: expected %0d, seen %0d", job_top[j], bank_ready.top));
    if (int'(bank_ready.job.lane) != job_lane[j] || int'(bank_ready.job.epoch) != job_epoch[j])
      report(j, CheckLoad, "bank ready does not carry the job's lane and epoch");
    job_loaded[j] = 1'b1;
    lane_reserved[job_lane[j]] = 1'b0;
    active = 0;
    for (int k = 0; k < num_jobs; k++) active += int'(job_loaded[k] && !job_finished[k]);
    if (active > most_active) most_active = active;
    lane_queue[job_lane[j]].push_back(j);
  endtask

  task automatic take_op(int l);
    int j, expected;
    int unsigned seen;
    mq_op_t op;
    op = mq_op[l];
    if (op.op == MQ_START) begin
      // a start per codeword of one group is tolerated
      if (lane_job_now[l] >= 0 && !lane_flushed[l] && lane_op_pos[l] == 0) return;
      while (lane_queue[l].size() != 0 && job_top[lane_queue[l][0]] == int'(TopEmpty))
      void'(lane_queue[l].pop_front());
      if (lane_queue[l].size() == 0) begin
        report_global($sformatf("lane %0d: coder start with no loaded group", l));
        lane_job_now[l] = -1;
        return;
      end
      lane_job_now[l] = lane_queue[l].pop_front();
      lane_op_pos[l]  = 0;
      lane_flushed[l] = 1'b0;
      return;
    end
    j = lane_job_now[l];
    if (j < 0) begin
      report_global($sformatf("lane %0d: coder op %0d outside a group", l, op.op));
      return;
    end
    if (op.op == MQ_FLUSH) begin
      if (lane_op_pos[l] != job_ops[j] && !op_bad[j]) begin
        op_bad[j] = 1'b1;
        report(j, CheckCoderOps, $sformatf(
               "flush after %0d of the model's %0d bin and cut ops", lane_op_pos[l], job_ops[j]));
      end
      lane_flushed[l] = 1'b1;
      return;
    end
    seen = (op.op == MQ_BIN) ?
        {op.op, op.cw, op.cx, op.bin, 10'd0} : {op.op, op.cw, 5'd0, 1'b0, op.chunk};
    if (!op_bad[j]) begin
      if (lane_op_pos[l] >= job_ops[j]) begin
        op_bad[j] = 1'b1;
        report(j, CheckCoderOps, $sformatf("op %0d past the model's %0d", lane_op_pos[l], job_ops[j]
               ));
      end else begin
        expected = op_code[op_first[j]+lane_op_pos[l]];
        if (expected[22:21] == 2'(MQ_BIN)) expected[9:0] = '0;
        if (seen != expected) begin
          op_bad[j] = 1'b1;
          report(j, CheckCoderOps, $sformatf(
                 "op %0d: expected %s cw %0d cx %0d bin %0d chunk %0d, seen %s cw %0d cx %0d bin %0d chunk %0d",
                 lane_op_pos[l],
                 expected[22:21] == 2'(MQ_BIN) ? "bin" : "cut",
                 expected[20:16],
                 expected[15:11],
                 expected[10],
                 expected[9:0],
                 op.op == MQ_BIN ? "bin" : "cut",
                 op.cw,
                 op.cx,
                 op.bin,
                 op.chunk
                 ));
        end
      end
    end
    lane_op_pos[l]++;
  endtask

  task automatic take_byte(int l);
    int j, cw, position, expected;
    j = lane_job_now[l];
    cw = int'(mq_byte[l].cw);
    position = int'(mq_byte[l].pos);
    if (j < 0) return;
    coder_bytes[image_key(j, (longint'(cw)<<24)|position)] = mq_byte[l].data;
    if (byte_bad[j]) return;
    if (cw >= job_codewords[j] || position >= word_size[j][cw]) begin
      byte_bad[j] = 1'b1;
      report(j, CheckCoderBytes, $sformatf(
             "byte of codeword %0d at %0d, past the model's codeword", cw, position));
      return;
    end
    expected = int'(word_byte[word_first[j][cw]+position]);
    if (int'(mq_byte[l].data) != expected) begin
      byte_bad[j] = 1'b1;
      report(j, CheckCoderBytes, $sformatf(
             "byte %0d of codeword %0d: expected %02x, seen %02x",
             position,
             cw,
             expected,
             mq_byte[l].data
             ));
    end
  endtask

  task automatic take_length(int l);
    int j, k;
    j = lane_job_now[l];
    if (j < 0) return;
    k = int'(mq_len[l].chunk);
    coder_lengths[image_key(j, k)] = longint'(mq_len[l].len);
    if (k >= job_cuts[j]) begin
      report(j, CheckCoderLengths, $sformatf(
             "length for chunk %0d, past the last cutoff %0d", k, job_cuts[j] - 1));
    end else if (int'(mq_len[l].cw) != cut_cw[cut_first[j]+k] ||
                 int'(mq_len[l].len) != cut_len[cut_first[j]+k]) begin
      report(j, CheckCoderLengths, $sformatf(
             "length of chunk %0d: expected codeword %0d length %0d, seen codeword %0d length %0d",
             k,
             cut_cw[cut_first[j]+k],
             cut_len[cut_first[j]+k],
             mq_len[l].cw,
             mq_len[l].len
             ));
    end
  endtask

  // A burst belongs to the group whose stride holds its first beat.
  task automatic apply_writes();
    mem_req_t   request;
    mem_wdata_t beat;
    longint offset, base, span;
    while (write_reqs.size() != 0 && write_beats.size() != 0) begin
      request = write_reqs[0];
      beat = write_beats.pop_front();
      offset = longint'(request.offset) + 32 * write_pos;
      if (write_pos == 0) begin
        write_job = -1;
        for (int k = 0; k < num_jobs; k++) begin
          base = longint'(job_group[k]) * job_stride[k];
          if (job_loaded[k] && !job_finished[k] && job_ctx[k] == int'(request.ctx) &&
              job_slot[k] == int'(request.slot) && offset >= base && offset < base + job_stride[k])
            write_job = k;
        end
        span = 32;
        while (span < 32 * (longint'(request.beats_m1) + 1)) span *= 2;
        if (write_job < 0) begin
          int owner = -1, owners = 0;
          for (int k = 0; k < num_jobs; k++) begin
            if (job_loaded[k] && !job_finished[k] && job_ctx[k] == int'(request.ctx) &&
                job_slot[k] == int'(request.slot)) begin
              owner = k;
              owners++;
            end
          end
          if (owners == 1)
            report(owner, CheckWrites, $sformatf(
                   "write at offset %0d, outside the group's bytes [%0d, %0d)",
                   request.offset,
                   longint'(job_group[owner]) * job_stride[owner],
                   longint'(job_group[owner] + 1) * job_stride[owner]
                   ));
          else
            report_global($sformatf(
                          "coded-store write outside every coding group: ctx %0d slot %0d offset %0d",
                          request.ctx,
                          request.slot,
                          request.offset
                          ));
        end else if (request.store != STORE_CODED || longint'(request.offset) % span != 0) begin
          report(write_job, CheckWrites, $sformatf(
                 "store %0d, offset %0d and %0d beats not aligned to the burst",
                 request.store,
                 request.offset,
                 request.beats_m1 + 1
                 ));
        end
        if (write_job >= 0) bursts_open[write_job]++;
      end
      if (beat.last != (write_pos == int'(request.beats_m1)) && write_job >= 0)
        report(write_job, CheckWrites, "last flag on the wrong beat");
      if (write_job >= 0) begin
        base = longint'(job_group[write_job]) * job_stride[write_job];
        for (int b = 0; b < BeatBytes; b++) begin
          if (beat.strb[b]) begin
            if (offset + b - base >= job_stride[write_job]) begin
              report(write_job, CheckWrites, $sformatf(
                     "write at %0d, past the group's stride", offset + b - base));
            end else begin
              image[image_key(write_job, offset+b-base)] = beat.data[8*b+:8];
            end
          end
        end
      end
      write_pos++;
      if (write_pos > int'(request.beats_m1)) begin
        write_pos = 0;
        void'(write_reqs.pop_front());
        responses.push_back('{job: write_job, due: cycle + 4 + $urandom_range(0, 30)});
      end
      last_progress = cycle;
    end
  endtask

  task automatic take_cut();
    int j, i, k;
    bit empty;
    j = find_job(int'(cut.ctx), int'(cut.slot), int'(cut.group), int'(cut.epoch));
    if (j < 0) begin
      report_global($sformatf(
                    "cutoff of no coding group: ctx %0d slot %0d group %0d epoch %0d chunk %0d",
                    cut.ctx,
                    cut.slot,
                    cut.group,
                    cut.epoch,
                    cut.chunk
                    ));
      return;
    end
    i = cuts_seen[j]++;
    if (i >= job_cuts[j]) begin
      report(j, CheckChunk, $sformatf(
             "cutoff record %0d (chunk %0d) past the model's %0d", i, cut.chunk, job_cuts[j]));
      return;
    end
    k = cut_first[j] + i;
    empty = (job_top[j] == int'(TopEmpty));
    // only empty, last and top are defined for an all-zero group
    if (empty) begin
      if (!cut.empty || !cut.last || cut.top != TopEmpty)
        report(j, CheckChunk, $sformatf(
               "empty group cutoff: expected empty 1 last 1 top 31, seen %0d %0d %0d",
               cut.empty,
               cut.last,
               cut.top
               ));
      return;
    end
    if (cut.empty || int'(cut.top) != job_top[j] || int'(cut.chunk) != cut_chunk[k] ||
        int'(cut.last) != cut_last[k])
      report(j, CheckChunk, $sformatf(
             "record %0d: expected chunk %0d last %0d top %0d, seen chunk %0d last %0d top %0d empty %0d",
             i,
             cut_chunk[k],
             cut_last[k],
             job_top[j],
             cut.chunk,
             cut.last,
             cut.top,
             cut.empty
             ));
    if (cut.rate != RateW'(cut_rate[k]))
      report(j, CheckRate, $sformatf(
             "chunk %0d: expected %0d bits, seen %0d", cut_chunk[k], cut_rate[k], cut.rate));
    if (cut.distortion != cut_dist[k])
      report(j, CheckDistortion, $sformatf(
             "chunk %0d: expected %0d, seen %0d", cut_chunk[k], cut_dist[k], cut.distortion));
  endtask

  // byte of the coder image, in the model's layout
  function automatic int coder_byte(int j, longint offset);
    longint key;
    int word;
    for (int c = job_codewords[j] - 1; c >= 0; c--) begin
      if (offset >= area_base[j][c] && offset < job_table[j]) begin
        key = image_key(j, (longint'(c) << 24) | (offset - area_base[j][c]));
        return coder_bytes.exists(key) ? int'(coder_bytes[key]) : -1;
      end
    end
    word = int'((offset - job_table[j]) / 4);
    if (offset >= job_table[j] && word < job_cuts[j] && job_top[j] != int'(TopEmpty)) begin
      key = image_key(j, word);
      if (!coder_lengths.exists(key)) return -1;
      return int'(((coder_lengths[key] | (longint'(cut_last[cut_first[j]+word]) << 31)) >>
                   (8 * ((offset - job_table[j]) % 4))) & 255);
    end
    return -1;
  endfunction

  function automatic int stored_byte(int j, longint offset);
    longint key = image_key(j, offset);
    return image.exists(key) ? int'(image[key]) : -1;
  endfunction

  function automatic longint stored_word(int j, longint offset);
    longint value = 0;
    for (int b = 3; b >= 0; b--) begin
      if (stored_byte(j, offset + b) < 0) return -1;
      value = (value << 8) | stored_byte(j, offset + b);
    end
    return value;
  endfunction

  task automatic check_store(int j);
    int seen;
    longint word, expected, top_offset;
    for (int c = 0; c < job_codewords[j]; c++) begin
      for (int p = 0; p < final_length[j][c]; p++) begin
        seen = stored_byte(j, area_base[j][c] + p);
        if (seen != int'(word_byte[word_first[j][c]+p])) begin
          report(j, CheckStoreBytes, $sformatf(
                 "codeword %0d byte %0d of %0d (offset %0d): expected %02x, seen %s",
                 c,
                 p,
                 final_length[j][c],
                 area_base[j][c] + p,
                 word_byte[word_first[j][c]+p],
                 seen < 0 ? "nothing" : $sformatf(
                     "%02x", seen
                 )
                 ));
          break;
        end
      end
    end
    // words between the last cutoff and the top are not specified
    if (job_top[j] != int'(TopEmpty)) begin
      for (int i = 0; i < job_cuts[j]; i++) begin
        expected = longint'(cut_len[cut_first[j]+i]) | (longint'(cut_last[cut_first[j]+i]) << 31);
        word = stored_word(j, job_table[j] + 4 * cut_chunk[cut_first[j]+i]);
        if (word != expected) begin
          report(j, CheckTable, $sformatf(
                 "word %0d: expected %08x, seen %s",
                 cut_chunk[cut_first[j]+i],
                 expected,
                 word < 0 ? "nothing" : $sformatf(
                     "%08x", word
                 )
                 ));
          break;
        end
      end
    end
    top_offset = job_table[j] + 4 * job_top_word[j];
    seen = stored_byte(j, top_offset);
    if (seen < 0 || seen[4:0] != 5'(job_top[j]))
      report(j, CheckTable, $sformatf(
             "word %0d: expected top %0d in [4:0], seen %s",
             job_top_word[j],
             job_top[j],
             seen < 0 ? "nothing" : $sformatf(
                 "%0d", seen[4:0]
             )
             ));
  endtask

  task automatic take_done();
    int j, group_bins;
    j = find_job(int'(lane_done.ctx), int'(lane_done.slot), int'(lane_done.group),
                 int'(lane_done.epoch));
    if (j < 0) begin
      report_global($sformatf("done record of no coding group: group %0d", lane_done.group));
      return;
    end
    if (int'(lane_done.lane) != job_lane[j])
      report(j, CheckDone, $sformatf("from lane %0d", lane_done.lane));
    if (cuts_seen[j] != job_cuts[j])
      report(j, CheckDone, $sformatf("after %0d of %0d cutoff records", cuts_seen[j], job_cuts[j]));
    if (int'(lane_done.area_full) != job_area_full[j])
      report(j, CheckDone, $sformatf(
             "area_full %0d, expected %0d", lane_done.area_full, job_area_full[j]));
    if (bursts_open[j] != 0)
      report(j, CheckDone, $sformatf("with %0d coded-store bursts unanswered", bursts_open[j]));
    check_store(j);
    job_cycles[j] = longint'(lane_done.cycles);
    job_done_at[j] = cycle;
    job_finished[j] = 1'b1;
    group_bins = job_bins[j];
    $display(
        "done %s: %0d bins, %0d cycles, %0.3f cycles per bin, %0d chunks, %0.1f cycles per chunk beyond one per bin",
        describe(j), group_bins, job_cycles[j],
        (group_bins > 0) ? real'(job_cycles[j]) / real'(group_bins) : 0.0, job_cuts[j],
        real'(job_cycles[j] - group_bins) / real'(job_cuts[j]));
  endtask

  task automatic sample ();
    cycle++;
    if (prep_job_valid && prep_job_ready) begin
      job_taken = 1'b1;
      job_sent[offered_job] = 1'b1;
      lane_reserved[job_lane[offered_job]] = 1'b1;
      last_progress = cycle;
    end
    ready_run = prep_job_ready ? ready_run + 1 : 0;
    free_seen = bank_free;

    if (rd_req_valid && rd_req_ready) take_read();
    if (bank_ready_valid && bank_ready_ready) begin
      take_bank_ready();
      last_progress = cycle;
    end

    for (int l = 0; l < NumLanes; l++) begin
      if (mq_byte_valid[l] && mq_byte_ready[l]) take_byte(l);
      if (mq_len_valid[l] && mq_len_ready[l]) take_length(l);
      if (mq_op_valid[l] && mq_op_ready[l]) begin
        take_op(l);
        last_progress = cycle;
      end
    end

    if (wr_req_valid && wr_req_ready) write_reqs.push_back(wr_req);
    if (wr_data_valid && wr_data_ready) write_beats.push_back(wr_data);
    apply_writes();

    if (cut_valid && cut_ready) begin
      take_cut();
      last_progress = cycle;
    end
    if (lane_done_valid && lane_done_ready) begin
      take_done();
      last_progress = cycle;
    end
  endtask

  // Inputs change after the falling edge and outputs are sampled two time units
  // later, once the units' combinational outputs have settled, so every handshake
  // is seen as the next rising edge will take it.
  always @(negedge clk) begin
    if (!rst_n) begin
      prep_job_valid = 1'b0;
      prep_job = '0;
      rd_req_ready = 1'b0;
      rd_data_valid = 1'b0;
      rd_data = '0;
      wr_req_ready = 1'b0;
      wr_data_ready = 1'b0;
      wr_done = 1'b0;
      wr_err = 1'b0;
      cut_ready = 1'b0;
      lane_done_ready = 1'b0;
    end else begin
      drive_job();
      drive_memory();
    end
    #2;
    if (rst_n) sample ();
  end

  // ---------------------------------------------------------------------------
  // Sequence and summary
  // ---------------------------------------------------------------------------

  task automatic wait_for(input int first, input int count);
    bit all_done;
    do begin
      @(negedge clk);
      all_done = 1'b1;
      for (int j = first; j < first + count; j++) all_done &= job_finished[j];
      if (cycle - last_progress > HangCycles || cycle > Watchdog) hung = 1'b1;
    end while (!all_done && !hung);
  endtask

  task automatic report_hang();
    $display("HANG: no transfer for %0d cycles at cycle %0d", HangCycles, cycle);
    for (int j = 0; j < num_jobs; j++) begin
      if (job_sent[j] && !job_finished[j]) begin
        report(j, CheckDone, $sformatf(
               "never finished: loaded %0d, %0d of %0d cutoffs, %0d of %0d coder ops, %0d bursts open",
               job_loaded[j],
               cuts_seen[j],
               job_cuts[j],
               (lane_job_now[job_lane[j]] == j) ? lane_op_pos[job_lane[j]] : 0,
               job_ops[j],
               bursts_open[j]
               ));
      end
    end
    $display("HANG: treeprep job ready %0d, bank free %b, %0d reads and %0d write bursts pending",
             prep_job_ready, bank_free, reads.size(), write_reqs.size());
  endtask

  // The coder image places the mqc's own bytes and lengths at the model's layout,
  // so the decode check can tell a coder fault from a store fault.
  task automatic dump_images();
    int store, coder, seen;
    store = $fopen({dir, "/store.txt"}, "w");
    coder = $fopen({dir, "/coder.txt"}, "w");
    for (int j = 0; j < num_jobs; j++) begin
      if (!job_finished[j]) continue;
      $fwrite(store, "job %0d %0d\n", j, job_stride[j]);
      $fwrite(coder, "job %0d %0d\n", j, job_stride[j]);
      for (int offset = 0; offset < job_stride[j]; offset++) begin
        seen = stored_byte(j, offset);
        if (seen < 0) $fwrite(store, "-- ");
        else $fwrite(store, "%02x ", seen);
        seen = coder_byte(j, offset);
        if (seen < 0) $fwrite(coder, "-- ");
        else $fwrite(coder, "%02x ", seen);
        if (offset % 64 == 63) begin
          $fwrite(store, "\n");
          $fwrite(coder, "\n");
        end
      end
      $fwrite(store, "\n");
      $fwrite(coder, "\n");
    end
    $fclose(store);
    $fclose(coder);
  endtask

  task automatic summary();
    longint bin_total, cycles, chunks, sequential_bins, sequential_cycles;
    real groups, sum_chunks, sum_squares, sum_extra, sum_products, per_chunk, per_group;
    int failing, unfinished;
    bin_total = 0;
    cycles = 0;
    chunks = 0;
    sequential_bins = 0;
    sequential_cycles = 0;
    failing = 0;
    unfinished = 0;
    groups = 0.0;
    sum_chunks = 0.0;
    sum_squares = 0.0;
    sum_extra = 0.0;
    sum_products = 0.0;
    for (int j = 0; j < num_jobs; j++) begin
      string result, coding, order;
      if (!job_finished[j]) begin
        unfinished++;
        if (fail_count(j) == 0) fails[j][CheckDone] = 1;
      end
      if (fail_count(j) != 0) failing++;
      result = "";
      for (int c = 0; c < NumChecks; c++) begin
        if (fails[j][c] != 0) result = {result, $sformatf(" %s (%0d)", check_name[c], fails[j][c])};
      end
      coding = job_lossless[j] ? "lossless" : "lossy";
      order  = job_quality[j] ? "quality" : "resolution";
      if (!job_finished[j]) result = {"not finished", result};
      else if (fail_count(j) != 0) result = {"FAIL:", result};
      else result = "pass";
      $display("case %-2d %-16s NB %3d Ls %0d Lxy %0d %-8s %-10s lane %0d: %s", j, job_name[j],
               job_bands[j], job_ls[j], job_lxy[j], coding, order, job_lane[j], result);
      if (job_finished[j] && job_bins[j] > 0) begin
        bin_total += job_bins[j];
        cycles += job_cycles[j];
        chunks += job_cuts[j];
        groups += 1.0;
        sum_chunks += real'(job_cuts[j]);
        sum_squares += real'(job_cuts[j]) * real'(job_cuts[j]);
        sum_extra += real'(job_cycles[j] - job_bins[j]);
        sum_products += real'(job_cuts[j]) * real'(job_cycles[j] - job_bins[j]);
        if (job_batch[j] == 0) begin
          sequential_bins += job_bins[j];
          sequential_cycles += job_cycles[j];
        end
      end
    end
    // measured only, the specification gives no bound
    if (bin_total > 0) begin
      $display(
          "cycles per bin: %0.3f over %0d bins of the finished groups, %0.1f cycles per chunk beyond one per bin",
          real'(cycles) / real'(bin_total), bin_total, real'(cycles - bin_total) / real'(chunks));
    end
    // least-squares fit of cycles - bins = per_chunk * chunks + per_group
    if (groups > 1.0) begin
      per_chunk = (groups * sum_products - sum_chunks * sum_extra) /
          (groups * sum_squares - sum_chunks * sum_chunks);
      per_group = (sum_extra - per_chunk * sum_chunks) / groups;
      $display("lane cycles fit as bins + %0.1f per chunk + %0.1f per group", per_chunk, per_group);
    end
    $display("at most %0d groups loaded and not yet reported at once", most_active);
    if (sequential_bins > 0) begin
      $display("cycles per bin, groups coded alone without backpressure: %0.3f",
               real'(sequential_cycles) / real'(sequential_bins));
    end
    // Eight lanes must code a group of 64 NB samples in 8 x 64 NB clocks each,
    // less the 32 NB clocks that treeprep takes to load it at two nodes a clock.
    // The reported cycles are the bank-hold time, and a lane takes its next
    // bank one clock after it lets the last one go.
    foreach (budget_bands[b]) begin
      int groups_seen, worst, bands, budget;
      real sum;
      bands = budget_bands[b];
      budget = 8 * 64 * bands - 32 * bands;
      groups_seen = 0;
      worst = 0;
      sum = 0.0;
      for (int j = 0; j < num_jobs; j++) begin
        if (job_batch[j] != 2 || job_bands[j] != bands || !job_finished[j]) continue;
        groups_seen++;
        sum += real'(job_cycles[j] + 1);
        if (int'(job_cycles[j]) + 1 > worst) worst = int'(job_cycles[j]) + 1;
      end
      if (groups_seen == 0) begin
        $display("lane budget NB %0d: no group finished", bands);
        budget_misses++;
      end else begin
        $display(
            "lane time of a 2.0 bpppb group, NB %0d: mean %0.0f, worst %0d cycles over %0d groups, budget %0d: %s",
            bands, sum / real'(groups_seen), worst, groups_seen, budget,
            (worst <= budget) ? "within" : "MISSED");
        if (worst > budget) budget_misses++;
      end
    end
    // one lane fed back to back, measured between the first and last done
    // records of each band count
    for (int n = 0; n < 2 * $size(budget_bands); n++) begin
      int b, batch, groups_seen;
      longint first_done, last_done, hold;
      b = n % $size(budget_bands);
      batch = 3 + n / $size(budget_bands);
      groups_seen = 0;
      first_done = 0;
      last_done = 0;
      hold = 0;
      for (int j = 0; j < num_jobs; j++) begin
        if (job_batch[j] != batch || job_bands[j] != budget_bands[b] || !job_finished[j]) continue;
        if (groups_seen == 0 || job_done_at[j] < first_done) first_done = job_done_at[j];
        if (groups_seen == 0 || job_done_at[j] > last_done) last_done = job_done_at[j];
        hold += job_cycles[j];
        groups_seen++;
      end
      if (groups_seen < 2 || last_done == first_done) begin
        $display("one lane back to back, NB %0d, %s: fewer than two groups finished",
                 budget_bands[b], rda_share[batch-3]);
        budget_misses++;
      end else begin
        $display(
            "one lane back to back, NB %0d, %s: %0d groups, %0.0f reported cycles a group, a group every %0.0f clocks, %0.2f groups per 1,000 clocks",
            budget_bands[b], rda_share[batch-3], groups_seen, real'(hold) / real'(groups_seen),
            real'(last_done - first_done) / real'(groups_seen - 1),
            1000.0 * real'(groups_seen - 1) / real'(last_done - first_done));
      end
    end
    $display("%0d of %0d groups failing, %0d not finished, %0d mismatches outside any group",
             failing, num_jobs, unfinished, global_fails);
  endtask

  initial begin
    int status, seed, first_concurrent, first_alone;
    bit failed;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors();
    for (int l = 0; l < NumLanes; l++) lane_job_now[l] = -1;
    backpressure = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // groups one at a time, then every lane at once with backpressure
    first_concurrent = num_jobs;
    for (int j = 0; j < num_jobs && !hung; j++) begin
      if (job_batch[j] != 0) begin
        first_concurrent = j;
        break;
      end
      dispatch_queue.push_back(j);
      wait_for(j, 1);
    end
    backpressure = 1'b1;
    first_alone = num_jobs;
    for (int j = first_concurrent; j < num_jobs; j++) begin
      if (job_batch[j] == 2) begin
        first_alone = j;
        break;
      end
    end
    if (!hung) begin
      for (int j = first_concurrent; j < first_alone; j++) dispatch_queue.push_back(j);
      wait_for(first_concurrent, first_alone - first_concurrent);
    end
    // then the lossy-rate groups one at a time again, for the lane budget
    backpressure = 1'b0;
    for (int j = first_alone; j < num_jobs && !hung; j++) begin
      if (job_batch[j] >= 3) continue;
      dispatch_queue.push_back(j);
      wait_for(j, 1);
    end
    // and last the groups queued back to back on one lane
    for (int batch = 3; batch <= 4; batch++) begin
      shared_rda = (batch == 4);
      for (int j = first_alone; j < num_jobs && !hung; j++) begin
        if (job_batch[j] == batch) dispatch_queue.push_back(j);
      end
      for (int j = first_alone; j < num_jobs && !hung; j++) begin
        if (job_batch[j] == batch) wait_for(j, 1);
      end
    end
    shared_rda = 1'b0;
    if (hung) report_hang();
    repeat (50) @(negedge clk);

    summary();
    dump_images();
    // The decode check needs the model's decoder, so gen.py reads the images back.
    $fflush();
    status = $system($sformatf("python3 %s --check --out %s", check_script, dir));
    failed = (status != 0) || (global_fails != 0) || hung || (budget_misses != 0);
    for (int j = 0; j < num_jobs; j++) failed |= (fail_count(j) != 0);
    if (failed) $display("TEST FAILED");
    else $display("TEST PASSED: %0d groups", num_jobs);
    $finish;
  end

endmodule
