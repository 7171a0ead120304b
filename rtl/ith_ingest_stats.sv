// Segment statistics of one port. Saturated samples are counted per segment,
// and every column's sample in the stuck band is followed in a RAM word that
// holds its line-0 value and the last line up to which every line matched it.
// Both counts are taken at each line end, so a close reports them over the
// segment's complete lines only.

module ith_ingest_stats
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned CtxIndex = 0
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  stat_op_t   op_i,
    output logic       close_valid_o,
    output seg_close_t close_o
);

  `include "ith_assert.svh"

  localparam logic [CtxW-1:0] Ctx = CtxW'(CtxIndex);

  typedef struct packed {
    logic [LineW-1:0]   run_end;
    logic [SampleW-1:0] value;
  } stuck_word_t;

  // ---------------------------------------------------------------------------
  // Pipeline: compare and read, update, count
  // ---------------------------------------------------------------------------

  stat_op_t op2_q;
  stat_stuck_t stuck3_q;
  stat_ctl_t ctl3_q, ctl4_q;
  logic [1:0] sat_hit, sat_hit3_q, sat_hit4_q;
  logic [1:0] stuck_inc, stuck_inc4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op2_q <= '0;
      stuck3_q <= '0;
      ctl3_q <= '0;
      ctl4_q <= '0;
      sat_hit3_q <= '0;
      sat_hit4_q <= '0;
      stuck_inc4_q <= '0;
    end else begin
      op2_q <= op_i;
      stuck3_q <= op2_q.stuck;
      ctl3_q <= op2_q.ctl;
      ctl4_q <= ctl3_q;
      sat_hit3_q <= sat_hit;
      sat_hit4_q <= sat_hit3_q;
      stuck_inc4_q <= stuck_inc;
    end
  end

  assign sat_hit[0] = op2_q.beat && (op2_q.smp0 >= op2_q.sat_level);
  assign sat_hit[1] = op2_q.beat && (op2_q.smp1 >= op2_q.sat_level);

  // A column comes back on the next line, which after a short line can be the
  // very next beat. Its read then meets the write of the previous beat in the
  // same cycle and returns the old word, so that write is forwarded. Columns
  // without a line-0 value in this segment are never read.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic read;
    logic write;
    logic same;
    logic forward_q;
    logic [StuckAddrW-1:0] forward_addr_q;
    stuck_word_t forward_word_q;
    stuck_word_t rdata;
    stuck_word_t word;
    stuck_word_t wdata;

    assign read = op2_q.stuck.valid[b] && (op2_q.stuck.line != '0);

    ith_ram_1r1w #(
        .Depth(StuckDepth),
        .Width($bits(stuck_word_t))
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write),
        .waddr_i(stuck3_q.addr[b]),
        .wdata_i(wdata),
        .re_i   (read),
        .raddr_i(op2_q.stuck.addr[b]),
        .rdata_o(rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_q <= 1'b0;
        forward_addr_q <= '0;
        forward_word_q <= '0;
      end else begin
        forward_q <= write;
        forward_addr_q <= stuck3_q.addr[b];
        forward_word_q <= wdata;
      end
    end

    assign word = (forward_q && (forward_addr_q == stuck3_q.addr[b])) ? forward_word_q : rdata;
    assign same = (word.run_end == stuck3_q.line - LineW'(1)) && (word.value == stuck3_q.value[b]);
    assign wdata = '{run_end: stuck3_q.line, value: stuck3_q.value[b]};
    assign write = stuck3_q.valid[b] && ((stuck3_q.line == '0) || same);
    assign stuck_inc[b] = stuck3_q.valid[b] && (stuck3_q.line != '0) && same;
  end

  // ---------------------------------------------------------------------------
  // Counts and close record
  // ---------------------------------------------------------------------------

  logic [CountW-1:0] sat_total_q, sat_line_q, sat_total_d, sat_line_d, rec_sat;
  logic [StuckCntW-1:0] stuck_run_q, stuck_line_q, stuck_run_d, stuck_line_d, rec_stuck;

  always_comb begin
    sat_total_d  = sat_total_q;
    sat_line_d   = sat_line_q;
    stuck_run_d  = stuck_run_q;
    stuck_line_d = stuck_line_q;

    // a filled line ends before the beat
    if (ctl4_q.pre_commit) begin
      sat_line_d   = sat_total_d;
      stuck_line_d = stuck_run_d;
      stuck_run_d  = '0;
    end
    rec_sat   = sat_line_d;
    rec_stuck = stuck_line_d;

    if (ctl4_q.seg_start) begin
      sat_total_d  = '0;
      sat_line_d   = '0;
      stuck_run_d  = '0;
      stuck_line_d = '0;
    end
    sat_total_d = sat_total_d + CountW'(sat_hit4_q[0]) + CountW'(sat_hit4_q[1]);
    stuck_run_d = stuck_run_d + StuckCntW'(stuck_inc4_q[0]) + StuckCntW'(stuck_inc4_q[1]);

    if (ctl4_q.line_end) begin
      sat_line_d   = sat_total_d;
      stuck_line_d = stuck_run_d;
      stuck_run_d  = '0;
    end
    if (ctl4_q.post_close) begin
      rec_sat   = sat_line_d;
      rec_stuck = stuck_line_d;
    end
    if (ctl4_q.lines == '0) begin
      rec_sat   = '0;
      rec_stuck = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_total_q  <= '0;
      sat_line_q   <= '0;
      stuck_run_q  <= '0;
      stuck_line_q <= '0;
    end else begin
      sat_total_q  <= sat_total_d;
      sat_line_q   <= sat_line_d;
      stuck_run_q  <= stuck_run_d;
      stuck_line_q <= stuck_line_d;
    end
  end

  assign close_valid_o = ctl4_q.pre_close || ctl4_q.post_close;
  assign close_o = '{
          ctx: Ctx,
          slot: ctl4_q.slot,
          lines: ctl4_q.lines,
          flags: ctl4_q.flags,
          sat_count: rec_sat,
          stuck_count: rec_stuck
      };

  `ITH_ASSERT(one_close_per_beat, !(op_i.ctl.pre_close && op_i.ctl.post_close))
  `ITH_ASSERT(stuck_pair_one_word,
              op_i.stuck.valid == 2'b11 |-> (op_i.stuck.addr[0] == op_i.stuck.addr[1]))

endmodule
