// Weighted round-robin arbiter. Each client may win up to its weight in grants
// per round; when no requesting client has credit left, every credit is
// reloaded and the round restarts after the last winner.

module ith_mem_arb #(
    parameter  int unsigned                               NumClients = 5,
    parameter  int unsigned                               WeightW    = 4,
    parameter  logic        [NumClients-1:0][WeightW-1:0] Weight     = '1,
    localparam int unsigned                               ClientW    = $clog2(NumClients)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumClients-1:0] request_i,
    output logic [NumClients-1:0] grant_o,
    output logic [   ClientW-1:0] grant_index_o,
    output logic                  grant_valid_o
);

  `include "ith_assert.svh"

  logic [NumClients-1:0][WeightW-1:0] credit_q;
  logic [ClientW-1:0] pointer_q;

  logic [NumClients-1:0] with_credit;
  logic [NumClients-1:0] candidate;
  logic reload;
  logic found;
  logic [ClientW-1:0] winner;
  logic [WeightW-1:0] winner_credit;

  for (genvar i = 0; i < NumClients; i++) begin : g_credit
    assign with_credit[i] = request_i[i] && (credit_q[i] != '0);
  end

  assign reload = (with_credit == '0);
  assign candidate = reload ? request_i : with_credit;

  // first candidate at or after the pointer
  always_comb begin
    found  = 1'b0;
    winner = '0;
    for (int unsigned k = 0; k < NumClients; k++) begin
      int unsigned index;
      index = 32'(pointer_q) + k;
      if (index >= NumClients) index = index - NumClients;
      if (!found && candidate[index]) begin
        found  = 1'b1;
        winner = ClientW'(index);
      end
    end
  end

  assign winner_credit = (reload ? Weight[winner] : credit_q[winner]) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q  <= Weight;
      pointer_q <= '0;
    end else if (found) begin
      if (reload) credit_q <= Weight;
      credit_q[winner] <= winner_credit;
      if (winner_credit != '0) begin
        pointer_q <= winner;
      end else begin
        pointer_q <= (32'(winner) == NumClients - 1) ? '0 : winner + 1'b1;
      end
    end
  end

  always_comb begin
    grant_o = '0;
    grant_o[winner] = found;
  end
  assign grant_index_o = winner;
  assign grant_valid_o = found;

  for (genvar i = 0; i < NumClients; i++) begin : g_weight
    `ITH_ASSERT_INIT(weight_nonzero, Weight[i] != '0)
  end
  `ITH_ASSERT(grant_onehot, $onehot0(grant_o))
  `ITH_ASSERT(grant_requested, (grant_o & ~request_i) == '0)
  `ITH_ASSERT(work_conserving, (request_i != '0) |-> found)
  `ITH_ASSERT(pointer_range, 32'(pointer_q) < NumClients)

endmodule
