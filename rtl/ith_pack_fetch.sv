// Length-table reader of the packet writer. Each request names a run of words
// of one group's length table; we read the beats that hold it, at most eight
// to a burst and never across a 256-byte block, and hand the words out one per
// cycle in request order. Words known in advance need no read. A burst is raised
// only when the beat buffer has room for it.

module ith_pack_fetch
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  fetch_req_t req_i,

    output logic               rd_valid_o,
    input  logic               rd_ready_i,
    output logic [OffsetW-1:0] rd_offset_o,
    output logic [ BeatsW-1:0] rd_beats_m1_o,

    input logic                beat_valid_i,
    input logic [AxiDataW-1:0] beat_i,

    output logic              word_valid_o,
    input  logic              word_ready_i,
    output logic [CwLenW-1:0] word_o
);

  `include "ith_assert.svh"

  localparam int unsigned PlanDepth = LenBeats;
  localparam int unsigned BeatIdxW = OffsetW - 5;

  typedef struct packed {
    logic              literal;
    logic [CwLenW-1:0] value;
    logic [2:0]        word;
    logic [ClassW-1:0] count_m1;
  } plan_t;

  // burst issue
  logic issuing_q;
  logic [BeatIdxW-1:0] beat_q;
  logic [2:0] beats_left_q;
  logic rd_valid_q;
  logic [OffsetW-1:0] rd_offset_q;
  logic [BeatsW-1:0] rd_beats_m1_q;
  logic [CreditW:0] reserved_q;

  logic plan_in_ready, plan_valid, plan_pop;
  plan_t plan_in, plan_head;
  logic [$clog2(PlanDepth+1)-1:0] plan_count;

  ith_fifo #(
      .Width($bits(plan_t)),
      .Depth(PlanDepth)
  ) u_plan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i && req_ready_o),
      .in_ready_o (plan_in_ready),
      .in_data_i  (plan_in),
      .out_valid_o(plan_valid),
      .out_ready_i(plan_pop),
      .out_data_o (plan_head),
      .count_o    (plan_count)
  );

  assign plan_in.literal = req_i.literal;
  assign plan_in.value = req_i.value;
  assign plan_in.word = req_i.first[2:0];
  assign plan_in.count_m1 = req_i.count_m1;
  assign req_ready_o = !issuing_q && plan_in_ready;

  // beats of the run: the table offset is a multiple of 64
  // a run of at most 24 words spans at most four beats
  logic [BeatIdxW-1:0] first_beat;
  logic [ChunkW-1:0] last_word;
  logic [2:0] run_beats;
  assign last_word  = req_i.first + ChunkW'(req_i.count_m1);
  assign first_beat = BeatIdxW'(req_i.table_offset >> 5) + BeatIdxW'(req_i.first >> 3);
  assign run_beats  = 3'((last_word >> 3) - (req_i.first >> 3)) + 3'd1;

  // A burst must start on a multiple of its length rounded up to a power of
  // two, so it runs to the end of the run or of the largest aligned block that
  // starts at this beat, whichever comes first.
  logic [3:0] align_left, run_left, burst_beats;
  always_comb begin
    unique casez (beat_q[2:0])
      3'b??1:  align_left = 4'd1;
      3'b?10:  align_left = 4'd2;
      3'b100:  align_left = 4'd4;
      default: align_left = 4'd8;
    endcase
  end
  assign run_left    = {1'b0, beats_left_q};
  assign burst_beats = (run_left < align_left) ? run_left : align_left;

  logic beat_pop;
  logic raise;
  assign raise = issuing_q && (!rd_valid_q || rd_ready_i) &&
      (reserved_q + (CreditW + 1)'(burst_beats) - (CreditW + 1)'(beat_pop) <= (CreditW + 1)'(LenBeats));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      beat_q <= '0;
      beats_left_q <= '0;
      rd_valid_q <= 1'b0;
      rd_offset_q <= '0;
      rd_beats_m1_q <= '0;
      reserved_q <= '0;
    end else begin
      if (rd_valid_q && rd_ready_i) rd_valid_q <= 1'b0;
      if (req_valid_i && req_ready_o && !req_i.literal) begin
        issuing_q <= 1'b1;
        beat_q <= first_beat;
        beats_left_q <= run_beats;
      end
      if (raise) begin
        rd_valid_q <= 1'b1;
        rd_offset_q <= {beat_q, 5'b0};
        rd_beats_m1_q <= BeatsW'(burst_beats - 1'b1);
        beat_q <= beat_q + BeatIdxW'(burst_beats);
        beats_left_q <= beats_left_q - 3'(burst_beats);
        if (run_left == burst_beats) issuing_q <= 1'b0;
      end
      reserved_q <= reserved_q + (raise ? (CreditW + 1)'(burst_beats) : '0) - (CreditW + 1)'(beat_pop);
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_offset_o = rd_offset_q;
  assign rd_beats_m1_o = rd_beats_m1_q;

  // returned beats
  logic beat_in_ready, beat_valid;
  logic [AxiDataW-1:0] beat_head;
  logic [$clog2(LenBeats+3)-1:0] beat_count;

  ith_fifo_ram #(
      .Width(AxiDataW),
      .Depth(LenBeats)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_valid_i),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_i),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_head),
      .count_o    (beat_count)
  );

  // word extraction
  logic [2:0] word_q;
  logic [ClassW-1:0] done_q;
  logic first_q;
  logic [2:0] word_index;
  logic word_last;
  logic [31:0] word_raw;

  assign word_index = first_q ? plan_head.word : word_q;
  assign word_last = (done_q == plan_head.count_m1);
  assign word_raw = beat_head[32*word_index+:32];
  assign word_valid_o = plan_valid && (plan_head.literal || beat_valid);
  assign word_o = plan_head.literal ? plan_head.value : word_raw[CwLenW-1:0];
  assign plan_pop = word_valid_o && word_ready_i && word_last;
  assign beat_pop = word_valid_o && word_ready_i && !plan_head.literal &&
      (word_last || word_index == 3'd7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      done_q  <= '0;
      first_q <= 1'b1;
    end else if (word_valid_o && word_ready_i) begin
      if (word_last) begin
        done_q  <= '0;
        first_q <= 1'b1;
      end else begin
        done_q  <= done_q + 1'b1;
        first_q <= 1'b0;
        word_q  <= word_index + 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{beat_count, plan_count, word_raw[31:CwLenW]};

  `ITH_ASSERT_HANDSHAKE(rd, rd_valid_o, rd_ready_i, {rd_offset_o, rd_beats_m1_o})
  `ITH_ASSERT(beat_has_room, beat_valid_i |-> beat_in_ready)
  `ITH_ASSERT(run_fits,
              req_valid_i && !req_i.literal |-> (last_word >> 3) - (req_i.first >> 3) < ChunkW'(4))
  `ITH_ASSERT(credits_in_range, reserved_q <= (CreditW + 1)'(LenBeats))
  `ITH_ASSERT(burst_in_block,
              rd_valid_o |-> ({1'b0, rd_offset_o[7:5]} + {1'b0, rd_beats_m1_o}) < 4'd8)

endmodule
