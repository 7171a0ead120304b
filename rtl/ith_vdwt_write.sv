// Group buffer and coefficient store writer of ith_vdwt. Every job has a ring
// of four group columns. Buffer A holds what V1 writes (everything at Lxy 0
// and 1, the level-1 details above), buffer B the LL1 square that V2 and V3
// fill at Lxy 2 and 3. A finished group row leaves as one 8-beat burst per
// band (beat y holds local row y), and then frees its rows of the slot.
// The two banks of a pair of lanes share one 64-bit RAM, and every RAM input
// comes from a register of its own group of RAMs, one cycle after its source.

module ith_vdwt_write
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter  int unsigned NumCtx  = 4,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned AddrAW  = CtxIdxW + 2 + 3 + 2 + 1,
    localparam int unsigned AddrBW  = CtxIdxW + 2 + 2 + 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // per job geometry
    input  logic       [ NumCtx-1:0][       8:0] w8_i,
    input  logic       [ NumCtx-1:0][       8:0] nb_i,
    input  logic       [ NumCtx-1:0][       4:0] bb_i,
    input  logic       [ NumCtx-1:0][       3:0] bands_i,
    input  logic       [ NumCtx-1:0]             use_b_i,
    input  logic       [ NumCtx-1:0][  CtxW-1:0] ctx_i,
    input  logic       [ NumCtx-1:0][ SlotW-1:0] slot_i,
    // buffer A: bank {x, band parity, y[2], y[0]}, address {job, ring, gr, band / 2, y[1]}
    input  logic       [       63:0]             a_we_i,
    input  logic       [       63:0][AddrAW-1:0] a_addr_i,
    input  logic       [       63:0][ WordW-1:0] a_data_i,
    // buffer B: bank {x, band parity, y, gr[0]}, address {job, ring, gr / 2, band / 2}
    input  logic       [       63:0]             b_we_i,
    input  logic       [       63:0][AddrBW-1:0] b_addr_i,
    input  logic       [       63:0][ WordW-1:0] b_data_i,
    // finished group rows
    input  logic                                 row_valid_i,
    output logic                                 row_ready_o,
    input  logic       [CtxIdxW-1:0]             row_job_i,
    input  logic       [        1:0]             row_ring_i,
    input  logic       [        7:0]             row_gc_i,
    input  logic       [        2:0]             row_gr_i,
    input  logic                                 row_last_i,
    output logic                                 drain_valid_o,
    output logic                                 free_valid_o,
    output logic       [CtxIdxW-1:0]             drain_job_o,
    output logic       [        1:0]             drain_ring_o,
    output logic       [        2:0]             drain_row_o,
    output logic                                 done_valid_o,
    output logic       [CtxIdxW-1:0]             done_job_o,
    output logic                                 issue_valid_o,
    output logic       [CtxIdxW-1:0]             issue_job_o,
    // memory
    output logic                                 wr_req_valid_o,
    input  logic                                 wr_req_ready_i,
    output mem_req_t                             wr_req_o,
    output logic                                 wr_data_valid_o,
    input  logic                                 wr_data_ready_i,
    output mem_wdata_t                           wr_data_o,
    input  logic                                 wr_done_i
);

  `include "ith_assert.svh"

  localparam int unsigned ReqDepth = 8;
  localparam int unsigned ReqCntW = $clog2(ReqDepth + 1);
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned DoneDepth = 64;
  localparam int unsigned DoneCntW = $clog2(DoneDepth + 1);

  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [1:0]         ring;
    logic [7:0]         gc;
    logic [2:0]         gr;
    logic               last;
  } row_t;

  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [1:0]         ring;
    logic [2:0]         gr;
    logic [2:0]         band;
    logic               row_last;
    logic               last;
  } burst_t;

  // Buffers. A pair {x, y[2], y[0]} of A holds banks {x, lane, y[2], y[0]},
  // a pair {x, y, gr[0]} of B banks {x, lane, y, gr[0]}, lane 1 in the upper
  // half. The two pairs of a write group differ in y[2] (A) or y[1] (B) and
  // see one address in any cycle, because the main and the tail row of a
  // result differ in the other bits. Each address register loads only when
  // its group is used, which also keeps synthesis from merging the copies.
  localparam int unsigned NumPairs = 32;
  localparam int unsigned PairW = 2 * WordW;

  logic [NumPairs-1:0] a_we_q, b_we_q, a_re_q, b_re_q, a_re_d, b_re_d;
  logic [15:0][AddrAW-1:0] a_waddr_q;
  logic [3:0][AddrAW-1:0] a_raddr_q;
  logic [15:0][AddrBW-1:0] b_waddr_q;
  logic [7:0][AddrBW-1:0] b_raddr_q;
  logic [AddrAW-1:0] a_raddr_d;
  logic [AddrBW-1:0] b_raddr_d;
  logic [NumPairs-1:0][PairW-1:0] a_wdata_q, b_wdata_q, a_rdata, b_rdata;

  function automatic logic [5:0] a_bank(logic [4:0] pair, logic lane);
    return {pair[4:2], lane, pair[1:0]};
  endfunction

  function automatic logic [5:0] b_bank(logic [4:0] pair, logic lane);
    return {pair[4:3], lane, pair[2:0]};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_we_q <= '0;
      b_we_q <= '0;
      a_re_q <= '0;
      b_re_q <= '0;
    end else begin
      for (int p = 0; p < int'(NumPairs); p++) begin
        a_we_q[p] <= a_we_i[a_bank(5'(p), 1'b0)];
        b_we_q[p] <= b_we_i[b_bank(5'(p), 1'b0)];
      end
      a_re_q <= a_re_d;
      b_re_q <= b_re_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < int'(NumPairs); p++) begin
      if (a_we_i[a_bank(5'(p), 1'b0)]) begin
        a_wdata_q[p] <= {a_data_i[a_bank(5'(p), 1'b1)], a_data_i[a_bank(5'(p), 1'b0)]};
      end
      if (b_we_i[b_bank(5'(p), 1'b0)]) begin
        b_wdata_q[p] <= {b_data_i[b_bank(5'(p), 1'b1)], b_data_i[b_bank(5'(p), 1'b0)]};
      end
    end
    for (int g = 0; g < 16; g++) begin
      logic [5:0] first, second;
      first  = a_bank({3'(g >> 1), 1'b0, 1'(g)}, 1'b0);
      second = a_bank({3'(g >> 1), 1'b1, 1'(g)}, 1'b0);
      if (a_we_i[first]) a_waddr_q[g] <= a_addr_i[first];
      else if (a_we_i[second]) a_waddr_q[g] <= a_addr_i[second];
      first  = b_bank({2'(g >> 2), 1'b0, 2'(g)}, 1'b0);
      second = b_bank({2'(g >> 2), 1'b1, 2'(g)}, 1'b0);
      if (b_we_i[first]) b_waddr_q[g] <= b_addr_i[first];
      else if (b_we_i[second]) b_waddr_q[g] <= b_addr_i[second];
    end
    for (int g = 0; g < 4; g++) begin
      if (a_re_d[g]) a_raddr_q[g] <= a_raddr_d;
    end
    for (int g = 0; g < 8; g++) begin
      if (b_re_d[g]) b_raddr_q[g] <= b_raddr_d;
    end
  end

  for (genvar p = 0; p < int'(NumPairs); p++) begin : g_bank
    ith_ram_1r1w #(
        .Depth(1 << AddrAW),
        .Width(PairW)
    ) u_a (
        .clk_i  (clk_i),
        .we_i   (a_we_q[p]),
        .waddr_i(a_waddr_q[{p[4:2], p[0]}]),
        .wdata_i(a_wdata_q[p]),
        .re_i   (a_re_q[p]),
        .raddr_i(a_raddr_q[p%4]),
        .rdata_o(a_rdata[p])
    );

    ith_ram_1r1w #(
        .Depth(1 << AddrBW),
        .Width(PairW)
    ) u_b (
        .clk_i  (clk_i),
        .we_i   (b_we_q[p]),
        .waddr_i(b_waddr_q[{p[4:3], p[1:0]}]),
        .wdata_i(b_wdata_q[p]),
        .re_i   (b_re_q[p]),
        .raddr_i(b_raddr_q[p%8]),
        .rdata_o(b_rdata[p])
    );
  end

  // finished group rows
  row_t row_in, row_head;
  logic row_valid, row_pop;
  logic [$clog2(NumCtx*4+1)-1:0] row_count;

  assign row_in.job  = row_job_i;
  assign row_in.ring = row_ring_i;
  assign row_in.gc   = row_gc_i;
  assign row_in.gr   = row_gr_i;
  assign row_in.last = row_last_i;

  ith_fifo #(
      .Width($bits(row_t)),
      .Depth(NumCtx * 4)
  ) u_row_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (row_valid_i),
      .in_ready_o (row_ready_o),
      .in_data_i  (row_in),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head),
      .count_o    (row_count)
  );

  // bursts of the head group row, one a band
  logic [2:0] band_q;
  logic seq_go, seq_last_band;
  logic [2:0] pipe_valid_q;
  logic [ReqCntW-1:0] req_count, job_count;
  logic [ReqCntW:0] pipe_load;
  logic done_room;
  logic [DoneCntW-1:0] done_count;

  assign pipe_load = (ReqCntW + 1)'((job_count > req_count) ? job_count : req_count) +
      (ReqCntW + 1)'(pipe_valid_q[0]) + (ReqCntW + 1)'(pipe_valid_q[1]) +
      (ReqCntW + 1)'(pipe_valid_q[2]);
  assign done_room = done_count < DoneCntW'(DoneDepth - ReqDepth - 4);
  assign seq_go = row_valid && (pipe_load < (ReqCntW + 1)'(ReqDepth)) && done_room;
  assign seq_last_band = ({1'b0, band_q} == bands_i[row_head.job] - 1'b1);
  assign row_pop = seq_go && seq_last_band;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_q <= '0;
    end else if (seq_go) begin
      band_q <= seq_last_band ? '0 : band_q + 1'b1;
    end
  end

  // offset ((gr * W8 + gc) * NB + 8 bb + band) * 256
  burst_t p_burst_q[3];
  row_t p_row_q[2];
  logic [10:0] group_q;
  logic [19:0] unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pipe_valid_q <= '0;
    else pipe_valid_q <= {pipe_valid_q[1:0], seq_go};
  end

  always_ff @(posedge clk_i) begin
    p_burst_q[0].job <= row_head.job;
    p_burst_q[0].ring <= row_head.ring;
    p_burst_q[0].gr <= row_head.gr;
    p_burst_q[0].band <= band_q;
    p_burst_q[0].row_last <= seq_last_band;
    p_burst_q[0].last <= seq_last_band && row_head.last;
    p_row_q[0] <= row_head;
    p_burst_q[1] <= p_burst_q[0];
    p_row_q[1] <= p_row_q[0];
    p_burst_q[2] <= p_burst_q[1];
    group_q <= 11'(p_burst_q[0].gr * w8_i[p_row_q[0].job]) + 11'(p_row_q[0].gc);
    unit_q <= 20'(group_q * nb_i[p_row_q[1].job]);
  end

  mem_req_t req_in, req_head;
  burst_t job_head;
  logic req_valid, job_valid, job_pop, req_in_ready, job_in_ready, req_fire;

  assign req_in.ctx = ctx_i[p_burst_q[2].job];
  assign req_in.store = STORE_COEF;
  assign req_in.slot = slot_i[p_burst_q[2].job];
  assign req_in.offset = OffsetW'({
    unit_q + 20'({bb_i[p_burst_q[2].job], p_burst_q[2].band}), 8'h00
  });
  assign req_in.beats_m1 = 3'd7;

  ith_fifo #(
      .Width($bits(mem_req_t)),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pipe_valid_q[2]),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_in),
      .out_valid_o(req_valid),
      .out_ready_i(wr_req_ready_i),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  ith_fifo #(
      .Width($bits(burst_t)),
      .Depth(ReqDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pipe_valid_q[2]),
      .in_ready_o (job_in_ready),
      .in_data_i  (p_burst_q[2]),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    (job_count)
  );

  assign wr_req_valid_o = req_valid;
  assign wr_req_o = req_head;
  assign req_fire = req_valid && wr_req_ready_i;

  // a burst's job waits for its wr_done in issue order
  logic [CtxIdxW-1:0] done_head;
  logic done_out_valid, done_in_ready;

  ith_fifo #(
      .Width(CtxIdxW),
      .Depth(DoneDepth)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire),
      .in_ready_o (done_in_ready),
      .in_data_i  (req_head.ctx[CtxIdxW-1:0]),
      .out_valid_o(done_out_valid),
      .out_ready_i(wr_done_i),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  assign issue_valid_o = req_fire;
  assign issue_job_o = req_head.ctx[CtxIdxW-1:0];
  assign done_valid_o = wr_done_i && done_out_valid;
  assign done_job_o = done_head;

  // The head burst moves into a register before any RAM address is formed
  // from it, so the job queue's read pointer drives only that register.
  burst_t cur_q;
  logic cur_valid_q, cur_done, cur_load;

  // data beats of accepted requests
  logic [ReqCntW:0] accepted_q;
  logic [2:0] beat_q;
  logic rd_issue, rd_pend_q, rd_out_q;
  logic [OutCntW-1:0] out_count;
  logic out_in_ready;

  typedef struct packed {
    logic       last;
    logic [2:0] y;
    logic       use_b;
    logic       band0;
    logic       gr0;
  } rd_meta_t;

  rd_meta_t meta_pend_q, meta_out_q;
  mem_wdata_t out_in;

  assign rd_issue = cur_valid_q && (accepted_q != '0) &&
      ((OutCntW + 1)'(out_count) + (OutCntW + 1)'(rd_pend_q) + (OutCntW + 1)'(rd_out_q) <
       (OutCntW + 1)'(OutDepth - 1));
  assign cur_done = rd_issue && (beat_q == 3'd7);
  assign cur_load = job_valid && (!cur_valid_q || cur_done);
  assign job_pop = cur_load;
  assign a_raddr_d = {cur_q.job, cur_q.ring, cur_q.gr, cur_q.band[2:1], beat_q[1]};
  assign b_raddr_d = {cur_q.job, cur_q.ring, cur_q.gr[2:1], cur_q.band[2:1]};

  // every x of a read group is read together
  always_comb begin
    for (int p = 0; p < int'(NumPairs); p++) begin
      logic [2:0] group;
      group = 3'(p);
      a_re_d[p] = rd_issue && (group[1] == beat_q[2]) && (group[0] == beat_q[0]);
      b_re_d[p] = rd_issue && !beat_q[2] && (group[2:1] == beat_q[1:0]) &&
          (group[0] == cur_q.gr[0]);
    end
  end

  // slot events leave one cycle after the burst's last read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_o <= 1'b0;
      free_valid_o  <= 1'b0;
      drain_job_o   <= '0;
      drain_ring_o  <= '0;
      drain_row_o   <= '0;
    end else begin
      drain_valid_o <= cur_done && cur_q.row_last;
      free_valid_o  <= cur_done && cur_q.last;
      drain_job_o   <= cur_q.job;
      drain_ring_o  <= cur_q.ring;
      drain_row_o   <= cur_q.gr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      accepted_q <= '0;
      beat_q <= '0;
      rd_pend_q <= 1'b0;
      rd_out_q <= 1'b0;
      meta_pend_q <= '0;
      meta_out_q <= '0;
    end else begin
      if (cur_load) begin
        cur_valid_q <= 1'b1;
        cur_q <= job_head;
      end else if (cur_done) begin
        cur_valid_q <= 1'b0;
      end
      accepted_q <= accepted_q + (ReqCntW + 1)'(req_fire) - (ReqCntW + 1)'(cur_done);
      if (rd_issue) beat_q <= beat_q + 1'b1;
      rd_pend_q <= rd_issue;
      rd_out_q  <= rd_pend_q;
      if (rd_issue) begin
        meta_pend_q.last <= (beat_q == 3'd7);
        meta_pend_q.y <= beat_q;
        meta_pend_q.use_b <= use_b_i[cur_q.job];
        meta_pend_q.band0 <= cur_q.band[0];
        meta_pend_q.gr0 <= cur_q.gr[0];
      end
      if (rd_pend_q) meta_out_q <= meta_pend_q;
    end
  end

  always_comb begin
    logic [2:0] y;
    logic half;
    y = meta_out_q.y;
    half = meta_out_q.band0;
    out_in.strb = '1;
    out_in.last = meta_out_q.last;
    for (int x = 0; x < 8; x++) begin
      out_in.data[x*WordW+:WordW] = a_rdata[{3'(x), y[2], y[0]}][half*WordW+:WordW];
      if (meta_out_q.use_b && !y[2] && x < 4) begin
        out_in.data[x*WordW+:WordW] = b_rdata[{2'(x), y[1:0], meta_out_q.gr0}][half*WordW+:WordW];
      end
    end
  end

  ith_fifo #(
      .Width($bits(mem_wdata_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_out_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (wr_data_o),
      .count_o    (out_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  // the row queue is pushed only when it has room, so its count is not needed
  logic unused_count;
  assign unused_count = ^row_count;
  // verilator lint_on UNUSEDSIGNAL

  `ITH_ASSERT(done_fifo_room, req_fire |-> done_in_ready)
  `ITH_ASSERT(req_fifo_never_full, pipe_valid_q[2] |-> req_in_ready && job_in_ready)
  `ITH_ASSERT(out_fifo_never_full, rd_out_q |-> out_in_ready)
  for (genvar p = 0; p < int'(NumPairs); p++) begin : g_pair_check
    `ITH_ASSERT(a_lanes_together, a_we_i[a_bank(5'(p), 1'b0)] == a_we_i[a_bank(5'(p), 1'b1)])
    `ITH_ASSERT(b_lanes_together, b_we_i[b_bank(5'(p), 1'b0)] == b_we_i[b_bank(5'(p), 1'b1)])
  end

  for (genvar g = 0; g < 16; g++) begin : g_group_check
    localparam logic [5:0] AFirst = {3'(g >> 1), 1'b0, 1'b0, 1'(g)};
    localparam logic [5:0] ASecond = {3'(g >> 1), 1'b0, 1'b1, 1'(g)};
    localparam logic [5:0] BFirst = {2'(g >> 2), 1'b0, 1'b0, 2'(g)};
    localparam logic [5:0] BSecond = {2'(g >> 2), 1'b0, 1'b1, 2'(g)};
    `ITH_ASSERT(a_group_one_address,
                a_we_i[AFirst] && a_we_i[ASecond] |-> a_addr_i[AFirst] == a_addr_i[ASecond])
    `ITH_ASSERT(b_group_one_address,
                b_we_i[BFirst] && b_we_i[BSecond] |-> b_addr_i[BFirst] == b_addr_i[BSecond])
  end
  `ITH_ASSERT(done_known, wr_done_i |-> done_out_valid)
  `ITH_ASSERT_HANDSHAKE(wr_req_hs, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data_hs, wr_data_valid_o, wr_data_ready_i, wr_data_o)

endmodule
