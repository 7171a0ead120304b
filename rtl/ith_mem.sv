// AXI4 memory front end. Clients name a context, store, slot and offset; we
// check the burst against the context's work region or ring, add the window
// and store bases, and issue it on the AXI4 master under a per-context quota
// with weighted arbitration per direction. The job queues of the archive
// variant read and write through the input window and the descriptor ring. A refused burst raises a firewall
// event and is answered locally, so its client never hangs. Every error answer
// also marks the store slot of its burst for the scheduler.

module ith_mem
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned QuotaPerCtx = 24,
    // part of a BIL context's quota that only its staging can take
    parameter int unsigned StageQuota = QuotaPerCtx / 2,
    // read weights in bursts, from jobq down to vdwt
    parameter logic [NumRdClients-1:0][3:0] RdWeight = {4'd2, 4'd1, 4'd2, 4'd1, 4'd4, 4'd4},
    // write weights in bursts, from jobq down to hdwt
    parameter logic [NumWrClients-1:0][3:0] WrWeight = {4'd1, 4'd1, 4'd2, 4'd1, 4'd4, 4'd4, 4'd4}
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  region_t    [      NumCtx-1:0] region_i,
    input  layout_t    [      NumCtx-1:0] layout_i,
    input  queue_cfg_t [      NumCtx-1:0] queue_cfg_i,
    // the layout or region of a context changed in this cycle
    input  logic       [      NumCtx-1:0] layout_change_i,
    // read clients
    input  logic       [NumRdClients-1:0] rd_req_valid_i,
    output logic       [NumRdClients-1:0] rd_req_ready_o,
    input  mem_req_t   [NumRdClients-1:0] rd_req_i,
    output logic       [NumRdClients-1:0] rd_data_valid_o,
    output mem_rdata_t                    rd_data_o,
    // write clients
    input  logic       [NumWrClients-1:0] wr_req_valid_i,
    output logic       [NumWrClients-1:0] wr_req_ready_o,
    input  mem_req_t   [NumWrClients-1:0] wr_req_i,
    input  logic       [NumWrClients-1:0] wr_data_valid_i,
    output logic       [NumWrClients-1:0] wr_data_ready_o,
    input  mem_wdata_t [NumWrClients-1:0] wr_data_i,
    output logic       [NumWrClients-1:0] wr_done_o,
    output logic       [NumWrClients-1:0] wr_err_o,
    output logic       [      NumCtx-1:0] ctx_idle_o,
    // store slots of the bursts answered with an error, a clock each
    output err_mark_t  [      NumCtx-1:0] rd_mark_o,
    output err_mark_t  [      NumCtx-1:0] wr_mark_o,
    output logic                          err_valid_o,
    input  logic                          err_ready_i,
    output err_evt_t                      err_o,
    // AXI4 master
    output logic       [      AxiIdW-1:0] m_axi_awid_o,
    output logic       [    AxiAddrW-1:0] m_axi_awaddr_o,
    output logic       [     AxiLenW-1:0] m_axi_awlen_o,
    output logic       [             2:0] m_axi_awsize_o,
    output logic       [             1:0] m_axi_awburst_o,
    output logic       [             3:0] m_axi_awcache_o,
    output logic       [             2:0] m_axi_awprot_o,
    output logic                          m_axi_awvalid_o,
    input  logic                          m_axi_awready_i,
    output logic       [    AxiDataW-1:0] m_axi_wdata_o,
    output logic       [    AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                          m_axi_wlast_o,
    output logic                          m_axi_wvalid_o,
    input  logic                          m_axi_wready_i,
    input  logic       [      AxiIdW-1:0] m_axi_bid_i,
    input  logic       [             1:0] m_axi_bresp_i,
    input  logic                          m_axi_bvalid_i,
    output logic                          m_axi_bready_o,
    output logic       [      AxiIdW-1:0] m_axi_arid_o,
    output logic       [    AxiAddrW-1:0] m_axi_araddr_o,
    output logic       [     AxiLenW-1:0] m_axi_arlen_o,
    output logic       [             2:0] m_axi_arsize_o,
    output logic       [             1:0] m_axi_arburst_o,
    output logic       [             3:0] m_axi_arcache_o,
    output logic       [             2:0] m_axi_arprot_o,
    output logic                          m_axi_arvalid_o,
    input  logic                          m_axi_arready_i,
    input  logic       [      AxiIdW-1:0] m_axi_rid_i,
    input  logic       [    AxiDataW-1:0] m_axi_rdata_i,
    input  logic       [             1:0] m_axi_rresp_i,
    input  logic                          m_axi_rlast_i,
    input  logic                          m_axi_rvalid_i,
    output logic                          m_axi_rready_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumStores = 5;
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // Ready outputs rise one cycle after rst_ni is released, so no transfer is
  // taken while the reset is asserted or in the cycle it is released.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Work stores by index. The staging store of a BIL context follows the RD
  // table and takes what WORK_NEEDED holds beyond it, two slots; a BIP context
  // has nothing beyond, so its staging slots are empty and every staging
  // burst is refused. A staging slot is also what marks a context as BIL for
  // the quota.
  logic [NumCtx-1:0][NumStores-1:0][OffsetW-1:0] store_base, store_slot;
  logic [NumCtx-1:0][OffsetW-1:0] stage_base_q, stage_slot_q;
  logic [NumCtx-1:0][OffsetW:0] stage_room;
  logic [NumCtx-1:0] bil;

  for (genvar c = 0; c < NumCtx; c++) begin : g_stores
    assign stage_room[c] = {1'b0, layout_i[c].needed} - {1'b0, stage_base_q[c]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_base_q[c] <= '0;
        stage_slot_q[c] <= '0;
      end else begin
        stage_base_q[c] <= layout_i[c].rdtab_base + (layout_i[c].rdtab_slot << 1);
        stage_slot_q[c] <= stage_room[c][OffsetW] ? '0 : (stage_room[c][OffsetW-1:0] >> 1);
      end
    end

    assign bil[c] = (stage_slot_q[c] != '0);

    assign store_base[c] = {
      stage_base_q[c],
      layout_i[c].rdtab_base,
      layout_i[c].coded_base,
      layout_i[c].coef_base,
      layout_i[c].segbuf_base
    };
    assign store_slot[c] = {
      stage_slot_q[c],
      layout_i[c].rdtab_slot,
      layout_i[c].coded_slot,
      layout_i[c].coef_slot,
      layout_i[c].segbuf_slot
    };
  end

  // Input window and descriptor ring of each job queue. The ring limit is the
  // smaller of the ring and what is left of the input window past the ring
  // base, so a ring placed outside the window takes no request. Both settle
  // three cycles after the queue registers, which change only while disabled.
  logic [NumCtx-1:0][1:0][AxiAddrW-1:0] io_base;
  logic [NumCtx-1:0][1:0][ OffsetW-1:0] io_limit;

  for (genvar c = 0; c < NumCtx; c++) begin : g_io
    logic [ AxiAddrW:0] ring_rel_q;
    logic [ AxiAddrW:0] ring_room;
    logic [OffsetW-1:0] room_q;
    logic [OffsetW-1:0] ring_bytes_q;
    logic [OffsetW-1:0] queue_limit_q;

    assign ring_room = (AxiAddrW + 1)'(queue_cfg_i[c].in_size) - ring_rel_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_rel_q <= '0;
        room_q <= '0;
        ring_bytes_q <= '0;
        queue_limit_q <= '0;
      end else begin
        ring_rel_q <= {1'b0, queue_cfg_i[c].queue_base} - {1'b0, queue_cfg_i[c].in_base};
        if (ring_rel_q[AxiAddrW] || ring_room[AxiAddrW]) begin
          room_q <= '0;
        end else begin
          room_q <= OffsetW'(ring_room);
        end
        ring_bytes_q  <= OffsetW'(queue_cfg_i[c].entries) << $clog2(DescBytes);
        queue_limit_q <= (room_q < ring_bytes_q) ? room_q : ring_bytes_q;
      end
    end

    assign io_base[c]  = {queue_cfg_i[c].queue_base, queue_cfg_i[c].in_base};
    assign io_limit[c] = {queue_limit_q, queue_cfg_i[c].in_size};
  end

  // firewall limits
  logic [NumCtx-1:0][NumStores-1:0][1:0][OffsetW-1:0] limit;
  logic [NumCtx-1:0] limit_valid;

  ith_mem_window #(
      .NumCtx(NumCtx)
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .region_i    (region_i),
      .store_base_i(store_base),
      .store_slot_i(store_slot),
      .change_i    (layout_change_i),
      .limit_o     (limit),
      .valid_o     (limit_valid)
  );

  // read side
  logic [NumCtx-1:0] rd_busy;
  logic rd_err_valid;
  logic rd_err_ready;
  err_evt_t rd_err;

  ith_mem_rd #(
      .NumCtx     (NumCtx),
      .QuotaPerCtx(QuotaPerCtx),
      .StageQuota (StageQuota),
      .Weight     (RdWeight)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .region_i       (region_i),
      .store_base_i   (store_base),
      .store_slot_i   (store_slot),
      .io_base_i      (io_base),
      .io_limit_i     (io_limit),
      .limit_i        (limit),
      .limit_valid_i  (limit_valid),
      .bil_i          (bil),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_o      (rd_data_o),
      .busy_o         (rd_busy),
      .mark_o         (rd_mark_o),
      .err_valid_o    (rd_err_valid),
      .err_ready_i    (rd_err_ready),
      .err_o          (rd_err),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  // write side
  logic [NumCtx-1:0] wr_busy;
  logic wr_err_valid;
  logic wr_err_ready;
  err_evt_t wr_err;

  ith_mem_wr #(
      .NumCtx     (NumCtx),
      .QuotaPerCtx(QuotaPerCtx),
      .StageQuota (StageQuota),
      .Weight     (WrWeight)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .region_i       (region_i),
      .store_base_i   (store_base),
      .store_slot_i   (store_slot),
      .io_base_i      (io_base),
      .io_limit_i     (io_limit),
      .limit_i        (limit),
      .limit_valid_i  (limit_valid),
      .bil_i          (bil),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_done_o      (wr_done_o),
      .wr_err_o       (wr_err_o),
      .busy_o         (wr_busy),
      .mark_o         (wr_mark_o),
      .err_valid_o    (wr_err_valid),
      .err_ready_i    (wr_err_ready),
      .err_o          (wr_err),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o)
  );

  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheModifiable;
  assign m_axi_awprot_o = 3'd0;
  assign m_axi_arsize_o = BeatSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheModifiable;
  assign m_axi_arprot_o = 3'd0;

  assign ctx_idle_o = ~(rd_busy | wr_busy);

  // error events, alternating between the two sides when both wait
  logic pick_write;
  logic prefer_write_q;
  logic out_ready;
  err_evt_t out_event;

  assign pick_write = wr_err_valid && (!rd_err_valid || prefer_write_q);
  assign out_event = pick_write ? wr_err : rd_err;
  assign rd_err_ready = out_ready && !pick_write;
  assign wr_err_ready = out_ready && pick_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (rd_err_valid && wr_err_valid && out_ready) begin
      prefer_write_q <= !pick_write;
    end
  end

  ith_fifo #(
      .Width($bits(err_evt_t)),
      .Depth(2)
  ) u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_err_valid || wr_err_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_event),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o (err_o),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Job-queue bursts at the ports: input-window bursts (the cube reads) stay
  // inside the input window, and descriptor reads and record writes inside
  // the descriptor ring, which itself lies inside the input window. The same
  // properties are proved by the mem_io harness. Each burst is checked
  // against the queue registers it was built from, kept in a shadow queue
  // from address stage 1, because a context may be enabled again with a
  // smaller window while its bursts still wait in the address queue.
