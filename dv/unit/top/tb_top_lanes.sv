// Lane job observer: dispatches and results of the scheduler's lane channels

module tb_top_lanes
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
  int started = -1;

  // one entry per dispatch, in dispatch order
  longint dispatch_cycle[$];
  int dispatch_ctx[$];

  // one entry per result: the lane cycles it reports end at its handshake
  longint done_cycle[$];
  longint done_cost[$];
  int done_ctx[$];
  longint longest_job = 0;
  longint open_since[int];

  always @(posedge clk_i) cycle++;

  // sampled at the falling edge, where the next rising edge's handshake is settled
  always @(negedge clk_i) begin
    int key;
    if (job_valid_i && job_ready_i) begin
      dispatch_cycle.push_back(cycle);
      dispatch_ctx.push_back(int'(job_i.ctx));
      key = int'({job_i.ctx, job_i.slot, job_i.group});
      open_since[key] = cycle;
    end
    if (done_valid_i && done_ready_i) begin
      key = int'({done_i.ctx, done_i.slot, done_i.group});
      done_cycle.push_back(cycle);
      done_cost.push_back(longint'(done_i.cycles));
      done_ctx.push_back(int'(done_i.ctx));
      if (open_since.exists(key)) begin
        if (cycle - open_since[key] > longest_job) longest_job = cycle - open_since[key];
        open_since.delete(key);
      end
    end
  end

  // the dispatches from here on are the measured ones
  function automatic void start();
    started = dispatch_cycle.size();
    longest_job = 0;
  endfunction

  function automatic void clear();
    started = -1;
    dispatch_cycle.delete();
    dispatch_ctx.delete();
    done_cycle.delete();
    done_cost.delete();
    done_ctx.delete();
    open_since.delete();
    longest_job = 0;
  endfunction

  // Worst relative error of each context's share of lane cycles against its
  // weight share, over every window of 256 consecutive dispatches from first
  // up to the dispatch before last. A job counts by its cycles inside the window.
  function automatic void share_error(int first, int last, int weight[4], output real worst[4],
                                      output int windows);
    real weight_sum = 0.0;
    foreach (worst[c]) worst[c] = 0.0;
    foreach (weight[c]) weight_sum += real'(weight[c]);
    windows = 0;
    for (int w = first; w + 255 < last; w++) begin
      longint from = dispatch_cycle[w];
      longint to = dispatch_cycle[w+255];
      real share[4] = '{default: 0.0};
      real total = 0.0;
      for (int j = 0; j < done_cycle.size(); j++) begin
        longint a = done_cycle[j] - done_cost[j];
        longint b = done_cycle[j];
        if (a < from) a = from;
        if (b > to) b = to;
        if (b > a) begin
          share[done_ctx[j]] += real'(b - a);
          total += real'(b - a);
        end
      end
      if (total == 0.0) continue;
      windows++;
      foreach (share[c]) begin
        real error = (share[c] / total) / (real'(weight[c]) / weight_sum) - 1.0;
        if (error < 0) error = -error;
        if (error > worst[c]) worst[c] = error;
      end
    end
  endfunction

  // longest time between two dispatches of ctx, from dispatch first to last
  function automatic longint longest_gap(int ctx, int first, int last);
    longint previous = -1;
    longint gap = 0;
    for (int i = first; i < last && i < dispatch_cycle.size(); i++)
      if (dispatch_ctx[i] == ctx) begin
        if (previous >= 0 && dispatch_cycle[i] - previous > gap) gap = dispatch_cycle[i] - previous;
        previous = dispatch_cycle[i];
      end
    return gap;
  endfunction

  function automatic longint lane_cycles(int ctx);
    longint sum = 0;
    foreach (done_cost[j]) if (done_ctx[j] == ctx) sum += done_cost[j];
    return sum;
  endfunction

  function automatic longint largest_cost();
    longint most = 0;
    foreach (done_cost[j]) if (done_cost[j] > most) most = done_cost[j];
    return most;
  endfunction

endmodule
