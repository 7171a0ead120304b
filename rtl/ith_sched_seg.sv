// Segment lifecycle. Each context keeps a ring of four segment records that
// move, in order, through reception, the vertical transform, coding,
// allocation and packing, each stage with its own head pointer. A segment
// holds one of two segment-buffer slots from its open until the last read of
// its last band block has returned to vdwt, and one of two coding slots from
// its transform start until its packet is written. vdwt band-block jobs are handed
// out here, round robin over the contexts' transform heads. A segment whose
// lanes reported coded-area stops gets the truncated flag and one
// CODED_AREA_FULL entry once all its groups are in, and its pack job waits
// until the log has taken the entry. A burst answered with an error sets the
// error flag of the segment holding the store slot it addressed.

module ith_sched_seg
  import ith_pkg::*;
  import ith_sched_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input ctx_state_e [NumCtx-1:0]             state_i,
    input logic       [NumCtx-1:0]             open_window_i,
    input logic       [NumCtx-1:0][EpochW-1:0] epoch_i,
    input geom_t      [NumCtx-1:0]             geom_i,

    // Incoming records carry fields for other units; we read what we need.
    // verilator lint_off UNUSEDSIGNAL

    // ingest
    output logic         [NumCtx-1:0]            slot_avail_o,
    output logic         [NumCtx-1:0][SlotW-1:0] slot_id_o,
    output logic         [NumCtx-1:0]            slot_pair_o,
    input  logic                                 seg_open_valid_i,
    output logic                                 seg_open_ready_o,
    input  seg_open_t                            seg_open_i,
    input  logic                                 seg_close_valid_i,
    output logic                                 seg_close_ready_o,
    input  seg_close_t                           seg_close_i,
    input  logic                                 seg_flushed_valid_i,
    output logic                                 seg_flushed_ready_o,
    input  seg_flushed_t                         seg_flushed_i,

    // vertical transform
    output logic                    vdwt_job_valid_o,
    input  logic                    vdwt_job_ready_i,
    output vdwt_job_t               vdwt_job_o,
    input  logic                    vdwt_done_valid_i,
    output logic                    vdwt_done_ready_o,
    input  vdwt_done_t              vdwt_done_i,
    input  logic       [NumCtx-1:0] vdwt_read_done_i,

    // coding and allocation
    input  logic         [NumCtx-1:0]      code_ready_i,
    input  logic         [NumCtx-1:0]      code_done_i,
    input  logic         [NumCtx-1:0][1:0] slot_coded_i,
    output logic         [NumCtx-1:0]      code_start_o,
    output logic         [NumCtx-1:0]      older_unallocated_o,
    input  logic                           rda_done_valid_i,
    output logic                           rda_done_ready_o,
    input  seg_flushed_t                   rda_done_i,
    input  logic                           lane_done_valid_i,
    input  lane_done_t                     lane_done_i,

    // store slots of bursts answered with an error
    input err_mark_t [NumCtx-1:0] rd_mark_i,
    input err_mark_t [NumCtx-1:0] wr_mark_i,

    // packing
    input  logic       [NumCtx-1:0] pack_start_i,
    output logic       [NumCtx-1:0] pack_finish_o,
    input  logic                    pack_done_valid_i,
    output logic                    pack_done_ready_o,
    input  pack_done_t              pack_done_i,

    // verilator lint_on UNUSEDSIGNAL

    // records for the other stages
    output seg_rec_t [NumCtx-1:0][Records-1:0] rec_o,
    output logic     [NumCtx-1:0][   RecW-1:0] code_ptr_o,
    output logic     [NumCtx-1:0][   RecW-1:0] pack_ptr_o,
    output logic     [NumCtx-1:0]              ctx_empty_o,

    // coded-area stops
    output logic     area_valid_o,
    input  logic     area_ready_i,
    output err_evt_t area_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  // Record copies below read a few fields each.
  // verilator lint_off UNUSEDSIGNAL

  logic [CtxIdxW-1:0] open_ctx;
  logic [CtxIdxW-1:0] close_ctx;
  logic [CtxIdxW-1:0] flushed_ctx;
  logic [CtxIdxW-1:0] vdwt_done_ctx;
  logic [CtxIdxW-1:0] rda_ctx;
  logic [CtxIdxW-1:0] pack_done_ctx;
  assign open_ctx = seg_open_i.ctx[CtxIdxW-1:0];
  assign close_ctx = seg_close_i.ctx[CtxIdxW-1:0];
  assign flushed_ctx = seg_flushed_i.ctx[CtxIdxW-1:0];
  assign vdwt_done_ctx = vdwt_done_i.ctx[CtxIdxW-1:0];
  assign rda_ctx = rda_done_i.ctx[CtxIdxW-1:0];
  assign pack_done_ctx = pack_done_i.ctx[CtxIdxW-1:0];

  seg_rec_t [NumCtx-1:0][Records-1:0] rec_q;
  logic [NumCtx-1:0][RecW-1:0]
      open_ptr_q, close_ptr_q, flush_ptr_q, xform_ptr_q, code_ptr_q, pack_ptr_q;
  logic [NumCtx-1:0][1:0] buf_busy_q, code_busy_q;

  assign rec_o = rec_q;
  assign code_ptr_o = code_ptr_q;
  assign pack_ptr_o = pack_ptr_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_empty_o[c] = 1'b1;
      for (int r = 0; r < Records; r++) begin
        if (rec_q[c][r].stage != SEG_FREE) ctx_empty_o[c] = 1'b0;
      end
    end
  end

  // Free segment-buffer slot per context. The pair flag says both slots and
  // the next two records are free, so ingest may open a second segment in the
  // other slot before this offer has caught up with the first open.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [RecW-1:0] next_ptr;
      next_ptr = open_ptr_q[c] + 1'b1;
      slot_id_o[c] = buf_busy_q[c][0] ? 1'b1 : 1'b0;
      slot_avail_o[c] = (state_i[c] == CTX_RUNNING) && (buf_busy_q[c] != 2'b11) &&
          (rec_q[c][open_ptr_q[c]].stage == SEG_FREE);
      slot_pair_o[c] = slot_avail_o[c] && (buf_busy_q[c] == 2'b00) &&
          (rec_q[c][next_ptr].stage == SEG_FREE);
    end
  end

  assign seg_open_ready_o = 1'b1;
  assign seg_close_ready_o = 1'b1;
  assign seg_flushed_ready_o = 1'b1;
  assign vdwt_done_ready_o = 1'b1;
  assign rda_done_ready_o = 1'b1;
  assign pack_done_ready_o = 1'b1;

  logic open_fire, close_fire, flushed_fire;
  assign open_fire = seg_open_valid_i && seg_open_ready_o;
  assign close_fire = seg_close_valid_i && seg_close_ready_o;
  assign flushed_fire = seg_flushed_valid_i && seg_flushed_ready_o;

  // ---------------------------------------------------------------------------
  // Head progress
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] xform_start, xform_finish, xform_read, code_start, code_finish, alloc_finish;
  logic [NumCtx-1:0] pack_finish, empty_skip, code_skip;

  // transform progress of each context's xform head
  logic [NumCtx-1:0][BandBlkW:0] blk_next_q, blk_done_q;
  logic [NumCtx-1:0] vdwt_busy_q;
  logic [NumCtx-1:0][BandBlkW:0] band_blocks;
  // segment-buffer slot of the xform head already given back
  logic [NumCtx-1:0] buf_free_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      band_blocks[c] = (BandBlkW + 1)'((BandCntW'(geom_i[c].nb_m1) + BandCntW'(8)) >> 3);
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      seg_rec_t xrec, crec;
      xrec = rec_q[c][xform_ptr_q[c]];
      crec = rec_q[c][code_ptr_q[c]];
      xform_start[c] = (xrec.stage == SEG_FLUSHED) && (xrec.lines != '0) && (code_busy_q[c] != 2'b11);
      empty_skip[c] = (xrec.stage == SEG_FLUSHED) && (xrec.lines == '0);
      xform_finish[c] = (xrec.stage == SEG_XFORM) && (blk_done_q[c] == band_blocks[c]);
      // The last band block is in vdwt and its reads have all returned, so we
      // give the segment-buffer slot back before vdwt's writes are answered.
      // The flag is read only while the block's job is counted as busy here,
      // because vdwt raises it for the job it holds.
      xform_read[c] = (xrec.stage == SEG_XFORM) && !buf_free_q[c] && vdwt_busy_q[c] &&
          (blk_next_q[c] == band_blocks[c]) && vdwt_read_done_i[c] && !xform_finish[c];
      code_start[c] = (crec.stage == SEG_XFORMED) && (crec.lines != '0) && code_ready_i[c];
      code_skip[c] = (crec.stage == SEG_XFORMED) && (crec.lines == '0);
      code_finish[c] = (crec.stage == SEG_CODE) && code_done_i[c];
    end
  end

  assign code_start_o = code_start;

  // rda completions are matched to the context's allocating head
  always_comb begin
    alloc_finish = '0;
    if (rda_done_valid_i) alloc_finish[rda_ctx] = 1'b1;
  end

  always_comb begin
    pack_finish = '0;
    if (pack_done_valid_i && pack_done_ready_o) pack_finish[pack_done_ctx] = 1'b1;
  end
  assign pack_finish_o = pack_finish;

  // rda takes the complete segments of a context by coding slot, not by age,
  // so dispatch holds back the last group of the coding head while an older
  // segment of the same context waits for its allocation.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      older_unallocated_o[c] = 1'b0;
      for (int r = 0; r < Records; r++) begin
        if (rec_q[c][r].stage inside {SEG_CODE_WAIT, SEG_ALLOC} && !rec_q[c][r].allocated) begin
          older_unallocated_o[c] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  // groups of each coding slot whose codeword stopped at its area
  logic [NumCtx-1:0][1:0][GroupW:0] area_count_q;
  logic [NumCtx-1:0] area_wait_q;
  logic [NumCtx-1:0][RecW-1:0] area_rec_q;
  logic [NumCtx-1:0][23:0] area_seg_q;
  logic [NumCtx-1:0][GroupW:0] area_groups_q;
  logic [CtxIdxW-1:0] lane_ctx;
  logic area_take;
  logic [CtxIdxW-1:0] area_ctx;
  assign lane_ctx = lane_done_i.ctx[CtxIdxW-1:0];

  logic [NumCtx-1:0] coding_slot_next;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      coding_slot_next[c] = code_busy_q[c][0] ? 1'b1 : 1'b0;
    end
  end

  // Error marks. A burst names the store slot it served, and the record holding
  // that slot is flagged: a segment-buffer slot from the open until vdwt has
  // read it, a coding slot from the transform until the packet is written.
  // Staging lines carry no segment, so a staging mark flags every segment
  // still on its way to the segment buffer, and every segment the context
  // opens until it leaves the running state (its drain is then on the way).
  err_mark_t [NumCtx-1:0] mark;
  logic [NumCtx-1:0][Records-1:0] hit_segbuf, hit_code, hit_stage;
  logic [NumCtx-1:0] stage_err_q;
  logic [NumCtx-1:0] open_err;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      mark[c] = rd_mark_i[c] | wr_mark_i[c];
      open_err[c] = (stage_err_q[c] || mark[c].stage) && (state_i[c] == CTX_RUNNING);
      for (int r = 0; r < Records; r++) begin
        seg_rec_t rec;
        rec = rec_q[c][r];
        hit_segbuf[c][r] = mark[c].segbuf[rec.buf_slot] &&
            (rec.stage inside {SEG_RECV, SEG_CLOSED, SEG_FLUSHED} ||
             (rec.stage == SEG_XFORM && !buf_free_q[c]));
        hit_code[c][r] = mark[c].code[rec.code_slot] && rec.has_code_slot &&
            (rec.stage inside {SEG_XFORM, SEG_XFORMED, SEG_CODE, SEG_CODE_WAIT, SEG_ALLOC,
                               SEG_PACK_READY, SEG_PACKING});
        hit_stage[c][r] = mark[c].stage && (rec.stage inside {SEG_RECV, SEG_CLOSED});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_err_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        stage_err_q[c] <= open_err[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
      open_ptr_q <= '0;
      close_ptr_q <= '0;
      flush_ptr_q <= '0;
      xform_ptr_q <= '0;
      code_ptr_q <= '0;
      pack_ptr_q <= '0;
      buf_busy_q <= '0;
      buf_free_q <= '0;
      code_busy_q <= '0;
      area_count_q <= '0;
      area_wait_q <= '0;
      area_rec_q <= '0;
      area_seg_q <= '0;
      area_groups_q <= '0;
    end else begin
      if (lane_done_valid_i && lane_done_i.area_full) begin
        area_count_q[lane_ctx][lane_done_i.slot] <= area_count_q[lane_ctx][lane_done_i.slot] + 1'b1;
      end
      if (area_take) area_wait_q[area_ctx] <= 1'b0;

      for (int c = 0; c < NumCtx; c++) begin
        logic area_busy;

        // opened by ingest
        if (open_fire && seg_open_i.ctx == CtxW'(c)) begin
          rec_q[c][open_ptr_q[c]].stage <= SEG_RECV;
          rec_q[c][open_ptr_q[c]].seg_num <= seg_open_i.seg_num;
          rec_q[c][open_ptr_q[c]].cfg <= seg_open_i.cfg;
          rec_q[c][open_ptr_q[c]].buf_slot <= seg_open_i.slot;
          rec_q[c][open_ptr_q[c]].has_code_slot <= 1'b0;
          rec_q[c][open_ptr_q[c]].allocated <= 1'b0;
          rec_q[c][open_ptr_q[c]].flags <= '0;
          rec_q[c][open_ptr_q[c]].flags.error <= open_err[c];
          buf_busy_q[c][seg_open_i.slot] <= 1'b1;
          open_ptr_q[c] <= open_ptr_q[c] + 1'b1;
        end

        // closed by ingest, in opening order
        if (close_fire && seg_close_i.ctx == CtxW'(c)) begin
          rec_q[c][close_ptr_q[c]].stage <= SEG_CLOSED;
          rec_q[c][close_ptr_q[c]].lines <= seg_close_i.lines;
          rec_q[c][close_ptr_q[c]].flags <= seg_close_i.flags;
          rec_q[c][close_ptr_q[c]].flags.error <= seg_close_i.flags.error ||
              rec_q[c][close_ptr_q[c]].flags.error;
          rec_q[c][close_ptr_q[c]].sat_count <= seg_close_i.sat_count;
          rec_q[c][close_ptr_q[c]].stuck_count <= seg_close_i.stuck_count;
          close_ptr_q[c] <= close_ptr_q[c] + 1'b1;
        end

        // every hdwt write of the segment has its response
        if (flushed_fire && seg_flushed_i.ctx == CtxW'(c)) begin
          rec_q[c][flush_ptr_q[c]].stage <= SEG_FLUSHED;
          flush_ptr_q[c] <= flush_ptr_q[c] + 1'b1;
        end

        // transform head
        if (xform_start[c]) begin
          rec_q[c][xform_ptr_q[c]].stage <= SEG_XFORM;
          rec_q[c][xform_ptr_q[c]].code_slot <= coding_slot_next[c];
          rec_q[c][xform_ptr_q[c]].has_code_slot <= 1'b1;
          code_busy_q[c][coding_slot_next[c]] <= 1'b1;
          area_count_q[c][coding_slot_next[c]] <= '0;
        end
        // a segment without lines skips vdwt, the lanes and rda
        if (empty_skip[c]) begin
          rec_q[c][xform_ptr_q[c]].stage <= SEG_XFORMED;
          buf_busy_q[c][rec_q[c][xform_ptr_q[c]].buf_slot] <= 1'b0;
          xform_ptr_q[c] <= xform_ptr_q[c] + 1'b1;
        end
        if (xform_read[c]) begin
          buf_busy_q[c][rec_q[c][xform_ptr_q[c]].buf_slot] <= 1'b0;
          buf_free_q[c] <= 1'b1;
        end
        if (xform_finish[c]) begin
          rec_q[c][xform_ptr_q[c]].stage <= SEG_XFORMED;
          if (!buf_free_q[c]) buf_busy_q[c][rec_q[c][xform_ptr_q[c]].buf_slot] <= 1'b0;
          buf_free_q[c]  <= 1'b0;
          xform_ptr_q[c] <= xform_ptr_q[c] + 1'b1;
        end

        // coding head
        if (code_start[c]) begin
          rec_q[c][code_ptr_q[c]].stage <= SEG_CODE;
        end
        if (code_skip[c]) begin
          rec_q[c][code_ptr_q[c]].stage <= SEG_PACK_READY;
          code_ptr_q[c] <= code_ptr_q[c] + 1'b1;
        end
        if (code_finish[c]) begin
          rec_q[c][code_ptr_q[c]].stage <= SEG_CODE_WAIT;
          code_ptr_q[c] <= code_ptr_q[c] + 1'b1;
        end
        // Every group is in, so the area stops are known. One entry waits at
        // a time per context, so a second segment with stops stays in
        // SEG_CODE_WAIT until the first entry is taken. Oldest first.
        area_busy = area_wait_q[c];
        for (int j = 0; j < Records; j++) begin
          logic [RecW-1:0] r;
          logic [GroupW:0] stopped;
          r = pack_ptr_q[c] + RecW'(j);
          stopped = area_count_q[c][rec_q[c][r].code_slot];
          if (rec_q[c][r].stage == SEG_CODE_WAIT && slot_coded_i[c][rec_q[c][r].code_slot] &&
              !(area_busy && stopped != '0)) begin
            rec_q[c][r].stage <= SEG_ALLOC;
            if (stopped != '0) begin
              rec_q[c][r].flags.truncated <= 1'b1;
              area_busy = 1'b1;
              area_wait_q[c] <= 1'b1;
              area_rec_q[c] <= r;
              area_seg_q[c] <= rec_q[c][r].seg_num[23:0];
              area_groups_q[c] <= stopped;
            end
          end
        end
        // rda may finish in the cycle the last lane result is counted
        for (int r = 0; r < Records; r++) begin
          if (alloc_finish[c] && rec_q[c][r].code_slot == rda_done_i.slot &&
              rec_q[c][r].stage inside {SEG_CODE, SEG_CODE_WAIT, SEG_ALLOC}) begin
            rec_q[c][r].allocated <= 1'b1;
          end
          // The pack job waits for the segment's own entry, not the
          // allocation, so the entry is in the log before the packet.
          if (rec_q[c][r].stage == SEG_ALLOC && rec_q[c][r].allocated &&
              !(area_wait_q[c] && area_rec_q[c] == RecW'(r))) begin
            rec_q[c][r].stage <= SEG_PACK_READY;
          end
        end

        // pack head
        if (pack_start_i[c]) begin
          rec_q[c][pack_ptr_q[c]].stage <= SEG_PACKING;
        end
        if (pack_finish[c]) begin
          rec_q[c][pack_ptr_q[c]].stage <= SEG_FREE;
          if (rec_q[c][pack_ptr_q[c]].has_code_slot) begin
            code_busy_q[c][rec_q[c][pack_ptr_q[c]].code_slot] <= 1'b0;
          end
          pack_ptr_q[c] <= pack_ptr_q[c] + 1'b1;
        end

        // error marks, after the close so that neither is lost
        for (int r = 0; r < Records; r++) begin
          if (hit_segbuf[c][r] || hit_code[c][r] || hit_stage[c][r]) begin
            rec_q[c][r].flags.error <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CODED_AREA_FULL entries
  // ---------------------------------------------------------------------------

  // The context offered is kept until the log takes it, so the entry stays
  // stable while a lower context raises one.
  logic area_lock_q;
  logic [CtxIdxW-1:0] area_ctx_q;
  logic [CtxIdxW-1:0] area_first;

  always_comb begin
    area_first = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (area_wait_q[c]) area_first = CtxIdxW'(c);
    end
  end

  assign area_ctx = area_lock_q ? area_ctx_q : area_first;
  assign area_valid_o = (area_wait_q != '0);
  assign area_take = area_valid_o && area_ready_i;
  assign area_o.code = ERR_CODED_AREA_FULL;
  assign area_o.ctx = CtxW'(area_ctx);
  assign area_o.seg_num = area_seg_q[area_ctx];
  assign area_o.detail = 32'(area_groups_q[area_ctx]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_lock_q <= 1'b0;
      area_ctx_q  <= '0;
    end else begin
      area_lock_q <= area_valid_o && !area_ready_i;
      area_ctx_q  <= area_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // vdwt band-block jobs, round robin over contexts
  // ---------------------------------------------------------------------------

  logic [CtxIdxW-1:0] vdwt_rr_q;
  logic [NumCtx-1:0] vdwt_want;
  logic vdwt_pick_valid;
  logic [CtxIdxW-1:0] vdwt_pick;
  logic vdwt_fire;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      vdwt_want[c] = (rec_q[c][xform_ptr_q[c]].stage == SEG_XFORM) && !vdwt_busy_q[c] &&
          (blk_next_q[c] != band_blocks[c]);
    end
    vdwt_pick_valid = 1'b0;
    vdwt_pick = '0;
    for (int step = NumCtx; step > 0; step--) begin
      int c;
      c = int'(vdwt_rr_q) + step;
      if (c >= NumCtx) c = c - NumCtx;
      if (vdwt_want[c]) begin
        vdwt_pick_valid = 1'b1;
        vdwt_pick = CtxIdxW'(c);
      end
    end
  end

  vdwt_job_t vdwt_job_q;
  logic vdwt_job_valid_q;
  assign vdwt_job_valid_o = vdwt_job_valid_q;
  assign vdwt_job_o = vdwt_job_q;
  assign vdwt_fire = vdwt_job_valid_q && vdwt_job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vdwt_rr_q <= '0;
      vdwt_job_valid_q <= 1'b0;
      vdwt_job_q <= '0;
      blk_next_q <= '0;
      blk_done_q <= '0;
      vdwt_busy_q <= '0;
    end else begin
      if (vdwt_fire) begin
        vdwt_job_valid_q <= 1'b0;
      end
      if ((!vdwt_job_valid_q || vdwt_fire) && vdwt_pick_valid) begin
        seg_rec_t rec;
        rec = rec_q[vdwt_pick][xform_ptr_q[vdwt_pick]];
        vdwt_job_valid_q <= 1'b1;
        vdwt_job_q.ctx <= CtxW'(vdwt_pick);
        vdwt_job_q.epoch <= epoch_i[vdwt_pick];
        vdwt_job_q.seg_slot <= rec.buf_slot;
        vdwt_job_q.coef_slot <= rec.code_slot;
        vdwt_job_q.band_blk <= BandBlkW'(blk_next_q[vdwt_pick]);
        vdwt_job_q.last_blk <= (blk_next_q[vdwt_pick] + 1'b1 == band_blocks[vdwt_pick]);
        vdwt_job_q.lines <= rec.lines;
        vdwt_job_q.filter <= rec.cfg.filter;
        vdwt_job_q.geom <= geom_i[vdwt_pick];
        blk_next_q[vdwt_pick] <= blk_next_q[vdwt_pick] + 1'b1;
        vdwt_busy_q[vdwt_pick] <= 1'b1;
        vdwt_rr_q <= vdwt_pick;
      end
      if (vdwt_done_valid_i) begin
        vdwt_busy_q[vdwt_done_ctx] <= 1'b0;
        blk_done_q[vdwt_done_ctx]  <= blk_done_q[vdwt_done_ctx] + 1'b1;
      end
      for (int c = 0; c < NumCtx; c++) begin
        if (xform_finish[c]) begin
          blk_next_q[c] <= '0;
          blk_done_q[c] <= '0;
        end
      end
    end
  end

  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(vdwt_job, vdwt_job_valid_o, vdwt_job_ready_i, vdwt_job_o)
  `ITH_ASSERT_HANDSHAKE(area, area_valid_o, area_ready_i, area_o)
  `ITH_ASSERT(area_offer_waits, area_valid_o |-> area_wait_q[area_ctx])
  for (genvar c = 0; c < NumCtx; c++) begin : g_area_check
    `ITH_ASSERT(area_entry_holds_pack,
                area_wait_q[c] |-> rec_q[c][area_rec_q[c]].stage == SEG_ALLOC)
  end
  // An open may arrive a few clocks after the context left the running state,
  // when the slot it was offered is still free.
  `ITH_ASSERT(
      open_only_with_slot,
      open_fire |-> open_window_i[open_ctx] && (buf_busy_q[open_ctx] != 2'b11) && (rec_q[open_ctx][open_ptr_q[open_ctx]].stage == SEG_FREE) && (seg_open_i.slot == slot_id_o[open_ctx]))
  `ITH_ASSERT(close_matches_receiving,
              close_fire |-> (rec_q[close_ctx][close_ptr_q[close_ctx]].stage == SEG_RECV))
  `ITH_ASSERT(flush_matches_closed,
              flushed_fire |-> (rec_q[flushed_ctx][flush_ptr_q[flushed_ctx]].stage == SEG_CLOSED))
  `ITH_ASSERT(vdwt_done_expected, vdwt_done_valid_i |-> vdwt_busy_q[vdwt_done_ctx])
  // every slot mark finds exactly the one segment holding its slot
  for (genvar c = 0; c < NumCtx; c++) begin : g_mark_check
    for (genvar s = 0; s < (1 << SlotW); s++) begin : g_slot
      logic [Records-1:0] segbuf_holders, code_holders;
      for (genvar r = 0; r < Records; r++) begin : g_rec
        assign segbuf_holders[r] = hit_segbuf[c][r] && (rec_q[c][r].buf_slot == SlotW'(s));
        assign code_holders[r]   = hit_code[c][r] && (rec_q[c][r].code_slot == SlotW'(s));
      end
      `ITH_ASSERT(segbuf_mark_held,
                  mark[c].segbuf[s] |-> buf_busy_q[c][s] && $onehot(segbuf_holders))
      `ITH_ASSERT(code_mark_held, mark[c].code[s] |-> code_busy_q[c][s] && $onehot(code_holders))
    end
  end
  `ITH_ASSERT(
      pack_done_expected,
      pack_done_valid_i |-> (rec_q[pack_done_ctx][pack_ptr_q[pack_done_ctx]].stage == SEG_PACKING))

endmodule
