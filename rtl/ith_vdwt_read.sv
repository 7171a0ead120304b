// Strip reader of ith_vdwt. A strip is one run of the segment buffer, so the
// reader asks for its true rows in bursts of up to 8 beats (several rows each
// when a row keeps fewer than 8 bands) and then for every folded row past the
// true line count as a burst of its own. A burst is raised only when the data
// queue has room for it and every beat still in flight, and a tag per burst
// tells the V1 feeder which coded row its first beat holds.

module ith_vdwt_read
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter  int unsigned NumCtx  = 4,
    localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic       [CtxIdxW-1:0]            start_job_i,
    input  logic       [        7:0]            start_gc_i,
    input  logic       [ NumCtx-1:0][      6:0] hc_i,
    input  logic       [ NumCtx-1:0][      6:0] lines_i,
    input  logic       [ NumCtx-1:0][      8:0] w8_i,
    input  logic       [ NumCtx-1:0][      4:0] bb_i,
    input  logic       [ NumCtx-1:0][      1:0] row_lg_i,
    input  logic       [ NumCtx-1:0][SlotW-1:0] seg_slot_i,
    input  logic       [ NumCtx-1:0][ CtxW-1:0] ctx_i,
    output logic                                busy_o,
    output logic                                idle_o,
    output logic                                rd_req_valid_o,
    input  logic                                rd_req_ready_i,
    output mem_req_t                            rd_req_o,
    input  logic                                rd_data_valid_i,
    input  mem_rdata_t                          rd_data_i,
    output logic                                tag_valid_o,
    output vdwt_tag_t                           tag_o,
    input  logic                                tag_pop_i,
    output logic                                data_valid_o,
    output mem_rdata_t                          data_o,
    input  logic                                data_pop_i
);

  `include "ith_assert.svh"

  localparam int unsigned DataDepth = 64;
  localparam int unsigned DataCntW = $clog2(DataDepth + 3);
  localparam int unsigned TagDepth = 16;

  logic rd_active_q, rd_fold_q, rd_down_q;
  logic [CtxIdxW-1:0] rd_job_q;
  logic [7:0] rd_gc_q;
  logic [LineW-1:0] rd_row_q, rd_src_q;
  logic burst_go, burst_last, true_end;
  logic [3:0] burst_beats;
  logic [DataCntW:0] rd_outstanding_q, data_load;
  logic [DataCntW-1:0] data_count;
  logic [$clog2(TagDepth+1)-1:0] tag_count;
  logic [2:0] rd_pipe_q;
  logic [2:0] rq_count;
  logic [1:0] row_lg;
  logic [6:0] lines, rows_left, next_row;
  logic [9:0] beats_left;
  logic [LineW-1:0] true_last;

  // true rows go 8 beats a burst, the last burst shorter; a folded row is one burst
  assign row_lg = row_lg_i[rd_job_q];
  assign lines = lines_i[rd_job_q];
  assign rows_left = lines - {1'b0, rd_row_q};
  assign beats_left = {3'b000, rows_left} << row_lg;
  assign next_row = {1'b0, rd_row_q} + (7'd8 >> row_lg);
  assign true_end = !rd_fold_q && (next_row >= lines);
  assign true_last = LineW'(lines - 7'd1);

  always_comb begin
    if (rd_fold_q) burst_beats = 4'd1 << row_lg;
    else if (beats_left >= 10'd8) burst_beats = 4'd8;
    else burst_beats = beats_left[3:0];
  end

  assign data_load = rd_outstanding_q + (DataCntW + 1)'(data_count) + (DataCntW + 1)'(burst_beats);
  assign burst_go = rd_active_q && (data_load <= (DataCntW + 1)'(DataDepth)) &&
      (tag_count < ($clog2(
      TagDepth + 1
  ))'(TagDepth - 4)) &&
      ({1'b0, rq_count} + 4'(rd_pipe_q[0]) + 4'(rd_pipe_q[1]) + 4'(rd_pipe_q[2]) < 4'd4);
  assign burst_last = rd_fold_q ? ({1'b0, rd_row_q} == hc_i[rd_job_q] - 7'd1) :
      (true_end && lines == hc_i[rd_job_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_fold_q <= 1'b0;
      rd_down_q <= 1'b0;
      rd_job_q <= '0;
      rd_gc_q <= '0;
      rd_row_q <= '0;
      rd_src_q <= '0;
    end else if (start_i) begin
      rd_active_q <= 1'b1;
      rd_fold_q <= 1'b0;
      rd_job_q <= start_job_i;
      rd_gc_q <= start_gc_i;
      rd_row_q <= '0;
      rd_src_q <= '0;
      rd_down_q <= 1'b0;
    end else if (burst_go) begin
      if (burst_last) rd_active_q <= 1'b0;
      if (!rd_fold_q) begin
        rd_row_q <= LineW'(next_row);
        // the first folded row mirrors the line before the last true one
        if (true_end) begin
          rd_fold_q <= 1'b1;
          rd_row_q  <= LineW'(lines);
          rd_down_q <= 1'b1;
          rd_src_q  <= (true_last == '0) ? '0 : true_last - 1'b1;
        end
      end else begin
        rd_row_q <= rd_row_q + 1'b1;
        // fold rows past the last true line back and forth
        if (true_last == '0) begin
          rd_src_q <= '0;
        end else if (!rd_down_q) begin
          if (rd_src_q == true_last) begin
            rd_down_q <= 1'b1;
            rd_src_q  <= rd_src_q - 1'b1;
          end else begin
            rd_src_q <= rd_src_q + 1'b1;
          end
        end else begin
          if (rd_src_q == '0) begin
            rd_down_q <= 1'b0;
            rd_src_q  <= 6'd1;
          end else begin
            rd_src_q <= rd_src_q - 1'b1;
          end
        end
      end
    end
  end

  // burst offset ((bb * W8 + gc) * 64 + src) * 32 PB
  typedef struct packed {
    logic [CtxIdxW-1:0] job;
    logic [7:0]         gc;
    logic [LineW-1:0]   row;
    logic [LineW-1:0]   src;
    logic [2:0]         beats_m1;
  } rd_burst_t;

  rd_burst_t rb_in, rb_q[3];
  logic [13:0] strip_q;
  logic [OffsetW-1:0] offset_q;

  always_comb begin
    rb_in.job = rd_job_q;
    rb_in.gc = rd_gc_q;
    rb_in.row = rd_row_q;
    rb_in.src = rd_fold_q ? rd_src_q : rd_row_q;
    rb_in.beats_m1 = 3'(burst_beats - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_pipe_q <= '0;
    else rd_pipe_q <= {rd_pipe_q[1:0], burst_go};
  end

  always_ff @(posedge clk_i) begin
    rb_q[0]  <= rb_in;
    rb_q[1]  <= rb_q[0];
    rb_q[2]  <= rb_q[1];
    strip_q  <= 14'(bb_i[rb_q[0].job] * w8_i[rb_q[0].job]) + 14'(rb_q[0].gc);
    offset_q <= OffsetW'({strip_q, rb_q[1].src, 5'b00000}) << row_lg_i[rb_q[1].job];
  end

  mem_req_t  rq_in;
  vdwt_tag_t tag_in;
  logic rq_in_ready, tag_in_ready;

  assign rq_in.ctx = ctx_i[rb_q[2].job];
  assign rq_in.store = STORE_SEGBUF;
  assign rq_in.slot = seg_slot_i[rb_q[2].job];
  assign rq_in.offset = offset_q;
  assign rq_in.beats_m1 = rb_q[2].beats_m1;
  assign tag_in.job = CtxW'(rb_q[2].job);
  assign tag_in.gc = rb_q[2].gc;
  assign tag_in.row = rb_q[2].row;
  assign tag_in.beats_m1 = rb_q[2].beats_m1;

  ith_fifo #(
      .Width($bits(mem_req_t)),
      .Depth(4)
  ) u_rq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pipe_q[2]),
      .in_ready_o (rq_in_ready),
      .in_data_i  (rq_in),
      .out_valid_o(rd_req_valid_o),
      .out_ready_i(rd_req_ready_i),
      .out_data_o (rd_req_o),
      .count_o    (rq_count)
  );

  ith_fifo #(
      .Width($bits(vdwt_tag_t)),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_pipe_q[2]),
      .in_ready_o (tag_in_ready),
      .in_data_i  (tag_in),
      .out_valid_o(tag_valid_o),
      .out_ready_i(tag_pop_i),
      .out_data_o (tag_o),
      .count_o    (tag_count)
  );

  // read data, with room reserved for every beat requested
  logic data_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_outstanding_q <= '0;
    end else begin
      rd_outstanding_q <= rd_outstanding_q + (burst_go ? (DataCntW + 1)'(burst_beats) : '0) -
          (DataCntW + 1)'(rd_data_valid_i);
    end
  end

  ith_fifo_ram #(
      .Width($bits(mem_rdata_t)),
      .Depth(DataDepth)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_data_valid_i),
      .in_ready_o (data_in_ready),
      .in_data_i  (rd_data_i),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_pop_i),
      .out_data_o (data_o),
      .count_o    (data_count)
  );

  assign busy_o = rd_active_q;
  assign idle_o = !rd_active_q && (rd_outstanding_q == '0);

  // a burst of more than 4 beats starts on 256 bytes, a shorter one on its own length
  logic rq_aligned;
  always_comb begin
    unique case (rq_in.beats_m1)
      3'd0: rq_aligned = (rq_in.offset[4:0] == '0);
      3'd1: rq_aligned = (rq_in.offset[5:0] == '0);
      3'd2, 3'd3: rq_aligned = (rq_in.offset[6:0] == '0);
      default: rq_aligned = (rq_in.offset[7:0] == '0);
    endcase
  end

  `ITH_ASSERT(start_idle, start_i |-> !rd_active_q)
  `ITH_ASSERT(rd_fifos_room, rd_pipe_q[2] |-> rq_in_ready && tag_in_ready)
  `ITH_ASSERT(rd_burst_aligned, rd_pipe_q[2] |-> rq_aligned)
  `ITH_ASSERT(rd_burst_not_empty, burst_go |-> burst_beats != '0)
  `ITH_ASSERT(data_room, rd_data_valid_i |-> data_in_ready)
  `ITH_ASSERT(data_expected, rd_data_valid_i |-> rd_outstanding_q != '0)
  `ITH_ASSERT_HANDSHAKE(rd_req_hs, rd_req_valid_o, rd_req_ready_i, rd_req_o)

endmodule
