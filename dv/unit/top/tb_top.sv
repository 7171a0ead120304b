// Top-level testbench of the payload variant

module tb_top;
  import ith_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Ports = 4;
  localparam int unsigned Latency = 115;
  localparam int unsigned PollCycles = 1000;
  localparam int unsigned MaxReports = 5;
  localparam int unsigned StatusPolls = 16;

  // global registers
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegVersion = 16'h004;
  localparam logic [15:0] RegConfig = 16'h008;
  localparam logic [15:0] RegLineTimeout = 16'h010;
  localparam logic [15:0] RegIrqPending = 16'h014;
  localparam logic [15:0] RegIrqEnable = 16'h018;
  localparam logic [15:0] RegErrlogStatus = 16'h01C;
  localparam logic [15:0] RegErrlogData0 = 16'h020;
  localparam logic [15:0] RegErrlogData1 = 16'h024;

  // context registers, offsets from 0x100 (i + 1)
  localparam logic [15:0] CtxCtrl = 16'h00;
  localparam logic [15:0] CtxStatus = 16'h04;
  localparam logic [15:0] CtxGeometry = 16'h08;
  localparam logic [15:0] CtxRingWrite = 16'h28;
  localparam logic [15:0] CtxRingRead = 16'h2C;
  localparam logic [15:0] CtxSegments = 16'h50;
  localparam logic [15:0] CtxPackets = 16'h54;
  localparam logic [15:0] CtxOverrunBeats = 16'h58;
  localparam logic [15:0] CtxDropouts = 16'h60;
  localparam logic [15:0] CtxLastBytes = 16'h68;
  localparam logic [15:0] CtxWorkNeeded = 16'h6C;

  localparam logic [31:0] IdValue = 32'h4948_5343;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] ConfigValue = 32'h0000_0084;
  localparam logic [31:0] LineTimeoutReset = 32'h0010_0000;
  localparam logic [3:0] ErrDropout = 4'd2;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT, memory and port drivers
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  // a falling rst_ni before the first clock edge, so that every asynchronous reset fires
  initial #0.2 rst_n = 1'b0;

  always #0.87 clk = !clk;
  always @(posedge clk) cycle++;

  wire [Ports-1:0] s_tvalid;
  wire [Ports-1:0] s_tready;
  wire [Ports-1:0][WordW-1:0] s_tdata;
  wire [Ports-1:0][1:0] s_tuser;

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

  ith_payload_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_sensor_tvalid_i(s_tvalid),
      .s_sensor_tready_o(s_tready),
      .s_sensor_tdata_i (s_tdata),
      .s_sensor_tuser_i (s_tuser),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .s_axil_awaddr_i  (lite_awaddr),
      .s_axil_awprot_i  (lite_awprot),
      .s_axil_awvalid_i (lite_awvalid),
      .s_axil_awready_o (lite_awready),
      .s_axil_wdata_i   (lite_wdata),
      .s_axil_wstrb_i   (lite_wstrb),
      .s_axil_wvalid_i  (lite_wvalid),
      .s_axil_wready_o  (lite_wready),
      .s_axil_bresp_o   (lite_bresp),
      .s_axil_bvalid_o  (lite_bvalid),
      .s_axil_bready_i  (lite_bready),
      .s_axil_araddr_i  (lite_araddr),
      .s_axil_arprot_i  (lite_arprot),
      .s_axil_arvalid_i (lite_arvalid),
      .s_axil_arready_o (lite_arready),
      .s_axil_rdata_o   (lite_rdata),
      .s_axil_rresp_o   (lite_rresp),
      .s_axil_rvalid_o  (lite_rvalid),
      .s_axil_rready_i  (lite_rready),
      .irq_o            (irq)
  );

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

  tb_top_axi_monitor u_monitor (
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

  tb_top_sensor #(.Port(0)) u_sensor0 (
      .clk_i   (clk),
      .tvalid_o(s_tvalid[0]),
      .tready_i(s_tready[0]),
      .tdata_o (s_tdata[0]),
      .tuser_o (s_tuser[0])
  );
  tb_top_sensor #(.Port(1)) u_sensor1 (
      .clk_i   (clk),
      .tvalid_o(s_tvalid[1]),
      .tready_i(s_tready[1]),
      .tdata_o (s_tdata[1]),
      .tuser_o (s_tuser[1])
  );
  tb_top_sensor #(.Port(2)) u_sensor2 (
      .clk_i   (clk),
      .tvalid_o(s_tvalid[2]),
      .tready_i(s_tready[2]),
      .tdata_o (s_tdata[2]),
      .tuser_o (s_tuser[2])
  );
  tb_top_sensor #(.Port(3)) u_sensor3 (
      .clk_i   (clk),
      .tvalid_o(s_tvalid[3]),
      .tready_i(s_tready[3]),
      .tdata_o (s_tdata[3]),
      .tuser_o (s_tuser[3])
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string test_name = "one_stream_lossless";
  string dir = ".";
  int unsigned seed = 1;
  int unsigned errors = 0;
  longint settings[string];

  // expected packets of context 0, flattened
  byte unsigned expected_data[$];
  int expected_start[$];
  int expected_length[$];

  // ring reader state
  logic [39:0] ring_base = '0;
  longint ring_size = 0;
  longint ring_read = 0;
  longint last_ring_write = -1;
  logic [31:0] last_status = 'x;
  int received = 0;
  int reports = 0;
  bit reader_stop = 1'b0;
  bit reader_idle = 1'b1;
  longint packet_cycle[$];
  int packet_bytes[$];
  longint watchdog_limit = 3_000_000;
  longint irq_cycles = 0;
  int packet_file[Ports] = '{default: 0};

  always @(posedge clk) if (irq) irq_cycles++;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %s: cycle %0d: %s", test_name, cycle, what);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic logic [15:0] ctx_reg(int ctx, logic [15:0] offset);
    return 16'(16'h100 * (ctx + 1)) + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Test files
  // ---------------------------------------------------------------------------

  function automatic void load_settings(string path);
    int fd;
    string key;
    longint value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s (run gen.py)", path));
      return;
    end
    while ($fscanf(fd, "%s %h", key, value) == 2) settings[key] = value;
    $fclose(fd);
  endfunction

  function automatic longint setting(string key);
    if (!settings.exists(key)) begin
      fail($sformatf("setting %s missing", key));
      return 0;
    end
    return settings[key];
  endfunction

  // packets as written by the model: length, then the bytes
  function automatic void load_packets(string path);
    int fd;
    int length;
    int value;
    expected_data.delete();
    expected_start.delete();
    expected_length.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h", length) == 1) begin
      expected_start.push_back(expected_data.size());
      expected_length.push_back(length);
      for (int i = 0; i < length; i++) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          fail($sformatf("%s ends inside a packet", path));
          break;
        end
        expected_data.push_back(byte'(value));
      end
    end
    $fclose(fd);
  endfunction

  task automatic apply_registers(string path);
    int fd;
    logic [15:0] offset;
    logic [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h %h", offset, value) == 2) u_axil.write(offset, value);
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and readiness checks
  // ---------------------------------------------------------------------------

  longint since_release = 0;

  always @(negedge clk) begin
    #20ps;
    if (!rst_n) since_release = 0;
    else since_release++;
    if ((!rst_n || since_release <= 2) && s_tready != '0)
      fail($sformatf("TREADY %b %s", s_tready, rst_n ? $sformatf("in cycle %0d after reset",
                                                                    since_release)
                                                   : "while rst_ni is asserted"));
    if ((!rst_n || since_release <= 2) && (lite_awready || lite_wready || lite_arready))
      fail($sformatf("register port ready %s", rst_n ? $sformatf("in cycle %0d after reset",
                                                                 since_release)
                                                     : "while rst_ni is asserted"));
    if (rst_n && since_release > 2 && s_tready != '1)
      fail($sformatf("TREADY %b low out of reset", s_tready));
  end

  // rst_ni is asserted and released at a falling edge
  task automatic reset_block(int count);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(count);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Ring reader and scoreboard
  // ---------------------------------------------------------------------------

  function automatic byte unsigned ring_byte(longint offset);
    logic [39:0] addr;
    logic [AxiDataW-1:0] word;
    addr = ring_base + 40'(offset % ring_size);
    word = u_mem.peek({addr[39:5], 5'd0});
    return word[addr[4:0]*8+:8];
  endfunction

  function automatic string field_name(int offset, int table_bytes);
    if (offset < 2) return "sync";
    if (offset == 2) return "flags";
    if (offset == 3) return "line count";
    if (offset < 8) return "segment number";
    if (offset < 16) return "context, geometry and mode";
    if (offset < 20) return "packet length";
    if (offset < 24) return "group table length";
    if (offset < 28) return "saturated count";
    if (offset < 30) return "stuck columns";
    if (offset < 32) return "bin cap";
    if (offset < 32 + table_bytes) return $sformatf("group table byte %0d", offset - 32);
    return $sformatf("portion byte %0d", offset - 32 - table_bytes);
  endfunction

  function automatic string header_text(byte unsigned bytes[$]);
    if (bytes.size() < 8) return "short";
    if (bytes.size() < 32)
      return $sformatf("flags %02h lines %0d segment %0d", bytes[2], bytes[3],
                       {bytes[7], bytes[6], bytes[5], bytes[4]});
    return $sformatf("flags %02h lines %0d segment %0d length %0d table %0d", bytes[2],
                     bytes[3], {bytes[7], bytes[6], bytes[5], bytes[4]},
                     {bytes[19], bytes[18], bytes[17], bytes[16]},
                     {bytes[23], bytes[22], bytes[21], bytes[20]});
  endfunction

  function automatic void compare_packet(int index, byte unsigned seen[$]);
    byte unsigned want[$];
    int table_bytes;
    int first;
    if (index >= expected_length.size()) begin
      fail($sformatf("packet %0d is not expected (%0d expected): seen %s", index,
                     expected_length.size(), header_text(seen)));
      return;
    end
    for (int i = 0; i < expected_length[index]; i++)
      want.push_back(expected_data[expected_start[index]+i]);
    table_bytes = want.size() >= 32 ? int'({want[23], want[22], want[21], want[20]}) : 0;
    first = -1;
    for (int i = 0; i < want.size() && i < seen.size(); i++)
      if (want[i] != seen[i]) begin
        first = i;
        break;
      end
    if (first < 0 && want.size() != seen.size()) first = want.size() < seen.size() ?
        want.size() : seen.size();
    if (first < 0) return;
    errors++;
    if (reports++ < MaxReports) begin
      $display("TEST FAILED: %s: packet %0d of context 0, first mismatch at byte %0d (%s)",
               test_name, index, first, field_name(first, table_bytes));
      $display("  expected %0d bytes, %s; byte %0d = %s", want.size(), header_text(want),
               first, first < want.size() ? $sformatf("%02h", want[first]) : "past the end");
      $display("  seen     %0d bytes, %s; byte %0d = %s", seen.size(), header_text(seen),
               first, first < seen.size() ? $sformatf("%02h", seen[first]) : "past the end");
    end
  endfunction

  // waits for the interrupt, polling RING_WRITE every PollCycles in case it is missed
  task automatic wait_for_packet();
    for (int i = 0; i < PollCycles && !irq && !reader_stop; i++) @(negedge clk);
  endtask

  // Every packet read goes to packets_ctx<C>.bin in the run folder, back to back
  // without padding, so that the decoder can be run on the RTL's own packets.
  function automatic void open_packet_file(int ctx);
    if (packet_file[ctx] != 0) return;
    packet_file[ctx] = $fopen($sformatf("%s/packets_ctx%0d.bin", dir, ctx), "wb");
    if (packet_file[ctx] == 0) fail($sformatf("cannot write %s/packets_ctx%0d.bin", dir, ctx));
  endfunction

  function automatic void dump_packet(int ctx, byte unsigned bytes[$]);
    open_packet_file(ctx);
    if (packet_file[ctx] == 0) return;
    foreach (bytes[i]) $fwrite(packet_file[ctx], "%c", bytes[i]);
    $fflush(packet_file[ctx]);
  endfunction

  task automatic ring_reader(int ctx);
    logic [31:0] value;
    longint length;
    byte unsigned bytes[$];
    reader_idle = 1'b0;
    while (received < expected_length.size() && !reader_stop) begin
      reader_idle = 1'b1;
      wait_for_packet();
      if (reader_stop) break;
      reader_idle = 1'b0;
      u_axil.write(RegIrqPending, 32'(1) << ctx);
      u_axil.read(ctx_reg(ctx, CtxStatus), last_status);
      u_axil.read(ctx_reg(ctx, CtxRingWrite), value);
      if (value % 32 != 0 || value >= ring_size)
        fail($sformatf("RING_WRITE %h is no packet offset in a ring of %0d bytes", value,
                       ring_size));
      last_ring_write = value;
      while (ring_read != longint'(value) && !reader_stop) begin
        bytes.delete();
        for (int i = 0; i < 8; i++) bytes.push_back(ring_byte(ring_read + i));
        if ({bytes[1], bytes[0]} != 16'h4849)
          fail($sformatf("packet %0d at ring offset %h: sync %02h%02h", received, ring_read,
                         bytes[1], bytes[0]));
        if (bytes[2][4]) length = 8;
        else begin
          for (int i = 8; i < 20; i++) bytes.push_back(ring_byte(ring_read + i));
          length = {bytes[19], bytes[18], bytes[17], bytes[16]};
        end
        if (length < 8 || length > ring_size - 32) begin
          fail($sformatf("packet %0d at ring offset %h: length %0d, header %s", received,
                         ring_read, length, header_text(bytes)));
          length = 32;
        end
        bytes.delete();
        for (longint i = 0; i < length; i++) bytes.push_back(ring_byte(ring_read + i));
        for (longint i = length; i % 32 != 0; i++)
          if (ring_byte(ring_read + i) != 0) begin
            fail($sformatf("packet %0d: padding byte %0d is %02h", received, i,
                           ring_byte(ring_read + i)));
            break;
          end
        compare_packet(received, bytes);
        dump_packet(ctx, bytes);
        packet_cycle.push_back(cycle);
        packet_bytes.push_back(int'(length));
        received++;
        ring_read = (ring_read + ((length + 31) / 32) * 32) % ring_size;
        u_axil.write(ctx_reg(ctx, CtxRingRead), 32'(ring_read));
      end
    end
    reader_idle = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle == watchdog_limit) begin
      $display("TEST FAILED: %s: watchdog at cycle %0d", test_name, cycle);
      $display("  sensor 0: %0d of %0d beats taken, last at cycle %0d", u_sensor0.accepted,
               u_sensor0.beats.size(), u_sensor0.last_cycle);
      $display("  packets: %0d of %0d read, RING_WRITE last seen %0d, ring read %0d", received,
               expected_length.size(), last_ring_write, ring_read);
      $display("  context 0 STATUS last read %h, irq_o %b", last_status, irq);
      $display("  memory: %s", u_monitor.summary());
      $display("  bursts by ID (writes/reads):%s", u_monitor.by_id());
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic check_identity();
    u_axil.expect_value(RegId, IdValue);
    u_axil.expect_value(RegVersion, VersionValue);
    u_axil.expect_value(RegConfig, ConfigValue, 32'h0000_01FF);
  endtask

  task automatic configure(int ctx);
    logic [31:0] value;
    u_axil.write(RegLineTimeout, 32'(setting("line_timeout")));
    u_axil.write(RegIrqEnable, (32'(1) << ctx) | (32'(1) << (8 + ctx)));
    apply_registers($sformatf("%s/%s/regs_%0d.txt", dir, test_name, ctx));
    for (int i = 0; i < StatusPolls; i++) begin
      u_axil.read(ctx_reg(ctx, CtxStatus), value);
      if (value[2:0] == 3'd1) break;
    end
    last_status = value;
    if (value[2:0] != 3'd1) begin
      logic [31:0] control, geometry;
      u_axil.read(ctx_reg(ctx, CtxCtrl), control);
      u_axil.read(ctx_reg(ctx, CtxGeometry), geometry);
      fail($sformatf("context %0d STATUS %h after enable, expected running (CTRL %h, GEOMETRY %h)",
                     ctx, value, control, geometry));
    end
    u_axil.read(ctx_reg(ctx, CtxWorkNeeded), value);
    if (value != 32'(setting("work_needed")))
      fail($sformatf("WORK_NEEDED %0d, expected %0d from the work region layout", value,
                     setting("work_needed")));
    open_packet_file(ctx);
    ring_base = {8'(setting("ring_base_hi")), 32'(setting("ring_base_lo"))};
    ring_size = setting("ring_size");
    ring_read = 0;
    last_ring_write = -1;
    received = 0;
    irq_cycles = 0;
    packet_cycle.delete();
    packet_bytes.delete();
  endtask

  // plays the stimulus and reads every expected packet
  task automatic stream(int ctx);
    reader_stop = 1'b0;
    fork
      u_sensor0.play(int'(setting("gap")));
      ring_reader(ctx);
    join
  endtask

  task automatic final_checks(int ctx);
    logic [31:0] value;
    int count = expected_length.size();
    if (received != count) fail($sformatf("%0d packets read, %0d expected", received, count));
    if (received != 0 && irq_cycles == 0) fail("packets written but irq_o never asserted");
    u_axil.expect_value(ctx_reg(ctx, CtxPackets), 32'(count));
    u_axil.expect_value(ctx_reg(ctx, CtxSegments), 32'(count));
    u_axil.expect_value(ctx_reg(ctx, CtxRingWrite), 32'(ring_read));
    if (count > 0) u_axil.expect_value(ctx_reg(ctx, CtxLastBytes), 32'(expected_length[$]));
    if (u_mem.protocol_errors != 0)
      fail($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));
  endtask

  task automatic check_dropout_entry(int ctx);
    logic [31:0] status, data0, data1;
    u_axil.expect_value(ctx_reg(ctx, CtxDropouts), 32'd1);
    u_axil.read(RegErrlogStatus, status);
    if (status[5:0] == 0) begin
      fail("no error log entry for the dropout");
      return;
    end
    u_axil.read(RegErrlogData0, data0);
    u_axil.read(RegErrlogData1, data1);
    if (data0[31:28] != ErrDropout || data0[26:24] != 3'(ctx))
      fail($sformatf("error log head %h %h, expected a DROPOUT entry of context %0d", data0,
                     data1, ctx));
  endtask

  // error log entries, printed for the failing cases
  task automatic dump_error_log();
    logic [31:0] status, data0, data1;
    u_axil.read(RegErrlogStatus, status);
    for (int i = 0; i < int'(status[5:0]) && i < 8; i++) begin
      u_axil.read(RegErrlogData0, data0);
      u_axil.read(RegErrlogData1, data1);
      $display("  error log: code %0d context %0d segment %0d detail %h", data0[31:28],
               data0[26:24], data0[23:0], data1);
    end
  endtask

  function automatic void report_figures();
    longint first = u_sensor0.first_cycle;
    longint samples = setting("samples");
    $display("figures: %s", test_name);
    for (int i = 0; i < packet_bytes.size(); i++)
      $display("  packet %0d: %0d bytes of a %0d-byte budget (%.2f%%), read at cycle %0d", i,
               packet_bytes[i], setting("budget"),
               100.0 * packet_bytes[i] / real'(setting("budget")), packet_cycle[i]);
    if (first >= 0 && u_sensor0.last_cycle > first)
      $display("  input: %0d beats in %0d cycles (%.3f samples per cycle)", u_sensor0.accepted,
               u_sensor0.last_cycle - first + 1,
               2.0 * u_sensor0.accepted / real'(u_sensor0.last_cycle - first + 1));
    if (first >= 0 && packet_cycle.size() != 0)
      $display("  first beat to last packet: %0d cycles, %.2f cycles per sample",
               packet_cycle[$] - first, real'(packet_cycle[$] - first) / real'(samples));
    $display("  memory: %s", u_monitor.summary());
    $display("  bursts by ID (writes/reads):%s; most outstanding %0d reads, %0d writes",
             u_monitor.by_id(), u_monitor.max_reads, u_monitor.max_writes);
  endfunction

  // one stream through every unit, all packets compared
  task automatic test_stream();
    check_identity();
    configure(0);
    stream(0);
    if (test_name == "partial_h5") check_dropout_entry(0);
    final_checks(0);
    report_figures();
    dump_error_log();
  endtask

  // rst_ni in mid-traffic, then an access on every port in the first cycle allowed
  task automatic test_reset();
    logic [31:0] value;
    int read_waited, write_waited;
    int waited[Ports];
    int beats = u_sensor0.beats.size();

    check_identity();
    configure(0);
    reader_stop = 1'b0;
    fork
      u_sensor0.play(int'(setting("gap")));
      ring_reader(0);
      begin
        while (u_sensor0.accepted < longint'(beats * 3 / 4)) @(negedge clk);
        reader_stop = 1'b1;
        wait (reader_idle);
        u_sensor0.stop();
        $display("reset at cycle %0d: %0d beats taken, %0d packets read", cycle,
                 u_sensor0.accepted, received);
        reset_block(8);
      end
    join

    // every port in the first cycle after the two the specification keeps idle
    fork
      u_axil.read_and_write(RegIrqEnable, value, RegIrqEnable, 32'h0000_0101, read_waited,
                            write_waited);
      u_sensor0.offer(2'b11, 32'h8001_8002, waited[0]);
      u_sensor1.offer(2'b11, 32'h8001_8002, waited[1]);
      u_sensor2.offer(2'b11, 32'h8001_8002, waited[2]);
      u_sensor3.offer(2'b11, 32'h8001_8002, waited[3]);
    join
    for (int p = 0; p < Ports; p++)
      if (waited[p] != 2) fail($sformatf("sensor %0d beat taken %0d cycles after reset", p,
                                         waited[p] + 1));
    $display("after reset: register read taken in cycle %0d, write in cycle %0d", read_waited + 1,
             write_waited + 1);
    if (read_waited < 2 || write_waited < 2)
      fail("register access taken in the two cycles after reset");
    if (value != 0) fail($sformatf("IRQ_ENABLE read %h in the write's cycle, expected 0", value));
    u_axil.expect_value(RegIrqEnable, 32'h0000_0101);

    // registers, counters and pointers are back at reset
    u_axil.expect_value(RegLineTimeout, LineTimeoutReset);
    u_axil.expect_value(RegIrqPending, 32'h0, 32'h0003_0F0F);
    u_axil.expect_value(RegErrlogStatus, 32'h0);
    u_axil.expect_value(ctx_reg(0, CtxCtrl), 32'h0);
    u_axil.expect_value(ctx_reg(0, CtxStatus), 32'h0, 32'h7);
    u_axil.expect_value(ctx_reg(0, CtxRingWrite), 32'h0);
    u_axil.expect_value(ctx_reg(0, CtxRingRead), 32'h0);
    u_axil.expect_value(ctx_reg(0, CtxSegments), 32'h0);
    u_axil.expect_value(ctx_reg(0, CtxPackets), 32'h0);
    u_axil.expect_value(ctx_reg(0, CtxOverrunBeats), 32'h0);

    // the whole stimulus again, every packet expected
    u_sensor0.restart();
    configure(0);
    stream(0);
    final_checks(0);
    report_figures();
    dump_error_log();
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("dir=%s", dir));
    void'($value$plusargs("seed=%d", seed));

    // Turns the RTL's own assertions off, so that a run goes on to the packet
    // comparison past a unit whose assertion fails.
    if ($test$plusargs("rtl_assert_off")) $assertoff(0, tb_top.u_dut);
    u_sensor0.seed(seed);
    u_sensor1.seed(seed);
    u_sensor2.seed(seed);
    u_sensor3.seed(seed);

    load_settings($sformatf("%s/%s/settings.txt", dir, test_name));
    load_packets($sformatf("%s/%s/packets_0.hex", dir, test_name));
    if (u_sensor0.load($sformatf("%s/%s/sensor_0.hex", dir, test_name)) <= 0)
      fail("no sensor stimulus");
    if (errors != 0) $finish;
    watchdog_limit = setting("watchdog");
    $display("test %s: %0d beats, %0d packets expected, watchdog at %0d cycles", test_name,
             u_sensor0.beats.size(), expected_length.size(), watchdog_limit);

    reset_block(10);
    cycles(4);
    if (test_name == "reset_mid_traffic") test_reset();
    else test_stream();

    errors += u_axil.errors + u_monitor.errors;
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
