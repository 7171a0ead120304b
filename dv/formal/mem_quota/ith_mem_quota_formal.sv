// Outstanding-burst quota of the memory front end

module ith_mem_quota_formal
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 2,
    parameter int unsigned QuotaPerCtx = 2,
    // contexts laid out for BIL input, with a staging store
    parameter logic [NumCtx-1:0] BilCtx = 'b01,
    parameter bit CheckRd = 1'b1,
    parameter bit CheckWr = 1'b1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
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
  localparam int unsigned StageQuota = QuotaPerCtx / 2;
  localparam int unsigned NumIds = 16;

  logic [NumRdClients-1:0] rd_req_ready;
  logic [NumWrClients-1:0] wr_req_ready;
  logic [NumWrClients-1:0] wr_data_ready;
  mem_wdata_t [NumWrClients-1:0] wr_data;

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

  // Payloads play no part in the counts. A fixed small layout keeps the
  // firewall in play (offsets past a slot are refused) at low cost. A BIL
  // context has two staging slots past its RD table, a BIP context none.
  region_t [NumCtx-1:0] region;
  layout_t [NumCtx-1:0] layout;

  assign wr_data = '0;

  for (genvar c = 0; c < NumCtx; c++) begin : g_config
    assign region[c] = '{
            work_base: AxiAddrW'(64'h10_0000_0000 + c * 32'h0010_0000),
            work_size: 32'h0001_0000,
            ring_base: AxiAddrW'(64'h20_0000_0000 + c * 32'h0010_0000),
            ring_size: 32'h0000_2000
        };
    assign layout[c] = '{
            segbuf_base: 32'h0000_0000,
            segbuf_slot: 32'h0000_1000,
            coef_base: 32'h0000_2000,
            coef_slot: 32'h0000_1000,
            coded_base: 32'h0000_4000,
            coded_slot: 32'h0000_2000,
            rdtab_base: 32'h0000_8000,
            rdtab_slot: 32'h0000_1000,
            needed: BilCtx[c] ? 32'h0000_c000 : 32'h0000_a000
        };
  end

  ith_mem #(
      .NumCtx     (NumCtx),
      .QuotaPerCtx(QuotaPerCtx),
      .StageQuota (StageQuota)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .region_i       (region),
      .layout_i       (layout),
      .queue_cfg_i    ('0),
      .layout_change_i('0),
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
      .m_axi_awaddr_o (),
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
      .m_axi_araddr_o (),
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

  // bursts outstanding at the ports
  logic [CntW:0] rd_open;
  logic [CntW:0] wr_open;

  always_comb begin
    rd_open = '0;
    wr_open = '0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      rd_open = rd_open + (CntW + 1)'(ar_open_q[id]);
      wr_open = wr_open + (CntW + 1)'(aw_open_q[id]);
    end
  end

  // quota per context and direction
  for (genvar c = 0; c < NumCtx; c++) begin : g_quota
    rd_quota_bound :
    assert property (@(posedge clk_i) !rst_ni || !CheckRd || u_dut.u_rd.issued_q[c] <= CntW'(QuotaPerCtx));
    wr_quota_bound :
    assert property (@(posedge clk_i) !rst_ni || !CheckWr || u_dut.u_wr.issued_q[c] <= CntW'(QuotaPerCtx));
  end

  // total per direction, counted inside and at the ports
  rd_total_bound :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd || u_dut.u_rd.total_q <= CntW'(MaxOutstanding));
  wr_total_bound :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr || u_dut.u_wr.total_q <= CntW'(MaxOutstanding));
  rd_port_bound :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd || rd_open <= (CntW + 1)'(u_dut.u_rd.total_q));
  wr_port_bound :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr || wr_open <= (CntW + 1)'(u_dut.u_wr.total_q));

  // Invariants that make the bounds inductive. Every burst counted in
  // issued_q waits in the track queue of its client, and a tracked burst is
  // in the address stages or queue, open at the port, or in the R or B
  // capture. Queue slots are read by constant index, live when they lie
  // between the read pointer and the count.
  localparam int unsigned TrackPtrW = $clog2(MaxOutstanding);
  localparam int unsigned AddrDepth = 8;
  localparam int unsigned AddrPtrW = $clog2(AddrDepth);
  localparam int unsigned RdClientW = $clog2(NumRdClients);
  localparam int unsigned WrClientW = $clog2(NumWrClients);
  localparam int unsigned ClientLow = 8;
  // context field of a tracker entry: ctx, store, slot, then quiet and the beat
  // count on the read side
  localparam int unsigned WrTrackCtxLow = $bits(store_e) + SlotW;
  localparam int unsigned RdTrackCtxLow = WrTrackCtxLow + 1 + BeatsW;
  localparam int unsigned SumW = 9;

  // distance from the read pointer, modulo the queue depth
  function automatic logic [TrackPtrW-1:0] track_dist(input int unsigned slot,
                                                      input logic [TrackPtrW-1:0] rd_ptr);
    return TrackPtrW'(slot) - rd_ptr;
  endfunction

  function automatic logic [AddrPtrW-1:0] addr_dist(input int unsigned slot,
                                                    input logic [AddrPtrW-1:0] rd_ptr);
    return AddrPtrW'(slot) - rd_ptr;
  endfunction

  // read side
  logic [NumRdClients:0][NumCtx-1:0][SumW-1:0] rd_ctx_sum;
  logic [NumRdClients:0][SumW-1:0] rd_track_sum;
  logic [NumRdClients-1:0] rd_slots_legal;
  logic [NumRdClients-1:0] rd_flight_match;
  logic [NumRdClients-1:0] rd_ptr_match;

  assign rd_ctx_sum[0] = '0;
  assign rd_track_sum[0] = '0;

  for (genvar i = 0; i < NumRdClients; i++) begin : g_rd_inv
    logic [CntW-1:0] count;
    logic [TrackPtrW-1:0] rd_ptr;
    logic [MaxOutstanding-1:0] live;
    logic [MaxOutstanding-1:0][CtxW-1:0] ctx;
    logic [NumCtx-1:0][CntW-1:0] per_ctx;
    logic [AddrDepth-1:0] queued;
    logic [SumW-1:0] flight;

    assign count  = u_dut.u_rd.g_track[i].u_track.count_q;
    assign rd_ptr = u_dut.u_rd.g_track[i].u_track.rd_ptr_q;

    for (genvar k = 0; k < MaxOutstanding; k++) begin : g_slot
      assign live[k] = CntW'(track_dist(k, rd_ptr)) < count;
      assign ctx[k]  = u_dut.u_rd.g_track[i].u_track.mem_q[k][RdTrackCtxLow+:CtxW];
    end

    always_comb begin
      per_ctx = '0;
      rd_slots_legal[i] = 1'b1;
      for (int unsigned k = 0; k < MaxOutstanding; k++) begin
        if (live[k]) begin
          rd_slots_legal[i] &= (ctx[k] < CtxW'(NumCtx));
          for (int unsigned c = 0; c < NumCtx; c++) per_ctx[c] += CntW'(ctx[k] == CtxW'(c));
        end
      end
    end

    for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
      assign rd_ctx_sum[i+1][c] = rd_ctx_sum[i][c] + SumW'(per_ctx[c]);
    end
    assign rd_track_sum[i+1] = rd_track_sum[i] + SumW'(count);
    assign rd_ptr_match[i] = (u_dut.u_rd.g_track[i].u_track.wr_ptr_q == TrackPtrW'(rd_ptr + count)) &&
        (count <= CntW'(MaxOutstanding));

    for (genvar k = 0; k < AddrDepth; k++) begin : g_queued
      assign queued[k] = 4'(addr_dist(k, u_dut.u_rd.u_addr.u_queue.rd_ptr_q)) <
              u_dut.u_rd.u_addr.u_queue.count_q &&
          u_dut.u_rd.u_addr.u_queue.mem_q[k][ClientLow+RdClientW-1:ClientLow] == RdClientW'(i);
    end

    assign flight = SumW'($countones(queued)) + SumW'(ar_open_q[RdClientId[i][3:0]]) +
        SumW'(u_dut.u_rd.u_addr.s1_valid_q && u_dut.u_rd.u_addr.s1_client_q == RdClientW'(i)) +
        SumW'(u_dut.u_rd.u_addr.s2_valid_q && u_dut.u_rd.u_addr.s2_tag_q.client == RdClientW'(i)) +
        SumW'(u_dut.u_rd.u_addr.s3_valid_q && u_dut.u_rd.u_addr.s3_tag_q.client == RdClientW'(i)) +
        SumW'(u_dut.u_rd.u_addr.s4_valid_q && u_dut.u_rd.u_addr.s4_tag_q.client == RdClientW'(i)) +
        SumW'(u_dut.u_rd.u_addr.s5_valid_q && u_dut.u_rd.u_addr.s5_tag_q.client == RdClientW'(i)) +
        SumW'(u_dut.u_rd.r_valid_q && u_dut.u_rd.r_last_q && u_dut.u_rd.r_id_q == RdClientId[i]);
    assign rd_flight_match[i] = (flight == SumW'(count));
  end

  // ids of no read client are never open, and a captured beat has a client
  logic rd_ids_known;

  always_comb begin
    rd_ids_known = !u_dut.u_rd.r_valid_q || u_dut.u_rd.r_known;
    for (int unsigned id = 0; id < NumIds; id++) begin
      logic used;
      used = 1'b0;
      for (int unsigned i = 0; i < NumRdClients; i++) used |= (RdClientId[i] == AxiIdW'(id));
      if (!used) rd_ids_known &= (ar_open_q[id] == '0);
    end
  end

  logic [3:0] rd_stages;
  assign rd_stages = 4'(u_dut.u_rd.u_addr.s1_valid_q) + 4'(u_dut.u_rd.u_addr.s2_valid_q) +
      4'(u_dut.u_rd.u_addr.s3_valid_q) + 4'(u_dut.u_rd.u_addr.s4_valid_q) +
      4'(u_dut.u_rd.u_addr.s5_valid_q);

  // write side
  logic [NumWrClients:0][NumCtx-1:0][SumW-1:0] wr_ctx_sum;
  logic [NumWrClients:0][SumW-1:0] wr_track_sum;
  logic [NumWrClients-1:0] wr_slots_legal;
  logic [NumWrClients-1:0] wr_flight_match;
  logic [NumWrClients-1:0] wr_ptr_match;

  assign wr_ctx_sum[0] = '0;
  assign wr_track_sum[0] = '0;

  for (genvar i = 0; i < NumWrClients; i++) begin : g_wr_inv
    logic [CntW-1:0] count;
    logic [TrackPtrW-1:0] rd_ptr;
    logic [MaxOutstanding-1:0] live;
    logic [MaxOutstanding-1:0][CtxW-1:0] ctx;
    logic [NumCtx-1:0][CntW-1:0] per_ctx;
    logic [AddrDepth-1:0] queued;
    logic [1:0] answered;
    logic [SumW-1:0] flight;

    assign count  = u_dut.u_wr.g_track[i].u_track.count_q;
    assign rd_ptr = u_dut.u_wr.g_track[i].u_track.rd_ptr_q;

    for (genvar k = 0; k < MaxOutstanding; k++) begin : g_slot
      assign live[k] = CntW'(track_dist(k, rd_ptr)) < count;
      assign ctx[k]  = u_dut.u_wr.g_track[i].u_track.mem_q[k][WrTrackCtxLow+:CtxW];
    end

    always_comb begin
      per_ctx = '0;
      wr_slots_legal[i] = 1'b1;
      for (int unsigned k = 0; k < MaxOutstanding; k++) begin
        if (live[k]) begin
          wr_slots_legal[i] &= (ctx[k] < CtxW'(NumCtx));
          for (int unsigned c = 0; c < NumCtx; c++) per_ctx[c] += CntW'(ctx[k] == CtxW'(c));
        end
      end
    end

    for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
      assign wr_ctx_sum[i+1][c] = wr_ctx_sum[i][c] + SumW'(per_ctx[c]);
    end
    assign wr_track_sum[i+1] = wr_track_sum[i] + SumW'(count);
    assign wr_ptr_match[i] = (u_dut.u_wr.g_track[i].u_track.wr_ptr_q == TrackPtrW'(rd_ptr + count)) &&
        (count <= CntW'(MaxOutstanding));

    for (genvar k = 0; k < AddrDepth; k++) begin : g_queued
      assign queued[k] = 4'(addr_dist(k, u_dut.u_wr.u_addr.u_queue.rd_ptr_q)) <
              u_dut.u_wr.u_addr.u_queue.count_q &&
          u_dut.u_wr.u_addr.u_queue.mem_q[k][ClientLow+WrClientW-1:ClientLow] == WrClientW'(i);
    end

    for (genvar k = 0; k < 2; k++) begin : g_answered
      assign answered[k] = 2'(1'(1'(k) ^ u_dut.u_wr.u_bresp.rd_ptr_q)) < u_dut.u_wr.u_bresp.count_q &&
          u_dut.u_wr.u_bresp.mem_q[k][AxiIdW+1:2] == WrClientId[i];
    end

    assign flight = SumW'($countones(queued)) + SumW'($countones(answered)) +
        SumW'(aw_open_q[WrClientId[i][3:0]]) +
        SumW'(u_dut.u_wr.u_addr.s1_valid_q && u_dut.u_wr.u_addr.s1_client_q == WrClientW'(i)) +
        SumW'(u_dut.u_wr.u_addr.s2_valid_q && u_dut.u_wr.u_addr.s2_tag_q.client == WrClientW'(i)) +
        SumW'(u_dut.u_wr.u_addr.s3_valid_q && u_dut.u_wr.u_addr.s3_tag_q.client == WrClientW'(i)) +
        SumW'(u_dut.u_wr.u_addr.s4_valid_q && u_dut.u_wr.u_addr.s4_tag_q.client == WrClientW'(i)) +
        SumW'(u_dut.u_wr.u_addr.s5_valid_q && u_dut.u_wr.u_addr.s5_tag_q.client == WrClientW'(i));
    assign wr_flight_match[i] = (flight == SumW'(count));
  end

  // ids of no write client are never open or answered
  logic wr_ids_known;

  always_comb begin
    wr_ids_known = 1'b1;
    for (int unsigned id = 0; id < NumIds; id++) begin
      logic used;
      used = 1'b0;
      for (int unsigned i = 0; i < NumWrClients; i++) used |= (WrClientId[i] == AxiIdW'(id));
      if (!used) wr_ids_known &= (aw_open_q[id] == '0);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      logic used;
      used = 1'b0;
      for (int unsigned i = 0; i < NumWrClients; i++) used |= (u_dut.u_wr.u_bresp.mem_q[k][AxiIdW+1:2] == WrClientId[i]);
      if (2'(1'(1'(k) ^ u_dut.u_wr.u_bresp.rd_ptr_q)) < u_dut.u_wr.u_bresp.count_q) wr_ids_known &= used;
    end
  end

  logic [3:0] wr_stages;
  assign wr_stages = 4'(u_dut.u_wr.u_addr.s1_valid_q) + 4'(u_dut.u_wr.u_addr.s2_valid_q) +
      4'(u_dut.u_wr.u_addr.s3_valid_q) + 4'(u_dut.u_wr.u_addr.s4_valid_q) +
      4'(u_dut.u_wr.u_addr.s5_valid_q);

  // address stages and queue hold only real clients
  logic rd_clients_legal;
  logic wr_clients_legal;

  always_comb begin
    rd_clients_legal =
        (!u_dut.u_rd.u_addr.s1_valid_q || u_dut.u_rd.u_addr.s1_client_q < RdClientW'(NumRdClients)) &&
        (!u_dut.u_rd.u_addr.s2_valid_q || u_dut.u_rd.u_addr.s2_tag_q.client < RdClientW'(NumRdClients)) &&
        (!u_dut.u_rd.u_addr.s3_valid_q || u_dut.u_rd.u_addr.s3_tag_q.client < RdClientW'(NumRdClients)) &&
        (!u_dut.u_rd.u_addr.s4_valid_q || u_dut.u_rd.u_addr.s4_tag_q.client < RdClientW'(NumRdClients)) &&
        (!u_dut.u_rd.u_addr.s5_valid_q || u_dut.u_rd.u_addr.s5_tag_q.client < RdClientW'(NumRdClients));
    wr_clients_legal =
        (!u_dut.u_wr.u_addr.s1_valid_q || u_dut.u_wr.u_addr.s1_client_q < WrClientW'(NumWrClients)) &&
        (!u_dut.u_wr.u_addr.s2_valid_q || u_dut.u_wr.u_addr.s2_tag_q.client < WrClientW'(NumWrClients)) &&
        (!u_dut.u_wr.u_addr.s3_valid_q || u_dut.u_wr.u_addr.s3_tag_q.client < WrClientW'(NumWrClients)) &&
        (!u_dut.u_wr.u_addr.s4_valid_q || u_dut.u_wr.u_addr.s4_tag_q.client < WrClientW'(NumWrClients)) &&
        (!u_dut.u_wr.u_addr.s5_valid_q || u_dut.u_wr.u_addr.s5_tag_q.client < WrClientW'(NumWrClients));
    for (int unsigned k = 0; k < AddrDepth; k++) begin
      if (4'(addr_dist(k, u_dut.u_rd.u_addr.u_queue.rd_ptr_q)) < u_dut.u_rd.u_addr.u_queue.count_q)
        rd_clients_legal &= u_dut.u_rd.u_addr.u_queue.mem_q[k][ClientLow+RdClientW-1:ClientLow] <
            RdClientW'(NumRdClients);
      if (4'(addr_dist(k, u_dut.u_wr.u_addr.u_queue.rd_ptr_q)) < u_dut.u_wr.u_addr.u_queue.count_q)
        wr_clients_legal &= u_dut.u_wr.u_addr.u_queue.mem_q[k][ClientLow+WrClientW-1:ClientLow] <
            WrClientW'(NumWrClients);
    end
  end

  rd_pointer_range :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd || u_dut.u_rd.u_arb.pointer_q < RdClientW'(NumRdClients));
  wr_pointer_range :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr || u_dut.u_wr.u_arb.pointer_q < WrClientW'(NumWrClients));
  rd_clients_real :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd || rd_clients_legal);
  wr_clients_real :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr || wr_clients_legal);

  for (genvar c = 0; c < NumCtx; c++) begin : g_issued_inv
    rd_issued_tracked :
    assert property (@(posedge clk_i) !rst_ni || !CheckRd || SumW'(u_dut.u_rd.issued_q[c]) == rd_ctx_sum[NumRdClients][c]);
    wr_issued_tracked :
    assert property (@(posedge clk_i) !rst_ni || !CheckWr || SumW'(u_dut.u_wr.issued_q[c]) == wr_ctx_sum[NumWrClients][c]);
  end

  // Staging and the other clients. The other clients of a BIL context keep
  // to their part from the first clock they are within it, as in the RTL's
  // own check, because a layout may turn BIL while they hold more. A BIP
  // context is bound by its whole quota alone.
  localparam int unsigned RdStage = int'(RC_STAGE);
  localparam int unsigned WrStage = int'(WC_STAGE);

  for (genvar c = 0; c < NumCtx; c++) begin : g_part
    logic [CntW-1:0] rd_other;
    logic [CntW-1:0] wr_other;
    logic rd_held_q;
    logic wr_held_q;

    assign rd_other = u_dut.u_rd.issued_q[c] - u_dut.u_rd.stage_q[c];
    assign wr_other = u_dut.u_wr.issued_q[c] - u_dut.u_wr.stage_q[c];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_held_q <= 1'b0;
        wr_held_q <= 1'b0;
      end else begin
        rd_held_q <= u_dut.u_rd.bil_q[c] && (rd_held_q || rd_other <= CntW'(QuotaPerCtx - StageQuota));
        wr_held_q <= u_dut.u_wr.bil_q[c] && (wr_held_q || wr_other <= CntW'(QuotaPerCtx - StageQuota));
      end
    end

    rd_stage_tracked :
    assert property (@(posedge clk_i) !rst_ni || !CheckRd ||
                     SumW'(u_dut.u_rd.stage_q[c]) == SumW'(g_rd_inv[RdStage].per_ctx[c]));
    wr_stage_tracked :
    assert property (@(posedge clk_i) !rst_ni || !CheckWr ||
                     SumW'(u_dut.u_wr.stage_q[c]) == SumW'(g_wr_inv[WrStage].per_ctx[c]));
    rd_stage_bound :
    assert property (@(posedge clk_i) !rst_ni || !CheckRd || u_dut.u_rd.stage_q[c] <= CntW'(StageQuota));
    wr_stage_bound :
    assert property (@(posedge clk_i) !rst_ni || !CheckWr || u_dut.u_wr.stage_q[c] <= CntW'(StageQuota));
    rd_other_bound :
    assert property (@(posedge clk_i) !rst_ni || !CheckRd || !rd_held_q ||
                     rd_other <= CntW'(QuotaPerCtx - StageQuota));
    wr_other_bound :
    assert property (@(posedge clk_i) !rst_ni || !CheckWr || !wr_held_q ||
                     wr_other <= CntW'(QuotaPerCtx - StageQuota));

    // registered flags of the arbiter, equal to compares of the counts
    rd_flags_match :
    assert property (@(posedge clk_i) !rst_ni || !CheckRd ||
                     (u_dut.u_rd.other_q[c] == rd_other &&
                      u_dut.u_rd.ctx_full_q[c] == (u_dut.u_rd.issued_q[c] >= CntW'(QuotaPerCtx)) &&
                      u_dut.u_rd.stage_full_q[c] == (u_dut.u_rd.stage_q[c] >= CntW'(StageQuota)) &&
                      u_dut.u_rd.other_part_q[c] == (rd_other >= CntW'(QuotaPerCtx - StageQuota))));
    wr_flags_match :
    assert property (@(posedge clk_i) !rst_ni || !CheckWr ||
                     (u_dut.u_wr.other_q[c] == wr_other &&
                      u_dut.u_wr.ctx_full_q[c] == (u_dut.u_wr.issued_q[c] >= CntW'(QuotaPerCtx)) &&
                      u_dut.u_wr.stage_full_q[c] == (u_dut.u_wr.stage_q[c] >= CntW'(StageQuota)) &&
                      u_dut.u_wr.other_part_q[c] == (wr_other >= CntW'(QuotaPerCtx - StageQuota))));

    rd_part_reached :
    cover property (@(posedge clk_i) rst_ni && (BilCtx[c] ? rd_held_q &&
                    rd_other == CntW'(QuotaPerCtx - StageQuota) && u_dut.u_rd.stage_q[c] != '0 :
                    rd_other == CntW'(QuotaPerCtx)));
    wr_part_reached :
    cover property (@(posedge clk_i) rst_ni && (BilCtx[c] ? wr_held_q &&
                    wr_other == CntW'(QuotaPerCtx - StageQuota) && u_dut.u_wr.stage_q[c] != '0 :
                    wr_other == CntW'(QuotaPerCtx)));
  end

  rd_total_tracked :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd || SumW'(u_dut.u_rd.total_q) == rd_track_sum[NumRdClients]);
  wr_total_tracked :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr || SumW'(u_dut.u_wr.total_q) == wr_track_sum[NumWrClients]);
  rd_total_flag :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd ||
                   u_dut.u_rd.total_full_q == (u_dut.u_rd.total_q >= CntW'(MaxOutstanding)));
  wr_total_flag :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr ||
                   u_dut.u_wr.total_full_q == (u_dut.u_wr.total_q >= CntW'(MaxOutstanding)));
  rd_track_legal :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd || (&rd_slots_legal && &rd_ptr_match && &rd_flight_match && rd_ids_known));
  wr_track_legal :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr || (&wr_slots_legal && &wr_ptr_match && &wr_flight_match && wr_ids_known));
  rd_addr_occupancy :
  assert property (@(posedge clk_i) !rst_ni || !CheckRd ||
                   (u_dut.u_rd.u_addr.occupancy_q == 4'(rd_stages) + 4'(u_dut.u_rd.u_addr.u_queue.count_q) &&
                    u_dut.u_rd.u_addr.occupancy_q <= 4'(AddrDepth) &&
                    u_dut.u_rd.u_addr.u_queue.count_q <= 4'(AddrDepth) &&
                    u_dut.u_rd.u_addr.u_queue.wr_ptr_q == AddrPtrW'(u_dut.u_rd.u_addr.u_queue.rd_ptr_q +
                                                                  u_dut.u_rd.u_addr.u_queue.count_q)));
  wr_addr_occupancy :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr ||
                   (u_dut.u_wr.u_addr.occupancy_q == 4'(wr_stages) + 4'(u_dut.u_wr.u_addr.u_queue.count_q) &&
                    u_dut.u_wr.u_addr.occupancy_q <= 4'(AddrDepth) &&
                    u_dut.u_wr.u_addr.u_queue.count_q <= 4'(AddrDepth) &&
                    u_dut.u_wr.u_addr.u_queue.wr_ptr_q == AddrPtrW'(u_dut.u_wr.u_addr.u_queue.rd_ptr_q +
                                                                  u_dut.u_wr.u_addr.u_queue.count_q)));
  wr_bresp_level :
  assert property (@(posedge clk_i) !rst_ni || !CheckWr ||
                   (u_dut.u_wr.u_bresp.count_q <= 2'd2 &&
                    u_dut.u_wr.u_bresp.wr_ptr_q == 1'(u_dut.u_wr.u_bresp.rd_ptr_q + u_dut.u_wr.u_bresp.count_q)));

  // reachability of the bounds within the proof depth
  rd_quota_reached :
  cover property (@(posedge clk_i) rst_ni && u_dut.u_rd.issued_q[0] == CntW'(QuotaPerCtx));
  wr_quota_reached :
  cover property (@(posedge clk_i) rst_ni && u_dut.u_wr.issued_q[0] == CntW'(QuotaPerCtx));

endmodule
