// Treeprep bench: groups from a coefficient-store image, nodes checked against
// the independent tree model of gen.py.

module tb_treeprep;
  import ith_pkg::*;

  localparam int unsigned MaxJobs = 64;
  localparam int unsigned MemBeats = 1 << 17;
  localparam int unsigned Latency = 40;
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
      .bank_free_i(bank_free)
  );

  // test data
  int num_jobs;
  int job_ctx[MaxJobs], job_slot[MaxJobs], job_group[MaxJobs], job_nbm1[MaxJobs];
  int job_ls[MaxJobs], job_lxy[MaxJobs], job_filter[MaxJobs], job_lane[MaxJobs];
  int job_top[MaxJobs], job_base[MaxJobs], job_offset[MaxJobs], job_first_node[MaxJobs];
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
          "%d %d %d %d %d %d %d %d %d %d %d",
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
          job_offset[j]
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
  int current_job;
  int serving_beat;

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
        if (rd_req.store != STORE_COEF) fail("read from the wrong store");
        if (rd_req.ctx != CtxW'(job_ctx[current_job]) || rd_req.slot != SlotW'(job_slot[current_job]))
          fail("read from the wrong context or slot");
        if ((rd_req.offset - job_offset[current_job]) % 256 != 0 || rd_req.beats_m1 != 3'd7)
          fail($sformatf("unexpected burst offset %0d", rd_req.offset));
        b.due   = cycle + Latency + $urandom_range(0, 20);
        b.beat  = job_base[current_job] + int'(rd_req.offset - job_offset[current_job]) / 32;
        b.beats = 8;
        bursts.push_back(b);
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
  int written[int];
  int nodes_seen;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        if (node_valid[h]) begin
          int a, index;
          a = node[h].addr;
          if (node_lane != LaneW'(job_lane[current_job])) fail("node to the wrong lane");
          if (a >= 64 * (job_nbm1[current_job] + 1)) fail($sformatf("address %0d out of range", a));
          if (written.exists(a)) fail($sformatf("address %0d written twice", a));
          written[a] = 1;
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
          nodes_seen++;
        end
      end
    end
  end

  // job sequencing
  task automatic run_job(input int j, input bit reset_midway);
    longint start;
    current_job = j;
    written.delete();
    nodes_seen = 0;
    job = '0;
    job.ctx = CtxW'(job_ctx[j]);
    job.slot = SlotW'(job_slot[j]);
    job.group = GroupW'(job_group[j]);
    job.nb_m1 = 8'(job_nbm1[j]);
    job.ls = LsW'(job_ls[j]);
    job.lxy = LxyW'(job_lxy[j]);
    job.filter = filter_e'(job_filter[j]);
    job.lane = LaneW'(job_lane[j]);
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
    bank_ready_ready <= 1'b0;
    while (!(bank_ready_valid && bank_ready_ready)) begin
      @(posedge clk);
      bank_ready_ready <= ($urandom_range(0, 2) == 0);
      if (cycle - start > 200000)
        fail($sformatf(
             "job %0d never completed (job state %0d, map state %0d, bands left %0d, written %0d, out full %b, fifo %0d, bursts %0d, band full %0d credits %0d)",
             j,
             dut.job_state_q,
             dut.map_state_q,
             dut.read_bands_left_q,
             dut.bands_written_q,
             dut.out_full_q,
             dut.fifo_count,
             bursts.size(),
             dut.band_full_q,
             dut.credits_q
             ));
    end
    bank_ready_ready <= 1'b0;
    if (bank_ready.top !== BitplaneW'(job_top[j]))
      fail($sformatf("job %0d top: expected %0d, seen %0d", j, job_top[j], bank_ready.top));
    if (bank_ready.job.group !== GroupW'(job_group[j]) || bank_ready.job.lane !== LaneW'(job_lane[j]))
      fail("bank_ready does not echo the job");
    if (nodes_seen != 64 * (job_nbm1[j] + 1))
      fail($sformatf("job %0d wrote %0d nodes", j, nodes_seen));
    $display("job %0d NB %0d Ls %0d Lxy %0d: %0d nodes in %0d cycles", j, job_nbm1[j] + 1,
             job_ls[j], job_lxy[j], nodes_seen, cycle - start);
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
      if (j == 4) run_job(j, 1'b1);
      run_job(j, 1'b0);
    end
    $display("TEST PASSED: %0d groups", num_jobs);
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    fail("watchdog: no end after the cycle bound");
  end

endmodule
