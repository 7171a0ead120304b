// Walk of the allocated segments in group order. The supply side streams each
// group's head and its hull points out of the read buffer, one a clock and
// ahead of the decision, and the decision cuts every layer at its threshold
// and fills the last layer from the three bins below the threshold. A point
// off the hull ends its group too. When the decision ends a group early, it
// tells the supply to skip the group's remaining points and drops those
// already on their way.

module ith_rda_walk
  import ith_pkg::*;
  import ith_rda_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  walk_job_t job_i,

    input  logic      grp_valid_i,
    output logic      grp_ready_o,
    input  rd_group_t grp_i,

    input  logic                ext_valid_i,
    output logic                ext_ready_o,
    input  logic [BufSlotW-1:0] ext_slot_i,
    input  logic [BufSlots-1:0] arrived_i,

    output logic                buf_re_o,
    output logic [BufAddrW-1:0] buf_raddr_o,
    input  logic [AxiDataW-1:0] buf_rdata_i,

    output logic                release_o,
    output logic [BufSlotW-1:0] release_slot_o,

    output logic   alloc_valid_o,
    input  logic   alloc_ready_i,
    output alloc_t alloc_o
);

  `include "ith_assert.svh"

  localparam int unsigned ItemDepth = 8;
  localparam int unsigned ItemCountW = $clog2(ItemDepth + 1);
  localparam int unsigned SerialW = 4;

  typedef struct packed {
    logic                 head;
    logic                 last;
    logic                 bounded;
    logic [BitplaneW-1:0] top;
    logic [ChunkW-1:0]    chunks;
    logic [1:0]           lane;
  } meta_t;

  typedef struct packed {
    logic                 head;
    logic                 last;
    logic                 bounded;
    logic [BitplaneW-1:0] top;
    logic                 on_hull;
    logic [ChunkW-1:0]    chunk;
    logic [SlopeW-1:0]    bin;
    logic [RateW-1:0]     step;
  } item_t;

  // ---------------------------------------------------------------------------
  // Segments, one queue for the supply and one for the decision
  // ---------------------------------------------------------------------------

  logic supply_job_valid, supply_job_pop, supply_job_ready;
  logic dec_job_valid, dec_job_pop, dec_job_ready;
  // the supply reads only the group count
  // verilator lint_off UNUSEDSIGNAL
  walk_job_t supply_job, dec_job;
  // verilator lint_on UNUSEDSIGNAL

  assign job_ready_o = supply_job_ready && dec_job_ready;

  ith_fifo #(
      .Width($bits(walk_job_t)),
      .Depth(2)
  ) u_supply_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i && job_ready_o),
      .in_ready_o (supply_job_ready),
      .in_data_i  (job_i),
      .out_valid_o(supply_job_valid),
      .out_ready_i(supply_job_pop),
      .out_data_o (supply_job),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  ith_fifo #(
      .Width($bits(walk_job_t)),
      .Depth(2)
  ) u_dec_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i && job_ready_o),
      .in_ready_o (dec_job_ready),
      .in_data_i  (job_i),
      .out_valid_o(dec_job_valid),
      .out_ready_i(dec_job_pop),
      .out_data_o (dec_job),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Supply
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    SUPPLY_HEAD,
    SUPPLY_READ,
    SUPPLY_EXT,
    SUPPLY_DISCARD
  } supply_state_e;

  supply_state_e supply_state_q;
  logic [GroupW:0] supply_group_q;
  logic [SerialW-1:0] supply_serial_q;
  logic [BufSlotW-1:0] supply_slot_q;
  logic [PointW-1:0] point_q, points_q;
  logic [ExtW-1:0] ext_left_q;
  logic bounded_q;

  // skip request of the decision, for the group of its serial
  logic skip_q;
  logic [SerialW-1:0] skip_serial_q;
  logic skip;
  assign skip = skip_q && (skip_serial_q == supply_serial_q);

  // items on their way: read stage, lane stage and the queue
  logic read_valid_q, lane_valid_q;
  // the lane is used up in the lane stage, and an entry's bits 31:19 are 0
  // verilator lint_off UNUSEDSIGNAL
  meta_t read_meta_q, lane_meta_q;
  logic [63:0] lane_entry_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [ItemCountW-1:0] item_count;
  logic item_room;
  assign item_room = (32'(item_count) + 32'(read_valid_q) + 32'(lane_valid_q) + 1) <= ItemDepth;

  logic issue, issue_head, point_last, burst_end;
  meta_t issue_meta;

  assign point_last = (point_q == points_q);
  assign burst_end  = (point_q[4:0] == 5'd31);

  always_comb begin
    issue = 1'b0;
    issue_head = 1'b0;
    grp_ready_o = 1'b0;
    ext_ready_o = 1'b0;
    buf_re_o = 1'b0;
    buf_raddr_o = {supply_slot_q, point_q[4:2]};
    release_o = 1'b0;
    release_slot_o = supply_slot_q;
    issue_meta = '{
        head: 1'b0,
        last: point_last,
        bounded: bounded_q,
        top: '0,
        chunks: '0,
        lane: point_q[1:0]
    };
    unique case (supply_state_q)
      SUPPLY_HEAD: begin
        if (supply_job_valid && grp_valid_i && item_room) begin
          issue = 1'b1;
          issue_head = 1'b1;
          grp_ready_o = 1'b1;
          issue_meta = '{
              head: 1'b1,
              last: (grp_i.points == '0),
              bounded: (grp_i.points != grp_i.count),
              top: grp_i.top,
              chunks: ChunkW'(supply_job.classes * (ChunkW'(grp_i.top) + 1'b1)),
              lane: '0
          };
          // a group without points to read gives its slot back at once
          release_o = (grp_i.points == '0);
          release_slot_o = grp_i.buf_slot;
        end
      end
      SUPPLY_READ: begin
        if (skip) begin
          release_o = 1'b1;
        end else if (item_room) begin
          issue = 1'b1;
          buf_re_o = 1'b1;
          release_o = point_last || burst_end;
        end
      end
      SUPPLY_EXT: begin
        ext_ready_o = !skip && ext_valid_i && arrived_i[ext_slot_i];
      end
      SUPPLY_DISCARD: begin
        ext_ready_o = ext_valid_i;
        release_o = ext_valid_i;
        release_slot_o = ext_slot_i;
      end
      default: ;
    endcase
  end

  assign supply_job_pop = issue_head && (supply_group_q + 1'b1 == supply_job.groups);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      supply_state_q <= SUPPLY_HEAD;
      supply_group_q <= '0;
      supply_serial_q <= '0;
      supply_slot_q <= '0;
      point_q <= '0;
      points_q <= '0;
      ext_left_q <= '0;
      bounded_q <= 1'b0;
    end else begin
      unique case (supply_state_q)
        SUPPLY_HEAD: begin
          if (issue_head) begin
            supply_group_q <= supply_job_pop ? '0 : supply_group_q + 1'b1;
            supply_serial_q <= supply_serial_q + 1'b1;
            supply_slot_q <= grp_i.buf_slot;
            point_q <= PointW'(1);
            points_q <= grp_i.points;
            ext_left_q <= grp_i.points[PointW-1:5];
            bounded_q <= (grp_i.points != grp_i.count);
            if (grp_i.points != '0) supply_state_q <= SUPPLY_READ;
          end
        end
        SUPPLY_READ: begin
          // the serial names the group now read, so it moves on only with
          // the next head
          if (skip) begin
            supply_state_q <= (ext_left_q != '0) ? SUPPLY_DISCARD : SUPPLY_HEAD;
          end else if (issue) begin
            point_q <= point_q + 1'b1;
            if (point_last) supply_state_q <= SUPPLY_HEAD;
            else if (burst_end) supply_state_q <= SUPPLY_EXT;
          end
        end
        SUPPLY_EXT: begin
          if (skip) begin
            supply_state_q <= SUPPLY_DISCARD;
          end else if (ext_ready_o) begin
            supply_slot_q <= ext_slot_i;
            ext_left_q <= ext_left_q - 1'b1;
            supply_state_q <= SUPPLY_READ;
          end
        end
        SUPPLY_DISCARD: begin
          if (ext_valid_i) begin
            ext_left_q <= ext_left_q - 1'b1;
            if (ext_left_q == ExtW'(1)) supply_state_q <= SUPPLY_HEAD;
          end
        end
        default: supply_state_q <= SUPPLY_HEAD;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read and lane stages
  // ---------------------------------------------------------------------------

  // A point is on the hull when its bin is below the one before and its chunk
  // above the one before and inside the group. A table that a failed write
  // left as it was can hold anything, so the decision ends the group at the
  // first point off the hull. The reach of the fetch and the chunk ranges of
  // the records then hold for any table.
  logic [RateW-1:0] prev_rate_q;
  logic [ SlopeW:0] prev_bin_q;
  logic [ChunkW-1:0] next_chunk_q, chunks_q;
  item_t item_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_meta_q  <= '0;
      lane_valid_q <= 1'b0;
      lane_meta_q  <= '0;
      lane_entry_q <= '0;
      prev_rate_q  <= '0;
      prev_bin_q   <= '0;
      next_chunk_q <= '0;
      chunks_q     <= '0;
    end else begin
      read_valid_q <= issue;
      read_meta_q  <= issue_meta;
      lane_valid_q <= read_valid_q;
      lane_meta_q  <= read_meta_q;
      if (read_valid_q && !read_meta_q.head) begin
        lane_entry_q <= buf_rdata_i[64*read_meta_q.lane+:64];
      end
      if (lane_valid_q) begin
        prev_rate_q  <= lane_meta_q.head ? '0 : lane_entry_q[63:32];
        prev_bin_q   <= lane_meta_q.head ? (SlopeW + 1)'(SlopeBins) : {1'b0, item_in.bin};
        next_chunk_q <= lane_meta_q.head ? '0 : item_in.chunk + 1'b1;
        if (lane_meta_q.head) chunks_q <= lane_meta_q.chunks;
      end
    end
  end

  always_comb begin
    item_in.head = lane_meta_q.head;
    item_in.last = lane_meta_q.last;
    item_in.bounded = lane_meta_q.bounded;
    item_in.top = lane_meta_q.top;
    item_in.chunk = lane_entry_q[ChunkW-1:0];
    item_in.bin = lane_entry_q[10+:SlopeW];
    item_in.step = lane_entry_q[63:32] - prev_rate_q;
    item_in.on_hull = ({1'b0, item_in.bin} < prev_bin_q) && (item_in.chunk >= next_chunk_q) &&
        (item_in.chunk < chunks_q);
  end

  logic item_valid, item_ready, item_in_ready;
  item_t item;

  ith_fifo #(
      .Width($bits(item_t)),
      .Depth(ItemDepth)
  ) u_items (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (lane_valid_q),
      .in_ready_o (item_in_ready),
      .in_data_i  (item_in),
      .out_valid_o(item_valid),
      .out_ready_i(item_ready),
      .out_data_o (item),
      .count_o    (item_count)
  );

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic active_q;
  logic [GroupW:0] dec_group_q;
  logic [SerialW-1:0] dec_serial_q;
  logic [BitplaneW-1:0] top_q;
  logic [MaxLayers-1:0][ChunkW-1:0] cut_q, cut_next;
  logic [AvailW:0] left_q, left_next;
  logic out_ready, take, finish, stop_now, point_take;

  assign out_ready = !alloc_valid_o || alloc_ready_i;
  assign item_ready = item_valid && out_ready;
  assign take = item_ready;
  assign point_take = take && !item.head && active_q;

  // one hull point: layers from their thresholds, the last layer from the
  // threshold plus the fill of the three bins below it
  always_comb begin
    logic [SlopeW:0] bin;
    bin = {1'b0, item.bin};
    cut_next = item.head ? {MaxLayers{ChunkNone}} : cut_q;
    left_next = left_q;
    stop_now = 1'b0;
    if (point_take && !item.on_hull) begin
      stop_now = 1'b1;
    end else if (point_take) begin
      for (int l = 0; l < MaxLayers; l++) begin
        if (l < int'(dec_job.layer_last) && bin >= dec_job.layer_threshold[l]) begin
          cut_next[l] = item.chunk;
        end
      end
      if (bin >= dec_job.threshold) begin
        cut_next[dec_job.layer_last] = item.chunk;
      end else if (!dec_job.stub && bin + (SlopeW + 1)'(FillBins) >= dec_job.threshold &&
                   (AvailW + 1)'(item.step) <= left_q) begin
        cut_next[dec_job.layer_last] = item.chunk;
        left_next = left_q - (AvailW + 1)'(item.step);
      end else begin
        stop_now = 1'b1;
      end
    end
    finish = take && (item.head ? item.last : (active_q && (item.last || stop_now)));
  end

  assign dec_job_pop = finish && (dec_group_q + 1'b1 == dec_job.groups);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      dec_group_q <= '0;
      dec_serial_q <= '0;
      top_q <= '0;
      cut_q <= '0;
      left_q <= '0;
      skip_q <= 1'b0;
      skip_serial_q <= '0;
      alloc_valid_o <= 1'b0;
      alloc_o <= '0;
    end else begin
      if (alloc_ready_i) alloc_valid_o <= 1'b0;
      skip_q <= 1'b0;
      if (take) begin
        cut_q  <= cut_next;
        left_q <= left_next;
        if (item.head) begin
          active_q <= !item.last;
          top_q <= item.top;
          dec_serial_q <= dec_serial_q + 1'b1;
          // the fill rate runs on across the groups of a segment
          if (dec_group_q == '0) left_q <= dec_job.left;
        end else if (finish) begin
          active_q <= 1'b0;
        end
        // the rest of a group ended by the fill is skipped
        if (point_take && stop_now && !item.last) begin
          skip_q <= 1'b1;
          skip_serial_q <= dec_serial_q;
        end
      end
      if (finish) begin
        alloc_valid_o <= 1'b1;
        alloc_o.ctx <= dec_job.ctx;
        alloc_o.slot <= dec_job.slot;
        alloc_o.group <= GroupW'(dec_group_q);
        alloc_o.top <= item.head ? item.top : top_q;
        alloc_o.layer_cut <= cut_next;
        alloc_o.stub <= dec_job.stub;
        alloc_o.last <= dec_job_pop;
        dec_group_q <= dec_job_pop ? '0 : dec_group_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every record names chunks of its own group, with the layer cuts nested,
  // whatever the table held.
  logic [BitplaneW-1:0] record_top;
  logic record_in_range;

  always_comb begin
    logic [ChunkW-1:0] chunks;
    record_top = item.head ? item.top : top_q;
    chunks = ChunkW'(dec_job.classes * (ChunkW'(record_top) + 1'b1));
    record_in_range = 32'(record_top) < MaxBitplanes || record_top == TopEmpty;
    for (int l = 0; l < MaxLayers; l++) begin
      if (cut_next[l] != ChunkNone &&
          (record_top == TopEmpty || cut_next[l] >= chunks || l > int'(dec_job.layer_last))) begin
        record_in_range = 1'b0;
      end
    end
    for (int l = 0; l + 1 < MaxLayers; l++) begin
      if (cut_next[l] != ChunkNone && l < int'(dec_job.layer_last) &&
          (cut_next[l+1] == ChunkNone || cut_next[l] > cut_next[l+1])) begin
        record_in_range = 1'b0;
      end
    end
  end

  `ITH_ASSERT(records_in_range, finish |-> record_in_range)
`endif

  `ITH_ASSERT_HANDSHAKE(alloc, alloc_valid_o, alloc_ready_i, alloc_o)
  `ITH_ASSERT(items_never_refused, lane_valid_q |-> item_in_ready)
  `ITH_ASSERT(items_bounded, 32'(item_count) <= ItemDepth)
  `ITH_ASSERT(decision_has_its_segment, item_valid && (item.head || active_q) |-> dec_job_valid)
  // a group read short of its count ends at the last point read at the latest
  `ITH_ASSERT(walk_ends_within_points_read, point_take && item.last && item.bounded |-> stop_now)
  `ITH_ASSERT(fill_only_spends, left_next <= left_q)
  `ITH_COVER(group_ended_by_fill, point_take && stop_now && !item.last)
  `ITH_COVER(skip_reaches_supply, skip && supply_state_q == SUPPLY_READ)
  `ITH_COVER(discard_of_further_bursts, supply_state_q == SUPPLY_DISCARD && ext_valid_i)

endmodule
