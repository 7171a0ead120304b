// Allocation room and pack jobs. rda may allocate a context's next segment
// only while the ring has room for the whole budget of every packet from the
// pack head up to that segment, so a full ring holds back only its own
// context. Pack jobs are issued in the order rda finished the allocations,
// because pack takes rda's allocation records in that order. A draining
// context waits for no room at all: its allocations start at once and its
// pack jobs go out in order, and pack drops a packet that finds no room.

module ith_sched_room
  import ith_pkg::*;
  import ith_sched_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NumCtx-1:0][EpochW-1:0] epoch_i,
    input geom_t [NumCtx-1:0]             geom_i,

    // verilator lint_off UNUSEDSIGNAL
    input seg_rec_t     [NumCtx-1:0][Records-1:0] rec_i,
    input logic         [NumCtx-1:0][   RecW-1:0] pack_ptr_i,
    input logic         [NumCtx-1:0]              pack_finish_i,
    input logic                                   rda_done_valid_i,
    input seg_flushed_t                           rda_done_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      [NumCtx-1:0]       draining_i,
    input  logic      [NumCtx-1:0][31:0] ring_free_i,
    input  logic      [NumCtx-1:0][31:0] ring_size_i,
    output logic      [NumCtx-1:0]       pack_room_o,
    output logic      [NumCtx-1:0]       ring_wait_o,
    output logic      [NumCtx-1:0]       pack_start_o,
    output logic                         pack_job_valid_o,
    input  logic                         pack_job_ready_i,
    output pack_job_t                    pack_job_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // Record copies below read a few fields each.
  // verilator lint_off UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Allocation order
  // ---------------------------------------------------------------------------

  logic order_valid;
  logic order_ready;
  logic order_in_ready;
  logic [$clog2(2 * MaxCtx + 1)-1:0] order_count;
  seg_flushed_t order_head;

  ith_fifo #(
      .Width($bits(seg_flushed_t)),
      .Depth(2 * MaxCtx)
  ) u_pack_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rda_done_valid_i),
      .in_ready_o (order_in_ready),
      .in_data_i  (rda_done_i),
      .out_valid_o(order_valid),
      .out_ready_i(order_ready),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Room of the pack head
  // ---------------------------------------------------------------------------

  function automatic logic [32:0] packet_need(input logic [31:0] budget);
    logic [32:0] need;
    need = {1'b0, budget} + 33'd63;
    need[4:0] = '0;
    if (need < 33'd64) need = 33'd64;
    return need;
  endfunction

  // The free bytes are registered before any compare. In the archive core
  // every ring_free_i bit comes from one merged flop, which then loads only
  // these D pins.
  logic [NumCtx-1:0][31:0] ring_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_free_q <= '0;
    end else begin
      ring_free_q <= ring_free_i;
    end
  end

  // The head's need comes from the registered needs below, a clock old like
  // the free bytes.
  localparam int unsigned NeedW = 35;
  logic [NumCtx-1:0][Records-1:0][32:0] rec_need_q;
  logic [NumCtx-1:0] ring_room;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ring_room[c] = ({1'b0, ring_free_q[c]} >= rec_need_q[c][0]);
    end
  end

  // Pack jobs read the room a clock late, which keeps the compare out of the
  // job choice. The ring room itself is four clocks old by then, so a new
  // head waits until the room has seen RING_WRITE move past the packet before
  // it.
  localparam int unsigned RoomLag = 5;
  localparam int unsigned RoomLagW = $clog2(RoomLag + 1);
  logic [NumCtx-1:0] room_q;
  logic [NumCtx-1:0][RoomLagW-1:0] head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
      head_wait_q <= '0;
    end else begin
      room_q <= ring_room;
      for (int c = 0; c < NumCtx; c++) begin
        if (pack_finish_i[c]) head_wait_q[c] <= RoomLagW'(RoomLag);
        else if (head_wait_q[c] != '0) head_wait_q[c] <= head_wait_q[c] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation room
  // ---------------------------------------------------------------------------

  // The sum runs in registered steps, so the room is offered only once the
  // records it was summed over have been still for as long. The same wait
  // keeps a reported packet's budget in the sum until the ring room, four
  // clocks late, has seen RING_WRITE move past the packet. An empty ring,
  // which counts as room for any packet on its own, counts as its size when a
  // packet is ahead.
  localparam int unsigned SettleW = 3;
  localparam logic [SettleW-1:0] Settled = SettleW'(5);
  logic [NumCtx-1:0] alloc_found, alloc_found_q;
  logic [NumCtx-1:0][RecW-1:0] alloc_pos, alloc_pos_q, sum_pos_q;
  logic [NumCtx-1:0][NeedW-1:0] need_first_q, need_pair_q, need_third_q, need_last_pair_q;
  logic [NumCtx-1:0][NeedW-1:0] alloc_need_q;
  logic [NumCtx-1:0][32:0] size_free_q;
  logic [NumCtx-1:0] alloc_ahead_q, alloc_room_q;
  logic [NumCtx-1:0][SettleW-1:0] settle_q;
  logic [NumCtx-1:0][RecW-1:0] settle_ptr_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      alloc_found[c] = 1'b0;
      alloc_pos[c]   = '0;
      for (int j = Records - 1; j >= 0; j--) begin
        seg_rec_t rec;
        rec = rec_i[c][pack_ptr_i[c]+RecW'(j)];
        if (rec.stage inside {SEG_CODE, SEG_CODE_WAIT, SEG_ALLOC} && !rec.allocated &&
            (rec.lines != '0)) begin
          alloc_found[c] = 1'b1;
          alloc_pos[c]   = RecW'(j);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_found_q <= '0;
      alloc_pos_q <= '0;
      sum_pos_q <= '0;
      rec_need_q <= '0;
      need_first_q <= '0;
      need_pair_q <= '0;
      need_third_q <= '0;
      need_last_pair_q <= '0;
      alloc_need_q <= '0;
      size_free_q <= '0;
      alloc_ahead_q <= '0;
      alloc_room_q <= '0;
      settle_q <= '0;
      settle_ptr_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [32:0] free;

        // needs and the candidate
        alloc_found_q[c] <= alloc_found[c];
        alloc_pos_q[c]   <= alloc_pos[c];
        for (int j = 0; j < Records; j++) begin
          rec_need_q[c][j] <= packet_need(rec_i[c][pack_ptr_i[c]+RecW'(j)].cfg.budget);
        end
        size_free_q[c] <= {1'b0, ring_size_i[c]} - 33'd32;

        // pairs, then the sum up to the candidate, one add a clock
        sum_pos_q[c] <= alloc_pos_q[c];
        need_first_q[c] <= NeedW'(rec_need_q[c][0]);
        need_pair_q[c] <= NeedW'(rec_need_q[c][0]) + NeedW'(rec_need_q[c][1]);
        need_third_q[c] <= NeedW'(rec_need_q[c][2]);
        need_last_pair_q[c] <= NeedW'(rec_need_q[c][2]) + NeedW'(rec_need_q[c][3]);
        unique case (sum_pos_q[c])
          2'd0: alloc_need_q[c] <= need_first_q[c];
          2'd1: alloc_need_q[c] <= need_pair_q[c];
          2'd2: alloc_need_q[c] <= need_pair_q[c] + need_third_q[c];
          default: alloc_need_q[c] <= need_pair_q[c] + need_last_pair_q[c];
        endcase
        alloc_ahead_q[c] <= (sum_pos_q[c] != '0);

        // compare with the free bytes
        free = {1'b0, ring_free_q[c]};
        if (alloc_ahead_q[c] && ring_free_q[c] == '1) free = size_free_q[c];
        alloc_room_q[c] <= (NeedW'(free) >= alloc_need_q[c]);

        // still records: the head and the candidate unchanged for four clocks
        settle_ptr_q[c] <= pack_ptr_i[c];
        if (pack_finish_i[c] || settle_ptr_q[c] != pack_ptr_i[c] ||
            alloc_found[c] != alloc_found_q[c] || alloc_pos[c] != alloc_pos_q[c]) begin
          settle_q[c] <= '0;
        end else if (settle_q[c] != Settled) begin
          settle_q[c] <= settle_q[c] + 1'b1;
        end
      end
    end
  end

  // A draining context allocates without the budget sums. Its sums are not
  // read again before the drain ends, and the context is empty by then.
  // The room goes out registered to keep the record search off the path into
  // rda. rda waits four clocks after each done, by which time the room of the
  // next candidate has dropped.
  logic [NumCtx-1:0] pack_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_room_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        pack_room_q[c] <= alloc_found[c] &&
            (draining_i[c] || (alloc_room_q[c] && (settle_q[c] == Settled)));
      end
    end
  end

  assign pack_room_o = pack_room_q;

  // STATUS[3]: an allocation that has every group coded, or the packet at the
  // head, waits for the ring, which never happens while the context drains
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic waiting;
      logic allocating;
      waiting = (rec_i[c][pack_ptr_i[c]].stage == SEG_PACK_READY) && !room_q[c];
      allocating = 1'b0;
      for (int r = 0; r < Records; r++) begin
        if (rec_i[c][r].stage == SEG_ALLOC && !rec_i[c][r].allocated) allocating = 1'b1;
      end
      ring_wait_o[c] = !draining_i[c] && (waiting || (allocating && !alloc_room_q[c]));
    end
  end

  // ---------------------------------------------------------------------------
  // Pack jobs
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] pack_want;
  logic pack_job_valid_q;
  pack_job_t pack_job_q;
  logic [CtxIdxW-1:0] pack_rr_q;
  logic [CtxIdxW-1:0] pack_pick;
  logic pack_pick_valid;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      seg_rec_t rec;
      rec = rec_i[c][pack_ptr_i[c]];
      pack_want[c] = (rec.stage == SEG_PACK_READY) && (room_q[c] || draining_i[c]) &&
          (head_wait_q[c] == '0) &&
          ((rec.lines == '0) || (order_valid && order_head.ctx == CtxW'(c) &&
                                  order_head.slot == rec.code_slot));
    end
    pack_pick_valid = 1'b0;
    pack_pick = '0;
    for (int step = NumCtx; step > 0; step--) begin
      int c;
      c = int'(pack_rr_q) + step;
      if (c >= NumCtx) c = c - NumCtx;
      if (pack_want[c]) begin
        pack_pick_valid = 1'b1;
        pack_pick = CtxIdxW'(c);
      end
    end
    pack_start_o = '0;
    if (!pack_job_valid_q && pack_pick_valid) pack_start_o[pack_pick] = 1'b1;
  end

  assign order_ready = !pack_job_valid_q && pack_pick_valid &&
      (rec_i[pack_pick][pack_ptr_i[pack_pick]].lines != '0);
  assign pack_job_valid_o = pack_job_valid_q;
  assign pack_job_o = pack_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_job_valid_q <= 1'b0;
      pack_job_q <= '0;
      pack_rr_q <= '0;
    end else begin
      if (pack_job_valid_q && pack_job_ready_i) begin
        pack_job_valid_q <= 1'b0;
      end else if (!pack_job_valid_q && pack_pick_valid) begin
        seg_rec_t rec;
        rec = rec_i[pack_pick][pack_ptr_i[pack_pick]];
        pack_job_valid_q <= 1'b1;
        pack_job_q.ctx <= CtxW'(pack_pick);
        pack_job_q.epoch <= epoch_i[pack_pick];
        pack_job_q.slot <= rec.code_slot;
        pack_job_q.seg_num <= rec.seg_num;
        pack_job_q.lines <= rec.lines;
        pack_job_q.flags <= rec.flags;
        pack_job_q.sat_count <= rec.sat_count;
        pack_job_q.stuck_count <= rec.stuck_count;
        pack_job_q.geom <= geom_i[pack_pick];
        pack_job_q.cfg <= rec.cfg;
        pack_rr_q <= pack_pick;
      end
    end
  end

  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(pack_job, pack_job_valid_o, pack_job_ready_i, pack_job_o)
  `ITH_ASSERT(rda_order_fits, rda_done_valid_i |-> order_in_ready)
  `ITH_ASSERT(rda_order_bounded, 32'(order_count) <= 2 * NumCtx)
  `ITH_ASSERT(
      rda_order_matches_pack_head,
      order_valid && rec_i[order_head.ctx[CtxIdxW-1:0]][pack_ptr_i[order_head.ctx[CtxIdxW-1:0]]].stage == SEG_PACK_READY && rec_i[order_head.ctx[CtxIdxW-1:0]][pack_ptr_i[order_head.ctx[CtxIdxW-1:0]]].lines != '0 |-> rec_i[order_head.ctx[CtxIdxW-1:0]][pack_ptr_i[order_head.ctx[CtxIdxW-1:0]]].code_slot == order_head.slot)

  // A reported packet stays in the sums until the late ring room has seen
  // RING_WRITE move past it, which happened a clock before the report. The
  // registered room may still show a decision taken in the clock of a report.
  for (genvar c = 0; c < NumCtx; c++) begin : g_room_check
    `ITH_ASSERT(room_after_write_pointer,
                pack_room_o[c] && !$past(
                    draining_i[c]
                ) |-> !$past(
                    pack_finish_i[c], 2
                ) && !$past(
                    pack_finish_i[c], 3
                ) && !$past(
                    pack_finish_i[c], 4
                ) && !$past(
                    pack_finish_i[c], 5
                ) && !$past(
                    pack_finish_i[c], 6
                ))
    `ITH_ASSERT(head_after_write_pointer,
                pack_start_o[c] |-> !$past(
                    pack_finish_i[c], 1
                ) && !$past(
                    pack_finish_i[c], 2
                ) && !$past(
                    pack_finish_i[c], 3
                ) && !$past(
                    pack_finish_i[c], 4
                ))

    // a draining context never reports a ring wait, and its head packet goes
    // to pack within the head wait, whatever the room
    `ITH_ASSERT(drain_never_waits_for_ring, draining_i[c] |-> !ring_wait_o[c])
    `ITH_ASSERT(drain_allocates_without_room, draining_i[c] && alloc_found[c] |=> pack_room_o[c])
    `ITH_ASSERT(drain_head_without_room,
                draining_i[c] && rec_i[c][pack_ptr_i[c]].stage == SEG_PACK_READY &&
                    rec_i[c][pack_ptr_i[c]].lines == '0 && !pack_job_valid_q &&
                    head_wait_q[c] == '0 |-> pack_pick_valid)
    `ITH_COVER(drain_head_past_full_ring, draining_i[c] && pack_start_o[c] && !room_q[c])
  end

endmodule
