// BIL staging reader. Staged lines are taken one at a time from the contexts
// whose line writes are all answered, and read back tile by tile with 8-beat
// bursts into a ring of beats held in two RAM banks (even and odd bands).
// Once a tile is in, its samples go out in BIP order, two per word, to the
// context's BIL FIFO; positions a stopped line never received are filled. The
// line's position is released as soon as its last read beat is in the ring,
// and a close follows its line.

module ith_ingest_stage_rd
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  geom_t       [NumCtx-1:0]               geom_i,
    input  logic        [NumCtx-1:0]               line_valid_i,
    output logic        [NumCtx-1:0]               line_ready_o,
    input  stage_line_t [NumCtx-1:0]               line_i,
    input  logic        [NumCtx-1:0]               written_i,
    output logic                                   release_valid_o,
    output logic        [  CtxW-1:0]               release_ctx_o,
    output logic                                   rd_req_valid_o,
    input  logic                                   rd_req_ready_i,
    output mem_req_t                               rd_req_o,
    input  logic                                   rd_data_valid_i,
    input  mem_rdata_t                             rd_data_i,
    output logic        [NumCtx-1:0]               out_valid_o,
    output in_entry_t                              out_o,
    input  logic        [NumCtx-1:0]               out_room_i,
    output logic        [NumCtx-1:0][UnitIncW-1:0] unit_inc_o
);

  `include "ith_assert.svh"

  localparam int unsigned IdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned BankDepth = StageRingBeats / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned TileW = ColW - 4;
  localparam int unsigned UnitDelay = 5;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    stage_line_t     rec;
  } job_t;

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [StagePtrW-1:0] end_ptr;
  } release_t;

  // ---------------------------------------------------------------------------
  // Line choice and read requests
  // ---------------------------------------------------------------------------

  logic req_act_q;
  logic [CtxW-1:0] req_ctx_q;
  logic [SlotW-1:0] req_slot_q;
  logic [TileW-1:0] req_tile_q, req_tiles_m1_q;
  logic [BandBlkW-1:0] req_blk_q, req_blks_m1_q;
  logic [OffsetW-1:0] req_offset_q, req_tile_base_q, req_stride_q;
  logic [StagePtrW-1:0] reserved_q;

  logic [NumCtx-1:0] ready_line;
  logic job_in_ready;
  logic [IdxW-1:0] rr_q, pick;
  logic any, take;
  logic req_fire, req_last;
  logic [StagePtrW-1:0] freed;

  // lines a slot holds, per context
  logic [NumCtx-1:0][StageLinesLgW-1:0] lines_lg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_lg_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        lines_lg_q[c] <= stage_lines_lg(geom_i[c].w8_m1, geom_i[c].nb_m1);
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ready_line
    assign ready_line[c] = line_valid_i[c] && (!line_i[c].line || written_i[c]);
  end

  always_comb begin
    int unsigned idx;
    pick = rr_q;
    any  = 1'b0;
    for (int unsigned i = 1; i <= NumCtx; i++) begin
      idx = int'(rr_q) + i;
      if (idx >= NumCtx) begin
        idx = idx - NumCtx;
      end
      if (!any && ready_line[idx]) begin
        any  = 1'b1;
        pick = IdxW'(idx);
      end
    end
  end

  assign take = any && !req_act_q && job_in_ready;

  for (genvar c = 0; c < NumCtx; c++) begin : g_line_ready
    assign line_ready_o[c] = take && (pick == IdxW'(c));
  end

  // a read is raised only with room in the ring for its eight beats
  assign rd_req_valid_o = req_act_q && (reserved_q <= StagePtrW'(StageRingBeats - BurstBeats));
  assign rd_req_o = '{
          ctx: req_ctx_q,
          store: STORE_STAGE,
          slot: req_slot_q,
          offset: req_offset_q,
          beats_m1: BeatsW'(BurstBeats - 1)
      };
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign req_last = (req_blk_q == req_blks_m1_q) && (req_tile_q == req_tiles_m1_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= IdxW'(NumCtx - 1);
      req_act_q <= 1'b0;
      req_ctx_q <= '0;
      req_slot_q <= '0;
      req_tile_q <= '0;
      req_tiles_m1_q <= '0;
      req_blk_q <= '0;
      req_blks_m1_q <= '0;
      req_offset_q <= '0;
      req_tile_base_q <= '0;
      req_stride_q <= '0;
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (req_fire ? StagePtrW'(BurstBeats) : '0) - freed;
      if (take) begin
        rr_q <= pick;
        req_act_q <= line_i[pick].line;
        req_ctx_q <= CtxW'(pick);
        req_slot_q <= line_i[pick].slot;
        req_tile_q <= '0;
        req_tiles_m1_q <= TileW'(geom_i[pick].w8_m1[7:1]);
        req_blk_q <= '0;
        req_blks_m1_q <= geom_i[pick].nb_m1[7:3];
        req_offset_q <= OffsetW'({line_i[pick].base, 8'h00});
        req_tile_base_q <= OffsetW'({line_i[pick].base, 8'h00});
        req_stride_q <= (OffsetW'({geom_i[pick].nb_m1[7:3], 8'h00}) + OffsetW'(256)) <<
            lines_lg_q[pick];
      end else if (req_fire) begin
        // the tiles of a slot's lines are interleaved, NL lines a tile
        if (req_blk_q == req_blks_m1_q) begin
          req_blk_q <= '0;
          req_tile_q <= req_tile_q + 1'b1;
          req_offset_q <= req_tile_base_q + req_stride_q;
          req_tile_base_q <= req_tile_base_q + req_stride_q;
        end else begin
          req_blk_q <= req_blk_q + 1'b1;
          req_offset_q <= req_offset_q + OffsetW'(BurstBeats * BeatBytes);
        end
        if (req_last) begin
          req_act_q <= 1'b0;
        end
      end
    end
  end

  // jobs of the emitter, in the order of the reads
  logic job_valid, job_pop;
  job_t job_in, job;

  assign job_in = '{ctx: CtxW'(pick), rec: line_i[pick]};

  ith_fifo #(
      .Width($bits(job_t)),
      .Depth(StageJobDepth)
  ) u_job (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (take),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Beat ring, even bands in bank 0 and odd bands in bank 1
  // ---------------------------------------------------------------------------

  logic [StagePtrW-1:0] arrived_q;
  logic [1:0] bank_re;
  logic [1:0][BankAddrW-1:0] bank_raddr;
  logic [1:0][AxiDataW-1:0] bank_rdata;

  // Each bank counts its own write address, which equals the upper bits of
  // arrived_q at every write. The address pins of the bank macros then load
  // these counters and not the arrival count's compare with the tile.
  logic [1:0][BankAddrW-1:0] waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      waddr_q <= '0;
    end else if (rd_data_valid_i) begin
      arrived_q <= arrived_q + 1'b1;
      waddr_q[arrived_q[0]] <= waddr_q[arrived_q[0]] + 1'b1;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_bank
    ith_ram_1r1w #(
        .Depth(BankDepth),
        .Width(AxiDataW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (rd_data_valid_i && (arrived_q[0] == k[0])),
        .waddr_i(waddr_q[k]),
        .wdata_i(rd_data_i.data),
        .re_i   (bank_re[k]),
        .raddr_i(bank_raddr[k]),
        .rdata_o(bank_rdata[k])
    );
  end

  // A refused or failed read halts the context through mem's error event;
  // its beats still arrive and are sent on like any other.
  logic unused_rd;
  assign unused_rd = ^{rd_data_i.last, rd_data_i.err};

  // ---------------------------------------------------------------------------
  // Emitter: one word a cycle, two when both samples sit in one bank
  // ---------------------------------------------------------------------------

  logic [StagePtrW-1:0] base_q;
  logic [TileW-1:0] tile_q;
  logic [3:0] pix_q;
  logic [BandW-1:0] band_q;
  logic half_q;
  logic [SampleW-1:0] half_smp_q;
  logic close_q;

  // Lines per segment. The merge engine ends a segment by itself after its
  // 64th line, so that marker is counted here as a unit, and a close that
  // comes with the 64th line sends no entry of its own.
  logic [NumCtx-1:0][LineW-1:0] lines_q;
  logic seg_full;

  assign seg_full = (lines_q[job.ctx[IdxW-1:0]] == LineW'(SegLines - 1));

  logic [BandCntW-1:0] nb;
  logic [7:0] w8_m1;
  logic [TileW-1:0] tiles_m1;
  logic [3:0] pix_last;
  logic [StagePtrW-1:0] tile_beats;
  logic tile_in;
  logic room;
  logic job_line;

  assign nb = BandCntW'(geom_i[job.ctx[IdxW-1:0]].nb_m1) + 1'b1;
  assign w8_m1 = geom_i[job.ctx[IdxW-1:0]].w8_m1;
  assign tiles_m1 = TileW'(w8_m1[7:1]);
  // the last tile has 8 pixels when W is an odd multiple of 8
  assign pix_last = ((tile_q == tiles_m1) && !w8_m1[0]) ? 4'd7 : 4'd15;
  assign tile_beats = StagePtrW'({geom_i[job.ctx[IdxW-1:0]].nb_m1[7:3], 3'd0}) +
      StagePtrW'(BurstBeats);
  assign tile_in = ((arrived_q - base_q) >= tile_beats);
  assign room = out_room_i[job.ctx[IdxW-1:0]];
  assign job_line = job.rec.line;

  // positions of the two samples of the word
  logic [BandCntW-1:0] band1_next;
  logic [3:0] pix1;
  logic [BandW-1:0] band1;
  logic same_bank, same_beat, split;

  assign band1_next = BandCntW'(band_q) + 1'b1;
  always_comb begin
    if (band1_next < nb) begin
      pix1  = pix_q;
      band1 = band1_next[BandW-1:0];
    end else begin
      pix1  = pix_q + 1'b1;
      band1 = '0;
    end
  end
  assign same_bank = (band_q[0] == band1[0]);
  assign same_beat = (band_q == band1);
  assign split = same_bank && !same_beat;

  // step
  logic emit_word, emit_close, first_read, word_done, tile_end, line_end, block_end;
  logic [BandCntW-1:0] band_plus2;

  assign band_plus2 = BandCntW'(band_q) + BandCntW'(2);
  assign tile_end   = (pix1 == pix_last) && (BandCntW'(band1) == nb - 1'b1);
  assign block_end  = (pix1[2:0] == 3'd7) && (BandCntW'(band1) == nb - 1'b1);
  assign line_end   = tile_end && (tile_q == tiles_m1);

  always_comb begin
    emit_word = 1'b0;
    emit_close = 1'b0;
    first_read = 1'b0;
    word_done = 1'b0;
    job_pop = 1'b0;
    bank_re = '0;
    bank_raddr = '0;
    if (job_valid && room) begin
      if (close_q || !job_line) begin
        emit_close = 1'b1;
        job_pop = 1'b1;
      end else if (tile_in) begin
        if (split && !half_q) begin
          first_read = 1'b1;
        end else begin
          emit_word = 1'b1;
          word_done = 1'b1;
        end
        if (word_done && line_end && (!job.rec.close || seg_full)) begin
          job_pop = 1'b1;
        end
      end
    end

    // bank reads: the first sample, the second, or both
    if (first_read || (emit_word && !half_q)) begin
      bank_re[band_q[0]] = 1'b1;
      bank_raddr[band_q[0]] = BankAddrW'((base_q + StagePtrW'(band_q)) >> 1);
    end
    if (emit_word && !(same_beat && !half_q)) begin
      bank_re[band1[0]] = 1'b1;
      bank_raddr[band1[0]] = BankAddrW'((base_q + StagePtrW'(band1)) >> 1);
    end
  end

  assign freed = (word_done && tile_end) ? tile_beats : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      tile_q  <= '0;
      pix_q   <= '0;
      band_q  <= '0;
      half_q  <= 1'b0;
      close_q <= 1'b0;
      lines_q <= '0;
    end else begin
      if (emit_close || (word_done && line_end && seg_full)) begin
        lines_q[job.ctx[IdxW-1:0]] <= '0;
      end else if (word_done && line_end) begin
        lines_q[job.ctx[IdxW-1:0]] <= lines_q[job.ctx[IdxW-1:0]] + 1'b1;
      end
      if (first_read) begin
        half_q <= 1'b1;
      end
      if (emit_close) begin
        close_q <= 1'b0;
      end
      if (word_done) begin
        half_q <= 1'b0;
        if (tile_end) begin
          base_q <= base_q + tile_beats;
          pix_q  <= '0;
          band_q <= '0;
          if (line_end) begin
            tile_q  <= '0;
            close_q <= job.rec.close && !seg_full;
          end else begin
            tile_q <= tile_q + 1'b1;
          end
        end else if (nb == BandCntW'(1)) begin
          pix_q <= pix_q + 4'd2;
        end else if (band_plus2 < nb) begin
          band_q <= band_plus2[BandW-1:0];
        end else if (band_plus2 == nb) begin
          pix_q  <= pix_q + 1'b1;
          band_q <= '0;
        end else begin
          pix_q  <= pix_q + 1'b1;
          band_q <= BandW'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: lane select and fill, then the BIL FIFO
  // ---------------------------------------------------------------------------

  logic s1_word_q, s1_close_q, s1_first_q, s1_half_q;
  logic [IdxW-1:0] s1_ctx_q;
  logic [1:0] s1_bank_q;
  logic [1:0][3:0] s1_pix_q;
  logic [1:0] s1_fill_q;

  // a position the stopped line never reached is fill
  function automatic logic is_fill(input logic stopped, input logic [BandW-1:0] stop_band,
                                   input logic [ColW-1:0] stop_col, input logic [TileW-1:0] tile,
                                   input logic [3:0] pix, input logic [BandW-1:0] band);
    logic [ColW-1:0] col;
    col = {tile, pix};
    is_fill = stopped && ((band > stop_band) || ((band == stop_band) && (col >= stop_col)));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_word_q  <= 1'b0;
      s1_close_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_half_q  <= 1'b0;
      s1_ctx_q   <= '0;
      s1_bank_q  <= '0;
      s1_pix_q   <= '0;
      s1_fill_q  <= '0;
    end else begin
      s1_word_q <= emit_word;
      s1_close_q <= emit_close;
      s1_first_q <= first_read;
      s1_half_q <= half_q;
      s1_ctx_q <= job.ctx[IdxW-1:0];
      s1_bank_q <= {band1[0], band_q[0]};
      s1_pix_q <= {pix1, pix_q};
      s1_fill_q <= {
        is_fill(job.rec.stopped, job.rec.stop_band, job.rec.stop_col, tile_q, pix1, band1),
        is_fill(job.rec.stopped, job.rec.stop_band, job.rec.stop_col, tile_q, pix_q, band_q)
      };
    end
  end

  logic [SampleW-1:0] smp0, smp1, lane0, lane1;

  assign lane0 = bank_rdata[s1_bank_q[0]][s1_pix_q[0]*SampleW+:SampleW];
  assign lane1 = bank_rdata[s1_bank_q[1]][s1_pix_q[1]*SampleW+:SampleW];
  assign smp0  = s1_fill_q[0] ? FillSample : lane0;
  assign smp1  = s1_fill_q[1] ? FillSample : lane1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_smp_q <= '0;
    end else if (s1_first_q) begin
      half_smp_q <= smp0;
    end
  end

  in_entry_t word;

  always_comb begin
    word = '0;
    if (s1_close_q) begin
      word.pre_close = 1'b1;
    end else begin
      word.has_data = 1'b1;
      word.data = {smp1, s1_half_q ? half_smp_q : smp0};
    end
  end

  // registered, so the word's select and fill logic does not reach the FIFOs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= '0;
      out_o <= '0;
    end else begin
      out_valid_o <= '0;
      out_valid_o[s1_ctx_q] <= s1_word_q || s1_close_q;
      out_o <= word;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot release and unit counts
  // ---------------------------------------------------------------------------

  // A line position is released once the last beat of its reads has arrived,
  // so the writer can refill it while the line is still being sent on.
  logic [StagePtrW-1:0] issued_q, landed_q;
  logic rel_valid, rel_pop, rel_in_ready;
  release_t rel_in, rel_head;

  // The compare works on a registered copy of the arrival count, to keep its
  // gates off the path from arrived_q to the bank read enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      landed_q <= '0;
    end else begin
      landed_q <= arrived_q;
      if (req_fire) begin
        issued_q <= issued_q + StagePtrW'(BurstBeats);
      end
    end
  end

  assign rel_in = '{ctx: req_ctx_q, end_ptr: issued_q + StagePtrW'(BurstBeats)};

  // every entry belongs to a job not yet sent on
  ith_fifo #(
      .Width($bits(release_t)),
      .Depth(StageJobDepth)
  ) u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire && req_last),
      .in_ready_o (rel_in_ready),
      .in_data_i  (rel_in),
      .out_valid_o(rel_valid),
      .out_ready_i(rel_pop),
      .out_data_o (rel_head),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign rel_pop = rel_valid && (landed_q == rel_head.end_ptr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_ctx_o   <= '0;
    end else begin
      release_valid_o <= rel_pop;
      release_ctx_o   <= rel_head.ctx;
    end
  end

  // A unit is counted once its last word can be read from the BIL FIFO. The
  // 64th line's last word ends a column block and the segment.
  logic [UnitDelay-1:0][NumCtx-1:0][1:0] unit_q;
  logic [1:0] unit_add;

  assign unit_add = 2'(word_done && block_end) + 2'(word_done && line_end && seg_full) +
      2'(emit_close);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        unit_q[0][c] <= (job.ctx[IdxW-1:0] == IdxW'(c)) ? unit_add : 2'd0;
      end
      for (int unsigned d = 1; d < UnitDelay; d++) begin
        unit_q[d] <= unit_q[d-1];
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_unit
    assign unit_inc_o[c] = UnitIncW'(unit_q[UnitDelay-1][c]);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(reserve_bound, reserved_q <= StagePtrW'(StageRingBeats))
  `ITH_ASSERT(arrived_within_reserve, (arrived_q - base_q) <= reserved_q)
  `ITH_ASSERT(waddr_follows_arrival,
              !rd_data_valid_i || (waddr_q[arrived_q[0]] == arrived_q[BankAddrW:1]))
  `ITH_ASSERT(emit_has_job, (emit_word || emit_close || first_read) |-> job_valid)
  `ITH_ASSERT(release_push_fits, req_fire && req_last |-> rel_in_ready)
  `ITH_ASSERT(release_beats_arrived,
              rel_valid |-> ((issued_q - rel_head.end_ptr) <= (issued_q - landed_q)))
  `ITH_ASSERT(bank_reads_differ, !(first_read && emit_word))
  `ITH_ASSERT(pix_in_tile, job_valid && job_line |-> pix_q <= pix_last)
  `ITH_ASSERT(band_in_range, job_valid && job_line |-> BandCntW'(band_q) < nb)
  `ITH_ASSERT(one_output, $onehot0(out_valid_o))
  `ITH_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT_KNOWN(rd_req_valid_known, rd_req_valid_o)

endmodule
