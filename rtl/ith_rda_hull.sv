// Hull of each group's cutoffs at one record a clock. A record is dropped when
// its distortion does not pass the last kept record's, which is always the top
// of the hull, so drops never reach the decision. Each kept record has its
// slope bin worked out ahead against the last three kept records, the point
// under the top as it stood two clocks before, and the origin. The decision
// then pushes, or pops the top and pushes against the point below it, in one
// clock whenever that point is one of those. Any other pop takes two more
// clocks while the bin against the new top is worked out again. A finished
// group goes to the finalize stage in one of two stack banks, so the next
// group is built while the last one is written out.

module ith_rda_hull
  import ith_pkg::*;
  import ith_rda_pkg::*;
#(
    parameter int unsigned SegIdxW = 3,
    parameter int unsigned InDepth = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    cut_valid_i,
    output logic    cut_ready_o,
    input  cutoff_t cut_i,

    output logic                    grp_valid_o,
    input  logic                    grp_ready_i,
    output hull_grp_t               grp_o,
    output logic      [SegIdxW-1:0] grp_seg_o,
    input  logic                    fin_busy_i,
    input  logic                    fin_re_i,
    input  logic      [ StackW-1:0] fin_raddr_i,
    output point_t                  fin_rdata_o
);

  `include "ith_assert.svh"

  localparam int unsigned InCountW = $clog2(InDepth + 3);
  // bins against the top, the two kept records before it, the point under
  // the top and the origin
  localparam int unsigned Kept = 3;
  localparam int unsigned CandBelow = Kept;
  localparam int unsigned Cands = Kept + 2;
  localparam int unsigned CandTop = 0;
  localparam int unsigned CandOrigin = Kept + 1;

  typedef struct packed {
    logic [KeptIdW-1:0] id;
    point_t             point;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [KeptIdW-1:0] id;
    logic [RateW-1:0]   rate;
    logic [DistW-1:0]   distortion;
  } cand_t;

  typedef struct packed {
    logic [SegIdxW-1:0]   seg;
    logic [GroupW-1:0]    group;
    logic [BitplaneW-1:0] top;
    logic                 empty;
    logic                 first;
    logic                 last;
    logic                 keep;
    logic [KeptIdW-1:0]   id;
    logic [ChunkW-1:0]    chunk;
    logic [RateW-1:0]     rate;
    logic [DistW-1:0]     distortion;
  } item_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  // The drop runs on every record as it arrives, and only kept records and
  // group ends are queued, so the queue need only cover the decision's pops.
  logic in_valid_q;
  // the epoch is not needed here
  // verilator lint_off UNUSEDSIGNAL
  cutoff_t in_rec_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [InCountW-1:0] queue_count;

  assign cut_ready_o = (queue_count < InCountW'(InDepth - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_rec_q   <= '0;
    end else begin
      in_valid_q <= cut_valid_i && cut_ready_o;
      if (cut_valid_i && cut_ready_o) in_rec_q <= cut_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Drop against the last kept record
  // ---------------------------------------------------------------------------

  logic open_q;
  logic first_q;
  logic [TagW-1:0] tag_q;
  logic [ChunkW-1:0] seq_q;
  logic [SegIdxW-1:0] open_seg_q;
  logic [GroupW-1:0] open_group_q;
  logic [DistW-1:0] kept_dist_q;

  item_t filter_item;
  logic filter_pass;

  logic in_valid;
  // verilator lint_off UNUSEDSIGNAL
  cutoff_t in_rec;
  // verilator lint_on UNUSEDSIGNAL
  assign in_valid = in_valid_q;
  assign in_rec   = in_rec_q;

  always_comb begin
    filter_item.seg = SegIdxW'({in_rec.ctx, in_rec.slot});
    filter_item.group = in_rec.group;
    filter_item.top = in_rec.top;
    filter_item.empty = in_rec.empty;
    filter_item.first = !open_q || first_q;
    filter_item.last = in_rec.last;
    filter_item.keep = !in_rec.empty && (in_rec.distortion > (open_q ? kept_dist_q : '0));
    filter_item.id = {open_q ? tag_q : tag_q + 1'b1, open_q ? seq_q : '0};
    filter_item.chunk = in_rec.chunk;
    filter_item.rate = in_rec.rate;
    filter_item.distortion = in_rec.distortion;
    // a dropped record goes on only to open or close its group
    filter_pass = in_valid && (filter_item.keep || filter_item.last);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      first_q <= 1'b0;
      tag_q <= '0;
      seq_q <= '0;
      open_seg_q <= '0;
      open_group_q <= '0;
      kept_dist_q <= '0;
    end else if (in_valid) begin
      open_q <= !in_rec.last;
      open_seg_q <= filter_item.seg;
      open_group_q <= in_rec.group;
      if (!open_q) begin
        tag_q <= tag_q + 1'b1;
        kept_dist_q <= '0;
        seq_q <= '0;
      end
      first_q <= filter_item.first && !filter_pass;
      if (filter_item.keep) begin
        kept_dist_q <= in_rec.distortion;
        seq_q <= filter_item.id[ChunkW-1:0] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps to the candidates, then their bins
  // ---------------------------------------------------------------------------

  point_t top_q, below_q;
  logic [KeptIdW-1:0] below_id_q;
  logic deciding, pop_top, fast_pop, slow_pop, push, finish, hand_over;
  logic [StackW-1:0] depth_q;

  logic pass_valid_q, step_valid_q, bin_valid_q;
  item_t pass_item_q, step_item_q, bin_item_q;
  cand_t [Kept-1:0] pass_kept_q;
  cand_t [Cands-1:0] cand;
  logic [Cands-1:0][DistW-1:0] step_dist_q;
  logic [Cands-1:0][RateW-1:0] step_rate_q;
  logic [Cands-1:0] step_valid_cand_q, bin_valid_cand_q;
  logic [Cands-1:0][KeptIdW-1:0] step_id_q, bin_id_q;
  logic [Cands-1:0][SlopeW-1:0] bin_q;

  // The point under the top is taken from the decision stage as it stands;
  // its name tells the decision whether it is still there.
  always_comb begin
    cand[Kept-1:0]   = pass_kept_q;
    cand[CandBelow]  = {depth_q >= StackW'(2), below_id_q, below_q.rate, below_q.distortion};
    cand[CandOrigin] = {1'b1, KeptIdW'(0), RateW'(0), DistW'(0)};
    if (!pass_kept_q[0].valid) cand[CandTop] = cand[CandOrigin];
  end

  // Each stage moves when the next one is empty or moving, so a dropped record
  // leaves no gap behind it.
  logic pass_take, step_take, bin_take;
  assign bin_take  = !bin_valid_q || finish;
  assign step_take = !step_valid_q || bin_take;
  assign pass_take = !pass_valid_q || step_take;

  logic queue_valid, queue_in_ready;
  item_t queue_out;
  cand_t [Kept-1:0] kept_q;

  ith_fifo_ram #(
      .Width($bits(item_t)),
      .Depth(InDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (filter_pass),
      .in_ready_o (queue_in_ready),
      .in_data_i  (filter_item),
      .out_valid_o(queue_valid),
      .out_ready_i(pass_take),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
      pass_item_q <= '0;
      pass_kept_q <= '0;
      kept_q <= '0;
    end else if (pass_take) begin
      pass_valid_q <= queue_valid;
      if (queue_valid) begin
        // the last three kept records of the group, ahead of this one
        pass_item_q <= queue_out;
        pass_kept_q <= queue_out.first ? '0 : kept_q;
        if (queue_out.keep) begin
          kept_q <= {
            queue_out.first ? '0 : kept_q[Kept-2:0],
            {1'b1, queue_out.id, queue_out.rate, queue_out.distortion}
          };
        end else if (queue_out.first) begin
          kept_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_item_q <= '0;
      step_dist_q <= '0;
      step_rate_q <= '0;
      step_valid_cand_q <= '0;
      step_id_q <= '0;
    end else if (step_take) begin
      step_valid_q <= pass_valid_q;
      step_item_q  <= pass_item_q;
      for (int c = 0; c < Cands; c++) begin
        step_dist_q[c] <= pass_item_q.distortion - cand[c].distortion;
        step_rate_q[c] <= pass_item_q.rate - cand[c].rate;
        step_valid_cand_q[c] <= cand[c].valid;
        step_id_q[c] <= cand[c].id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
      bin_item_q <= '0;
      bin_valid_cand_q <= '0;
      bin_id_q <= '0;
      bin_q <= '0;
    end else if (bin_take) begin
      bin_valid_q <= step_valid_q;
      bin_item_q <= step_item_q;
      bin_valid_cand_q <= step_valid_cand_q;
      bin_id_q <= step_id_q;
      for (int c = 0; c < Cands; c++) begin
        bin_q[c] <= slope_bin(step_dist_q[c], step_rate_q[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  // The stack keeps its top and the point below it in registers and the rest in
  // the bank RAM, entry k holding point k.
  typedef enum logic [1:0] {
    DECIDE_RUN,
    DECIDE_STEP,
    DECIDE_BIN
  } decide_state_e;

  decide_state_e state_q;
  logic [KeptIdW-1:0] top_id_q;
  logic bank_q;
  logic [SegIdxW-1:0] seg_q;
  logic [GroupW-1:0] group_q;
  logic [BitplaneW-1:0] group_top_q;
  logic group_empty_q;

  // bin against the new top after a slow pop
  logic [DistW-1:0] redo_dist_q;
  logic [RateW-1:0] redo_rate_q;
  logic [SlopeW-1:0] redo_bin_q;

  logic opening;
  logic [StackW-1:0] cur_depth;
  point_t cur_top, cur_below, new_point;
  logic [SlopeW-1:0] below_bin;
  logic below_known;
  logic [StackW-1:0] next_depth;

  always_comb begin
    opening = bin_item_q.first && (state_q == DECIDE_RUN);
    cur_depth = opening ? '0 : depth_q;
    cur_top = (cur_depth == '0) ? '0 : top_q;
    cur_below = (cur_depth < StackW'(2)) ? '0 : below_q;

    // the bin against the point under the top, when it was worked out ahead
    below_known = 1'b0;
    below_bin = bin_q[CandOrigin];
    if (cur_depth == StackW'(1)) begin
      below_known = 1'b1;
    end else begin
      for (int c = 1; c < CandOrigin; c++) begin
        if (bin_valid_cand_q[c] && bin_id_q[c] == below_id_q) begin
          below_known = 1'b1;
          below_bin   = bin_q[c];
        end
      end
    end

    deciding = bin_valid_q && (state_q == DECIDE_RUN || state_q == DECIDE_BIN);
    new_point.rate = bin_item_q.rate;
    new_point.distortion = bin_item_q.distortion;
    new_point.chunk = bin_item_q.chunk;
    new_point.bin = (state_q == DECIDE_BIN) ? redo_bin_q : bin_q[CandTop];

    // a step without rate has bin BinMax, so the compare alone pops it
    pop_top = deciding && bin_item_q.keep && (cur_depth != '0) && (new_point.bin >= cur_top.bin);
    fast_pop = pop_top && below_known && (cur_depth == StackW'(1) || below_bin < cur_below.bin);
    slow_pop = pop_top && !fast_pop;
    if (fast_pop) new_point.bin = below_bin;

    hand_over = !grp_valid_o && !fin_busy_i;
    finish = deciding && !slow_pop && (!bin_item_q.last || hand_over);
    push = finish && bin_item_q.keep;
    next_depth = cur_depth;
    if (push && !fast_pop) next_depth = cur_depth + 1'b1;
  end


  // stack banks
  logic stack_we_q, stack_wbank_q;
  logic [StackW-1:0] stack_waddr_q, stack_raddr;
  entry_t stack_wdata_q;
  entry_t [1:0] bank_rdata;
  logic bypass_q;
  entry_t bypass_data_q;
  entry_t below_load;

  assign stack_raddr = depth_q - StackW'(2);
  assign below_load  = bypass_q ? bypass_data_q : bank_rdata[bank_q];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic own;
    assign own = (bank_q == 1'(b));
    ith_ram_1r1w #(
        .Depth(StackDepth),
        .Width($bits(entry_t))
    ) u_stack (
        .clk_i  (clk_i),
        .we_i   (stack_we_q && stack_wbank_q == 1'(b)),
        .waddr_i(stack_waddr_q),
        .wdata_i(stack_wdata_q),
        .re_i   (own ? 1'b1 : fin_re_i),
        .raddr_i(own ? stack_raddr : fin_raddr_i),
        .rdata_o(bank_rdata[b])
    );
  end

  assign fin_rdata_o = bank_rdata[!bank_q].point;

  logic grp_valid_q;
  hull_grp_t grp_q;
  logic [SegIdxW-1:0] grp_seg_q;
  assign grp_valid_o = grp_valid_q;
  assign grp_o = grp_q;
  assign grp_seg_o = grp_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DECIDE_RUN;
      top_q <= '0;
      top_id_q <= '0;
      below_q <= '0;
      below_id_q <= '0;
      depth_q <= '0;
      bank_q <= 1'b0;
      seg_q <= '0;
      group_q <= '0;
      group_top_q <= '0;
      group_empty_q <= 1'b0;
      redo_dist_q <= '0;
      redo_rate_q <= '0;
      redo_bin_q <= '0;
      stack_we_q <= 1'b0;
      stack_wbank_q <= 1'b0;
      stack_waddr_q <= '0;
      stack_wdata_q <= '0;
      bypass_q <= 1'b0;
      bypass_data_q <= '0;
      grp_valid_q <= 1'b0;
      grp_q <= '0;
      grp_seg_q <= '0;
    end else begin
      stack_we_q <= push && !fast_pop && (cur_depth >= StackW'(2));
      stack_wbank_q <= bank_q;
      stack_waddr_q <= cur_depth - 1'b1;
      stack_wdata_q <= {below_id_q, cur_below};
      // A pending write is always the push of the clock before, which left
      // the depth two above its address, so it is the entry read now.
      bypass_q <= stack_we_q && (stack_wbank_q == bank_q);
      bypass_data_q <= stack_wdata_q;

      if (grp_valid_q && grp_ready_i) grp_valid_q <= 1'b0;

      // slow pop: the point under the new top arrives from the bank
      if (state_q == DECIDE_STEP) begin
        below_q <= (depth_q < StackW'(2)) ? '0 : below_load.point;
        below_id_q <= below_load.id;
        redo_bin_q <= slope_bin(redo_dist_q, redo_rate_q);
        state_q <= DECIDE_BIN;
      end

      if (deciding && opening) begin
        seg_q <= bin_item_q.seg;
        group_q <= bin_item_q.group;
        group_top_q <= bin_item_q.top;
        group_empty_q <= bin_item_q.empty;
      end

      if (slow_pop) begin
        top_q <= cur_below;
        top_id_q <= below_id_q;
        depth_q <= cur_depth - 1'b1;
        redo_dist_q <= bin_item_q.distortion - cur_below.distortion;
        redo_rate_q <= bin_item_q.rate - cur_below.rate;
        state_q <= DECIDE_STEP;
      end else if (finish) begin
        state_q <= DECIDE_RUN;
        depth_q <= next_depth;
        if (push) begin
          top_q <= new_point;
          top_id_q <= bin_item_q.id;
          if (!fast_pop) begin
            below_q <= cur_top;
            below_id_q <= top_id_q;
          end
        end
        if (bin_item_q.last) begin
          grp_valid_q <= 1'b1;
          grp_q.bank <= bank_q;
          grp_q.group <= opening ? bin_item_q.group : group_q;
          grp_q.top_bitplane <= opening ? bin_item_q.top : group_top_q;
          grp_q.empty <= opening ? bin_item_q.empty : group_empty_q;
          grp_q.depth <= next_depth;
          grp_q.top <= push ? new_point : cur_top;
          grp_q.below <= (push && !fast_pop) ? cur_top : cur_below;
          grp_seg_q <= opening ? bin_item_q.seg : seg_q;
          bank_q <= !bank_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(grp, grp_valid_o, grp_ready_i, grp_o)
  `ITH_ASSERT(records_of_one_group_together,
              in_valid && open_q |-> in_rec.group == open_group_q && filter_item.seg == open_seg_q)
  `ITH_ASSERT(stack_in_range, depth_q < StackW'(StackDepth - 1))
  `ITH_ASSERT(push_only_above_top, push |-> bin_item_q.distortion > cur_top.distortion)
  `ITH_ASSERT(bins_fall_along_hull,
              push && !fast_pop && cur_depth != '0 |-> new_point.bin < cur_top.bin)
  `ITH_ASSERT(bins_fall_after_fast_pop,
              push && fast_pop && cur_depth > StackW'(1) |-> new_point.bin < cur_below.bin)
  `ITH_ASSERT(
      top_is_last_kept,
      deciding && state_q == DECIDE_RUN && !opening && cur_depth != '0 && bin_item_q.keep |-> bin_id_q[CandTop] == top_id_q)
  `ITH_ASSERT(pending_write_is_read, stack_we_q |-> stack_waddr_q == stack_raddr)
  `ITH_ASSERT(hand_over_to_idle_finalize, grp_valid_o |-> !fin_busy_i)
  `ITH_ASSERT(queue_never_refuses, filter_pass |-> queue_in_ready)

endmodule
