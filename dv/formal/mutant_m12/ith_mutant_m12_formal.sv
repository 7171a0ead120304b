// Miter of ith_mqc_cut against its copy with fault M12
module ith_mutant_m12_formal
  import ith_pkg::*;
  import ith_mqc_pkg::*;
(
    input logic      clk_i,
    input logic      in_valid_i,
    input mq_check_t in_i,
    input logic      run_ready_i
);

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic orig_append_valid, mut_append_valid;
  logic [ClassW-1:0] orig_append_cw, mut_append_cw;
  logic [ChunkW-1:0] orig_append_chunk, mut_append_chunk;
  logic orig_clear, mut_clear;
  logic orig_run_valid, mut_run_valid;
  mq_run_t orig_run, mut_run;
  logic orig_run_room, mut_run_room;
  logic orig_busy, mut_busy;

  ith_mqc_cut u_orig (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .in_i          (in_i),
      .append_valid_o(orig_append_valid),
      .append_cw_o   (orig_append_cw),
      .append_chunk_o(orig_append_chunk),
      .clear_o       (orig_clear),
      .run_valid_o   (orig_run_valid),
      .run_ready_i   (run_ready_i),
      .run_o         (orig_run),
      .run_room_o    (orig_run_room),
      .busy_o        (orig_busy)
  );

  ith_mqc_cut_mutant u_mut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .in_i          (in_i),
      .append_valid_o(mut_append_valid),
      .append_cw_o   (mut_append_cw),
      .append_chunk_o(mut_append_chunk),
      .clear_o       (mut_clear),
      .run_valid_o   (mut_run_valid),
      .run_ready_i   (run_ready_i),
      .run_o         (mut_run),
      .run_room_o    (mut_run_room),
      .busy_o        (mut_busy)
  );

  // A codeword past NumCw would read an entry that neither copy defines.
  always_comb begin
    if (in_valid_i) assume (32'(in_i.cw) < MaxClasses);
  end

  // The run queue powers up alike in both copies.
  always_comb begin
    if (!started_q) begin
      assume (u_orig.u_runs.mem_q[0] == u_mut.u_runs.mem_q[0]);
      assume (u_orig.u_runs.mem_q[1] == u_mut.u_runs.mem_q[1]);
      assume (u_orig.u_runs.mem_q[2] == u_mut.u_runs.mem_q[2]);
      assume (u_orig.u_runs.mem_q[3] == u_mut.u_runs.mem_q[3]);
      assume (u_orig.u_runs.mem_q[4] == u_mut.u_runs.mem_q[4]);
      assume (u_orig.u_runs.mem_q[5] == u_mut.u_runs.mem_q[5]);
      assume (u_orig.u_runs.mem_q[6] == u_mut.u_runs.mem_q[6]);
      assume (u_orig.u_runs.mem_q[7] == u_mut.u_runs.mem_q[7]);
    end
  end

  // Codeword states agree, bounds only while a cutoff is pending.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.ev_valid_q == u_mut.ev_valid_q);
      assert (u_orig.ev_q == u_mut.ev_q);
      assert (u_orig.u_runs.wr_ptr_q == u_mut.u_runs.wr_ptr_q);
      assert (u_orig.u_runs.rd_ptr_q == u_mut.u_runs.rd_ptr_q);
      assert (u_orig.u_runs.count_q == u_mut.u_runs.count_q);
      assert (u_orig.u_runs.mem_q[0] == u_mut.u_runs.mem_q[0]);
      assert (u_orig.u_runs.mem_q[1] == u_mut.u_runs.mem_q[1]);
      assert (u_orig.u_runs.mem_q[2] == u_mut.u_runs.mem_q[2]);
      assert (u_orig.u_runs.mem_q[3] == u_mut.u_runs.mem_q[3]);
      assert (u_orig.u_runs.mem_q[4] == u_mut.u_runs.mem_q[4]);
      assert (u_orig.u_runs.mem_q[5] == u_mut.u_runs.mem_q[5]);
      assert (u_orig.u_runs.mem_q[6] == u_mut.u_runs.mem_q[6]);
      assert (u_orig.u_runs.mem_q[7] == u_mut.u_runs.mem_q[7]);
      assert (u_orig.cur_q.latest == u_mut.cur_q.latest);
      assert (u_orig.cur_q.offset == u_mut.cur_q.offset);
      assert (u_orig.cur_q.resolved == u_mut.cur_q.resolved);
      assert (u_orig.cur_q.total == u_mut.cur_q.total);
      assert (u_orig.cur_q.ones == u_mut.cur_q.ones);
      assert (u_orig.cur_q.resolved == u_orig.cur_q.total ||
              u_orig.cur_q.bound == u_mut.cur_q.bound);
      for (int c = 0; c < MaxClasses; c++) begin
        assert (u_orig.state_q[c].latest == u_mut.state_q[c].latest);
        assert (u_orig.state_q[c].offset == u_mut.state_q[c].offset);
        assert (u_orig.state_q[c].resolved == u_mut.state_q[c].resolved);
        assert (u_orig.state_q[c].total == u_mut.state_q[c].total);
        assert (u_orig.state_q[c].ones == u_mut.state_q[c].ones);
        assert (u_orig.state_q[c].resolved == u_orig.state_q[c].total ||
                u_orig.state_q[c].bound == u_mut.state_q[c].bound);
      end
    end
  end

  // outputs
  always_comb begin
    if (rst_ni) begin
      assert (orig_append_valid == mut_append_valid);
      assert (orig_append_cw == mut_append_cw);
      assert (orig_append_chunk == mut_append_chunk);
      assert (orig_clear == mut_clear);
      assert (orig_run_valid == mut_run_valid);
      assert (orig_run == mut_run);
      assert (orig_run_room == mut_run_room);
      assert (orig_busy == mut_busy);
    end
  end

endmodule
