// Group dispatch. Groups of each context's coding head go to the lanes
// through treeprep by deficit-weighted round robin in lane cycles
// (ith_sched_pick), and in strict-share mode only while the context's token
// bucket is non-negative (ith_sched_share). Each group goes to the open lane
// with the least estimated work ahead, and only to a lane whose work ahead is
// within the group's estimate of the least (an eighth of it for a segment's
// last group). The rda job of a coding segment is issued here too, since it
// needs the segment's group count.

module ith_sched_dispatch
  import ith_pkg::*;
  import ith_sched_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned QuantumShift = 8,
    parameter int unsigned EstimateW = CycleW,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input ctx_state_e [  NumCtx-1:0]             state_i,
    input logic       [  NumCtx-1:0][EpochW-1:0] epoch_i,
    input geom_t      [  NumCtx-1:0]             geom_i,
    input logic       [  NumCtx-1:0][       7:0] weight_i,
    input logic                                  share_lending_i,
    input logic       [NumLanes-1:0]             lane_enable_i,

    // coding heads
    // verilator lint_off UNUSEDSIGNAL
    input  seg_rec_t [NumCtx-1:0][ Records-1:0] rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [NumCtx-1:0][    RecW-1:0] code_ptr_i,
    input  logic     [NumCtx-1:0]               code_start_i,
    input  logic     [NumCtx-1:0]               older_unallocated_i,
    input  logic     [NumCtx-1:0][CapBaseW-1:0] cap_next_i,
    output logic     [NumCtx-1:0]               code_done_o,
    output logic     [NumCtx-1:0][         1:0] slot_coded_o,

    // estimates
    input  logic        [   NumCtx-1:0][EstimateW-1:0] estimate_i,
    input  logic        [   NumCtx-1:0]                trial_i,
    input  logic                                       error_valid_i,
    input  logic        [  CtxIdxW-1:0]                error_ctx_i,
    input  logic signed [EstimateW+1:0]                error_i,
    output logic                                       dispatch_o,
    output logic        [  CtxIdxW-1:0]                dispatch_ctx_o,
    output logic                                       done_valid_o,
    output logic        [  CtxIdxW-1:0]                done_ctx_o,
    output logic        [   CycleW-1:0]                done_cycles_o,

    // lanes
    output logic                      prep_job_valid_o,
    input  logic                      prep_job_ready_i,
    output lane_job_t                 prep_job_o,
    input  logic       [NumLanes-1:0] bank_free_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                      lane_done_valid_i,
    output logic                      lane_done_ready_o,
    input  lane_done_t                lane_done_i,
    // verilator lint_on UNUSEDSIGNAL

    // allocation
    output logic     rda_job_valid_o,
    input  logic     rda_job_ready_i,
    output rda_job_t rda_job_o
);

  `include "ith_assert.svh"

  localparam int unsigned DeficitW = 32;

  // Record copies below read a few fields each.
  // verilator lint_off UNUSEDSIGNAL

  // Lane results are registered before the deficit and estimate arithmetic,
  // which does not fit behind the lane arbiter in one cycle.
  logic done_valid_q;
  lane_done_t done_q;
  logic [CtxIdxW-1:0] done_ctx;
  logic [CtxIdxW-1:0] prep_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= lane_done_valid_i;
      if (lane_done_valid_i) done_q <= lane_done_i;
    end
  end

  assign lane_done_ready_o = 1'b1;
  assign done_ctx = done_q.ctx[CtxIdxW-1:0];
  assign prep_ctx = prep_job_o.ctx[CtxIdxW-1:0];
  assign done_valid_o = done_valid_q;
  assign done_ctx_o = done_ctx;
  assign done_cycles_o = done_q.cycles;

  // Weights from the register file, registered once for both engines, so the
  // deficit and bucket updates start from a flop.
  logic [NumCtx-1:0][7:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) weight_q <= '0;
    else weight_q <= weight_i;
  end

  // The mode bit comes from a register, but we take it through one more so
  // that it does not start the deficit and estimate paths.
  logic strict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict <= 1'b1;
    end else begin
      strict <= !share_lending_i;
    end
  end

  // coding progress of each context's code head
  logic [NumCtx-1:0][GroupW:0] group_next_q, group_total_q;
  logic [NumCtx-1:0][1:0][GroupW:0] slot_total_q, slot_done_q;
  logic [NumCtx-1:0][3:0] group_row_q;
  logic [NumCtx-1:0][ColBlkW:0] group_col_q;
  logic [NumCtx-1:0] rda_sent_q;
  logic [NumCtx-1:0][CapBaseW-1:0] cap_base_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      code_done_o[c] = rda_sent_q[c] && (group_next_q[c] == group_total_q[c]);
      for (int s = 0; s < 2; s++) begin
        slot_coded_o[c][s] = (slot_done_q[c][s] == slot_total_q[c][s]);
      end
    end
  end

  logic [CtxIdxW-1:0] lane_rr_q;
  logic [11:0] weight_sum;
  logic [CtxIdxW:0] active_count;
  logic [NumCtx-1:0] group_want;
  logic [NumCtx-1:0] bucket_ok;
  logic [NumCtx-1:0] ctx_active;
  logic prep_ready_q;
  // The bin cap of a dispatched group is scaled in the clock after the
  // dispatch, from the registered base and rows, and the job is offered then.
  logic prep_pending_q;
  logic [CapBaseW-1:0] prep_cap_base_q;
  logic [3:0] prep_rows_q;
  logic lane_free_valid;
  logic [LaneW-1:0] lane_free;
  logic [NumLanes-1:0] lane_open;
  // lane choice by estimated work ahead
  localparam int unsigned LaneWorkW = EstimateW + 2;
  localparam int unsigned LaneJobsW = 3;
  localparam int unsigned LaneKeyW = LaneWorkW + LaneJobsW + LaneW;
  logic [NumLanes-1:0][LaneWorkW-1:0] lane_work_q;
  logic [NumLanes-1:0][LaneJobsW-1:0] lane_jobs_q;
  logic [NumLanes-1:0][NumLanes-1:0] lane_before_q;
  logic [EstimateW-1:0] prep_estimate_q;
  // least work ahead over the enabled lanes, a tree of registered minimums
  // with its root at 1 and the lanes as leaves
  localparam int unsigned TreeLevels = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned TreeLeaves = 1 << TreeLevels;
  localparam int unsigned LimitW = LaneWorkW + 1;
  localparam int unsigned LastFitShift = 3;
  logic [2*TreeLeaves-1:1][LaneWorkW-1:0] least_tree;
  logic [TreeLeaves-1:1][LaneWorkW-1:0] least_node_q;
  logic [NumCtx-1:0][LimitW-1:0] fit_limit_q;
  logic [NumCtx-1:0][NumLanes-1:0] lane_fit_q;
  logic [NumCtx-1:0] code_start_q;
  logic lane_fit;
  logic pick_eligible;
  logic prep_idle;
  logic lane_hold;
  logic prep_fire;
  lane_job_t prep_job_q;
  logic prep_job_valid_q;

  assign prep_job_valid_o = prep_job_valid_q;
  assign prep_job_o = prep_job_q;
  assign prep_fire = prep_job_valid_q && prep_job_ready_i;
  assign lane_open = bank_free_i & lane_enable_i;
  assign prep_idle = !prep_job_valid_q && !prep_pending_q && prep_ready_q && prep_job_ready_i;

  // rda takes the complete segments of a context by coding slot, not by age, so
  // we hold back the last group of the coding head while an older segment of
  // the same context waits for its allocation. Otherwise both could be complete
  // at once and rda could hand pack the younger one first, which pack never
  // takes, and the allocation order then blocks every context.
  logic [NumCtx-1:0] last_group;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      last_group[c] = (group_next_q[c] + 1'b1 == group_total_q[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      group_want[c] = (rec_i[c][code_ptr_i[c]].stage == SEG_CODE) && !trial_i[c] &&
          (group_next_q[c] != group_total_q[c]) && !(last_group[c] && older_unallocated_i[c]);
      ctx_active[c] = (state_i[c] != CTX_DISABLED);
    end
    lane_free_valid = 1'b0;
    lane_free = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_open[l]) lane_free_valid = 1'b1;
      if (lane_open[l] && &(lane_before_q[l] | ~lane_open)) lane_free = LaneW'(l);
    end
  end

  // Treeprep takes one job at a time; we wait a cycle after it becomes ready so
  // that the lane's bank-free flag reflects the job it just finished.
  logic can_dispatch;
  logic charge_valid;
  logic [CtxIdxW-1:0] charge_ctx;

  ith_sched_pick #(
      .NumCtx      (NumCtx),
      .QuantumShift(QuantumShift),
      .EstimateW   (EstimateW),
      .DeficitW    (DeficitW)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .strict_i(strict),
      .weight_i(weight_q),
      .want_i(group_want),
      .ok_i(bucket_ok),
      .estimate_i(estimate_i),
      .ready_i(prep_idle && lane_free_valid && lane_fit),
      .error_valid_i(error_valid_i),
      .error_ctx_i(error_ctx_i),
      .error_i(error_i),
      .dispatch_o(can_dispatch),
      .eligible_o(pick_eligible),
      .ctx_o(lane_rr_q),
      .charge_valid_o(charge_valid),
      .charge_ctx_o(charge_ctx),
      .weight_sum_i(weight_sum),
      .active_count_i(active_count)
  );

  logic [NumCtx-1:0][7:0] nb_m1;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) nb_m1[c] = geom_i[c].nb_m1;
  end

  assign dispatch_o = can_dispatch;
  assign dispatch_ctx_o = lane_rr_q;

  ith_sched_share #(
      .NumCtx   (NumCtx),
      .EstimateW(EstimateW)
  ) u_share (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strict_i      (strict),
      .active_i      (ctx_active),
      .weight_i      (weight_q),
      .nb_m1_i       (nb_m1),
      .lane_enable_i (lane_enable_i),
      .estimate_i    (estimate_i),
      .charge_valid_i(charge_valid),
      .charge_ctx_i  (charge_ctx),
      .error_valid_i (error_valid_i),
      .error_ctx_i   (error_ctx_i),
      .error_i       (error_i),
      .ok_o          (bucket_ok),
      .sum_o         (weight_sum),
      .active_count_o(active_count)
  );

  // Lane choice. A group goes to the open lane with the least estimated work
  // ahead of it, not to the lowest-numbered one, because a group that waits in
  // a bank behind a long group of another context finishes several of its own
  // costs late. The work of a lane gains the estimate charged at each dispatch
  // and runs down by one a clock; its last report clears it. The order is
  // registered, so it is a clock old, and treeprep keeps dispatches further apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_work_q <= '0;
      lane_jobs_q <= '0;
      prep_estimate_q <= '0;
      for (int l = 0; l < NumLanes; l++) begin
        for (int m = 0; m < NumLanes; m++) begin
          lane_before_q[l][m] <= (l <= m);
        end
      end
    end else begin
      if (can_dispatch) prep_estimate_q <= estimate_i[lane_rr_q];

      for (int l = 0; l < NumLanes; l++) begin
        logic sent, reported;
        sent = prep_pending_q && (prep_job_q.lane == LaneW'(l));
        reported = done_valid_q && (done_q.lane == LaneW'(l)) && (lane_jobs_q[l] != '0);
        lane_jobs_q[l] <= lane_jobs_q[l] + LaneJobsW'(sent) - LaneJobsW'(reported);
        if (sent) begin
          lane_work_q[l] <= lane_work_q[l] + LaneWorkW'(prep_estimate_q);
        end else if (reported && lane_jobs_q[l] == LaneJobsW'(1)) begin
          lane_work_q[l] <= '0;
        end else if (lane_work_q[l] != '0) begin
          lane_work_q[l] <= lane_work_q[l] - 1'b1;
        end
      end

      // ties go by jobs in flight, then to the lower lane
      for (int l = 0; l < NumLanes; l++) begin
        for (int m = 0; m < NumLanes; m++) begin
          logic [LaneKeyW-1:0] key_l, key_m;
          key_l = {lane_work_q[l], lane_jobs_q[l], LaneW'(l)};
          key_m = {lane_work_q[m], lane_jobs_q[m], LaneW'(m)};
          lane_before_q[l][m] <= (key_l <= key_m);
        end
      end
    end
  end

  // Lane fit. A lane fits a group of context c when its work ahead is within
  // e_c of the least work ahead of the enabled lanes, or within e_c / 8 for
  // the last group of a segment, since the segment is done only when that
  // group is. The least takes one clock a tree level, and the limit and the
  // compares one each, so the flags are a few clocks old. They are kept for
  // every context, so that a context finds its flags ready when the pointer
  // reaches it.
  always_comb begin
    least_tree[TreeLeaves-1:1] = least_node_q;
    for (int l = 0; l < TreeLeaves; l++) begin
      least_tree[TreeLeaves+l] = '1;
      if (l < NumLanes && lane_enable_i[l%NumLanes]) begin
        least_tree[TreeLeaves+l] = lane_work_q[l%NumLanes];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      least_node_q <= '0;
      fit_limit_q  <= '0;
      lane_fit_q   <= '0;
      code_start_q <= '0;
    end else begin
      code_start_q <= code_start_i;
      for (int n = 1; n < TreeLeaves; n++) begin
        if (least_tree[2*n+1] < least_tree[2*n]) least_node_q[n] <= least_tree[2*n+1];
        else least_node_q[n] <= least_tree[2*n];
      end
      for (int c = 0; c < NumCtx; c++) begin
        logic [EstimateW-1:0] margin;
        margin = last_group[c] ? (estimate_i[c] >> LastFitShift) : estimate_i[c];
        fit_limit_q[c] <= LimitW'(least_node_q[1]) + LimitW'(margin);
        // The flags of the two clocks after a segment starts coding were
        // formed with the previous segment's last-group flag, so none is set.
        for (int l = 0; l < NumLanes; l++) begin
          lane_fit_q[c][l] <= (LimitW'(lane_work_q[l]) <= fit_limit_q[c]) &&
              !code_start_i[c] && !code_start_q[c];
        end
      end
    end
  end

  assign lane_fit  = |(lane_open & lane_fit_q[lane_rr_q]);

  // Lane hold. The group at the pointer waits while treeprep is idle and a
  // lane is open but none fits. The pointer stays on its context meanwhile, and
  // the hold ends at the latest once every enabled lane is free, because the
  // least loaded lane then fits.
  assign lane_hold = pick_eligible && prep_idle && lane_free_valid && !lane_fit;

  // rows of a group row and the bin cap it gets
  logic [NumCtx-1:0][3:0] rows_now;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [LineCntW-1:0] lines;
      lines = rec_i[c][code_ptr_i[c]].lines;
      rows_now[c] = 4'd8;
      if ((LineCntW'(group_row_q[c]) << 3) + LineCntW'(8) > lines) begin
        rows_now[c] = 4'(lines - (LineCntW'(group_row_q[c]) << 3));
      end
    end
  end

  function automatic logic [BinCountW-1:0] scaled_cap(input logic [CapBaseW-1:0] base,
                                                      input logic [3:0] rows);
    logic [CapBaseW+3:0] product;
    product = '0;
    for (int b = 0; b < 4; b++) begin
      if (rows[b]) product = product + ((CapBaseW + 4)'(base) << b);
    end
    return BinCountW'(product >> 4);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_ready_q <= 1'b0;
      prep_pending_q <= 1'b0;
      prep_cap_base_q <= '0;
      prep_rows_q <= '0;
      prep_job_valid_q <= 1'b0;
      prep_job_q <= '0;
      cap_base_q <= '0;
      group_next_q <= '0;
      group_total_q <= '0;
      slot_total_q <= '0;
      slot_done_q <= '0;
      group_row_q <= '0;
      group_col_q <= '0;
      rda_sent_q <= '0;
    end else begin
      prep_ready_q <= prep_job_ready_i && !prep_job_valid_q;
      if (prep_fire) prep_job_valid_q <= 1'b0;
      if (prep_pending_q) begin
        prep_pending_q <= 1'b0;
        prep_job_valid_q <= 1'b1;
        prep_job_q.bin_cap <= scaled_cap(prep_cap_base_q, prep_rows_q);
      end

      for (int c = 0; c < NumCtx; c++) begin
        if (code_start_i[c]) begin
          seg_rec_t rec;
          logic [LineCntW-1:0] rows_total;
          rec = rec_i[c][code_ptr_i[c]];
          rows_total = (rec.lines + LineCntW'(7)) >> 3;
          group_total_q[c] <= (GroupW + 1)'(rows_total) * ((GroupW + 1)'(geom_i[c].w8_m1) + 1'b1);
          slot_total_q[c][rec.code_slot] <=
              (GroupW + 1)'(rows_total) * ((GroupW + 1)'(geom_i[c].w8_m1) + 1'b1);
          slot_done_q[c][rec.code_slot] <= '0;
          group_next_q[c] <= '0;
          group_row_q[c] <= '0;
          group_col_q[c] <= '0;
          rda_sent_q[c] <= 1'b0;
          cap_base_q[c] <= cap_next_i[c];
        end
        if (rda_job_valid_o && rda_job_ready_i && rda_job_o.ctx == CtxW'(c)) begin
          rda_sent_q[c] <= 1'b1;
        end
      end

      // round-robin pointer: stay while the context may dispatch or waits only
      // for treeprep or a lane, otherwise move on
      if (can_dispatch) begin
        seg_rec_t rec;
        rec = rec_i[lane_rr_q][code_ptr_i[lane_rr_q]];
        prep_pending_q <= 1'b1;
        prep_cap_base_q <= cap_base_q[lane_rr_q];
        prep_rows_q <= rows_now[lane_rr_q];
        prep_job_q.ctx <= CtxW'(lane_rr_q);
        prep_job_q.epoch <= epoch_i[lane_rr_q];
        prep_job_q.slot <= rec.code_slot;
        prep_job_q.group <= GroupW'(group_next_q[lane_rr_q]);
        prep_job_q.rows <= rows_now[lane_rr_q];
        prep_job_q.lossless <= rec.cfg.lossless;
        prep_job_q.filter <= rec.cfg.filter;
        prep_job_q.nb_m1 <= geom_i[lane_rr_q].nb_m1;
        prep_job_q.ls <= geom_i[lane_rr_q].ls;
        prep_job_q.lxy <= geom_i[lane_rr_q].lxy;
        prep_job_q.prog <= geom_i[lane_rr_q].prog;
        prep_job_q.layers_m1 <= rec.cfg.layers_m1;
        prep_job_q.lane <= lane_free;
        prep_ready_q <= 1'b0;
        group_next_q[lane_rr_q] <= group_next_q[lane_rr_q] + 1'b1;
        if (group_col_q[lane_rr_q] == (ColBlkW + 1)'(geom_i[lane_rr_q].w8_m1)) begin
          group_col_q[lane_rr_q] <= '0;
          group_row_q[lane_rr_q] <= group_row_q[lane_rr_q] + 1'b1;
        end else begin
          group_col_q[lane_rr_q] <= group_col_q[lane_rr_q] + 1'b1;
        end
      end

      if (done_valid_q) begin
        slot_done_q[done_ctx][done_q.slot] <= slot_done_q[done_ctx][done_q.slot] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // rda jobs, one per coding segment
  // ---------------------------------------------------------------------------

  logic [CtxIdxW-1:0] rda_rr_q;
  logic rda_job_valid_q;
  rda_job_t rda_job_q;
  assign rda_job_valid_o = rda_job_valid_q;
  assign rda_job_o = rda_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rda_rr_q <= '0;
      rda_job_valid_q <= 1'b0;
      rda_job_q <= '0;
    end else begin
      if (rda_job_valid_q && rda_job_ready_i) begin
        rda_job_valid_q <= 1'b0;
      end else if (!rda_job_valid_q) begin
        logic [CtxIdxW-1:0] c;
        c = rda_rr_q;
        if (rec_i[c][code_ptr_i[c]].stage == SEG_CODE && !rda_sent_q[c] && group_total_q[c] != '0) begin
          rda_job_valid_q <= 1'b1;
          rda_job_q.ctx <= CtxW'(c);
          rda_job_q.epoch <= epoch_i[c];
          rda_job_q.slot <= rec_i[c][code_ptr_i[c]].code_slot;
          rda_job_q.seg_num <= rec_i[c][code_ptr_i[c]].seg_num;
          rda_job_q.groups <= group_total_q[c];
          rda_job_q.geom <= geom_i[c];
          rda_job_q.cfg <= rec_i[c][code_ptr_i[c]].cfg;
        end
        rda_rr_q <= (rda_rr_q == CtxIdxW'(NumCtx - 1)) ? '0 : rda_rr_q + 1'b1;
      end
    end
  end

  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(prep_job, prep_job_valid_o, prep_job_ready_i, prep_job_o)
  `ITH_ASSERT_HANDSHAKE(rda_job, rda_job_valid_o, rda_job_ready_i, rda_job_o)
  `ITH_ASSERT(dispatch_to_open_lane, can_dispatch |-> lane_open[lane_free])
  `ITH_ASSERT(lane_jobs_bounded, prep_pending_q |-> lane_jobs_q[prep_job_q.lane] != '1)
  `ITH_ASSERT(
      lane_done_expected,
      done_valid_q |-> (slot_done_q[done_ctx][done_q.slot] < slot_total_q[done_ctx][done_q.slot]))
  `ITH_ASSERT(group_dispatched_once,
              prep_fire |-> (group_next_q[prep_ctx] > (GroupW + 1)'(prep_job_o.group)))
  for (genvar c = 0; c < NumCtx; c++) begin : g_group_bound
    `ITH_ASSERT(groups_never_exceed_total, group_next_q[c] <= group_total_q[c])
  end
  `ITH_ASSERT(lane_enabled, can_dispatch |-> lane_enable_i[lane_free] && bank_free_i[lane_free])
  `ITH_ASSERT(pending_job_not_offered, prep_pending_q |-> !prep_job_valid_q && !can_dispatch)

  // lane choice
  `ITH_ASSERT(dispatch_to_best_lane, can_dispatch |-> &(lane_before_q[lane_free] | ~lane_open))
  `ITH_ASSERT(dispatch_to_fitting_lane, can_dispatch |-> lane_fit)
  `ITH_ASSERT(fitting_lane_open, lane_fit |-> lane_free_valid)
`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLanes; l++) begin : g_least_check
    logic [LaneWorkW-1:0] work;
    assign work = lane_enable_i[l] ? lane_work_q[l] : '1;
    `ITH_ASSERT(least_below_lane, least_node_q[1] <= $past(work, TreeLevels))
  end

  // A hold ends once every enabled lane has been free, with no dispatch, for
  // as long as the fit flags take to settle. A change of the lane mask starts
  // the count again, because the least work ahead then jumps, and so does a
  // segment start, which clears the flags of its context for two clocks.
  localparam int unsigned SettleClocks = 8;
  logic [NumLanes-1:0] enable_seen_q;
  logic [3:0] all_free_clocks_q;
  logic all_free;
  logic held_q;

  assign all_free = (lane_enable_i != '0) && (lane_enable_i == enable_seen_q) &&
      !(|code_start_i) && (&(bank_free_i | ~lane_enable_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_seen_q <= '0;
      all_free_clocks_q <= '0;
      held_q <= 1'b0;
    end else begin
      enable_seen_q <= lane_enable_i;
      if (!all_free || can_dispatch) begin
        all_free_clocks_q <= '0;
      end else if (all_free_clocks_q != '1) begin
        all_free_clocks_q <= all_free_clocks_q + 1'b1;
      end
      if (!pick_eligible || can_dispatch) held_q <= 1'b0;
      else if (lane_hold) held_q <= 1'b1;
    end
  end

  `ITH_ASSERT(hold_ends_when_all_free,
              lane_hold |-> !all_free || all_free_clocks_q < 4'(SettleClocks))
  `ITH_COVER(hold_ends_on_fit, can_dispatch && held_q)
`endif
  `ITH_COVER(group_held, lane_hold)
  `ITH_COVER(last_group_held, lane_hold && last_group[lane_rr_q])

endmodule
