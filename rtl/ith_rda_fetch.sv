// RD table reads of the walk. The first burst of every group is read ahead in
// group order into a buffer of burst slots, and a request goes out only when a
// slot is free for all its beats. When a first burst arrives, its header and
// its 31st point tell how many more points the walk can reach with the
// segment's threshold, and the bursts that hold them are read next, ahead of
// further first bursts. The walk releases each slot once it has read it.

module ith_rda_fetch
  import ith_pkg::*;
  import ith_rda_pkg::*;
#(
    parameter int unsigned Segs    = 8,
    parameter int unsigned SegIdxW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 job_valid_i,
    output logic                 job_ready_o,
    input  walk_job_t            job_i,
    input  logic      [Segs-1:0] writes_idle_i,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output mem_req_t   rd_req_o,
    input  logic       rd_data_valid_i,
    // A read error halts the context through the memory unit's error event.
    // verilator lint_off UNUSEDSIGNAL
    input  mem_rdata_t rd_data_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic      grp_valid_o,
    input  logic      grp_ready_i,
    output rd_group_t grp_o,

    output logic                ext_valid_o,
    input  logic                ext_ready_i,
    output logic [BufSlotW-1:0] ext_slot_o,
    output logic [BufSlots-1:0] arrived_o,

    input  logic                buf_re_i,
    input  logic [BufAddrW-1:0] buf_raddr_i,
    output logic [AxiDataW-1:0] buf_rdata_o,

    input logic                release_i,
    input logic [BufSlotW-1:0] release_slot_i
);

  `include "ith_assert.svh"

  localparam int unsigned FifoCountW = $clog2(BufSlots + 3);
  localparam int unsigned StrideBurstW = ExtW + 1;

  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic [SlotW-1:0]   slot;
    logic [OffsetW-1:0] base;
    logic [PointW-1:0]  points;
  } ext_work_t;

  typedef struct packed {
    logic [BufSlotW-1:0]     buf_slot;
    logic                    first;
    logic [BeatsW-1:0]       beats_m1;
    logic [CtxW-1:0]         ctx;
    logic [SlotW-1:0]        slot;
    logic [OffsetW-1:0]      base;
    logic                    stub;
    logic [SlopeW:0]         threshold;
    logic [StrideBurstW-1:0] stride_bursts;
  } flight_t;

  // ---------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------

  logic job_valid, job_pop;
  // the layer thresholds and the fill rate are the walk's
  // verilator lint_off UNUSEDSIGNAL
  walk_job_t job;
  // verilator lint_on UNUSEDSIGNAL
  logic [SegIdxW-1:0] job_seg;

  ith_fifo #(
      .Width($bits(walk_job_t)),
      .Depth(2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign job_seg = {job.ctx[SegIdxW-2:0], job.slot};

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  // A slot is free again once its burst has arrived and the walk has
  // released it, in either order.
  logic [BufSlots-1:0] busy_q, arrived_q, released_q;
  logic free_found;
  logic [BufSlotW-1:0] free_slot;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = BufSlots - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        free_found = 1'b1;
        free_slot  = BufSlotW'(s);
      end
    end
  end

  assign arrived_o = arrived_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic [GroupW:0] hdr_group_q;
  logic [OffsetW-1:0] hdr_base_q;
  logic header_want;
  assign header_want = job_valid && writes_idle_i[job_seg];

  logic ext_work_push, ext_work_valid, ext_work_pop, ext_work_ready;
  ext_work_t ext_work_in, ext_work;
  logic [ExtW-1:0] ext_index_q, ext_last;
  logic [FifoCountW-1:0] ext_work_count;

  assign ext_last = ext_work.points[PointW-1:5];

  logic req_valid_q;
  mem_req_t req_q;
  logic load, load_ext;
  flight_t flight_in;

  assign load = (!req_valid_q || rd_req_ready_i) && free_found && (ext_work_valid || header_want);
  assign load_ext = ext_work_valid;
  assign ext_work_pop = load && load_ext && (ext_index_q == ext_last);
  assign job_pop = load && !load_ext && (hdr_group_q + 1'b1 == job.groups);

  always_comb begin
    flight_in.buf_slot = free_slot;
    flight_in.first = !load_ext;
    flight_in.beats_m1 = BeatsW'(BurstBeats - 1);
    flight_in.ctx = load_ext ? ext_work.ctx : job.ctx;
    flight_in.slot = load_ext ? ext_work.slot : job.slot;
    flight_in.base = load_ext ? ext_work.base : hdr_base_q;
    flight_in.stub = !load_ext && job.stub;
    flight_in.threshold = job.threshold;
    flight_in.stride_bursts = StrideBurstW'(job.stride[OffsetW-1:8]);
    // the last burst of a group ends at its last point
    if (load_ext && ext_index_q == ext_last) begin
      flight_in.beats_m1 = ext_work.points[4:2];
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      hdr_group_q <= '0;
      hdr_base_q <= '0;
      ext_index_q <= ExtW'(1);
    end else begin
      if (rd_req_ready_i) req_valid_q <= 1'b0;
      if (load) begin
        req_valid_q <= 1'b1;
        req_q.ctx <= flight_in.ctx;
        req_q.store <= STORE_RDTAB;
        req_q.slot <= flight_in.slot;
        req_q.beats_m1 <= flight_in.beats_m1;
        if (load_ext) begin
          req_q.offset <= ext_work.base + OffsetW'({ext_index_q, 8'h00});
          ext_index_q  <= ext_work_pop ? ExtW'(1) : ext_index_q + 1'b1;
        end else begin
          req_q.offset <= hdr_base_q;
          hdr_group_q  <= job_pop ? '0 : hdr_group_q + 1'b1;
          hdr_base_q   <= job_pop ? '0 : hdr_base_q + job.stride;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts in flight
  // ---------------------------------------------------------------------------

  logic flight_valid, flight_ready, flight_pop;
  flight_t flight;
  logic [FifoCountW-1:0] flight_count;

  ith_fifo #(
      .Width($bits(flight_t)),
      .Depth(BufSlots)
  ) u_flight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load),
      .in_ready_o (flight_ready),
      .in_data_i  (flight_in),
      .out_valid_o(flight_valid),
      .out_ready_i(flight_pop),
      .out_data_o (flight),
      .count_o    (flight_count)
  );

  // ---------------------------------------------------------------------------
  // Arrivals
  // ---------------------------------------------------------------------------

  logic [BeatsW-1:0] beat_q;
  logic [PointW-1:0] count_q;
  logic [BitplaneW-1:0] top_q;
  logic arrive_last;
  assign arrive_last = rd_data_valid_i && rd_data_i.last;
  assign flight_pop  = arrive_last;

  // Header of a first burst. A table that a failed write left as it was can
  // hold any header, so a count is cut to the points the group's area holds,
  // and a group whose top bitplane is out of range is taken as empty.
  logic [PointW:0] capacity;
  logic [PointW-1:0] header_count;
  logic [BitplaneW-1:0] header_top;

  assign capacity = (PointW + 1)'({flight.stride_bursts, 5'd0}) - 1'b1;
  assign header_count = rd_data_i.data[PointW-1:0];
  assign header_top = rd_data_i.data[PointW+:BitplaneW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      count_q <= '0;
      top_q   <= '0;
    end else if (rd_data_valid_i) begin
      beat_q <= rd_data_i.last ? '0 : beat_q + 1'b1;
      if (flight.first && beat_q == '0) begin
        count_q <= ((PointW + 1)'(header_count) > capacity) ? PointW'(capacity) : header_count;
        top_q   <= header_top;
        if (32'(header_top) >= MaxBitplanes) begin
          count_q <= '0;
          top_q   <= TopEmpty;
        end
      end
    end
  end

  // Points the walk can reach. Bins fall by at least one a point along a
  // hull, so past point 31 every point beyond bin_31 - threshold + 34 lies
  // below the fill bins and ends the walk of its group. The walk ends a group
  // at a point whose bin does not fall as well, so this holds for any table.
  logic [SlopeW-1:0] bin_31;
  logic signed [PointW+1:0] reach;
  logic [PointW-1:0] points;
  localparam logic signed [PointW+1:0] FirstLast = (PointW + 2)'(EntriesPerBurst - 1);

  assign bin_31 = rd_data_i.data[3*64+10+:SlopeW];

  always_comb begin
    reach = $signed({3'b000, bin_31}) + $signed((PointW + 2)'(FillBins + 32)) -
        $signed({2'b00, flight.threshold});
    points = count_q;
    if (count_q > PointW'(EntriesPerBurst - 1) && reach < $signed({2'b00, count_q})) begin
      points = (reach < FirstLast) ? PointW'(EntriesPerBurst - 1) : PointW'(reach);
    end
    if (flight.stub) points = '0;
  end

  logic grp_push, grp_in_ready;
  rd_group_t grp_in;
  logic [FifoCountW-1:0] grp_count;
  assign grp_push = arrive_last && flight.first;
  assign grp_in   = '{buf_slot: flight.buf_slot, top: top_q, count: count_q, points: points};

  ith_fifo #(
      .Width($bits(rd_group_t)),
      .Depth(BufSlots)
  ) u_groups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grp_push),
      .in_ready_o (grp_in_ready),
      .in_data_i  (grp_in),
      .out_valid_o(grp_valid_o),
      .out_ready_i(grp_ready_i),
      .out_data_o (grp_o),
      .count_o    (grp_count)
  );

  // The group the walk is on may hold its further bursts here after its
  // first slot is released, so the queue holds one more than the slots.
  assign ext_work_push = grp_push && (points > PointW'(EntriesPerBurst - 1));
  assign ext_work_in   = '{ctx: flight.ctx, slot: flight.slot, base: flight.base, points: points};

  ith_fifo #(
      .Width($bits(ext_work_t)),
      .Depth(BufSlots + 1)
  ) u_ext_work (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ext_work_push),
      .in_ready_o (ext_work_ready),
      .in_data_i  (ext_work_in),
      .out_valid_o(ext_work_valid),
      .out_ready_i(ext_work_pop),
      .out_data_o (ext_work),
      .count_o    (ext_work_count)
  );

  // slots of the further bursts in walk order
  logic ext_in_ready;
  logic [FifoCountW-1:0] ext_count;

  ith_fifo #(
      .Width(BufSlotW),
      .Depth(BufSlots)
  ) u_ext_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load && load_ext),
      .in_ready_o (ext_in_ready),
      .in_data_i  (free_slot),
      .out_valid_o(ext_valid_o),
      .out_ready_i(ext_ready_i),
      .out_data_o (ext_slot_o),
      .count_o    (ext_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      arrived_q <= '0;
      released_q <= '0;
    end else begin
      for (int s = 0; s < BufSlots; s++) begin
        if (busy_q[s] && arrived_q[s] && released_q[s]) begin
          busy_q[s] <= 1'b0;
          arrived_q[s] <= 1'b0;
          released_q[s] <= 1'b0;
        end
      end
      if (load) begin
        busy_q[free_slot] <= 1'b1;
        arrived_q[free_slot] <= 1'b0;
        released_q[free_slot] <= 1'b0;
      end
      if (arrive_last) arrived_q[flight.buf_slot] <= 1'b1;
      if (release_i) released_q[release_slot_i] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------

  ith_ram_1r1w #(
      .Depth(BufSlots * BurstBeats),
      .Width(AxiDataW)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (rd_data_valid_i),
      .waddr_i({flight.buf_slot, beat_q}),
      .wdata_i(rd_data_i.data),
      .re_i   (buf_re_i),
      .raddr_i(buf_raddr_i),
      .rdata_o(buf_rdata_o)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT(data_of_a_burst_in_flight, rd_data_valid_i |-> flight_valid)
  `ITH_ASSERT(burst_ends_on_its_last_beat,
              rd_data_valid_i |-> rd_data_i.last == (beat_q == flight.beats_m1))
  `ITH_ASSERT(data_into_waiting_slot,
              rd_data_valid_i |-> busy_q[flight.buf_slot] && !arrived_q[flight.buf_slot])
  `ITH_ASSERT(load_into_free_slot, load |-> !busy_q[free_slot])
  `ITH_ASSERT(release_of_held_slot,
              release_i |-> busy_q[release_slot_i] && !released_q[release_slot_i])
  `ITH_ASSERT(read_of_arrived_slot, buf_re_i |-> arrived_q[buf_raddr_i[BufAddrW-1:BeatsW]])
  `ITH_ASSERT(
      queues_never_refuse,
      (!load || flight_ready && (!load_ext || ext_in_ready)) && (!grp_push || grp_in_ready) && (!ext_work_push || ext_work_ready))
  `ITH_ASSERT(
      queues_bounded,
      32'(flight_count) <= BufSlots && 32'(grp_count) <= BufSlots && 32'(ext_count) <= BufSlots && 32'(ext_work_count) <= BufSlots + 1)
  `ITH_ASSERT(first_bursts_whole, rd_data_valid_i && flight.first |-> flight.beats_m1 == 3'd7)
  `ITH_ASSERT(points_within_count, grp_push |-> points <= count_q)
  `ITH_ASSERT(points_within_area, grp_push |-> (PointW + 1)'(points) <= capacity)
  `ITH_ASSERT(top_in_range,
              grp_push |-> 32'(top_q) < MaxBitplanes || top_q == TopEmpty && count_q == '0)
  `ITH_COVER(further_bursts_read, load && load_ext)
  `ITH_COVER(walk_bounded_by_threshold, grp_push && points < count_q && points != '0)
  `ITH_COVER(every_slot_busy, busy_q == '1)

endmodule
