// Rate allocation. The hull stage takes each group's cutoffs (the records of a
// group arrive together) one a clock and keeps the upper convex hull on a
// stack, and the finalize stage adds its steps to the segment's slope
// histogram (ith_rda_hist) and writes the hull to the RD table (ith_rda_write).
// Once every group of a segment is in, the scan stage finds the threshold and
// the layer thresholds in the histogram and reports the segment to sched. The
// fetch stage (ith_rda_fetch) then reads the RD table ahead and the walk stage
// (ith_rda_walk) emits one allocation record per group in index order, while
// the scan goes on to the next segment.

module ith_rda
  import ith_pkg::*;
  import ith_rda_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    cut_valid_i,
    output logic    cut_ready_o,
    input  cutoff_t cut_i,

    // A segment is allocated only while its ring has room for a packet of the
    // whole budget, so that a full ring holds back only its own context.
    input logic [NumCtx-1:0] pack_room_i,

    // verilator lint_off UNUSEDSIGNAL
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  rda_job_t job_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic         done_valid_o,
    input  logic         done_ready_i,
    output seg_flushed_t done_o,

    output logic   alloc_valid_o,
    input  logic   alloc_ready_i,
    output alloc_t alloc_o,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output mem_req_t   rd_req_o,
    input  logic       rd_data_valid_i,
    // A read error halts the context through the memory unit's error event.
    // verilator lint_off UNUSEDSIGNAL
    input  mem_rdata_t rd_data_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic       wr_req_valid_o,
    input  logic       wr_req_ready_i,
    output mem_req_t   wr_req_o,
    output logic       wr_data_valid_o,
    input  logic       wr_data_ready_i,
    output mem_wdata_t wr_data_o,
    input  logic       wr_done_i,
    // A write error halts the context through the memory unit's error event.
    // verilator lint_off UNUSEDSIGNAL
    input  logic       wr_err_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_evt_t err_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned Segs = 2 * NumCtx;
  localparam int unsigned SegIdxW = CtxIdxW + 1;

  // Records and words below are read in part.
  // verilator lint_off UNUSEDSIGNAL

  typedef struct packed {
    logic               valid;
    logic [GroupW:0]    groups;
    logic [GroupW:0]    groups_done;
    logic [AvailW-1:0]  fixed_bits;
    logic [31:0]        budget;
    logic [LayerW-1:0]  layers_m1;
    logic [23:0]        seg_num;
    prog_e              prog;
    logic [ClassW-1:0]  classes;
    logic [OffsetW-1:0] group_stride;
  } seg_t;

  function automatic logic [SegIdxW-1:0] seg_index(input logic [CtxW-1:0] ctx,
                                                   input logic [SlotW-1:0] slot);
    return {ctx[CtxIdxW-1:0], slot};
  endfunction

  // ---------------------------------------------------------------------------
  // Segment table
  // ---------------------------------------------------------------------------

  seg_t [Segs-1:0] seg_q;
  logic [SegIdxW-1:0] cut_seg;
  assign cut_seg = seg_index(cut_i.ctx, cut_i.slot);

  // group stride of the RD table: ceil(8 (26 R + 1) / 256) * 256
  function automatic logic [OffsetW-1:0] rd_stride(input logic [ClassW-1:0] classes);
    logic [OffsetW-1:0] bytes;
    bytes = (OffsetW'(classes) * OffsetW'(208)) + OffsetW'(8) + OffsetW'(255);
    return {bytes[OffsetW-1:8], 8'h00};
  endfunction

  logic [ClassW-1:0] job_classes;
  assign job_classes = ClassW'((LsW + 1)'(job_i.geom.ls) + 1'b1) *
      ClassW'((LxyW + 1)'(job_i.geom.lxy) + 1'b1);
  assign job_ready_o = 1'b1;

  // ---------------------------------------------------------------------------
  // Hull and finalize
  // ---------------------------------------------------------------------------

  logic hist_init;
  logic hull_ready;
  logic grp_valid, grp_ready;
  hull_grp_t grp;
  logic [SegIdxW-1:0] grp_seg;
  logic fin_busy, fin_re;
  logic [StackW-1:0] fin_raddr;
  point_t fin_rdata;

  assign cut_ready_o = hull_ready && !hist_init;

  ith_rda_hull #(
      .SegIdxW(SegIdxW)
  ) u_hull (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cut_valid_i(cut_valid_i && !hist_init),
      .cut_ready_o(hull_ready),
      .cut_i      (cut_i),
      .grp_valid_o(grp_valid),
      .grp_ready_i(grp_ready),
      .grp_o      (grp),
      .grp_seg_o  (grp_seg),
      .fin_busy_i (fin_busy),
      .fin_re_i   (fin_re),
      .fin_raddr_i(fin_raddr),
      .fin_rdata_o(fin_rdata)
  );

  logic add_valid;
  logic [SegIdxW-1:0] add_seg;
  logic [SlopeW-1:0] add_bin;
  logic [RateW-1:0] add_step;
  logic beat_valid, beat_ready;
  logic [SegIdxW-1:0] beat_seg;
  logic [OffsetW-1:0] beat_offset;
  logic [AxiDataW-1:0] beat_data;
  logic beat_push;
  logic [SegIdxW-1:0] beat_push_seg;
  logic fin_done, fin_done_empty;
  logic [  SegIdxW-1:0] fin_done_seg;
  logic [BitplaneW-1:0] fin_done_top;

  ith_rda_fin #(
      .SegIdxW(SegIdxW)
  ) u_fin (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .grp_valid_i  (grp_valid),
      .grp_ready_o  (grp_ready),
      .grp_i        (grp),
      .grp_seg_i    (grp_seg),
      .grp_stride_i (seg_q[grp_seg].group_stride),
      .busy_o       (fin_busy),
      .stack_re_o   (fin_re),
      .stack_raddr_o(fin_raddr),
      .stack_rdata_i(fin_rdata),
      .add_valid_o  (add_valid),
      .add_seg_o    (add_seg),
      .add_bin_o    (add_bin),
      .add_step_o   (add_step),
      .beat_valid_o (beat_valid),
      .beat_ready_i (beat_ready),
      .beat_seg_o   (beat_seg),
      .beat_offset_o(beat_offset),
      .beat_data_o  (beat_data),
      .push_o       (beat_push),
      .push_seg_o   (beat_push_seg),
      .done_o       (fin_done),
      .done_seg_o   (fin_done_seg),
      .done_empty_o (fin_done_empty),
      .done_top_o   (fin_done_top)
  );

  // ---------------------------------------------------------------------------
  // Segment progress
  // ---------------------------------------------------------------------------

  // Fixed table bits of a non-empty group: the cut fields, clog2(R (T + 1) + 1)
  // bits each (one per layer in quality order), and the presence bits.
  logic [AvailW-1:0] group_fixed_bits, group_fixed_bits_q;
  logic [9:0] cut_span;
  logic [3:0] cut_width;

  always_comb begin
    seg_t seg;
    seg = seg_q[fin_done_seg];
    cut_span = 10'(seg.classes) * (10'(fin_done_top) + 10'd1);
    cut_width = '0;
    for (int b = 0; b < 10; b++) begin
      if (cut_span[b]) cut_width = 4'(b + 1);
    end
    if (seg.prog == PROG_RES) begin
      group_fixed_bits = AvailW'(cut_width) + AvailW'(seg.classes);
    end else begin
      group_fixed_bits = AvailW'(cut_width) * (AvailW'(seg.layers_m1) + 1'b1) + AvailW'(1);
    end
  end

  // Finalize holds its group's segment and top from the hand-over to its done
  // pulse, at least two clocks, so the sum is taken a clock early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_fixed_bits_q <= '0;
    end else begin
      group_fixed_bits_q <= group_fixed_bits;
    end
  end

  logic seg_complete;
  logic [SegIdxW-1:0] seg_complete_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q <= '0;
    end else begin
      // segment registration
      if (job_valid_i) begin
        logic [SegIdxW-1:0] s;
        s = seg_index(job_i.ctx, job_i.slot);
        seg_q[s].valid <= 1'b1;
        seg_q[s].groups <= job_i.groups;
        seg_q[s].groups_done <= '0;
        seg_q[s].fixed_bits <= '0;
        seg_q[s].budget <= job_i.cfg.budget;
        seg_q[s].layers_m1 <= (job_i.geom.prog == PROG_QUAL) ? job_i.cfg.layers_m1 : '0;
        seg_q[s].seg_num <= job_i.seg_num[23:0];
        seg_q[s].prog <= job_i.geom.prog;
        seg_q[s].classes <= job_classes;
        seg_q[s].group_stride <= rd_stride(job_classes);
      end

      if (fin_done) begin
        seg_q[fin_done_seg].groups_done <= seg_q[fin_done_seg].groups_done + 1'b1;
        seg_q[fin_done_seg].fixed_bits <= seg_q[fin_done_seg].fixed_bits + AvailW'(BitplaneW) +
            (fin_done_empty ? '0 : group_fixed_bits_q);
      end

      if (seg_complete) begin
        seg_q[seg_complete_index].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scan stage
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    SCAN_IDLE,
    SCAN_LOAD,
    SCAN_AVAIL,
    SCAN_TARGET,
    SCAN_RUN,
    SCAN_LAST,
    SCAN_END,
    SCAN_DONE,
    SCAN_SETTLE
  } scan_state_e;

  // sched's allocation room follows a done within a few clocks, so the next
  // segment is taken only after it has settled
  localparam int unsigned SettleClocks = 4;

  scan_state_e scan_state_q;
  logic [SegIdxW-1:0] scan_seg_q;
  logic stub_log_q;
  err_evt_t stub_err_q;
  logic [SlopeW:0] scan_bin_q;
  logic scan_read_q;
  logic [SlopeW:0] scan_data_bin;
  logic [RateW-1:0] scan_count;
  logic [1:0] settle_q;

  // The count of a bin is registered before it is summed, because the macro
  // read data and the 41-bit sum and compares do not fit in one cycle.
  logic scan_take_q;
  logic [RateW-1:0] scan_count_q;
  logic [SlopeW:0] scan_take_bin_q;
  logic signed [AvailW:0] avail_q, budget_bits_q, fixed_bits_q;
  logic [MaxLayers-1:0][AvailW:0] target_q;
  logic [AvailW:0] sum_q;
  logic [SlopeW:0] threshold_q;
  logic [MaxLayers-1:0][SlopeW:0] layer_threshold_q;
  logic fetch_job_ready, walk_job_ready;
  walk_job_t walk_job;

  // the bin whose count arrives in this cycle
  assign scan_data_bin = scan_bin_q + ((scan_state_q == SCAN_LAST) ? (SlopeW + 1)'(0) :
                                       (SlopeW + 1)'(1));

  // completion: every group in and the ring room of its context
  always_comb begin
    seg_complete = 1'b0;
    seg_complete_index = '0;
    for (int s = Segs - 1; s >= 0; s--) begin
      if (seg_q[s].valid && seg_q[s].groups_done == seg_q[s].groups && seg_q[s].groups != '0 &&
          pack_room_i[s/2] && scan_state_q == SCAN_IDLE && !stub_log_q) begin
        seg_complete = 1'b1;
        seg_complete_index = SegIdxW'(s);
      end
    end
  end

  // The done goes out with the segment's hand-over to the fetch and walk
  // stages, so it waits for room in both.
  assign done_valid_o = (scan_state_q == SCAN_DONE) && fetch_job_ready && walk_job_ready;
  assign done_o.ctx   = CtxW'(scan_seg_q[SegIdxW-1:1]);
  assign done_o.slot  = scan_seg_q[0];

  always_comb begin
    walk_job.ctx = CtxW'(scan_seg_q[SegIdxW-1:1]);
    walk_job.slot = scan_seg_q[0];
    walk_job.groups = seg_q[scan_seg_q].groups;
    walk_job.stride = seg_q[scan_seg_q].group_stride;
    walk_job.classes = seg_q[scan_seg_q].classes;
    walk_job.stub = (avail_q < 0);
    walk_job.threshold = threshold_q;
    walk_job.layer_threshold = layer_threshold_q;
    walk_job.left = (avail_q < 0) ? '0 : (AvailW + 1)'(avail_q) - sum_q;
    walk_job.layer_last = seg_q[scan_seg_q].layers_m1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_state_q <= SCAN_IDLE;
      scan_seg_q <= '0;
      scan_bin_q <= '0;
      scan_read_q <= 1'b0;
      scan_take_q <= 1'b0;
      scan_count_q <= '0;
      scan_take_bin_q <= '0;
      avail_q <= '0;
      budget_bits_q <= '0;
      fixed_bits_q <= '0;
      target_q <= '0;
      sum_q <= '0;
      threshold_q <= '0;
      layer_threshold_q <= '0;
      settle_q <= '0;
    end else begin
      scan_read_q <= 1'b0;
      scan_take_q <= scan_read_q;
      scan_count_q <= scan_count;
      scan_take_bin_q <= scan_data_bin;
      unique case (scan_state_q)
        // The segment is taken in one cycle, its budget and fixed bits read in
        // the next, its available rate computed in the one after and the layer
        // targets last, so that the room gate of the ring and the budget sums
        // sit in different cycles.
        SCAN_IDLE: begin
          if (seg_complete) begin
            scan_seg_q   <= seg_complete_index;
            scan_state_q <= SCAN_LOAD;
          end
        end

        SCAN_LOAD: begin
          logic signed [AvailW:0] budget_bits;
          budget_bits = $signed({1'b0, AvailW'(seg_q[scan_seg_q].budget) << 3});
          budget_bits_q <= budget_bits - $signed((AvailW + 1)'(8 * HeaderBytes + 7));
          fixed_bits_q  <= $signed({1'b0, seg_q[scan_seg_q].fixed_bits});
          scan_state_q  <= SCAN_AVAIL;
        end

        SCAN_AVAIL: begin
          avail_q <= budget_bits_q - fixed_bits_q;
          scan_state_q <= SCAN_TARGET;
        end

        SCAN_TARGET: begin
          logic [AvailW:0] positive;
          positive = (avail_q < 0) ? '0 : (AvailW + 1)'(avail_q);
          for (int l = 0; l < MaxLayers; l++) begin
            target_q[l] <= '0;
            // layer l of NL uses fraction 1 / 2^(NL-1-l)
            if (l <= int'(seg_q[scan_seg_q].layers_m1)) begin
              target_q[l] <= positive >> (int'(seg_q[scan_seg_q].layers_m1) - l);
            end
          end
          sum_q <= '0;
          scan_bin_q <= (SlopeW + 1)'(SlopeBins - 1);
          threshold_q <= (SlopeW + 1)'(SlopeBins);
          layer_threshold_q <= {MaxLayers{(SlopeW + 1)'(SlopeBins)}};
          scan_state_q <= SCAN_RUN;
        end

        // one bin per cycle from the top, reading and clearing the bank
        SCAN_RUN: begin
          scan_read_q <= 1'b1;
          if (scan_bin_q == '0) begin
            scan_state_q <= SCAN_LAST;
          end else begin
            scan_bin_q <= scan_bin_q - 1'b1;
          end
        end

        SCAN_LAST: begin
          scan_state_q <= SCAN_END;
        end

        // the count of bin 0 is summed here
        SCAN_END: begin
          scan_state_q <= SCAN_DONE;
        end

        SCAN_DONE: begin
          if (done_valid_o && done_ready_i) begin
            settle_q <= 2'(SettleClocks - 1);
            scan_state_q <= SCAN_SETTLE;
          end
        end

        SCAN_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == '0) scan_state_q <= SCAN_IDLE;
        end

        default: scan_state_q <= SCAN_IDLE;
      endcase

      // scan: the count of bin b is summed two cycles after its read
      if (scan_take_q) begin
        logic [AvailW:0] sum;
        logic [SlopeW:0] bin;
        bin = scan_take_bin_q;
        sum = sum_q + (AvailW + 1)'(scan_count_q);
        if (avail_q >= 0 && sum <= (AvailW + 1)'(avail_q) && threshold_q == bin + 1'b1) begin
          threshold_q <= bin;
          sum_q <= sum;
        end
        for (int l = 0; l < MaxLayers; l++) begin
          if (sum <= target_q[l] && layer_threshold_q[l] == bin + 1'b1 && avail_q >= 0) begin
            layer_threshold_q[l] <= bin;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RD table reads and the walk
  // ---------------------------------------------------------------------------

  logic [Segs-1:0] writes_idle;
  logic rd_grp_valid, rd_grp_ready;
  rd_group_t rd_grp;
  logic ext_valid, ext_ready;
  logic [BufSlotW-1:0] ext_slot;
  logic [BufSlots-1:0] arrived;
  logic buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [AxiDataW-1:0] buf_rdata;
  logic buf_release;
  logic [BufSlotW-1:0] buf_release_slot;

  ith_rda_fetch #(
      .Segs   (Segs),
      .SegIdxW(SegIdxW)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (done_valid_o && done_ready_i),
      .job_ready_o    (fetch_job_ready),
      .job_i          (walk_job),
      .writes_idle_i  (writes_idle),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .grp_valid_o    (rd_grp_valid),
      .grp_ready_i    (rd_grp_ready),
      .grp_o          (rd_grp),
      .ext_valid_o    (ext_valid),
      .ext_ready_i    (ext_ready),
      .ext_slot_o     (ext_slot),
      .arrived_o      (arrived),
      .buf_re_i       (buf_re),
      .buf_raddr_i    (buf_raddr),
      .buf_rdata_o    (buf_rdata),
      .release_i      (buf_release),
      .release_slot_i (buf_release_slot)
  );

  ith_rda_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (done_valid_o && done_ready_i),
      .job_ready_o   (walk_job_ready),
      .job_i         (walk_job),
      .grp_valid_i   (rd_grp_valid),
      .grp_ready_o   (rd_grp_ready),
      .grp_i         (rd_grp),
      .ext_valid_i   (ext_valid),
      .ext_ready_o   (ext_ready),
      .ext_slot_i    (ext_slot),
      .arrived_i     (arrived),
      .buf_re_o      (buf_re),
      .buf_raddr_o   (buf_raddr),
      .buf_rdata_i   (buf_rdata),
      .release_o     (buf_release),
      .release_slot_o(buf_release_slot),
      .alloc_valid_o (alloc_valid_o),
      .alloc_ready_i (alloc_ready_i),
      .alloc_o       (alloc_o)
  );
  // ---------------------------------------------------------------------------
  // Histograms and RD table writes
  // ---------------------------------------------------------------------------

  ith_rda_hist #(
      .Segs   (Segs),
      .SegIdxW(SegIdxW)
  ) u_hist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_o          (hist_init),
      .add_valid_i     (add_valid),
      .add_seg_i       (add_seg),
      .add_bin_i       (add_bin),
      .add_step_i      (add_step),
      .scan_seg_i      (scan_seg_q),
      .scan_re_i       (scan_state_q == SCAN_RUN),
      .scan_bin_i      (scan_bin_q[SlopeW-1:0]),
      .scan_clear_i    (scan_read_q),
      .scan_clear_bin_i(scan_data_bin[SlopeW-1:0]),
      .scan_count_o    (scan_count)
  );

  ith_rda_write #(
      .Segs   (Segs),
      .SegIdxW(SegIdxW)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_seg_i     (beat_seg),
      .beat_offset_i  (beat_offset),
      .beat_data_i    (beat_data),
      .push_i         (beat_push),
      .push_seg_i     (beat_push_seg),
      .idle_o         (writes_idle),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_done_i      (wr_done_i)
  );

  // ---------------------------------------------------------------------------
  // Budget below the headers
  // ---------------------------------------------------------------------------

  // The entry keeps its own copy of the segment's fields, and no segment is
  // taken while it waits, so that a later stub cannot overwrite it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stub_log_q <= 1'b0;
      stub_err_q <= '0;
    end else if (scan_state_q == SCAN_LAST && avail_q < 0) begin
      stub_log_q <= 1'b1;
      stub_err_q.code <= ERR_BUDGET_STUB;
      stub_err_q.ctx <= CtxW'(scan_seg_q[SegIdxW-1:1]);
      stub_err_q.seg_num <= seg_q[scan_seg_q].seg_num;
      stub_err_q.detail <= seg_q[scan_seg_q].budget;
    end else if (err_ready_i) begin
      stub_log_q <= 1'b0;
    end
  end

  assign err_valid_o = stub_log_q;
  assign err_o = stub_err_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(done, done_valid_o, done_ready_i, done_o)
  `ITH_ASSERT_HANDSHAKE(err, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT(cut_for_known_segment, cut_valid_i |-> seg_q[cut_seg].valid)
  `ITH_ASSERT(no_segment_before_init, hist_init |-> !seg_complete)
  `ITH_ASSERT(
      groups_done_in_range,
      fin_done |-> seg_q[fin_done_seg].valid && seg_q[fin_done_seg].groups_done < seg_q[fin_done_seg].groups)
  `ITH_ASSERT(one_scan_at_a_time, seg_complete |-> scan_state_q == SCAN_IDLE)

  // verilator lint_on UNUSEDSIGNAL

endmodule
