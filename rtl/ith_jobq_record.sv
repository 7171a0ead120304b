// Completion records of the job queues, one at a time: a one-beat write over
// bytes 32 to 63 of the entry, then the done pulse of the queue once its B
// response is in. A refused descriptor also raises its BAD_DESCRIPTOR entry.

module ith_jobq_record
  import ith_pkg::*;
  import ith_jobq_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    rec_valid_i,
    output logic                    rec_ready_o,
    input  record_t                 rec_i,
    output logic       [NumCtx-1:0] done_o,
    output logic                    wr_req_valid_o,
    input  logic                    wr_req_ready_i,
    output mem_req_t                wr_req_o,
    output logic                    wr_data_valid_o,
    input  logic                    wr_data_ready_i,
    output mem_wdata_t              wr_data_o,
    input  logic                    wr_done_i,
    input  logic                    wr_err_i,
    output logic                    err_valid_o,
    input  logic                    err_ready_i,
    output err_evt_t                err_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam logic [OffsetW-1:0] RecordOffset = OffsetW'(32);

  logic busy_q;
  logic req_pending_q;
  logic data_pending_q;
  logic err_pending_q;
  record_t rec_q;

  assign rec_ready_o = !busy_q;

  // the write's B response and the error entry both end the record
  logic wr_done_q;
  logic finished;
  assign finished = busy_q && !req_pending_q && !data_pending_q && !err_pending_q && wr_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      req_pending_q <= 1'b0;
      data_pending_q <= 1'b0;
      err_pending_q <= 1'b0;
      wr_done_q <= 1'b0;
      rec_q <= '0;
    end else begin
      if (rec_valid_i && rec_ready_o) begin
        busy_q <= 1'b1;
        req_pending_q <= 1'b1;
        data_pending_q <= 1'b1;
        err_pending_q <= (rec_i.status == JOB_REFUSED);
        wr_done_q <= 1'b0;
        rec_q <= rec_i;
      end else begin
        if (wr_req_valid_o && wr_req_ready_i) req_pending_q <= 1'b0;
        if (wr_data_valid_o && wr_data_ready_i) data_pending_q <= 1'b0;
        if (err_valid_o && err_ready_i) err_pending_q <= 1'b0;
        if (wr_done_i) wr_done_q <= 1'b1;
        if (finished) busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    done_o = '0;
    done_o[rec_q.ctx[CtxIdxW-1:0]] = finished;
  end

  assign wr_req_valid_o = req_pending_q;
  assign wr_req_o = '{
          ctx: rec_q.ctx,
          store: STORE_QUEUE,
          slot: '0,
          offset: (OffsetW'(rec_q.index) << $clog2(DescBytes)) + RecordOffset,
          beats_m1: '0
      };

  // words 8 to 15 of the entry
  logic [7:0][31:0] words;

  assign words = {
    32'd0,
    32'd0,
    32'(rec_q.failed),
    rec_q.tag,
    32'(rec_q.flags),
    rec_q.packets,
    rec_q.bytes,
    {1'b1, 19'd0, rec_q.error, rec_q.status}
  };

  assign wr_data_valid_o = data_pending_q;
  assign wr_data_o = '{data: words, strb: '1, last: 1'b1};

  assign err_valid_o = err_pending_q;
  assign err_o = '{
          code: ERR_BAD_DESCRIPTOR,
          ctx: rec_q.ctx,
          seg_num: 24'(rec_q.index),
          detail: 32'(rec_q.failed)
      };

  // a failed record write halts the context through the memory's own entry
  logic unused_wr_err;
  assign unused_wr_err = wr_err_i;

  `ITH_ASSERT_HANDSHAKE(wr_req_hs, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data_hs, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `ITH_ASSERT_HANDSHAKE(err_hs, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT(done_when_busy, wr_done_i |-> busy_q && !wr_done_q)
  `ITH_ASSERT(offset_in_entry, wr_req_valid_o |-> wr_req_o.offset[5:0] == 6'd32)

endmodule
