// Rate allocation. The hull stage takes each group's cutoffs (the records of a
// group arrive together) one a clock and keeps the upper convex hull on a
// stack, and the finalize stage adds its steps to the segment's slope
// histogram (ith_rda_hist) and writes the hull to the RD table (ith_rda_write).
// Once every group of a segment is in, the walk stage scans the histogram for
// the threshold and the layer thresholds, reports the segment to sched, and
// walks the groups in index order through the RD table to emit one allocation
// record per group, filling the leftover rate from the three bins below the
// threshold.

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
  localparam int unsigned AvailW = 40;
  localparam int unsigned EntriesPerBurst = 32;
  localparam int unsigned FillBins = 3;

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
  // Walk stage
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_AVAIL,
    WALK_TARGET,
    WALK_SCAN,
    WALK_SCAN_LAST,
    WALK_SCAN_END,
    WALK_DONE,
    WALK_READ,
    WALK_WAIT,
    WALK_POINT,
    WALK_EMIT
  } walk_state_e;

  walk_state_e walk_state_q;
  logic [SegIdxW-1:0] walk_seg_q;
  logic [SlopeW:0] scan_bin_q;
  logic scan_read_q;
  logic [SlopeW:0] scan_data_bin;
  logic [RateW-1:0] scan_count;
  logic [Segs-1:0] writes_idle;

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
  logic [AvailW:0] left_q;
  logic [GroupW:0] walk_group_q;
  logic [OffsetW-1:0] walk_base_q;
  logic [BurstBeats-1:0][AxiDataW-1:0] burst_q;
  logic [BeatsW:0] burst_beats_q;
  logic [OffsetW-1:0] burst_offset_q;
  logic [5:0] entry_q;
  logic [9:0] point_count_q;
  logic [9:0] points_seen_q;
  logic [RateW-1:0] walk_prev_rate_q;
  logic filling_q;
  logic [MaxLayers-1:0][ChunkW-1:0] cut_q;
  logic [BitplaneW-1:0] walk_top_q;
  logic walk_stop_q;

  // the bin whose count arrives in this cycle
  assign scan_data_bin = scan_bin_q + ((walk_state_q == WALK_SCAN_LAST) ? (SlopeW + 1)'(0) :
                                       (SlopeW + 1)'(1));

  // completion: every group in and every write answered
  always_comb begin
    seg_complete = 1'b0;
    seg_complete_index = '0;
    for (int s = Segs - 1; s >= 0; s--) begin
      if (seg_q[s].valid && seg_q[s].groups_done == seg_q[s].groups && seg_q[s].groups != '0 &&
          pack_room_i[s/2] &&
          writes_idle[s] && walk_state_q == WALK_IDLE) begin
        seg_complete = 1'b1;
        seg_complete_index = SegIdxW'(s);
      end
    end
  end

  assign done_valid_o = (walk_state_q == WALK_DONE);
  assign done_o.ctx   = CtxW'(walk_seg_q[SegIdxW-1:1]);
  assign done_o.slot  = walk_seg_q[0];

  // The read offset is registered, so a request waits its first clock in
  // WALK_READ.
  logic read_armed_q;
  logic [OffsetW-1:0] rd_offset_q;
  assign rd_req_valid_o = (walk_state_q == WALK_READ) && read_armed_q;
  assign rd_req_o.ctx = CtxW'(walk_seg_q[SegIdxW-1:1]);
  assign rd_req_o.store = STORE_RDTAB;
  assign rd_req_o.slot = walk_seg_q[0];
  assign rd_req_o.offset = rd_offset_q;
  assign rd_req_o.beats_m1 = BeatsW'(BurstBeats - 1);

  assign alloc_valid_o = (walk_state_q == WALK_EMIT);
  assign alloc_o.ctx = CtxW'(walk_seg_q[SegIdxW-1:1]);
  assign alloc_o.slot = walk_seg_q[0];
  assign alloc_o.group = GroupW'(walk_group_q);
  assign alloc_o.top = walk_top_q;
  assign alloc_o.layer_cut = cut_q;
  // the same decision raises the BUDGET_STUB entry below
  assign alloc_o.stub = (avail_q < 0);
  assign alloc_o.last = (walk_group_q + 1'b1 == seg_q[walk_seg_q].groups);

  // The RD entry in use and its rate step are registered a clock ahead, so
  // that the fill compare does not start from the burst's entry mux.
  function automatic logic [63:0] entry_at(input logic [4:0] index);
    return burst_q[index[4:2]][64*index[1:0]+:64];
  endfunction

  logic [63:0] entry, entry_word_q, entry_next;
  logic [RateW-1:0] entry_step_q;
  assign entry = entry_word_q;
  assign entry_next = entry_at(entry_q[4:0] + 1'b1);

  logic [SlopeW:0] entry_bin;
  logic [RateW-1:0] entry_rate, entry_step;
  assign entry_bin  = (SlopeW + 1)'(entry[18:10]);
  assign entry_rate = entry[63:32];
  assign entry_step = entry_step_q;

  logic [1:0] layer_last;
  assign layer_last = seg_q[walk_seg_q].layers_m1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WALK_IDLE;
      walk_seg_q <= '0;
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
      left_q <= '0;
      walk_group_q <= '0;
      walk_base_q <= '0;
      burst_q <= '0;
      burst_beats_q <= '0;
      burst_offset_q <= '0;
      entry_q <= '0;
      entry_word_q <= '0;
      entry_step_q <= '0;
      point_count_q <= '0;
      points_seen_q <= '0;
      walk_prev_rate_q <= '0;
      filling_q <= 1'b0;
      cut_q <= '0;
      walk_top_q <= '0;
      walk_stop_q <= 1'b0;
      read_armed_q <= 1'b0;
      rd_offset_q <= '0;
    end else begin
      read_armed_q <= (walk_state_q == WALK_READ) && !(rd_req_valid_o && rd_req_ready_i);
      rd_offset_q <= walk_base_q + burst_offset_q;
      scan_read_q <= 1'b0;
      scan_take_q <= scan_read_q;
      scan_count_q <= scan_count;
      scan_take_bin_q <= scan_data_bin;
      unique case (walk_state_q)
        // The segment is taken in one cycle, its budget and fixed bits read in
        // the next, its available rate computed in the one after and the layer
        // targets last, so that the room gate of the ring and the budget sums
        // sit in different cycles.
        WALK_IDLE: begin
          if (seg_complete) begin
            walk_seg_q   <= seg_complete_index;
            walk_state_q <= WALK_LOAD;
          end
        end

        WALK_LOAD: begin
          logic signed [AvailW:0] budget_bits;
          budget_bits = $signed({1'b0, AvailW'(seg_q[walk_seg_q].budget) << 3});
          budget_bits_q <= budget_bits - $signed((AvailW + 1)'(8 * HeaderBytes + 7));
          fixed_bits_q  <= $signed({1'b0, seg_q[walk_seg_q].fixed_bits});
          walk_state_q  <= WALK_AVAIL;
        end

        WALK_AVAIL: begin
          avail_q <= budget_bits_q - fixed_bits_q;
          walk_state_q <= WALK_TARGET;
        end

        WALK_TARGET: begin
          logic [AvailW:0] positive;
          positive = (avail_q < 0) ? '0 : (AvailW + 1)'(avail_q);
          for (int l = 0; l < MaxLayers; l++) begin
            target_q[l] <= '0;
            // layer l of NL uses fraction 1 / 2^(NL-1-l)
            if (l <= int'(seg_q[walk_seg_q].layers_m1)) begin
              target_q[l] <= positive >> (int'(seg_q[walk_seg_q].layers_m1) - l);
            end
          end
          sum_q <= '0;
          scan_bin_q <= (SlopeW + 1)'(SlopeBins - 1);
          threshold_q <= (SlopeW + 1)'(SlopeBins);
          layer_threshold_q <= {MaxLayers{(SlopeW + 1)'(SlopeBins)}};
          walk_state_q <= WALK_SCAN;
        end

        // one bin per cycle from the top, reading and clearing the bank
        WALK_SCAN: begin
          scan_read_q <= 1'b1;
          if (scan_bin_q == '0) begin
            walk_state_q <= WALK_SCAN_LAST;
          end else begin
            scan_bin_q <= scan_bin_q - 1'b1;
          end
        end

        WALK_SCAN_LAST: begin
          walk_state_q <= WALK_SCAN_END;
        end

        // the count of bin 0 is summed here
        WALK_SCAN_END: begin
          walk_state_q <= WALK_DONE;
        end

        WALK_DONE: begin
          if (done_ready_i) begin
            walk_group_q <= '0;
            walk_base_q <= '0;
            left_q <= (avail_q < 0) ? '0 : (AvailW + 1)'(avail_q) - sum_q;
            walk_state_q <= WALK_READ;
            burst_offset_q <= '0;
          end
        end

        WALK_READ: begin
          if (rd_req_valid_o && rd_req_ready_i) begin
            burst_beats_q <= '0;
            walk_state_q  <= WALK_WAIT;
          end
        end

        WALK_WAIT: begin
          logic [63:0] after_header, first_entry;
          after_header = entry_at(5'd1);
          first_entry  = entry_at(5'd0);
          if (burst_beats_q == (BeatsW + 1)'(BurstBeats)) begin
            walk_state_q <= WALK_POINT;
            if (burst_offset_q == '0) begin
              entry_q <= 6'd1;
              entry_word_q <= after_header;
              entry_step_q <= after_header[63:32];
              point_count_q <= burst_q[0][9:0];
              walk_top_q <= burst_q[0][14:10];
              points_seen_q <= '0;
              walk_prev_rate_q <= '0;
              filling_q <= (avail_q >= 0);
              cut_q <= {MaxLayers{ChunkNone}};
              walk_stop_q <= (avail_q < 0);
            end else begin
              entry_q <= '0;
              entry_word_q <= first_entry;
              entry_step_q <= first_entry[63:32] - walk_prev_rate_q;
            end
          end
        end

        // one hull point per cycle: layers from their thresholds, the last
        // layer from the threshold plus the fill of the three bins below it
        WALK_POINT: begin
          if (points_seen_q == point_count_q || walk_stop_q) begin
            walk_state_q <= WALK_EMIT;
          end else begin
            points_seen_q <= points_seen_q + 1'b1;
            walk_prev_rate_q <= entry_rate;
            for (int l = 0; l < MaxLayers; l++) begin
              if (l < int'(layer_last) && entry_bin >= layer_threshold_q[l]) begin
                cut_q[l] <= entry[ChunkW-1:0];
              end
            end
            if (entry_bin >= threshold_q) begin
              cut_q[layer_last] <= entry[ChunkW-1:0];
            end else if (filling_q && entry_bin + (SlopeW + 1)'(FillBins) >= threshold_q &&
                         (AvailW + 1)'(entry_step) <= left_q) begin
              cut_q[layer_last] <= entry[ChunkW-1:0];
              left_q <= left_q - (AvailW + 1)'(entry_step);
            end else begin
              walk_stop_q <= 1'b1;
            end
            if (entry_q == 6'(EntriesPerBurst - 1) && points_seen_q + 1'b1 != point_count_q) begin
              burst_offset_q <= burst_offset_q + OffsetW'(EntriesPerBurst * 8);
              walk_state_q   <= WALK_READ;
            end else begin
              entry_q <= entry_q + 1'b1;
              entry_word_q <= entry_next;
              entry_step_q <= entry_next[63:32] - entry_rate;
            end
          end
        end

        WALK_EMIT: begin
          if (alloc_ready_i) begin
            if (alloc_o.last) begin
              walk_state_q <= WALK_IDLE;
            end else begin
              walk_group_q <= walk_group_q + 1'b1;
              walk_base_q <= walk_base_q + seg_q[walk_seg_q].group_stride;
              burst_offset_q <= '0;
              walk_state_q <= WALK_READ;
            end
          end
        end

        default: walk_state_q <= WALK_IDLE;
      endcase

      if (rd_data_valid_i) begin
        burst_q[burst_beats_q[BeatsW-1:0]] <= rd_data_i.data;
        burst_beats_q <= burst_beats_q + 1'b1;
      end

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
      .scan_seg_i      (walk_seg_q),
      .scan_re_i       (walk_state_q == WALK_SCAN),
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

  logic stub_log_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stub_log_q <= 1'b0;
    end else if (walk_state_q == WALK_SCAN_LAST && avail_q < 0) begin
      stub_log_q <= 1'b1;
    end else if (err_ready_i) begin
      stub_log_q <= 1'b0;
    end
  end

  assign err_valid_o = stub_log_q;
  assign err_o.code = ERR_BUDGET_STUB;
  assign err_o.ctx = CtxW'(walk_seg_q[SegIdxW-1:1]);
  assign err_o.seg_num = seg_q[walk_seg_q].seg_num;
  assign err_o.detail = seg_q[walk_seg_q].budget;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(done, done_valid_o, done_ready_i, done_o)
  `ITH_ASSERT_HANDSHAKE(alloc, alloc_valid_o, alloc_ready_i, alloc_o)
  `ITH_ASSERT_HANDSHAKE(rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT(cut_for_known_segment, cut_valid_i |-> seg_q[cut_seg].valid)
  `ITH_ASSERT(no_segment_before_init, hist_init |-> !seg_complete)
  `ITH_ASSERT(
      groups_done_in_range,
      fin_done |-> seg_q[fin_done_seg].valid && seg_q[fin_done_seg].groups_done < seg_q[fin_done_seg].groups)
  `ITH_ASSERT(
      burst_ends_on_eighth_beat,
      rd_data_valid_i |-> (rd_data_i.last == (burst_beats_q == (BeatsW + 1)'(BurstBeats - 1))))
  `ITH_ASSERT(read_only_when_waiting, rd_data_valid_i |-> (walk_state_q == WALK_WAIT))

  // verilator lint_on UNUSEDSIGNAL

endmodule
