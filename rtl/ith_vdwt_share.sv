// Strip scheduler of vdwt. Each context holds a token bucket in vdwt cycles
// times S (the sum of the enabled weights); it earns its weight every cycle
// while it has a job, or without a job only while it is in debt, and pays a
// strip's cost when the strip starts. A start goes to the eligible context that
// has waited longest, or in lending mode to the context with a strip ready that
// has waited longest when none is eligible.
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
  logic [NumCtx-1:0] ahead[NumCtx];
  logic [NumCtx-1:0] active_q, arrival, current, current_q, last_q;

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

  // Age order
  // ahead[i][j] is set when i goes before j. A context that takes a job
  // queues behind every context already waiting, and contexts that take jobs
  // between the same two starts queue by index, because upstream hands over
  // segments that close together one a clock, in an order set by the other
  // streams' history. The context picked goes behind every other, including
  // those that take jobs while its strip is read. current_q marks the contexts
  // queued since the last start and last_q the one picked at it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      current_q <= '0;
      last_q <= '0;
    end else begin
      active_q <= active_i;
      if (start_o) begin
        current_q <= arrival | (NumCtx'(1) << pick_o);
        last_q <= (NumCtx'(1) << pick_o) & active_i;
      end else begin
        current_q <= current | arrival;
        last_q <= last_q & active_i;
      end
    end
  end

  assign arrival = active_i & ~active_q;
  assign current = start_o ? '0 : current_q;

  for (genvar i = 0; i < int'(NumCtx); i++) begin : g_age_row
    assign ahead[i][i] = 1'b0;
    for (genvar j = i + 1; j < int'(NumCtx); j++) begin : g_age_col
      logic ahead_q;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ahead_q <= 1'b1;
        end else if (start_o && pick_o == CtxIdxW'(i)) begin
          ahead_q <= 1'b0;
        end else if (start_o && pick_o == CtxIdxW'(j)) begin
          ahead_q <= 1'b1;
        end else if (arrival[i] && arrival[j]) begin
          ahead_q <= 1'b1;
        end else if (arrival[i]) begin
          ahead_q <= current[j];
        end else if (arrival[j]) begin
          ahead_q <= !(current[i] && last_q[i]);
        end
      end
      assign ahead[i][j] = ahead_q;
      assign ahead[j][i] = !ahead_q;
    end
  end

  // oldest candidate
  always_comb begin
    pick_o = '0;
    for (int c = 0; c < int'(NumCtx); c++) begin
      if (candidates[c] && ((ahead[c] | ~candidates) | (NumCtx'(1) << c)) == '1) begin
        pick_o = CtxIdxW'(c);
      end
    end
  end

  assign start_o = !busy_i && !charge0_q && !charge1_q && (candidates != '0);

  `ITH_ASSERT(strict_start_paid, start_o && !share_lending_i |-> !bucket_q[pick_o][BucketW-1])
  `ITH_ASSERT(start_needs_work, start_o |-> can_start_i[pick_o])
  `ITH_ASSERT(pick_oldest,
              start_o |-> (candidates & ~ahead[pick_o] & ~(NumCtx'(1) << pick_o)) == '0)

endmodule
