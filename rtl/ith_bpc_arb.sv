// Round-robin merge of the lanes' records into one registered output

module ith_bpc_arb #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Inputs = 8,
    localparam int unsigned IdxW   = $clog2(Inputs)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [Inputs-1:0]            in_valid_i,
    output logic [Inputs-1:0]            in_ready_o,
    input  logic [Inputs-1:0][Width-1:0] in_data_i,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output logic [ Width-1:0]            out_data_o,
    output logic [  IdxW-1:0]            out_index_o
);

  `include "ith_assert.svh"

  logic [IdxW-1:0] last_q, pick;
  logic any, load;

  // first requester after the last grant; the index wraps because Inputs is a power of two
  always_comb begin
    pick = last_q;
    any  = 1'b0;
    for (int i = Inputs; i >= 1; i--) begin
      if (in_valid_i[last_q+IdxW'(i)]) begin
        pick = last_q + IdxW'(i);
        any  = 1'b1;
      end
    end
  end

  assign load = any && (!out_valid_o || out_ready_i);
  always_comb begin
    in_ready_o = '0;
    in_ready_o[pick] = load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q      <= '0;
      out_valid_o <= 1'b0;
      out_data_o  <= '0;
      out_index_o <= '0;
    end else if (load) begin
      last_q      <= pick;
      out_valid_o <= 1'b1;
      out_data_o  <= in_data_i[pick];
      out_index_o <= pick;
    end else if (out_ready_i) begin
      out_valid_o <= 1'b0;
    end
  end

  `ITH_ASSERT_INIT(inputs_power_of_two, (Inputs & (Inputs - 1)) == 0)
  `ITH_ASSERT(one_grant, $onehot0(in_ready_o))
  `ITH_ASSERT(grant_valid, (in_ready_o != '0) |-> (in_valid_i & in_ready_o) != '0)
  `ITH_ASSERT_HANDSHAKE(out, out_valid_o, out_ready_i, out_data_o)

endmodule
