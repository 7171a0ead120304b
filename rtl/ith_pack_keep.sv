// Table beat store of the packet writer. The sizing pass packs the group table
// as it counts it, and we keep its beats here when the whole table fits. The
// writing pass then sends the kept beats to the aligner one a cycle instead of
// building the fields again.

module ith_pack_keep
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  clear_i,
    input  logic  beat_valid_i,
    input  span_t beat_i,
    // every beat of the table is held
    output logic  kept_o,

    input  logic  replay_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output span_t out_o
);

  `include "ith_assert.svh"

  localparam int unsigned AddrW = $clog2(TableBeats);
  localparam int unsigned FillW = AddrW + 1;
  // A beat goes out every other cycle, which the first portion data, a memory
  // round trip behind the table, never catches up with.
  localparam int unsigned OutDepth = 2;

  logic [FillW-1:0] beats_q;
  logic [SpanBytesW-1:0] last_bytes_q;
  logic complete_q, overflow_q;

  logic ram_we;
  logic [AddrW-1:0] ram_waddr;
  assign ram_we = beat_valid_i && !overflow_q && (beats_q != FillW'(TableBeats));
  assign ram_waddr = beats_q[AddrW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
      last_bytes_q <= '0;
      complete_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      beats_q <= '0;
      complete_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (beat_valid_i) begin
      if (ram_we) begin
        beats_q <= beats_q + 1'b1;
      end else begin
        overflow_q <= 1'b1;
      end
      if (beat_i.last) begin
        complete_q   <= 1'b1;
        last_bytes_q <= beat_i.bytes;
      end
    end
  end

  assign kept_o = complete_q && !overflow_q;

  // replay
  logic active_q;
  logic [FillW-1:0] next_q;
  logic read_q, read_last_q;
  logic issue;
  logic out_ready_in;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic [AxiDataW-1:0] ram_rdata;
  span_t arrived;

  assign issue = active_q && (next_q != beats_q) && ((2'(out_count) + 2'(read_q)) < 2'(OutDepth));

  ith_ram_1r1w #(
      .Depth(TableBeats),
      .Width(AxiDataW)
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(beat_i.data),
      .re_i   (issue),
      .raddr_i(next_q[AddrW-1:0]),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      next_q <= '0;
      read_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      read_q <= issue;
      read_last_q <= issue && (next_q + 1'b1 == beats_q);
      if (replay_i) begin
        active_q <= 1'b1;
        next_q   <= '0;
      end else if (issue) begin
        next_q <= next_q + 1'b1;
        if (next_q + 1'b1 == beats_q) active_q <= 1'b0;
      end
    end
  end

  assign arrived.data  = ram_rdata;
  assign arrived.bytes = read_last_q ? last_bytes_q : SpanBytesW'(BeatBytes);
  assign arrived.last  = read_last_q;

  ith_fifo #(
      .Width($bits(span_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_q),
      .in_ready_o (out_ready_in),
      .in_data_i  (arrived),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  `ITH_ASSERT(out_has_room, read_q |-> out_ready_in)
  `ITH_ASSERT(replay_of_kept_table, replay_i |-> kept_o && !active_q)
  `ITH_ASSERT(no_beat_while_replaying, beat_valid_i |-> !active_q && !read_q)
  `ITH_ASSERT(beats_after_clear, beat_valid_i |-> !complete_q)
  `ITH_ASSERT_HANDSHAKE(out, out_valid_o, out_ready_i, out_o)

endmodule
