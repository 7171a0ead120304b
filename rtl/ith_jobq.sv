// Archive job queues: descriptor fetch and checks, the memory source that
// feeds ingest with each job's cube, and the completion records.

module ith_jobq
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic          [NumCtx-1:0]                ctx_enable_i,
    input  ctx_state_e    [NumCtx-1:0]                ctx_state_i,
    input  logic          [NumCtx-1:0]                ctx_mem_idle_i,
    input  region_t       [NumCtx-1:0]                region_i,
    input  queue_cfg_t    [NumCtx-1:0]                queue_cfg_i,
    input  logic          [NumCtx-1:0][QueueIdxW-1:0] queue_tail_i,
    input  logic          [NumCtx-1:0]                queue_abort_i,
    output queue_status_t [NumCtx-1:0]                queue_status_o,
    output logic          [NumCtx-1:0]                queue_done_o,
    output logic                                      job_start_valid_o,
    input  logic                                      job_start_ready_i,
    output job_start_t                                job_start_o,
    input  logic                                      job_ack_valid_i,
    input  logic                                      job_ack_ok_i,
    input  logic          [  CtxW-1:0]                job_ack_ctx_i,
    input  logic          [NumCtx-1:0]                slot_avail_i,
    input  logic          [NumCtx-1:0]                open_room_i,
    input  logic          [NumCtx-1:0]                seg_opened_i,
    output logic          [NumCtx-1:0]                src_tvalid_o,
    input  logic          [NumCtx-1:0]                src_tready_i,
    output logic          [NumCtx-1:0][    WordW-1:0] src_tdata_o,
    output logic          [NumCtx-1:0][          1:0] src_tuser_o,
    output logic          [NumCtx-1:0]                close_o,
    input  logic                                      packet_valid_i,
    input  pack_done_t                                packet_i,
    input  logic                                      log_valid_i,
    input  err_evt_t                                  log_i,
    output logic                                      err_valid_o,
    input  logic                                      err_ready_i,
    output err_evt_t                                  err_o,
    output logic                                      rd_req_valid_o,
    input  logic                                      rd_req_ready_i,
    output mem_req_t                                  rd_req_o,
    input  logic                                      rd_data_valid_i,
    input  mem_rdata_t                                rd_data_i,
    output logic                                      wr_req_valid_o,
    input  logic                                      wr_req_ready_i,
    output mem_req_t                                  wr_req_o,
    output logic                                      wr_data_valid_o,
    input  logic                                      wr_data_ready_i,
    output mem_wdata_t                                wr_data_o,
    input  logic                                      wr_done_i,
    input  logic                                      wr_err_i
);

  `include "ith_assert.svh"

  logic unused_inputs;
  assign unused_inputs = ^{
    clk_i,
    rst_ni,
    ctx_enable_i,
    ctx_state_i,
    ctx_mem_idle_i,
    region_i,
    queue_cfg_i,
    queue_tail_i,
    queue_abort_i,
    job_start_ready_i,
    job_ack_valid_i,
    job_ack_ok_i,
    job_ack_ctx_i,
    slot_avail_i,
    open_room_i,
    seg_opened_i,
    src_tready_i,
    packet_valid_i,
    packet_i,
    log_valid_i,
    log_i,
    err_ready_i,
    rd_req_ready_i,
    rd_data_valid_i,
    rd_data_i,
    wr_req_ready_i,
    wr_data_ready_i,
    wr_done_i,
    wr_err_i
  };

  assign queue_status_o = '0;
  assign queue_done_o = '0;
  assign job_start_valid_o = 1'b0;
  assign job_start_o = '0;
  assign src_tvalid_o = '0;
  assign src_tdata_o = '0;
  assign src_tuser_o = '0;
  assign close_o = '0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;
  assign rd_req_valid_o = 1'b0;
  assign rd_req_o = '0;
  assign wr_req_valid_o = 1'b0;
  assign wr_req_o = '0;
  assign wr_data_valid_o = 1'b0;
  assign wr_data_o = '0;

  `ITH_ASSERT_INIT(num_ctx_range, NumCtx >= 1 && NumCtx <= MaxCtx)

endmodule
