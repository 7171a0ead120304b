// Read port of the packet writer. Data bursts go ahead of length bursts, one
// request register holds the burst until the memory takes it, and a tag per
// burst sends its returning beats to the length reader or to the data buffer.
// Both have reserved room for every burst they raised.

module ith_pack_read
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [ CtxW-1:0] ctx_i,
    input logic [SlotW-1:0] slot_i,

    input  logic               data_rd_valid_i,
    output logic               data_rd_ready_o,
    input  logic [OffsetW-1:0] data_rd_offset_i,
    input  logic [ BeatsW-1:0] data_rd_beats_m1_i,

    input  logic               len_rd_valid_i,
    output logic               len_rd_ready_o,
    input  logic [OffsetW-1:0] len_rd_offset_i,
    input  logic [ BeatsW-1:0] len_rd_beats_m1_i,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output mem_req_t   rd_req_o,
    input  logic       rd_data_valid_i,
    // A read error is logged by the memory unit; its beats flow on.
    // verilator lint_off UNUSEDSIGNAL
    input  mem_rdata_t rd_data_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic len_beat_valid_o,

    output logic                data_valid_o,
    input  logic                data_ready_i,
    output logic [AxiDataW-1:0] data_o
);

  `include "ith_assert.svh"

  localparam int unsigned RouteDepth = LenBeats + DataBeats;

  logic rd_valid_q;
  mem_req_t rd_q;
  logic route_in_ready, route_valid, route_data, route_push;
  logic [$clog2(RouteDepth+1)-1:0] route_count;
  logic rd_free;

  assign rd_free = (!rd_valid_q || rd_req_ready_i) && route_in_ready;
  assign data_rd_ready_o = rd_free && data_rd_valid_i;
  assign len_rd_ready_o = rd_free && !data_rd_valid_i && len_rd_valid_i;
  assign route_push = data_rd_ready_o || len_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_q <= '0;
    end else begin
      if (rd_valid_q && rd_req_ready_i) rd_valid_q <= 1'b0;
      if (route_push) begin
        rd_valid_q <= 1'b1;
        rd_q.ctx <= ctx_i;
        rd_q.store <= STORE_CODED;
        rd_q.slot <= slot_i;
        rd_q.offset <= data_rd_ready_o ? data_rd_offset_i : len_rd_offset_i;
        rd_q.beats_m1 <= data_rd_ready_o ? data_rd_beats_m1_i : len_rd_beats_m1_i;
      end
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  assign rd_req_o = rd_q;

  // one tag per burst: 1 for data, 0 for lengths
  ith_fifo #(
      .Width(1),
      .Depth(RouteDepth)
  ) u_route (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (route_push),
      .in_ready_o (route_in_ready),
      .in_data_i  (data_rd_ready_o),
      .out_valid_o(route_valid),
      .out_ready_i(rd_data_valid_i && rd_data_i.last),
      .out_data_o (route_data),
      .count_o    (route_count)
  );

  logic data_push, data_in_ready;
  logic [$clog2(DataBeats+3)-1:0] data_count;

  assign len_beat_valid_o = rd_data_valid_i && !route_data;
  assign data_push = rd_data_valid_i && route_data;

  ith_fifo_ram #(
      .Width(AxiDataW),
      .Depth(DataBeats)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_push),
      .in_ready_o (data_in_ready),
      .in_data_i  (rd_data_i.data),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o (data_o),
      .count_o    (data_count)
  );

  logic unused;
  assign unused = ^{route_count, data_count};

  `ITH_ASSERT_HANDSHAKE(rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT(read_data_expected, rd_data_valid_i |-> route_valid)
  `ITH_ASSERT(data_has_room, data_push |-> data_in_ready)
  `ITH_ASSERT(one_grant, !(data_rd_ready_o && len_rd_ready_o))

endmodule
