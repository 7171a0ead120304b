// Request front of one memory client. Requests are queued, then checked
// against the firewall limit of their slot before they reach the arbiter, so
// a refused request never enters the shared address pipeline and the client
// can be answered locally in its own request order.

module ith_mem_front
  import ith_pkg::*;
#(
    parameter  int unsigned NumCtx    = 4,
    parameter  int unsigned Depth     = 2,
    localparam int unsigned NumStores = 5
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           active_i,
    input  logic     [NumCtx-1:0][NumStores-1:0][        1:0][OffsetW-1:0] limit_i,
    input  logic     [NumCtx-1:0]                                          limit_valid_i,
    input  region_t  [NumCtx-1:0]                                          region_i,
    input  logic     [NumCtx-1:0][          1:0][OffsetW-1:0]              io_limit_i,
    input  logic                                                           req_valid_i,
    output logic                                                           req_ready_o,
    input  mem_req_t                                                       req_i,
    output logic                                                           head_valid_o,
    output logic                                                           head_ok_o,
    output mem_req_t                                                       head_o,
    input  logic                                                           head_pop_i
);

  `include "ith_assert.svh"

  localparam int unsigned EndW = OffsetW + 1;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);

  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  mem_req_t fifo_req;

  logic check_valid_q;
  mem_req_t check_req_q;
  logic [EndW-1:0] check_end_q;
  logic [OffsetW-1:0] check_limit_q;
  logic check_aligned_q;

  logic head_valid_q;
  logic head_ok_q;
  mem_req_t head_req_q;

  logic head_free;
  logic check_move;
  logic check_free;

  logic [EndW-1:0] burst_end;
  logic aligned;
  logic [OffsetW-1:0] limit;
  logic [CtxIdxW-1:0] ctx_index;

  ith_fifo #(
      .Width($bits(mem_req_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i && req_ready_o),
      .in_ready_o (fifo_ready),
      .in_data_i  (req_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_req),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign req_ready_o = fifo_ready && active_i;

  // stage flow
  assign head_free = !head_valid_q || head_pop_i;
  assign check_move = check_valid_q && head_free;
  assign check_free = !check_valid_q || check_move;
  assign fifo_pop = fifo_valid && limit_valid_i[ctx_index] && check_free;

  // burst end offset and slot limit
  assign ctx_index = fifo_req.ctx[CtxIdxW-1:0];
  assign burst_end = {1'b0, fifo_req.offset} + EndW'({fifo_req.beats_m1, 5'd0}) + EndW'(BeatBytes);

  // A burst must be aligned to its size rounded up to a power of two, so it
  // never crosses 4 KiB; we refuse one that is not, as for a window miss.
  always_comb begin
    case (fifo_req.beats_m1)
      3'd0: aligned = (fifo_req.offset[4:0] == '0);
      3'd1: aligned = (fifo_req.offset[5:0] == '0);
      3'd2, 3'd3: aligned = (fifo_req.offset[6:0] == '0);
      default: aligned = (fifo_req.offset[7:0] == '0);
    endcase
  end

  always_comb begin
    limit = '0;
    if (32'(fifo_req.ctx) < NumCtx) begin
      case (fifo_req.store)
        STORE_SEGBUF, STORE_COEF, STORE_CODED, STORE_RDTAB: begin
          limit = limit_i[ctx_index][fifo_req.store[1:0]][fifo_req.slot];
        end
        STORE_STAGE: limit = limit_i[ctx_index][NumStores-1][fifo_req.slot];
        STORE_RING: limit = region_i[ctx_index].ring_size;
        STORE_INPUT: limit = io_limit_i[ctx_index][0];
        STORE_QUEUE: limit = io_limit_i[ctx_index][1];
        default: limit = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      head_valid_q  <= 1'b0;
      head_ok_q     <= 1'b0;
    end else begin
      if (check_free) check_valid_q <= fifo_pop;
      if (head_free) begin
        head_valid_q <= check_move;
        head_ok_q    <= check_aligned_q && (check_end_q <= {1'b0, check_limit_q});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      check_req_q <= fifo_req;
      check_end_q <= burst_end;
      check_limit_q <= limit;
      check_aligned_q <= aligned;
    end
    if (check_move) begin
      head_req_q <= check_req_q;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_ok_o = head_ok_q;
  assign head_o = head_req_q;

  `ITH_ASSERT_HANDSHAKE(req_hs, req_valid_i, req_ready_o, req_i)
  `ITH_ASSERT(pop_needs_head, head_pop_i |-> head_valid_q)
  `ITH_ASSERT(ok_in_ctx, head_valid_q && head_ok_q |-> 32'(head_req_q.ctx) < NumCtx)
  `ITH_ASSERT_KNOWN(head_valid_known, head_valid_q)

endmodule
