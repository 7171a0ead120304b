// Miter of ith_ingest_stats against its copy with fault M06
module ith_mutant_m06_formal
  import ith_pkg::*;
  import ith_ingest_pkg::*;
(
    input logic                              clk_i,
    input stat_op_t                          op_i,
    // read data of the stuck banks
    input logic     [1:0][LineW+SampleW-1:0] stuck_word
);

  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic orig_close_valid, mut_close_valid;
  seg_close_t orig_close, mut_close;

  ith_ingest_stats u_orig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op_i),
      .close_valid_o(orig_close_valid),
      .close_o      (orig_close)
  );

  ith_ingest_stats_mutant u_mut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op_i),
      .close_valid_o(mut_close_valid),
      .close_o      (mut_close)
  );

  // bank numbers for the RAM model
  bind u_orig.g_bank[0].u_ram ith_mutant_m06_bank #(.Bank(0)) u_bank ();
  bind u_orig.g_bank[1].u_ram ith_mutant_m06_bank #(.Bank(1)) u_bank ();
  bind u_mut.g_bank[0].u_ram ith_mutant_m06_bank #(.Bank(0)) u_bank ();
  bind u_mut.g_bank[1].u_ram ith_mutant_m06_bank #(.Bank(1)) u_bank ();

  // Segment opened and no line complete yet, after the op of ctl
  function automatic logic fresh_after(input logic fresh, input stat_ctl_t ctl);
    return (ctl.seg_start || (fresh && !ctl.pre_commit)) && !ctl.line_end;
  endfunction

  // A close record with lines only after a complete line
  function automatic logic lines_complete(input logic fresh, input stat_ctl_t ctl);
    return (!(ctl.pre_close && ctl.lines != '0) || !fresh || ctl.pre_commit) &&
        (!(ctl.post_close && ctl.lines != '0) || !fresh_after(fresh, ctl));
  endfunction

  // The same on op_i, where the port is held to it, and on the count stage,
  // three clocks later.
  logic fresh_in_q, fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_in_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_in_q <= fresh_after(fresh_in_q, op_i.ctl);
      fresh_q <= fresh_after(fresh_q, u_orig.ctl4_q);
    end
  end

  always_comb begin
    if (rst_ni) assume (lines_complete(fresh_in_q, op_i.ctl));
  end

  // ops in the pipeline kept to it when they entered
  logic fresh3, fresh2;

  assign fresh3 = fresh_after(fresh_q, u_orig.ctl4_q);
  assign fresh2 = fresh_after(fresh3, u_orig.ctl3_q);

  always_comb begin
    if (rst_ni) begin
      assert (lines_complete(fresh_q, u_orig.ctl4_q));
      assert (lines_complete(fresh3, u_orig.ctl3_q));
      assert (lines_complete(fresh2, u_orig.op2_q.ctl));
      assert (fresh_in_q == fresh_after(fresh2, u_orig.op2_q.ctl));
    end
  end

  // Every flop agrees, except the line count of saturated samples while the
  // segment has no complete line.
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.op2_q == u_mut.op2_q);
      assert (u_orig.stuck3_q == u_mut.stuck3_q);
      assert (u_orig.ctl3_q == u_mut.ctl3_q);
      assert (u_orig.ctl4_q == u_mut.ctl4_q);
      assert (u_orig.sat_hit3_q == u_mut.sat_hit3_q);
      assert (u_orig.sat_hit4_q == u_mut.sat_hit4_q);
      assert (u_orig.stuck_inc4_q == u_mut.stuck_inc4_q);
      assert (u_orig.sat_total_q == u_mut.sat_total_q);
      assert (u_orig.stuck_run_q == u_mut.stuck_run_q);
      assert (u_orig.stuck_line_q == u_mut.stuck_line_q);
      assert (fresh_q || u_orig.sat_line_q == u_mut.sat_line_q);
      assert (u_orig.g_bank[0].forward_q == u_mut.g_bank[0].forward_q);
      assert (u_orig.g_bank[0].forward_addr_q == u_mut.g_bank[0].forward_addr_q);
      assert (u_orig.g_bank[0].forward_word_q == u_mut.g_bank[0].forward_word_q);
      assert (u_orig.g_bank[1].forward_q == u_mut.g_bank[1].forward_q);
      assert (u_orig.g_bank[1].forward_addr_q == u_mut.g_bank[1].forward_addr_q);
      assert (u_orig.g_bank[1].forward_word_q == u_mut.g_bank[1].forward_word_q);
    end
  end

  // same reads and writes at the stuck banks
  always_comb begin
    if (rst_ni) begin
      assert (u_orig.g_bank[0].write == u_mut.g_bank[0].write);
      assert (!u_orig.g_bank[0].write || u_orig.g_bank[0].wdata == u_mut.g_bank[0].wdata);
      assert (u_orig.g_bank[0].read == u_mut.g_bank[0].read);
      assert (u_orig.g_bank[1].write == u_mut.g_bank[1].write);
      assert (!u_orig.g_bank[1].write || u_orig.g_bank[1].wdata == u_mut.g_bank[1].wdata);
      assert (u_orig.g_bank[1].read == u_mut.g_bank[1].read);
      assert (u_orig.stuck3_q.addr == u_mut.stuck3_q.addr);
      assert (u_orig.op2_q.stuck.addr == u_mut.op2_q.stuck.addr);
    end
  end

  // outputs; the port takes the record only with its valid
  always_comb begin
    if (rst_ni) begin
      assert (orig_close_valid == mut_close_valid);
      assert (!orig_close_valid || orig_close == mut_close);
    end
  end

endmodule
