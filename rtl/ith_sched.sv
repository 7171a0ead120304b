// Segment lifecycle and job dispatch. Each context keeps a ring of four segment
// records that move, in order, through reception, the vertical transform,
// coding, allocation and packing. A segment holds one of two segment-buffer
// slots until vdwt has read it, and one of two coding slots (coefficient,
// coded and RD stores) until its packet is written. Group jobs go to the lanes
// by deficit-weighted round robin in lane cycles, charged with an estimate at
// dispatch and corrected when the lane reports its real cost. In strict-share
// mode a context also needs a non-negative token bucket (ith_sched_share), so
// it never draws more than its weight's share of the enabled lanes.

module ith_sched
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned QuantumShift = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // context control
    input  logic       [  NumCtx-1:0]             ctx_enable_i,
    input  logic       [  NumCtx-1:0]             ctx_cfg_ok_i,
    input  geom_t      [  NumCtx-1:0]             geom_i,
    input  logic       [  NumCtx-1:0][       7:0] weight_i,
    input  logic                                  share_lending_i,
    input  logic       [NumLanes-1:0]             lane_enable_i,
    input  logic       [  NumCtx-1:0]             ctx_reset_req_i,
    input  logic       [  NumCtx-1:0]             ctx_resume_i,
    input  logic       [  NumCtx-1:0]             ctx_halt_req_i,
    input  logic       [  NumCtx-1:0]             ctx_mem_idle_i,
    output ctx_state_e [  NumCtx-1:0]             ctx_state_o,
    output logic       [  NumCtx-1:0][EpochW-1:0] ctx_epoch_o,
    output logic       [  NumCtx-1:0]             ctx_drain_done_o,
    output logic       [  NumCtx-1:0]             ctx_seg_pending_o,

    // Incoming records carry fields for other units; sched reads what it needs.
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
    output logic       vdwt_job_valid_o,
    input  logic       vdwt_job_ready_i,
    output vdwt_job_t  vdwt_job_o,
    input  logic       vdwt_done_valid_i,
    output logic       vdwt_done_ready_o,
    input  vdwt_done_t vdwt_done_i,

    // lanes
    output logic                      prep_job_valid_o,
    input  logic                      prep_job_ready_i,
    output lane_job_t                 prep_job_o,
    input  logic       [NumLanes-1:0] bank_free_i,
    input  logic                      lane_done_valid_i,
    output logic                      lane_done_ready_o,
    input  lane_done_t                lane_done_i,

    // allocation and packing
    output logic                            rda_job_valid_o,
    input  logic                            rda_job_ready_i,
    output rda_job_t                        rda_job_o,
    input  logic                            rda_done_valid_i,
    output logic                            rda_done_ready_o,
    input  seg_flushed_t                    rda_done_i,
    // A packet never exceeds its budget, so a pack job is issued only when the
    // ring can take a packet of the whole budget; pack then never waits on a
    // full ring while other contexts' packets queue behind it.
    input  logic         [NumCtx-1:0][31:0] ring_free_i,
    input  logic         [NumCtx-1:0][31:0] ring_size_i,
    output logic         [NumCtx-1:0]       pack_room_o,
    output logic         [NumCtx-1:0]       ring_wait_o,
    output logic                            pack_job_valid_o,
    input  logic                            pack_job_ready_i,
    output pack_job_t                       pack_job_o,
    input  logic                            pack_done_valid_i,
    output logic                            pack_done_ready_o,
    input  pack_done_t                      pack_done_i,

    // verilator lint_on UNUSEDSIGNAL

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_evt_t err_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned Records = 4;
  localparam int unsigned RecW = 2;
  localparam int unsigned DeficitW = 32;
  localparam int unsigned EstimateW = CycleW;
  localparam int unsigned CapBaseW = BinCapW + BandCntW + 3;

  // Record copies below read a few fields each.
  // verilator lint_off UNUSEDSIGNAL

  typedef enum logic [3:0] {
    SEG_FREE,
    SEG_RECV,        // ingest is receiving it
    SEG_CLOSED,      // framed, hdwt writes still in flight
    SEG_FLUSHED,     // in the segment buffer, waiting for a coding slot
    SEG_XFORM,       // vdwt band blocks
    SEG_XFORMED,     // coefficient store complete, waiting for the lanes
    SEG_CODE,        // groups being dispatched
    SEG_CODE_WAIT,   // every group dispatched, lanes still coding
    SEG_ALLOC,       // every group coded, rda allocating
    SEG_PACK_READY,  // waiting for pack
    SEG_PACKING
  } seg_stage_e;

  typedef struct packed {
    seg_stage_e          stage;
    logic [SegNumW-1:0]  seg_num;
    segcfg_t             cfg;
    logic [SlotW-1:0]    buf_slot;
    logic [SlotW-1:0]    code_slot;
    logic                has_code_slot;
    logic                allocated;
    logic [LineCntW-1:0] lines;
    seg_flags_t          flags;
    logic [CountW-1:0]   sat_count;
    logic [15:0]         stuck_count;
  } seg_rec_t;


  // Lane results are registered before the deficit and estimate arithmetic,
  // which does not fit behind the lane arbiter in one cycle.
  logic done_valid_q;
  lane_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= lane_done_valid_i;
      if (lane_done_valid_i) done_q <= lane_done_i;
    end
  end

  // context indices of the incoming records
  logic [CtxIdxW-1:0] open_ctx;
  logic [CtxIdxW-1:0] close_ctx;
  logic [CtxIdxW-1:0] flushed_ctx;
  logic [CtxIdxW-1:0] vdwt_done_ctx;
  logic [CtxIdxW-1:0] done_ctx;
  logic [CtxIdxW-1:0] rda_ctx;
  logic [CtxIdxW-1:0] pack_done_ctx;
  logic [CtxIdxW-1:0] prep_ctx;
  assign open_ctx = seg_open_i.ctx[CtxIdxW-1:0];
  assign close_ctx = seg_close_i.ctx[CtxIdxW-1:0];
  assign flushed_ctx = seg_flushed_i.ctx[CtxIdxW-1:0];
  assign vdwt_done_ctx = vdwt_done_i.ctx[CtxIdxW-1:0];
  assign done_ctx = done_q.ctx[CtxIdxW-1:0];
  assign rda_ctx = rda_done_i.ctx[CtxIdxW-1:0];
  assign pack_done_ctx = pack_done_i.ctx[CtxIdxW-1:0];
  assign prep_ctx = prep_job_o.ctx[CtxIdxW-1:0];

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    DRAIN_NONE,
    DRAIN_RESET,
    DRAIN_HALT,
    DRAIN_DISABLE
  } drain_e;

  ctx_state_e [NumCtx-1:0] state_q;
  drain_e [NumCtx-1:0] drain_q;
  logic [NumCtx-1:0] enable_q;
  logic [NumCtx-1:0][EpochW-1:0] epoch_q;
  logic [NumCtx-1:0] drain_done_q;
  logic [NumCtx-1:0] ctx_empty;
  logic [NumCtx-1:0] log_reset_q;
  logic [NumCtx-1:0][23:0] log_seg_q;
  logic [CtxIdxW-1:0] log_ctx;

  seg_rec_t [NumCtx-1:0][Records-1:0] rec_q;
  logic [NumCtx-1:0][RecW-1:0]
      open_ptr_q, close_ptr_q, flush_ptr_q, xform_ptr_q, code_ptr_q, pack_ptr_q;
  logic [NumCtx-1:0][1:0] buf_busy_q, code_busy_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_empty[c] = 1'b1;
      for (int r = 0; r < Records; r++) begin
        if (rec_q[c][r].stage != SEG_FREE) ctx_empty[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: CTX_DISABLED};
      drain_q <= '{default: DRAIN_NONE};
      enable_q <= '0;
      epoch_q <= '0;
      drain_done_q <= '0;
      log_reset_q <= '0;
      log_seg_q <= '0;
    end else begin
      drain_done_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        enable_q[c] <= ctx_enable_i[c];
        if (err_valid_o && err_ready_i && log_ctx == CtxIdxW'(c)) log_reset_q[c] <= 1'b0;

        unique case (state_q[c])
          CTX_DISABLED: begin
            if (ctx_enable_i[c] && !enable_q[c]) begin
              state_q[c] <= ctx_cfg_ok_i[c] ? CTX_RUNNING : CTX_HALTED;
              drain_q[c] <= ctx_cfg_ok_i[c] ? DRAIN_NONE : DRAIN_HALT;
            end
          end

          CTX_RUNNING: begin
            if (!ctx_enable_i[c]) begin
              state_q[c] <= CTX_DRAINING;
              drain_q[c] <= DRAIN_DISABLE;
              epoch_q[c] <= epoch_q[c] + 1'b1;
            end else if (ctx_halt_req_i[c]) begin
              state_q[c] <= CTX_HALTED;
              drain_q[c] <= DRAIN_HALT;
              epoch_q[c] <= epoch_q[c] + 1'b1;
            end else if (ctx_reset_req_i[c]) begin
              state_q[c] <= CTX_DRAINING;
              drain_q[c] <= DRAIN_RESET;
              epoch_q[c] <= epoch_q[c] + 1'b1;
              log_reset_q[c] <= 1'b1;
              log_seg_q[c] <= rec_q[c][open_ptr_q[c]-1'b1].seg_num[23:0];
            end
          end

          CTX_DRAINING: begin
            if (ctx_empty[c] && ctx_mem_idle_i[c]) begin
              drain_q[c] <= DRAIN_NONE;
              if (drain_q[c] == DRAIN_RESET && ctx_enable_i[c]) begin
                state_q[c] <= CTX_RUNNING;
                drain_done_q[c] <= 1'b1;
              end else begin
                state_q[c] <= CTX_DISABLED;
                drain_done_q[c] <= (drain_q[c] == DRAIN_RESET);
              end
            end
          end

          // A halted context finishes the segments it already received, then
          // waits for RESUME, or for a disable.
          CTX_HALTED: begin
            if (ctx_empty[c] && ctx_mem_idle_i[c]) begin
              drain_q[c] <= DRAIN_NONE;
              if (!ctx_enable_i[c]) begin
                state_q[c] <= CTX_DISABLED;
              end else if (ctx_resume_i[c] && ctx_cfg_ok_i[c]) begin
                state_q[c] <= CTX_RUNNING;
              end
            end
          end

          default: state_q[c] <= CTX_DISABLED;
        endcase
      end
    end
  end

  assign ctx_state_o = state_q;
  assign ctx_epoch_o = epoch_q;
  assign ctx_drain_done_o = drain_done_q;

  // drain entries for the error log
  always_comb begin
    log_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (log_reset_q[c]) log_ctx = CtxIdxW'(c);
    end
  end
  assign err_valid_o = (log_reset_q != '0);
  assign err_o.code = ERR_RESET_DRAIN;
  assign err_o.ctx = CtxW'(log_ctx);
  assign err_o.seg_num = log_seg_q[log_ctx];
  assign err_o.detail = 32'(epoch_q[log_ctx]);

  // ---------------------------------------------------------------------------
  // Segment records
  // ---------------------------------------------------------------------------

  // Free segment-buffer slot per context. The pair flag says both slots and
  // the next two records are free, so ingest may open a second segment in the
  // other slot before this offer has caught up with the first open.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [RecW-1:0] next_ptr;
      next_ptr = open_ptr_q[c] + 1'b1;
      slot_id_o[c] = buf_busy_q[c][0] ? 1'b1 : 1'b0;
      slot_avail_o[c] = (state_q[c] == CTX_RUNNING) && (buf_busy_q[c] != 2'b11) &&
          (rec_q[c][open_ptr_q[c]].stage == SEG_FREE);
      slot_pair_o[c] = slot_avail_o[c] && (buf_busy_q[c] == 2'b00) &&
          (rec_q[c][next_ptr].stage == SEG_FREE);
    end
  end

  assign seg_open_ready_o = 1'b1;
  assign seg_close_ready_o = 1'b1;
  assign seg_flushed_ready_o = 1'b1;
  assign vdwt_done_ready_o = 1'b1;
  assign lane_done_ready_o = 1'b1;

  logic open_fire, close_fire, flushed_fire;
  assign open_fire = seg_open_valid_i && seg_open_ready_o;
  assign close_fire = seg_close_valid_i && seg_close_ready_o;
  assign flushed_fire = seg_flushed_valid_i && seg_flushed_ready_o;

  // per-stage progress of the head records
  logic [NumCtx-1:0] xform_start, xform_finish, code_start, code_finish, alloc_finish;
  logic [NumCtx-1:0] pack_start, pack_finish, empty_skip, code_skip;

  // transform progress of each context's xform head
  logic [NumCtx-1:0][BandBlkW:0] blk_next_q, blk_done_q;
  logic [NumCtx-1:0] vdwt_busy_q;
  logic [NumCtx-1:0][BandBlkW:0] band_blocks;

  // coding progress of each context's code head
  logic [NumCtx-1:0][GroupW:0] group_next_q, group_total_q;
  logic [NumCtx-1:0][1:0][GroupW:0] slot_total_q, slot_done_q;
  logic [NumCtx-1:0][3:0] group_row_q;
  logic [NumCtx-1:0][ColBlkW:0] group_col_q;
  logic [NumCtx-1:0] rda_sent_q;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      band_blocks[c] = (BandBlkW + 1)'((BandCntW'(geom_i[c].nb_m1) + BandCntW'(8)) >> 3);
    end
  end

  // The bin cap base of the coding head is registered from the head record
  // and a registered NB, off the path from the geometry input, so a new
  // coding head waits a clock before it starts.
  logic [NumCtx-1:0][CapBaseW-1:0] cap_next_q;
  logic [NumCtx-1:0][RecW-1:0] cap_ptr_q;
  logic [NumCtx-1:0][BandCntW-1:0] bands_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_next_q <= '0;
      cap_ptr_q  <= '0;
      bands_q    <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        bands_q[c] <= BandCntW'(geom_i[c].nb_m1) + 1'b1;
        cap_ptr_q[c] <= code_ptr_q[c];
        cap_next_q[c] <= CapBaseW'(rec_q[c][code_ptr_q[c]].cfg.bin_cap) * CapBaseW'(bands_q[c]) << 3;
      end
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
      code_start[c] = (crec.stage == SEG_XFORMED) && (crec.lines != '0) &&
          (cap_ptr_q[c] == code_ptr_q[c]);
      code_skip[c] = (crec.stage == SEG_XFORMED) && (crec.lines == '0);
      code_finish[c] = (crec.stage == SEG_CODE) && rda_sent_q[c] &&
          (group_next_q[c] == group_total_q[c]);
    end
  end

  // rda completions are matched to the context's allocating head
  assign rda_done_ready_o = 1'b1;
  always_comb begin
    alloc_finish = '0;
    if (rda_done_valid_i) alloc_finish[rda_ctx] = 1'b1;
  end

  always_comb begin
    pack_finish = '0;
    if (pack_done_valid_i && pack_done_ready_o) pack_finish[pack_done_ctx] = 1'b1;
  end
  assign pack_done_ready_o = 1'b1;

  logic [NumCtx-1:0] coding_slot_next;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      coding_slot_next[c] = code_busy_q[c][0] ? 1'b1 : 1'b0;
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
      code_busy_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        // opened by ingest
        if (open_fire && seg_open_i.ctx == CtxW'(c)) begin
          rec_q[c][open_ptr_q[c]].stage <= SEG_RECV;
          rec_q[c][open_ptr_q[c]].seg_num <= seg_open_i.seg_num;
          rec_q[c][open_ptr_q[c]].cfg <= seg_open_i.cfg;
          rec_q[c][open_ptr_q[c]].buf_slot <= seg_open_i.slot;
          rec_q[c][open_ptr_q[c]].has_code_slot <= 1'b0;
          rec_q[c][open_ptr_q[c]].allocated <= 1'b0;
          buf_busy_q[c][seg_open_i.slot] <= 1'b1;
          open_ptr_q[c] <= open_ptr_q[c] + 1'b1;
        end

        // closed by ingest, in opening order
        if (close_fire && seg_close_i.ctx == CtxW'(c)) begin
          rec_q[c][close_ptr_q[c]].stage <= SEG_CLOSED;
          rec_q[c][close_ptr_q[c]].lines <= seg_close_i.lines;
          rec_q[c][close_ptr_q[c]].flags <= seg_close_i.flags;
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
        end
        // a segment without lines skips vdwt, the lanes and rda
        if (empty_skip[c]) begin
          rec_q[c][xform_ptr_q[c]].stage <= SEG_XFORMED;
          buf_busy_q[c][rec_q[c][xform_ptr_q[c]].buf_slot] <= 1'b0;
          xform_ptr_q[c] <= xform_ptr_q[c] + 1'b1;
        end
        if (xform_finish[c]) begin
          rec_q[c][xform_ptr_q[c]].stage <= SEG_XFORMED;
          buf_busy_q[c][rec_q[c][xform_ptr_q[c]].buf_slot] <= 1'b0;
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
        for (int r = 0; r < Records; r++) begin
          if (rec_q[c][r].stage == SEG_CODE_WAIT &&
              slot_done_q[c][rec_q[c][r].code_slot] == slot_total_q[c][rec_q[c][r].code_slot]) begin
            rec_q[c][r].stage <= SEG_ALLOC;
          end
        end
        // rda may finish in the cycle the last lane result is counted
        for (int r = 0; r < Records; r++) begin
          if (alloc_finish[c] && rec_q[c][r].code_slot == rda_done_i.slot &&
              rec_q[c][r].stage inside {SEG_CODE, SEG_CODE_WAIT, SEG_ALLOC}) begin
            rec_q[c][r].allocated <= 1'b1;
          end
          if (rec_q[c][r].stage == SEG_ALLOC && rec_q[c][r].allocated) begin
            rec_q[c][r].stage <= SEG_PACK_READY;
          end
        end

        // pack head
        if (pack_start[c]) begin
          rec_q[c][pack_ptr_q[c]].stage <= SEG_PACKING;
        end
        if (pack_finish[c]) begin
          rec_q[c][pack_ptr_q[c]].stage <= SEG_FREE;
          if (rec_q[c][pack_ptr_q[c]].has_code_slot) begin
            code_busy_q[c][rec_q[c][pack_ptr_q[c]].code_slot] <= 1'b0;
          end
          pack_ptr_q[c] <= pack_ptr_q[c] + 1'b1;
        end
      end
    end
  end

  // The committed set is latched by a segment at its first beat; csr keeps the
  // pending flag and clears it on this pulse.
  always_comb begin
    ctx_seg_pending_o = '0;
    if (open_fire) ctx_seg_pending_o[open_ctx] = 1'b1;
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
        vdwt_job_q.epoch <= epoch_q[vdwt_pick];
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

  // Weights from the register file, registered once for both engines, so the
  // deficit and bucket updates start from a flop.
  logic [NumCtx-1:0][7:0] weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) weight_q <= '0;
    else weight_q <= weight_i;
  end

  // ---------------------------------------------------------------------------
  // Group dispatch: deficit-weighted round robin in lane cycles
  // ---------------------------------------------------------------------------

  localparam int unsigned Quantum = 1 << QuantumShift;

  // The mode bit comes from a register, but we take it through one more so
  // that it does not start the deficit and estimate paths.
  logic strict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict <= 1'b1;
    end else begin
      strict <= !share_lending_i;
    end
  end

  logic [NumCtx-1:0][EstimateW-1:0] estimate_q;
  logic [NumCtx-1:0][EstimateW-1:0] estimate_d;
  logic [NumCtx-1:0] seeded_q;
  logic [NumCtx-1:0] trial_q;
  // clocks for a new estimate to reach the bucket's charge products
  localparam int unsigned TrialSettle = 4 * NumCtx + 8;
  localparam int unsigned TrialW = $clog2(TrialSettle + 1);
  logic [NumCtx-1:0][TrialW-1:0] trial_wait_q;
  logic [NumCtx-1:0][EstimateW-1:0] worst_q;
  logic [NumCtx-1:0][CapBaseW-1:0] cap_base_q;
  logic [CtxIdxW-1:0] lane_rr_q;
  logic [11:0] weight_sum;
  logic [CtxIdxW:0] active_count;
  logic [NumCtx-1:0] group_want;
  logic [NumCtx-1:0] bucket_ok;
  logic [NumCtx-1:0] ctx_active;
  logic prep_ready_q;
  // The bin cap of a dispatched group is scaled in the clock after the
  // dispatch, from the registered base and rows, and the job is offered then.
  logic prep_pending_q;
  logic [CapBaseW-1:0] prep_cap_base_q;
  logic [3:0] prep_rows_q;
  logic lane_free_valid;
  logic [LaneW-1:0] lane_free;
  logic [NumLanes-1:0] lane_open;
  // lane choice by estimated work ahead
  localparam int unsigned LaneWorkW = EstimateW + 2;
  localparam int unsigned LaneJobsW = 3;
  localparam int unsigned LaneKeyW = LaneWorkW + LaneJobsW + LaneW;
  logic [NumLanes-1:0][LaneWorkW-1:0] lane_work_q;
  logic [NumLanes-1:0][LaneJobsW-1:0] lane_jobs_q;
  logic [NumLanes-1:0][NumLanes-1:0] lane_before_q;
  logic [EstimateW-1:0] prep_estimate_q;
  logic prep_fire;
  lane_job_t prep_job_q;
  logic prep_job_valid_q;

  assign prep_job_valid_o = prep_job_valid_q;
  assign prep_job_o = prep_job_q;
  assign prep_fire = prep_job_valid_q && prep_job_ready_i;
  assign lane_open = bank_free_i & lane_enable_i;

  // rda takes the complete segments of a context by coding slot, not by age, so
  // we hold back the last group of the coding head while an older segment of
  // the same context waits for its allocation. Otherwise both could be complete
  // at once and rda could hand pack the younger one first, which pack never
  // takes, and the allocation order then blocks every context.
  logic [NumCtx-1:0] older_unallocated;
  logic [NumCtx-1:0] last_group;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      older_unallocated[c] = 1'b0;
      for (int r = 0; r < Records; r++) begin
        if (rec_q[c][r].stage inside {SEG_CODE_WAIT, SEG_ALLOC} && !rec_q[c][r].allocated) begin
          older_unallocated[c] = 1'b1;
        end
      end
      last_group[c] = (group_next_q[c] + 1'b1 == group_total_q[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      group_want[c] = (rec_q[c][code_ptr_q[c]].stage == SEG_CODE) && !trial_q[c] &&
          (group_next_q[c] != group_total_q[c]) && !(last_group[c] && older_unallocated[c]);
      ctx_active[c] = (state_q[c] != CTX_DISABLED);
    end
    lane_free_valid = 1'b0;
    lane_free = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_open[l]) lane_free_valid = 1'b1;
      if (lane_open[l] && &(lane_before_q[l] | ~lane_open)) lane_free = LaneW'(l);
    end
  end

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
      error_valid_q <= done_valid_q;
      if (done_valid_q) begin
        error_ctx_q <= done_ctx;
        error_q <= $signed({2'b00, done_q.cycles}) - $signed({2'b00, estimate_q[done_ctx]});
      end
    end
  end

  // Treeprep takes one job at a time; we wait a cycle after it becomes ready so
  // that the lane's bank-free flag reflects the job it just finished.
  logic can_dispatch;
  logic charge_valid;
  logic [CtxIdxW-1:0] charge_ctx;

  ith_sched_pick #(
      .NumCtx      (NumCtx),
      .QuantumShift(QuantumShift),
      .EstimateW   (EstimateW),
      .DeficitW    (DeficitW)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .strict_i(strict),
      .weight_i(weight_q),
      .want_i(group_want),
      .ok_i(bucket_ok),
      .estimate_i(estimate_q),
      .ready_i       (!prep_job_valid_q && !prep_pending_q && prep_ready_q && prep_job_ready_i &&
                      lane_free_valid),
      .error_valid_i(error_valid_q),
      .error_ctx_i(error_ctx_q),
      .error_i(error_q),
      .dispatch_o(can_dispatch),
      .ctx_o(lane_rr_q),
      .charge_valid_o(charge_valid),
      .charge_ctx_o(charge_ctx),
      .weight_sum_i(weight_sum),
      .active_count_i(active_count)
  );

  // Lane choice. A group goes to the open lane with the least estimated work
  // ahead of it, not to the lowest-numbered one, because a group that waits in
  // a bank behind a long group of another context finishes several of its own
  // costs late. The work of a lane gains the estimate charged at each dispatch
  // and runs down by one a clock; its last report clears it. The order is
  // registered, so it is a clock old, and treeprep keeps dispatches further apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_work_q <= '0;
      lane_jobs_q <= '0;
      prep_estimate_q <= '0;
      for (int l = 0; l < NumLanes; l++) begin
        for (int m = 0; m < NumLanes; m++) begin
          lane_before_q[l][m] <= (l <= m);
        end
      end
    end else begin
      if (can_dispatch) prep_estimate_q <= estimate_q[lane_rr_q];

      for (int l = 0; l < NumLanes; l++) begin
        logic sent, reported;
        sent = prep_pending_q && (prep_job_q.lane == LaneW'(l));
        reported = done_valid_q && (done_q.lane == LaneW'(l)) && (lane_jobs_q[l] != '0);
        lane_jobs_q[l] <= lane_jobs_q[l] + LaneJobsW'(sent) - LaneJobsW'(reported);
        if (sent) begin
          lane_work_q[l] <= lane_work_q[l] + LaneWorkW'(prep_estimate_q);
        end else if (reported && lane_jobs_q[l] == LaneJobsW'(1)) begin
          lane_work_q[l] <= '0;
        end else if (lane_work_q[l] != '0) begin
          lane_work_q[l] <= lane_work_q[l] - 1'b1;
        end
      end

      // ties go by jobs in flight, then to the lower lane
      for (int l = 0; l < NumLanes; l++) begin
        for (int m = 0; m < NumLanes; m++) begin
          logic [LaneKeyW-1:0] key_l, key_m;
          key_l = {lane_work_q[l], lane_jobs_q[l], LaneW'(l)};
          key_m = {lane_work_q[m], lane_jobs_q[m], LaneW'(m)};
          lane_before_q[l][m] <= (key_l <= key_m);
        end
      end
    end
  end

  // Estimate: the worst case of the segment being coded until the context's
  // first report, which it then takes whole, and after that an eighth of each
  // report's error, kept between one quantum and the worst case. A low first
  // guess would let every context dispatch about once a round while the lanes
  // fill, whatever its weight, so we start high and let the report bring it
  // down.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic signed [EstimateW+1:0] step, moved, over, under;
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worst_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [EstimateW-1:0] full, worst;
        full  = EstimateW'(BandCntW'(geom_i[c].nb_m1) + 1'b1) << 12;
        worst = full;
        if (!rec_q[c][code_ptr_q[c]].cfg.lossless && EstimateW'(cap_next_q[c]) < full) begin
          worst = EstimateW'(cap_next_q[c]);
        end
        if (worst < EstimateW'(Quantum)) worst = EstimateW'(Quantum);
        worst_q[c] <= worst;
      end
    end
  end

  ith_sched_share #(
      .NumCtx   (NumCtx),
      .EstimateW(EstimateW)
  ) u_share (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strict_i      (strict),
      .active_i      (ctx_active),
      .weight_i      (weight_q),
      .lane_enable_i (lane_enable_i),
      .estimate_i    (estimate_q),
      .charge_valid_i(charge_valid),
      .charge_ctx_i  (charge_ctx),
      .error_valid_i (error_valid_q),
      .error_ctx_i   (error_ctx_q),
      .error_i       (error_q),
      .ok_o          (bucket_ok),
      .sum_o         (weight_sum),
      .active_count_o(active_count)
  );

  // rows of a group row and the bin cap it gets
  logic [NumCtx-1:0][3:0] rows_now;
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [LineCntW-1:0] lines;
      lines = rec_q[c][code_ptr_q[c]].lines;
      rows_now[c] = 4'd8;
      if ((LineCntW'(group_row_q[c]) << 3) + LineCntW'(8) > lines) begin
        rows_now[c] = 4'(lines - (LineCntW'(group_row_q[c]) << 3));
      end
    end
  end

  function automatic logic [BinCountW-1:0] scaled_cap(input logic [CapBaseW-1:0] base,
                                                      input logic [3:0] rows);
    logic [CapBaseW+3:0] product;
    product = '0;
    for (int b = 0; b < 4; b++) begin
      if (rows[b]) product = product + ((CapBaseW + 4)'(base) << b);
    end
    return BinCountW'(product >> 4);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_ready_q <= 1'b0;
      prep_pending_q <= 1'b0;
      prep_cap_base_q <= '0;
      prep_rows_q <= '0;
      prep_job_valid_q <= 1'b0;
      prep_job_q <= '0;
      estimate_q <= '0;
      seeded_q <= '0;
      trial_q <= '0;
      trial_wait_q <= '0;
      cap_base_q <= '0;
      group_next_q <= '0;
      group_total_q <= '0;
      slot_total_q <= '0;
      slot_done_q <= '0;
      group_row_q <= '0;
      group_col_q <= '0;
      rda_sent_q <= '0;
    end else begin
      prep_ready_q <= prep_job_ready_i && !prep_job_valid_q;
      if (prep_fire) prep_job_valid_q <= 1'b0;
      if (prep_pending_q) begin
        prep_pending_q <= 1'b0;
        prep_job_valid_q <= 1'b1;
        prep_job_q.bin_cap <= scaled_cap(prep_cap_base_q, prep_rows_q);
      end
      estimate_q <= estimate_d;

      for (int c = 0; c < NumCtx; c++) begin
        if (code_start[c]) begin
          seg_rec_t rec;
          logic [LineCntW-1:0] rows_total;
          rec = rec_q[c][code_ptr_q[c]];
          rows_total = (rec.lines + LineCntW'(7)) >> 3;
          group_total_q[c] <= (GroupW + 1)'(rows_total) * ((GroupW + 1)'(geom_i[c].w8_m1) + 1'b1);
          slot_total_q[c][rec.code_slot] <=
              (GroupW + 1)'(rows_total) * ((GroupW + 1)'(geom_i[c].w8_m1) + 1'b1);
          slot_done_q[c][rec.code_slot] <= '0;
          group_next_q[c] <= '0;
          group_row_q[c] <= '0;
          group_col_q[c] <= '0;
          rda_sent_q[c] <= 1'b0;
          cap_base_q[c] <= cap_next_q[c];
        end
        // Until its first report a context has one group at a time on the
        // lanes. That group is charged and corrected at the same worst-case
        // estimate, so the dear first charge is returned exactly. The next
        // group waits until the charge products hold the reported cost, or it
        // would be charged the worst case again with nothing to return it.
        if (can_dispatch && lane_rr_q == CtxIdxW'(c) && !seeded_q[c]) trial_q[c] <= 1'b1;
        if (error_valid_q && error_ctx_q == CtxIdxW'(c) && !seeded_q[c]) begin
          seeded_q[c] <= 1'b1;
          trial_wait_q[c] <= TrialW'(TrialSettle);
        end else if (trial_wait_q[c] != '0) begin
          trial_wait_q[c] <= trial_wait_q[c] - 1'b1;
          if (trial_wait_q[c] == TrialW'(1)) trial_q[c] <= 1'b0;
        end
        if (rda_job_valid_o && rda_job_ready_i && rda_job_o.ctx == CtxW'(c)) begin
          rda_sent_q[c] <= 1'b1;
        end
      end

      // round-robin pointer: stay while the context may dispatch or waits only
      // for treeprep or a lane, otherwise move on
      if (can_dispatch) begin
        seg_rec_t rec;
        rec = rec_q[lane_rr_q][code_ptr_q[lane_rr_q]];
        prep_pending_q <= 1'b1;
        prep_cap_base_q <= cap_base_q[lane_rr_q];
        prep_rows_q <= rows_now[lane_rr_q];
        prep_job_q.ctx <= CtxW'(lane_rr_q);
        prep_job_q.epoch <= epoch_q[lane_rr_q];
        prep_job_q.slot <= rec.code_slot;
        prep_job_q.group <= GroupW'(group_next_q[lane_rr_q]);
        prep_job_q.rows <= rows_now[lane_rr_q];
        prep_job_q.lossless <= rec.cfg.lossless;
        prep_job_q.filter <= rec.cfg.filter;
        prep_job_q.nb_m1 <= geom_i[lane_rr_q].nb_m1;
        prep_job_q.ls <= geom_i[lane_rr_q].ls;
        prep_job_q.lxy <= geom_i[lane_rr_q].lxy;
        prep_job_q.prog <= geom_i[lane_rr_q].prog;
        prep_job_q.layers_m1 <= rec.cfg.layers_m1;
        prep_job_q.lane <= lane_free;
        prep_ready_q <= 1'b0;
        group_next_q[lane_rr_q] <= group_next_q[lane_rr_q] + 1'b1;
        if (group_col_q[lane_rr_q] == (ColBlkW + 1)'(geom_i[lane_rr_q].w8_m1)) begin
          group_col_q[lane_rr_q] <= '0;
          group_row_q[lane_rr_q] <= group_row_q[lane_rr_q] + 1'b1;
        end else begin
          group_col_q[lane_rr_q] <= group_col_q[lane_rr_q] + 1'b1;
        end
      end

      if (done_valid_q) begin
        slot_done_q[done_ctx][done_q.slot] <= slot_done_q[done_ctx][done_q.slot] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // rda jobs, one per coding segment
  // ---------------------------------------------------------------------------

  logic [CtxIdxW-1:0] rda_rr_q;
  logic rda_job_valid_q;
  rda_job_t rda_job_q;
  assign rda_job_valid_o = rda_job_valid_q;
  assign rda_job_o = rda_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rda_rr_q <= '0;
      rda_job_valid_q <= 1'b0;
      rda_job_q <= '0;
    end else begin
      if (rda_job_valid_q && rda_job_ready_i) begin
        rda_job_valid_q <= 1'b0;
      end else if (!rda_job_valid_q) begin
        logic [CtxIdxW-1:0] c;
        c = rda_rr_q;
        if (rec_q[c][code_ptr_q[c]].stage == SEG_CODE && !rda_sent_q[c] && group_total_q[c] != '0) begin
          rda_job_valid_q <= 1'b1;
          rda_job_q.ctx <= CtxW'(c);
          rda_job_q.epoch <= epoch_q[c];
          rda_job_q.slot <= rec_q[c][code_ptr_q[c]].code_slot;
          rda_job_q.seg_num <= rec_q[c][code_ptr_q[c]].seg_num;
          rda_job_q.groups <= group_total_q[c];
          rda_job_q.geom <= geom_i[c];
          rda_job_q.cfg <= rec_q[c][code_ptr_q[c]].cfg;
        end
        rda_rr_q <= (rda_rr_q == CtxIdxW'(NumCtx - 1)) ? '0 : rda_rr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pack jobs. Segments with groups are packed in the order rda finished them,
  // because pack takes rda's allocation records in that order.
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

  logic [NumCtx-1:0] pack_want;
  logic [NumCtx-1:0] ring_room;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [32:0] need;
      need = {1'b0, rec_q[c][pack_ptr_q[c]].cfg.budget} + 33'd63;
      need[4:0] = '0;
      if (need < 33'd64) need = 33'd64;
      ring_room[c] = ({1'b0, ring_free_i[c]} >= need);
    end
  end

  // Pack jobs and rda read the room a clock late, which keeps the budget sum
  // out of the job choice and off the port. The ring room itself is three
  // clocks old, so a new head waits until the room has seen RING_WRITE move
  // past the packet before it.
  localparam int unsigned RoomLag = 4;
  localparam int unsigned RoomLagW = $clog2(RoomLag + 1);
  logic [NumCtx-1:0] room_q;
  logic [NumCtx-1:0][RoomLagW-1:0] head_wait_q;

  // rda allocates a segment only while its ring has room for the whole budget
  // of every packet from the pack head up to that segment, so the order in
  // which it hands segments to pack never waits on a full ring, and a
  // context's next segment can be allocated while its previous packet is
  // being packed. The sum runs in registered steps, so the room is offered
  // only once the records it was summed over have been still for as long.
  // The same wait keeps a reported packet's budget in the sum until the ring
  // room, three clocks late, has seen RING_WRITE move past the packet.
  // An empty ring, which counts as room for any packet on its own, counts as
  // its size when a packet is ahead.
  localparam int unsigned NeedW = 35;
  localparam int unsigned SettleW = 3;
  localparam logic [SettleW-1:0] Settled = SettleW'(4);
  logic [NumCtx-1:0] alloc_found, alloc_found_q;
  logic [NumCtx-1:0][RecW-1:0] alloc_pos, alloc_pos_q, sum_pos_q;
  logic [NumCtx-1:0][Records-1:0][32:0] rec_need_q;
  logic [NumCtx-1:0][NeedW-1:0] need_first_q, need_pair_q, need_third_q, need_last_pair_q;
  logic [NumCtx-1:0][NeedW-1:0] alloc_need_q;
  logic [NumCtx-1:0][32:0] size_free_q;
  logic [NumCtx-1:0] alloc_ahead_q, alloc_room_q;
  logic [NumCtx-1:0][SettleW-1:0] settle_q;
  logic [NumCtx-1:0][RecW-1:0] settle_ptr_q;

  function automatic logic [32:0] packet_need(input logic [31:0] budget);
    logic [32:0] need;
    need = {1'b0, budget} + 33'd63;
    need[4:0] = '0;
    if (need < 33'd64) need = 33'd64;
    return need;
  endfunction

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      alloc_found[c] = 1'b0;
      alloc_pos[c]   = '0;
      for (int j = Records - 1; j >= 0; j--) begin
        seg_rec_t rec;
        rec = rec_q[c][pack_ptr_q[c]+RecW'(j)];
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
          rec_need_q[c][j] <= packet_need(rec_q[c][pack_ptr_q[c]+RecW'(j)].cfg.budget);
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
        free = {1'b0, ring_free_i[c]};
        if (alloc_ahead_q[c] && ring_free_i[c] == '1) free = size_free_q[c];
        alloc_room_q[c] <= (NeedW'(free) >= alloc_need_q[c]);

        // still records: the head and the candidate unchanged for four clocks
        settle_ptr_q[c] <= pack_ptr_q[c];
        if (pack_finish[c] || settle_ptr_q[c] != pack_ptr_q[c] ||
            alloc_found[c] != alloc_found_q[c] || alloc_pos[c] != alloc_pos_q[c]) begin
          settle_q[c] <= '0;
        end else if (settle_q[c] != Settled) begin
          settle_q[c] <= settle_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      pack_room_o[c] = alloc_found[c] && alloc_room_q[c] && (settle_q[c] == Settled);
    end
  end

  // STATUS[3]: an allocation that has every group coded, or the packet at the
  // head, waits for the ring
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic waiting;
      logic allocating;
      waiting = (rec_q[c][pack_ptr_q[c]].stage == SEG_PACK_READY) && !room_q[c];
      allocating = 1'b0;
      for (int r = 0; r < Records; r++) begin
        if (rec_q[c][r].stage == SEG_ALLOC && !rec_q[c][r].allocated) allocating = 1'b1;
      end
      ring_wait_o[c] = waiting || (allocating && !alloc_room_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
      head_wait_q <= '0;
    end else begin
      room_q <= ring_room;
      for (int c = 0; c < NumCtx; c++) begin
        if (pack_finish[c]) head_wait_q[c] <= RoomLagW'(RoomLag);
        else if (head_wait_q[c] != '0) head_wait_q[c] <= head_wait_q[c] - 1'b1;
      end
    end
  end
  logic pack_job_valid_q;
  pack_job_t pack_job_q;
  logic [CtxIdxW-1:0] pack_rr_q;
  logic [CtxIdxW-1:0] pack_pick;
  logic pack_pick_valid;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      seg_rec_t rec;
      rec = rec_q[c][pack_ptr_q[c]];
      pack_want[c] = (rec.stage == SEG_PACK_READY) && room_q[c] && (head_wait_q[c] == '0) &&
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
    pack_start = '0;
    if (!pack_job_valid_q && pack_pick_valid) pack_start[pack_pick] = 1'b1;
  end

  assign order_ready = !pack_job_valid_q && pack_pick_valid &&
      (rec_q[pack_pick][pack_ptr_q[pack_pick]].lines != '0);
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
        rec = rec_q[pack_pick][pack_ptr_q[pack_pick]];
        pack_job_valid_q <= 1'b1;
        pack_job_q.ctx <= CtxW'(pack_pick);
        pack_job_q.epoch <= epoch_q[pack_pick];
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

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(vdwt_job, vdwt_job_valid_o, vdwt_job_ready_i, vdwt_job_o)
  `ITH_ASSERT_HANDSHAKE(prep_job, prep_job_valid_o, prep_job_ready_i, prep_job_o)
  `ITH_ASSERT(dispatch_to_open_lane, can_dispatch |-> lane_open[lane_free])
  `ITH_ASSERT(lane_jobs_bounded, prep_pending_q |-> lane_jobs_q[prep_job_q.lane] != '1)
  `ITH_ASSERT_HANDSHAKE(rda_job, rda_job_valid_o, rda_job_ready_i, rda_job_o)
  `ITH_ASSERT_HANDSHAKE(pack_job, pack_job_valid_o, pack_job_ready_i, pack_job_o)
  `ITH_ASSERT_HANDSHAKE(err, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT(
      contexts_in_range,
      (!seg_open_valid_i || 32'(seg_open_i.ctx) < NumCtx) && (!seg_close_valid_i || 32'(seg_close_i.ctx) < NumCtx) && (!seg_flushed_valid_i || 32'(seg_flushed_i.ctx) < NumCtx) && (!vdwt_done_valid_i || 32'(vdwt_done_i.ctx) < NumCtx) && (!lane_done_valid_i || 32'(lane_done_i.ctx) < NumCtx) && (!rda_done_valid_i || 32'(rda_done_i.ctx) < NumCtx) && (!pack_done_valid_i || 32'(pack_done_i.ctx) < NumCtx))
  `ITH_ASSERT(open_only_with_slot,
              open_fire |-> slot_avail_o[open_ctx] && (seg_open_i.slot == slot_id_o[open_ctx]))
  `ITH_ASSERT(close_matches_receiving,
              close_fire |-> (rec_q[close_ctx][close_ptr_q[close_ctx]].stage == SEG_RECV))
  `ITH_ASSERT(flush_matches_closed,
              flushed_fire |-> (rec_q[flushed_ctx][flush_ptr_q[flushed_ctx]].stage == SEG_CLOSED))
  `ITH_ASSERT(vdwt_done_expected, vdwt_done_valid_i |-> vdwt_busy_q[vdwt_done_ctx])
  `ITH_ASSERT(
      lane_done_expected,
      done_valid_q |-> (slot_done_q[done_ctx][done_q.slot] < slot_total_q[done_ctx][done_q.slot]))
  `ITH_ASSERT(
      pack_done_expected,
      pack_done_valid_i |-> (rec_q[pack_done_ctx][pack_ptr_q[pack_done_ctx]].stage == SEG_PACKING))
  `ITH_ASSERT(group_dispatched_once,
              prep_fire |-> (group_next_q[prep_ctx] > (GroupW + 1)'(prep_job_o.group)))
  for (genvar c = 0; c < NumCtx; c++) begin : g_group_bound
    `ITH_ASSERT(groups_never_exceed_total, group_next_q[c] <= group_total_q[c])
  end
  `ITH_ASSERT(lane_enabled, can_dispatch |-> lane_enable_i[lane_free] && bank_free_i[lane_free])
  `ITH_ASSERT(pending_job_not_offered, prep_pending_q |-> !prep_job_valid_q && !can_dispatch)
  `ITH_ASSERT(one_group_before_report, can_dispatch |-> !trial_q[lane_rr_q])


  for (genvar c = 0; c < NumCtx; c++) begin : g_room_check
    `ITH_ASSERT(room_after_write_pointer,
                pack_room_o[c] |-> !$past(
                    pack_finish[c], 1
                ) && !$past(
                    pack_finish[c], 2
                ) && !$past(
                    pack_finish[c], 3
                ) && !$past(
                    pack_finish[c], 4
                ))
    `ITH_ASSERT(head_after_write_pointer,
                pack_start[c] |-> !$past(
                    pack_finish[c], 1
                ) && !$past(
                    pack_finish[c], 2
                ) && !$past(
                    pack_finish[c], 3
                ))
  end

  `ITH_ASSERT(rda_order_fits, rda_done_valid_i |-> order_in_ready)
  `ITH_ASSERT(rda_order_bounded, 32'(order_count) <= 2 * NumCtx)
  `ITH_ASSERT(
      rda_order_matches_pack_head,
      order_valid && rec_q[order_head.ctx[CtxIdxW-1:0]][pack_ptr_q[order_head.ctx[CtxIdxW-1:0]]].stage == SEG_PACK_READY && rec_q[order_head.ctx[CtxIdxW-1:0]][pack_ptr_q[order_head.ctx[CtxIdxW-1:0]]].lines != '0 |-> rec_q[order_head.ctx[CtxIdxW-1:0]][pack_ptr_q[order_head.ctx[CtxIdxW-1:0]]].code_slot == order_head.slot)

  // verilator lint_on UNUSEDSIGNAL

endmodule
