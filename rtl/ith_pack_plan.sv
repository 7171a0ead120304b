// Portion planner of the packet writer. For each portion item we take its
// length words, place the byte range in the coded-store slot, tell the aligner
// where the range starts and how long it is, and read its beats in bursts of
// at most eight that stay inside one 256-byte block. A burst is raised only
// when the data buffer has room for all of it. The end item closes the list.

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

  typedef enum logic [2:0] {
    P_IDLE  = 3'd0,
    P_PREV  = 3'd1,
    P_START = 3'd2,
    P_BURST = 3'd3,
    P_CLOSE = 3'd4
  } plan_state_e;

  plan_state_e state_q;
  logic [CwLenW-1:0] prev_q;
  logic [CwLenW-1:0] len_q;
  logic [BeatIdxW-1:0] beat_q;
  logic [BeatIdxW-1:0] beats_left_q;
  logic rd_valid_q;
  logic [OffsetW-1:0] rd_offset_q;
  logic [BeatsW-1:0] rd_beats_m1_q;
  logic [CreditW:0] reserved_q;

  logic resolution;
  assign resolution = (param_i.prog == PROG_RES);

  logic is_portion, is_end;
  assign is_portion = item_valid_i && (item_i.kind == ITEM_PORTION);
  assign is_end = item_valid_i && (item_i.kind == ITEM_END);

  // start of the range in the slot, and the beats it spans
  logic [OffsetW-1:0] offset, start;
  logic [4:0] first;
  logic [CwLenW:0] span;
  assign offset = resolution ? OffsetW'(param_i.class_offset[item_i.index]) : OffsetW'(prev_q);
  assign start  = item_i.base + offset;
  assign first  = item_i.base[4:0] + offset[4:0];
  assign span   = ((CwLenW + 1)'(first) + (CwLenW + 1)'(len_q) + (CwLenW + 1)'(31)) >> 5;

  // A length never reaches past its codeword area. It only matters when the
  // table reads back wrong (a read error), and keeps the reads of a faulty
  // context as short as a normal packet's.
  logic [ AreaW-1:0] area;
  logic [CwLenW-1:0] clamped;
  assign area = resolution ? param_i.class_area[item_i.index] : AreaW'(param_i.table_offset);
  assign clamped = (AreaW'(word_i) > area) ? CwLenW'(area) : word_i;

  // Burst to the end of the range, no longer than the alignment of its first
  // beat allows: the memory unit takes a burst only when it is aligned to its
  // length rounded up to a power of two.
  logic [3:0] block_left, run_left, burst_beats;
  assign block_left = (beat_q[2:0] == 3'd0) ? 4'd8 : beat_q[0] ? 4'd1 : beat_q[1] ? 4'd2 : 4'd4;
  assign run_left = (beats_left_q >= BeatIdxW'(8)) ? 4'd8 : 4'(beats_left_q);
  assign burst_beats = (run_left < block_left) ? run_left : block_left;

  logic raise, run_done;
  assign raise = (state_q == P_BURST) && (!rd_valid_q || rd_ready_i) &&
      (reserved_q + (CreditW + 1)'(burst_beats) - (CreditW + 1)'(data_pop_i) <= (CreditW + 1)'(DataBeats));
  assign run_done = (beats_left_q == BeatIdxW'(burst_beats));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= P_IDLE;
      prev_q <= '0;
      len_q <= '0;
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
      unique case (state_q)
        P_IDLE: begin
          if (is_end) begin
            state_q <= P_CLOSE;
          end else if (is_portion && word_valid_i) begin
            if (resolution) begin
              prev_q <= '0;
              len_q  <= clamped;
              if (word_i != '0) state_q <= P_START;
            end else begin
              prev_q  <= clamped;
              state_q <= P_PREV;
            end
          end
        end
        P_PREV: begin
          if (word_valid_i) begin
            len_q   <= clamped - prev_q;
            state_q <= (clamped > prev_q) ? P_START : P_IDLE;
          end
        end
        P_START: begin
          if (portion_ready_i) begin
            beat_q <= BeatIdxW'(start >> 5);
            beats_left_q <= BeatIdxW'(span);
            state_q <= P_BURST;
          end
        end
        P_BURST: begin
          if (raise) begin
            rd_valid_q <= 1'b1;
            rd_offset_q <= {beat_q, 5'b0};
            rd_beats_m1_q <= BeatsW'(burst_beats - 1'b1);
            beat_q <= beat_q + BeatIdxW'(burst_beats);
            beats_left_q <= beats_left_q - BeatIdxW'(burst_beats);
            if (run_done) state_q <= P_IDLE;
          end
        end
        P_CLOSE: begin
          if (portion_ready_i) state_q <= P_IDLE;
        end
        default: state_q <= P_IDLE;
      endcase
    end
  end

  // an empty portion is dropped as soon as its length is known
  assign word_ready_o = is_portion && ((state_q == P_IDLE) || (state_q == P_PREV));
  assign item_ready_o = ((state_q == P_IDLE) && is_portion && resolution && word_valid_i &&
                         word_i == '0) ||
      ((state_q == P_PREV) && word_valid_i && clamped <= prev_q) ||
      ((state_q == P_BURST) && raise && run_done) || ((state_q == P_CLOSE) && portion_ready_i);

  assign portion_valid_o = (state_q == P_START) || (state_q == P_CLOSE);
  assign portion_o.first = (state_q == P_CLOSE) ? '0 : first;
  assign portion_o.length = (state_q == P_CLOSE) ? '0 : len_q;
  assign portion_o.last = (state_q == P_CLOSE);

  assign rd_valid_o = rd_valid_q;
  assign rd_offset_o = rd_offset_q;
  assign rd_beats_m1_o = rd_beats_m1_q;

  `ITH_ASSERT_HANDSHAKE(portion, portion_valid_o, portion_ready_i, portion_o)
  `ITH_ASSERT_HANDSHAKE(rd, rd_valid_o, rd_ready_i, {rd_offset_o, rd_beats_m1_o})
  `ITH_ASSERT(credits_in_range, reserved_q <= (CreditW + 1)'(DataBeats))
  `ITH_ASSERT(burst_in_block,
              rd_valid_o |-> ({1'b0, rd_offset_o[7:5]} + {1'b0, rd_beats_m1_o}) < 4'd8)

endmodule
