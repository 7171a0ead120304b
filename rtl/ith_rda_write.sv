// RD table writer of ith_rda. Each full beat from finalize goes to memory as
// a single-beat burst, and each segment counts its beats from finalize to
// their B response, so that a segment can complete while other segments'
// writes are still in flight.

module ith_rda_write
  import ith_pkg::*;
#(
    parameter int unsigned Segs    = 8,
    parameter int unsigned SegIdxW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                beat_valid_i,
    output logic                beat_ready_o,
    input  logic [ SegIdxW-1:0] beat_seg_i,
    input  logic [ OffsetW-1:0] beat_offset_i,
    input  logic [AxiDataW-1:0] beat_data_i,
    input  logic                push_i,
    input  logic [ SegIdxW-1:0] push_seg_i,
    output logic [    Segs-1:0] idle_o,

    output logic       wr_req_valid_o,
    input  logic       wr_req_ready_i,
    output mem_req_t   wr_req_o,
    output logic       wr_data_valid_o,
    input  logic       wr_data_ready_i,
    output mem_wdata_t wr_data_o,
    input  logic       wr_done_i
);

  `include "ith_assert.svh"

  logic wr_req_pending_q, wr_data_pending_q;
  mem_req_t wr_req_q;
  logic [AxiDataW-1:0] wr_beat_q;
  logic writer_free;

  // ---------------------------------------------------------------------------
  // Writes in flight
  // ---------------------------------------------------------------------------

  // Responses of the one write ID come back in order.
  localparam int unsigned WritesInFlight = 32;
  logic [Segs-1:0][7:0] seg_writes_q;
  logic written_valid, written_ready;
  logic [SegIdxW-1:0] written_seg;
  logic [$clog2(WritesInFlight+1)-1:0] written_count;

  ith_fifo #(
      .Width(SegIdxW),
      .Depth(WritesInFlight)
  ) u_written (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_req_valid_o && wr_req_ready_i),
      .in_ready_o (written_ready),
      .in_data_i  ({wr_req_q.ctx[SegIdxW-2:0], wr_req_q.slot}),
      .out_valid_o(written_valid),
      .out_ready_i(wr_done_i),
      .out_data_o (written_seg),
      .count_o    (written_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_writes_q <= '0;
    end else begin
      for (int s = 0; s < Segs; s++) begin
        seg_writes_q[s] <= seg_writes_q[s] + 8'(push_i && push_seg_i == SegIdxW'(s)) -
            8'(wr_done_i && written_seg == SegIdxW'(s));
      end
    end
  end

  for (genvar s = 0; s < Segs; s++) begin : g_idle
    assign idle_o[s] = (seg_writes_q[s] == '0);
  end

  // ---------------------------------------------------------------------------
  // Single-beat bursts
  // ---------------------------------------------------------------------------

  assign wr_req_valid_o = wr_req_pending_q;
  assign wr_req_o = wr_req_q;
  assign wr_data_valid_o = wr_data_pending_q && !wr_req_pending_q;
  assign wr_data_o.data = wr_beat_q;
  assign wr_data_o.strb = '1;
  assign wr_data_o.last = 1'b1;
  assign writer_free = !wr_req_pending_q && !wr_data_pending_q;
  assign beat_ready_o = writer_free && written_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_pending_q <= 1'b0;
      wr_data_pending_q <= 1'b0;
      wr_req_q <= '0;
      wr_beat_q <= '0;
    end else begin
      if (wr_req_valid_o && wr_req_ready_i) wr_req_pending_q <= 1'b0;
      if (wr_data_valid_o && wr_data_ready_i) wr_data_pending_q <= 1'b0;
      if (beat_valid_i && beat_ready_o) begin
        wr_req_pending_q <= 1'b1;
        wr_data_pending_q <= 1'b1;
        wr_req_q.ctx <= CtxW'(beat_seg_i[SegIdxW-1:1]);
        wr_req_q.store <= STORE_RDTAB;
        wr_req_q.slot <= beat_seg_i[0];
        wr_req_q.offset <= beat_offset_i;
        wr_req_q.beats_m1 <= '0;
        wr_beat_q <= beat_data_i;
      end
    end
  end

  `ITH_ASSERT_HANDSHAKE(wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT(writes_never_underflow,
              wr_done_i |-> written_valid && seg_writes_q[written_seg] != '0)
  `ITH_ASSERT(writes_in_flight_bounded, 32'(written_count) <= WritesInFlight)

endmodule
