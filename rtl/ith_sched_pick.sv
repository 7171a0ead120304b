// Context choice for the lanes: deficit-weighted round robin in lane cycles. A
// pointer stays on a context while it may dispatch or waits only for treeprep
// or a lane, and moves on otherwise; a context reached with a group ready gets
// its quantum. In strict-share mode a visit starts between zero and one quantum
// and the bucket flag also gates the dispatch, which bounds every context's
// wait; in lending mode the deficit carries over and the reports correct it.

module ith_sched_pick #(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned QuantumShift = 8,
    parameter int unsigned EstimateW = 24,
    parameter int unsigned DeficitW = 32,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned ErrorW = EstimateW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                     strict_i,
    input logic        [ NumCtx-1:0][          7:0] weight_i,
    input logic        [ NumCtx-1:0]                want_i,
    input logic        [ NumCtx-1:0]                ok_i,
    input logic        [ NumCtx-1:0][EstimateW-1:0] estimate_i,
    // treeprep idle and a lane free
    input logic                                     ready_i,
    input logic                                     error_valid_i,
    input logic        [CtxIdxW-1:0]                error_ctx_i,
    input logic signed [ ErrorW-1:0]                error_i,

    output logic               dispatch_o,
    // the context at the pointer would dispatch if ready_i were set
    output logic               eligible_o,
    output logic [CtxIdxW-1:0] ctx_o,
    output logic               charge_valid_o,
    output logic [CtxIdxW-1:0] charge_ctx_o,

    // S and K, read by the wait-bound check only
    // verilator lint_off UNUSEDSIGNAL
    input logic [     11:0] weight_sum_i,
    input logic [CtxIdxW:0] active_count_i
    // verilator lint_on UNUSEDSIGNAL
);

  `include "ith_assert.svh"

  logic strict_q;
  logic [CtxIdxW-1:0] pointer_q;
  logic [CtxIdxW-1:0] pointer_next;
  logic signed [DeficitW-1:0] deficit_q[NumCtx];
  logic signed [DeficitW-1:0] deficit_d[NumCtx];
  logic eligible;
  logic dispatch;
  logic pointer_move;

  assign eligible = want_i[pointer_q] && (deficit_q[pointer_q] >= 0) && ok_i[pointer_q];
  assign dispatch = ready_i && eligible;
  assign pointer_move = !eligible;
  assign pointer_next = (pointer_q == CtxIdxW'(NumCtx - 1)) ? '0 : pointer_q + 1'b1;
  assign dispatch_o = dispatch;
  assign eligible_o = eligible;
  assign ctx_o = pointer_q;

  // The charge reaches the deficit a clock after the dispatch, so that each
  // update is one sum of registered terms.
  logic charge_valid_q;
  logic [CtxIdxW-1:0] charge_ctx_q;
  logic [EstimateW-1:0] charge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_valid_q <= 1'b0;
      charge_ctx_q <= '0;
      charge_q <= '0;
      strict_q <= 1'b0;
    end else begin
      charge_valid_q <= dispatch;
      if (dispatch) begin
        charge_ctx_q <= pointer_q;
        charge_q <= estimate_i[pointer_q];
      end
      strict_q <= strict_i;
    end
  end

  assign charge_valid_o = charge_valid_q;
  assign charge_ctx_o   = charge_ctx_q;

  // Deficit. A context with nothing left gives up a positive deficit. A switch
  // to strict-share mode clears every deficit, so that no visit starts above
  // its quantum.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic signed [DeficitW-1:0] quantum, charge, error, kept, arrived, fresh;
      logic arrive, give_up;
      quantum = $signed(DeficitW'(weight_i[c]) << QuantumShift);
      charge  = '0;
      error   = '0;
      if (charge_valid_q && charge_ctx_q == CtxIdxW'(c)) charge = $signed(DeficitW'(charge_q));
      if (!strict_i && error_valid_i && error_ctx_i == CtxIdxW'(c)) error = DeficitW'(error_i);
      arrive = pointer_move && (pointer_next == CtxIdxW'(c)) && want_i[c];
      give_up = pointer_move && (pointer_q == CtxIdxW'(c)) && !want_i[c] && (deficit_q[c] > 0);

      kept = deficit_q[c] - charge - error;
      arrived = deficit_q[c] + quantum - charge - error;
      fresh = quantum - charge;
      if (strict_i && !strict_q) begin
        deficit_d[c] = '0;
      end else if (arrive && strict_i) begin
        if (deficit_q[c] >= 0) deficit_d[c] = fresh;
        else if (arrived < 0) deficit_d[c] = '0;
        else deficit_d[c] = arrived;
      end else if (arrive) begin
        deficit_d[c] = arrived;
      end else if (give_up) begin
        deficit_d[c] = -charge - error;
      end else begin
        deficit_d[c] = kept;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      deficit_q <= '{default: '0};
    end else begin
      deficit_q <= deficit_d;
      if (pointer_move) pointer_q <= pointer_next;
    end
  end

  `ITH_ASSERT(dispatch_with_bucket, dispatch |-> ok_i[pointer_q])

  // Wait bound in strict-share mode: while a context has a group ready and a
  // non-negative bucket, at most S - w + K - 1 groups of other contexts are
  // chosen before it (w + 1 per visit of each other context). The allowance
  // takes the largest S and K seen during the wait.
`ifndef SYNTHESIS
  logic [NumCtx-1:0] waiting;
  logic [NumCtx-1:0][12:0] others_q;
  logic [NumCtx-1:0][12:0] allowed_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      waiting[c] = strict_i && strict_q && want_i[c] && ok_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q  <= '0;
      allowed_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [12:0] allowed;
        allowed = 13'(weight_sum_i) - 13'(weight_i[c]) + 13'(active_count_i) - 13'd1;
        if (!waiting[c] || (dispatch && pointer_q == CtxIdxW'(c))) begin
          others_q[c]  <= '0;
          allowed_q[c] <= allowed;
        end else begin
          if (dispatch) others_q[c] <= others_q[c] + 1'b1;
          if (allowed > allowed_q[c]) allowed_q[c] <= allowed;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_wait
    `ITH_ASSERT(wait_within_bound, others_q[c] <= allowed_q[c])
  end
`endif

endmodule
