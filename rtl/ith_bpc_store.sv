// Coded-store writer of one lane. Bytes of each codeword arrive in order,
// through a two-entry queue that keeps the coder's byte port apart from the
// area arithmetic and a head register that holds each byte with its area
// offset and fill flags, and are combined into 32-byte beats. The partial beat of the
// codeword in use sits in a register; the partial beats of the others wait in a
// small RAM and are swapped in on a codeword change, and all are written at the
// close of the group's coding. Length table words are combined the same way on
// a side of their own, which writes the table of the previous group while the
// bytes of the next one come in.

module ith_bpc_store
  import ith_pkg::*;
  import ith_bpc_pkg::*;
#(
    parameter int unsigned TagW = CtxW + SlotW
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 group_init_i,
    input  logic                                 tables_ready_i,
    input  logic     [      TagW-1:0]            group_tag_i,
    input  prog_e                                prog_i,
    input  logic     [MaxClasses-1:0][AreaW-1:0] area_lo_i,
    input  logic     [MaxClasses-1:0][AreaW-1:0] area_size_i,
    input  logic     [     AreaW-1:0]            areas_end_i,
    input  logic     [   OffsetW-1:0]            group_base_i,
    // codeword bytes
    input  logic                                 byte_valid_i,
    output logic                                 byte_ready_o,
    input  mq_byte_t                             byte_i,
    output logic                                 byte_held_o,
    output logic     [MaxClasses-1:0]            near_o,
    output logic     [MaxClasses-1:0]            reach_o,
    // length table words of the group being reported
    input  logic                                 table_start_i,
    input  logic     [     AreaW-1:0]            table_end_i,
    input  logic     [   OffsetW-1:0]            table_base_i,
    input  logic     [      TagW-1:0]            table_tag_i,
    input  logic                                 table_close_i,
    output logic                                 table_done_o,
    input  logic                                 word_valid_i,
    output logic                                 word_ready_o,
    input  logic     [      ChunkW:0]            word_index_i,
    input  logic     [          31:0]            word_i,
    // close of the group's coding
    input  logic                                 drain_i,
    output logic                                 drained_o,
    // beats
    output logic                                 beat_valid_o,
    input  logic                                 beat_ready_i,
    output logic     [      TagW-1:0]            beat_tag_o,
    output logic                                 beat_last_o,
    output logic     [   OffsetW-1:0]            beat_offset_o,
    output logic     [  AxiDataW-1:0]            beat_data_o,
    output logic     [  AxiStrbW-1:0]            beat_strb_o
);

  `include "ith_assert.svh"

  localparam int unsigned BeatIdxW = AreaW - 5;

  typedef struct packed {
    logic [BeatIdxW-1:0] index;
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } beat_t;

  // a queued beat with its offset in the store, and the side that wrote it
  typedef struct packed {
    logic                from_table;
    logic                last;
    logic [OffsetW-1:0]  offset;
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } entry_t;

  typedef enum logic [2:0] {
    D_IDLE,
    D_CACHE,
    D_SCAN,
    D_READ,
    D_DONE
  } drain_e;

  typedef enum logic [1:0] {
    T_IDLE,
    T_WORDS,
    T_LAST
  } table_e;

  drain_e drain_q;
  logic [ClassW-1:0] scan_q;

  // ---------------------------------------------------------------------------
  // Byte path
  // ---------------------------------------------------------------------------

  logic byte_valid, byte_accept, head_load;
  mq_byte_t byte_in;

  ith_fifo #(
      .Width($bits(mq_byte_t)),
      .Depth(2)
  ) u_byte_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (byte_valid_i),
      .in_ready_o (byte_ready_o),
      .in_data_i  (byte_i),
      .out_valid_o(byte_valid),
      .out_ready_i(head_load),
      .out_data_o (byte_in),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the valid output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Head byte with its area offset and fill flags. They are worked out as the
  // byte leaves the queue, which keeps the area tables off the paths into the
  // cache and held flags. A byte moves up only once the tables are ready.
  typedef struct packed {
    logic [ClassW-1:0] cw;
    logic [AreaW-1:0]  off;
    logic              outside;
    logic              near_end;
    logic              reach_end;
    logic [7:0]        data;
  } head_t;

  logic head_valid_q;
  head_t head_q, head_d;

  // Fill of each codeword: near once fewer than the margin's bytes are left,
  // reached once its bytes plus the three of a flush pass its area. Bytes past
  // the area (flush bytes after a stop) are dropped.
  always_comb begin
    logic [AreaW-1:0] limit;
    logic [  AreaW:0] left;
    head_d.cw = (prog_i == PROG_QUAL) ? '0 : byte_in.cw;
    head_d.off = area_lo_i[head_d.cw] + AreaW'(byte_in.pos);
    limit = (prog_i == PROG_QUAL) ? areas_end_i : area_size_i[head_d.cw];
    left = (AreaW + 1)'(limit) - (AreaW + 1)'(byte_in.pos);
    head_d.outside = (byte_in.pos >= CwLenW'(limit));
    head_d.reach_end = head_d.outside || (left <= (AreaW + 1)'(FlushBytes));
    head_d.near_end = head_d.outside || (left <= (AreaW + 1)'(FlushBytes + AreaMargin));
    head_d.data = byte_in.data;
  end

  assign head_load = byte_valid && tables_ready_i && (!head_valid_q || byte_accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else if (head_load) begin
      head_valid_q <= 1'b1;
      head_q       <= head_d;
    end else if (byte_accept) begin
      head_valid_q <= 1'b0;
    end
  end

  assign byte_held_o = byte_valid || head_valid_q;

  logic cache_valid_q, fill_q;
  logic [ClassW-1:0] cache_cw_q;
  beat_t cache_q;
  logic [MaxClasses-1:0] held_q;
  logic [MaxClasses-1:0] near_q, reach_q;

  logic ram_we, ram_re;
  logic [ClassW-1:0] ram_waddr, ram_raddr;
  beat_t ram_rdata;

  logic [ClassW-1:0] byte_cw;
  logic [AreaW-1:0] byte_off;
  logic byte_outside, byte_hit, byte_completes;
  logic [4:0] byte_lane;
  logic byte_push;
  logic beat_in_ready;

  assign byte_cw = head_q.cw;
  assign byte_off = head_q.off;
  assign byte_outside = head_q.outside;
  assign byte_lane = byte_off[4:0];
  assign byte_hit = cache_valid_q && (cache_cw_q == byte_cw) && !fill_q;
  assign byte_completes = (byte_lane == 5'd31);

  logic byte_active;
  assign byte_active = head_valid_q && tables_ready_i && (drain_q == D_IDLE);
  assign byte_accept = byte_active && !fill_q &&
      (byte_outside || (byte_hit && (!byte_completes || beat_in_ready)));
  assign byte_push = byte_active && byte_hit && !byte_outside && byte_completes && beat_in_ready;

  logic miss;
  assign miss = byte_active && !fill_q && !byte_outside && !byte_hit;

  beat_t cache_merged;
  always_comb begin
    cache_merged = cache_q;
    cache_merged.index = byte_off[AreaW-1:5];
    cache_merged.data[8*byte_lane+:8] = head_q.data;
    cache_merged.strb[byte_lane] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= 1'b0;
      fill_q        <= 1'b0;
      cache_cw_q    <= '0;
      cache_q       <= '0;
      held_q        <= '0;
    end else if (group_init_i) begin
      cache_valid_q <= 1'b0;
      fill_q        <= 1'b0;
      held_q        <= '0;
    end else begin
      if (fill_q) begin
        fill_q  <= 1'b0;
        cache_q <= held_q[cache_cw_q] ? ram_rdata : '0;
      end else if (miss) begin
        if (cache_valid_q) held_q[cache_cw_q] <= (cache_q.strb != '0);
        cache_valid_q <= 1'b1;
        cache_cw_q    <= byte_cw;
        fill_q        <= 1'b1;
      end else if (byte_accept && !byte_outside) begin
        cache_q <= cache_merged;
        if (byte_completes) cache_q.strb <= '0;
      end
      if (drain_q == D_CACHE && (!cache_valid_q || cache_q.strb == '0 || beat_in_ready)) begin
        cache_valid_q <= 1'b0;
      end
      if (drain_q == D_READ && beat_in_ready) held_q[scan_q] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q  <= '0;
      reach_q <= '0;
    end else if (group_init_i) begin
      near_q  <= '0;
      reach_q <= '0;
    end else if (byte_accept) begin
      if (head_q.near_end) near_q[byte_cw] <= 1'b1;
      if (head_q.reach_end) reach_q[byte_cw] <= 1'b1;
    end
  end

  assign near_o = near_q;
  assign reach_o = reach_q;

  assign ram_we = miss && cache_valid_q;
  assign ram_waddr = cache_cw_q;
  assign ram_re = miss || ((drain_q == D_SCAN) && (scan_q < ClassW'(MaxClasses)) && held_q[scan_q]);
  assign ram_raddr = miss ? byte_cw : scan_q;

  ith_ram_1r1w #(
      .Depth(MaxClasses),
      .Width($bits(beat_t))
  ) u_partial_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(cache_q),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Table words
  // ---------------------------------------------------------------------------

  // The byte side has the beat queue first, so a table beat goes in only in
  // a clock without a byte-side push.
  table_e table_state_q;
  beat_t table_q;
  // verilator lint_off UNUSEDSIGNAL
  // word offsets are 4-byte aligned and stay inside the group
  logic [AreaW:0] word_off;
  // verilator lint_on UNUSEDSIGNAL
  logic [BeatIdxW-1:0] word_beat;
  logic word_new_beat, word_push, table_last_push, side_push;
  assign word_off = (AreaW + 1)'(table_end_i) + ((AreaW + 1)'(word_index_i) << 2);
  assign word_beat = word_off[AreaW-1:5];
  assign word_new_beat = (table_q.strb != '0) && (table_q.index != word_beat);
  assign word_push = word_valid_i && word_new_beat && beat_in_ready && !side_push;
  assign word_ready_o = word_valid_i && (!word_new_beat || word_push);
  assign table_last_push = (table_state_q == T_LAST) && beat_in_ready && !side_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_state_q <= T_IDLE;
      table_q       <= '0;
    end else if (table_start_i) begin
      table_state_q <= T_WORDS;
      table_q       <= '0;
    end else begin
      if (word_ready_o) begin
        if (word_new_beat) table_q <= '0;
        table_q.index <= word_beat;
        table_q.data[32*word_off[4:2]+:32] <= word_i;
        table_q.strb[4*word_off[4:2]+:4] <= 4'hf;
      end
      if (table_state_q == T_WORDS && table_close_i) table_state_q <= T_LAST;
      if (table_last_push) table_state_q <= T_IDLE;
    end
  end

  assign table_done_o = (table_state_q == T_IDLE);

  // ---------------------------------------------------------------------------
  // End of group
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= D_IDLE;
      scan_q  <= '0;
    end else begin
      unique case (drain_q)
        D_IDLE:  if (drain_i) drain_q <= D_CACHE;
        D_CACHE: begin
          if (!cache_valid_q || cache_q.strb == '0 || beat_in_ready) begin
            drain_q <= D_SCAN;
            scan_q  <= '0;
          end
        end
        D_SCAN: begin
          if ((scan_q == ClassW'(MaxClasses)) || (held_q == '0)) begin
            drain_q <= D_DONE;
          end else if (held_q[scan_q]) begin
            drain_q <= D_READ;
          end else begin
            scan_q <= scan_q + 1'b1;
          end
        end
        D_READ: begin
          if (beat_in_ready) begin
            drain_q <= D_SCAN;
            scan_q  <= scan_q + 1'b1;
          end
        end
        D_DONE:  if (group_init_i) drain_q <= D_IDLE;
        default: drain_q <= D_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------------

  logic beat_push, push_table;
  beat_t push_beat;
  entry_t entry_in, entry_out;
  always_comb begin
    side_push = 1'b0;
    push_beat = cache_merged;
    if (byte_push) begin
      side_push = 1'b1;
    end else if (drain_q == D_CACHE) begin
      side_push = cache_valid_q && (cache_q.strb != '0) && beat_in_ready;
      push_beat = cache_q;
    end else if (drain_q == D_READ) begin
      side_push = beat_in_ready;
      push_beat = ram_rdata;
    end
    push_table = !side_push;
    if (push_table) push_beat = table_q;
  end

  // The offset is added as the beat is queued, which keeps the adder off the
  // burst builder's paths. Both bases hold while their beats are queued.
  always_comb begin
    entry_in.from_table = push_table;
    entry_in.last = push_table && table_last_push;
    entry_in.offset = (push_table ? table_base_i : group_base_i) +
        OffsetW'({push_beat.index, 5'd0});
    entry_in.data = push_beat.data;
    entry_in.strb = push_beat.strb;
  end
  assign beat_push = side_push || word_push || table_last_push;

  // byte-side beats in the queue, which still need this group's base
  logic [1:0] byte_beats_q;
  logic byte_beat_pop;
  assign byte_beat_pop = beat_valid_o && beat_ready_i && !entry_out.from_table;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_beats_q <= '0;
    end else begin
      byte_beats_q <= byte_beats_q + 2'(side_push) - 2'(byte_beat_pop);
    end
  end

  ith_fifo #(
      .Width($bits(entry_t)),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (beat_in_ready),
      .in_data_i  (entry_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (entry_out),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign beat_offset_o = entry_out.offset;
  assign beat_tag_o = entry_out.from_table ? table_tag_i : group_tag_i;
  assign beat_last_o = entry_out.last;
  assign beat_data_o = entry_out.data;
  assign beat_strb_o = entry_out.strb;
  assign drained_o = (drain_q == D_DONE) && (byte_beats_q == '0);

  `ITH_ASSERT(push_has_room, beat_push |-> beat_in_ready)
  `ITH_ASSERT(one_push_a_clock, $onehot0({side_push, word_push, table_last_push}))
  `ITH_ASSERT(byte_beats_bounded, byte_beats_q <= 2'd2)
  `ITH_ASSERT(table_last_has_words, table_last_push |-> table_q.strb != '0)
  `ITH_ASSERT(table_start_when_idle, table_start_i |-> table_state_q == T_IDLE)
  `ITH_ASSERT(words_while_reporting, word_valid_i |-> table_state_q == T_WORDS)
  `ITH_ASSERT(drain_when_idle, drain_i |-> drain_q == D_IDLE)
  `ITH_ASSERT(bytes_before_drain,
              drain_q != D_IDLE |-> !byte_valid && !head_valid_q && !byte_valid_i)
  `ITH_ASSERT(beat_not_empty, beat_valid_o |-> beat_strb_o != '0)
  `ITH_ASSERT_HANDSHAKE(beat_out, beat_valid_o, beat_ready_i, {beat_tag_o, beat_last_o,
                                                               beat_offset_o, beat_strb_o})

endmodule
