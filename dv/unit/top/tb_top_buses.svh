// Memory bus and register port of the top benches, with their nets. The
// including module declares clk, rst_n and the memory Latency, and the archive
// bench defines TB_TOP_ARCHIVE as 1'b1 before it.

`ifndef TB_TOP_ARCHIVE
`define TB_TOP_ARCHIVE 1'b0
`endif

  logic [AxiIdW-1:0] awid, bid, arid, rid;
  logic [AxiAddrW-1:0] awaddr, araddr;
  logic [AxiLenW-1:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [AxiDataW-1:0] wdata, rdata;
  logic [AxiStrbW-1:0] wstrb;

  logic [LiteAddrW-1:0] lite_awaddr, lite_araddr;
  logic [2:0] lite_awprot, lite_arprot;
  logic lite_awvalid, lite_awready, lite_wvalid, lite_wready, lite_bvalid, lite_bready;
  logic lite_arvalid, lite_arready, lite_rvalid, lite_rready;
  logic [LiteDataW-1:0] lite_wdata, lite_rdata;
  logic [LiteDataW/8-1:0] lite_wstrb;
  logic [1:0] lite_bresp, lite_rresp;
  logic irq;

  ith_axi_mem_model #(
      .IdW        (AxiIdW),
      .AddrW      (AxiAddrW),
      .DataW      (AxiDataW),
      .Latency    (Latency),
      .ExpectCache(3),
      .ExpectProt (0),
      .Name       ("ddr")
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axi_awid_i   (awid),
      .s_axi_awaddr_i (awaddr),
      .s_axi_awlen_i  (awlen),
      .s_axi_awsize_i (awsize),
      .s_axi_awburst_i(awburst),
      .s_axi_awcache_i(awcache),
      .s_axi_awprot_i (awprot),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_wdata_i  (wdata),
      .s_axi_wstrb_i  (wstrb),
      .s_axi_wlast_i  (wlast),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_bid_o    (bid),
      .s_axi_bresp_o  (bresp),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (bready),
      .s_axi_arid_i   (arid),
      .s_axi_araddr_i (araddr),
      .s_axi_arlen_i  (arlen),
      .s_axi_arsize_i (arsize),
      .s_axi_arburst_i(arburst),
      .s_axi_arcache_i(arcache),
      .s_axi_arprot_i (arprot),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_rid_o    (rid),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .s_axi_rlast_o  (rlast),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (rready)
  );

  tb_top_axi_monitor #(
      .Archive(`TB_TOP_ARCHIVE)
  ) u_monitor (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bvalid_i (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rlast_i  (rlast),
      .rvalid_i (rvalid),
      .rready_i (rready)
  );

  tb_top_axil u_axil (
      .clk_i    (clk),
      .awaddr_o (lite_awaddr),
      .awprot_o (lite_awprot),
      .awvalid_o(lite_awvalid),
      .awready_i(lite_awready),
      .wdata_o  (lite_wdata),
      .wstrb_o  (lite_wstrb),
      .wvalid_o (lite_wvalid),
      .wready_i (lite_wready),
      .bresp_i  (lite_bresp),
      .bvalid_i (lite_bvalid),
      .bready_o (lite_bready),
      .araddr_o (lite_araddr),
      .arprot_o (lite_arprot),
      .arvalid_o(lite_arvalid),
      .arready_i(lite_arready),
      .rdata_i  (lite_rdata),
      .rresp_i  (lite_rresp),
      .rvalid_i (lite_rvalid),
      .rready_o (lite_rready)
  );
