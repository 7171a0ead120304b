// Vectors, failure and sampled handshakes of the pack benches; the including
// module sets MaxCoded, MaxExpect, NumFields and cycle, and includes
// tb_pack_dut.svh first

  logic [255:0] coded_mem[MaxCoded];
  logic [255:0] expect_mem[MaxExpect];
  int unsigned jobs[][NumFields];
  int unsigned allocs[][10];
  int num_jobs, num_allocs;
  string dir;
  int seed;

  logic failed = 1'b0;

  task automatic fail(input string what);
    if (failed) return;
    failed = 1'b1;
    $display("TEST FAILED at cycle %0d: %s", cycle, what);
    $finish;
  endtask

  function automatic int unsigned urand(input int unsigned n);
    return $urandom % n;
  endfunction

  // handshakes seen at the last rising edge
  logic job_hs, alloc_hs, rd_hs, wr_hs, wd_hs, done_hs, err_hs;
  always @(posedge clk) begin
    job_hs   <= rst_n && job_valid && job_ready;
    alloc_hs <= rst_n && alloc_valid && alloc_ready;
    rd_hs    <= rst_n && rd_req_valid && rd_req_ready;
    wr_hs    <= rst_n && wr_req_valid && wr_req_ready;
    wd_hs    <= rst_n && wr_data_valid && wr_data_ready;
    done_hs  <= rst_n && done_valid && done_ready;
    err_hs   <= rst_n && err_valid && err_ready;
  end

  // the request and data seen at the last rising edge
  mem_req_t rd_req_q, wr_req_q;
  mem_wdata_t wr_data_q;
  pack_done_t done_q;
  err_evt_t   err_q;
  always @(posedge clk) begin
    rd_req_q  <= rd_req;
    wr_req_q  <= wr_req;
    wr_data_q <= wr_data;
    done_q    <= done;
    err_q     <= err;
  end
