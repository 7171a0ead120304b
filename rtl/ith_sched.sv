// Segment lifecycle and job dispatch. Each context keeps a ring of four segment
// records that move, in order, through reception, the vertical transform,
// coding, allocation and packing (ith_sched_seg), under the context state and
// its drains (ith_sched_drain). Group jobs go to the lanes by deficit-weighted
// round robin in lane cycles (ith_sched_dispatch), charged with an estimate at
// dispatch and corrected when the lane reports its real cost
// (ith_sched_estimate). Allocation and packing wait for ring room
// (ith_sched_room), except while their context drains.

module ith_sched
  import ith_pkg::*;
  import ith_sched_pkg::*;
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
    input  logic       [  NumCtx-1:0]             ctx_job_start_i,
    output ctx_state_e [  NumCtx-1:0]             ctx_state_o,
    output logic       [  NumCtx-1:0][EpochW-1:0] ctx_epoch_o,
    output logic       [  NumCtx-1:0]             ctx_drain_done_o,
    output logic       [  NumCtx-1:0]             ctx_draining_o,
    input  logic       [  NumCtx-1:0][      23:0] last_seg_num_i,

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
    output logic                    vdwt_job_valid_o,
    input  logic                    vdwt_job_ready_i,
    output vdwt_job_t               vdwt_job_o,
    input  logic                    vdwt_done_valid_i,
    output logic                    vdwt_done_ready_o,
    input  vdwt_done_t              vdwt_done_i,
    input  logic       [NumCtx-1:0] vdwt_read_done_i,

    // lanes
    output logic                      prep_job_valid_o,
    input  logic                      prep_job_ready_i,
    output lane_job_t                 prep_job_o,
    input  logic       [NumLanes-1:0] bank_free_i,
    input  logic                      lane_done_valid_i,
    output logic                      lane_done_ready_o,
    input  lane_done_t                lane_done_i,

    // store slots of bursts answered with an error
    input err_mark_t [NumCtx-1:0] rd_mark_i,
    input err_mark_t [NumCtx-1:0] wr_mark_i,

    // allocation and packing
    output logic                            rda_job_valid_o,
    input  logic                            rda_job_ready_i,
    output rda_job_t                        rda_job_o,
    input  logic                            rda_done_valid_i,
    output logic                            rda_done_ready_o,
    input  seg_flushed_t                    rda_done_i,
    // A packet never exceeds its budget, so a pack job is issued only when the
    // ring can take a packet of the whole budget; pack then never waits on a
    // full ring while other contexts' packets queue behind it. A draining
    // context's jobs go out without room, and pack drops what does not fit.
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
  localparam int unsigned EstimateW = CycleW;

  seg_rec_t [NumCtx-1:0][Records-1:0] rec;
  logic [NumCtx-1:0][RecW-1:0] code_ptr, pack_ptr;
  logic [NumCtx-1:0] ctx_empty;
  logic [NumCtx-1:0] code_ready, code_done, code_start, older_unallocated;
  logic [NumCtx-1:0][1:0] slot_coded;
  logic [NumCtx-1:0][CapBaseW-1:0] cap_next;
  logic [NumCtx-1:0] pack_start, pack_finish;
  logic drain_err_valid, drain_err_ready, area_err_valid, area_err_ready;
  err_evt_t drain_err, area_err;
  logic [NumCtx-1:0] open_window, ctx_start;

  logic [NumCtx-1:0][EstimateW-1:0] estimate;
  logic [NumCtx-1:0] trial;
  logic error_valid;
  logic [CtxIdxW-1:0] error_ctx;
  logic signed [EstimateW+1:0] error;
  logic dispatch;
  logic [CtxIdxW-1:0] dispatch_ctx;
  logic done_valid;
  logic [CtxIdxW-1:0] done_ctx;
  logic [CycleW-1:0] done_cycles;

  // ---------------------------------------------------------------------------
  // Context states and drains
  // ---------------------------------------------------------------------------

  ith_sched_drain #(
      .NumCtx(NumCtx)
  ) u_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_enable_i   (ctx_enable_i),
      .ctx_cfg_ok_i   (ctx_cfg_ok_i),
      .ctx_reset_req_i(ctx_reset_req_i),
      .ctx_resume_i   (ctx_resume_i),
      .ctx_halt_req_i (ctx_halt_req_i),
      .ctx_mem_idle_i (ctx_mem_idle_i),
      .ctx_empty_i    (ctx_empty),
      .last_seg_num_i (last_seg_num_i),
      .state_o        (ctx_state_o),
      .epoch_o        (ctx_epoch_o),
      .drain_done_o   (ctx_drain_done_o),
      .draining_o     (ctx_draining_o),
      .open_window_o  (open_window),
      .start_o        (ctx_start),
      .err_valid_o    (drain_err_valid),
      .err_ready_i    (drain_err_ready),
      .err_o          (drain_err)
  );

  // ---------------------------------------------------------------------------
  // Segment records and vdwt jobs
  // ---------------------------------------------------------------------------

  ith_sched_seg #(
      .NumCtx(NumCtx)
  ) u_seg (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .state_i            (ctx_state_o),
      .open_window_i      (open_window),
      .epoch_i            (ctx_epoch_o),
      .geom_i             (geom_i),
      .slot_avail_o       (slot_avail_o),
      .slot_id_o          (slot_id_o),
      .slot_pair_o        (slot_pair_o),
      .seg_open_valid_i   (seg_open_valid_i),
      .seg_open_ready_o   (seg_open_ready_o),
      .seg_open_i         (seg_open_i),
      .seg_close_valid_i  (seg_close_valid_i),
      .seg_close_ready_o  (seg_close_ready_o),
      .seg_close_i        (seg_close_i),
      .seg_flushed_valid_i(seg_flushed_valid_i),
      .seg_flushed_ready_o(seg_flushed_ready_o),
      .seg_flushed_i      (seg_flushed_i),
      .vdwt_job_valid_o   (vdwt_job_valid_o),
      .vdwt_job_ready_i   (vdwt_job_ready_i),
      .vdwt_job_o         (vdwt_job_o),
      .vdwt_done_valid_i  (vdwt_done_valid_i),
      .vdwt_done_ready_o  (vdwt_done_ready_o),
      .vdwt_done_i        (vdwt_done_i),
      .vdwt_read_done_i   (vdwt_read_done_i),
      .code_ready_i       (code_ready),
      .code_done_i        (code_done),
      .slot_coded_i       (slot_coded),
      .code_start_o       (code_start),
      .older_unallocated_o(older_unallocated),
      .rda_done_valid_i   (rda_done_valid_i),
      .rda_done_ready_o   (rda_done_ready_o),
      .rda_done_i         (rda_done_i),
      .pack_start_i       (pack_start),
      .pack_finish_o      (pack_finish),
      .pack_done_valid_i  (pack_done_valid_i),
      .pack_done_ready_o  (pack_done_ready_o),
      .pack_done_i        (pack_done_i),
      .rec_o              (rec),
      .code_ptr_o         (code_ptr),
      .pack_ptr_o         (pack_ptr),
      .ctx_empty_o        (ctx_empty),
      .lane_done_valid_i  (lane_done_valid_i && lane_done_ready_o),
      .lane_done_i        (lane_done_i),
      .rd_mark_i          (rd_mark_i),
      .wr_mark_i          (wr_mark_i),
      .area_valid_o       (area_err_valid),
      .area_ready_i       (area_err_ready),
      .area_o             (area_err)
  );

  // Drain and coded-area entries share the port. The source offered is kept
  // until the log takes its entry.
  logic err_lock_q, err_area_q, err_area;

  assign err_area = err_lock_q ? err_area_q : !drain_err_valid;
  assign err_valid_o = err_area ? area_err_valid : drain_err_valid;
  assign err_o = err_area ? area_err : drain_err;
  assign drain_err_ready = err_ready_i && !err_area;
  assign area_err_ready = err_ready_i && err_area;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_lock_q <= 1'b0;
      err_area_q <= 1'b0;
    end else begin
      err_lock_q <= err_valid_o && !err_ready_i;
      err_area_q <= err_area;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimates and group dispatch
  // ---------------------------------------------------------------------------

  ith_sched_estimate #(
      .NumCtx      (NumCtx),
      .QuantumShift(QuantumShift),
      .EstimateW   (EstimateW)
  ) u_estimate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .geom_i        (geom_i),
      .job_start_i   (ctx_job_start_i | ctx_start),
      .rec_i         (rec),
      .code_ptr_i    (code_ptr),
      .code_ready_o  (code_ready),
      .cap_next_o    (cap_next),
      .dispatch_i    (dispatch),
      .dispatch_ctx_i(dispatch_ctx),
      .done_valid_i  (done_valid),
      .done_ctx_i    (done_ctx),
      .done_cycles_i (done_cycles),
      .estimate_o    (estimate),
      .trial_o       (trial),
      .error_valid_o (error_valid),
      .error_ctx_o   (error_ctx),
      .error_o       (error)
  );

  ith_sched_dispatch #(
      .NumCtx      (NumCtx),
      .QuantumShift(QuantumShift),
      .EstimateW   (EstimateW)
  ) u_dispatch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .state_i            (ctx_state_o),
      .epoch_i            (ctx_epoch_o),
      .geom_i             (geom_i),
      .weight_i           (weight_i),
      .share_lending_i    (share_lending_i),
      .lane_enable_i      (lane_enable_i),
      .rec_i              (rec),
      .code_ptr_i         (code_ptr),
      .code_start_i       (code_start),
      .older_unallocated_i(older_unallocated),
      .cap_next_i         (cap_next),
      .code_done_o        (code_done),
      .slot_coded_o       (slot_coded),
      .estimate_i         (estimate),
      .trial_i            (trial),
      .error_valid_i      (error_valid),
      .error_ctx_i        (error_ctx),
      .error_i            (error),
      .dispatch_o         (dispatch),
      .dispatch_ctx_o     (dispatch_ctx),
      .done_valid_o       (done_valid),
      .done_ctx_o         (done_ctx),
      .done_cycles_o      (done_cycles),
      .prep_job_valid_o   (prep_job_valid_o),
      .prep_job_ready_i   (prep_job_ready_i),
      .prep_job_o         (prep_job_o),
      .bank_free_i        (bank_free_i),
      .lane_done_valid_i  (lane_done_valid_i),
      .lane_done_ready_o  (lane_done_ready_o),
      .lane_done_i        (lane_done_i),
      .rda_job_valid_o    (rda_job_valid_o),
      .rda_job_ready_i    (rda_job_ready_i),
      .rda_job_o          (rda_job_o)
  );

  // ---------------------------------------------------------------------------
  // Allocation room and pack jobs
  // ---------------------------------------------------------------------------

  ith_sched_room #(
      .NumCtx(NumCtx)
  ) u_room (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .epoch_i         (ctx_epoch_o),
      .geom_i          (geom_i),
      .rec_i           (rec),
      .pack_ptr_i      (pack_ptr),
      .pack_finish_i   (pack_finish),
      .rda_done_valid_i(rda_done_valid_i),
      .rda_done_i      (rda_done_i),
      .draining_i      (ctx_draining_o),
      .ring_free_i     (ring_free_i),
      .ring_size_i     (ring_size_i),
      .pack_room_o     (pack_room_o),
      .ring_wait_o     (ring_wait_o),
      .pack_start_o    (pack_start),
      .pack_job_valid_o(pack_job_valid_o),
      .pack_job_ready_i(pack_job_ready_i),
      .pack_job_o      (pack_job_o)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A coded segment goes to pack only with every group of its coding slot sent
  // to treeprep. The count is kept per coding slot and cleared at the pack
  // start; with group_dispatched_once it means every group exactly once.
  logic [NumCtx-1:0][1:0][GroupW:0] groups_sent_q;
  logic prep_fire;

  assign prep_fire = prep_job_valid_o && prep_job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_sent_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        for (int s = 0; s < 2; s++) begin
          if (pack_start[c] && rec[c][pack_ptr[c]].has_code_slot &&
              rec[c][pack_ptr[c]].code_slot == SlotW'(s)) begin
            groups_sent_q[c][s] <= '0;
          end else if (prep_fire && prep_job_o.ctx == CtxW'(c) && prep_job_o.slot == SlotW'(s)) begin
            groups_sent_q[c][s] <= groups_sent_q[c][s] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_segment_check
    logic [LineCntW-1:0] pack_lines;
    logic [SlotW-1:0] pack_slot;
    logic [LineCntW-1:0] pack_rows;
    logic [GroupW:0] pack_groups;

    assign pack_lines  = rec[c][pack_ptr[c]].lines;
    assign pack_slot   = rec[c][pack_ptr[c]].code_slot;
    assign pack_rows   = (pack_lines + LineCntW'(7)) >> 3;
    assign pack_groups = (GroupW + 1)'(pack_rows) * ((GroupW + 1)'(geom_i[c].w8_m1) + 1'b1);

    `ITH_ASSERT(segment_complete,
                pack_start[c] && pack_lines != '0 |-> groups_sent_q[c][pack_slot] == pack_groups)
  end
`endif

  `ITH_ASSERT_HANDSHAKE(err, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT(
      contexts_in_range,
      (!seg_open_valid_i || 32'(seg_open_i.ctx) < NumCtx) && (!seg_close_valid_i || 32'(seg_close_i.ctx) < NumCtx) && (!seg_flushed_valid_i || 32'(seg_flushed_i.ctx) < NumCtx) && (!vdwt_done_valid_i || 32'(vdwt_done_i.ctx) < NumCtx) && (!lane_done_valid_i || 32'(lane_done_i.ctx) < NumCtx) && (!rda_done_valid_i || 32'(rda_done_i.ctx) < NumCtx) && (!pack_done_valid_i || 32'(pack_done_i.ctx) < NumCtx))

endmodule
