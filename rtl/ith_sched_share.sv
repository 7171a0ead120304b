// Strict-share token buckets for the lanes. Each context's bucket, in lane
// cycles times S (the sum of the enabled weights), gains N * weight a clock up
// to its cap, loses the larger of the estimate and the group's treeprep load
// (N * 32 NB lane cycles) times S at a dispatch and is corrected by the reported
// error times S. The products with S come from two pipelined multipliers, so a
// charge or correction reaches its bucket a few clocks after the event.

module ith_sched_share
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned EstimateW = CycleW,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned ErrorW = EstimateW + 2,
    localparam int unsigned SumW = 12,
    localparam int unsigned BucketW = 44
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                               strict_i,
    input logic [  NumCtx-1:0]                active_i,
    input logic [  NumCtx-1:0][          7:0] weight_i,
    input logic [  NumCtx-1:0][          7:0] nb_m1_i,
    input logic [NumLanes-1:0]                lane_enable_i,
    input logic [  NumCtx-1:0][EstimateW-1:0] estimate_i,

    // dispatch, one clock after the decision
    input logic               charge_valid_i,
    input logic [CtxIdxW-1:0] charge_ctx_i,

    // lane report: error = reported cycles - estimate
    input logic                      error_valid_i,
    input logic        [CtxIdxW-1:0] error_ctx_i,
    input logic signed [ ErrorW-1:0] error_i,

    output logic [NumCtx-1:0] ok_o,
    output logic [  SumW-1:0] sum_o,
    output logic [ CtxIdxW:0] active_count_o
);

  `include "ith_assert.svh"

  localparam int unsigned ProductW = ErrorW + SumW;
  localparam int unsigned ProductSlotW = CtxIdxW + 1;
  localparam int unsigned SettleClocks = 16;
  localparam int unsigned CapShift = 10;

  // S, N and K
  logic [SumW-1:0] sum_q;
  logic [3:0] lanes_q;
  logic [CtxIdxW:0] count_q;
  logic [NumCtx-1:0] active_q;
  logic strict_q;
  logic restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      lanes_q <= '0;
      count_q <= '0;
      active_q <= '0;
      strict_q <= 1'b0;
    end else begin
      logic [SumW-1:0] sum;
      logic [3:0] lanes;
      logic [CtxIdxW:0] count;
      sum   = '0;
      count = '0;
      for (int c = 0; c < NumCtx; c++) begin
        if (active_i[c]) begin
          sum   = sum + SumW'(weight_i[c]);
          count = count + 1'b1;
        end
      end
      lanes = '0;
      for (int l = 0; l < NumLanes; l++) lanes = lanes + 4'(lane_enable_i[l]);
      sum_q <= sum;
      count_q <= count;
      lanes_q <= lanes;
      active_q <= active_i;
      strict_q <= strict_i;
    end
  end

  assign sum_o = sum_q;
  assign active_count_o = count_q;

  // Buckets restart when the enabled set changes and are held at zero in
  // lending mode; refilling waits until the products with the new S are ready.
  logic [4:0] settle_q;
  logic settled_q;
  assign restart = (active_q != active_i) || !strict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= 5'(SettleClocks);
      settled_q <= 1'b0;
    end else if (restart) begin
      settle_q  <= 5'(SettleClocks);
      settled_q <= 1'b0;
    end else begin
      if (settle_q != '0) settle_q <= settle_q - 1'b1;
      settled_q <= (settle_q <= 5'd1);
    end
  end

  // gain per clock, N * weight
  logic [NumCtx-1:0][11:0] gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [11:0] gain;
        gain = '0;
        for (int b = 0; b < 4; b++) begin
          if (lanes_q[b]) gain = gain + (12'(weight_i[c]) << b);
        end
        gain_q[c] <= gain;
      end
    end
  end

  // Charge before its product with S. A group costs treeprep 32 NB clocks
  // whatever it costs the lanes, so we charge at least that time in lane
  // cycles. Otherwise a context of cheap groups, such as a saturated one, can
  // take treeprep for most of its clocks within its lane share.
  localparam int unsigned LoadW = 18;
  logic [NumCtx-1:0][LoadW-1:0] load_q;
  logic [NumCtx-1:0][EstimateW-1:0] charge_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
      charge_base_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [LoadW-1:0] group_load, load;
        group_load = LoadW'({1'b0, nb_m1_i[c]} + 9'd1) << 5;
        load = '0;
        for (int b = 0; b < 4; b++) begin
          if (lanes_q[b]) load = load + (group_load << b);
        end
        load_q[c] <= load;
        charge_base_q[c] <= (estimate_i[c] > EstimateW'(load_q[c])) ? estimate_i[c] :
            EstimateW'(load_q[c]);
      end
    end
  end

  // Charges and caps: one multiplier visits charge and weight of every
  // context in turn.
  logic [ProductSlotW-1:0] slot_q;
  logic product_valid;
  logic [ProductSlotW-1:0] product_slot;
  logic signed [ProductW-1:0] product;
  logic signed [ErrorW-1:0] slot_value;
  logic [NumCtx-1:0][ProductW-1:0] charge_q;
  logic [NumCtx-1:0][ProductW-1:0] cap_q;

  always_comb begin
    logic [CtxIdxW-1:0] c;
    c = slot_q[ProductSlotW-1:1];
    if (slot_q[0]) begin
      slot_value = ErrorW'($signed({1'b0, weight_i[c], CapShift'(0)}));
    end else begin
      slot_value = ErrorW'($signed({1'b0, charge_base_q[c]}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (slot_q == ProductSlotW'(2 * NumCtx - 1)) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  ith_sched_mul #(
      .AW  (ErrorW),
      .TagW(ProductSlotW)
  ) u_products (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .tag_i    (slot_q),
      .a_i      (slot_value),
      .b_i      (sum_q),
      .valid_o  (product_valid),
      .tag_o    (product_slot),
      .product_o(product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
      cap_q <= '0;
    end else if (product_valid) begin
      if (product_slot[0]) begin
        cap_q[product_slot[ProductSlotW-1:1]] <= product;
      end else begin
        charge_q[product_slot[ProductSlotW-1:1]] <= product;
      end
    end
  end

  // corrections from the lane reports
  logic correct_valid;
  logic [CtxIdxW-1:0] correct_ctx;
  logic signed [ProductW-1:0] correction;

  ith_sched_mul #(
      .AW  (ErrorW),
      .TagW(CtxIdxW)
  ) u_corrections (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (error_valid_i),
      .tag_i    (error_ctx_i),
      .a_i      (error_i),
      .b_i      (sum_q),
      .valid_o  (correct_valid),
      .tag_o    (correct_ctx),
      .product_o(correction)
  );

  // Charge and correction of each context are summed a clock before the
  // bucket takes them, so the bucket adds three terms at most.
  logic signed [BucketW-1:0] adjust_q[NumCtx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adjust_q <= '{default: '0};
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic signed [BucketW-1:0] charge, fix;
        charge = '0;
        fix = '0;
        if (charge_valid_i && charge_ctx_i == CtxIdxW'(c)) begin
          charge = BucketW'($signed({1'b0, charge_q[c]}));
        end
        if (correct_valid && correct_ctx == CtxIdxW'(c)) begin
          fix = BucketW'(correction);
        end
        adjust_q[c] <= -charge - fix;
      end
    end
  end

  logic signed [BucketW-1:0] bucket_q[NumCtx];
  logic [NumCtx-1:0] full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_q <= '{default: '0};
      full_q   <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic signed [BucketW-1:0] gain;
        gain = '0;
        if (!full_q[c] && settled_q && active_q[c]) gain = BucketW'(gain_q[c]);
        if (restart || !active_q[c]) begin
          bucket_q[c] <= '0;
        end else begin
          bucket_q[c] <= bucket_q[c] + gain + adjust_q[c];
        end
        full_q[c] <= (bucket_q[c] >= BucketW'($signed({1'b0, cap_q[c]})));
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ok
    assign ok_o[c] = !strict_q || !bucket_q[c][BucketW-1];
  end

  `ITH_ASSERT_INIT(sum_fits, NumCtx * 255 < (1 << SumW))
  `ITH_ASSERT_INIT(load_fits, LoadW <= EstimateW && 15 * 256 * 32 < (1 << LoadW))
  // two bits of headroom at either end
  localparam logic signed [BucketW-1:0] BucketLimit = $signed(BucketW'(1) << (BucketW - 2));
  for (genvar c = 0; c < NumCtx; c++) begin : g_range
    `ITH_ASSERT(bucket_in_range, bucket_q[c] < BucketLimit && bucket_q[c] > -BucketLimit)
  end

endmodule
