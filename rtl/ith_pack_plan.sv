// Portion planner of the packet writer. For each portion item we take its
// length words and place the byte range in the coded-store slot, then tell the
// aligner where the range starts and how long it is, and read its beats in
// bursts of at most eight that stay inside one 256-byte block. The two steps
// are joined by a short queue, so a one-burst portion goes out every cycle. A
// burst is raised only when the data buffer has room for all of it. The end
// item closes the list.

module ith_pack_plan
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The planner needs the class offsets only.
    // verilator lint_off UNUSEDSIGNAL
    input job_param_t param_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic  item_valid_i,
    output logic  item_ready_o,
    // Portion items need the base and the index; the record was used by the walker.
    // verilator lint_off UNUSEDSIGNAL
    input  item_t item_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic              word_valid_i,
    output logic              word_ready_o,
    input  logic [CwLenW-1:0] word_i,

    output logic     portion_valid_o,
    input  logic     portion_ready_i,
    output portion_t portion_o,

    output logic               rd_valid_o,
    input  logic               rd_ready_i,
    output logic [OffsetW-1:0] rd_offset_o,
    output logic [ BeatsW-1:0] rd_beats_m1_o,

    input logic data_pop_i
);

  `include "ith_assert.svh"

  localparam int unsigned BeatIdxW = OffsetW - 5;
  localparam int unsigned RangeDepth = 2;

  // a byte range of the slot, or the end of the list
  typedef struct packed {
    logic               close;
    logic [OffsetW-1:0] base;
    logic [OffsetW-1:0] offset;
    logic [CwLenW-1:0]  length;
  } range_t;

  logic resolution;
  assign resolution = (param_i.prog == PROG_RES);

  logic is_portion, is_end;
  assign is_portion = item_valid_i && (item_i.kind == ITEM_PORTION);
  assign is_end = item_valid_i && (item_i.kind == ITEM_END);

  // ---------------------------------------------------------------------------
  // Lengths
  // ---------------------------------------------------------------------------

  // A length never reaches past its codeword area. It only matters when the
  // table reads back wrong (a read error), and keeps the reads of a faulty
  // context as short as a normal packet's.
  logic [ AreaW-1:0] area;
  logic [CwLenW-1:0] clamped;
  assign area = resolution ? param_i.class_area[item_i.index] : AreaW'(param_i.table_offset);
  assign clamped = (AreaW'(word_i) > area) ? CwLenW'(area) : word_i;

  // a layer portion takes the previous layer's length first
  logic second_q;
  logic [CwLenW-1:0] prev_q;
  logic range_ready, range_push;
  range_t range_in;
  logic final_word, nonempty;

  assign final_word = is_portion && word_valid_i && (resolution || second_q);
  assign nonempty = resolution ? (word_i != '0) : (clamped > prev_q);

  // every word is taken at once, except the last of a portion, which waits
  // for room in the queue
  assign word_ready_o = is_portion && word_valid_i && (!final_word || range_ready);
  assign item_ready_o = (final_word && range_ready) || (is_end && range_ready);
  assign range_push = (final_word && nonempty && range_ready) || (is_end && range_ready);

  always_comb begin
    range_in = '0;
    range_in.close = is_end;
    range_in.base = item_i.base;
    range_in.offset = resolution ? OffsetW'(param_i.class_offset[item_i.index]) : OffsetW'(prev_q);
    range_in.length = resolution ? clamped : clamped - prev_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      prev_q   <= '0;
    end else if (is_portion && word_valid_i && !resolution) begin
      if (!second_q) begin
        second_q <= 1'b1;
        prev_q   <= clamped;
      end else if (range_ready) begin
        second_q <= 1'b0;
      end
    end
  end

  logic range_valid, range_pop;
  range_t range;
  logic [$clog2(RangeDepth+1)-1:0] range_count;

  ith_fifo #(
      .Width($bits(range_t)),
      .Depth(RangeDepth)
  ) u_ranges (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (range_push),
      .in_ready_o (range_ready),
      .in_data_i  (range_in),
      .out_valid_o(range_valid),
      .out_ready_i(range_pop),
      .out_data_o (range),
      .count_o    (range_count)
  );

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------

  // start of the range in the slot, and the beats it spans
  logic [OffsetW-1:0] start;
  logic [4:0] first;
  logic [CwLenW:0] span;
  assign start = range.base + range.offset;
  assign first = range.base[4:0] + range.offset[4:0];
  assign span  = ((CwLenW + 1)'(first) + (CwLenW + 1)'(range.length) + (CwLenW + 1)'(31)) >> 5;

  logic active_q;
  logic announced_q;
  logic close_q;
  logic [4:0] first_q;
  logic [CwLenW-1:0] length_q;
  logic [BeatIdxW-1:0] beat_q;
  logic [BeatIdxW-1:0] beats_left_q;
  logic rd_valid_q;
  logic [OffsetW-1:0] rd_offset_q;
  logic [BeatsW-1:0] rd_beats_m1_q;
  logic [CreditW:0] reserved_q;

  // Burst to the end of the range, no longer than the alignment of its first
  // beat allows: the memory unit takes a burst only when it is aligned to its
  // length rounded up to a power of two.
  logic [3:0] block_left, run_left, burst_beats;
  assign block_left = (beat_q[2:0] == 3'd0) ? 4'd8 : beat_q[0] ? 4'd1 : beat_q[1] ? 4'd2 : 4'd4;
  assign run_left = (beats_left_q >= BeatIdxW'(8)) ? 4'd8 : 4'(beats_left_q);
  assign burst_beats = (run_left < block_left) ? run_left : block_left;

  logic raise, announce, finish;
  assign raise = active_q && (beats_left_q != '0) && (!rd_valid_q || rd_ready_i) &&
      (reserved_q + (CreditW + 1)'(burst_beats) - (CreditW + 1)'(data_pop_i) <= (CreditW + 1)'(DataBeats));
  assign announce = active_q && !announced_q && portion_ready_i;
  assign finish = active_q && (announced_q || announce) &&
      ((beats_left_q == '0) || (raise && beats_left_q == BeatIdxW'(burst_beats)));
  assign range_pop = range_valid && (!active_q || finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      announced_q <= 1'b0;
      close_q <= 1'b0;
      first_q <= '0;
      length_q <= '0;
      beat_q <= '0;
      beats_left_q <= '0;
      rd_valid_q <= 1'b0;
      rd_offset_q <= '0;
      rd_beats_m1_q <= '0;
      reserved_q <= '0;
    end else begin
      if (rd_valid_q && rd_ready_i) rd_valid_q <= 1'b0;
      reserved_q <= reserved_q + (raise ? (CreditW + 1)'(burst_beats) : '0) -
          (CreditW + 1)'(data_pop_i);
      if (announce) announced_q <= 1'b1;
      if (raise) begin
        rd_valid_q <= 1'b1;
        rd_offset_q <= {beat_q, 5'b0};
        rd_beats_m1_q <= BeatsW'(burst_beats - 1'b1);
        beat_q <= beat_q + BeatIdxW'(burst_beats);
        beats_left_q <= beats_left_q - BeatIdxW'(burst_beats);
      end
      if (finish) active_q <= 1'b0;
      if (range_pop) begin
        active_q <= 1'b1;
        announced_q <= 1'b0;
        close_q <= range.close;
        first_q <= range.close ? '0 : first;
        length_q <= range.close ? '0 : range.length;
        beat_q <= BeatIdxW'(start >> 5);
        beats_left_q <= range.close ? '0 : BeatIdxW'(span);
      end
    end
  end

  assign portion_valid_o = active_q && !announced_q;
  assign portion_o.first = first_q;
  assign portion_o.length = AreaW'(length_q);
  assign portion_o.last = close_q;

  assign rd_valid_o = rd_valid_q;
  assign rd_offset_o = rd_offset_q;
  assign rd_beats_m1_o = rd_beats_m1_q;

  logic unused;
  assign unused = ^range_count;

  `ITH_ASSERT_HANDSHAKE(portion, portion_valid_o, portion_ready_i, portion_o)
  `ITH_ASSERT_HANDSHAKE(rd, rd_valid_o, rd_ready_i, {rd_offset_o, rd_beats_m1_o})
  `ITH_ASSERT(credits_in_range, reserved_q <= (CreditW + 1)'(DataBeats))
  `ITH_ASSERT(burst_in_block,
              rd_valid_o |-> ({1'b0, rd_offset_o[7:5]} + {1'b0, rd_beats_m1_o}) < 4'd8)
  `ITH_ASSERT(range_not_empty, range_push && !range_in.close |-> range_in.length != '0)
  `ITH_ASSERT(words_only_for_portions, word_ready_o |-> is_portion)

endmodule
