// Chunk lists and length records. Pending cutoffs of every codeword form a
// linked list through a RAM indexed by chunk number, which is unique within a
// group, so the store never fills. Each run from the resolver pops its count
// of chunks from the head of its codeword's list, one length record a cycle.
// The second entry of each list is cached so that back-to-back pops of one
// list only wait for the RAM read of the third.

module ith_mqc_walk
  import ith_pkg::*;
  import ith_mqc_pkg::*;
#(
    parameter int unsigned NumCw = MaxClasses
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 append_valid_i,
    input  logic    [ClassW-1:0] append_cw_i,
    input  logic    [ChunkW-1:0] append_chunk_i,
    input  logic                 clear_i,
    input  logic                 run_valid_i,
    output logic                 run_ready_o,
    input  mq_run_t              run_i,
    output logic                 len_valid_o,
    input  logic                 len_ready_i,
    output mq_len_t              len_o
);

  `include "ith_assert.svh"

  localparam int unsigned LinkAddrW = $clog2(MaxChunks);

  logic [NumCw-1:0][ChunkW-1:0] head_q;
  logic [NumCw-1:0][ChunkW-1:0] second_q;
  logic [NumCw-1:0][ChunkW-1:0] tail_q;
  logic [NumCw-1:0][CutCntW-1:0] count_q;

  // Read of a list's third entry, in flight for one cycle
  logic fetch_valid_q;
  logic [ClassW-1:0] fetch_cw_q;
  logic [ChunkW-1:0] link_rdata;

  logic [CutCntW-1:0] done_q;

  // Pop
  logic pop;
  logic [ClassW-1:0] pop_cw;
  logic [ChunkW-1:0] pop_second;
  logic fetch;
  logic [ChunkW-1:0] fetch_addr;

  assign pop = run_valid_i && len_ready_i;
  assign pop_cw = run_i.cw;
  assign pop_second = (fetch_valid_q && (fetch_cw_q == pop_cw)) ? link_rdata : second_q[pop_cw];
  assign fetch = pop && (count_q[pop_cw] >= CutCntW'(3));
  assign fetch_addr = pop_second;

  assign len_valid_o = run_valid_i;
  assign len_o = '{cw: run_i.cw, chunk: head_q[run_i.cw], len: run_i.len};
  assign run_ready_o = pop && (done_q + 1'b1 == run_i.count);

  // Append after the pop of the same cycle
  logic [CutCntW-1:0] append_count;
  logic link_write;

  assign append_count = count_q[append_cw_i] - CutCntW'(pop && (pop_cw == append_cw_i));
  assign link_write   = append_valid_i && (append_count != '0);

  ith_ram_1r1w #(
      .Depth(MaxChunks),
      .Width(ChunkW)
  ) u_links (
      .clk_i  (clk_i),
      .we_i   (link_write),
      .waddr_i(tail_q[append_cw_i][LinkAddrW-1:0]),
      .wdata_i(append_chunk_i),
      .re_i   (fetch),
      .raddr_i(fetch_addr[LinkAddrW-1:0]),
      .rdata_o(link_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      second_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_cw_q <= '0;
      done_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      fetch_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      if (fetch_valid_q) begin
        second_q[fetch_cw_q] <= link_rdata;
      end
      fetch_valid_q <= fetch;
      fetch_cw_q <= pop_cw;

      if (pop) begin
        head_q[pop_cw] <= pop_second;
        count_q[pop_cw] <= count_q[pop_cw] - 1'b1;
        done_q <= run_ready_o ? '0 : done_q + 1'b1;
      end

      if (append_valid_i) begin
        unique case (append_count)
          CutCntW'(0): head_q[append_cw_i] <= append_chunk_i;
          CutCntW'(1): second_q[append_cw_i] <= append_chunk_i;
          default: ;
        endcase
        tail_q[append_cw_i]  <= append_chunk_i;
        count_q[append_cw_i] <= append_count + 1'b1;
      end
    end
  end

  `ITH_ASSERT(pop_from_list, pop |-> count_q[pop_cw] != '0)
  `ITH_ASSERT(no_clear_with_runs, clear_i |-> !run_valid_i)
  `ITH_ASSERT(run_count_nonzero, run_valid_i |-> run_i.count != '0)
  `ITH_ASSERT(link_write_not_fetched, link_write && fetch |-> tail_q[append_cw_i] != fetch_addr)
  `ITH_ASSERT_HANDSHAKE(len_hs, len_valid_o, len_ready_i, len_o)

endmodule
