// Free bytes of each output ring, from registered RING_WRITE and RING_READ.
// The room is three clocks old. A late RING_READ only understates it, and a
// late RING_WRITE is covered by sched, which keeps counting a packet's budget
// until the moved pointer has reached this output.

module ith_sched_ring
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx  = 4,
    parameter bit          Archive = 1'b0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [NumCtx-1:0][31:0] ring_write_i,
    input  logic [NumCtx-1:0][31:0] ring_read_i,
    input  logic [NumCtx-1:0][31:0] ring_size_i,
    output logic [NumCtx-1:0][31:0] ring_free_o
);

  `include "ith_assert.svh"

  // 32 bytes of every ring tell full from empty
  localparam logic [32:0] Guard = 33'd32;

  logic [NumCtx-1:0][31:0] write_q, read_q;
  logic [NumCtx-1:0][32:0] limit_q;
  logic [NumCtx-1:0][32:0] diff_q;
  logic [NumCtx-1:0] empty_q;
  logic [NumCtx-1:0][31:0] free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      limit_q <= '0;
      diff_q  <= '0;
      empty_q <= '1;
      free_q  <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        logic [33:0] ahead, behind, free;

        // pointers
        write_q[c] <= ring_write_i[c];
        read_q[c]  <= ring_read_i[c];
        limit_q[c] <= {1'b0, ring_size_i[c]} - Guard;

        // bytes in use before the wrap
        diff_q[c]  <= {1'b0, write_q[c]} - {1'b0, read_q[c]};
        empty_q[c] <= (write_q[c] == read_q[c]);

        // When RING_WRITE has wrapped below RING_READ the ring holds
        // diff + size bytes, so the free bytes are -diff - 32 and the size
        // drops out.
        ahead  = {limit_q[c][32], limit_q[c]} - {diff_q[c][32], diff_q[c]};
        behind = -{diff_q[c][32], diff_q[c]} - {1'b0, Guard};
        free   = diff_q[c][32] ? behind : ahead;
        if (Archive || empty_q[c]) begin
          // An empty ring counts as room for any packet, because one larger
          // than the ring becomes a stub and must not wait. An archive job
          // buffer never waits for space.
          free_q[c] <= '1;
        end else if (free[33] || free == '0) begin
          free_q[c] <= '0;
        end else begin
          free_q[c] <= free[31:0];
        end
      end
    end
  end

  assign ring_free_o = free_q;

`ifndef SYNTHESIS
  // free bytes of the live pointers, for the check below
  logic [NumCtx-1:0][31:0] true_free;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic [31:0] used;
      used = ring_write_i[c] - ring_read_i[c];
      if (ring_write_i[c] < ring_read_i[c]) used = used + ring_size_i[c];
      if (used == '0 || Archive) begin
        true_free[c] = '1;
      end else begin
        true_free[c] = (ring_size_i[c] > used + 32'd32) ? ring_size_i[c] - used - 32'd32 : '0;
      end
    end
  end

  // The offered room never exceeds the true room once RING_WRITE and the ring
  // size have been still for the three clocks they take to reach the output.
  // RING_READ may move freely.
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    `ITH_ASSERT(room_never_above_true,
                $stable(
                    {ring_write_i[c], ring_size_i[c]}
                ) && $past(
                    {ring_write_i[c], ring_size_i[c]}, 2
                ) == {ring_write_i[c], ring_size_i[c]} && $past(
                    {ring_write_i[c], ring_size_i[c]}, 3
                ) == {ring_write_i[c], ring_size_i[c]} |-> ring_free_o[c] <= true_free[c])
  end
`endif

endmodule
