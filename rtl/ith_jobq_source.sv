// Memory source of the job queues. One issuer, shared by the queues, reads
// each running job's cube through the input window in bursts aligned to
// their size, and only with room for the whole burst in the context's word
// FIFO. Each context then has its own serializer that cuts the 256-bit words
// into sensor beats with start of line and segment in tuser, so every port
// can take a beat a clock. The first beat of a segment waits until the port
// can open a segment, so a fed beat is never dropped. A word read with an
// error stops the feed of its job: the context halts on that error anyway,
// and the port should not see made-up samples before it does.

module ith_jobq_source
  import ith_pkg::*;
  import ith_jobq_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic     [  NumCtx-1:0]            start_i,
    input  stream_t                            stream_i,
    input  logic     [  NumCtx-1:0]            run_i,
    input  logic     [  NumCtx-1:0]            slot_avail_i,
    input  logic     [  NumCtx-1:0]            open_room_i,
    output logic     [  NumCtx-1:0]            tvalid_o,
    input  logic     [  NumCtx-1:0]            tready_i,
    output logic     [  NumCtx-1:0][WordW-1:0] tdata_o,
    output logic     [  NumCtx-1:0][      1:0] tuser_o,
    output logic     [  NumCtx-1:0]            close_o,
    output logic     [  NumCtx-1:0]            done_o,
    output logic     [  NumCtx-1:0]            idle_o,
    output logic                               req_valid_o,
    input  logic                               req_ready_i,
    output mem_req_t                           req_o,
    input  logic     [  NumCtx-1:0]            push_i,
    input  logic     [AxiDataW-1:0]            push_data_i,
    input  logic                               push_err_i
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned WordBeats = AxiDataW / WordW;
  localparam int unsigned WordBeatW = $clog2(WordBeats);

  // ---------------------------------------------------------------------------
  // Read issue: pick a context, size its burst, hold the request
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0][OffsetW-1:0] read_offset_q;
  logic [NumCtx-1:0][CubeWordW-1:0] words_left_q;
  logic [NumCtx-1:0][HeldW-1:0] held_q;
  logic [NumCtx-1:0] reading_q;
  logic [NumCtx-1:0] pop;
  logic [NumCtx-1:0] eligible;

  logic pick_valid_q;
  logic [CtxIdxW-1:0] pick_ctx_q;
  logic [CtxIdxW-1:0] pointer_q;
  logic req_valid_q;
  mem_req_t req_q;

  logic issue_free;
  logic pick_found;
  logic [CtxIdxW-1:0] pick_ctx;

  for (genvar c = 0; c < NumCtx; c++) begin : g_eligible
    assign eligible[c] = reading_q[c] && run_i[c] && (words_left_q[c] != '0) &&
        (held_q[c] <= HeldW'(StreamDepth - BurstBeats));
  end

  // one request in flight in the issuer: a burst of up to 8 words every three
  // cycles is far above the rate of the ports together
  assign issue_free = !pick_valid_q && !req_valid_q;

  always_comb begin
    pick_found = 1'b0;
    pick_ctx   = '0;
    for (int unsigned k = 0; k < NumCtx; k++) begin
      int unsigned index;
      index = 32'(pointer_q) + k;
      if (index >= NumCtx) index = index - NumCtx;
      if (!pick_found && eligible[index]) begin
        pick_found = 1'b1;
        pick_ctx   = CtxIdxW'(index);
      end
    end
  end

  // burst: the largest power of two that the offset is aligned to and that
  // the words left can fill, at most 8 beats
  logic [2:0] block_word;
  logic [CubeWordW-1:0] words_left;
  logic [3:0] by_align;
  logic [3:0] by_left;
  logic [3:0] burst;

  assign block_word = read_offset_q[pick_ctx_q][7:5];
  assign words_left = words_left_q[pick_ctx_q];

  always_comb begin
    if (block_word[0]) by_align = 4'd1;
    else if (block_word[1]) by_align = 4'd2;
    else if (block_word[2]) by_align = 4'd4;
    else by_align = 4'd8;
    if (words_left >= CubeWordW'(8)) by_left = 4'd8;
    else if (words_left >= CubeWordW'(4)) by_left = 4'd4;
    else if (words_left >= CubeWordW'(2)) by_left = 4'd2;
    else by_left = 4'd1;
    burst = (by_align < by_left) ? by_align : by_left;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_ctx_q <= '0;
      pointer_q <= '0;
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      pick_valid_q <= issue_free && pick_found;
      if (issue_free && pick_found) begin
        pick_ctx_q <= pick_ctx;
        pointer_q  <= (32'(pick_ctx) == NumCtx - 1) ? '0 : pick_ctx + 1'b1;
      end
      if (req_valid_q && req_ready_i) begin
        req_valid_q <= 1'b0;
      end else if (pick_valid_q && run_i[pick_ctx_q] && reading_q[pick_ctx_q]) begin
        req_valid_q <= 1'b1;
        req_q <= '{
            ctx: CtxW'(pick_ctx_q),
            store: STORE_INPUT,
            slot: '0,
            offset: read_offset_q[pick_ctx_q],
            beats_m1: BeatsW'(burst - 4'd1)
        };
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // per-context read state
  for (genvar c = 0; c < NumCtx; c++) begin : g_read
    logic issued;
    assign issued = pick_valid_q && (32'(pick_ctx_q) == c) && run_i[c] && reading_q[c] &&
        !(req_valid_q && !req_ready_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_offset_q[c] <= '0;
        words_left_q[c] <= '0;
        held_q[c] <= '0;
        reading_q[c] <= 1'b0;
      end else begin
        if (start_i[c]) begin
          read_offset_q[c] <= stream_i.offset;
          words_left_q[c] <= stream_i.words;
          reading_q[c] <= 1'b1;
        end else if (!run_i[c]) begin
          // abort, halt or disable: no further reads
          words_left_q[c] <= '0;
          reading_q[c] <= 1'b0;
        end else if (issued) begin
          read_offset_q[c] <= read_offset_q[c] + OffsetW'({burst, 5'd0});
          words_left_q[c]  <= words_left_q[c] - CubeWordW'(burst);
          if (words_left_q[c] == CubeWordW'(burst)) reading_q[c] <= 1'b0;
        end
        held_q[c] <= held_q[c] + (issued ? HeldW'(burst) : '0) - HeldW'(pop[c]);
      end
    end

    `ITH_ASSERT(held_bound, held_q[c] <= HeldW'(StreamDepth))
    `ITH_ASSERT(held_no_underflow, pop[c] |-> held_q[c] != '0)
    `ITH_ASSERT(start_when_idle, start_i[c] |-> idle_o[c])
  end

  // ---------------------------------------------------------------------------
  // Word FIFOs and serializers
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NumCtx; c++) begin : g_serial
    logic in_ready;
    logic word_valid;
    logic word_err;
    logic [AxiDataW-1:0] word;

    ith_fifo_ram #(
        .Width(AxiDataW + 1),
        .Depth(StreamDepth)
    ) u_words (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_i[c]),
        .in_ready_o (in_ready),
        .in_data_i  ({push_err_i, push_data_i}),
        .out_valid_o(word_valid),
        .out_ready_i(pop[c]),
        .out_data_o ({word_err, word}),
        // verilator lint_off PINCONNECTEMPTY
        // the held count covers the words in flight as well
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );

    logic streaming_q;
    logic close_q;
    logic done_q;
    logic partial_q;
    logic [WordBeatW-1:0] beat_q;
    logic [LineBeatW-1:0] line_beat_q;
    logic [LineBeatW-1:0] line_last_q;
    logic [LineW-1:0] seg_line_q;
    logic [LinesW-1:0] lines_left_q;

    logic first_of_line;
    logic first_of_seg;
    logic may_open;
    logic fire;
    logic line_end;
    logic job_end;

    assign first_of_line = (line_beat_q == '0);
    assign first_of_seg = first_of_line && (seg_line_q == '0);
    assign may_open = slot_avail_i[c] && open_room_i[c];
    assign tvalid_o[c] = streaming_q && run_i[c] && word_valid && !word_err &&
        (!first_of_seg || may_open);
    assign tdata_o[c] = word[32'(beat_q)*WordW+:WordW];
    assign tuser_o[c] = {first_of_seg, first_of_line};
    assign fire = tvalid_o[c] && tready_i[c];
    assign line_end = (line_beat_q == line_last_q);
    assign job_end = line_end && (lines_left_q == LinesW'(1));

    // words of a stopped job are dropped as they come
    assign pop[c] = word_valid &&
        ((fire && ((beat_q == WordBeatW'(WordBeats - 1)) || job_end)) || !run_i[c] || !streaming_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        streaming_q <= 1'b0;
        close_q <= 1'b0;
        done_q <= 1'b0;
        partial_q <= 1'b0;
        beat_q <= '0;
        line_beat_q <= '0;
        line_last_q <= '0;
        seg_line_q <= '0;
        lines_left_q <= '0;
      end else begin
        close_q <= 1'b0;
        if (start_i[c]) begin
          streaming_q <= 1'b1;
          done_q <= 1'b0;
          partial_q <= (stream_i.lines[LineW-1:0] != '0);
          beat_q <= '0;
          line_beat_q <= '0;
          line_last_q <= stream_i.line_beats - LineBeatW'(1);
          seg_line_q <= '0;
          lines_left_q <= stream_i.lines;
        end else if (!run_i[c]) begin
          streaming_q <= 1'b0;
        end else if (fire) begin
          beat_q <= beat_q + 1'b1;
          line_beat_q <= line_end ? '0 : line_beat_q + 1'b1;
          if (line_end) begin
            seg_line_q   <= seg_line_q + 1'b1;
            lines_left_q <= lines_left_q - 1'b1;
          end
          if (job_end) begin
            // the close goes a clock after the last beat, so the port sees it
            // once the line is complete
            streaming_q <= 1'b0;
            close_q <= partial_q;
            done_q <= 1'b1;
          end
        end
      end
    end

    assign close_o[c] = close_q;
    assign done_o[c] = done_q && !close_q;
    assign idle_o[c] = (held_q[c] == '0) && !(pick_valid_q && (32'(pick_ctx_q) == c)) &&
        !(req_valid_q && (32'(req_q.ctx) == c));

    `ITH_ASSERT(push_fits, push_i[c] |-> in_ready)
    `ITH_ASSERT(push_reserved, push_i[c] |-> held_q[c] != '0)
    // a beat is held until taken, unless the job stops
    `ITH_ASSERT(beat_hold, tvalid_o[c] && !tready_i[c] |=> tvalid_o[c] || !run_i[c])
    `ITH_ASSERT(
        beat_stable,
        tvalid_o[c] && !tready_i[c] |=> !tvalid_o[c] || $stable(tdata_o[c]) && $stable(tuser_o[c]))
    `ITH_ASSERT(sos_has_room, tvalid_o[c] && tuser_o[c][1] |-> may_open)
  end

  `ITH_ASSERT_INIT(num_ctx_range, NumCtx >= 1 && NumCtx <= MaxCtx)
  `ITH_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `ITH_ASSERT(burst_aligned,
              req_valid_o |-> (req_o.offset & ((32'(req_o.beats_m1) + 1) * BeatBytes - 1)) == '0)
  `ITH_ASSERT(start_single, $onehot0(start_i))

endmodule
