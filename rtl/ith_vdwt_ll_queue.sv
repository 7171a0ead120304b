// Queue of LL records from a vertical lifting stage back to the strip engine.
// A record holds a main result, a tail result or both, and leaves as one beat,
// or two when it has both. The stage may only start an operation while the
// queue has room for every operation still in its lifting pipeline.

module ith_vdwt_ll_queue
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter int unsigned ColBits = ColW,
    parameter int unsigned Stages  = LiftLatency
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic        [ Stages-1:0]           inflight_i,
    output logic                                credit_o,
    input  logic                                push_i,
    input  logic                                main_i,
    input  logic                                tail_i,
    input  logic        [   CtxW-1:0]           ctx_i,
    input  filter_e                             filter_i,
    input  logic        [        4:0]           row_main_i,
    input  logic        [        4:0]           row_tail_i,
    input  logic        [ColBits-1:0]           col_i,
    input  logic        [        2:0]           band_i,
    input  logic        [        1:0][WordW-1:0] main_coef_i,
    input  logic        [        1:0][WordW-1:0] tail_coef_i,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output strip_beat_t                         out_o
);

  `include "ith_assert.svh"

  localparam int unsigned Depth = 48;
  localparam int unsigned CntW = $clog2(Depth + 1);

  typedef struct packed {
    logic                  main;
    logic                  tail;
    logic [CtxW-1:0]       ctx;
    filter_e               filter;
    logic [4:0]            row_main;
    logic [4:0]            row_tail;
    logic [ColBits-1:0]    col;
    logic [2:0]            band;
    logic [3:0][WordW-1:0] coef;      // main 0, main 1, tail 0, tail 1
  } rec_t;

  rec_t rec_in, head;
  logic in_ready, head_valid, pop, second_q, use_tail;
  logic [CntW-1:0] count;
  logic [  CntW:0] inflight;

  assign rec_in = '{
          main: main_i,
          tail: tail_i,
          ctx: ctx_i,
          filter: filter_i,
          row_main: row_main_i,
          row_tail: row_tail_i,
          col: col_i,
          band: band_i,
          coef: {tail_coef_i, main_coef_i}
      };

  // credit
  always_comb begin
    inflight = '0;
    for (int i = 0; i < int'(Stages); i++) inflight = inflight + (CntW + 1)'(inflight_i[i]);
  end
  assign credit_o = ((CntW + 1)'(count) + inflight) < (CntW + 1)'(Depth - 1);

  ith_fifo_ram #(
      .Width($bits(rec_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (in_ready),
      .in_data_i  (rec_in),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (count)
  );

  // main beat first, then the tail
  assign use_tail = second_q || !head.main;
  assign out_valid_o = head_valid;
  assign out_o.ctx = head.ctx;
  assign out_o.filter = head.filter;
  assign out_o.row = LineW'(use_tail ? head.row_tail : head.row_main);
  assign out_o.col = ColW'(head.col);
  assign out_o.band = head.band;
  assign out_o.coef0 = use_tail ? head.coef[2] : head.coef[0];
  assign out_o.coef1 = use_tail ? head.coef[3] : head.coef[1];
  assign pop = out_valid_o && out_ready_i && (use_tail || !head.tail);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) second_q <= 1'b0;
    else if (out_valid_o && out_ready_i) second_q <= !pop;
  end

  `ITH_ASSERT(room, push_i |-> in_ready)
  `ITH_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, out_o)

endmodule
