// Strip scheduler of vdwt. Each context holds a token bucket in vdwt cycles
// times S (the sum of the enabled weights). It earns its weight every cycle
// while it has a job, and without a job only back up to zero, and pays a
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
  localparam int unsigned Settle = 2 * NumCtx;
  localparam int unsigned SettleW = $clog2(Settle + 1);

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
  logic [NumCtx-1:0] present, fresh_q;
  logic [SettleW-1:0] settle_q;
  logic settled;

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
  // strip's start. Without a job it earns only back up to zero, and in strict
  // share it drops what it saved while waiting in its last job. Its balance
  // when a job arrives then follows from its own jobs alone, not from how long
  // other contexts held vdwt before. Lending keeps the savings, because the
  // contexts that wait there behind borrowed strips would lose share by them.
  // A borrowed strip is charged only above the floor.
  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_bucket
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bucket_q[c] <= '0;
      end else begin
        logic earn;
        logic signed [BucketW-1:0] base, gain, pay;
        earn = active_i[c] ? (!fresh_q[c] && bucket_q[c] < $signed(cap_q)) : bucket_q[c][BucketW-1];
        base = (active_i[c] || share_lending_i || bucket_q[c][BucketW-1]) ? bucket_q[c] : '0;
        gain = earn ? $signed(BucketW'(weight_i[c])) : '0;
        pay = (charge1_q && charge1_ctx_q == CtxIdxW'(c) && (bucket_q[c] > -$signed(cap_q))) ?
            $signed(charge_amount_q) : '0;
        bucket_q[c] <= base + gain - pay;
      end
    end

    `ITH_ASSERT(
        idle_saves_nothing,
        !$past(active_i[c]) && !$past(share_lending_i) |-> bucket_q[c] < $signed(BucketW'(256)))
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

  // Arrival settling
  // Segments that close together reach vdwt one a clock in an order set by
  // upstream, so after a job arrives no strip starts for Settle clocks, and
  // the contexts that arrived meanwhile start to earn together when it ends.
  // The jobs of such a burst then queue by index even when vdwt is idle, and
  // their next strips come due in the same clock. A lone context has nobody
  // to queue behind and is not held.
  assign present = ctx_enable_i | active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      fresh_q  <= '0;
    end else begin
      if (arrival != '0 && (present & (present - NumCtx'(1))) != '0) begin
        settle_q <= SettleW'(Settle - 1);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SettleW'(1);
      end
      fresh_q <= settled ? '0 : ((fresh_q | arrival) & active_i);
    end
  end

  assign settled = (settle_q == '0) && (arrival == '0 || (present & (present - NumCtx'(1))) == '0);
  assign start_o = !busy_i && !charge0_q && !charge1_q && settled && (candidates != '0);

  `ITH_ASSERT(strict_start_paid, start_o && !share_lending_i |-> !bucket_q[pick_o][BucketW-1])
  `ITH_ASSERT(start_needs_work, start_o |-> can_start_i[pick_o])
  `ITH_ASSERT(pick_oldest,
              start_o |-> (candidates & ~ahead[pick_o] & ~(NumCtx'(1) << pick_o)) == '0)

endmodule
