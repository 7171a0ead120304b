// Group buffer and coefficient store writer of ith_vdwt. Every job has a ring
// of four group columns. Buffer A holds what V1 writes (everything at Lxy 0
// and 1, the level-1 details above), buffer B the LL1 square that V2 and V3
// fill at Lxy 2 and 3. A finished group column leaves as one 8-beat burst per
// group and band (beat y holds local row y), and then frees its ring slot.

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
    input  logic       [ NumCtx-1:0][       3:0] gr_count_i,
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
    // finished group columns
    input  logic                                 col_valid_i,
    output logic                                 col_ready_o,
    input  logic       [CtxIdxW-1:0]             col_job_i,
    input  logic       [        1:0]             col_ring_i,
    input  logic       [        7:0]             col_gc_i,
    output logic                                 row_valid_o,
    output logic                                 free_valid_o,
    output logic       [CtxIdxW-1:0]             free_job_o,
    output logic       [        1:0]             free_ring_o,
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
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  localparam int unsigned DoneDepth = 64;
  localparam int unsigned DoneCntW = $clog2(DoneDepth + 1);

  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [1:0]         ring;
    logic [7:0]         gc;
  } col_t;

  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [1:0]         ring;
    logic [2:0]         gr;
    logic [2:0]         band;
    logic               row_last;
    logic               last;
  } burst_t;

  // buffers
  logic [63:0] a_re, b_re;
  logic [AddrAW-1:0] a_raddr;
  logic [AddrBW-1:0] b_raddr;
  logic [63:0][WordW-1:0] a_rdata, b_rdata;

  for (genvar b = 0; b < 64; b++) begin : g_bank
    ith_ram_1r1w #(
        .Depth(1 << AddrAW),
        .Width(WordW)
    ) u_a (
        .clk_i  (clk_i),
        .we_i   (a_we_i[b]),
        .waddr_i(a_addr_i[b]),
        .wdata_i(a_data_i[b]),
        .re_i   (a_re[b]),
        .raddr_i(a_raddr),
        .rdata_o(a_rdata[b])
    );

    ith_ram_1r1w #(
        .Depth(1 << AddrBW),
        .Width(WordW)
    ) u_b (
        .clk_i  (clk_i),
        .we_i   (b_we_i[b]),
        .waddr_i(b_addr_i[b]),
        .wdata_i(b_data_i[b]),
        .re_i   (b_re[b]),
        .raddr_i(b_raddr),
        .rdata_o(b_rdata[b])
    );
  end

  // finished columns
  col_t col_in, col_head;
  logic col_valid, col_pop;
  logic [$clog2(NumCtx*4+1)-1:0] col_count;

  assign col_in.job  = col_job_i;
  assign col_in.ring = col_ring_i;
  assign col_in.gc   = col_gc_i;

  ith_fifo #(
      .Width($bits(col_t)),
      .Depth(NumCtx * 4)
  ) u_col_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (col_valid_i),
      .in_ready_o (col_ready_o),
      .in_data_i  (col_in),
      .out_valid_o(col_valid),
      .out_ready_i(col_pop),
      .out_data_o (col_head),
      .count_o    (col_count)
  );

  // bursts of the head column: group rows, then bands
  logic [2:0] gr_q, band_q;
  logic seq_go, seq_last_band, seq_last_gr;
  logic [2:0] pipe_valid_q;
  logic [ReqCntW-1:0] req_count, job_count;
  logic [ReqCntW:0] pipe_load;
  logic done_room;
  logic [DoneCntW-1:0] done_count;

  assign pipe_load = (ReqCntW + 1)'((job_count > req_count) ? job_count : req_count) +
      (ReqCntW + 1)'(pipe_valid_q[0]) + (ReqCntW + 1)'(pipe_valid_q[1]) +
      (ReqCntW + 1)'(pipe_valid_q[2]);
  assign done_room = done_count < DoneCntW'(DoneDepth - ReqDepth - 4);
  assign seq_go = col_valid && (pipe_load < (ReqCntW + 1)'(ReqDepth)) && done_room;
  assign seq_last_band = ({1'b0, band_q} == bands_i[col_head.job] - 1'b1);
  assign seq_last_gr = ({1'b0, gr_q} == gr_count_i[col_head.job] - 1'b1);
  assign col_pop = seq_go && seq_last_band && seq_last_gr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gr_q   <= '0;
      band_q <= '0;
    end else if (seq_go) begin
      if (seq_last_band) begin
        band_q <= '0;
        gr_q   <= seq_last_gr ? '0 : gr_q + 1'b1;
      end else begin
        band_q <= band_q + 1'b1;
      end
    end
  end

  // offset ((gr * W8 + gc) * NB + 8 bb + band) * 256
  burst_t p_burst_q[3];
  col_t p_col_q[2];
  logic [10:0] group_q;
  logic [19:0] unit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pipe_valid_q <= '0;
    else pipe_valid_q <= {pipe_valid_q[1:0], seq_go};
  end

  always_ff @(posedge clk_i) begin
    p_burst_q[0].job <= col_head.job;
    p_burst_q[0].ring <= col_head.ring;
    p_burst_q[0].gr <= gr_q;
    p_burst_q[0].band <= band_q;
    p_burst_q[0].row_last <= seq_last_band;
    p_burst_q[0].last <= seq_last_band && seq_last_gr;
    p_col_q[0] <= col_head;
    p_burst_q[1] <= p_burst_q[0];
    p_col_q[1] <= p_col_q[0];
    p_burst_q[2] <= p_burst_q[1];
    group_q <= 11'(p_burst_q[0].gr * w8_i[p_col_q[0].job]) + 11'(p_col_q[0].gc);
    unit_q <= 20'(group_q * nb_i[p_col_q[1].job]);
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

  // data beats of accepted requests
  logic [ReqCntW:0] accepted_q;
  logic [2:0] beat_q;
  logic rd_issue, rd_pend_q, rd_last_q;
  logic [OutCntW-1:0] out_count;
  logic out_in_ready;
  logic [2:0] rd_y_q;
  logic rd_b_q;
  logic rd_band0_q, rd_gr0_q;
  mem_wdata_t out_in;

  assign rd_issue = job_valid && (accepted_q != '0) &&
      ((OutCntW + 1)'(out_count) + (OutCntW + 1)'(rd_pend_q) < (OutCntW + 1)'(OutDepth - 1));
  assign job_pop = rd_issue && (beat_q == 3'd7);
  assign a_raddr = {job_head.job, job_head.ring, job_head.gr, job_head.band[2:1], beat_q[1]};
  assign b_raddr = {job_head.job, job_head.ring, job_head.gr[2:1], job_head.band[2:1]};

  always_comb begin
    for (int b = 0; b < 64; b++) begin
      // every x of a bank group is read together
      logic [3:0] bi;
      bi = 4'(b);
      a_re[b] = rd_issue && (bi[2] == job_head.band[0]) && (bi[1] == beat_q[2]) &&
          (bi[0] == beat_q[0]);
      // B bank {x[1:0], parity, y[1:0], gr[0]}
      b_re[b] = rd_issue && !beat_q[2] && (bi[3] == job_head.band[0]) &&
          (bi[2:1] == beat_q[1:0]) && (bi[0] == job_head.gr[0]);
    end
  end

  assign row_valid_o  = job_pop && job_head.row_last;
  assign free_valid_o = job_pop && job_head.last;
  assign free_job_o   = job_head.job;
  assign free_ring_o  = job_head.ring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      beat_q <= '0;
      rd_pend_q <= 1'b0;
      rd_last_q <= 1'b0;
      rd_y_q <= '0;
      rd_b_q <= 1'b0;
      rd_band0_q <= 1'b0;
      rd_gr0_q <= 1'b0;
    end else begin
      accepted_q <= accepted_q + (ReqCntW + 1)'(req_fire) - (ReqCntW + 1)'(job_pop);
      if (rd_issue) beat_q <= beat_q + 1'b1;
      rd_pend_q <= rd_issue;
      if (rd_issue) begin
        rd_last_q <= (beat_q == 3'd7);
        rd_y_q <= beat_q;
        rd_b_q <= use_b_i[job_head.job];
        rd_band0_q <= job_head.band[0];
        rd_gr0_q <= job_head.gr[0];
      end
    end
  end

  always_comb begin
    out_in.strb = '1;
    out_in.last = rd_last_q;
    for (int x = 0; x < 8; x++) begin
      out_in.data[x*WordW+:WordW] = a_rdata[{3'(x), rd_band0_q, rd_y_q[2], rd_y_q[0]}];
      if (rd_b_q && !rd_y_q[2] && x < 4) begin
        out_in.data[x*WordW+:WordW] = b_rdata[{2'(x), rd_band0_q, rd_y_q[1:0], rd_gr0_q}];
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
      .in_valid_i (rd_pend_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(wr_data_valid_o),
      .out_ready_i(wr_data_ready_i),
      .out_data_o (wr_data_o),
      .count_o    (out_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  // the column queue holds every ring slot of every job, so its count is not needed
  logic unused_count;
  assign unused_count = ^col_count;
  // verilator lint_on UNUSEDSIGNAL

  `ITH_ASSERT(done_fifo_room, req_fire |-> done_in_ready)
  `ITH_ASSERT(req_fifo_never_full, pipe_valid_q[2] |-> req_in_ready && job_in_ready)
  `ITH_ASSERT(out_fifo_never_full, rd_pend_q |-> out_in_ready)
  `ITH_ASSERT(done_known, wr_done_i |-> done_out_valid)
  `ITH_ASSERT_HANDSHAKE(wr_req_hs, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data_hs, wr_data_valid_o, wr_data_ready_i, wr_data_o)

endmodule
