// Sensor ingest. Each port frames its stream into 64-line segments in its own
// front end and buffers it in an input FIFO; the merge engine then sends the
// contexts to specdwt one column block at a time. Segment open and close
// records and error entries queue per context and are merged round robin, so a
// context whose events are not taken never holds another context's beats.

module ith_ingest
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned ReadyHold = 2
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic        [NumCtx-1:0]            s_tvalid_i,
    output logic        [NumCtx-1:0]            s_tready_o,
    input  logic        [NumCtx-1:0][     31:0] s_tdata_i,
    input  logic        [NumCtx-1:0][      1:0] s_tuser_i,
    input  ctx_state_e  [NumCtx-1:0]            ctx_state_i,
    input  geom_t       [NumCtx-1:0]            geom_i,
    input  segcfg_t     [NumCtx-1:0]            segcfg_i,
    input  logic        [      31:0]            line_timeout_i,
    input  logic        [NumCtx-1:0]            slot_avail_i,
    input  logic        [NumCtx-1:0][SlotW-1:0] slot_id_i,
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
    output logic                                err_valid_o,
    input  logic                                err_ready_i,
    output err_evt_t                            err_o
);

  `include "ith_assert.svh"

  logic [NumCtx-1:0] open_valid, open_ready, open_accepted;
  seg_open_t [NumCtx-1:0] open_data;
  logic [NumCtx-1:0] close_valid, close_ready;
  seg_close_t [NumCtx-1:0] close_data;
  logic [NumCtx-1:0] err_valid, err_ready;
  err_evt_t [NumCtx-1:0] err_data;
  logic [NumCtx-1:0] head_valid, head_ready;
  in_entry_t [NumCtx-1:0] head;
  logic [NumCtx-1:0] seg_valid, seg_ready;
  seg_info_t [NumCtx-1:0] seg;
  logic [NumCtx-1:0][UnitIncW-1:0] unit_inc;

  // ---------------------------------------------------------------------------
  // Port front ends
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < NumCtx; c++) begin : g_port
    ith_ingest_port #(
        .CtxIndex (c),
        .ReadyHold(ReadyHold)
    ) u_port (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .s_tvalid_i     (s_tvalid_i[c]),
        .s_tready_o     (s_tready_o[c]),
        .s_tdata_i      (s_tdata_i[c]),
        .s_tuser_i      (s_tuser_i[c]),
        .ctx_state_i    (ctx_state_i[c]),
        .geom_i         (geom_i[c]),
        .segcfg_i       (segcfg_i[c]),
        .line_timeout_i (line_timeout_i),
        .slot_avail_i   (slot_avail_i[c]),
        .slot_id_i      (slot_id_i[c]),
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
        .head_valid_o   (head_valid[c]),
        .head_ready_i   (head_ready[c]),
        .head_o         (head[c]),
        .seg_valid_o    (seg_valid[c]),
        .seg_ready_i    (seg_ready[c]),
        .seg_o          (seg[c]),
        .unit_inc_o     (unit_inc[c])
    );

    assign open_accepted[c] = seg_open_valid_o && seg_open_ready_i && (seg_open_o.ctx == CtxW'(c));
  end

  // ---------------------------------------------------------------------------
  // Merge to specdwt
  // ---------------------------------------------------------------------------

  ith_ingest_merge #(
      .NumCtx(NumCtx)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .head_valid_i(head_valid),
      .head_ready_o(head_ready),
      .head_i      (head),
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
