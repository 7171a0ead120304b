// Coded-store writer of one lane. Bytes of each codeword arrive in order,
// through a two-entry queue that keeps the coder's byte port apart from the
// area arithmetic, and are combined into 32-byte beats. The partial beat of the codeword in use sits
// in a register; the partial beats of the others wait in a small RAM and are
// swapped in on a codeword change. Length table words are combined the same
// way. At the end of the group every partial beat is written with its strobes.

module ith_bpc_store
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 group_init_i,
    input  logic                                 tables_ready_i,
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
    // length table words
    input  logic                                 word_valid_i,
    output logic                                 word_ready_o,
    input  logic     [      ChunkW:0]            word_index_i,
    input  logic     [          31:0]            word_i,
    // end of group
    input  logic                                 drain_i,
    output logic                                 drained_o,
    // beats
    output logic                                 beat_valid_o,
    input  logic                                 beat_ready_i,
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

  typedef enum logic [2:0] {
    D_IDLE,
    D_CACHE,
    D_SCAN,
    D_READ,
    D_TABLE,
    D_DONE
  } drain_e;

  drain_e drain_q;
  logic [ClassW-1:0] scan_q;

  // ---------------------------------------------------------------------------
  // Byte path
  // ---------------------------------------------------------------------------

  logic byte_valid, byte_accept;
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
      .out_ready_i(byte_accept),
      .out_data_o (byte_in),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the valid output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign byte_held_o = byte_valid;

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

  assign byte_cw  = (prog_i == PROG_QUAL) ? '0 : byte_in.cw;
  assign byte_off = area_lo_i[byte_cw] + AreaW'(byte_in.pos);
  // the position is compared with the area's size rather than the offset with
  // its end, which keeps an adder off the path into the held flags
  logic [AreaW-1:0] byte_limit;
  assign byte_limit = (prog_i == PROG_QUAL) ? areas_end_i : area_size_i[byte_cw];
  assign byte_outside = (byte_in.pos >= CwLenW'(byte_limit));
  assign byte_lane = byte_off[4:0];
  assign byte_hit = cache_valid_q && (cache_cw_q == byte_cw) && !fill_q;
  assign byte_completes = (byte_lane == 5'd31);

  logic byte_active;
  assign byte_active = byte_valid && tables_ready_i && (drain_q == D_IDLE);
  assign byte_accept = byte_active && !fill_q &&
      (byte_outside || (byte_hit && (!byte_completes || beat_in_ready)));
  assign byte_push = byte_active && byte_hit && !byte_outside && byte_completes && beat_in_ready;

  logic miss;
  assign miss = byte_active && !fill_q && !byte_outside && !byte_hit;

  beat_t cache_merged;
  always_comb begin
    cache_merged = cache_q;
    cache_merged.index = byte_off[AreaW-1:5];
    cache_merged.data[8*byte_lane+:8] = byte_in.data;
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

  // Fill of each codeword: near once fewer than the margin's bytes are left,
  // reached once its bytes plus the three of a flush pass its area. Bytes past
  // the area (flush bytes after a stop) are dropped.
  logic [AreaW:0] byte_left;
  logic byte_near, byte_reach;
  assign byte_left  = (AreaW + 1)'(byte_limit) - (AreaW + 1)'(byte_in.pos);
  assign byte_reach = byte_outside || (byte_left <= (AreaW + 1)'(FlushBytes));
  assign byte_near  = byte_outside || (byte_left <= (AreaW + 1)'(FlushBytes + AreaMargin));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q  <= '0;
      reach_q <= '0;
    end else if (group_init_i) begin
      near_q  <= '0;
      reach_q <= '0;
    end else if (byte_accept) begin
      if (byte_near) near_q[byte_cw] <= 1'b1;
      if (byte_reach) reach_q[byte_cw] <= 1'b1;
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

  beat_t table_q;
  // verilator lint_off UNUSEDSIGNAL
  // word offsets are 4-byte aligned and stay inside the group
  logic [AreaW:0] word_off;
  // verilator lint_on UNUSEDSIGNAL
  logic [BeatIdxW-1:0] word_beat;
  logic word_new_beat, word_push;
  assign word_off = (AreaW + 1)'(areas_end_i) + ((AreaW + 1)'(word_index_i) << 2);
  assign word_beat = word_off[AreaW-1:5];
  assign word_new_beat = (table_q.strb != '0) && (table_q.index != word_beat);
  assign word_push = word_valid_i && word_new_beat && beat_in_ready && !byte_push;
  assign word_ready_o = word_valid_i && (!word_new_beat || word_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else if (group_init_i) begin
      table_q <= '0;
    end else if (word_ready_o) begin
      if (word_new_beat) table_q <= '0;
      table_q.index <= word_beat;
      table_q.data[32*word_off[4:2]+:32] <= word_i;
      table_q.strb[4*word_off[4:2]+:4] <= 4'hf;
    end else if (drain_q == D_TABLE && beat_in_ready) begin
      table_q.strb <= '0;
    end
  end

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
            drain_q <= D_TABLE;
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
        D_TABLE: if (table_q.strb == '0 || beat_in_ready) drain_q <= D_DONE;
        D_DONE:  if (group_init_i) drain_q <= D_IDLE;
        default: drain_q <= D_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Beat queue
  // ---------------------------------------------------------------------------

  logic beat_push;
  beat_t beat_in, beat_out;
  always_comb begin
    beat_push = 1'b0;
    beat_in   = cache_merged;
    if (byte_push) begin
      beat_push = 1'b1;
    end else if (word_push) begin
      beat_push = 1'b1;
      beat_in   = table_q;
    end else if (drain_q == D_CACHE) begin
      beat_push = cache_valid_q && (cache_q.strb != '0) && beat_in_ready;
      beat_in   = cache_q;
    end else if (drain_q == D_READ) begin
      beat_push = beat_in_ready;
      beat_in   = ram_rdata;
    end else if (drain_q == D_TABLE) begin
      beat_push = (table_q.strb != '0) && beat_in_ready;
      beat_in   = table_q;
    end
  end

  ith_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_out),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign beat_offset_o = group_base_i + OffsetW'({beat_out.index, 5'd0});
  assign beat_data_o = beat_out.data;
  assign beat_strb_o = beat_out.strb;
  assign drained_o = (drain_q == D_DONE) && !beat_valid_o;

  `ITH_ASSERT(push_has_room, beat_push |-> beat_in_ready)
  `ITH_ASSERT(no_word_while_bytes, word_push |-> !byte_push)
  `ITH_ASSERT(drain_when_idle, drain_i |-> drain_q == D_IDLE)
  `ITH_ASSERT(bytes_before_drain, drain_q != D_IDLE |-> !byte_valid && !byte_valid_i)
  `ITH_ASSERT(beat_not_empty, beat_valid_o |-> beat_strb_o != '0)
  `ITH_ASSERT_HANDSHAKE(beat_out, beat_valid_o, beat_ready_i, {beat_offset_o, beat_strb_o})

endmodule
