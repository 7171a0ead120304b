// A context with a group ready and a non-negative bucket is chosen within the
// wait bound of the interface specification, in strict-share mode, also when the
// lane fit holds the group at the pointer

module ith_sched_wait_formal #(
    parameter int unsigned NumCtx  = 2,
    parameter int unsigned Lanes   = 2,
    parameter int unsigned LoadMax = 3,
    parameter int unsigned JobMax  = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NumCtx-1:0]      want_i,
    input logic [NumCtx-1:0]      ok_i,
    input logic [NumCtx-1:0][3:0] estimate_i,
    input logic                   load_done_i,
    input logic [ Lanes-1:0]      job_done_i,
    input logic                   hold_i
);

  localparam int unsigned QuantumShift = 2;
  localparam int unsigned Quantum = 1 << QuantumShift;
  localparam int unsigned EstimateW = 4;
  localparam int unsigned LoadW = 3;
  localparam int unsigned WaitW = 7;

  // weights 2 and 1: S = 3, K = 2
  logic [NumCtx-1:0][7:0] weight;
  for (genvar c = 0; c < NumCtx; c++) begin : g_weight
    assign weight[c] = (c == 0) ? 8'd2 : 8'd1;
  end

  logic dispatch;
  logic pick;

  // Treeprep handshake and lane choice, as in ith_sched
  logic prep_ready_q;
  logic prep_valid_q;
  logic prep_busy_q;
  logic prep_fire;
  logic lane_free_valid;
  logic lane_free;
  logic all_free;
  logic lane_hold;
  logic pick_ready;
  logic job_lane_q;
  logic load_lane_q;
  logic [Lanes-1:0][1:0] held_q;
  logic [Lanes-1:0][1:0] loaded_q;

  assign prep_fire = prep_valid_q && !prep_busy_q;

  always_comb begin
    lane_free_valid = 1'b0;
    lane_free = '0;
    all_free = 1'b1;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (held_q[l] < 2'd2) begin
        lane_free_valid = 1'b1;
        lane_free = 1'(l);
      end else begin
        all_free = 1'b0;
      end
    end
  end

  // The fit rule may hold the group at the pointer while some lane is busy.
  // Once every lane has had a free bank for SettleClocks with no dispatch the
  // least loaded lane fits, as the dispatcher asserts, so the hold is forced off.
  localparam int unsigned SettleClocks = 8;
  logic [3:0] all_free_clocks_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !all_free || dispatch) all_free_clocks_q <= '0;
    else if (all_free_clocks_q != 4'(SettleClocks)) all_free_clocks_q <= all_free_clocks_q + 1'b1;
  end

  assign lane_hold = hold_i && (all_free_clocks_q < 4'(SettleClocks));
  assign pick_ready = !prep_valid_q && prep_ready_q && !prep_busy_q && lane_free_valid && !lane_hold;

  ith_sched_pick #(
      .NumCtx      (NumCtx),
      .QuantumShift(QuantumShift),
      .EstimateW   (EstimateW),
      .DeficitW    (8)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strict_i      (1'b1),
      .weight_i      (weight),
      .want_i        (want_i),
      .ok_i          (ok_i),
      .estimate_i    (estimate_i),
      .ready_i       (pick_ready),
      .error_valid_i (1'b0),
      .error_ctx_i   ('0),
      .error_i       ('0),
      .dispatch_o    (dispatch),
      .ctx_o         (pick),
      .charge_valid_o(),
      .charge_ctx_o  (),
      .weight_sum_i  (12'd3),
      .active_count_i(2'd2)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) rst_ni == started_q);

  // every estimate at least one quantum, as ith_sched keeps it
  for (genvar c = 0; c < NumCtx; c++) begin : g_estimate
    assume property (@(posedge clk_i) estimate_i[c] >= EstimateW'(Quantum));
  end

  // Treeprep loads a group in 1 to LoadMax clocks. A lane holds up to two
  // groups, from the dispatch on; it codes a loaded group and finishes it
  // within JobMax clocks.
  logic [LoadW-1:0] load_age_q;
  logic [Lanes-1:0][LoadW-1:0] job_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prep_ready_q <= 1'b0;
      prep_valid_q <= 1'b0;
      prep_busy_q <= 1'b0;
      job_lane_q <= '0;
      load_lane_q <= '0;
      load_age_q <= '0;
      held_q <= '0;
      loaded_q <= '0;
      job_age_q <= '0;
    end else begin
      logic [Lanes-1:0][1:0] held, loaded;
      held   = held_q;
      loaded = loaded_q;

      prep_ready_q <= !prep_busy_q && !prep_valid_q;
      if (prep_fire) prep_valid_q <= 1'b0;
      if (dispatch) begin
        prep_valid_q <= 1'b1;
        prep_ready_q <= 1'b0;
        job_lane_q   <= lane_free;
      end
      if (prep_fire) begin
        prep_busy_q <= 1'b1;
        load_lane_q <= job_lane_q;
        load_age_q  <= '0;
        held[job_lane_q] = held[job_lane_q] + 1'b1;
      end else if (prep_busy_q && load_done_i) begin
        prep_busy_q <= 1'b0;
        loaded[load_lane_q] = loaded[load_lane_q] + 1'b1;
      end else if (prep_busy_q) begin
        load_age_q <= load_age_q + 1'b1;
      end

      for (int l = 0; l < Lanes; l++) begin
        if (loaded_q[l] != '0 && job_done_i[l]) begin
          held[l]   = held[l] - 1'b1;
          loaded[l] = loaded[l] - 1'b1;
          job_age_q[l] <= '0;
        end else if (loaded_q[l] != '0) begin
          job_age_q[l] <= job_age_q[l] + 1'b1;
        end
      end
      held_q   <= held;
      loaded_q <= loaded;
    end
  end

  assume property (@(posedge clk_i) !prep_busy_q || load_age_q < LoadW'(LoadMax - 1) || load_done_i);
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assume property (@(posedge clk_i) loaded_q[l] == '0 || job_age_q[l] < LoadW'(JobMax - 1) ||
                     job_done_i[l]);
  end

  // Wait of each context: clocks with a group ready and a non-negative bucket
  // before it is chosen. B = (S - w + K) * D + 8, D = max(T, J) + 4.
  localparam int unsigned Dispatch = ((LoadMax > JobMax) ? LoadMax : JobMax) + 4;
  logic [NumCtx-1:0][WaitW-1:0] wait_q;
  logic [NumCtx-1:0][WaitW-1:0] bound;
  logic strict_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      strict_q <= 1'b0;
    end else begin
      strict_q <= 1'b1;
      for (int c = 0; c < NumCtx; c++) begin
        if (strict_q && want_i[c] && ok_i[c] && !(dispatch && pick == 1'(c))) begin
          if (wait_q[c] != '1) wait_q[c] <= wait_q[c] + 1'b1;
        end else begin
          wait_q[c] <= '0;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_bound
    assign bound[c] = WaitW'((3 - 32'(weight[c]) + 2) * Dispatch + 8);
    wait_within_bound :
    assert property (@(posedge clk_i) !rst_ni || wait_q[c] <= bound[c]);
  end

  // a context chosen after a wait, within the proof
  chosen_after_wait :
  cover property (@(posedge clk_i) rst_ni && dispatch && wait_q[pick] > WaitW'(2 * Dispatch));

  // a dispatch right after a hold that every lane being free ended
  hold_forced_off :
  cover property (@(posedge clk_i) rst_ni && dispatch && hold_i);

endmodule
