// Outstanding-burst quota of the memory front end

module ith_mem_quota_formal
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 2,
    parameter int unsigned QuotaPerCtx = 2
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
  // firewall in play (offsets past a slot are refused) at low cost.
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
            needed: 32'h0000_a000
        };
  end

  ith_mem #(
      .NumCtx     (NumCtx),
      .QuotaPerCtx(QuotaPerCtx)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .region_i       (region),
      .layout_i       (layout),
      .queue_cfg_i    ('0),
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
    assert property (@(posedge clk_i) !rst_ni || u_dut.u_rd.issued_q[c] <= CntW'(QuotaPerCtx));
    wr_quota_bound :
    assert property (@(posedge clk_i) !rst_ni || u_dut.u_wr.issued_q[c] <= CntW'(QuotaPerCtx));
  end

  // total per direction, counted inside and at the ports
  rd_total_bound :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_rd.total_q <= CntW'(MaxOutstanding));
  wr_total_bound :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_wr.total_q <= CntW'(MaxOutstanding));
  rd_port_bound :
  assert property (@(posedge clk_i) !rst_ni || rd_open <= (CntW + 1)'(u_dut.u_rd.total_q));
  wr_port_bound :
  assert property (@(posedge clk_i) !rst_ni || wr_open <= (CntW + 1)'(u_dut.u_wr.total_q));

  // reachability of the bounds within the proof depth
  rd_quota_reached :
  cover property (@(posedge clk_i) rst_ni && u_dut.u_rd.issued_q[0] == CntW'(QuotaPerCtx));
  wr_quota_reached :
  cover property (@(posedge clk_i) rst_ni && u_dut.u_wr.issued_q[0] == CntW'(QuotaPerCtx));

endmodule
