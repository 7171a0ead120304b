// Reset synchronizer: asynchronous assertion, release after Stages clocks.
// The last stage is built Copies times, so every branch of the reset tree
// starts at its own flop and leaves reset in the same cycle as the others.

module ith_reset_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Copies = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [Copies-1:0] rst_no
);

  `include "ith_assert.svh"

  `ITH_ASSERT_INIT(two_stages_or_more, Stages >= 2)

  logic [Stages-2:0] sync_q;
  logic [Copies-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= (Stages - 1)'({sync_q, 1'b1});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= {Copies{sync_q[Stages-2]}};
    end
  end

  assign rst_no = last_q;

  // every branch leaves reset in the same cycle
  `ITH_ASSERT(branches_agree, (last_q == '0) || (last_q == '1))

endmodule
