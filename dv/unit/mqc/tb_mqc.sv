// Testbench of ith_mqc: replays gen.py's groups with random op gaps and
// output backpressure, checks every byte and length record per codeword,
// measures bins per clock on the marked group and resets in mid-group.

module tb_mqc;
  import ith_pkg::*;

  localparam int unsigned NumCw = MaxClasses;
  localparam longint unsigned WatchdogCycles = 4_000_000;

  typedef struct {
    int group;
    int a;
    int b;
  } rec_t;

  typedef struct {
    int measure;
    int reset_after;
    int abandon;
    int first_op;
    int num_ops;
  } group_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic op_valid = 1'b0;
  logic op_ready;
  mq_op_t op_bus = '0;
  logic byte_valid;
  logic byte_ready = 1'b0;
  mq_byte_t byte_rec;
  logic len_valid;
  logic len_ready = 1'b0;
  mq_len_t len_rec;
  logic flush_done;

  ith_mqc #(
      .NumCw(NumCw)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .op_valid_i  (op_valid),
      .op_ready_o  (op_ready),
      .op_i        (op_bus),
      .byte_valid_o(byte_valid),
      .byte_ready_i(byte_ready),
      .byte_o      (byte_rec),
      .len_valid_o (len_valid),
      .len_ready_i (len_ready),
      .len_o       (len_rec),
      .flush_done_o(flush_done)
  );

  always #1 clk = !clk;

  // Vectors
  group_t groups[$];
  mq_op_t ops[$];
  rec_t exp_bytes[NumCw][$];
  rec_t exp_lens[NumCw][$];
  int exp_byte_count[int];
  int exp_len_count[int];
  int got_byte_count[int];
  int got_len_count[int];

  string dir;
  int seed;

  task automatic load();
    int fd, kind, f1, f2, f3, f4, f5, n;
    rec_t r;
    fd = $fopen({dir, "/ops.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ops.txt", dir);
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d %d %d %d %d\n", kind, f1, f2, f3, f4, f5);
      if (n != 6) break;
      if (kind == 1) begin
        groups.push_back('{measure: f1, reset_after: f2, abandon: f3, first_op: ops.size(),
                         num_ops: 0});
      end else begin
        mq_op_t op;
        op.op = mq_op_e'(f1);
        op.cw = ClassW'(f2);
        op.cx = MqCtxW'(f3);
        op.bin = f4[0];
        op.chunk = ChunkW'(f5);
        ops.push_back(op);
        groups[$].num_ops++;
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/bytes.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d %d %d\n", f1, f2, f3, f4);
      if (n != 4) break;
      r = '{group: f1, a: f3, b: f4};
      exp_bytes[f2].push_back(r);
      exp_byte_count[f1] = exp_byte_count.exists(f1) ? exp_byte_count[f1] + 1 : 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/lens.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%d %d %d %d\n", f1, f2, f3, f4);
      if (n != 4) break;
      r = '{group: f1, a: f3, b: f4};
      exp_lens[f2].push_back(r);
      exp_len_count[f1] = exp_len_count.exists(f1) ? exp_len_count[f1] + 1 : 1;
    end
    $fclose(fd);
    $display("tb_mqc: %0d groups, %0d ops", groups.size(), ops.size());
  endtask

  // Test state
  longint unsigned cycle = 0;
  int out_group = 0;
  bit ignore_outputs = 1'b0;
  bit measuring = 1'b0;
  int measure_ops = 0;
  longint unsigned measure_first = 0;
  longint unsigned measure_last = 0;
  int ready_percent = 70;

  function automatic void fail(string what);
    $display("TEST FAILED: %s", what);
    $finish;
  endfunction

  // Keep out_group on a group that expects records
  function automatic void skip_aborted();
    while (out_group < groups.size() && groups[out_group].reset_after >= 0) out_group++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
  end

  // Byte monitor
  always @(posedge clk) begin
    if (rst_n && byte_valid && byte_ready && !ignore_outputs) begin
      rec_t e;
      int   cw;
      cw = int'(byte_rec.cw);
      if (exp_bytes[cw].size() == 0) begin
        fail($sformatf(
             "group %0d: unexpected byte cw %0d pos %0d data %02x",
             out_group,
             cw,
             byte_rec.pos,
             byte_rec.data
             ));
      end else begin
        e = exp_bytes[cw].pop_front();
        if (e.group != out_group || e.a != int'(byte_rec.pos) || e.b != int'(byte_rec.data)) begin
          fail($sformatf(
               "group %0d cw %0d: expected byte (group %0d, pos %0d, %02x), seen (pos %0d, %02x)",
               out_group,
               cw,
               e.group,
               e.a,
               e.b,
               byte_rec.pos,
               byte_rec.data
               ));
        end
        got_byte_count[out_group] = got_byte_count.exists(out_group) ?
            got_byte_count[out_group] + 1 : 1;
      end
    end
  end

  // Length monitor
  always @(posedge clk) begin
    if (rst_n && len_valid && len_ready && !ignore_outputs) begin
      rec_t e;
      int   cw;
      cw = int'(len_rec.cw);
      if (exp_lens[cw].size() == 0) begin
        fail($sformatf(
             "group %0d: unexpected length cw %0d chunk %0d len %0d",
             out_group,
             cw,
             len_rec.chunk,
             len_rec.len
             ));
      end else begin
        e = exp_lens[cw].pop_front();
        if (e.group != out_group || e.a != int'(len_rec.chunk) || e.b != int'(len_rec.len)) begin
          fail($sformatf(
               "group %0d cw %0d: expected length (group %0d, chunk %0d, len %0d), seen (chunk %0d, len %0d)",
               out_group,
               cw,
               e.group,
               e.a,
               e.b,
               len_rec.chunk,
               len_rec.len
               ));
        end
        got_len_count[out_group] = got_len_count.exists(out_group) ? got_len_count[out_group] + 1 :
            1;
      end
    end
  end

  // End of group
  always @(posedge clk) begin
    if (rst_n && flush_done) begin
      int eb, el, gb, gl;
      eb = exp_byte_count.exists(out_group) ? exp_byte_count[out_group] : 0;
      el = exp_len_count.exists(out_group) ? exp_len_count[out_group] : 0;
      gb = got_byte_count.exists(out_group) ? got_byte_count[out_group] : 0;
      gl = got_len_count.exists(out_group) ? got_len_count[out_group] : 0;
      if (eb != gb || el != gl) begin
        fail($sformatf(
             "group %0d: flush_done after %0d of %0d bytes and %0d of %0d lengths",
             out_group,
             gb,
             eb,
             gl,
             el
             ));
      end
      out_group++;
      skip_aborted();
    end
  end

  // Flush latency
  longint unsigned flush_cycle = 0;
  longint unsigned flush_worst = 0;
  int flush_worst_group = 0;

  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready && (op_bus.op == MQ_FLUSH)) flush_cycle = cycle;
    if (rst_n && flush_done && measuring) begin
      $display("tb_mqc: FLUSH to flush_done %0d cycles without backpressure", cycle - flush_cycle);
    end
    if (rst_n && flush_done && (cycle - flush_cycle > flush_worst)) begin
      flush_worst = cycle - flush_cycle;
      flush_worst_group = out_group;
    end
  end

  // Throughput of the marked group
  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready && measuring &&
        (op_bus.op == MQ_BIN || op_bus.op == MQ_CUT)) begin
      if (measure_ops == 0) measure_first = cycle;
      measure_last = cycle;
      measure_ops++;
    end
  end

  // Output backpressure
  always @(negedge clk) begin
    if (measuring || draining) begin
      byte_ready = 1'b1;
      len_ready  = 1'b1;
    end else begin
      byte_ready = ($urandom_range(99) < ready_percent);
      len_ready  = ($urandom_range(99) < ready_percent);
    end
  end

  // Driver, runs on the falling edge
  bit first_after_reset = 1'b0;
  bit draining = 1'b0;

  // A group left without FLUSH: its bytes must all be out, its lengths may stop
  // anywhere, since the next START forgets pending cutoffs.
  task automatic close_abandoned(input int g);
    int eb, gb;
    draining = 1'b1;
    repeat (300) @(negedge clk);
    draining = 1'b0;
    eb = exp_byte_count.exists(g) ? exp_byte_count[g] : 0;
    gb = got_byte_count.exists(g) ? got_byte_count[g] : 0;
    if (eb != gb) fail($sformatf("abandoned group %0d: %0d of %0d bytes", g, gb, eb));
    for (int cw = 0; cw < NumCw; cw++) begin
      while (exp_lens[cw].size() != 0 && exp_lens[cw][0].group == g) begin
        void'(exp_lens[cw].pop_front());
      end
    end
    $display("tb_mqc: group %0d abandoned, %0d of %0d lengths out", g, got_len_count.exists(g
             ) ? got_len_count[g] : 0, exp_len_count.exists(g) ? exp_len_count[g] : 0);
    out_group++;
    skip_aborted();
  endtask

  task automatic send(input mq_op_t op, input bit gaps);
    bit taken;
    if (gaps && !first_after_reset && ($urandom_range(99) < 20)) begin
      repeat ($urandom_range(3) + 1) @(negedge clk);
    end
    op_valid = 1'b1;
    op_bus   = op;
    do begin
      taken = op_ready;
      @(negedge clk);
    end while (!taken);
    op_valid = 1'b0;
    op_bus   = '0;
  endtask

  task automatic reset_now(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    skip_aborted();

    for (int g = 0; g < groups.size(); g++) begin
      group_t gr;
      gr = groups[g];
      ready_percent = 40 + $urandom_range(55);
      if (gr.measure != 0) measuring = 1'b1;
      if (gr.reset_after >= 0) begin
        while (out_group < g) @(negedge clk);
        ignore_outputs = 1'b1;
      end
      for (int i = 0; i < gr.num_ops; i++) begin
        mq_op_t op;
        op = ops[gr.first_op+i];
        if (i == gr.reset_after) begin
          // an op on the bus while the reset hits, the next group's START in
          // the first cycle after it ends
          op_valid = 1'b1;
          op_bus   = op;
          repeat ($urandom_range(3)) @(negedge clk);
          reset_now(2 + $urandom_range(3));
          op_valid = 1'b0;
          first_after_reset = 1'b1;
          ignore_outputs = 1'b0;
          $display("tb_mqc: group %0d reset after %0d ops", g, i);
          break;
        end
        send(op, gr.measure == 0);
        first_after_reset = 1'b0;
      end
      if (gr.abandon != 0) close_abandoned(g);
      if (gr.measure != 0) begin
        // hold until the group is out so its records see no backpressure
        while (out_group <= g) @(negedge clk);
        measuring = 1'b0;
      end
    end
    while (out_group < groups.size()) @(negedge clk);
    repeat (20) @(negedge clk);

    for (int cw = 0; cw < NumCw; cw++) begin
      if (exp_bytes[cw].size() != 0 || exp_lens[cw].size() != 0) begin
        fail($sformatf(
             "cw %0d: %0d bytes and %0d lengths never seen",
             cw,
             exp_bytes[cw].size(),
             exp_lens[cw].size()
             ));
      end
    end
    if (measure_ops > 0) begin
      real rate;
      rate = real'(measure_ops) / real'(measure_last - measure_first + 1);
      $display("tb_mqc: %0d bins and cutoffs back to back in %0d cycles, %0.4f per clock",
               measure_ops, measure_last - measure_first + 1, rate);
      if (measure_ops != int'(measure_last - measure_first + 1)) begin
        fail("throughput below one op per clock");
      end
    end
    $display("tb_mqc: longest FLUSH to flush_done %0d cycles (group %0d)", flush_worst,
             flush_worst_group);
    $display("TEST PASSED: %0d groups, %0d ops, %0d cycles", groups.size(), ops.size(), cycle);
    $finish;
  end

endmodule
