// Every AR and AW burst inside its context's work region or ring, and with
// Io set, job-queue bursts inside the input window and the descriptor ring

module ith_mem_window_formal
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 2,
    parameter int unsigned QuotaPerCtx = 2,
    parameter int unsigned FieldW = 3,
    parameter bit Io = 1'b0
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic       [      NumCtx-1:0][3:0]  work_top_i,
    input logic       [      NumCtx-1:0][3:0]  ring_top_i,
    input logic       [      NumCtx-1:0][3:0][FieldW-1:0] region_field_i,
    input logic       [      NumCtx-1:0][7:0][FieldW-1:0] layout_field_i,
    input logic       [      NumCtx-1:0][3:0]  in_top_i,
    input logic       [      NumCtx-1:0][1:0][FieldW-1:0] in_field_i,
    input logic       [      NumCtx-1:0][4:0]  queue_field_i,
    input logic       [      NumCtx-1:0][3:0]  entries_i,
    input logic       [NumRdClients-1:0]       rd_req_valid_i,
    input mem_req_t   [NumRdClients-1:0]       rd_req_i,
    input logic       [NumWrClients-1:0]       wr_req_valid_i,
    input mem_req_t   [NumWrClients-1:0]       wr_req_i,
    input logic       [NumWrClients-1:0]       wr_data_valid_i,
    input logic                                err_ready_i,
    input logic                                m_axi_awready_i,
    input logic                                m_axi_wready_i,
    input logic       [      AxiIdW-1:0]       m_axi_bid_i,
    input logic       [             1:0]       m_axi_bresp_i,
    input logic                                m_axi_bvalid_i,
    input logic                                m_axi_arready_i,
    input logic       [      AxiIdW-1:0]       m_axi_rid_i,
    input logic       [             1:0]       m_axi_rresp_i,
    input logic                                m_axi_rlast_i,
    input logic                                m_axi_rvalid_i
);

  localparam int unsigned CntW = $clog2(MaxOutstanding + 1);
  localparam int unsigned NumIds = 16;

  logic [NumRdClients-1:0] rd_req_ready;
  logic [NumWrClients-1:0] wr_req_ready;
  logic [NumWrClients-1:0] wr_data_ready;
  mem_wdata_t [NumWrClients-1:0] wr_data;

  logic [AxiAddrW-1:0] awaddr;
  logic [AxiAddrW-1:0] araddr;
  logic [AxiIdW-1:0] awid;
  logic [AxiLenW-1:0] awlen;
  logic awvalid;
  logic wvalid;
  logic wlast;
  logic bready;
  logic [AxiIdW-1:0] arid;
  logic [AxiLenW-1:0] arlen;
  logic arvalid;
  logic rready;

  // Region and layout fields are free only in bits 12 to 14, and the window
  // bases also in bits 36 to 39, so the adder chain stays small enough to
  // solve. The carry across the pipeline's split at bit 20 is not reached.
  region_t [NumCtx-1:0] region_i;
  layout_t [NumCtx-1:0] layout_i;

  function automatic logic [OffsetW-1:0] field(input logic [FieldW-1:0] value);
    return OffsetW'(value) << 12;
  endfunction

  for (genvar c = 0; c < NumCtx; c++) begin : g_config
    assign region_i[c] = '{
            work_base: {work_top_i[c], 36'(field(region_field_i[c][0]))},
            work_size: field(region_field_i[c][1]),
            ring_base: {ring_top_i[c], 36'(field(region_field_i[c][2]))},
            ring_size: field(region_field_i[c][3])
        };
    assign layout_i[c] = '{
            segbuf_base: field(layout_field_i[c][0]),
            segbuf_slot: field(layout_field_i[c][1]),
            coef_base: field(layout_field_i[c][2]),
            coef_slot: field(layout_field_i[c][3]),
            coded_base: field(layout_field_i[c][4]),
            coded_slot: field(layout_field_i[c][5]),
            rdtab_base: field(layout_field_i[c][6]),
            rdtab_slot: field(layout_field_i[c][7]),
            needed: '0
        };
  end

  // Input window as the work region; the ring base is free in bits 10 to 14,
  // so a ring may start below the window or run past its end, and it holds
  // up to 15 entries.
  queue_cfg_t [NumCtx-1:0] queue_cfg;

  for (genvar c = 0; c < NumCtx; c++) begin : g_queue
    if (Io) begin : g_io
      assign queue_cfg[c] = '{
              queue_base: {in_top_i[c], 36'(OffsetW'(queue_field_i[c]) << 10)},
              entries: QueueIdxW'(entries_i[c]),
              in_base: {in_top_i[c], 36'(field(in_field_i[c][0]))},
              in_size: field(in_field_i[c][1])
          };
    end else begin : g_closed
      assign queue_cfg[c] = '0;
    end
  end

  // payloads play no part in the addresses
  assign wr_data = '0;

  ith_mem #(
      .NumCtx     (NumCtx),
      .QuotaPerCtx(QuotaPerCtx)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .region_i       (region_i),
      .layout_i       (layout_i),
      .queue_cfg_i    (queue_cfg),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(),
      .rd_data_o      (),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_done_o      (),
      .wr_err_o       (),
      .ctx_idle_o     (),
      .rd_mark_o      (),
      .wr_mark_o      (),
      .err_valid_o    (),
      .err_ready_i    (err_ready_i),
      .err_o          (),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) rst_ni == started_q);

  // configuration held, as csr latches it at enable
  assume property (@(posedge clk_i) !started_q ||
                   (work_top_i == $past(work_top_i) && ring_top_i == $past(ring_top_i) &&
                    region_field_i == $past(region_field_i) &&
                    layout_field_i == $past(layout_field_i) && in_top_i == $past(in_top_i) &&
                    in_field_i == $past(in_field_i) && queue_field_i == $past(queue_field_i) &&
                    entries_i == $past(entries_i)));

  // clients hold a request until it is taken
  for (genvar i = 0; i < NumRdClients; i++) begin : g_rd_client
    assume property (@(posedge clk_i) !started_q || !$past(rd_req_valid_i[i] && !rd_req_ready[i]) ||
                     (rd_req_valid_i[i] && (rd_req_i[i] == $past(rd_req_i[i]))));
  end
  for (genvar i = 0; i < NumWrClients; i++) begin : g_wr_client
    assume property (@(posedge clk_i) !started_q || !$past(wr_req_valid_i[i] && !wr_req_ready[i]) ||
                     (wr_req_valid_i[i] && (wr_req_i[i] == $past(wr_req_i[i]))));
  end

  // Memory model. A response needs an accepted burst of its ID, and a B also a
  // finished W burst; the slave may end an R burst at any beat, which covers
  // every legal length.
  logic [NumIds-1:0][CntW-1:0] ar_open_q;
  logic [NumIds-1:0][CntW-1:0] aw_open_q;
  logic [CntW:0] w_done_q;
  logic [CntW:0] b_done_q;
  logic ar_fire;
  logic aw_fire;
  logic r_end;
  logic b_fire;

  assign ar_fire = arvalid && m_axi_arready_i;
  assign aw_fire = awvalid && m_axi_awready_i;
  assign r_end = m_axi_rvalid_i && rready && m_axi_rlast_i;
  assign b_fire = m_axi_bvalid_i && bready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_open_q <= '0;
      aw_open_q <= '0;
      w_done_q <= '0;
      b_done_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        ar_open_q[id] <= ar_open_q[id] + CntW'(ar_fire && 32'(arid) == id) -
            CntW'(r_end && 32'(m_axi_rid_i) == id);
        aw_open_q[id] <= aw_open_q[id] + CntW'(aw_fire && 32'(awid) == id) -
            CntW'(b_fire && 32'(m_axi_bid_i) == id);
      end
      w_done_q <= w_done_q + (CntW + 1)'(wvalid && m_axi_wready_i && wlast);
      b_done_q <= b_done_q + (CntW + 1)'(b_fire);
    end
  end

  assume property (@(posedge clk_i) !m_axi_rvalid_i ||
                   (m_axi_rid_i < AxiIdW'(NumIds) && ar_open_q[m_axi_rid_i[3:0]] != '0));
  assume property (@(posedge clk_i) !m_axi_bvalid_i ||
                   (m_axi_bid_i < AxiIdW'(NumIds) && aw_open_q[m_axi_bid_i[3:0]] != '0 &&
                    w_done_q != b_done_q));
  assume property (@(posedge clk_i) !started_q || !$past(m_axi_bvalid_i && !bready) ||
                   (m_axi_bvalid_i && (m_axi_bid_i == $past(m_axi_bid_i)) && (m_axi_bresp_i == $past(m_axi_bresp_i))));

  // Burst against the window of the context and store it was issued for. The
  // AXI ID names only the client, so the context and store are taken from the
  // tag that travels with the address.
  function automatic logic inside_window(input logic [AxiAddrW-1:0] addr,
                                         input logic [AxiLenW-1:0] len, input region_t region,
                                         input logic ring);
    logic [AxiAddrW:0] low;
    logic [AxiAddrW:0] high;
    logic [AxiAddrW:0] burst_end;
    low = {1'b0, ring ? region.ring_base : region.work_base};
    high = low + (AxiAddrW + 1)'(ring ? region.ring_size : region.work_size);
    burst_end = {1'b0, addr} + ((AxiAddrW + 1)'(len) + 1'b1) * (AxiAddrW + 1)'(BeatBytes);
    return {1'b0, addr} >= low && burst_end <= high;
  endfunction

  function automatic logic inside_page(input logic [AxiAddrW-1:0] addr,
                                       input logic [AxiLenW-1:0] len);
    return 13'(addr[11:0]) + (13'(len) + 1'b1) * 13'(BeatBytes) <= 13'd4096;
  endfunction

  // a burst inside [base, base + size)
  function automatic logic inside_io(input logic [AxiAddrW-1:0] addr,
                                     input logic [AxiLenW-1:0] len,
                                     input logic [AxiAddrW-1:0] base,
                                     input logic [AxiAddrW+1:0] size);
    logic [AxiAddrW+1:0] burst_end;
    burst_end = (AxiAddrW + 2)'(addr) + ((AxiAddrW + 2)'(len) + 1'b1) * (AxiAddrW + 2)'(BeatBytes);
    return addr >= base && burst_end <= (AxiAddrW + 2)'(base) + size;
  endfunction

  logic [CtxW-1:0] ar_ctx;
  logic [CtxW-1:0] aw_ctx;
  logic [1:0] ar_window;
  logic [1:0] aw_window;
  logic ar_in_input, ar_in_ring, aw_in_input, aw_in_ring;

  assign ar_ctx = u_dut.u_rd.u_addr.queue_out.tag.ctx;
  assign ar_window = u_dut.u_rd.u_addr.queue_out.tag.window;
  assign aw_ctx = u_dut.u_wr.u_addr.queue_out.tag.ctx;
  assign aw_window = u_dut.u_wr.u_addr.queue_out.tag.window;

  assign ar_in_input = inside_io(araddr, arlen, queue_cfg[ar_ctx[0]].in_base,
                                 (AxiAddrW + 2)'(queue_cfg[ar_ctx[0]].in_size));
  assign ar_in_ring = inside_io(araddr, arlen, queue_cfg[ar_ctx[0]].queue_base,
                                (AxiAddrW + 2)'(queue_cfg[ar_ctx[0]].entries) << 6);
  assign aw_in_input = inside_io(awaddr, awlen, queue_cfg[aw_ctx[0]].in_base,
                                 (AxiAddrW + 2)'(queue_cfg[aw_ctx[0]].in_size));
  assign aw_in_ring = inside_io(awaddr, awlen, queue_cfg[aw_ctx[0]].queue_base,
                                (AxiAddrW + 2)'(queue_cfg[aw_ctx[0]].entries) << 6);

  // Without Io the job queue windows are closed (no queue configuration), so
  // every burst is in the work region or the ring.
  ar_inside_window :
  assert property (@(posedge clk_i) !rst_ni || !arvalid ||
                   (ar_ctx < CtxW'(NumCtx) && arlen < AxiLenW'(BurstBeats) &&
                    (Io || ar_window[1] == 1'b0) &&
                    (ar_window[1] || inside_window(araddr, arlen, region_i[ar_ctx[0]],
                                                   ar_window == 2'd1))));
  aw_inside_window :
  assert property (@(posedge clk_i) !rst_ni || !awvalid ||
                   (aw_ctx < CtxW'(NumCtx) && awlen < AxiLenW'(BurstBeats) &&
                    (Io || aw_window[1] == 1'b0) &&
                    (aw_window[1] || inside_window(awaddr, awlen, region_i[aw_ctx[0]],
                                                   aw_window == 2'd1))));

  // the input window and the descriptor ring inside it
  ar_input_inside :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || ar_window != 2'd2 || ar_in_input);
  ar_ring_inside :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || ar_window != 2'd3 ||
                   (ar_in_ring && ar_in_input));
  aw_input_inside :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || aw_window != 2'd2 || aw_in_input);
  aw_ring_inside :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || aw_window != 2'd3 ||
                   (aw_in_ring && aw_in_input));
  ar_inside_page :
  assert property (@(posedge clk_i) !rst_ni || !arvalid || inside_page(araddr, arlen));
  aw_inside_page :
  assert property (@(posedge clk_i) !rst_ni || !awvalid || inside_page(awaddr, awlen));

  // ---------------------------------------------------------------------------
  // Invariants that make the window properties inductive, proved with them.
  // Every request that can still pass the firewall check, and every burst
  // behind it in the address stages and queue, already meets the properties
  // at the port; the firewall limits never exceed the room they stand for.
  // ---------------------------------------------------------------------------

  localparam int unsigned SplitW = 20;
  localparam int unsigned RelW = OffsetW + 2;
  localparam int unsigned NumStores = 5;
  localparam int unsigned NumEntries = NumCtx * NumStores;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam int unsigned QueueEntryW = AxiAddrW + 11;

  // the unit's store bases and slots, and its job-queue windows
  logic [NumCtx-1:0][NumStores-1:0][OffsetW-1:0] store_base;
  logic [NumCtx-1:0][NumStores-1:0][OffsetW-1:0] store_slot;

  assign store_base = u_dut.store_base;
  assign store_slot = u_dut.store_slot;

  // every checked property of one burst at the port
  function automatic logic burst_ok(input logic [AxiAddrW-1:0] addr,
                                    input logic [BeatsW-1:0] beats_m1, input logic [CtxW-1:0] ctx,
                                    input logic [1:0] window);
    logic [AxiLenW-1:0] len;
    queue_cfg_t queue;
    len = AxiLenW'(beats_m1);
    queue = queue_cfg[ctx[0]];
    return ctx < CtxW'(NumCtx) && (Io || window[1] == 1'b0) &&
        (window[1] || inside_window(addr, len, region_i[ctx[0]], window == 2'd1)) &&
        (window != 2'd2 || inside_io(addr, len, queue.in_base, (AxiAddrW + 2)'(queue.in_size))) &&
        (window != 2'd3 ||
         (inside_io(addr, len, queue.queue_base, (AxiAddrW + 2)'(queue.entries) << 6) &&
          inside_io(addr, len, queue.in_base, (AxiAddrW + 2)'(queue.in_size)))) &&
        inside_page(addr, len);
  endfunction

  // the address stages' arithmetic from stage 2 on
  function automatic logic [AxiAddrW-1:0] addr_from_rel(input logic [RelW-1:0] rel,
                                                        input logic [AxiAddrW-1:0] window);
    logic [SplitW:0] low;
    logic [AxiAddrW-SplitW-1:0] high;
    low = {1'b0, window[SplitW-1:0]} + {1'b0, rel[SplitW-1:0]};
    high = window[AxiAddrW-1:SplitW] + (AxiAddrW - SplitW)'(rel[RelW-1:SplitW]) +
        (AxiAddrW - SplitW)'(low[SplitW]);
    return {high, low[SplitW-1:0]};
  endfunction

  function automatic logic [AxiAddrW-1:0] addr_from_part(input logic [OffsetW:0] part,
                                                         input logic [OffsetW-1:0] offset,
                                                         input logic [AxiAddrW-1:0] window);
    return addr_from_rel({1'b0, part} + RelW'(offset), window);
  endfunction

  // place of a queue entry behind the read pointer
  function automatic logic [QueuePtrW-1:0] queue_dist(input int unsigned slot,
                                                      input logic [QueuePtrW-1:0] rd_ptr);
    return QueuePtrW'(slot) - rd_ptr;
  endfunction

  // the window tag and address a request gets in stage 1
  function automatic logic [1:0] req_window(input mem_req_t req);
    case (req.store)
      STORE_RING: return 2'd1;
      STORE_INPUT: return 2'd2;
      STORE_QUEUE: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [AxiAddrW-1:0] req_addr(input mem_req_t req);
    logic work;
    logic [2:0] store;
    logic [OffsetW-1:0] base;
    logic [OffsetW-1:0] slot;
    logic [AxiAddrW-1:0] window;
    work = (req.store <= STORE_RDTAB) || (req.store == STORE_STAGE);
    store = (req.store == STORE_STAGE) ? 3'd4 : {1'b0, req.store[1:0]};
    base = work ? store_base[req.ctx[0]][store] : '0;
    slot = (work && req.slot[0]) ? store_slot[req.ctx[0]][store] : '0;
    case (req.store)
      STORE_RING: window = region_i[req.ctx[0]].ring_base;
      STORE_INPUT: window = queue_cfg[req.ctx[0]].in_base;
      STORE_QUEUE: window = queue_cfg[req.ctx[0]].queue_base;
      default: window = region_i[req.ctx[0]].work_base;
    endcase
    return addr_from_part({1'b0, base} + {1'b0, slot}, req.offset, window);
  endfunction

  // A request that passed the check never names the staging store, whose
  // limit is always zero here (no WORK_NEEDED).
  function automatic logic req_ok(input mem_req_t req);
    return req.store != STORE_STAGE &&
        burst_ok(req_addr(req), req.beats_m1, req.ctx, req_window(req));
  endfunction

  // room left in the work region past a slot start, as the firewall sweep
  function automatic logic [OffsetW-1:0] room(input logic [OffsetW-1:0] size,
                                              input logic [OffsetW:0] start);
    logic [OffsetW+1:0] diff;
    diff = {2'b00, size} - {1'b0, start};
    return diff[OffsetW+1] ? '0 : diff[OffsetW-1:0];
  endfunction

  // cycles since reset, to three: the queue limits settle in three
  logic [1:0] settle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) settle_q <= '0;
    else if (settle_q != 2'd3) settle_q <= settle_q + 1'b1;
  end

  // job-queue limits and the staging slot
  for (genvar c = 0; c < NumCtx; c++) begin : g_io_inv
    logic [AxiAddrW:0] ring_rel;
    logic [AxiAddrW:0] ring_room;
    logic [OffsetW-1:0] room_bytes;
    logic [OffsetW-1:0] ring_bytes;

    assign ring_rel = {1'b0, queue_cfg[c].queue_base} - {1'b0, queue_cfg[c].in_base};
    assign ring_room = (AxiAddrW + 1)'(queue_cfg[c].in_size) - ring_rel;
    assign room_bytes = (ring_rel[AxiAddrW] || ring_room[AxiAddrW]) ? '0 : OffsetW'(ring_room);
    assign ring_bytes = OffsetW'(queue_cfg[c].entries) << 6;

    always_comb begin
      if (rst_ni) begin
        io_limits_settled :
        assert (((settle_q == 2'd0 || (u_dut.g_io[c].ring_rel_q == ring_rel &&
                                       u_dut.g_io[c].ring_bytes_q == ring_bytes)) &&
                 (settle_q < 2'd2 || u_dut.g_io[c].room_q == room_bytes) &&
                 (settle_q != 2'd3 || u_dut.g_io[c].queue_limit_q ==
                      ((room_bytes < ring_bytes) ? room_bytes : ring_bytes))));
      end
    end
    always_comb begin
      if (rst_ni) begin
        stage_slot_empty :
        assert (u_dut.stage_slot_q[c] == '0);
      end
    end
  end

  // firewall sweep: stages carry the terms of their entry, and the table
  // holds at most the limit of each entry
  logic [NumEntries-1:0][OffsetW-1:0] entry_base;
  logic [NumEntries-1:0][OffsetW-1:0] entry_slot;
  logic [NumEntries-1:0][OffsetW-1:0] entry_work;
  logic [NumEntries-1:0] entry_stage;

  for (genvar c = 0; c < NumCtx; c++) begin : g_entry_ctx
    for (genvar s = 0; s < NumStores; s++) begin : g_entry_store
      assign entry_base[c*NumStores+s]  = store_base[c][s];
      assign entry_slot[c*NumStores+s]  = store_slot[c][s];
      assign entry_work[c*NumStores+s]  = region_i[c].work_size;
      assign entry_stage[c*NumStores+s] = (s == NumStores - 1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      sweep_in_range :
      assert ((u_dut.u_window.index_q < 4'(NumEntries) &&
               u_dut.u_window.sel_store_q < 3'(NumStores) &&
               32'(u_dut.u_window.index_q) ==
                   32'(u_dut.u_window.sel_ctx_q) * NumStores + 32'(u_dut.u_window.sel_store_q)));
    end
  end
  always_comb begin
    if (rst_ni) begin
      sweep_stages_settle :
      assert (((!u_dut.u_window.s1_valid_q || settle_q >= 2'd1) &&
               (!u_dut.u_window.s2_valid_q || settle_q >= 2'd2) &&
               (!u_dut.u_window.s3_valid_q || settle_q == 2'd3) &&
               (!u_dut.u_window.valid_q || settle_q == 2'd3)));
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_sweep_inv
    logic [OffsetW:0] start0;
    logic [OffsetW:0] start1;
    logic [OffsetW-1:0] room0;
    logic [OffsetW-1:0] room1;

    assign start0 = {1'b0, entry_base[e]};
    assign start1 = {1'b0, entry_base[e]} + {1'b0, entry_slot[e]};
    assign room0 = room(entry_work[e], start0);
    assign room1 = room(entry_work[e], start1);

    always_comb begin
      if (rst_ni) begin
        sweep_stage1 :
        assert (!u_dut.u_window.s1_valid_q ||
                 u_dut.u_window.s1_index_q != 4'(e) ||
                 (entry_stage[e] ? u_dut.u_window.s1_slot_q == '0 :
                  (u_dut.u_window.s1_base_q == entry_base[e] &&
                   u_dut.u_window.s1_slot_q == entry_slot[e] &&
                   u_dut.u_window.s1_work_q == entry_work[e])));
      end
    end
    always_comb begin
      if (rst_ni) begin
        sweep_stage2 :
        assert (!u_dut.u_window.s2_valid_q ||
                 u_dut.u_window.s2_index_q != 4'(e) ||
                 (entry_stage[e] ? u_dut.u_window.s2_slot_q == '0 :
                  (u_dut.u_window.s2_start0_q == start0 &&
                   u_dut.u_window.s2_start1_q == start1 &&
                   u_dut.u_window.s2_slot_q == entry_slot[e] &&
                   u_dut.u_window.s2_work_q == entry_work[e])));
      end
    end
    always_comb begin
      if (rst_ni) begin
        sweep_stage3 :
        assert (!u_dut.u_window.s3_valid_q ||
                 u_dut.u_window.s3_index_q != 4'(e) ||
                 (entry_stage[e] ? u_dut.u_window.s3_slot_q == '0 :
                  (u_dut.u_window.s3_room0_q == room0 &&
                   u_dut.u_window.s3_room1_q == room1 &&
                   u_dut.u_window.s3_slot_q == entry_slot[e])));
      end
    end
    always_comb begin
      if (rst_ni) begin
        sweep_table :
        assert ((entry_stage[e] ? u_dut.u_window.table_q[e] == '0 :
                 (u_dut.u_window.table_q[e][0] <= room0 &&
                  u_dut.u_window.table_q[e][0] <= entry_slot[e] &&
                  u_dut.u_window.table_q[e][1] <= room1 &&
                  u_dut.u_window.table_q[e][1] <= entry_slot[e])));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      sweep_index_stages :
      assert (((!u_dut.u_window.s1_valid_q || u_dut.u_window.s1_index_q < 4'(NumEntries)) &&
               (!u_dut.u_window.s2_valid_q || u_dut.u_window.s2_index_q < 4'(NumEntries)) &&
               (!u_dut.u_window.s3_valid_q || u_dut.u_window.s3_index_q < 4'(NumEntries))));
    end
  end

  // read side
  for (genvar i = 0; i < NumRdClients; i++) begin : g_rd_front
    always_comb begin
      if (rst_ni) begin
        rd_check_sound :
        assert (!(u_dut.u_rd.g_front[i].u_front.check_valid_q &&
                   u_dut.u_rd.g_front[i].u_front.check_aligned_q &&
                   u_dut.u_rd.g_front[i].u_front.check_end_q <=
                       {1'b0, u_dut.u_rd.g_front[i].u_front.check_limit_q}) ||
                 req_ok(u_dut.u_rd.g_front[i].u_front.check_req_q));
      end
    end
    always_comb begin
      if (rst_ni) begin
        rd_head_sound :
        assert (!(u_dut.u_rd.g_front[i].u_front.head_valid_q &&
                   u_dut.u_rd.g_front[i].u_front.head_ok_q) ||
                 req_ok(u_dut.u_rd.g_front[i].u_front.head_req_q));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      rd_pointer_range :
      assert (u_dut.u_rd.u_arb.pointer_q < 3'(NumRdClients));
    end
  end
  always_comb begin
    if (rst_ni) begin
      rd_stage1_sound :
      assert (!u_dut.u_rd.u_addr.s1_valid_q ||
               req_ok(u_dut.u_rd.u_addr.s1_req_q));
    end
  end
  always_comb begin
    if (rst_ni) begin
      rd_stage2_sound :
      assert (!u_dut.u_rd.u_addr.s2_valid_q ||
               burst_ok(addr_from_part({1'b0, u_dut.u_rd.u_addr.s2_base_q} +
                                       {1'b0, u_dut.u_rd.u_addr.s2_slot_q},
                                       u_dut.u_rd.u_addr.s2_offset_q,
                                       u_dut.u_rd.u_addr.s2_window_q),
                        u_dut.u_rd.u_addr.s2_tag_q.beats_m1, u_dut.u_rd.u_addr.s2_tag_q.ctx,
                        u_dut.u_rd.u_addr.s2_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      rd_stage3_sound :
      assert (!u_dut.u_rd.u_addr.s3_valid_q ||
               burst_ok(addr_from_part(u_dut.u_rd.u_addr.s3_part_q,
                                       u_dut.u_rd.u_addr.s3_offset_q,
                                       u_dut.u_rd.u_addr.s3_window_q),
                        u_dut.u_rd.u_addr.s3_tag_q.beats_m1, u_dut.u_rd.u_addr.s3_tag_q.ctx,
                        u_dut.u_rd.u_addr.s3_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      rd_stage4_sound :
      assert (!u_dut.u_rd.u_addr.s4_valid_q ||
               burst_ok(addr_from_rel(u_dut.u_rd.u_addr.s4_rel_q, u_dut.u_rd.u_addr.s4_window_q),
                        u_dut.u_rd.u_addr.s4_tag_q.beats_m1, u_dut.u_rd.u_addr.s4_tag_q.ctx,
                        u_dut.u_rd.u_addr.s4_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      rd_stage5_sound :
      assert (!u_dut.u_rd.u_addr.s5_valid_q ||
               burst_ok({u_dut.u_rd.u_addr.s5_window_high_q +
                         (AxiAddrW - SplitW)'(u_dut.u_rd.u_addr.s5_rel_high_q) +
                         (AxiAddrW - SplitW)'(u_dut.u_rd.u_addr.s5_low_q[SplitW]),
                         u_dut.u_rd.u_addr.s5_low_q[SplitW-1:0]},
                        u_dut.u_rd.u_addr.s5_tag_q.beats_m1, u_dut.u_rd.u_addr.s5_tag_q.ctx,
                        u_dut.u_rd.u_addr.s5_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      rd_queue_level :
      assert ((u_dut.u_rd.u_addr.u_queue.count_q <= 4'(QueueDepth) &&
               u_dut.u_rd.u_addr.u_queue.wr_ptr_q ==
                   QueuePtrW'(u_dut.u_rd.u_addr.u_queue.rd_ptr_q +
                              u_dut.u_rd.u_addr.u_queue.count_q)));
    end
  end
  for (genvar k = 0; k < QueueDepth; k++) begin : g_rd_queued
    logic [QueueEntryW-1:0] entry;

    assign entry = u_dut.u_rd.u_addr.u_queue.mem_q[k];

    always_comb begin
      if (rst_ni) begin
        rd_queued_sound :
        assert (!({1'b0, queue_dist(k, u_dut.u_rd.u_addr.u_queue.rd_ptr_q)} <
                   u_dut.u_rd.u_addr.u_queue.count_q) ||
                 burst_ok(entry[QueueEntryW-1-:AxiAddrW], entry[2:0], entry[7:5], entry[4:3]));
      end
    end
  end

  // write side
  for (genvar i = 0; i < NumWrClients; i++) begin : g_wr_front
    always_comb begin
      if (rst_ni) begin
        wr_check_sound :
        assert (!(u_dut.u_wr.g_front[i].u_front.check_valid_q &&
                   u_dut.u_wr.g_front[i].u_front.check_aligned_q &&
                   u_dut.u_wr.g_front[i].u_front.check_end_q <=
                       {1'b0, u_dut.u_wr.g_front[i].u_front.check_limit_q}) ||
                 req_ok(u_dut.u_wr.g_front[i].u_front.check_req_q));
      end
    end
    always_comb begin
      if (rst_ni) begin
        wr_head_sound :
        assert (!(u_dut.u_wr.g_front[i].u_front.head_valid_q &&
                   u_dut.u_wr.g_front[i].u_front.head_ok_q) ||
                 req_ok(u_dut.u_wr.g_front[i].u_front.head_req_q));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      wr_pointer_range :
      assert (u_dut.u_wr.u_arb.pointer_q < 3'(NumWrClients));
    end
  end
  always_comb begin
    if (rst_ni) begin
      wr_stage1_sound :
      assert (!u_dut.u_wr.u_addr.s1_valid_q ||
               req_ok(u_dut.u_wr.u_addr.s1_req_q));
    end
  end
  always_comb begin
    if (rst_ni) begin
      wr_stage2_sound :
      assert (!u_dut.u_wr.u_addr.s2_valid_q ||
               burst_ok(addr_from_part({1'b0, u_dut.u_wr.u_addr.s2_base_q} +
                                       {1'b0, u_dut.u_wr.u_addr.s2_slot_q},
                                       u_dut.u_wr.u_addr.s2_offset_q,
                                       u_dut.u_wr.u_addr.s2_window_q),
                        u_dut.u_wr.u_addr.s2_tag_q.beats_m1, u_dut.u_wr.u_addr.s2_tag_q.ctx,
                        u_dut.u_wr.u_addr.s2_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      wr_stage3_sound :
      assert (!u_dut.u_wr.u_addr.s3_valid_q ||
               burst_ok(addr_from_part(u_dut.u_wr.u_addr.s3_part_q,
                                       u_dut.u_wr.u_addr.s3_offset_q,
                                       u_dut.u_wr.u_addr.s3_window_q),
                        u_dut.u_wr.u_addr.s3_tag_q.beats_m1, u_dut.u_wr.u_addr.s3_tag_q.ctx,
                        u_dut.u_wr.u_addr.s3_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      wr_stage4_sound :
      assert (!u_dut.u_wr.u_addr.s4_valid_q ||
               burst_ok(addr_from_rel(u_dut.u_wr.u_addr.s4_rel_q, u_dut.u_wr.u_addr.s4_window_q),
                        u_dut.u_wr.u_addr.s4_tag_q.beats_m1, u_dut.u_wr.u_addr.s4_tag_q.ctx,
                        u_dut.u_wr.u_addr.s4_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      wr_stage5_sound :
      assert (!u_dut.u_wr.u_addr.s5_valid_q ||
               burst_ok({u_dut.u_wr.u_addr.s5_window_high_q +
                         (AxiAddrW - SplitW)'(u_dut.u_wr.u_addr.s5_rel_high_q) +
                         (AxiAddrW - SplitW)'(u_dut.u_wr.u_addr.s5_low_q[SplitW]),
                         u_dut.u_wr.u_addr.s5_low_q[SplitW-1:0]},
                        u_dut.u_wr.u_addr.s5_tag_q.beats_m1, u_dut.u_wr.u_addr.s5_tag_q.ctx,
                        u_dut.u_wr.u_addr.s5_tag_q.window));
    end
  end
  always_comb begin
    if (rst_ni) begin
      wr_queue_level :
      assert ((u_dut.u_wr.u_addr.u_queue.count_q <= 4'(QueueDepth) &&
               u_dut.u_wr.u_addr.u_queue.wr_ptr_q ==
                   QueuePtrW'(u_dut.u_wr.u_addr.u_queue.rd_ptr_q +
                              u_dut.u_wr.u_addr.u_queue.count_q)));
    end
  end
  for (genvar k = 0; k < QueueDepth; k++) begin : g_wr_queued
    logic [QueueEntryW-1:0] entry;

    assign entry = u_dut.u_wr.u_addr.u_queue.mem_q[k];

    always_comb begin
      if (rst_ni) begin
        wr_queued_sound :
        assert (!({1'b0, queue_dist(k, u_dut.u_wr.u_addr.u_queue.rd_ptr_q)} <
                   u_dut.u_wr.u_addr.u_queue.count_q) ||
                 burst_ok(entry[QueueEntryW-1-:AxiAddrW], entry[2:0], entry[7:5], entry[4:3]));
      end
    end
  end

  // bursts reach the ports within the proof depth
  ar_issued :
  cover property (@(posedge clk_i) rst_ni && arvalid && m_axi_arready_i);
  aw_issued :
  cover property (@(posedge clk_i) rst_ni && awvalid && m_axi_awready_i);
  ring_read_issued :
  cover property (@(posedge clk_i) rst_ni && arvalid && m_axi_arready_i && ar_window == 2'd3);

endmodule
