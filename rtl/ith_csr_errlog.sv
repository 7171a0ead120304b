// Error log: a round-robin arbiter takes one error event per cycle from the
// sources into a register, and the registered event is pushed into a 32-entry
// FIFO. The FIFO keeps its head in a register in front of a one-read one-write
// RAM, so the head can be read in the cycle after it is pushed. A push into a
// full log is dropped and sets the overflow flag, unless a pop frees a place
// in the same cycle.

module ith_csr_errlog
  import ith_pkg::*;
  import ith_csr_pkg::*;
#(
    parameter int unsigned NumSrc = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [NumSrc-1:0] src_valid_i,
    output logic     [NumSrc-1:0] src_ready_o,
    input  err_evt_t [NumSrc-1:0] src_i,

    // accepted event, whether or not it found room in the log
    output logic     evt_valid_o,
    output err_evt_t evt_o,

    input  logic                        pop_i,
    output err_evt_t                    head_o,
    output logic     [ErrlogCountW-1:0] count_o,
    input  logic                        overflow_clr_i,
    output logic                        overflow_o
);

  `include "ith_assert.svh"

  localparam int unsigned SrcW = (NumSrc > 1) ? $clog2(NumSrc) : 1;
  localparam int unsigned PtrW = $clog2(ErrlogDepth);
  localparam int unsigned RamCountW = $clog2(ErrlogDepth + 1);

  // Round-robin arbiter
  logic [  SrcW-1:0] rr_ptr_q;
  logic [NumSrc-1:0] grant;
  logic [  SrcW-1:0] grant_idx;

  always_comb begin
    grant = '0;
    grant_idx = '0;
    for (int unsigned k = 0; k < 2 * NumSrc; k++) begin
      int unsigned idx;
      idx = (k < NumSrc) ? k : k - NumSrc;
      if ((k >= NumSrc || idx >= 32'(rr_ptr_q)) && src_valid_i[idx] && (grant == '0)) begin
        grant[idx] = 1'b1;
        grant_idx  = SrcW'(idx);
      end
    end
  end

  assign src_ready_o = grant;

  logic evt_valid_q;
  err_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q <= '0;
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else begin
      evt_valid_q <= |grant;
      if (|grant) begin
        evt_q <= src_i[grant_idx];
        rr_ptr_q <= (grant_idx == SrcW'(NumSrc - 1)) ? '0 : grant_idx + 1'b1;
      end
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // FIFO, head register in front of the RAM
  logic head_valid_q;
  err_evt_t head_q;
  logic fill_q;
  logic [RamCountW-1:0] ram_count_q;
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [ErrlogCountW-1:0] count;
  logic push, pop, keep, head_free, bypass, ram_we, ram_re;
  err_evt_t ram_rdata;

  assign count = ErrlogCountW'(head_valid_q) + ErrlogCountW'(fill_q) + ErrlogCountW'(ram_count_q);
  assign push = evt_valid_q;
  assign pop = pop_i && head_valid_q;
  assign keep = push && ((count != ErrlogCountW'(ErrlogDepth)) || pop);
  assign head_free = !fill_q && (!head_valid_q || pop);
  assign bypass = head_free && (ram_count_q == '0) && keep;
  assign ram_re = head_free && (ram_count_q != '0);
  assign ram_we = keep && !bypass;

  ith_ram_1r1w #(
      .Depth(ErrlogDepth),
      .Width($bits(err_evt_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(evt_q),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  logic overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
      fill_q <= 1'b0;
      ram_count_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      fill_q <= ram_re;
      if (fill_q) begin
        head_valid_q <= 1'b1;
        head_q <= ram_rdata;
      end else if (bypass) begin
        head_valid_q <= 1'b1;
        head_q <= evt_q;
      end else if (head_free) begin
        head_valid_q <= 1'b0;
      end

      if (ram_we) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_re) rd_ptr_q <= rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + RamCountW'(ram_we) - RamCountW'(ram_re);

      // a drop in the same cycle as the clear keeps the flag
      if (push && !keep) begin
        overflow_q <= 1'b1;
      end else if (overflow_clr_i) begin
        overflow_q <= 1'b0;
      end
    end
  end

  assign head_o = head_valid_q ? head_q : '0;
  assign count_o = count;
  assign overflow_o = overflow_q;

  `ITH_ASSERT(grant_onehot, $onehot0(grant))
  `ITH_ASSERT(grant_only_valid, (grant & ~src_valid_i) == '0)
  `ITH_ASSERT(one_accepted_per_cycle, (|src_valid_i) |-> (|grant))
  `ITH_ASSERT(count_in_range, count <= ErrlogCountW'(ErrlogDepth))
  `ITH_ASSERT(ram_count_in_range, ram_count_q < RamCountW'(ErrlogDepth))
  `ITH_ASSERT(fill_into_empty_head, fill_q |-> !head_valid_q)
  `ITH_ASSERT(ram_behind_head, (ram_count_q != '0) |-> (head_valid_q || fill_q))
  `ITH_ASSERT(no_pop_during_fill, pop_i |-> !fill_q)
  `ITH_ASSERT(full_push_pop_kept, push && pop && (count == ErrlogCountW'(ErrlogDepth)) |-> keep)
  for (genvar s = 0; s < NumSrc; s++) begin : g_src_check
    `ITH_ASSERT_HANDSHAKE(src_handshake, src_valid_i[s], src_ready_o[s], src_i[s])
  end

  `ITH_COVER(push_pop_when_full, push && pop && (count == ErrlogCountW'(ErrlogDepth)))
  `ITH_COVER(drop_when_full, push && !keep)

endmodule
