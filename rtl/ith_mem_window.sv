// Firewall limits of the work region stores. We visit one (context, store)
// pair per cycle and keep, for both slots, the largest burst end offset that
// stays inside the slot and inside the work region. A sweep takes
// 5 * NumCtx cycles, and a context's layout and region can change while it
// runs (a job start), so its limits are marked not valid from the cycle of a
// change until a whole sweep has seen it, at most 5 * NumCtx + 5 cycles. Its
// bursts wait at the fronts meanwhile and are never refused for stale limits.

module ith_mem_window
  import ith_pkg::*;
#(
    parameter  int unsigned NumCtx    = 4,
    localparam int unsigned NumStores = 5
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  region_t [NumCtx-1:0]                                          region_i,
    input  logic    [NumCtx-1:0][NumStores-1:0][OffsetW-1:0]              store_base_i,
    input  logic    [NumCtx-1:0][NumStores-1:0][OffsetW-1:0]              store_slot_i,
    input  logic    [NumCtx-1:0]                                          change_i,
    output logic    [NumCtx-1:0][NumStores-1:0][        1:0][OffsetW-1:0] limit_o,
    output logic    [NumCtx-1:0]                                          valid_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumEntries = NumCtx * NumStores;
  localparam int unsigned IndexW = $clog2(NumEntries);
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned StoreIdxW = $clog2(NumStores);
  localparam int unsigned StartW = OffsetW + 1;
  // A change seen in cycle t is captured by every entry from cycle t + 1 on
  // (the staging store follows the layout a cycle late), and the last entry
  // of that sweep reaches the table three cycles after its capture.
  localparam int unsigned StaleCycles = NumEntries + 4;
  localparam int unsigned StaleW = $clog2(StaleCycles + 1);

  // room left in the region past a slot start, zero when the start is past it
  function automatic logic [OffsetW-1:0] room(input logic [OffsetW-1:0] size,
                                              input logic [StartW-1:0] start);
    logic [StartW:0] diff;
    diff = {2'b00, size} - {1'b0, start};
    room = diff[StartW] ? '0 : diff[OffsetW-1:0];
  endfunction

  logic [IndexW-1:0] index_q;
  logic [CtxIdxW-1:0] sel_ctx_q;
  logic [StoreIdxW-1:0] sel_store_q;

  logic s1_valid_q;
  logic [IndexW-1:0] s1_index_q;
  logic [OffsetW-1:0] s1_base_q;
  logic [OffsetW-1:0] s1_slot_q;
  logic [OffsetW-1:0] s1_work_q;

  logic s2_valid_q;
  logic [IndexW-1:0] s2_index_q;
  logic [StartW-1:0] s2_start0_q;
  logic [StartW-1:0] s2_start1_q;
  logic [OffsetW-1:0] s2_slot_q;
  logic [OffsetW-1:0] s2_work_q;

  logic s3_valid_q;
  logic [IndexW-1:0] s3_index_q;
  logic [OffsetW-1:0] s3_room0_q;
  logic [OffsetW-1:0] s3_room1_q;
  logic [OffsetW-1:0] s3_slot_q;

  logic [NumEntries-1:0][1:0][OffsetW-1:0] table_q;
  logic valid_q;

  // sweep and field select; the table index is ctx * NumStores + store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      sel_ctx_q <= '0;
      sel_store_q <= '0;
      s1_valid_q <= 1'b0;
      s1_index_q <= '0;
      s1_base_q <= '0;
      s1_slot_q <= '0;
      s1_work_q <= '0;
    end else begin
      index_q <= (index_q == IndexW'(NumEntries - 1)) ? '0 : index_q + 1'b1;
      if (sel_store_q == StoreIdxW'(NumStores - 1)) begin
        sel_store_q <= '0;
        sel_ctx_q   <= (sel_ctx_q == CtxIdxW'(NumCtx - 1)) ? '0 : sel_ctx_q + 1'b1;
      end else begin
        sel_store_q <= sel_store_q + 1'b1;
      end
      s1_valid_q <= 1'b1;
      s1_index_q <= index_q;
      s1_base_q  <= store_base_i[sel_ctx_q][sel_store_q];
      s1_slot_q  <= store_slot_i[sel_ctx_q][sel_store_q];
      s1_work_q  <= region_i[sel_ctx_q].work_size;
    end
  end

  // slot starts, room in the region, then the limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_index_q  <= '0;
      s2_start0_q <= '0;
      s2_start1_q <= '0;
      s2_slot_q   <= '0;
      s2_work_q   <= '0;
      s3_valid_q  <= 1'b0;
      s3_index_q  <= '0;
      s3_room0_q  <= '0;
      s3_room1_q  <= '0;
      s3_slot_q   <= '0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      s2_index_q  <= s1_index_q;
      s2_start0_q <= {1'b0, s1_base_q};
      s2_start1_q <= {1'b0, s1_base_q} + {1'b0, s1_slot_q};
      s2_slot_q   <= s1_slot_q;
      s2_work_q   <= s1_work_q;
      s3_valid_q  <= s2_valid_q;
      s3_index_q  <= s2_index_q;
      s3_room0_q  <= room(s2_work_q, s2_start0_q);
      s3_room1_q  <= room(s2_work_q, s2_start1_q);
      s3_slot_q   <= s2_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      valid_q <= 1'b0;
    end else if (s3_valid_q) begin
      table_q[s3_index_q][0] <= (s3_room0_q < s3_slot_q) ? s3_room0_q : s3_slot_q;
      table_q[s3_index_q][1] <= (s3_room1_q < s3_slot_q) ? s3_room1_q : s3_slot_q;
      if (s3_index_q == IndexW'(NumEntries - 1)) valid_q <= 1'b1;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    for (genvar s = 0; s < NumStores; s++) begin : g_store
      assign limit_o[c][s] = table_q[c*NumStores+s];
    end
  end

  // limits of a changed context, not valid until the sweep has seen it
  logic [NumCtx-1:0][StaleW-1:0] stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (change_i[c]) stale_q[c] <= StaleW'(StaleCycles);
        else if (stale_q[c] != '0) stale_q[c] <= stale_q[c] - 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_valid
    assign valid_o[c] = valid_q && !change_i[c] && (stale_q[c] == '0);
  end

  `ITH_ASSERT_INIT(num_ctx_range, NumCtx >= 2 && NumCtx <= MaxCtx)
  `ITH_ASSERT(valid_sticky, valid_q |=> valid_q)
  `ITH_ASSERT(index_in_range, 32'(index_q) < NumEntries)
  `ITH_ASSERT(index_matches, 32'(index_q) == 32'(sel_ctx_q) * NumStores + 32'(sel_store_q))

endmodule
