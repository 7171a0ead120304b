// Every group of a coding segment dispatched exactly once

module ith_sched_once_formal
  import ith_pkg::*;
  import ith_sched_pkg::*;
#(
    parameter int unsigned NumCtx = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          share_lending_i,
    input logic       [NumCtx-1:0]       w8_m1_i,
    input logic       [NumCtx-1:0][ 2:0] nb_m1_i,
    input logic                          open_valid_i,
    input logic                          open_ctx_i,
    input logic                          close_valid_i,
    input logic                          close_ctx_i,
    input logic       [           1:0]   close_rows_i,
    input logic                          flushed_valid_i,
    input logic                          flushed_ctx_i,
    input logic                          vdwt_job_ready_i,
    input logic                          vdwt_done_valid_i,
    input logic                          vdwt_done_ctx_i,
    input logic       [NumCtx-1:0]       vdwt_read_done_i,
    input logic                          prep_job_ready_i,
    input logic       [  NumLanes-1:0]   bank_free_i,
    input logic                          lane_done_valid_i,
    input logic                          lane_done_pick_i,
    input logic       [           1:0]   lane_cost_i,
    input logic                          rda_job_ready_i,
    input logic                          rda_done_valid_i,
    input logic                          rda_done_ctx_i,
    input logic                          rda_done_slot_i,
    input logic                          pack_job_ready_i,
    input logic                          pack_done_valid_i,
    input logic                          pack_done_ctx_i,
    input logic                          err_ready_i
);

  localparam int unsigned PoolSize = 2;
  localparam int unsigned MaxGroups = 4;

  geom_t [NumCtx-1:0] geom;
  logic [NumCtx-1:0] slot_avail;
  logic [NumCtx-1:0][SlotW-1:0] slot_id;
  seg_open_t seg_open;
  seg_close_t seg_close;
  seg_flushed_t seg_flushed;
  logic vdwt_job_valid;
  vdwt_job_t vdwt_job;
  vdwt_done_t vdwt_done;
  logic prep_job_valid;
  lane_job_t prep_job;
  lane_done_t lane_done;
  logic rda_job_valid;
  rda_job_t rda_job;
  seg_flushed_t rda_done;
  logic pack_job_valid;
  pack_job_t pack_job;
  pack_done_t pack_done;

  // Fixed weights of 2 and 1 and four lane costs (128 to 1024 cycles) keep
  // the deficits moving with few free bits.
  logic [NumCtx-1:0][7:0] weight;
  logic [4:0] close_lines;

  for (genvar c = 0; c < NumCtx; c++) begin : g_weight
    assign weight[c] = (c == 0) ? 8'd2 : 8'd1;
  end

  // no lines, a partial row, one row or two rows
  always_comb begin
    unique case (close_rows_i)
      2'd0: close_lines = 5'd0;
      2'd1: close_lines = 5'd5;
      2'd2: close_lines = 5'd8;
      default: close_lines = 5'd16;
    endcase
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_geom
    assign geom[c] = '{
            w8_m1: 8'(w8_m1_i[c]),
            nb_m1: 8'(nb_m1_i[c]),
            ls: '0,
            lxy: '0,
            order: ORDER_BIP,
            prog: PROG_RES
        };
  end

  // The mode may change at any clock. The buckets and deficits are cut in
  // the proof script, so either mode lets any wanting context dispatch.
  ith_sched #(
      .NumCtx(NumCtx)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctx_enable_i       ('1),
      .ctx_cfg_ok_i       ('1),
      .geom_i             (geom),
      .weight_i           (weight),
      .share_lending_i    (share_lending_i),
      .lane_enable_i      ('1),
      .ctx_reset_req_i    ('0),
      .ctx_resume_i       ('0),
      .ctx_halt_req_i     ('0),
      .ctx_mem_idle_i     ('1),
      .ctx_job_start_i    ('0),
      .ctx_state_o        (),
      .ctx_epoch_o        (),
      .ctx_drain_done_o   (),
      .last_seg_num_i     ('0),
      .slot_avail_o       (slot_avail),
      .slot_id_o          (slot_id),
      .seg_open_valid_i   (open_valid_i),
      .seg_open_ready_o   (),
      .seg_open_i         (seg_open),
      .seg_close_valid_i  (close_valid_i),
      .seg_close_ready_o  (),
      .seg_close_i        (seg_close),
      .seg_flushed_valid_i(flushed_valid_i),
      .seg_flushed_ready_o(),
      .seg_flushed_i      (seg_flushed),
      .vdwt_job_valid_o   (vdwt_job_valid),
      .vdwt_job_ready_i   (vdwt_job_ready_i),
      .vdwt_job_o         (vdwt_job),
      .vdwt_done_valid_i  (vdwt_done_valid_i),
      .vdwt_done_ready_o  (),
      .vdwt_done_i        (vdwt_done),
      .vdwt_read_done_i   (vdwt_read_done_i),
      .prep_job_valid_o   (prep_job_valid),
      .prep_job_ready_i   (prep_job_ready_i),
      .prep_job_o         (prep_job),
      .bank_free_i        (bank_free_i),
      .lane_done_valid_i  (lane_done_valid_i),
      .lane_done_ready_o  (),
      .lane_done_i        (lane_done),
      .rd_mark_i          ('0),
      .wr_mark_i          ('0),
      .rda_job_valid_o    (rda_job_valid),
      .rda_job_ready_i    (rda_job_ready_i),
      .rda_job_o          (rda_job),
      .rda_done_valid_i   (rda_done_valid_i),
      .rda_done_ready_o   (),
      .rda_done_i         (rda_done),
      .pack_job_valid_o   (pack_job_valid),
      .pack_job_ready_i   (pack_job_ready_i),
      .pack_job_o         (pack_job),
      .pack_done_valid_i  (pack_done_valid_i),
      .pack_done_ready_o  (),
      .pack_done_i        (pack_done),
      .err_valid_o        (),
      .err_ready_i        (err_ready_i),
      .err_o              ()
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) rst_ni == started_q);

  // geometry latched at enable
  assume property (@(posedge clk_i) !started_q ||
                   (w8_m1_i == $past(w8_m1_i) && nb_m1_i == $past(nb_m1_i)));

  logic prep_fire;
  logic rda_fire;
  logic pack_fire;
  logic vdwt_fire;

  assign prep_fire = prep_job_valid && prep_job_ready_i;
  assign rda_fire = rda_job_valid && rda_job_ready_i;
  assign pack_fire = pack_job_valid && pack_job_ready_i;
  assign vdwt_fire = vdwt_job_valid && vdwt_job_ready_i;

  // Ingest. Segments open on a free slot and close and flush in order.
  logic [NumCtx-1:0][2:0] receiving_q;
  logic [NumCtx-1:0][2:0] closed_q;

  always_comb begin
    seg_open = '0;
    seg_open.ctx = CtxW'(open_ctx_i);
    seg_open.slot = slot_id[open_ctx_i];
    seg_close = '0;
    seg_close.ctx = CtxW'(close_ctx_i);
    seg_close.lines = LineCntW'(close_lines);
    seg_close.flags.partial = (close_lines != 5'd16);
    seg_flushed = '0;
    seg_flushed.ctx = CtxW'(flushed_ctx_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      receiving_q <= '0;
      closed_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        receiving_q[c] <= receiving_q[c] + 3'(open_valid_i && open_ctx_i == c) -
            3'(close_valid_i && close_ctx_i == c);
        closed_q[c] <= closed_q[c] + 3'(close_valid_i && close_ctx_i == c) -
            3'(flushed_valid_i && flushed_ctx_i == c);
      end
    end
  end

  assume property (@(posedge clk_i) !open_valid_i || slot_avail[open_ctx_i]);
  assume property (@(posedge clk_i) !close_valid_i ||
                   receiving_q[close_ctx_i] != '0);
  assume property (@(posedge clk_i) !flushed_valid_i || closed_q[flushed_ctx_i] != '0);

  // vdwt: one band block in flight per context
  logic [NumCtx-1:0] vdwt_busy_q;

  always_comb begin
    vdwt_done = '0;
    vdwt_done.ctx = CtxW'(vdwt_done_ctx_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vdwt_busy_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (vdwt_fire && vdwt_job.ctx == CtxW'(c)) begin
          vdwt_busy_q[c] <= 1'b1;
        end else if (vdwt_done_valid_i && vdwt_done_ctx_i == c) begin
          vdwt_busy_q[c] <= 1'b0;
        end
      end
    end
  end

  assume property (@(posedge clk_i) !vdwt_done_valid_i || vdwt_busy_q[vdwt_done_ctx_i]);

  // Treeprep and lanes: a pool of jobs that finish in any order
  logic [PoolSize-1:0] pool_valid_q;
  logic [PoolSize-1:0][CtxW-1:0] pool_ctx_q;
  logic [PoolSize-1:0][SlotW-1:0] pool_slot_q;
  logic [PoolSize-1:0][GroupW-1:0] pool_group_q;
  logic pool_full;
  logic pool_free;

  always_comb begin
    pool_full = 1'b1;
    pool_free = '0;
    for (int p = PoolSize - 1; p >= 0; p--) begin
      if (!pool_valid_q[p]) begin
        pool_full = 1'b0;
        pool_free = 1'(p);
      end
    end
    lane_done = '0;
    lane_done.ctx = pool_ctx_q[lane_done_pick_i];
    lane_done.slot = pool_slot_q[lane_done_pick_i];
    lane_done.group = pool_group_q[lane_done_pick_i];
    lane_done.cycles = CycleW'(128) << lane_cost_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pool_valid_q <= '0;
    end else begin
      if (lane_done_valid_i) pool_valid_q[lane_done_pick_i] <= 1'b0;
      if (prep_fire) begin
        pool_valid_q[pool_free] <= 1'b1;
        pool_ctx_q[pool_free] <= prep_job.ctx;
        pool_slot_q[pool_free] <= prep_job.slot;
        pool_group_q[pool_free] <= prep_job.group;
      end
    end
  end

  assume property (@(posedge clk_i) !prep_job_ready_i || !pool_full);
  assume property (@(posedge clk_i) !lane_done_valid_i || pool_valid_q[lane_done_pick_i]);

  // rda: answers a coding segment once all its groups are coded
  logic [NumCtx-1:0][1:0] rda_pending_q;
  logic [NumCtx-1:0][1:0][GroupW:0] rda_groups_q;
  logic [NumCtx-1:0][1:0][GroupW:0] coded_q;
  logic [GroupW:0] coded_now;

  always_comb begin
    rda_done = '0;
    rda_done.ctx = CtxW'(rda_done_ctx_i);
    rda_done.slot = rda_done_slot_i;
    coded_now = coded_q[rda_done_ctx_i][rda_done_slot_i] +
        (GroupW + 1)'(lane_done_valid_i && lane_done.ctx == CtxW'(rda_done_ctx_i) &&
                      lane_done.slot == rda_done_slot_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rda_pending_q <= '0;
      rda_groups_q <= '0;
      coded_q <= '0;
    end else begin
      if (lane_done_valid_i) begin
        coded_q[lane_done.ctx[0]][lane_done.slot] <= coded_q[lane_done.ctx[0]][lane_done.slot] + 1'b1;
      end
      if (rda_fire) begin
        rda_pending_q[rda_job.ctx[0]][rda_job.slot] <= 1'b1;
        rda_groups_q[rda_job.ctx[0]][rda_job.slot] <= rda_job.groups;
      end
      if (rda_done_valid_i) begin
        rda_pending_q[rda_done_ctx_i][rda_done_slot_i] <= 1'b0;
        coded_q[rda_done_ctx_i][rda_done_slot_i] <= '0;
      end
    end
  end

  assume property (@(posedge clk_i) !rda_done_valid_i ||
                   (rda_pending_q[rda_done_ctx_i][rda_done_slot_i] &&
                    coded_now == rda_groups_q[rda_done_ctx_i][rda_done_slot_i]));

  // pack: one packet per context at a time
  logic [NumCtx-1:0] pack_busy_q;
  logic [NumCtx-1:0][SlotW-1:0] pack_slot_q;

  always_comb begin
    pack_done = '0;
    pack_done.ctx = CtxW'(pack_done_ctx_i);
    pack_done.slot = pack_slot_q[pack_done_ctx_i];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pack_busy_q <= '0;
      pack_slot_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (pack_fire && pack_job.ctx == CtxW'(c)) begin
          pack_busy_q[c] <= 1'b1;
          pack_slot_q[c] <= pack_job.slot;
        end else if (pack_done_valid_i && pack_done_ctx_i == c) begin
          pack_busy_q[c] <= 1'b0;
        end
      end
    end
  end

  assume property (@(posedge clk_i) !pack_done_valid_i || pack_busy_q[pack_done_ctx_i]);

  // Dispatch record per context and coding slot, checked and cleared when the
  // segment goes to pack. A segment without lines holds no coding slot.
  logic [NumCtx-1:0][1:0][MaxGroups-1:0] seen_q;
  logic [MaxGroups-1:0] expected;
  logic [2:0] rows;
  logic prep_ctx;
  logic pack_ctx;

  assign prep_ctx = prep_job.ctx[0];
  assign pack_ctx = pack_job.ctx[0];
  assign rows = 3'((pack_job.lines + LineCntW'(7)) >> 3);
  assign expected = (rows == 3'd1) ? (w8_m1_i[pack_ctx] ? 4'b0011 : 4'b0001) :
                                     (w8_m1_i[pack_ctx] ? 4'b1111 : 4'b0011);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      if (prep_fire) seen_q[prep_ctx][prep_job.slot][prep_job.group[1:0]] <= 1'b1;
      if (pack_fire && pack_job.lines != '0) seen_q[pack_ctx][pack_job.slot] <= '0;
    end
  end

  group_in_range :
  assert property (@(posedge clk_i) !rst_ni || !prep_fire ||
                   (prep_job.ctx < CtxW'(NumCtx) && prep_job.group < GroupW'(MaxGroups)));
  group_not_repeated :
  assert property (@(posedge clk_i) !rst_ni || !prep_fire ||
                   !seen_q[prep_ctx][prep_job.slot][prep_job.group[1:0]]);
  segment_complete :
  assert property (@(posedge clk_i) !rst_ni || !pack_fire || pack_job.lines == '0 ||
                   seen_q[pack_ctx][pack_job.slot] == expected);

  // ---------------------------------------------------------------------------
  // Invariants that make the properties inductive, proved with them. The
  // records of each context keep their ring order, a coding slot is held by
  // one record at most, and the dispatch record of a held slot is the set of
  // groups sent to treeprep so far, less the job still on its way there.
  // Every group sent and not yet counted by dispatch is in the lane pool, in
  // dispatch's report register or on its way to treeprep.
  // ---------------------------------------------------------------------------

  seg_rec_t [NumCtx-1:0][Records-1:0] rec;
  logic [NumCtx-1:0][RecW-1:0] open_ptr, close_ptr, flush_ptr, xform_ptr, code_ptr, pack_ptr;
  logic [NumCtx-1:0][1:0] code_busy;
  logic [NumCtx-1:0][GroupW:0] group_next, group_total;
  logic [NumCtx-1:0][1:0][GroupW:0] slot_total, slot_done;
  logic prep_pending;
  logic prep_valid;
  lane_job_t prep_held;
  logic done_valid;
  lane_done_t done_held;
  logic pack_valid;
  pack_job_t pack_held;

  assign rec = u_dut.u_seg.rec_q;
  assign open_ptr = u_dut.u_seg.open_ptr_q;
  assign close_ptr = u_dut.u_seg.close_ptr_q;
  assign flush_ptr = u_dut.u_seg.flush_ptr_q;
  assign xform_ptr = u_dut.u_seg.xform_ptr_q;
  assign code_ptr = u_dut.u_seg.code_ptr_q;
  assign pack_ptr = u_dut.u_seg.pack_ptr_q;
  assign code_busy = u_dut.u_seg.code_busy_q;
  assign group_next = u_dut.u_dispatch.group_next_q;
  assign group_total = u_dut.u_dispatch.group_total_q;
  assign slot_total = u_dut.u_dispatch.slot_total_q;
  assign slot_done = u_dut.u_dispatch.slot_done_q;
  assign prep_pending = u_dut.u_dispatch.prep_pending_q;
  assign prep_valid = u_dut.u_dispatch.prep_job_valid_q;
  assign prep_held = u_dut.u_dispatch.prep_job_q;
  assign done_valid = u_dut.u_dispatch.done_valid_q;
  assign done_held = u_dut.u_dispatch.done_q;
  assign pack_valid = u_dut.u_room.pack_job_valid_q;
  assign pack_held = u_dut.u_room.pack_job_q;

  // groups of a segment and the record of all of them
  function automatic logic [GroupW:0] groups_of(input logic [LineCntW-1:0] lines,
                                                input logic w8_m1);
    logic [LineCntW-1:0] rows;
    rows = (lines + LineCntW'(7)) >> 3;
    return (GroupW + 1)'(rows) * ((GroupW + 1)'(w8_m1) + 1'b1);
  endfunction

  function automatic logic [MaxGroups-1:0] first_groups(input logic [GroupW:0] count);
    logic [MaxGroups-1:0] mask;
    for (int g = 0; g < MaxGroups; g++) mask[g] = (GroupW + 1)'(g) < count;
    return mask;
  endfunction

  // ring regions, from the pack head: back end, transformed, waiting for or in
  // vdwt, closed, receiving, free
  function automatic logic [2:0] region_of(input seg_stage_e stage);
    case (stage)
      SEG_CODE_WAIT, SEG_ALLOC, SEG_PACK_READY, SEG_PACKING: return 3'd0;
      SEG_XFORMED, SEG_CODE: return 3'd1;
      SEG_FLUSHED, SEG_XFORM: return 3'd2;
      SEG_CLOSED: return 3'd3;
      SEG_RECV: return 3'd4;
      SEG_FREE: return 3'd5;
      default: return 3'd6;
    endcase
  endfunction

  logic pack_held_ctx;
  logic prep_held_ctx;
  logic pending_job;

  assign pack_held_ctx = pack_held.ctx[0];
  assign prep_held_ctx = prep_held.ctx[0];
  assign pending_job = prep_pending || prep_valid;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_inv
    logic [5:0][2:0] count;
    logic [6:0][2:0] bound;
    logic [Records-1:0] holds;

    always_comb begin
      count = '0;
      for (int r = 0; r < Records; r++) begin
        for (int k = 0; k < 6; k++) count[k] += 3'(region_of(rec[c][r].stage) == 3'(k));
      end
      bound[0] = '0;
      for (int k = 0; k < 6; k++) bound[k+1] = bound[k] + count[k];
      for (int r = 0; r < Records; r++) begin
        holds[r] = rec[c][r].has_code_slot && rec[c][r].stage != SEG_FREE;
      end
    end

    // pointers at the region bounds, the ingest model's counts
    always_comb begin
      if (rst_ni) begin
        ring_pointers :
        assert (code_ptr[c] == pack_ptr[c] + RecW'(bound[1]) &&
                xform_ptr[c] == pack_ptr[c] + RecW'(bound[2]) &&
                flush_ptr[c] == pack_ptr[c] + RecW'(bound[3]) &&
                close_ptr[c] == pack_ptr[c] + RecW'(bound[4]) &&
                open_ptr[c] == pack_ptr[c] + RecW'(bound[5]) &&
                receiving_q[c] == count[4] && closed_q[c] == count[3]);
      end
    end

    for (genvar r = 0; r < Records; r++) begin : g_rec
      logic [RecW-1:0] age;
      logic [2:0] region;
      seg_stage_e stage;

      assign age = RecW'(r) - pack_ptr[c];
      assign region = region_of(rec[c][r].stage);
      assign stage = rec[c][r].stage;

      always_comb begin
        if (rst_ni) begin
          record_in_region :
          assert (region < 3'd6 && 3'(age) >= bound[region] && 3'(age) < bound[region+1]);
          record_heads :
          assert ((stage != SEG_PACKING || RecW'(r) == pack_ptr[c]) &&
                  (stage != SEG_CODE || RecW'(r) == code_ptr[c]) &&
                  (stage != SEG_XFORM || RecW'(r) == xform_ptr[c]));
          record_lines :
          assert (stage inside {SEG_FREE, SEG_RECV} || rec[c][r].lines == 7'd0 ||
                  rec[c][r].lines == 7'd5 || rec[c][r].lines == 7'd8 ||
                  rec[c][r].lines == 7'd16);
          record_slot :
          assert ((!(stage inside {SEG_RECV, SEG_CLOSED, SEG_FLUSHED}) ||
                   !rec[c][r].has_code_slot) &&
                  (!(stage inside {SEG_XFORM, SEG_CODE, SEG_CODE_WAIT, SEG_ALLOC}) ||
                   (rec[c][r].has_code_slot && rec[c][r].lines != '0)) &&
                  (!(stage inside {SEG_XFORMED, SEG_PACK_READY, SEG_PACKING}) ||
                   rec[c][r].has_code_slot == (rec[c][r].lines != '0)));
        end
      end

      for (genvar q = r + 1; q < Records; q++) begin : g_other
        always_comb begin
          if (rst_ni) begin
            slot_held_once :
            assert (!(holds[r] && holds[q]) || rec[c][r].code_slot != rec[c][q].code_slot);
          end
        end
      end
    end

    // the coding head
    always_comb begin
      if (rst_ni) begin
        code_head_totals :
        assert (rec[c][code_ptr[c]].stage != SEG_CODE ||
                (group_total[c] == groups_of(rec[c][code_ptr[c]].lines, w8_m1_i[c]) &&
                 group_next[c] <= group_total[c]));
      end
    end

    for (genvar s = 0; s < 2; s++) begin : g_slot
      logic held;
      seg_rec_t holder;
      logic [GroupW:0] total;
      logic [MaxGroups-1:0] dispatched;
      logic [MaxGroups-1:0] on_way;
      logic cleared;
      logic [GroupW:0] in_flight;
      logic counted;

      always_comb begin
        held = 1'b0;
        holder = '0;
        for (int r = 0; r < Records; r++) begin
          if (holds[r] && rec[c][r].code_slot == 1'(s)) begin
            held = 1'b1;
            holder = rec[c][r];
          end
        end
        total = groups_of(holder.lines, w8_m1_i[c]);
        dispatched = '0;
        if (held && holder.stage == SEG_CODE) dispatched = first_groups(group_next[c]);
        if (held && holder.stage inside {SEG_CODE_WAIT, SEG_ALLOC, SEG_PACK_READY, SEG_PACKING}) begin
          dispatched = first_groups(total);
        end
        on_way = '0;
        if (pending_job && prep_held_ctx == 1'(c) && prep_held.slot == 1'(s)) begin
          on_way[prep_held.group[1:0]] = 1'b1;
        end
        cleared = held && holder.stage == SEG_PACKING && !(pack_valid && pack_held_ctx == 1'(c));
        in_flight = (GroupW + 1)'(on_way != '0) +
            (GroupW + 1)'(done_valid && done_held.ctx[0] == 1'(c) && done_held.slot == 1'(s));
        for (int p = 0; p < PoolSize; p++) begin
          in_flight += (GroupW + 1)'(pool_valid_q[p] && pool_ctx_q[p][0] == 1'(c) &&
                                     pool_slot_q[p] == 1'(s));
        end
        counted = held && holder.stage inside
            {SEG_CODE, SEG_CODE_WAIT, SEG_ALLOC, SEG_PACK_READY, SEG_PACKING};
      end

      always_comb begin
        if (rst_ni) begin
          slot_busy_held :
          assert (code_busy[c][s] == held);
          dispatch_record :
          assert (seen_q[c][s] == (cleared ? '0 : (dispatched & ~on_way)) &&
                  (on_way & ~dispatched) == '0);
          groups_counted :
          assert (counted ? (slot_total[c][s] == total &&
                             slot_done[c][s] + in_flight == (GroupW + 1)'($countones(dispatched))) :
                  in_flight == '0);
          coded_before_alloc :
          assert (!(held && holder.stage inside {SEG_ALLOC, SEG_PACK_READY, SEG_PACKING}) ||
                  in_flight == '0);
        end
      end
    end

    // a packet in pack or its job, at the pack head
    always_comb begin
      if (rst_ni) begin
        packing_head :
        assert ((rec[c][pack_ptr[c]].stage == SEG_PACKING) ==
                (pack_busy_q[c] || (pack_valid && pack_held_ctx == 1'(c))) &&
                !(pack_busy_q[c] && pack_valid && pack_held_ctx == 1'(c)));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      pack_job_of_head :
      assert (!pack_valid || (pack_held.ctx < CtxW'(NumCtx) &&
                              pack_held.slot == rec[pack_held_ctx][pack_ptr[pack_held_ctx]].code_slot &&
                              pack_held.lines == rec[pack_held_ctx][pack_ptr[pack_held_ctx]].lines));
      prep_job_legal :
      assert (!pending_job || (prep_held.ctx < CtxW'(NumCtx) &&
                               prep_held.group < GroupW'(MaxGroups)));
      lane_jobs_legal :
      assert ((!done_valid || done_held.ctx < CtxW'(NumCtx)) &&
              (!pool_valid_q[0] || pool_ctx_q[0] < CtxW'(NumCtx)) &&
              (!pool_valid_q[1] || pool_ctx_q[1] < CtxW'(NumCtx)));
    end
  end

  // dispatch and a packed coded segment within the proof depth
  dispatched :
  cover property (@(posedge clk_i) rst_ni && prep_fire);
  segment_packed :
  cover property (@(posedge clk_i) rst_ni && pack_fire && pack_job.lines != '0);

endmodule