`ifndef SYNTHESIS
  localparam int unsigned EndW = AxiAddrW + 2;
  localparam logic [1:0] TagInput = 2'd2;
  localparam logic [1:0] TagQueue = 2'd3;
  localparam int unsigned DescShift = $clog2(DescBytes);
  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned ShadowW = $clog2(ShadowDepth);

  function automatic logic inside_io(input logic [AxiAddrW-1:0] addr, input logic [AxiLenW-1:0] len,
                                     input logic [AxiAddrW-1:0] base, input logic [EndW-1:0] size);
    logic [EndW-1:0] burst_end;
    burst_end = EndW'(addr) + (EndW'(len) + 1'b1) * EndW'(BeatBytes);
    return addr >= base && burst_end <= EndW'(base) + size;
  endfunction

  logic [1:0] ar_window, aw_window;
  queue_cfg_t ar_queue, aw_queue;
  logic ar_in_input, ar_in_ring, aw_in_input, aw_in_ring;

  // queue registers of each burst, read side [0] and write side [1]
  logic [1:0] pushed, popped;
  logic [1:0][CtxW-1:0] stage1_ctx;
  queue_cfg_t [1:0][4:1] cfg_pipe_q;
  queue_cfg_t [1:0][ShadowDepth-1:0] cfg_shadow_q;
  logic [1:0][ShadowW-1:0] shadow_wr_q, shadow_rd_q;

  assign pushed = {u_wr.u_addr.queue_push, u_rd.u_addr.queue_push};
  assign stage1_ctx = {u_wr.u_addr.s1_req_q.ctx, u_rd.u_addr.s1_req_q.ctx};
  assign popped = {u_wr.u_addr.queue_pop, u_rd.u_addr.queue_pop};

  for (genvar d = 0; d < 2; d++) begin : g_shadow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_pipe_q[d]   <= '0;
        cfg_shadow_q[d] <= '0;
        shadow_wr_q[d]  <= '0;
        shadow_rd_q[d]  <= '0;
      end else begin
        // stage 1 to the queue input is four more cycles
        cfg_pipe_q[d][1] <= queue_cfg_i[stage1_ctx[d][$clog2(NumCtx)-1:0]];
        cfg_pipe_q[d][2] <= cfg_pipe_q[d][1];
        cfg_pipe_q[d][3] <= cfg_pipe_q[d][2];
        cfg_pipe_q[d][4] <= cfg_pipe_q[d][3];
        if (pushed[d]) begin
          cfg_shadow_q[d][shadow_wr_q[d]] <= cfg_pipe_q[d][4];
          shadow_wr_q[d] <= shadow_wr_q[d] + 1'b1;
        end
        if (popped[d]) shadow_rd_q[d] <= shadow_rd_q[d] + 1'b1;
      end
    end
  end

  assign ar_window = u_rd.u_addr.queue_out.tag.window;
  assign aw_window = u_wr.u_addr.queue_out.tag.window;
  assign ar_queue = cfg_shadow_q[0][shadow_rd_q[0]];
  assign aw_queue = cfg_shadow_q[1][shadow_rd_q[1]];
  assign ar_in_input = inside_io(
      m_axi_araddr_o, m_axi_arlen_o, ar_queue.in_base, EndW'(ar_queue.in_size)
  );
  assign ar_in_ring = inside_io(
      m_axi_araddr_o, m_axi_arlen_o, ar_queue.queue_base, EndW'(ar_queue.entries) << DescShift
  );
  assign aw_in_input = inside_io(
      m_axi_awaddr_o, m_axi_awlen_o, aw_queue.in_base, EndW'(aw_queue.in_size)
  );
  assign aw_in_ring = inside_io(
      m_axi_awaddr_o, m_axi_awlen_o, aw_queue.queue_base, EndW'(aw_queue.entries) << DescShift
  );

  `ITH_ASSERT(ar_input_inside, m_axi_arvalid_o && ar_window == TagInput |-> ar_in_input)
  `ITH_ASSERT(ar_ring_inside,
              m_axi_arvalid_o && ar_window == TagQueue |-> ar_in_ring && ar_in_input)
  `ITH_ASSERT(aw_input_inside, m_axi_awvalid_o && aw_window == TagInput |-> aw_in_input)
  `ITH_ASSERT(aw_ring_inside,
              m_axi_awvalid_o && aw_window == TagQueue |-> aw_in_ring && aw_in_input)
`endif

  `ITH_ASSERT_HANDSHAKE(err_hs, err_valid_o, err_ready_i, err_o)
  `ITH_ASSERT(ar_not_idle, !(m_axi_arvalid_o && (ctx_idle_o == '1)))
  `ITH_ASSERT(aw_not_idle, !(m_axi_awvalid_o && (ctx_idle_o == '1)))
  `ITH_ASSERT_KNOWN(awvalid_known, m_axi_awvalid_o)
  `ITH_ASSERT_KNOWN(wvalid_known, m_axi_wvalid_o)
  `ITH_ASSERT_KNOWN(arvalid_known, m_axi_arvalid_o)
  `ITH_ASSERT_KNOWN(ready_known, {rd_req_ready_o, wr_req_ready_o, wr_data_ready_o})

endmodule
