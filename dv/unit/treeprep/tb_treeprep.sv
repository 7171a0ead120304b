// Treeprep bench: groups from a coefficient-store image, nodes checked against
// the independent tree model of gen.py.

module tb_treeprep;
  import ith_pkg::*;

  localparam int unsigned MaxJobs = 128;
  localparam int unsigned MemBeats = 1 << 17;
  localparam int unsigned Latency = 40;
  localparam int unsigned StreamLatency = 115;
  localparam real MinStreamRate = 1.9;
  localparam longint unsigned Watchdog = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic job_valid, job_ready;
  lane_job_t job;
  logic rd_req_valid, rd_req_ready;
  mem_req_t rd_req;
  logic rd_data_valid;
  mem_rdata_t rd_data;
  logic [1:0] node_valid;
  node_t [1:0] node;
  logic [LaneW-1:0] node_lane;
  logic bank_ready_valid, bank_ready_ready;
  bank_ready_t bank_ready;
  logic [NumLanes-1:0] bank_free;
  logic [NumLanes-1:0] lane_open;

  ith_treeprep dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o(rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i(rd_data),
      .node_valid_o(node_valid),
      .node_o(node),
      .node_lane_o(node_lane),
      .bank_ready_valid_o(bank_ready_valid),
      .bank_ready_ready_i(bank_ready_ready),
      .bank_ready_o(bank_ready),
      .bank_free_i(bank_free),
      .lane_open_o(lane_open)
  );

  // test data
  int num_jobs;
  int job_ctx[MaxJobs], job_slot[MaxJobs], job_group[MaxJobs], job_nbm1[MaxJobs];
  int job_ls[MaxJobs], job_lxy[MaxJobs], job_filter[MaxJobs], job_lane[MaxJobs];
  int job_top[MaxJobs], job_base[MaxJobs], job_offset[MaxJobs], job_first_node[MaxJobs];
  int job_set[MaxJobs];
  logic [AxiDataW-1:0] memory[MemBeats];
  int exp_sign[$], exp_mag[$], exp_dnb[$], exp_gnb[$];
  string dir;
  int seed;

  task automatic fail(input string what);
    $display("TEST FAILED: %s", what);
    $fatal(1);
  endtask

  initial begin
    int fd, count, a, s, m, d, g;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) fail("no jobs.txt");
    void'($fscanf(fd, "%d", num_jobs));
    count = 0;
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d",
          job_ctx[j],
          job_slot[j],
          job_group[j],
          job_nbm1[j],
          job_ls[j],
          job_lxy[j],
          job_filter[j],
          job_lane[j],
          job_top[j],
          job_base[j],
          job_offset[j],
          job_set[j]
      ));
      job_first_node[j] = count;
      count += 64 * (job_nbm1[j] + 1);
    end
    $fclose(fd);
    $readmemh({dir, "/memory.hex"}, memory);
    fd = $fopen({dir, "/nodes.txt"}, "r");
    while ($fscanf(
        fd, "%h %d %h %h %h", a, s, m, d, g
    ) == 5) begin
      exp_sign.push_back(s);
      exp_mag.push_back(m);
      exp_dnb.push_back(d);
      exp_gnb.push_back(g);
    end
    $fclose(fd);
    if (exp_mag.size() != count) fail("nodes.txt size");
  end

  // memory client: fixed latency, random acceptance, data in request order
  typedef struct {
    longint due;
    int beat;
    int beats;
  } burst_t;
  burst_t bursts[$];
  longint cycle = 0;
  int serving_beat;
  bit stream_mode = 1'b0;

  // Requests, nodes and ready records each follow the job order on their own:
  // the next expected item is that of req_job, node_job and ready_job.
  int req_job, req_bands;
  int node_job, node_count;
  int ready_job;
  int stream_first = -1;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    rd_req_ready <= ($urandom_range(0, 3) != 0);
    if (!rst_n) begin
      bursts.delete();
      rd_data_valid <= 1'b0;
      serving_beat  <= 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        burst_t b;
        int band;
        band = job_nbm1[req_job] - req_bands;
        if (rd_req.store != STORE_COEF) fail("read from the wrong store");
        if (rd_req.ctx != CtxW'(job_ctx[req_job]) || rd_req.slot != SlotW'(job_slot[req_job]))
          fail($sformatf("job %0d: read from the wrong context or slot", req_job));
        if (rd_req.offset != OffsetW'(job_offset[req_job] + 256 * band) || rd_req.beats_m1 != 3'd7)
          fail($sformatf("job %0d: burst offset %0d, expected band %0d at %0d", req_job, rd_req.offset,
                         band, job_offset[req_job] + 256 * band));
        b.due   = cycle + (stream_mode ? StreamLatency : Latency + $urandom_range(0, 20));
        b.beat  = job_base[req_job] + 8 * band;
        b.beats = 8;
        bursts.push_back(b);
        req_bands++;
        if (req_bands == job_nbm1[req_job] + 1) begin
          req_job++;
          req_bands = 0;
        end
      end
      rd_data_valid <= 1'b0;
      if (bursts.size() > 0 && bursts[0].due <= cycle && $urandom_range(0, 4) != 0) begin
        rd_data_valid <= 1'b1;
        rd_data.data  <= memory[bursts[0].beat+serving_beat];
        rd_data.last  <= (serving_beat == 7);
        rd_data.err   <= 1'b0;
        if (serving_beat == 7) begin
          serving_beat <= 0;
          void'(bursts.pop_front());
        end else begin
          serving_beat <= serving_beat + 1;
        end
      end
    end
  end

  // node checks
  // A group's nodes come out band by band from the highest, positions in order.
  longint first_node_cycle, last_node_cycle;
  always @(posedge clk) begin
    if (rst_n) begin
      if (node_valid != '0) begin
        if (node_count == 0 && node_job == stream_first) first_node_cycle = cycle;
        last_node_cycle = cycle;
      end
      for (int h = 0; h < 2; h++) begin
        if (node_valid[h]) begin
          int a, index, expect_addr, current_job;
          current_job = node_job;
          a = node[h].addr;
          expect_addr = 64 * (job_nbm1[current_job] - node_count / 64) + node_count % 64;
          if (node_lane != LaneW'(job_lane[current_job])) fail("node to the wrong lane");
          if (a != expect_addr)
            fail($sformatf("job %0d: node address %0d, expected %0d", current_job, a, expect_addr));
          index = job_first_node[current_job] + a;
          if (node[h].sign !== 1'(exp_sign[index]) || node[h].mag !== MagW'(exp_mag[index]) ||
              node[h].dnb !== NbitsW'(exp_dnb[index]) || node[h].gnb !== NbitsW'(exp_gnb[index]))
            fail($sformatf(
                 "job %0d (NB %0d Ls %0d Lxy %0d) node %0d: expected sign %0d mag %0h dnb %0d gnb %0d, seen %0d %0h %0d %0d",
                 current_job,
                 job_nbm1[current_job] + 1,
                 job_ls[current_job],
                 job_lxy[current_job],
                 a,
                 exp_sign[index],
                 exp_mag[index],
                 exp_dnb[index],
                 exp_gnb[index],
                 node[h].sign,
                 node[h].mag,
                 node[h].dnb,
                 node[h].gnb
                 ));
          node_count++;
          if (node_count == 64 * (job_nbm1[current_job] + 1)) begin
            node_job++;
            node_count = 0;
          end
        end
      end
    end
  end

  // +trace prints every job, request and ready record
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (job_valid && job_ready)
        $display("%0d: job group %0d lane %0d NB %0d", cycle, job.group, job.lane, job.nb_m1 + 1);
      if (rd_req_valid && rd_req_ready) $display("%0d: read %0d", cycle, rd_req.offset);
      if (bank_ready_valid && bank_ready_ready)
        $display("%0d: ready group %0d lane %0d", cycle, bank_ready.job.group, bank_ready.job.lane);
    end
  end

  function automatic lane_job_t job_of(input int j);
    lane_job_t job;
    job = '0;
    job.ctx = CtxW'(job_ctx[j]);
    job.slot = SlotW'(job_slot[j]);
    job.group = GroupW'(job_group[j]);
    job.nb_m1 = 8'(job_nbm1[j]);
    job.ls = LsW'(job_ls[j]);
    job.lxy = LxyW'(job_lxy[j]);
    job.filter = filter_e'(job_filter[j]);
    job.lane = LaneW'(job_lane[j]);
    return job;
  endfunction

  // stream job driver: the next job goes out once its lane is free
  int stream_next, stream_end;
  always @(posedge clk) begin
    if (rst_n && stream_mode) begin
      int next;
      next = stream_next;
      if (job_valid && job_ready) begin
        lane_busy[job_lane[next]] = 1'b1;
        next++;
        stream_next <= next;
      end
      if (next < stream_end && !lane_busy[job_lane[next]]) begin
        job <= job_of(next);
        job_valid <= 1'b1;
      end else begin
        job_valid <= 1'b0;
      end
    end
  end

  // ready records, taken at random
  longint ready_cycle[MaxJobs];
  bit lane_busy[NumLanes];
  always @(posedge clk) begin
    bank_ready_ready <= ($urandom_range(0, 2) == 0);
    if (rst_n && bank_ready_valid && bank_ready_ready) begin
      int j;
      j = ready_job;
      if (node_job <= j) fail($sformatf("job %0d ready before its last node", j));
      if (bank_ready.top !== BitplaneW'(job_top[j]))
        fail($sformatf("job %0d top: expected %0d, seen %0d", j, job_top[j], bank_ready.top));
      if (bank_ready.job.group !== GroupW'(job_group[j]) || bank_ready.job.lane !== LaneW'(job_lane[j]))
        fail($sformatf("job %0d: bank_ready does not echo the job", j));
      ready_cycle[j] = cycle;
      lane_busy[job_lane[j]] = 1'b0;
      ready_job++;
    end
  end

  // job sequencing

  task automatic restart_at(input int j);
    req_job = j;
    req_bands = 0;
    node_job = j;
    node_count = 0;
    ready_job = j;
  endtask

  task automatic run_job(input int j, input bit reset_midway);
    longint start;
    restart_at(j);
    job <= job_of(j);
    bank_free = '1;
    bank_free[job_lane[j]] = 1'b0;
    job_valid <= 1'b1;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
    repeat ($urandom_range(0, 40)) @(posedge clk);
    bank_free[job_lane[j]] = 1'b1;
    if (reset_midway) begin
      repeat ($urandom_range(20, 200)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      return;
    end
    start = cycle;
    while (ready_job <= j) begin
      @(posedge clk);
      if (cycle - start > 200000)
        fail($sformatf("job %0d never completed (requests of job %0d, nodes of job %0d, bursts %0d)",
                       j, req_job, node_job, bursts.size()));
    end
    $display("job %0d NB %0d Ls %0d Lxy %0d: %0d nodes in %0d cycles", j, job_nbm1[j] + 1,
             job_ls[j], job_lxy[j], 64 * (job_nbm1[j] + 1), cycle - start);
  endtask

  // Back-to-back groups: every job is offered as soon as its lane has handed
  // over its previous bank, with every bank free and 115 cycles of latency. The
  // rate counts the set's nodes from its first node to its last.
  task automatic run_stream(input int first, input int count);
    longint start;
    real rate;
    int nodes;
    stream_first = first;
    stream_mode = 1'b1;
    restart_at(first);
    bank_free = '1;
    start = cycle;
    stream_next = first;
    stream_end = first + count;
    while (ready_job < first + count) begin
      @(posedge clk);
      if (cycle - start > 400000) fail($sformatf("stream from job %0d never completed", first));
    end
    nodes = 0;
    for (int j = first; j < first + count; j++) nodes += 64 * (job_nbm1[j] + 1);
    rate = real'(nodes) / real'(last_node_cycle - first_node_cycle + 1);
    $display("stream NB %0d: %0d groups, %0d nodes in %0d cycles from the first node (%0d from the first job), %.3f coefficients a clock",
             job_nbm1[first] + 1, count, nodes, last_node_cycle - first_node_cycle + 1,
             cycle - start, rate);
    if (rate < MinStreamRate)
      fail($sformatf("stream NB %0d: %.3f coefficients a clock, below %.1f", job_nbm1[first] + 1,
                     rate, MinStreamRate));
    stream_mode = 1'b0;
  endtask

  initial begin
    job_valid = 1'b0;
    bank_ready_ready = 1'b0;
    bank_free = '1;
    #1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int j = 0; j < num_jobs; j++) begin
      if (job_set[j] == 0) begin
        if (j == 4) run_job(j, 1'b1);
        run_job(j, 1'b0);
      end else if (j == 0 || job_set[j-1] != job_set[j]) begin
        int count;
        count = 0;
        while (j + count < num_jobs && job_set[j+count] == job_set[j]) count++;
        run_stream(j, count);
      end
    end
    $display("TEST PASSED: %0d groups", num_jobs);
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    fail("watchdog: no end after the cycle bound");
  end

endmodule
