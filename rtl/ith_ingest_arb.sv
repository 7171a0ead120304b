// Round-robin merge of per-context event queues into one registered channel

module ith_ingest_arb #(
    parameter int unsigned NumCtx = 4,
    parameter type         data_t = logic
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic  [NumCtx-1:0] valid_i,
    output logic  [NumCtx-1:0] ready_o,
    input  data_t [NumCtx-1:0] data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output data_t              out_o
);

  `include "ith_assert.svh"

  localparam int unsigned IdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  logic [IdxW-1:0] rr_q;
  logic [IdxW-1:0] pick;
  logic any;
  logic load;

  always_comb begin
    int unsigned idx;
    pick = rr_q;
    any  = 1'b0;
    for (int unsigned i = 1; i <= NumCtx; i++) begin
      idx = int'(rr_q) + i;
      if (idx >= NumCtx) begin
        idx = idx - NumCtx;
      end
      if (!any && valid_i[idx]) begin
        any  = 1'b1;
        pick = IdxW'(idx);
      end
    end
  end

  assign load = !out_valid_o || out_ready_i;

  always_comb begin
    ready_o = '0;
    if (load && any) begin
      ready_o[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      rr_q <= IdxW'(NumCtx - 1);
    end else if (load) begin
      out_valid_o <= any;
      if (any) begin
        rr_q <= pick;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && any) begin
      out_o <= data_i[pick];
    end
  end

  `ITH_ASSERT(one_taken, $onehot0(ready_o))
  `ITH_ASSERT(taken_is_valid, (ready_o & ~valid_i) == '0)

endmodule
