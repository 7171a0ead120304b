// BIL staging writer. Words from the input FIFOs of BIL contexts are gathered
// per context into 32-byte units of one band by 16 pixels, and each unit is
// written to the line's position in the staging store as a single-beat burst.
// The positions of a context form a ring, and a line starts only while the
// reader has released a position. When a line ends (complete, or cut by a fill
// or close marker) its record goes to the reader, which reads it once the B
// responses of all its writes are back. Responses come in request order, so a
// count of answered writes per context tells when a line is written.

module ith_ingest_stage_wr
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic        [NumCtx-1:0] bil_i,
    input  geom_t       [NumCtx-1:0] geom_i,
    input  logic        [NumCtx-1:0] head_valid_i,
    output logic        [NumCtx-1:0] head_ready_o,
    input  in_entry_t   [NumCtx-1:0] head_i,
    output logic        [NumCtx-1:0] line_valid_o,
    input  logic        [NumCtx-1:0] line_ready_i,
    output stage_line_t [NumCtx-1:0] line_o,
    output logic        [NumCtx-1:0] written_o,
    input  logic                     release_valid_i,
    input  logic        [  CtxW-1:0] release_ctx_i,
    output logic                     wr_req_valid_o,
    input  logic                     wr_req_ready_i,
    output mem_req_t                 wr_req_o,
    output logic                     wr_data_valid_o,
    input  logic                     wr_data_ready_i,
    output mem_wdata_t               wr_data_o,
    input  logic                     wr_done_i,
    input  logic                     wr_err_i
);

  `include "ith_assert.svh"

  localparam int unsigned IdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned WordsPerBeat = AxiDataW / WordW;
  // Write counts wrap; a line's record is never more than the beats of the
  // lines behind it in the ring (one line of the largest geometry, or 31 lines
  // of fewer than 512 samples) older than the newest write, so half the range
  // covers it.
  localparam int unsigned SeqW = (ColW + BandW - 2 > 13) ? ColW + BandW - 2 : 13;

  typedef struct packed {
    logic [SeqW-1:0] end_seq;
    stage_line_t     rec;
  } line_entry_t;

  // ---------------------------------------------------------------------------
  // Per-context position in the line
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0][ColW-1:0] col_q;
  logic [NumCtx-1:0][BandW-1:0] band_q;
  logic [NumCtx-1:0][OffsetW-1:0] tile_q;
  logic [NumCtx-1:0][SlotW-1:0] slot_q;
  logic [NumCtx-1:0][WordsPerBeat-1:0][WordW-1:0] acc_q;
  logic [NumCtx-1:0] pre_done_q;

  // ring of line positions: position 2 k + s is line k of slot s
  logic [NumCtx-1:0][StageLinesLgW-1:0] lines_lg_q;
  logic [NumCtx-1:0][StageIndexW-1:0] index_q;
  logic [NumCtx-1:0][StageBaseW-1:0] base_q;
  logic [NumCtx-1:0][StageInUseW-1:0] in_use_q;
  logic [NumCtx-1:0] ring_room;

  logic [NumCtx-1:0] mid, pre_pending, eligible, line_room;
  logic queue_room;
  logic req_in_ready, data_in_ready, track_in_ready;

  for (genvar c = 0; c < NumCtx; c++) begin : g_state
    assign mid[c] = (col_q[c] != '0) || (band_q[c] != '0);
    assign pre_pending[c] = (head_i[c].pre_fill || head_i[c].pre_close) &&
        !(head_i[c].has_data && pre_done_q[c]);
    assign ring_room[c] = (in_use_q[c] < (StageInUseW'(2) << lines_lg_q[c]));
    assign eligible[c] = bil_i[c] && head_valid_i[c] && line_room[c] && queue_room &&
        (mid[c] || pre_pending[c] || ring_room[c]);
  end

  // the geometry only changes while the context has no line in the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_lg_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        lines_lg_q[c] <= stage_lines_lg(geom_i[c].w8_m1, geom_i[c].nb_m1);
      end
    end
  end

  assign queue_room = req_in_ready && data_in_ready && track_in_ready;

  // ---------------------------------------------------------------------------
  // Context choice, round robin per word
  // ---------------------------------------------------------------------------

  logic [IdxW-1:0] rr_q;
  logic [IdxW-1:0] pick;
  logic any;

  always_comb begin
    int unsigned idx;
    pick = rr_q;
    any  = 1'b0;
    for (int unsigned i = 1; i <= NumCtx; i++) begin
      idx = int'(rr_q) + i;
      if (idx >= NumCtx) begin
        idx = idx - NumCtx;
      end
      if (!any && eligible[idx]) begin
        any  = 1'b1;
        pick = IdxW'(idx);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One word or marker of the chosen context
  // ---------------------------------------------------------------------------

  in_entry_t head;
  logic [ColW-1:0] col;
  logic [BandW-1:0] band;
  logic [7:0] w8_m1, nb_m1;
  logic [2:0] word_index;
  logic row_last, chunk_end, band_last;
  logic [OffsetW-1:0] tile_step, tile_stride, line_base;
  logic [StageBaseW-1:0] unit_step;

  assign head = head_i[pick];
  assign col = col_q[pick];
  assign band = band_q[pick];
  assign w8_m1 = geom_i[pick].w8_m1;
  assign nb_m1 = geom_i[pick].nb_m1;
  assign word_index = col[3:1];
  assign row_last = (col[ColW-1:3] == w8_m1) && (col[2:0] == 3'd6);
  assign chunk_end = (word_index == 3'd7) || row_last;
  assign band_last = (band == nb_m1);
  // a line's tile is NBB units of 256 bytes, and the tiles of the slot's NL
  // lines follow one another, so tile t of line k is at (t NL + k) NBB units
  assign unit_step = StageBaseW'(nb_m1[7:3]) + 1'b1;
  assign tile_step = OffsetW'({unit_step, 8'h00});
  assign tile_stride = tile_step << lines_lg_q[pick];
  assign line_base = OffsetW'({base_q[pick], 8'h00});

  logic pop, pre_take, word_take, beat_push, line_push, line_end;
  logic [3:0] beat_words;
  stage_line_t line_rec;
  logic [WordsPerBeat-1:0][WordW-1:0] beat_data;
  logic [AxiStrbW-1:0] beat_strb;

  always_comb begin
    pop = 1'b0;
    pre_take = 1'b0;
    word_take = 1'b0;
    beat_push = 1'b0;
    line_push = 1'b0;
    line_end = 1'b0;
    beat_words = '0;
    line_rec = '0;
    line_rec.slot = slot_q[pick];
    line_rec.base = base_q[pick];
    beat_data = acc_q[pick];

    if (any) begin
      if (pre_pending[pick]) begin
        // a fill or close marker stops the line where it stands
        pre_take = 1'b1;
        pop = !head.has_data;
        if (mid[pick]) begin
          beat_push = (word_index != '0);
          beat_words = {1'b0, word_index};
          line_push = 1'b1;
          line_end = 1'b1;
          line_rec.line = 1'b1;
          line_rec.stopped = 1'b1;
          line_rec.stop_band = band;
          line_rec.stop_col = col;
          line_rec.close = head.pre_close;
        end else if (head.pre_close) begin
          line_push = 1'b1;
          line_rec.close = 1'b1;
        end
      end else begin
        pop = 1'b1;
        word_take = 1'b1;
        beat_data[word_index] = head.data;
        if (chunk_end) begin
          beat_push  = 1'b1;
          beat_words = {1'b0, word_index} + 4'd1;
          if (row_last && band_last) begin
            line_push = 1'b1;
            line_end = 1'b1;
            line_rec.line = 1'b1;
          end
        end
      end
    end

    for (int unsigned i = 0; i < WordsPerBeat; i++) begin
      beat_strb[i*4+:4] = (4'(i) < beat_words) ? 4'hF : 4'h0;
    end
  end

  // the line that starts takes the next position, or position 0 in an empty ring
  logic line_start, ring_empty, wrap;
  logic [SlotW-1:0] start_slot;
  logic [StageBaseW-1:0] start_base;

  assign line_start = any && word_take && !mid[pick];
  assign ring_empty = (in_use_q[pick] == '0);
  assign start_slot = ring_empty ? '0 : slot_q[pick];
  assign start_base = ring_empty ? '0 : base_q[pick];
  assign wrap = (slot_q[pick] == SlotW'(1)) &&
      ({1'b0, index_q[pick]} >= ((StageIndexW + 1)'(1) << lines_lg_q[pick]) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= IdxW'(NumCtx - 1);
      col_q <= '0;
      band_q <= '0;
      tile_q <= '0;
      slot_q <= '0;
      index_q <= '0;
      base_q <= '0;
      pre_done_q <= '0;
    end else if (any) begin
      rr_q <= pick;
      if (pre_take) begin
        pre_done_q[pick] <= head.has_data;
      end else begin
        pre_done_q[pick] <= 1'b0;
      end
      if (line_end) begin
        col_q[pick]  <= '0;
        band_q[pick] <= '0;
        slot_q[pick] <= slot_q[pick] + 1'b1;
        if (wrap) begin
          index_q[pick] <= '0;
          base_q[pick]  <= '0;
          tile_q[pick]  <= '0;
        end else if (slot_q[pick] == SlotW'(1)) begin
          index_q[pick] <= index_q[pick] + 1'b1;
          base_q[pick]  <= base_q[pick] + unit_step;
          tile_q[pick]  <= line_base + tile_step;
        end else begin
          tile_q[pick] <= line_base;
        end
      end else if (word_take) begin
        if (line_start) begin
          slot_q[pick] <= start_slot;
          if (ring_empty) begin
            index_q[pick] <= '0;
            base_q[pick]  <= '0;
          end
        end
        if (row_last) begin
          col_q[pick]  <= '0;
          band_q[pick] <= band + 1'b1;
          tile_q[pick] <= OffsetW'({start_base, 8'h00});
        end else begin
          col_q[pick] <= col + ColW'(2);
          if (chunk_end) begin
            tile_q[pick] <= tile_q[pick] + tile_stride;
          end else if (line_start) begin
            tile_q[pick] <= OffsetW'({start_base, 8'h00});
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (any && word_take) begin
      acc_q[pick][word_index] <= head.data;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ready
    assign head_ready_o[c] = any && pop && (pick == IdxW'(c));
  end

  // ---------------------------------------------------------------------------
  // Line records to the reader
  // ---------------------------------------------------------------------------

  // Each record carries the context's write count after its line's last beat;
  // the line is written once as many writes of the context are answered.
  logic [NumCtx-1:0][SeqW-1:0] issued_q, answered_q;
  line_entry_t line_in;
  line_entry_t [NumCtx-1:0] line_head;

  assign line_in = '{end_seq: issued_q[pick] + SeqW'(beat_push), rec: line_rec};

  for (genvar c = 0; c < NumCtx; c++) begin : g_line
    ith_fifo #(
        .Width($bits(line_entry_t)),
        .Depth(StageLineDepth)
    ) u_line (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (line_push && (pick == IdxW'(c))),
        .in_ready_o (line_room[c]),
        .in_data_i  (line_in),
        .out_valid_o(line_valid_o[c]),
        .out_ready_i(line_ready_i[c]),
        .out_data_o (line_head[c]),
        // verilator lint_off PINCONNECTEMPTY
        // fill level unused, the ready output is enough
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );
    assign line_o[c] = line_head[c].rec;
  end

  // ---------------------------------------------------------------------------
  // Write requests and data, one beat each
  // ---------------------------------------------------------------------------

  mem_req_t   beat_req;
  mem_wdata_t beat_wdata;

  assign beat_req = '{
          ctx: CtxW'(pick),
          store: STORE_STAGE,
          slot: slot_q[pick],
          offset: tile_q[pick] + OffsetW'({band, 5'd0}),
          beats_m1: '0
      };
  assign beat_wdata = '{data: beat_data, strb: beat_strb, last: 1'b1};

  ith_fifo #(
      .Width($bits(mem_req_t)),
      .Depth(StageWriteDepth)
  ) u_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (req_in_ready),
      .in_data_i  (beat_req),
      .out_valid_o(wr_req_valid_o),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (wr_req_o),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  ith_fifo #(
      .Width($bits(mem_wdata_t)),
      .Depth(StageWriteDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (data_in_ready),
      .in_data_i  (beat_wdata),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (wr_data_o),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Answered writes and ring occupancy per context; completions come back in
  // request order
  // ---------------------------------------------------------------------------

  logic track_valid;
  logic [CtxW-1:0] track_head;

  ith_fifo #(
      .Width(CtxW),
      .Depth(StageTrackDepth)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (track_in_ready),
      .in_data_i  (CtxW'(pick)),
      .out_valid_o(track_valid),
      .out_ready_i(wr_done_i),
      .out_data_o (track_head),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A refused or failed write halts the context through mem's error event, so
  // the completion is counted like any other.
  logic unused_err;
  assign unused_err = wr_err_i;

  logic [NumCtx-1:0] written_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ring
    logic add, sub, start, free, head_pop;
    logic [SeqW-1:0] head_lag, issued_lag;
    assign add = beat_push && (pick == IdxW'(c));
    assign sub = wr_done_i && (track_head == CtxW'(c));
    assign start = line_start && (pick == IdxW'(c));
    assign free = release_valid_i && (release_ctx_i == CtxW'(c));
    assign head_pop = line_valid_o[c] && line_ready_i[c];
    // answered minus the record's count, negative while writes are due
    assign head_lag = answered_q[c] - line_head[c].end_seq;
    assign issued_lag = issued_q[c] - line_head[c].end_seq;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q[c]   <= '0;
        answered_q[c] <= '0;
        in_use_q[c]   <= '0;
        written_q[c]  <= 1'b0;
      end else begin
        issued_q[c]   <= issued_q[c] + SeqW'(add);
        answered_q[c] <= answered_q[c] + SeqW'(sub);
        in_use_q[c]   <= in_use_q[c] + StageInUseW'(start) - StageInUseW'(free);
        // cleared for the clock after a pop, so the next record is judged on its own
        written_q[c]  <= line_valid_o[c] && !head_pop && !head_lag[SeqW-1];
      end
    end

    assign written_o[c] = written_q[c];

    `ITH_ASSERT(answered_within_issued, sub |-> (answered_q[c] != issued_q[c]))
    `ITH_ASSERT(start_with_room, start |-> ring_room[c])
    `ITH_ASSERT(release_of_used_line, free |-> (in_use_q[c] != '0))
    `ITH_ASSERT(record_within_range, line_valid_o[c] |-> !issued_lag[SeqW-1])
    `ITH_ASSERT(written_has_answers, written_o[c] && line_o[c].line |-> !head_lag[SeqW-1])
    `ITH_ASSERT(
        index_in_ring,
        (in_use_q[c] != '0) |-> {1'b0, index_q[c]} < ((StageIndexW + 1)'(1) << lines_lg_q[c]))
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(done_has_write, wr_done_i |-> track_valid)
  `ITH_ASSERT(push_fits, beat_push |-> (req_in_ready && data_in_ready && track_in_ready))
  `ITH_ASSERT(line_push_fits, line_push |-> line_room[pick])
  `ITH_ASSERT(only_bil_taken, (head_ready_o & ~bil_i) == '0)
  `ITH_ASSERT(pop_has_head, (head_ready_o & ~head_valid_i) == '0)
  `ITH_ASSERT(fill_inside_line, any && pre_take && head.pre_fill |-> mid[pick])
  `ITH_ASSERT(band_in_range, any && word_take |-> band <= nb_m1)
  `ITH_ASSERT_HANDSHAKE(wr_req_hs, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data_hs, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `ITH_ASSERT_KNOWN(wr_req_valid_known, wr_req_valid_o)
  `ITH_ASSERT_KNOWN(wr_data_valid_known, wr_data_valid_o)

endmodule
