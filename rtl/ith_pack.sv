// Packet writer. A job is packed in two passes over the segment's groups: the
// sizing pass takes rda's allocation records and the length tables to find
// the table and packet lengths, then, once the ring has room for the whole
// packet, the writing pass sends the header, replays the table and copies the
// portions from the coded store into the ring. RING_WRITE moves past the
// packet after the B response of its last burst. In the archive variant the
// ring is the current job buffer: packets go back to back from offset 0 with
// no wrap and no wait, and one that does not fit the space left becomes the
// stub, written only if 32 bytes are left. A payload packet of a draining
// context does not wait for room either: it is written if it fits, and
// otherwise dropped with a PACKET_DROPPED entry.

module ith_pack
  import ith_pkg::*;
  import ith_pack_pkg::*;
#(
    parameter int unsigned NumCtx  = 4,
    parameter bit          Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input region_t [NumCtx-1:0] region_i,
    // archive variant, RING_WRITE back to 0 at a job start
    input logic    [NumCtx-1:0] ctx_job_start_i,
    input logic    [NumCtx-1:0] ctx_draining_i,

    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  pack_job_t job_i,

    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    input  alloc_t alloc_i,

    input  logic [NumCtx-1:0][31:0] ring_read_i,
    output logic [NumCtx-1:0][31:0] ring_write_o,
    output logic [NumCtx-1:0]       ring_wait_o,

    output logic       done_valid_o,
    input  logic       done_ready_i,
    output pack_done_t done_o,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output mem_req_t   rd_req_o,
    input  logic       rd_data_valid_i,
    input  mem_rdata_t rd_data_i,

    output logic       wr_req_valid_o,
    input  logic       wr_req_ready_i,
    output mem_req_t   wr_req_o,
    output logic       wr_data_valid_o,
    input  logic       wr_data_ready_i,
    output mem_wdata_t wr_data_o,
    input  logic       wr_done_i,
    // The memory unit logs a write error and halts the context, and the
    // packet's report says that a burst was refused.
    input  logic       wr_err_i,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_evt_t err_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam logic [31:0] FixedSlack = 32'(8 * HeaderBytes + 7);
  localparam logic [2:0] RoomSteps = 3'd5;

  typedef enum logic [2:0] {
    S_IDLE   = 3'd0,
    S_SETUP  = 3'd1,
    S_SIZE   = 3'd2,
    S_DECIDE = 3'd3,
    S_ROOM   = 3'd4,
    S_WRITE  = 3'd5,
    S_DONE   = 3'd6,
    S_SHOW   = 3'd7
  } pack_state_e;

  typedef enum logic [1:0] {
    KIND_FULL  = 2'd0,
    KIND_HEAD  = 2'd1,
    KIND_STUB  = 2'd2,
    KIND_LARGE = 2'd3
  } packet_kind_e;

  pack_state_e state_q;
  pack_job_t job_q;
  logic [CtxIdxW-1:0] ctx_q;
  logic [2:0] step_q;
  logic read_error_q;

  // sizes
  logic [31:0] table_bytes_q, body_bytes_q, packet_bytes_q, padded_q, write_bytes_q, need_q;
  logic [32:0] fixed_limit_q;
  logic stub_budget_q, too_large_q;
  // rda's stub decision, from the segment's allocation records
  logic stub_alloc_q;
  // a write burst of the packet answered with an error
  logic refused_q;
  packet_kind_e kind_q;
  // archive variant: fewer than 32 bytes left in the job buffer
  logic buffer_full;

  // ring pointers and free space
  logic [NumCtx-1:0][31:0] ring_write_q;
  logic [31:0] ring_read_q, ring_size_q, ring_limit_q, ring_used_q, ring_free_q;
  logic signed [32:0] ring_diff_q;
  logic fits_q;

  // a draining context's packet is dropped when it does not fit
  logic drain_q, dropped_q, drop;

  // A dropped stub of a packet that can never fit logs PACKET_TOO_LARGE, then
  // PACKET_DROPPED.
  logic err_valid_q;
  logic drop_entry_q;
  err_code_e err_code_q;
  logic [31:0] err_detail_q;
  logic done_valid_q;

  // stage controls
  logic setup_start, setup_done, settled;
  logic walk_size_start, walk_write_start;
  logic table_start, table_writing, table_done;
  logic ring_start, ring_finished;
  logic [OffsetW-1:0] ring_end;
  logic head_valid_q, head_ready;
  span_t head;
  job_param_t param;

  logic [31:0] table_bits, fixed_bits, portion_bytes;

  // No job is taken in the cycle rst_ni is released.
  logic active_q;
  logic job_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign job_take = (state_q == S_IDLE) && active_q && job_valid_i;
  assign setup_start = job_take && (job_i.lines != '0);
  assign walk_size_start = (state_q == S_SETUP) && setup_done;
  assign table_start = walk_size_start || walk_write_start;
  assign ring_start = (state_q == S_ROOM) && fits_q && (step_q == RoomSteps);
  assign drop = !Archive && (state_q == S_ROOM) && !fits_q && drain_q && (step_q == RoomSteps);
  assign walk_write_start = ring_start && (kind_q == KIND_FULL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_writing <= 1'b0;
    end else if (table_start) begin
      table_writing <= walk_write_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------

  logic [34:0] budget_bits;
  assign budget_bits = {job_q.cfg.budget, 3'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      job_q <= '0;
      ctx_q <= '0;
      step_q <= '0;
      read_error_q <= 1'b0;
      table_bytes_q <= '0;
      body_bytes_q <= '0;
      fixed_limit_q <= '0;
      need_q <= '0;
      ring_limit_q <= '0;
      ring_free_q <= '0;
      packet_bytes_q <= '0;
      padded_q <= '0;
      write_bytes_q <= '0;
      stub_budget_q <= 1'b0;
      stub_alloc_q <= 1'b0;
      refused_q <= 1'b0;
      too_large_q <= 1'b0;
      kind_q <= KIND_FULL;
      ring_write_q <= '0;
      ring_read_q <= '0;
      ring_size_q <= '0;
      ring_used_q <= '0;
      ring_diff_q <= '0;
      fits_q <= 1'b0;
      drain_q <= 1'b0;
      dropped_q <= 1'b0;
      err_valid_q <= 1'b0;
      drop_entry_q <= 1'b0;
      err_code_q <= ERR_PACKET_TOO_LARGE;
      err_detail_q <= '0;
      done_valid_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (err_valid_q && err_ready_i) begin
        if (drop_entry_q) begin
          drop_entry_q <= 1'b0;
          err_code_q   <= ERR_PACKET_DROPPED;
          err_detail_q <= write_bytes_q;
        end else begin
          err_valid_q <= 1'b0;
        end
      end
      if (head_valid_q && head_ready) head_valid_q <= 1'b0;
      if (rd_data_valid_i && rd_data_i.err && state_q == S_SIZE) read_error_q <= 1'b1;
      if (alloc_valid_i && alloc_ready_o) stub_alloc_q <= alloc_i.stub;
      if (wr_done_i && wr_err_i) refused_q <= 1'b1;

      unique case (state_q)
        S_IDLE: begin
          step_q <= '0;
          if (job_take) begin
            job_q <= job_i;
            ctx_q <= CtxIdxW'(job_i.ctx);
            read_error_q <= 1'b0;
            stub_budget_q <= 1'b0;
            stub_alloc_q <= 1'b0;
            refused_q <= 1'b0;
            drain_q <= 1'b0;
            dropped_q <= 1'b0;
            ring_size_q <= region_i[CtxIdxW'(job_i.ctx)].ring_size;
            // the space left in a job buffer, or the most a ring can hold
            ring_limit_q <= Archive ?
                region_i[CtxIdxW'(job_i.ctx)].ring_size - ring_write_q[CtxIdxW'(job_i.ctx)] :
                region_i[CtxIdxW'(job_i.ctx)].ring_size - 32'(HeaderBytes);
            if (job_i.lines == '0) begin
              kind_q <= KIND_HEAD;
              table_bytes_q <= '0;
              packet_bytes_q <= 32'(HeaderBytes);
              write_bytes_q <= 32'(HeaderBytes);
              need_q <= 32'(2 * HeaderBytes);
              state_q <= S_ROOM;
            end else begin
              state_q <= S_SETUP;
            end
          end
        end

        S_SETUP: begin
          if (setup_done) state_q <= S_SIZE;
        end

        S_SIZE: begin
          if (table_done) state_q <= S_DECIDE;
        end

        // table and packet lengths, then the stub checks
        S_DECIDE: begin
          step_q <= step_q + 1'b1;
          unique case (step_q)
            3'd0: begin
              table_bytes_q <= (table_bits + 32'd7) >> 3;
              fixed_limit_q <= {1'b0, fixed_bits} + {1'b0, FixedSlack};
            end
            // We take the stub decision of rda, which raises the BUDGET_STUB
            // entry, so that the flag and the entry never disagree.
            3'd1: begin
              stub_budget_q <= stub_alloc_q;
              body_bytes_q  <= 32'(HeaderBytes) + table_bytes_q;
            end
            3'd2: packet_bytes_q <= body_bytes_q + portion_bytes;
            3'd3: padded_q <= (packet_bytes_q + 32'd31) & ~32'd31;
            3'd4: too_large_q <= padded_q > ring_limit_q;
            default: begin
              step_q  <= '0;
              state_q <= S_ROOM;
              if (buffer_full) begin
                kind_q <= KIND_LARGE;
                write_bytes_q <= '0;
                need_q <= '0;
              end else if (stub_budget_q) begin
                kind_q <= KIND_STUB;
                write_bytes_q <= 32'(HeaderBytes);
                need_q <= 32'(2 * HeaderBytes);
              end else if (too_large_q) begin
                kind_q <= KIND_LARGE;
                write_bytes_q <= 32'(HeaderBytes);
                need_q <= 32'(2 * HeaderBytes);
              end else begin
                kind_q <= KIND_FULL;
                write_bytes_q <= padded_q;
                need_q <= padded_q + 32'(HeaderBytes);
              end
            end
          endcase
        end

        // The packet fits when its padded length plus 32 is at most the ring
        // size less the bytes in use, (write - read) mod RING_SIZE. One add
        // or compare per stage, so the answer is valid from the fifth cycle.
        S_ROOM: begin
          if (step_q != RoomSteps) step_q <= step_q + 1'b1;
          ring_read_q <= ring_read_i[ctx_q];
          ring_diff_q <= $signed({1'b0, ring_write_q[ctx_q]}) - $signed({1'b0, ring_read_q});
          ring_used_q <= ring_diff_q[32] ? 32'(ring_diff_q) + ring_size_q : 32'(ring_diff_q);
          ring_free_q <= ring_size_q - ring_used_q;
          fits_q <= Archive || (need_q <= ring_free_q);
          drain_q <= ctx_draining_i[ctx_q];
          // a header-only packet skips the sizing steps
          if (buffer_full && kind_q == KIND_HEAD) begin
            kind_q <= KIND_LARGE;
            write_bytes_q <= '0;
            need_q <= '0;
          end
          if (ring_start) begin
            state_q <= S_WRITE;
            head_valid_q <= (write_bytes_q != '0);
            if (kind_q == KIND_LARGE) begin
              err_valid_q  <= 1'b1;
              err_code_q   <= ERR_PACKET_TOO_LARGE;
              err_detail_q <= packet_bytes_q;
            end
          end
          // nothing is written and RING_WRITE stays
          if (drop) begin
            state_q <= S_SHOW;
            dropped_q <= 1'b1;
            err_valid_q <= 1'b1;
            drop_entry_q <= (kind_q == KIND_LARGE);
            err_code_q <= (kind_q == KIND_LARGE) ? ERR_PACKET_TOO_LARGE : ERR_PACKET_DROPPED;
            err_detail_q <= (kind_q == KIND_LARGE) ? packet_bytes_q : write_bytes_q;
          end
        end

        S_WRITE: begin
          if (ring_finished) begin
            ring_write_q[ctx_q] <= ring_end;
            state_q <= S_SHOW;
          end
        end

        // done follows the RING_WRITE update by a cycle, so the packet is
        // visible to software before it is counted
        S_SHOW: begin
          done_valid_q <= 1'b1;
          state_q <= S_DONE;
        end

        S_DONE: begin
          if (done_ready_i && !err_valid_q) begin
            done_valid_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase

      // a job start finds its context idle in pack
      if (Archive) begin
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (ctx_job_start_i[c]) ring_write_q[c] <= '0;
        end
      end
    end
  end

  assign buffer_full = Archive && (ring_limit_q < 32'(BeatBytes));
  assign job_ready_o = (state_q == S_IDLE) && active_q;

  always_comb begin
    ring_wait_o = '0;
    ring_wait_o[ctx_q] = (state_q == S_ROOM) && (step_q == RoomSteps) && !fits_q && !drain_q;
  end
  assign ring_write_o = ring_write_q;

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------

  seg_flags_t flags;
  logic [HeaderBytes-1:0][7:0] header;
  logic [31:0] length_field;

  always_comb begin
    flags = job_q.flags;
    if (job_q.lines < LineCntW'(SegLines)) flags.partial = 1'b1;
    if (read_error_q) flags.error = 1'b1;
    if (kind_q == KIND_STUB || kind_q == KIND_LARGE) flags.stub = 1'b1;
    if (kind_q == KIND_LARGE) flags.truncated = 1'b1;
    length_field = packet_bytes_q;

    header = '0;
    header[0] = PacketSync[7:0];
    header[1] = PacketSync[15:8];
    header[2] = flags;
    header[3] = 8'(job_q.lines);
    {header[7], header[6], header[5], header[4]} = job_q.seg_num;
    if (kind_q == KIND_FULL || kind_q == KIND_HEAD) begin
      header[8] = 8'(job_q.ctx);
      header[9] = job_q.geom.w8_m1;
      header[10] = job_q.geom.nb_m1;
      header[11] = {
        job_q.geom.prog, job_q.cfg.lossless, job_q.cfg.filter, job_q.geom.lxy, job_q.geom.ls
      };
      header[12] = {5'b0, job_q.cfg.roi_en, job_q.cfg.layers_m1};
      if (job_q.cfg.roi_en) begin
        header[13] = job_q.cfg.roi_gc0;
        header[14] = job_q.cfg.roi_gc1;
        header[15] = {1'b0, job_q.cfg.roi_gr1, 1'b0, job_q.cfg.roi_gr0};
      end
      {header[19], header[18], header[17], header[16]} = length_field;
      {header[23], header[22], header[21], header[20]} = table_bytes_q;
      {header[27], header[26], header[25], header[24]} = job_q.sat_count;
      {header[29], header[28]} = job_q.stuck_count;
      {header[31], header[30]} = 16'(job_q.cfg.bin_cap);
    end
  end

  assign head.data = header;
  assign head.bytes = (kind_q == KIND_FULL || kind_q == KIND_HEAD) ? SpanBytesW'(HeaderBytes) :
      SpanBytesW'(StubBytes);
  assign head.last = (kind_q != KIND_FULL);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------

  ith_pack_setup u_setup (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(setup_start),
      .geom_i (job_i.geom),
      .cfg_i  (job_i.cfg),
      .done_o   (setup_done),
      .settled_o(settled),
      .param_o(param)
  );

  logic beat_valid, beat_ready, align_idle;
  logic [AxiDataW-1:0] beat;

  ith_pack_stream u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_size_i   (walk_size_start),
      .start_write_i  (walk_write_start),
      .table_start_i  (table_start),
      .table_writing_i(table_writing),
      .param_i        (param),
      .settled_i      (settled),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_i        (alloc_i),
      .table_done_o   (table_done),
      .table_bits_o   (table_bits),
      .fixed_bits_o   (fixed_bits),
      .portion_bytes_o(portion_bytes),
      .ctx_i          (job_q.ctx),
      .slot_i         (job_q.slot),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .head_valid_i   (head_valid_q),
      .head_ready_o   (head_ready),
      .head_i         (head),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .idle_o         (align_idle)
  );

  // ---------------------------------------------------------------------------
  // Ring writes
  // ---------------------------------------------------------------------------

  logic wr_valid;
  logic [OffsetW-1:0] wr_offset;
  logic [BeatsW-1:0] wr_beats_m1;
  logic [AxiDataW-1:0] wr_data;
  logic wr_data_last;

  ith_pack_ring #(
      .Archive(Archive)
  ) u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (ring_start),
      .start_offset_i (ring_write_q[ctx_q]),
      .ring_size_i    (ring_size_q),
      .beats_i        (write_bytes_q >> 5),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_i         (beat),
      .source_idle_i  (align_idle),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_req_ready_i),
      .wr_offset_o    (wr_offset),
      .wr_beats_m1_o  (wr_beats_m1),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data),
      .wr_data_last_o (wr_data_last),
      .wr_done_i      (wr_done_i),
      .finished_o     (ring_finished),
      .end_offset_o   (ring_end)
  );

  assign wr_req_valid_o = wr_valid;
  always_comb begin
    wr_req_o = '0;
    wr_req_o.ctx = job_q.ctx;
    wr_req_o.store = STORE_RING;
    wr_req_o.offset = wr_offset;
    wr_req_o.beats_m1 = wr_beats_m1;
  end
  assign wr_data_o = '{data: wr_data, strb: '1, last: wr_data_last};

  // ---------------------------------------------------------------------------
  // Done and error records
  // ---------------------------------------------------------------------------

  assign done_valid_o = done_valid_q && !err_valid_q;
  always_comb begin
    done_o = '0;
    done_o.ctx = job_q.ctx;
    done_o.slot = job_q.slot;
    done_o.stub = (kind_q == KIND_STUB) || (kind_q == KIND_LARGE);
    done_o.budget_stub = stub_budget_q;
    done_o.bytes = done_o.stub ? 32'(StubBytes) : packet_bytes_q;
    done_o.flags = flags;
    done_o.written = (write_bytes_q != '0) && !dropped_q;
    done_o.refused = refused_q;
  end

  assign err_valid_o = err_valid_q;
  always_comb begin
    err_o = '0;
    err_o.code = err_code_q;
    err_o.ctx = job_q.ctx;
    err_o.seg_num = job_q.seg_num[23:0];
    err_o.detail = err_detail_q;
  end

  logic unused;
  assign unused = ^{job_q.epoch, job_q.geom.order, job_q.cfg.sat_level, job_q.cfg.stuck_band,
                    region_i, ctx_job_start_i};

  // the offset past the packet and the bytes in use, for the checks only
  logic [32:0] expected_sum;
  logic [31:0] expected_end;
  logic [31:0] ring_in_use;
  assign expected_sum = {1'b0, ring_write_q[ctx_q]} + {1'b0, write_bytes_q};
  assign expected_end = (!Archive && expected_sum >= {1'b0, ring_size_q}) ?
      32'(expected_sum - {1'b0, ring_size_q}) : 32'(expected_sum);
  assign ring_in_use = (ring_write_q[ctx_q] >= ring_read_i[ctx_q]) ?
      ring_write_q[ctx_q] - ring_read_i[ctx_q] :
      ring_write_q[ctx_q] + ring_size_q - ring_read_i[ctx_q];

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(job, job_valid_i, job_ready_o, job_i)
  `ITH_ASSERT_HANDSHAKE(alloc, alloc_valid_i, alloc_ready_o, alloc_i)
  `ITH_ASSERT_HANDSHAKE(done, done_valid_o, done_ready_i, done_o)
  `ITH_ASSERT_HANDSHAKE(err, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT_HANDSHAKE(wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `ITH_ASSERT(job_ctx_in_range, job_valid_i |-> 32'(job_i.ctx) < NumCtx)
  `ITH_ASSERT(
      alloc_of_job,
      alloc_valid_i && alloc_ready_o |-> alloc_i.ctx == job_q.ctx && alloc_i.slot == job_q.slot)
  `ITH_ASSERT(ring_write_aligned, ring_write_q[ctx_q][4:0] == '0)
  `ITH_ASSERT(packet_fits_ring, ring_start |-> fits_q)
  // pack's own sizing agrees with rda's stub decision
  `ITH_ASSERT(
      stub_as_sized,
      state_q == S_DECIDE && step_q == 3'd2 |-> stub_budget_q == (budget_bits < {2'b0, fixed_limit_q}))
  `ITH_ASSERT(refused_while_writing, wr_done_i && wr_err_i |-> state_q == S_WRITE)
  `ITH_ASSERT(ring_write_after_finish, $changed(ring_write_q) |-> $past
                                       (ring_finished || (|ctx_job_start_i)))
  `ITH_ASSERT(ring_write_moves_by_packet, ring_finished |-> ring_end == expected_end)
  // RING_WRITE moves only forward: by the padded packet, at most RING_SIZE - 32
  // bytes, modulo the ring, and never past RING_READ. dv/formal/ring_forward
  // proves the same.
  `ITH_ASSERT(
      ring_write_forward,
      ring_finished && !Archive |-> write_bytes_q[4:0] == '0 && write_bytes_q <= ring_limit_q && ring_in_use + write_bytes_q <= ring_limit_q)
  `ITH_ASSERT(ring_write_inside, ring_finished && !Archive |-> ring_end < ring_size_q)
  // a job buffer is filled from 0 and never past its end
  `ITH_ASSERT(buffer_not_passed,
              ring_finished && Archive |-> write_bytes_q <= ring_limit_q && ring_end <= ring_size_q)
  `ITH_ASSERT(
      stub_written_with_room,
      ring_start && Archive && kind_q == KIND_LARGE |-> (write_bytes_q != '0) == !buffer_full)
  for (genvar c = 0; c < NumCtx; c++) begin : g_ring_check
    `ITH_ASSERT(ring_write_of_own_packet,
                $changed(
                    ring_write_q[c]
                ) |-> $past(
                    ring_finished && 32'(ctx_q) == c
                ) || $past(
                    Archive && ctx_job_start_i[c]
                ))
    `ITH_ASSERT(job_start_while_idle,
                Archive && ctx_job_start_i[c] |-> state_q == S_IDLE || 32'(ctx_q) != c)
  end
  `ITH_ASSERT(one_packet_per_job, ring_finished |-> state_q == S_WRITE)
  // A draining context's packet leaves S_ROOM at the first decision, and a
  // dropped one writes no beat, keeps RING_WRITE and logs its entries before
  // the report.
  `ITH_ASSERT(drain_decides_at_once,
              state_q == S_ROOM && step_q == RoomSteps && drain_q |-> ring_start || drop)
  `ITH_ASSERT(drop_only_draining, drop |-> !Archive && drain_q && !fits_q && !ring_start)
  `ITH_ASSERT(
      dropped_writes_nothing,
      dropped_q && state_q != S_IDLE |-> !head_valid_q && !wr_req_valid_o && !wr_data_valid_o && !ring_finished)
  `ITH_ASSERT(dropped_keeps_ring_write, dropped_q && state_q != S_IDLE |=> $stable(ring_write_q))
  `ITH_ASSERT(dropped_reported_unwritten, done_valid_o && dropped_q |-> !done_o.written)
  `ITH_ASSERT(drop_entry_after_large,
              drop_entry_q |-> err_valid_q && err_code_q == ERR_PACKET_TOO_LARGE)
  `ITH_ASSERT(err_code_known,
              err_valid_q |-> err_code_q inside {ERR_PACKET_TOO_LARGE, ERR_PACKET_DROPPED})
  `ITH_ASSERT(
      dropped_entry_detail,
      err_valid_q && err_code_q == ERR_PACKET_DROPPED |-> dropped_q && err_detail_q == write_bytes_q && err_detail_q[4:0] == '0 && err_detail_q != '0)

`ifndef SYNTHESIS
  // exactly one PACKET_DROPPED entry per dropped packet, taken before its report
  int unsigned drops_seen, drop_entries_seen;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_seen <= 0;
      drop_entries_seen <= 0;
    end else begin
      if (drop) drops_seen <= drops_seen + 1;
      if (err_valid_o && err_ready_i && err_o.code == ERR_PACKET_DROPPED) begin
        drop_entries_seen <= drop_entries_seen + 1;
      end
    end
  end
  `ITH_ASSERT(one_entry_per_drop, done_valid_o |-> drops_seen == drop_entries_seen)
`endif

  `ITH_COVER(waited_for_room, ring_wait_o != '0)
  `ITH_COVER(packet_dropped, drop && kind_q == KIND_FULL)
  `ITH_COVER(header_dropped, drop && kind_q == KIND_HEAD)
  `ITH_COVER(stub_dropped, drop && kind_q == KIND_LARGE)
  `ITH_COVER(stub_for_budget, ring_start && kind_q == KIND_STUB)
  `ITH_COVER(packet_too_large, ring_start && kind_q == KIND_LARGE)

endmodule
