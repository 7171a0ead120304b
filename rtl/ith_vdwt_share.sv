// Strip scheduler of vdwt. Each context holds a token bucket in vdwt cycles
// times S (the sum of the enabled weights); it earns its weight every cycle
// while it has a job, or without a job only while it is in debt, and pays a
// strip's cost when the strip starts. A start goes to the next eligible context
// in round-robin order, or in lending mode to any context with a strip ready
// when none is eligible.
module ith_vdwt_share #(
    parameter  int unsigned NumCtx  = 4,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [ NumCtx-1:0]      ctx_enable_i,
    input  logic [ NumCtx-1:0][7:0] weight_i,
    input  logic                    share_lending_i,
    input  logic [ NumCtx-1:0]      active_i,
    input  logic [ NumCtx-1:0]      can_start_i,
    input  logic [ NumCtx-1:0][5:0] units_i,
    input  logic                    busy_i,
    output logic                    start_o,
    output logic [CtxIdxW-1:0]      pick_o
);

  `include "ith_assert.svh"

  // A strip costs 8 * Hc * P cycles, which is 64 * units with units = Hc / 8 * P.
  // The charge units * S * 64 goes through two registers, and no strip starts
  // while one is on its way, so every pick sees its buckets up to date.
  localparam int unsigned SumW = $clog2(NumCtx * 255 + 1);
  localparam int unsigned BucketW = SumW + 14;

  logic [SumW-1:0] sum_q;
  logic [BucketW-1:0] cap_q;
  logic signed [BucketW-1:0] bucket_q[NumCtx];
  logic [NumCtx-1:0] eligible, candidates;
  logic charge0_q, charge1_q;
  logic [CtxIdxW-1:0] charge0_ctx_q, charge1_ctx_q;
  logic [5:0] charge0_units_q;
  logic [BucketW-1:0] charge_amount_q;
  logic [CtxIdxW-1:0] rr_q;

  // weight sum and bucket cap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      cap_q <= '0;
    end else begin
      logic [SumW-1:0] sum;
      sum = '0;
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (ctx_enable_i[c] || active_i[c]) sum = sum + SumW'(weight_i[c]);
      end
      sum_q <= sum;
      cap_q <= BucketW'(sum_q) << 12;
    end
  end

  // charge pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge0_q <= 1'b0;
      charge1_q <= 1'b0;
      charge0_ctx_q <= '0;
      charge1_ctx_q <= '0;
      charge0_units_q <= '0;
      charge_amount_q <= '0;
    end else begin
      charge0_q <= start_o;
      charge1_q <= charge0_q;
      if (start_o) begin
        charge0_ctx_q   <= pick_o;
        charge0_units_q <= units_i[pick_o];
      end
      if (charge0_q) begin
        charge1_ctx_q   <= charge0_ctx_q;
        charge_amount_q <= BucketW'(charge0_units_q * sum_q) << 6;
      end
    end
  end

  // A context earns below the cap while it holds a job, and pays at its
  // strip's start. Without a job it earns only back up to zero, so it pays off
  // its debt while idle but saves nothing. A borrowed strip is charged only
  // above the floor.
  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_bucket
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bucket_q[c] <= '0;
      end else begin
        logic earn;
        logic signed [BucketW-1:0] gain, pay;
        earn = active_i[c] ? (bucket_q[c] < $signed(cap_q)) : bucket_q[c][BucketW-1];
        gain = earn ? $signed(BucketW'(weight_i[c])) : '0;
        pay = (charge1_q && charge1_ctx_q == CtxIdxW'(c) && (bucket_q[c] > -$signed(cap_q))) ?
            $signed(charge_amount_q) : '0;
        bucket_q[c] <= bucket_q[c] + gain - pay;
      end
    end
    assign eligible[c] = can_start_i[c] && !bucket_q[c][BucketW-1];
  end

  // eligible contexts first; in lending mode any context with a strip ready
  assign candidates = (eligible != '0) ? eligible : (share_lending_i ? can_start_i : '0);

  // round robin from the context after the last one served
  always_comb begin
    logic found;
    pick_o = '0;
    found  = 1'b0;
    for (int k = 1; k <= int'(NumCtx); k++) begin
      logic [CtxIdxW:0] idx;
      idx = (CtxIdxW + 1)'(rr_q) + (CtxIdxW + 1)'(k);
      if (idx >= (CtxIdxW + 1)'(NumCtx)) idx = idx - (CtxIdxW + 1)'(NumCtx);
      if (!found && candidates[idx[CtxIdxW-1:0]]) begin
        pick_o = idx[CtxIdxW-1:0];
        found  = 1'b1;
      end
    end
  end

  assign start_o = !busy_i && !charge0_q && !charge1_q && (candidates != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= '0;
    else if (start_o) rr_q <= pick_o;
  end

  `ITH_ASSERT(strict_start_paid, start_o && !share_lending_i |-> !bucket_q[pick_o][BucketW-1])
  `ITH_ASSERT(start_needs_work, start_o |-> can_start_i[pick_o])

endmodule
