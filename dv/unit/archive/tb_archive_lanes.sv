// Lane channel recorder: every dispatch and result, written out for the share check

module tb_archive_lanes
  import ith_pkg::*;
(
    input logic       clk_i,
    input logic       job_valid_i,
    input logic       job_ready_i,
    input lane_job_t  job_i,
    input logic       done_valid_i,
    input logic       done_ready_i,
    input lane_done_t done_i
);

  timeunit 1ns; timeprecision 1ps;

  longint cycle = 0;
  longint started = -1;

  // dispatch: cycle and context; result: cycle, context and lane cycles
  longint event_cycle[$];
  bit event_done[$];
  int event_ctx[$];
  longint event_cost[$];

  always @(posedge clk_i) cycle++;

  // sampled at the falling edge, where the next rising edge's handshake is settled
  always @(negedge clk_i) begin
    if (job_valid_i && job_ready_i) begin
      event_cycle.push_back(cycle);
      event_done.push_back(1'b0);
      event_ctx.push_back(int'(job_i.ctx));
      event_cost.push_back(0);
    end
    if (done_valid_i && done_ready_i) begin
      event_cycle.push_back(cycle);
      event_done.push_back(1'b1);
      event_ctx.push_back(int'(done_i.ctx));
      event_cost.push_back(longint'(done_i.cycles));
    end
  end

  function automatic void start();
    started = cycle;
  endfunction

  function automatic void clear();
    started = -1;
    event_cycle.delete();
    event_done.delete();
    event_ctx.delete();
    event_cost.delete();
  endfunction

  // one line an event: D cycle ctx for a dispatch, R cycle ctx cost for a result
  function automatic void dump(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("TEST FAILED: cannot write %s", path);
      return;
    end
    $fdisplay(fd, "S %0d", started);
    foreach (event_cycle[i])
    if (event_done[i]) $fdisplay(fd, "R %0d %0d %0d", event_cycle[i], event_ctx[i], event_cost[i]);
    else $fdisplay(fd, "D %0d %0d", event_cycle[i], event_ctx[i]);
    $fclose(fd);
  endfunction

endmodule
