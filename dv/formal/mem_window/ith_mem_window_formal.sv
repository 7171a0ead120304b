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

  // bursts reach the ports within the proof depth
  ar_issued :
  cover property (@(posedge clk_i) rst_ni && arvalid && m_axi_arready_i);
  aw_issued :
  cover property (@(posedge clk_i) rst_ni && awvalid && m_axi_awready_i);
  ring_read_issued :
  cover property (@(posedge clk_i) rst_ni && arvalid && m_axi_arready_i && ar_window == 2'd3);

endmodule
