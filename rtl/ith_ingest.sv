// Sensor ingest. Each port frames its stream into 64-line segments in its own
// front end and buffers it in an input FIFO; the merge engine then sends the
// contexts to specdwt one column block at a time. A BIL context goes through
// the staging store on the way: its FIFO feeds the staging writer, and the
// staging reader refills a BIL FIFO in BIP order that the merge engine takes
// instead. Segment open and close records and error entries queue per context
// and are merged round robin, so a context whose events are not taken never
// holds another context's beats.

module ith_ingest
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    // clocks tready stays low after reset release, besides its own register
    parameter int unsigned ReadyHold = 1,
    // job queues feed the ports: tready follows input FIFO room
    parameter bit Archive = 1'b0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic        [NumCtx-1:0]            s_tvalid_i,
    output logic        [NumCtx-1:0]            s_tready_o,
    input  logic        [NumCtx-1:0][     31:0] s_tdata_i,
    input  logic        [NumCtx-1:0][      1:0] s_tuser_i,
    input  logic        [NumCtx-1:0]            job_start_i,
    input  logic        [NumCtx-1:0]            close_i,
    output logic        [NumCtx-1:0]            open_room_o,
    input  ctx_state_e  [NumCtx-1:0]            ctx_state_i,
    input  geom_t       [NumCtx-1:0]            geom_i,
    input  segcfg_t     [NumCtx-1:0]            segcfg_i,
    input  logic        [      31:0]            line_timeout_i,
    input  logic        [NumCtx-1:0]            slot_avail_i,
    input  logic        [NumCtx-1:0][SlotW-1:0] slot_id_i,
    input  logic        [NumCtx-1:0]            slot_pair_i,
    output logic                                seg_open_valid_o,
    input  logic                                seg_open_ready_i,
    output seg_open_t                           seg_open_o,
    output logic                                seg_close_valid_o,
    input  logic                                seg_close_ready_i,
    output seg_close_t                          seg_close_o,
    output logic                                out_valid_o,
    input  logic                                out_ready_i,
    output smp_beat_t                           out_o,
    output ingest_evt_t [NumCtx-1:0]            evt_o,
    output logic        [NumCtx-1:0][     23:0] last_seg_num_o,
    output logic                                err_valid_o,
    input  logic                                err_ready_i,
    output err_evt_t                            err_o,
    output logic                                stage_wr_req_valid_o,
    input  logic                                stage_wr_req_ready_i,
    output mem_req_t                            stage_wr_req_o,
    output logic                                stage_wr_data_valid_o,
    input  logic                                stage_wr_data_ready_i,
    output mem_wdata_t                          stage_wr_data_o,
    input  logic                                stage_wr_done_i,
    input  logic                                stage_wr_err_i,
    output logic                                stage_rd_req_valid_o,
    input  logic                                stage_rd_req_ready_i,
    output mem_req_t                            stage_rd_req_o,
    input  logic                                stage_rd_data_valid_i,
    input  mem_rdata_t                          stage_rd_data_i
);

  `include "ith_assert.svh"

  logic [NumCtx-1:0] open_valid, open_ready, open_accepted;
  seg_open_t [NumCtx-1:0] open_data;
  logic [NumCtx-1:0] close_valid, close_ready;
  seg_close_t [NumCtx-1:0] close_data;
  logic [NumCtx-1:0] err_valid, err_ready;
  err_evt_t [NumCtx-1:0] err_data;
  logic [NumCtx-1:0] head_valid, head_ready, merge_valid;
  in_entry_t [NumCtx-1:0] head, merge_head;
  logic [NumCtx-1:0] seg_valid, seg_ready;
  seg_info_t [NumCtx-1:0] seg;
  logic [NumCtx-1:0][UnitIncW-1:0] unit_inc;

  // ---------------------------------------------------------------------------
  // Input order, taken from the geometry at the edge that enables the context
  // (and in every cycle before it) and held while the context is enabled. An
  // archive job brings its own geometry, so its start takes the order again.
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] bil_q;
  logic [NumCtx-1:0] job_start_q;
  ctx_state_e [NumCtx-1:0] state_q;

  // the order is taken a cycle after a job's start pulse, when csr holds the
  // job's geometry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bil_q       <= '0;
      job_start_q <= '0;
      state_q     <= {NumCtx{CTX_DISABLED}};
    end else begin
      job_start_q <= Archive ? job_start_i : '0;
      state_q     <= ctx_state_i;
      for (int c = 0; c < NumCtx; c++) begin
        if ((state_q[c] == CTX_DISABLED) || job_start_q[c]) begin
          bil_q[c] <= (geom_i[c].order == ORDER_BIL);
        end
      end
    end
  end

  logic [NumCtx-1:0] port_ready;
  logic [NumCtx-1:0][UnitIncW-1:0] port_inc;

  // ---------------------------------------------------------------------------
  // Port front ends
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NumCtx; c++) begin : g_port
    ith_ingest_port #(
        .CtxIndex (c),
        .ReadyHold(ReadyHold),
        .Archive  (Archive)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .s_tvalid_i     (s_tvalid_i[c]),
        .s_tready_o     (s_tready_o[c]),
        .s_tdata_i      (s_tdata_i[c]),
        .s_tuser_i      (s_tuser_i[c]),
        .job_start_i    (job_start_i[c]),
        .close_i        (close_i[c]),
        .open_room_o    (open_room_o[c]),
        .ctx_state_i    (ctx_state_i[c]),
        .bil_i          (bil_q[c]),
        .geom_i         (geom_i[c]),
        .segcfg_i       (segcfg_i[c]),
        .line_timeout_i (line_timeout_i),
        .slot_avail_i   (slot_avail_i[c]),
        .slot_id_i      (slot_id_i[c]),
        .slot_pair_i    (slot_pair_i[c]),
        .open_valid_o   (open_valid[c]),
        .open_ready_i   (open_ready[c]),
        .open_o         (open_data[c]),
        .open_accepted_i(open_accepted[c]),
        .close_valid_o  (close_valid[c]),
        .close_ready_i  (close_ready[c]),
        .close_o        (close_data[c]),
        .err_valid_o    (err_valid[c]),
        .err_ready_i    (err_ready[c]),
        .err_o          (err_data[c]),
        .evt_o          (evt_o[c]),
        .last_seg_num_o (last_seg_num_o[c]),
        .head_valid_o   (head_valid[c]),
        .head_ready_i   (port_ready[c]),
        .head_o         (head[c]),
        .seg_valid_o    (seg_valid[c]),
        .seg_ready_i    (seg_ready[c]),
        .seg_o          (seg[c]),
        .unit_inc_o     (port_inc[c])
    );

    assign open_accepted[c] = seg_open_valid_o && seg_open_ready_i && (seg_open_o.ctx == CtxW'(c));
  end

  // ---------------------------------------------------------------------------
  // BIL staging
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0] stage_ready;
  logic [NumCtx-1:0] line_valid, line_ready;
  stage_line_t [NumCtx-1:0] line;
  logic [NumCtx-1:0] written;
  logic release_valid;
  logic [CtxW-1:0] release_ctx;
  logic [NumCtx-1:0] bil_push, bil_room, bil_valid;
  in_entry_t bil_word;
  in_entry_t [NumCtx-1:0] bil_head;
  logic [NumCtx-1:0][UnitIncW-1:0] bil_inc;

  ith_ingest_stage_wr #(
      .NumCtx(NumCtx)
  ) u_stage_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bil_i          (bil_q),
      .geom_i         (geom_i),
      .head_valid_i   (head_valid),
      .head_ready_o   (stage_ready),
      .head_i         (head),
      .line_valid_o   (line_valid),
      .line_ready_i   (line_ready),
      .line_o         (line),
      .written_o      (written),
      .release_valid_i(release_valid),
      .release_ctx_i  (release_ctx),
      .wr_req_valid_o (stage_wr_req_valid_o),
      .wr_req_ready_i (stage_wr_req_ready_i),
      .wr_req_o       (stage_wr_req_o),
      .wr_data_valid_o(stage_wr_data_valid_o),
      .wr_data_ready_i(stage_wr_data_ready_i),
      .wr_data_o      (stage_wr_data_o),
      .wr_done_i      (stage_wr_done_i),
      .wr_err_i       (stage_wr_err_i)
  );

  ith_ingest_stage_rd #(
      .NumCtx(NumCtx)
  ) u_stage_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .geom_i         (geom_i),
      .line_valid_i   (line_valid),
      .line_ready_o   (line_ready),
      .line_i         (line),
      .written_i      (written),
      .release_valid_o(release_valid),
      .release_ctx_o  (release_ctx),
      .rd_req_valid_o (stage_rd_req_valid_o),
      .rd_req_ready_i (stage_rd_req_ready_i),
      .rd_req_o       (stage_rd_req_o),
      .rd_data_valid_i(stage_rd_data_valid_i),
      .rd_data_i      (stage_rd_data_i),
      .out_valid_o    (bil_push),
      .out_o          (bil_word),
      .out_room_i     (bil_room),
      .unit_inc_o     (bil_inc)
  );

  for (genvar c = 0; c < NumCtx; c++) begin : g_bil
    logic bil_in_ready;
    logic [BilFifoCntW-1:0] bil_count;

    logic bil_push_q;
    in_entry_t bil_word_q;

    // one input register per FIFO keeps the fanout to its RAM macros local
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bil_push_q <= 1'b0;
        bil_word_q <= '0;
      end else begin
        bil_push_q <= bil_push[c];
        bil_word_q <= bil_word;
      end
    end

    ith_fifo_ram #(
        .Width($bits(in_entry_t)),
        .Depth(BilFifoDepth)
    ) u_bil_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (bil_push_q),
        .in_ready_o (bil_in_ready),
        .in_data_i  (bil_word_q),
        .out_valid_o(bil_valid[c]),
        .out_ready_i(head_ready[c] && bil_q[c]),
        .out_data_o (bil_head[c]),
        .count_o    (bil_count)
    );

    // a word reaches the FIFO four cycles after the reader checks its room
    assign bil_room[c] = (bil_count < BilFifoCntW'(BilFifoDepth - 6));

    // the merge engine takes a BIL context from its BIL FIFO
    assign merge_valid[c] = bil_q[c] ? bil_valid[c] : head_valid[c];
    assign merge_head[c] = bil_q[c] ? bil_head[c] : head[c];
    assign port_ready[c] = bil_q[c] ? stage_ready[c] : head_ready[c];
    assign unit_inc[c] = port_inc[c] + bil_inc[c];

    `ITH_ASSERT(bil_push_fits, bil_push_q |-> bil_in_ready)
    // The order changes only while the context is disabled, or at a job's
    // start, and both come after its segments have left the staging path.
    `ITH_ASSERT(order_change_drained, $changed(bil_q[c]) |-> !bil_valid[c] && !head_valid[c])
  end

  // ---------------------------------------------------------------------------
  // Merge to specdwt
  // ---------------------------------------------------------------------------

  ith_ingest_merge #(
      .NumCtx(NumCtx)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(merge_valid),
      .head_ready_o(head_ready),
      .head_i      (merge_head),
      .seg_valid_i (seg_valid),
      .seg_ready_o (seg_ready),
      .seg_i       (seg),
      .unit_inc_i  (unit_inc),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_o       (out_o)
  );

  // ---------------------------------------------------------------------------
  // Event channels
  // ---------------------------------------------------------------------------

  ith_ingest_arb #(
      .NumCtx(NumCtx),
      .data_t(seg_open_t)
  ) u_open_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (open_valid),
      .ready_o    (open_ready),
      .data_i     (open_data),
      .out_valid_o(seg_open_valid_o),
      .out_ready_i(seg_open_ready_i),
      .out_o      (seg_open_o)
  );

  ith_ingest_arb #(
      .NumCtx(NumCtx),
      .data_t(seg_close_t)
  ) u_close_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (close_valid),
      .ready_o    (close_ready),
      .data_i     (close_data),
      .out_valid_o(seg_close_valid_o),
      .out_ready_i(seg_close_ready_i),
      .out_o      (seg_close_o)
  );

  ith_ingest_arb #(
      .NumCtx(NumCtx),
      .data_t(err_evt_t)
  ) u_err_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (err_valid),
      .ready_o    (err_ready),
      .data_i     (err_data),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_o      (err_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_INIT(num_ctx_fits, (NumCtx >= 1) && (NumCtx <= MaxCtx))
  `ITH_ASSERT_HANDSHAKE(seg_open_hs, seg_open_valid_o, seg_open_ready_i, seg_open_o)
  `ITH_ASSERT_HANDSHAKE(seg_close_hs, seg_close_valid_o, seg_close_ready_i, seg_close_o)
  `ITH_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, out_o)
  `ITH_ASSERT_HANDSHAKE(err_hs, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT_KNOWN(seg_open_valid_known, seg_open_valid_o)
  `ITH_ASSERT_KNOWN(seg_close_valid_known, seg_close_valid_o)
  `ITH_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `ITH_ASSERT_KNOWN(err_valid_known, err_valid_o)
  `ITH_ASSERT_KNOWN(tready_known, s_tready_o)
  `ITH_ASSERT(seg_open_payload_known, seg_open_valid_o |-> !$isunknown(seg_open_o))
  `ITH_ASSERT(seg_close_payload_known, seg_close_valid_o |-> !$isunknown(seg_close_o))
  `ITH_ASSERT(out_payload_known, out_valid_o |-> !$isunknown(out_o))
  `ITH_ASSERT(err_payload_known, err_valid_o |-> !$isunknown(err_o))

endmodule
