// Ring writer of the packet writer. Packet beats are buffered, and a write
// burst is raised once all its beats are held. A burst runs to the end of its
// 256-byte block or of the packet; the ring size is a multiple of 256, so no
// burst crosses the ring end. The packet is finished when the B response of
// its last burst has arrived. An archive job buffer does not wrap, so a packet
// that ends at its last byte leaves the offset at the buffer size.

module ith_pack_ring
  import ith_pkg::*;
  import ith_pack_pkg::*;
#(
    parameter bit Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               start_i,
    input logic [OffsetW-1:0] start_offset_i,
    input logic [OffsetW-1:0] ring_size_i,
    input logic [OffsetW-1:0] beats_i,

    input  logic                beat_valid_i,
    output logic                beat_ready_o,
    input  logic [AxiDataW-1:0] beat_i,
    input  logic                source_idle_i,

    output logic               wr_valid_o,
    input  logic               wr_ready_i,
    output logic [OffsetW-1:0] wr_offset_o,
    output logic [ BeatsW-1:0] wr_beats_m1_o,

    output logic                wr_data_valid_o,
    input  logic                wr_data_ready_i,
    output logic [AxiDataW-1:0] wr_data_o,
    output logic                wr_data_last_o,

    input logic wr_done_i,

    output logic               finished_o,
    output logic [OffsetW-1:0] end_offset_o
);

  `include "ith_assert.svh"

  localparam int unsigned BufferBeats = 16;
  localparam int unsigned BurstFifoDepth = 4;

  logic active_q;
  logic [OffsetW-1:0] offset_q;
  logic [OffsetW-1:0] remain_q;
  logic [OffsetW-1:0] accept_q;
  logic [4:0] unclaimed_q;
  logic wr_valid_q;
  logic [OffsetW-1:0] wr_offset_q;
  logic [BeatsW-1:0] wr_beats_m1_q;
  logic [5:0] outstanding_q;
  logic finished_q;

  // The packet gets exactly the beats that were sized for it. Should the
  // coded store read back differently in the second pass (a read error), the
  // surplus is dropped and a shortfall padded with zeros, so the ring
  // accounting and the shared writer never hang on one context's fault.
  logic want_beat, pad_beat, drop_beat;
  assign want_beat = active_q && (accept_q != '0);
  assign pad_beat  = want_beat && source_idle_i && !beat_valid_i;
  assign drop_beat = beat_valid_i && !want_beat;

  // beat buffer
  logic buf_in_ready, buf_valid, buf_pop, buf_push;
  logic [$clog2(BufferBeats+3)-1:0] buf_count;

  assign buf_push = want_beat && (beat_valid_i || pad_beat);

  ith_fifo_ram #(
      .Width(AxiDataW),
      .Depth(BufferBeats)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (buf_push),
      .in_ready_o (buf_in_ready),
      .in_data_i  (beat_valid_i ? beat_i : '0),
      .out_valid_o(buf_valid),
      .out_ready_i(buf_pop),
      .out_data_o (wr_data_o),
      .count_o    (buf_count)
  );

  assign beat_ready_o = buf_in_ready || drop_beat;

  // burst lengths of accepted requests, for the last beat of each burst
  logic burst_in_ready, burst_valid, burst_pop;
  logic [BeatsW-1:0] burst_head;
  logic [$clog2(BurstFifoDepth+1)-1:0] burst_count;

  ith_fifo #(
      .Width(BeatsW),
      .Depth(BurstFifoDepth)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_valid_q && wr_ready_i),
      .in_ready_o (burst_in_ready),
      .in_data_i  (wr_beats_m1_q),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  // next burst; the offset wraps in the cycle after a burst, while the
  // request is still held, so no burst is raised from an unwrapped offset
  logic [3:0] block_left, burst_beats;
  logic wrap;
  // no longer than the alignment of the first beat, which the memory unit needs
  assign block_left = (offset_q[7:5] == 3'd0) ? 4'd8 : offset_q[5] ? 4'd1 : offset_q[6] ? 4'd2 : 4'd4;
  assign burst_beats = (remain_q < OffsetW'(block_left)) ? 4'(remain_q) : block_left;
  assign wrap = !Archive && (offset_q == ring_size_i);

  logic pushed;
  logic raise;
  assign pushed = buf_push && buf_in_ready;
  assign raise = active_q && (remain_q != '0) && !wr_valid_q && !wrap && burst_in_ready &&
      (unclaimed_q >= 5'(burst_beats));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      offset_q <= '0;
      remain_q <= '0;
      accept_q <= '0;
      unclaimed_q <= '0;
      wr_valid_q <= 1'b0;
      wr_offset_q <= '0;
      wr_beats_m1_q <= '0;
      outstanding_q <= '0;
      finished_q <= 1'b0;
    end else begin
      finished_q <= 1'b0;
      if (wr_valid_q && wr_ready_i) wr_valid_q <= 1'b0;
      unclaimed_q   <= unclaimed_q + 5'(pushed) - (raise ? 5'(burst_beats) : 5'd0);
      outstanding_q <= outstanding_q + 6'(wr_valid_q && wr_ready_i) - 6'(wr_done_i);
      if (pushed) accept_q <= accept_q - 1'b1;
      if (wrap) offset_q <= '0;
      if (start_i) begin
        active_q <= 1'b1;
        offset_q <= start_offset_i;
        remain_q <= beats_i;
        accept_q <= beats_i;
      end
      if (raise) begin
        wr_valid_q <= 1'b1;
        wr_offset_q <= offset_q;
        wr_beats_m1_q <= BeatsW'(burst_beats - 1'b1);
        remain_q <= remain_q - OffsetW'(burst_beats);
        offset_q <= offset_q + OffsetW'({burst_beats, 5'b0});
      end
      if (active_q && remain_q == '0 && !wr_valid_q && !wrap && outstanding_q == '0 &&
          !burst_valid && source_idle_i) begin
        active_q   <= 1'b0;
        finished_q <= 1'b1;
      end
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_offset_o = wr_offset_q;
  assign wr_beats_m1_o = wr_beats_m1_q;

  // write data after the accepted requests
  logic [BeatsW-1:0] sent_q;
  assign wr_data_valid_o = burst_valid && buf_valid;
  assign wr_data_last_o = (sent_q == burst_head);
  assign buf_pop = wr_data_valid_o && wr_data_ready_i;
  assign burst_pop = buf_pop && wr_data_last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (buf_pop) begin
      sent_q <= wr_data_last_o ? '0 : sent_q + 1'b1;
    end
  end

  assign finished_o   = finished_q;
  assign end_offset_o = offset_q;

  logic unused;
  assign unused = ^{buf_count, burst_count};

  `ITH_ASSERT_HANDSHAKE(wr, wr_valid_o, wr_ready_i, {wr_offset_o, wr_beats_m1_o})
  `ITH_ASSERT_HANDSHAKE(wr_data, wr_data_valid_o, wr_data_ready_i, {wr_data_o, wr_data_last_o})
  `ITH_ASSERT(done_expected, wr_done_i |-> outstanding_q != '0)
  `ITH_ASSERT(no_start_while_active, start_i |-> !active_q)
  `ITH_ASSERT(offset_in_ring, active_q |-> offset_q <= ring_size_i)
  `ITH_ASSERT(burst_in_block,
              wr_valid_o |-> ({1'b0, wr_offset_o[7:5]} + {1'b0, wr_beats_m1_o}) < 4'd8)
  `ITH_ASSERT(burst_in_ring, wr_valid_o |-> wr_offset_o < ring_size_i)
  `ITH_COVER(surplus_dropped, drop_beat)
  `ITH_COVER(shortfall_padded, pad_beat && buf_in_ready)

endmodule
