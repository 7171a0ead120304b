// Group cost estimates. A context is charged its estimate at each dispatch
// and corrected by the report's error. After reset, an enable or a job start
// the estimate is the worst case of the segment being coded. It takes the
// first report whole, then moves an eighth of the way towards each further
// report, kept between one quantum and the worst case.

module ith_sched_estimate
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

    input geom_t [NumCtx-1:0] geom_i,
    input logic  [NumCtx-1:0] job_start_i,

    // coding heads
    // verilator lint_off UNUSEDSIGNAL
    input seg_rec_t [NumCtx-1:0][Records-1:0] rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumCtx-1:0][RecW-1:0] code_ptr_i,
    output logic [NumCtx-1:0] code_ready_o,
    output logic [NumCtx-1:0][CapBaseW-1:0] cap_next_o,

    // dispatches and reports
    input logic dispatch_i,
    input logic [CtxIdxW-1:0] dispatch_ctx_i,
    input logic done_valid_i,
    input logic [CtxIdxW-1:0] done_ctx_i,
    input logic [CycleW-1:0] done_cycles_i,

    output logic [NumCtx-1:0][EstimateW-1:0] estimate_o,
    output logic [NumCtx-1:0] trial_o,
    output logic error_valid_o,
    output logic [CtxIdxW-1:0] error_ctx_o,
    output logic signed [EstimateW+1:0] error_o
);

  `include "ith_assert.svh"

  localparam int unsigned Quantum = 1 << QuantumShift;
  // clocks for a new estimate to reach the bucket's charge products
  localparam int unsigned TrialSettle = 4 * NumCtx + 8;
  localparam int unsigned TrialW = $clog2(TrialSettle + 1);

  logic [NumCtx-1:0][EstimateW-1:0] estimate_q;
  logic [NumCtx-1:0][EstimateW-1:0] estimate_d;
  logic [NumCtx-1:0] seeded_q;
  logic [NumCtx-1:0] trial_q;
  logic [NumCtx-1:0][TrialW-1:0] trial_wait_q;
  logic [NumCtx-1:0][EstimateW-1:0] worst_q;

  assign estimate_o = estimate_q;
  assign trial_o = trial_q;

  // The bin cap base of the coding head is registered from the head record
  // and a registered NB, off the path from the geometry input, so a new
  // coding head waits a clock before it starts.
  logic [NumCtx-1:0][CapBaseW-1:0] cap_next_q;
  logic [NumCtx-1:0][RecW-1:0] cap_ptr_q;
  logic [NumCtx-1:0][BandCntW-1:0] bands_q;
  logic [NumCtx-1:0] head_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_next_q  <= '0;
      cap_ptr_q   <= '0;
      bands_q     <= '0;
      head_open_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        bands_q[c] <= BandCntW'(geom_i[c].nb_m1) + 1'b1;
        cap_ptr_q[c] <= code_ptr_i[c];
        cap_next_q[c] <= CapBaseW'(rec_i[c][code_ptr_i[c]].cfg.bin_cap) * CapBaseW'(bands_q[c]) << 3;
        head_open_q[c] <= (rec_i[c][code_ptr_i[c]].stage != SEG_FREE);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      code_ready_o[c] = (cap_ptr_q[c] == code_ptr_i[c]);
    end
  end
  assign cap_next_o = cap_next_q;

  // Report errors reach the estimate, the deficit and the buckets a clock
  // after the report.
  logic error_valid_q;
  logic [CtxIdxW-1:0] error_ctx_q;
  logic signed [EstimateW+1:0] error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_ctx_q <= '0;
      error_q <= '0;
    end else begin
      error_valid_q <= done_valid_i;
      if (done_valid_i) begin
        error_ctx_q <= done_ctx_i;
        error_q <= $signed({2'b00, done_cycles_i}) - $signed({2'b00, estimate_q[done_ctx_i]});
      end
    end
  end

  assign error_valid_o = error_valid_q;
  assign error_ctx_o = error_ctx_q;
  assign error_o = error_q;

  // A low first guess would let every context dispatch about once a round
  // while the lanes fill, whatever its weight, so we start high and let the
  // report bring it down.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      // verilator lint_off UNUSEDSIGNAL
      logic signed [EstimateW+1:0] step, moved, over, under;
      // verilator lint_on UNUSEDSIGNAL
      step = '0;
      if (error_valid_q && error_ctx_q == CtxIdxW'(c)) begin
        step = seeded_q[c] ? error_q >>> 3 : error_q;
      end else if (!seeded_q[c]) begin
        step = $signed({2'b00, worst_q[c]}) - $signed({2'b00, estimate_q[c]});
      end
      moved = $signed({2'b00, estimate_q[c]}) + step;
      over  = $signed({2'b00, estimate_q[c]}) + step - $signed({2'b00, worst_q[c]});
      under = $signed({2'b00, estimate_q[c]}) + step - $signed((EstimateW + 2)'(Quantum));
      if (over > 0) estimate_d[c] = worst_q[c];
      else if (under < 0) estimate_d[c] = EstimateW'(Quantum);
      else estimate_d[c] = EstimateW'(moved);
    end
  end

  // Worst case from the latched NB and the segment's bin cap: twice the bins
  // of a full group row in lossy mode, 4096 cycles a band in lossless mode.
  // The cap comes from the coding head's base, which is ready a clock before
  // the segment starts. The base latched at the start comes a clock late, and
  // a lossy context's estimate was then clamped to one quantum by the worst
  // case of the previous segment, or of none.
  //
  // The worst case is held while the head record is free, because a record
  // not used since reset has a bin cap of zero and would clamp a learned
  // estimate to one quantum. After a RESET the head can wait on such a record
  // until the next segment opens.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worst_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [EstimateW-1:0] full, worst;
        full  = EstimateW'(BandCntW'(geom_i[c].nb_m1) + 1'b1) << 12;
        worst = full;
        if (!rec_i[c][code_ptr_i[c]].cfg.lossless && EstimateW'(cap_next_q[c]) < full) begin
          worst = EstimateW'(cap_next_q[c]);
        end
        if (worst < EstimateW'(Quantum)) worst = EstimateW'(Quantum);
        if (head_open_q[c] || worst_q[c] == '0) worst_q[c] <= worst;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
      seeded_q <= '0;
      trial_q <= '0;
      trial_wait_q <= '0;
    end else begin
      estimate_q <= estimate_d;
      for (int c = 0; c < NumCtx; c++) begin
        // Until its first report a context has one group at a time on the
        // lanes. That group is charged and corrected at the same worst-case
        // estimate, so the dear first charge is returned exactly. The next
        // group waits until the charge products hold the reported cost, or it
        // would be charged the worst case again with nothing to return it.
        if (dispatch_i && dispatch_ctx_i == CtxIdxW'(c) && !seeded_q[c]) trial_q[c] <= 1'b1;
        if (error_valid_q && error_ctx_q == CtxIdxW'(c) && !seeded_q[c]) begin
          seeded_q[c] <= 1'b1;
          trial_wait_q[c] <= TrialW'(TrialSettle);
        end else if (trial_wait_q[c] != '0) begin
          trial_wait_q[c] <= trial_wait_q[c] - 1'b1;
          if (trial_wait_q[c] == TrialW'(1)) trial_q[c] <= 1'b0;
        end
        // a job, or an enable, starts again from the worst case of its own
        // geometry
        if (job_start_i[c]) seeded_q[c] <= 1'b0;
      end
    end
  end

  `ITH_ASSERT(one_group_before_report, dispatch_i |-> !trial_q[dispatch_ctx_i])
  for (genvar c = 0; c < NumCtx; c++) begin : g_estimate_check
    `ITH_ASSERT(estimate_within_worst,
                seeded_q[c] |-> estimate_q[c] <= worst_q[c] || $changed(worst_q[c]))
  end

endmodule
