// Upper convex hull of each group's cutoffs at one record a clock. Records that
// do not raise the distortion are dropped on arrival, and every kept record
// has its slope bins worked out two clocks ahead against the top six stack
// points, which sit in registers, so the decision pops any run of them and
// pushes in one clock. Pops that reach a point without a known bin wait three
// clocks while the bins are worked out again. The points below the window live
// in one of two bank RAMs, and finalize reads out one group while the next is
// built in the other.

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
  // bins against the two kept records ahead, the window and the origin
  localparam int unsigned Kept = 2;
  localparam int unsigned Window = HullWindow;
  localparam int unsigned CandWindow = Kept;
  localparam int unsigned Cands = Kept + Window + 1;
  localparam int unsigned CandOrigin = Kept + Window;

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

  entry_t [Window-1:0] win_q;
  logic   [ HeldW-1:0] held_q;
  logic [StackW-1:0] depth_q, base_q;
  logic read_valid_q;
  logic [StackW-1:0] read_index_q;
  logic deciding, resolved, slow, push, finish, hand_over, spill, refill_take;

  logic pass_valid_q, step_valid_q, bin_valid_q;
  item_t pass_item_q, step_item_q, bin_item_q;
  cand_t [Kept-1:0] pass_kept_q;
  cand_t [Cands-1:0] cand;
  logic [Cands-1:0][DistW-1:0] step_dist_q;
  logic [Cands-1:0][RateW-1:0] step_rate_q;
  logic [Cands-1:0] step_valid_cand_q;
  logic [Cands-1:0][KeptIdW-1:0] step_id_q;
  logic [Cands-1:0][SlopeW-1:0] bin_q;

  // The window is taken as it stands when the record enters the step stage.
  // Only the two records ahead of it can change the hull before its decision,
  // and they are the kept candidates.
  always_comb begin
    cand[Kept-1:0] = pass_kept_q;
    for (int w = 0; w < int'(Window); w++) begin
      cand[CandWindow+w] = {
        HeldW'(w) < held_q, win_q[w].id, win_q[w].point.rate, win_q[w].point.distortion
      };
    end
    cand[CandOrigin] = {1'b1, KeptIdW'(0), RateW'(0), DistW'(0)};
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
        // the last two kept records of the group, ahead of this one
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
      for (int c = 0; c < int'(Cands); c++) begin
        step_dist_q[c] <= pass_item_q.distortion - cand[c].distortion;
        step_rate_q[c] <= pass_item_q.rate - cand[c].rate;
        step_valid_cand_q[c] <= cand[c].valid;
        step_id_q[c] <= cand[c].id;
      end
    end
  end

  // Redo of the window bins: when the decision cannot finish, the steps to the
  // window as it then stands are taken in the redo stage and their bins
  // replace the window candidates of the record in the bin stage, which is
  // held meanwhile.
  typedef enum logic [1:0] {
    DECIDE_RUN,
    DECIDE_STEP,
    DECIDE_BIN
  } decide_state_e;

  decide_state_e state_q;
  logic [Window-1:0][DistW-1:0] redo_dist_q;
  logic [Window-1:0][RateW-1:0] redo_rate_q;
  logic [Window-1:0] redo_valid_q;
  logic redo_load;
  logic [Cands-1:0][DistW-1:0] bin_dist;
  logic [Cands-1:0][RateW-1:0] bin_rate;

  assign redo_load = (state_q == DECIDE_BIN);

  always_comb begin
    bin_dist = step_dist_q;
    bin_rate = step_rate_q;
    if (redo_load) begin
      for (int w = 0; w < int'(Window); w++) begin
        bin_dist[CandWindow+w] = redo_dist_q[w];
        bin_rate[CandWindow+w] = redo_rate_q[w];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
      bin_item_q <= '0;
      bin_q <= '0;
    end else if (bin_take) begin
      bin_valid_q <= step_valid_q;
      bin_item_q  <= step_item_q;
      for (int c = 0; c < int'(Cands); c++) begin
        bin_q[c] <= slope_bin(bin_dist[c], bin_rate[c]);
      end
    end else if (redo_load) begin
      for (int w = 0; w < int'(Window); w++) begin
        bin_q[CandWindow+w] <= slope_bin(bin_dist[CandWindow+w], bin_rate[CandWindow+w]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redo_dist_q  <= '0;
      redo_rate_q  <= '0;
      redo_valid_q <= '0;
    end else if (state_q == DECIDE_STEP) begin
      for (int w = 0; w < int'(Window); w++) begin
        redo_dist_q[w]  <= bin_item_q.distortion - win_q[w].point.distortion;
        redo_rate_q[w]  <= bin_item_q.rate - win_q[w].point.rate;
        redo_valid_q[w] <= HeldW'(w) < held_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  // The top points of the stack are held in the window, win_q[0] the top, and
  // the rest in the bank RAM, entry k holding point k. Points 1 to base_q are
  // in the bank, so depth_q = base_q + held_q.
  logic bank_q;
  logic [SegIdxW-1:0] seg_q;
  logic [GroupW-1:0] group_q;
  logic [BitplaneW-1:0] group_top_q;
  logic group_empty_q;

  logic opening;
  logic [Window-1:0] present, known, pops;
  logic [Window-1:0][SlopeW-1:0] window_bin;

  // For the record in the bin stage, the candidate that each window point is,
  // one-hot, or none when its bin is not known. The names are matched as the
  // record enters the bin stage and then move with the window, so the
  // decision starts from registers.
  logic [Window-1:0][CandOrigin-1:0] sel_q, sel_source, sel_mid, sel_next;
  logic [CandOrigin-1:0] sel_top;
  logic [HeldW-1:0] pop_count, popped, held_mid, held_next;
  logic [SlopeW-1:0] new_bin;
  logic [StackW-1:0] depth_next, base_next, read_next;
  logic read_want;
  logic [2:0] base_hit, base_room;
  logic [2:0][StackW-1:0] base_low;
  logic [1:0] base_pick;
  entry_t new_entry, refill_entry;
  entry_t [Window-1:0] win_mid, win_next;
  logic closing;

  logic refill_valid_q;
  logic [StackW-1:0] refill_index_q;

  always_comb begin
    opening  = bin_item_q.first && (state_q == DECIDE_RUN);
    deciding = bin_valid_q && (state_q == DECIDE_RUN);

    // the bin of the new point against every window point it can reach
    for (int w = 0; w < int'(Window); w++) begin
      present[w] = HeldW'(w) < held_q;
      known[w] = (sel_q[w] != '0);
      window_bin[w] = '0;
      for (int c = 0; c < int'(CandOrigin); c++) begin
        window_bin[w] = window_bin[w] | (bin_q[c] & {SlopeW{sel_q[w][c]}});
      end
      // a step without rate has bin BinMax, so the compare alone pops it
      pops[w] = present[w] && known[w] && (window_bin[w] >= win_q[w].point.bin);
    end

    pop_count = '0;
    for (int w = int'(Window) - 1; w >= 0; w--) begin
      if (!pops[w]) pop_count = HeldW'(w);
    end
    if (pops == '1) pop_count = HeldW'(Window);

    // The pops stop at the origin or at a point with a known bin that stays.
    // Otherwise the point where they stop is not known yet.
    resolved = 1'b0;
    new_bin  = bin_q[CandOrigin];
    if (StackW'(pop_count) == depth_q) begin
      resolved = 1'b1;
    end else begin
      for (int w = 0; w < int'(Window); w++) begin
        if (HeldW'(w) == pop_count && present[w] && known[w]) begin
          resolved = 1'b1;
          new_bin  = window_bin[w];
        end
      end
    end
    if (!bin_item_q.keep) resolved = 1'b1;

    slow = deciding && !resolved;
    hand_over = !grp_valid_o && !fin_busy_i;
    finish = deciding && resolved && (!bin_item_q.last || hand_over);
    push = finish && bin_item_q.keep;
    closing = finish && bin_item_q.last;
    popped = ((push || slow) && bin_item_q.keep) ? pop_count : '0;

    new_entry.id = bin_item_q.id;
    new_entry.point.rate = bin_item_q.rate;
    new_entry.point.distortion = bin_item_q.distortion;
    new_entry.point.chunk = bin_item_q.chunk;
    new_entry.point.bin = new_bin;

    // pops, then the push, which sends the bottom point to the bank when the
    // window is full
    win_mid = '0;
    for (int w = 0; w < int'(Window); w++) begin
      if (w + int'(popped) < int'(Window)) win_mid[w] = win_q[w+int'(popped)];
    end
    held_mid = held_q - popped;
    spill = 1'b0;
    if (push) begin
      for (int w = int'(Window) - 1; w > 0; w--) win_mid[w] = win_mid[w-1];
      win_mid[0] = new_entry;
      if (held_mid == HeldW'(Window)) spill = 1'b1;
      else held_mid = held_mid + 1'b1;
    end
    depth_next = depth_q - StackW'(popped) + StackW'(push);

    // a point read back from the bank joins under the window if it is still
    // the one just below it
    refill_take = refill_valid_q && !closing && (held_mid < HeldW'(Window)) &&
        (refill_index_q == base_q);
    win_next = win_mid;
    held_next = held_mid;
    if (refill_take) begin
      win_next[held_mid] = refill_entry;
      held_next = held_mid + 1'b1;
    end
    base_next = base_q + StackW'(spill) - StackW'(refill_take);


    // The next read is the point below the window, or the one below that when
    // the read now in flight brings the first. The three bases the clock can
    // leave are compared early, and the decision only picks one.
    for (int k = 0; k < 3; k++) begin
      logic [StackW-1:0] base;
      base = base_q + StackW'(k) - 1'b1;
      base_hit[k] = read_valid_q && (read_index_q == base);
      base_low[k] = base_hit[k] ? base - 1'b1 : base;
      base_room[k] = base_hit[k] ? (base >= StackW'(2)) : (base != '0);
    end
    base_pick = spill ? 2'd2 : (refill_take ? 2'd0 : 2'd1);
    read_next = base_low[base_pick];
    read_want = base_room[base_pick] && !closing &&
        ((held_next + HeldW'(base_hit[base_pick])) < HeldW'(Window));
  end

  // candidate names of the next window for the record then in the bin stage
  always_comb begin
    for (int c = 0; c < int'(CandOrigin); c++) begin
      sel_top[c] = step_valid_cand_q[c] && (step_id_q[c] == bin_item_q.id);
    end
    for (int w = 0; w < int'(Window); w++) begin
      for (int c = 0; c < int'(CandOrigin); c++) begin
        sel_source[w][c] = bin_take ? step_valid_cand_q[c] && (step_id_q[c] == win_q[w].id) :
            sel_q[w][c];
      end
    end
    sel_mid = '0;
    for (int w = 0; w < int'(Window); w++) begin
      if (w + int'(popped) < int'(Window)) sel_mid[w] = sel_source[w+int'(popped)];
    end
    if (push) begin
      for (int w = int'(Window) - 1; w > 0; w--) sel_mid[w] = sel_mid[w-1];
      sel_mid[0] = sel_top;
    end
    sel_next = sel_mid;
    if (refill_take) sel_next[held_mid] = '0;
    if (redo_load) begin
      sel_next = '0;
      for (int w = 0; w < int'(Window); w++) sel_next[w][CandWindow+w] = redo_valid_q[w];
    end
  end

  // stack banks
  logic stack_we_q, stack_wbank_q;
  logic [StackW-1:0] stack_waddr_q;
  entry_t stack_wdata_q;
  entry_t [1:0] bank_rdata;
  logic bypass_q;
  entry_t bypass_data_q;

  assign refill_entry = bypass_q ? bypass_data_q : bank_rdata[bank_q];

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
        .re_i   (own ? read_valid_q : fin_re_i),
        .raddr_i(own ? read_index_q : fin_raddr_i),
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
      win_q <= '0;
      sel_q <= '0;
      held_q <= '0;
      depth_q <= '0;
      base_q <= '0;
      bank_q <= 1'b0;
      seg_q <= '0;
      group_q <= '0;
      group_top_q <= '0;
      group_empty_q <= 1'b0;
      stack_we_q <= 1'b0;
      stack_wbank_q <= 1'b0;
      stack_waddr_q <= '0;
      stack_wdata_q <= '0;
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      refill_valid_q <= 1'b0;
      refill_index_q <= '0;
      bypass_q <= 1'b0;
      bypass_data_q <= '0;
      grp_valid_q <= 1'b0;
      grp_q <= '0;
      grp_seg_q <= '0;
    end else begin
      stack_we_q <= spill;
      stack_wbank_q <= bank_q;
      stack_waddr_q <= depth_q - StackW'(Window - 1);
      stack_wdata_q <= win_q[Window-1];

      // A read of the entry written in the same clock takes the write data.
      read_valid_q <= read_want;
      read_index_q <= read_next;
      refill_valid_q <= read_valid_q && !closing;
      refill_index_q <= read_index_q;
      bypass_q <= stack_we_q && (stack_wbank_q == bank_q) && (stack_waddr_q == read_index_q);
      bypass_data_q <= stack_wdata_q;

      if (grp_valid_q && grp_ready_i) grp_valid_q <= 1'b0;

      unique case (state_q)
        DECIDE_RUN:  if (slow) state_q <= DECIDE_STEP;
        DECIDE_STEP: state_q <= DECIDE_BIN;
        default:     state_q <= DECIDE_RUN;
      endcase

      if (deciding && opening) begin
        seg_q <= bin_item_q.seg;
        group_q <= bin_item_q.group;
        group_top_q <= bin_item_q.top;
        group_empty_q <= bin_item_q.empty;
      end

      // a closed group leaves an empty stack in the other bank
      win_q   <= win_next;
      sel_q   <= sel_next;
      held_q  <= held_next;
      depth_q <= depth_next;
      base_q  <= base_next;
      if (closing) begin
        held_q <= '0;
        depth_q <= '0;
        base_q <= '0;
        grp_valid_q <= 1'b1;
        grp_q.bank <= bank_q;
        grp_q.group <= opening ? bin_item_q.group : group_q;
        grp_q.top_bitplane <= opening ? bin_item_q.top : group_top_q;
        grp_q.empty <= opening ? bin_item_q.empty : group_empty_q;
        grp_q.depth <= depth_next;
        grp_q.held <= held_mid;
        for (int w = 0; w < int'(Window); w++) grp_q.window[w] <= win_mid[w].point;
        grp_seg_q <= opening ? bin_item_q.seg : seg_q;
        bank_q <= !bank_q;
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
  `ITH_ASSERT(window_in_stack, StackW'(held_q) <= depth_q && held_q <= HeldW'(Window))
  `ITH_ASSERT(bank_under_window, base_q + StackW'(held_q) == depth_q)
  `ITH_ASSERT(group_opens_empty, deciding && bin_item_q.first |-> depth_q == '0)
  `ITH_ASSERT(push_only_above_top,
              push && held_q != '0 |-> bin_item_q.distortion > win_q[0].point.distortion)
  `ITH_ASSERT(
      bins_fall_along_hull,
      push && StackW'(pop_count) != depth_q && pop_count < HeldW'(Window) |-> new_bin < win_q[pop_count].point.bin)
  `ITH_ASSERT(spill_only_when_full, spill |-> held_q == HeldW'(Window))
  `ITH_ASSERT(redo_only_on_kept, slow |-> bin_item_q.keep)
  `ITH_ASSERT(hand_over_to_idle_finalize, grp_valid_o |-> !fin_busy_i)
  `ITH_ASSERT(queue_never_refuses, filter_pass |-> queue_in_ready)
  // A kept record can be named twice, as a kept candidate and in the window,
  // when the next record waited in the pass stage; both names give one bin.
  for (genvar w = 0; w < int'(Window); w++) begin : g_window_check
    for (genvar c = 0; c < int'(CandOrigin); c++) begin : g_cand
      `ITH_ASSERT(names_agree, bin_valid_q && sel_q[w][c] |-> bin_q[c] == window_bin[w])
    end
  end
  `ITH_COVER(redo_of_window_bins, slow)
  `ITH_COVER(pops_through_window, push && popped >= HeldW'(3))
  `ITH_COVER(refill_under_pops, refill_take && push && popped != '0)

endmodule
