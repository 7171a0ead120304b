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

  `include "tb_top_buses.svh"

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

  // expected packets of each context, flattened
  byte unsigned expected_data[Ports][$];
  int expected_start[Ports][$];
  int expected_length[Ports][$];

  // ring reader state
  logic [39:0] ring_base[Ports] = '{default: '0};
  longint ring_size[Ports] = '{default: 0};
  longint ring_read[Ports] = '{default: 0};
  longint last_ring_write[Ports] = '{default: -1};
  logic [31:0] last_status[Ports] = '{default: 'x};
  int received[Ports] = '{default: 0};
  int reports = 0;
  bit reader_stop[Ports] = '{default: 1'b0};
  bit reader_idle[Ports] = '{default: 1'b1};
  longint packet_cycle[Ports][$];
  int packet_bytes[Ports][$];
  int reader_delay[Ports] = '{default: 0};
  int reader_stall[Ports] = '{default: 0};
  bit may_overrun[Ports] = '{default: 1'b0};

  // With +unread_in_drain a context's software reads nothing of its ring while
  // it polls CTRL for the end of a drain.
  bit reader_hold[Ports] = '{default: 1'b0};

  // Packets matched loosely are compared without their segment number against
  // the expected packets from matched[ctx] on, and may skip some of them.
  bit loose[Ports] = '{default: 1'b0};
  int matched[Ports] = '{default: 0};
  int overrun_packets[Ports] = '{default: 0};

  // Four-stream runs match each packet by the segment number in its header, and
  // a segment dropped for want of a slot is accounted for by its OVERRUN entry,
  // which has DATA1[31] set. An entry without it closed its segment as partial,
  // and that segment still has its packet to come.
  bit by_number = 1'b0;
  longint read_cycle[Ports][int];
  bit overrun_flag[Ports][int];
  int last_number[Ports] = '{default: -1};
  int overrun_entries[Ports][int];
  bit numbers_read[Ports][int];

  // the interrupt dispatcher hands each reader its pending bit and when it was seen
  bit dispatcher_on = 1'b0;
  bit kick[Ports] = '{default: 1'b0};
  longint kick_cycle[Ports] = '{default: 0};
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
  function automatic void load_packets(int ctx, string path);
    int fd;
    int length;
    int value;
    expected_data[ctx].delete();
    expected_start[ctx].delete();
    expected_length[ctx].delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h", length) == 1) begin
      expected_start[ctx].push_back(expected_data[ctx].size());
      expected_length[ctx].push_back(length);
      for (int i = 0; i < length; i++) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          fail($sformatf("%s ends inside a packet", path));
          break;
        end
        expected_data[ctx].push_back(byte'(value));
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
    if ((!rst_n || since_release <= 3) && s_tready[NumPorts-1:0] != '0)
      fail($sformatf("TREADY %b %s", s_tready, rst_n ? $sformatf("in cycle %0d after reset",
                                                                    since_release)
                                                   : "while rst_ni is asserted"));
    if ((!rst_n || since_release <= 3) && (lite_awready || lite_wready || lite_arready))
      fail($sformatf("register port ready %s", rst_n ? $sformatf("in cycle %0d after reset",
                                                                 since_release)
                                                     : "while rst_ni is asserted"));
    if (rst_n && since_release > 3 && s_tready[NumPorts-1:0] != '1)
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

  function automatic byte unsigned ring_byte(int ctx, longint offset);
    logic [39:0] addr;
    logic [AxiDataW-1:0] word;
    addr = ring_base[ctx] + 40'(offset % ring_size[ctx]);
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

  function automatic void expected_packet(int ctx, int index, output byte unsigned want[$]);
    want.delete();
    for (int i = 0; i < expected_length[ctx][index]; i++)
      want.push_back(expected_data[ctx][expected_start[ctx][index]+i]);
  endfunction

  function automatic void compare_packet(int ctx, int index, byte unsigned seen[$]);
    byte unsigned want[$];
    int table_bytes;
    int first;
    if (loose[ctx]) begin
      compare_loose(ctx, index, seen);
      return;
    end
    if (index >= expected_length[ctx].size()) begin
      fail($sformatf("packet %0d of context %0d is not expected (%0d expected): seen %s", index,
                     ctx, expected_length[ctx].size(), header_text(seen)));
      return;
    end
    expected_packet(ctx, index, want);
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
      $display("TEST FAILED: %s: packet %0d of context %0d, first mismatch at byte %0d (%s)",
               test_name, index, ctx, first, field_name(first, table_bytes));
      $display("  expected %0d bytes, %s; byte %0d = %s", want.size(), header_text(want),
               first, first < want.size() ? $sformatf("%02h", want[first]) : "past the end");
      $display("  seen     %0d bytes, %s; byte %0d = %s", seen.size(), header_text(seen),
               first, first < seen.size() ? $sformatf("%02h", seen[first]) : "past the end");
    end
  endfunction

  // A packet with the overrun flag closes a segment at a line that depends on
  // timing, so only its header is checked. Any other packet must equal one of the
  // expected packets not yet matched, apart from its segment number.
  function automatic void compare_loose(int ctx, int index, byte unsigned seen[$]);
    byte unsigned want[$];
    if (seen.size() >= 8 && seen[2][1]) begin
      overrun_packets[ctx]++;
      return;
    end
    for (int j = matched[ctx]; j < expected_length[ctx].size(); j++) begin
      bit same;
      expected_packet(ctx, j, want);
      same = want.size() == seen.size();
      for (int i = 0; i < want.size() && same; i++)
        if (!(i inside {[4 : 7]}) && want[i] != seen[i]) same = 1'b0;
      if (same) begin
        matched[ctx] = j + 1;
        return;
      end
    end
    errors++;
    if (reports++ < MaxReports) begin
      $display("TEST FAILED: %s: packet %0d of context %0d equals no expected packet from %0d on",
               test_name, index, ctx, matched[ctx]);
      if (matched[ctx] < expected_length[ctx].size()) begin
        expected_packet(ctx, matched[ctx], want);
        $display("  next expected %0d bytes, %s", want.size(), header_text(want));
      end
      $display("  seen          %0d bytes, %s", seen.size(), header_text(seen));
    end
  endfunction

  function automatic int segment_number(byte unsigned bytes[$]);
    return int'({bytes[7], bytes[6], bytes[5], bytes[4]});
  endfunction

  // expected packet that equals seen apart from its segment number, or -1
  function automatic int same_but_number(int ctx, byte unsigned seen[$]);
    byte unsigned want[$];
    for (int j = 0; j < expected_length[ctx].size(); j++) begin
      bit same;
      expected_packet(ctx, j, want);
      same = want.size() == seen.size();
      for (int i = 0; i < want.size() && same; i++)
        if (!(i inside {[4 : 7]}) && want[i] != seen[i]) same = 1'b0;
      if (same) return j;
    end
    return -1;
  endfunction

  // compared with the model's packet of the segment its header names
  function automatic void compare_numbered(int ctx, byte unsigned seen[$]);
    int number;
    int errors_before = errors;
    int other;
    if (seen.size() < 8) return;
    number = segment_number(seen);
    if (read_cycle[ctx].exists(number)) begin
      fail($sformatf("context %0d: a second packet of segment %0d: %s", ctx, number,
                     header_text(seen)));
      return;
    end
    if (number <= last_number[ctx])
      fail($sformatf("context %0d: packet of segment %0d read after segment %0d", ctx, number,
                     last_number[ctx]));
    last_number[ctx] = number;
    read_cycle[ctx][number] = cycle;
    overrun_flag[ctx][number] = seen[2][1];
    if (may_overrun[ctx] && seen[2][1] && !expected_overrun(ctx, number)) return;
    compare_packet(ctx, number, seen);
    if (errors == errors_before) return;
    other = same_but_number(ctx, seen);
    if (other >= 0 && other != number)
      $display("  the packet of segment %0d equals the model's packet of input segment %0d apart from its number",
               number, other);
  endfunction

  // waits for the interrupt, polling RING_WRITE every PollCycles in case it is missed
  task automatic wait_for_packet(int ctx);
    if (dispatcher_on)
      for (int i = 0; i < PollCycles && !kick[ctx] && !reader_stop[ctx]; i++) @(negedge clk);
    else for (int i = 0; i < PollCycles && !irq && !reader_stop[ctx]; i++) @(negedge clk);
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

  // the packet at ring offset ring_read[ctx], with its sync, length and padding checked
  function automatic void read_packet(int ctx, output byte unsigned bytes[$],
                                      output longint length);
    longint at = ring_read[ctx];
    bytes.delete();
    for (int i = 0; i < 8; i++) bytes.push_back(ring_byte(ctx, at + i));
    if ({bytes[1], bytes[0]} != 16'h4849)
      fail($sformatf("packet %0d of context %0d at ring offset %h: sync %02h%02h",
                     received[ctx], ctx, at, bytes[1], bytes[0]));
    if (bytes[2][4]) length = 8;
    else begin
      for (int i = 8; i < 20; i++) bytes.push_back(ring_byte(ctx, at + i));
      length = {bytes[19], bytes[18], bytes[17], bytes[16]};
    end
    if (length < 8 || length > ring_size[ctx] - 32) begin
      fail($sformatf("packet %0d of context %0d at ring offset %h: length %0d, header %s",
                     received[ctx], ctx, at, length, header_text(bytes)));
      length = 32;
    end
    bytes.delete();
    for (longint i = 0; i < length; i++) bytes.push_back(ring_byte(ctx, at + i));
    for (longint i = length; i % 32 != 0; i++)
      if (ring_byte(ctx, at + i) != 0) begin
        fail($sformatf("packet %0d of context %0d: padding byte %0d is %02h", received[ctx],
                       ctx, i, ring_byte(ctx, at + i)));
        break;
      end
  endfunction

  // one packet at ring offset ring_read[ctx], checked and compared
  task automatic take_packet(int ctx, output longint length);
    byte unsigned bytes[$];
    longint at = ring_read[ctx];
    read_packet(ctx, bytes, length);
    if (bytes.size() >= 8) numbers_read[ctx][segment_number(bytes)] = 1'b1;
    if (by_number && !loose[ctx]) compare_numbered(ctx, bytes);
    else compare_packet(ctx, received[ctx], bytes);
    dump_packet(ctx, bytes);
    packet_bytes[ctx].push_back(int'(length));
    received[ctx]++;
    ring_read[ctx] = (at + ((length + 31) / 32) * 32) % ring_size[ctx];
  endtask

  // every segment of the stimulus has its packet or, in four-stream runs, was dropped whole
  function automatic bit accounted(int ctx);
    if (!by_number) return received[ctx] >= expected_length[ctx].size();
    for (int k = 0; k < expected_length[ctx].size(); k++)
      if (!read_cycle[ctx].exists(k) && !dropped_whole(ctx, k) && !packet_drop_logged(ctx, k))
        return 1'b0;
    return 1'b1;
  endfunction

  // Reads packets up to RING_WRITE and hands the space back. A packet's update
  // time is the cycle its interrupt was seen, or the read of RING_WRITE without one.
  task automatic ring_reader(int ctx);
    logic [31:0] value;
    longint length;
    longint seen;
    reader_idle[ctx] = 1'b0;
    while ((loose[ctx] || !accounted(ctx)) && !reader_stop[ctx]) begin
      reader_idle[ctx] = 1'b1;
      wait_for_packet(ctx);
      if (reader_stop[ctx]) break;
      while (reader_hold[ctx]) @(negedge clk);
      reader_idle[ctx] = 1'b0;
      seen = cycle;
      if (dispatcher_on && kick[ctx]) seen = kick_cycle[ctx];
      kick[ctx] = 1'b0;
      if (reader_delay[ctx] > 0) cycles(reader_delay[ctx]);
      if (!dispatcher_on) u_axil.write(RegIrqPending, 32'(1) << ctx);
      u_axil.read(ctx_reg(ctx, CtxStatus), last_status[ctx]);
      u_axil.read(ctx_reg(ctx, CtxRingWrite), value);
      if (value % 32 != 0 || value >= ring_size[ctx])
        fail($sformatf("RING_WRITE %h of context %0d is no packet offset in a ring of %0d bytes",
                       value, ctx, ring_size[ctx]));
      last_ring_write[ctx] = value;
      // a stalled reader leaves the first packet it finds in the ring for a while
      if (reader_stall[ctx] > 0 && ring_read[ctx] != longint'(value)) begin
        $display("port %0d: ring not read for %0d cycles from cycle %0d", ctx, reader_stall[ctx],
                 cycle);
        cycles(reader_stall[ctx]);
        reader_stall[ctx] = 0;
      end
      while (ring_read[ctx] != longint'(value) && !reader_stop[ctx]) begin
        while (reader_hold[ctx]) @(negedge clk);
        take_packet(ctx, length);
        packet_cycle[ctx].push_back(seen);
        if (by_number && !loose[ctx] && last_number[ctx] >= 0)
          read_cycle[ctx][last_number[ctx]] = seen;
        u_axil.write(ctx_reg(ctx, CtxRingRead), 32'(ring_read[ctx]));
      end
    end
    reader_idle[ctx] = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (cycle == watchdog_limit) begin
      $display("TEST FAILED: %s: watchdog at cycle %0d", test_name, cycle);
      $display("  sensors: %0d/%0d %0d/%0d %0d/%0d %0d/%0d beats taken", u_sensor0.accepted,
               u_sensor0.beats.size(), u_sensor1.accepted, u_sensor1.beats.size(),
               u_sensor2.accepted, u_sensor2.beats.size(), u_sensor3.accepted,
               u_sensor3.beats.size());
      for (int c = 0; c < Ports; c++)
        if (expected_length[c].size() != 0)
          $display("  context %0d: %0d of %0d packets read, %0d OVERRUN entries, RING_WRITE last seen %0d, ring read %0d, STATUS %h",
                   c, received[c], expected_length[c].size(), overrun_entries[c].num(),
                   last_ring_write[c], ring_read[c], last_status[c]);
      $display("  irq_o %b", irq);
      $display("  memory: %s", u_monitor.summary());
      $display("  bursts by ID (writes/reads):%s", u_monitor.by_id());
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  // Every burst of a store must lie in one of its two slots, and ring writes in
  // the ring. The monitor counts the bursts of each context in its work region
  // and ring.
  function automatic void watch_slots(int ctx);
    logic [39:0] low;
    string key = $sformatf("work_size_%0d", ctx);
    u_mem.clear_windows(ctx);
    u_monitor.clear_regions(ctx);
    for (int id = 0; id <= 8; id++) begin
      string size_key = $sformatf("slot_size_%0d_%0d", id, ctx);
      if (!settings.exists(size_key)) continue;
      for (int slot = 0; slot < 2; slot++) begin
        low = 40'(setting($sformatf("slot%0d_%0d_%0d", slot, id, ctx)));
        u_mem.add_window(ctx, AxiIdW'(id), low, low + 40'(settings[size_key]));
      end
    end
    u_mem.add_window(ctx, AxiIdW'(7), ring_base[ctx], ring_base[ctx] + 40'(ring_size[ctx]));
    if (settings.exists(key)) begin
      low = 40'(setting($sformatf("work_base_%0d", ctx)));
      u_monitor.add_region(ctx, low, low + 40'(settings[key]));
    end
    u_monitor.add_region(ctx, ring_base[ctx], ring_base[ctx] + 40'(ring_size[ctx]));
  endfunction

  // the reduced top has a CONFIG value of its own
  task automatic check_identity();
    if (settings.exists("reduced")) return;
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
    last_status[ctx] = value;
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
    ring_base[ctx] = {8'(setting("ring_base_hi")), 32'(setting("ring_base_lo"))};
    ring_size[ctx] = setting("ring_size");
    watch_slots(ctx);
    ring_read[ctx] = 0;
    last_ring_write[ctx] = -1;
    received[ctx] = 0;
    irq_cycles = 0;
    packet_cycle[ctx].delete();
    packet_bytes[ctx].delete();
  endtask

  // plays the stimulus and reads every expected packet
  task automatic stream(int ctx);
    reader_stop[ctx] = 1'b0;
    fork
      u_sensor0.play(int'(setting("gap")));
      ring_reader(ctx);
    join
  endtask

  task automatic final_checks(int ctx);
    logic [31:0] value;
    int count = expected_length[ctx].size();
    if (received[ctx] != count)
      fail($sformatf("context %0d: %0d packets read, %0d expected", ctx, received[ctx], count));
    if (received[ctx] != 0 && irq_cycles == 0) fail("packets written but irq_o never asserted");
    u_axil.expect_value(ctx_reg(ctx, CtxPackets), 32'(count));
    u_axil.expect_value(ctx_reg(ctx, CtxSegments), 32'(count));
    u_axil.expect_value(ctx_reg(ctx, CtxRingWrite), 32'(ring_read[ctx]));
    if (count > 0)
      u_axil.expect_value(ctx_reg(ctx, CtxLastBytes), 32'(expected_length[ctx][$]));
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
    for (int i = 0; i < packet_bytes[0].size(); i++)
      $display("  packet %0d: %0d bytes of a %0d-byte budget (%.2f%%), read at cycle %0d", i,
               packet_bytes[0][i], setting("budget"),
               100.0 * packet_bytes[0][i] / real'(setting("budget")), packet_cycle[0][i]);
    if (first >= 0 && u_sensor0.last_cycle > first)
      $display("  input: %0d beats in %0d cycles (%.3f samples per cycle)", u_sensor0.accepted,
               u_sensor0.last_cycle - first + 1,
               2.0 * u_sensor0.accepted / real'(u_sensor0.last_cycle - first + 1));
    if (first >= 0 && packet_cycle[0].size() != 0)
      $display("  first beat to last packet: %0d cycles, %.2f cycles per sample",
               packet_cycle[0][$] - first, real'(packet_cycle[0][$] - first) / real'(samples));
    $display("  memory: %s", u_monitor.summary());
    $display("  bursts by ID (writes/reads):%s; most outstanding %0d reads, %0d writes",
             u_monitor.by_id(), u_monitor.max_reads, u_monitor.max_writes);
    if (packet_cycle[0].size() != 0) u_occupancy.report(first, packet_cycle[0][$]);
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
    reader_stop[0] = 1'b0;
    fork
      u_sensor0.play(int'(setting("gap")));
      ring_reader(0);
      begin
        while (u_sensor0.accepted < longint'(beats * 3 / 4)) @(negedge clk);
        reader_stop[0] = 1'b1;
        wait (reader_idle[0]);
        u_sensor0.stop();
        $display("reset at cycle %0d: %0d beats taken, %0d packets read", cycle,
                 u_sensor0.accepted, received[0]);
        reset_block(8);
      end
    join

    // every port in the first cycle after the cycles the specification keeps
    // idle, three for the register port and the sensor ports alike
    fork
      u_axil.read_and_write(RegIrqEnable, value, RegIrqEnable, 32'h0000_0101, read_waited,
                            write_waited);
      u_sensor0.offer(2'b11, 32'h8001_8002, waited[0]);
      u_sensor1.offer(2'b11, 32'h8001_8002, waited[1]);
      u_sensor2.offer(2'b11, 32'h8001_8002, waited[2]);
      u_sensor3.offer(2'b11, 32'h8001_8002, waited[3]);
    join
    for (int p = 0; p < Ports; p++)
      if (waited[p] != 3) fail($sformatf("sensor %0d beat taken %0d cycles after reset", p,
                                         waited[p] + 1));
    $display("after reset: register read taken in cycle %0d, write in cycle %0d", read_waited + 1,
             write_waited + 1);
    if (read_waited < 3 || write_waited < 3)
      fail("register access taken in the three cycles after reset");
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

  // ---------------------------------------------------------------------------
  // Four streams at once
  // ---------------------------------------------------------------------------

  localparam logic [15:0] RegCtrl = 16'h00C;
  localparam logic [15:0] CtxShortLines = 16'h5C;
  localparam longint NoPause = 64'hFFFF_FFFF;
  localparam int unsigned FaultNone = 0;
  localparam int unsigned FaultSaturated = 1;
  localparam int unsigned FaultNoise = 2;
  localparam int unsigned FaultDropout = 3;
  localparam int unsigned FaultUnreadRing = 4;
  localparam int unsigned FaultReset = 5;
  localparam int unsigned FaultLineSegments = 6;
  localparam real LatencyLimit = 1.10;
  localparam real ShareLimit = 0.05;
  localparam int unsigned LoosePoll = 5000;
  localparam longint LooseLimit = 3_000_000;
  localparam longint DrainLimit = 2_000_000;

  localparam int unsigned LogPoll = 500;
  localparam logic [3:0] ErrOverrun = 4'd1;

  int phase = 0;
  bit log_done = 1'b1;
  bit log_overflow = 1'b0;
  string log_entries[$];
  longint log_from = 0;
  longint log_to = 0;
  bit player_done[Ports] = '{default: 1'b0};
  bit dispatch_stop = 1'b0;
  longint latency[2][Ports][$];
  longint phase_start = 0;

  tb_top_occupancy u_occupancy (.clk_i(clk));

  tb_top_lanes u_lanes (
      .clk_i       (clk),
      .job_valid_i (u_dut.u_core.prep_job_valid),
      .job_ready_i (u_dut.u_core.prep_job_ready),
      .job_i       (u_dut.u_core.prep_job),
      .done_valid_i(u_dut.u_core.lane_done_valid),
      .done_ready_i(u_dut.u_core.lane_done_ready),
      .done_i      (u_dut.u_core.lane_done)
  );

  function automatic longint port_setting(string key, int ctx);
    return setting($sformatf("%s_%0d", key, ctx));
  endfunction

  function automatic bit faulty(int ctx);
    return phase == 1 && setting("fault") != FaultNone && setting("fault_ctx") == ctx;
  endfunction

  function automatic bit fault_is(int kind);
    return phase == 1 && setting("fault") == kind;
  endfunction

  function automatic bit software_reads(int ctx);
    return !(faulty(ctx) && fault_is(FaultUnreadRing));
  endfunction

  function automatic string port_file(string kind, int ctx);
    string prefix = "";
    if (faulty(ctx)) prefix = "fault_";
    return $sformatf("%s/%s/%s%s_%0d.hex", dir, test_name, prefix, kind, ctx);
  endfunction

  // the sensor drivers, by port number
  function automatic int sensor_load(int ctx, string path);
    case (ctx)
      0: return u_sensor0.load(path);
      1: return u_sensor1.load(path);
      2: return u_sensor2.load(path);
      default: return u_sensor3.load(path);
    endcase
  endfunction

  task automatic sensor_pace(int ctx, int unsigned rate, int from, int to);
    case (ctx)
      0: u_sensor0.pace(rate, from, to);
      1: u_sensor1.pace(rate, from, to);
      2: u_sensor2.pace(rate, from, to);
      default: u_sensor3.pace(rate, from, to);
    endcase
  endtask

  function automatic void sensor_restart(int ctx);
    case (ctx)
      0: u_sensor0.restart();
      1: u_sensor1.restart();
      2: u_sensor2.restart();
      default: u_sensor3.restart();
    endcase
  endfunction

  function automatic longint sensor_value(int ctx, string what);
    case (ctx)
      0: return what == "first" ? u_sensor0.first_cycle : what == "last" ? u_sensor0.last_cycle :
                what == "taken" ? longint'(u_sensor0.accepted) : u_sensor0.segment_end.size();
      1: return what == "first" ? u_sensor1.first_cycle : what == "last" ? u_sensor1.last_cycle :
                what == "taken" ? longint'(u_sensor1.accepted) : u_sensor1.segment_end.size();
      2: return what == "first" ? u_sensor2.first_cycle : what == "last" ? u_sensor2.last_cycle :
                what == "taken" ? longint'(u_sensor2.accepted) : u_sensor2.segment_end.size();
      default:
      return what == "first" ? u_sensor3.first_cycle : what == "last" ? u_sensor3.last_cycle :
             what == "taken" ? longint'(u_sensor3.accepted) : u_sensor3.segment_end.size();
    endcase
  endfunction

  function automatic longint sensor_segment_beats(int ctx, int index);
    case (ctx)
      0: return index < u_sensor0.segment_beats.size() ? u_sensor0.segment_beats[index] : 0;
      1: return index < u_sensor1.segment_beats.size() ? u_sensor1.segment_beats[index] : 0;
      2: return index < u_sensor2.segment_beats.size() ? u_sensor2.segment_beats[index] : 0;
      default: return index < u_sensor3.segment_beats.size() ? u_sensor3.segment_beats[index] : 0;
    endcase
  endfunction

  function automatic longint segment_end(int ctx, int index);
    case (ctx)
      0: return index < u_sensor0.segment_end.size() ? u_sensor0.segment_end[index] : -1;
      1: return index < u_sensor1.segment_end.size() ? u_sensor1.segment_end[index] : -1;
      2: return index < u_sensor2.segment_end.size() ? u_sensor2.segment_end[index] : -1;
      default: return index < u_sensor3.segment_end.size() ? u_sensor3.segment_end[index] : -1;
    endcase
  endfunction

  function automatic longint segment_start(int ctx, int index);
    case (ctx)
      0: return index < u_sensor0.segment_start.size() ? u_sensor0.segment_start[index] : -1;
      1: return index < u_sensor1.segment_start.size() ? u_sensor1.segment_start[index] : -1;
      2: return index < u_sensor2.segment_start.size() ? u_sensor2.segment_start[index] : -1;
      default: return index < u_sensor3.segment_start.size() ? u_sensor3.segment_start[index] : -1;
    endcase
  endfunction

  // Reads IRQ_PENDING whenever irq_o is high, clears the packet bits it finds
  // and tells each reader when its bit was seen.
  task automatic irq_dispatcher();
    logic [31:0] pending;
    longint seen;
    while (!dispatch_stop) begin
      @(negedge clk);
      if (!irq) continue;
      seen = cycle;
      u_axil.read(RegIrqPending, pending);
      if (pending[Ports-1:0] == '0) continue;
      u_axil.write(RegIrqPending, 32'(pending[Ports-1:0]));
      note_ring_writes(pending, seen);
      for (int c = 0; c < Ports; c++)
        if (pending[c] && !kick[c]) begin
          kick[c] = 1'b1;
          kick_cycle[c] = seen;
        end
    end
  endtask

  // Pops the error log every LogPoll cycles, so that it cannot overflow and an
  // OVERRUN entry accounts for its segment soon after it is logged.
  task automatic log_reader();
    log_done = 1'b0;
    while (!dispatch_stop) begin
      cycles(LogPoll);
      read_error_log();
    end
    log_done = 1'b1;
  endtask

  task automatic read_error_log();
    logic [31:0] status, data0, data1;
    int ctx;
    log_from = log_to;
    log_to = cycle;
    u_axil.read(RegErrlogStatus, status);
    if (status[5:0] > 6'd32) fail($sformatf("ERRLOG_STATUS %h: more than 32 entries held", status));
    if (status[8] && !log_overflow) begin
      log_overflow = 1'b1;
      fail("error log overflow: entries were lost");
    end
    for (int i = 0; i < int'(status[5:0]); i++) begin
      u_axil.read(RegErrlogData0, data0);
      u_axil.read(RegErrlogData1, data1);
      log_entries.push_back($sformatf("cycle %0d: code %0d context %0d segment %0d detail %h",
                                      cycle, data0[31:28], data0[26:24], data0[23:0], data1));
      ctx = int'(data0[26:24]);
      log_entry(ctx, data0, data1);
      if (data0[31:28] == ErrOverrun && ctx < Ports) begin
        int number = int'(data0[23:0]);
        if (overrun_entries[ctx].exists(number)) overrun_entries[ctx][number]++;
        else overrun_entries[ctx][number] = 1;
      end
    end
  endtask

  function automatic void print_log_entries();
    foreach (log_entries[i])
      if (i < 24) $display("  error log: %s", log_entries[i]);
    if (log_entries.size() > 24) $display("  error log: %0d more entries", log_entries.size() - 24);
  endfunction

  task automatic configure_port(int ctx);
    logic [31:0] value;
    apply_registers($sformatf("%s/%s/regs_%0d.txt", dir, test_name, ctx));
    for (int i = 0; i < StatusPolls; i++) begin
      u_axil.read(ctx_reg(ctx, CtxStatus), value);
      if (value[2:0] == 3'd1) break;
    end
    last_status[ctx] = value;
    if (value[2:0] != 3'd1)
      fail($sformatf("context %0d STATUS %h after enable, expected running", ctx, value));
    u_axil.expect_value(ctx_reg(ctx, CtxWorkNeeded), 32'(port_setting("work_needed", ctx)));
    open_packet_file(ctx);
    ring_base[ctx] = {8'(port_setting("ring_base_hi", ctx)), 32'(port_setting("ring_base_lo", ctx))};
    ring_size[ctx] = port_setting("ring_size", ctx);
    watch_slots(ctx);
    ring_read[ctx] = 0;
    last_ring_write[ctx] = -1;
    received[ctx] = 0;
    matched[ctx] = 0;
    overrun_packets[ctx] = 0;
    read_cycle[ctx].delete();
    overrun_flag[ctx].delete();
    numbers_read[ctx].delete();
    last_number[ctx] = -1;
    overrun_entries[ctx].delete();
    clear_drains(ctx);
    kick[ctx] = 1'b0;
    reader_stop[ctx] = 1'b0;
    packet_cycle[ctx].delete();
    packet_bytes[ctx].delete();
    loose[ctx] = faulty(ctx) && port_setting("loose", ctx) != 0;
    reader_delay[ctx] = random_run() ? int'(port_setting("reader_delay", ctx)) : 0;
    reader_stall[ctx] = random_run() ? int'(port_setting("reader_stall", ctx)) : 0;
    may_overrun[ctx] = reader_stall[ctx] > 0;
    if (random_run()) load_expected_log(ctx);
  endtask

  // CTRL RESET while the sensor holds its beats; they resume at the next segment
  task automatic reset_context(int ctx);
    logic [31:0] value;
    longint start = cycle;
    u_axil.write(ctx_reg(ctx, CtxCtrl), 32'h3);
    do begin
      cycles(50);
      u_axil.read(ctx_reg(ctx, CtxCtrl), value);
    end while (value[1] && cycle - start < DrainLimit);
    $display("context %0d: RESET at cycle %0d, %0d beats in, drain complete after %0d cycles",
             ctx, start, sensor_value(ctx, "taken"), cycle - start);
    if (value[1]) fail($sformatf("context %0d: drain not complete after %0d cycles", ctx,
                                 DrainLimit));
    u_axil.read(ctx_reg(ctx, CtxStatus), value);
    if (value[1:0] != 2'd1)
      fail($sformatf("context %0d STATUS %h after the drain, expected running", ctx, value));
  endtask

  task automatic play_port(int ctx);
    int unsigned rate = int'(port_setting("rate", ctx));
    longint pause = faulty(ctx) ? port_setting("pause_beat", ctx) : NoPause;
    if (pause == NoPause) sensor_pace(ctx, rate, 0, -1);
    else begin
      sensor_pace(ctx, rate, 0, int'(pause));
      if (fault_is(FaultReset)) reset_context(ctx);
      else cycles(int'(port_setting("pause_cycles", ctx)));
      sensor_pace(ctx, rate, int'(pause), -1);
    end
    player_done[ctx] = 1'b1;
  endtask

  // segments whose OVERRUN entry marks them dropped whole
  function automatic int whole_drops(int ctx);
    int count = 0;
    foreach (overrun_entries[ctx][k]) if (dropped_whole(ctx, k)) count++;
    return count;
  endfunction

  // A loosely matched stream has no known packet count: its reader stops once
  // every opened segment has its packet or was dropped.
  task automatic stop_when_settled(int ctx);
    logic [31:0] segments, packets;
    longint start;
    wait (player_done[ctx]);
    start = cycle;
    forever begin
      cycles(LoosePoll);
      u_axil.read(ctx_reg(ctx, CtxSegments), segments);
      u_axil.read(ctx_reg(ctx, CtxPackets), packets);
      if ((segments == packets || segments == packets + whole_drops(ctx)) &&
          received[ctx] == int'(packets))
        break;
      if (cycle - start > LooseLimit) begin
        fail($sformatf("context %0d: %0d segments opened, %0d packets written, %0d read, %0d dropped",
                       ctx, segments, packets, received[ctx], whole_drops(ctx)));
        break;
      end
    end
    reader_stop[ctx] = 1'b1;
  endtask

  task automatic port_flow(int ctx);
    if (!port_active(ctx)) begin
      player_done[ctx] = 1'b1;
      return;
    end
    fork
      if (random_run()) random_play_port(ctx);
      else play_port(ctx);
      if (software_reads(ctx)) ring_reader(ctx);
      if (software_reads(ctx) && loose[ctx]) stop_when_settled(ctx);
    join
  endtask

  // lanes held off until every stream has its first segments in, then released
  task automatic release_backlog();
    int segments = int'(setting("backlog"));
    if (segments == 0) return;
    for (int c = 0; c < Ports; c++) while (sensor_value(c, "ends") < segments) @(negedge clk);
    cycles(int'(setting("backlog_settle")));
    $display("backlog: lanes enabled at cycle %0d, strict share", cycle);
    u_lanes.start();
    u_axil.write(RegCtrl, 32'h0000_FF00);
  endtask

  // dropped segment numbers for check_packets.py
  function automatic void write_dropped(int ctx, string numbers);
    int fd = $fopen($sformatf("%s/dropped_ctx%0d.txt", dir, ctx), "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s/dropped_ctx%0d.txt", dir, ctx));
      return;
    end
    $fwrite(fd, "%s\n", numbers);
    $fclose(fd);
  endfunction

  // A loosely matched port may drop segments; each drop still has its own number.
  task automatic check_loose_accounts(int ctx, logic [31:0] overrun);
    int count = expected_length[ctx].size();
    int drops = whole_drops(ctx);
    longint dropped_beats = 0;
    foreach (overrun_entries[ctx][k]) begin
      if (overrun_entries[ctx][k] > 1)
        fail($sformatf("context %0d: %0d OVERRUN entries for segment %0d", ctx,
                       overrun_entries[ctx][k], k));
      if (dropped_whole(ctx, k) && numbers_read[ctx].exists(k))
        fail($sformatf("context %0d: segment %0d is marked dropped whole and has a packet", ctx,
                       k));
      if (!numbers_read[ctx].exists(k)) dropped_beats += sensor_segment_beats(ctx, k);
    end
    $display("  port %0d: %0d segments sent, %0d packets read, %0d of %0d expected packets matched (last %0d), %0d with the overrun flag, %0d segments dropped, OVERRUN_BEATS %0d (%0d beats in the dropped segments)",
             ctx, count, received[ctx], matched[ctx] == 0 ? 0 : received[ctx] -
             overrun_packets[ctx], count, matched[ctx] - 1, overrun_packets[ctx], drops, overrun,
             dropped_beats);
    u_axil.expect_value(ctx_reg(ctx, CtxPackets), 32'(received[ctx]));
    u_axil.expect_value(ctx_reg(ctx, CtxSegments), 32'(received[ctx] + drops));
    if (overrun_packets[ctx] == 0 && longint'(overrun) != dropped_beats)
      fail($sformatf("context %0d: OVERRUN_BEATS %0d, expected %0d, the beats of the dropped segments",
                     ctx, overrun, dropped_beats));
  endtask

  // A port outside the weight rule may fall behind its input in strict share.
  // Both segment slots are free at enable, so segments 0 and 1 are never dropped.
  function automatic bit may_drop(int ctx);
    string key = $sformatf("may_drop_%0d", ctx);
    return settings.exists(key) && settings[key] != 0;
  endfunction

  localparam int FirstDroppable = 2;

  // Whether a segment found no free slot at its first beat: both segment buffer
  // slots held, or all four scheduler records. We take a slot as held until its
  // segment's transform is done, a few clocks after vdwt's last read returns, so
  // the check is loose by those clocks.
  function automatic bit found_no_slot(int ctx, int number);
    longint start = segment_start(ctx, number);
    int slots = 0;
    int records = 0;
    if (start < 0) return 1'b0;
    for (int k = 0; k < number; k++) begin
      longint opened = u_occupancy.milestone(phase, ctx, k, 1, 0);
      longint transformed = u_occupancy.milestone(phase, ctx, k, 5, 0);
      longint written = u_occupancy.milestone(phase, ctx, k, 0, 0);
      if (opened < 0 || opened > start) continue;
      if (transformed < 0 || transformed > start) slots++;
      if (written < 0 || written > start) records++;
    end
    return slots >= 2 || records >= 4;
  endfunction

  // A random port is not held to the weight rule, so a segment that starts while
  // its context is still transforming two others may be dropped whole.
  function automatic bit slot_drop(int ctx, int number);
    return test_name == "random" && !read_cycle[ctx].exists(number) &&
        dropped_whole(ctx, number) && found_no_slot(ctx, number);
  endfunction

  // Each segment of the stimulus has exactly one packet, compared with the model's
  // packet of that number, or was dropped whole with exactly one OVERRUN entry.
  task automatic check_accounts(int ctx, logic [31:0] overrun);
    logic [31:0] value;
    int count = expected_length[ctx].size();
    int dropped = 0;
    int slot_drops = 0;
    int flagged = 0;
    longint dropped_beats = 0;
    string numbers = "";
    string dropped_packets = "";
    for (int k = 0; k < count; k++) begin
      int entries = overrun_entries[ctx].exists(k) ? overrun_entries[ctx][k] : 0;
      if (entries > 1)
        fail($sformatf("context %0d: %0d OVERRUN entries for segment %0d", ctx, entries, k));
      if (read_cycle[ctx].exists(k)) begin
        if (overrun_flag[ctx][k]) flagged++;
        if (dropped_whole(ctx, k))
          fail($sformatf("context %0d: the OVERRUN entry of segment %0d marks it dropped whole, and its packet was read",
                         ctx, k));
        if (entries != 0 && !overrun_flag[ctx][k])
          fail($sformatf("context %0d: an OVERRUN entry for segment %0d, whose packet has no overrun flag",
                         ctx, k));
        if (entries == 0 && overrun_flag[ctx][k] && !log_overflow)
          fail($sformatf("context %0d: the packet of segment %0d has the overrun flag and no OVERRUN entry",
                         ctx, k));
      end else if (entries != 0 && !dropped_whole(ctx, k)) begin
        fail($sformatf("context %0d: segment %0d has an OVERRUN entry without DATA1[31] (line count %0d) and no packet",
                       ctx, k, overrun_line_count(ctx, k)));
      end else if (entries != 0) begin
        dropped++;
        if (slot_drop(ctx, k)) slot_drops++;
        dropped_beats += sensor_segment_beats(ctx, k);
        numbers = {numbers, $sformatf(" %0d", k)};
      end else if (packet_drop_logged(ctx, k)) begin
        check_packet_drop(ctx, k);
        dropped_packets = {dropped_packets, $sformatf(" %0d", k)};
      end else begin
        fail($sformatf("context %0d: segment %0d has neither a packet nor an OVERRUN entry", ctx,
                       k));
      end
      if (read_cycle[ctx].exists(k) && packet_drop_logged(ctx, k))
        fail($sformatf("context %0d: segment %0d has its packet and a PACKET_DROPPED entry", ctx,
                       k));
    end
    if (dropped_packets != "")
      $display("  port %0d: packets dropped in a drain, each with its PACKET_DROPPED entry:%s", ctx,
               dropped_packets);
    write_packets_dropped(ctx, dropped_packets);
    if (setting("fault") == FaultNone) write_dropped(ctx, numbers);
    foreach (overrun_entries[ctx][k])
      if (k >= count)
        fail($sformatf("context %0d: an OVERRUN entry for segment %0d, the stimulus has %0d segments",
                       ctx, k, count));
    $display("  port %0d: %0d segments sent, %0d packets, %0d segments dropped%s, OVERRUN_BEATS %0d (%0d beats in the dropped segments)",
             ctx, count, received[ctx], dropped, dropped == 0 ? "" : {" (", numbers.substr(1,
             numbers.len() - 1), ")"}, overrun, dropped_beats);
    if (flagged == 0 && longint'(overrun) != dropped_beats)
      fail($sformatf("context %0d: OVERRUN_BEATS %0d, expected %0d, the beats of the dropped segments",
                     ctx, overrun, dropped_beats));
    if (flagged != 0 && longint'(overrun) < dropped_beats)
      fail($sformatf("context %0d: OVERRUN_BEATS %0d, below the %0d beats of the dropped segments",
                     ctx, overrun, dropped_beats));
    if (may_drop(ctx)) begin
      for (int k = 0; k < FirstDroppable && k < count; k++)
        if (!read_cycle[ctx].exists(k))
          fail($sformatf("context %0d: segment %0d has no packet, though both segment slots are free at enable",
                         ctx, k));
      if (flagged != 0)
        fail($sformatf("context %0d: %0d segments closed by overrun; a port that falls behind may only drop segments whole",
                       ctx, flagged));
    end else if (!faulty(ctx) && !may_overrun[ctx] &&
                 (dropped != slot_drops || flagged != 0 || longint'(overrun) != dropped_beats))
      fail($sformatf("context %0d: %0d segments dropped, %0d closed by overrun, %0d beats dropped; no drop is allowed on this port",
                     ctx, dropped, flagged, overrun));
    if (slot_drops != 0)
      $display("  port %0d: %0d segments dropped whole, each started with no free segment slot",
               ctx, slot_drops);
    if (received[ctx] != 0 && irq_cycles == 0) fail("packets written but irq_o never asserted");
    u_axil.read(ctx_reg(ctx, CtxPackets), value);
    if (value != 32'(received[ctx]))
      fail($sformatf("context %0d: PACKETS %0d, %0d packets read", ctx, value, received[ctx]));
    u_axil.expect_value(ctx_reg(ctx, CtxSegments), 32'(count));
    u_axil.expect_value(ctx_reg(ctx, CtxRingWrite), 32'(ring_read[ctx]));
    // the length of an overrun packet is checked by check_packets.py
    if (last_number[ctx] >= 0 && last_number[ctx] < count &&
        !(may_overrun[ctx] && overrun_flag[ctx][last_number[ctx]]))
      u_axil.expect_value(ctx_reg(ctx, CtxLastBytes), 32'(expected_length[ctx][last_number[ctx]]));
  endtask

  task automatic check_port(int ctx);
    logic [31:0] overrun, value;
    int count = expected_length[ctx].size();
    u_axil.read(ctx_reg(ctx, CtxOverrunBeats), overrun);
    if (loose[ctx]) begin
      check_loose_accounts(ctx, overrun);
      return;
    end
    check_accounts(ctx, overrun);
    if (random_run()) begin
      check_random_port(ctx);
      return;
    end
    if (faulty(ctx) && fault_is(FaultDropout))
      u_axil.expect_value(ctx_reg(ctx, CtxDropouts), 32'd1);
    u_axil.read(ctx_reg(ctx, CtxShortLines), value);
    if (value != 0) fail($sformatf("context %0d: SHORT_LINES %0d", ctx, value));
    for (int k = 0; k < count; k++)
      latency[phase][ctx].push_back(read_cycle[ctx].exists(k) ? read_cycle[ctx][k] -
                                    segment_end(ctx, k) : -1);
  endtask

  // A ring that is never read keeps the packets that fit and then holds its
  // context: RING_WRITE stays, the context waits for space, and its input overruns.
  task automatic check_unread_ring(int ctx);
    logic [31:0] status, overrun, value;
    longint length;
    longint bytes = 0;
    int held = int'(port_setting("held", ctx));
    for (int k = 0; k < held; k++) bytes += (expected_length[ctx][k] + 31) / 32 * 32;
    u_axil.read(ctx_reg(ctx, CtxStatus), status);
    u_axil.read(ctx_reg(ctx, CtxOverrunBeats), overrun);
    u_axil.read(ctx_reg(ctx, CtxRingWrite), value);
    $display("  port %0d: ring never read, RING_WRITE %0d, STATUS %h, OVERRUN_BEATS %0d", ctx,
             value, status, overrun);
    if (value != 32'(bytes))
      fail($sformatf("context %0d: RING_WRITE %0d, expected %0d after %0d packets", ctx, value,
                     bytes, held));
    if (!status[3]) fail($sformatf("context %0d: STATUS %h, not waiting for ring space", ctx,
                                   status));
    if (overrun == 0) fail($sformatf("context %0d: no beat counted as overrun", ctx));
    u_axil.expect_value(ctx_reg(ctx, CtxPackets), 32'(held));
    while (ring_read[ctx] != longint'(value) && received[ctx] < held) take_packet(ctx, length);
    if (received[ctx] != held)
      fail($sformatf("context %0d: %0d packets in the ring, %0d expected", ctx, received[ctx],
                     held));
  endtask

  task automatic run_phase();
    int loaded;
    $display("phase %0d at cycle %0d, %s mode", phase, cycle,
             setting("lending") != 0 ? "lending" : "strict-share");
    phase_start = cycle;
    u_lanes.clear();
    for (int c = 0; c < Ports; c++) begin
      if (!port_active(c)) continue;
      load_packets(c, port_file("packets", c));
      loaded = sensor_load(c, port_file("sensor", c));
      if (loaded <= 0) fail($sformatf("no stimulus for port %0d", c));
      sensor_restart(c);
      player_done[c] = 1'b0;
    end
    check_identity();
    u_axil.write(RegLineTimeout, 32'(setting("line_timeout")));
    u_axil.write(RegIrqEnable, 32'((1 << Ports) - 1));
    if (setting("backlog") != 0) u_axil.write(RegCtrl, 32'h0000_0001);
    else if (setting("lending") != 0) u_axil.write(RegCtrl, 32'h0000_FF01);
    set_memory_stalls();
    if (settings.exists("mem_latency_low"))
      u_mem.set_latency(int'(setting("mem_latency_low")), int'(setting("mem_latency_high")));
    for (int c = 0; c < Ports; c++) if (port_active(c)) configure_port(c);
    if (random_run())
      for (int c = 0; c < Ports; c++) if (port_active(c)) check_budget_refused(c);
    // stale bytes of the fault-free run must not pass for packets
    for (int c = 0; c < Ports; c++)
      if (!software_reads(c))
        for (longint a = 0; a < ring_size[c]; a += 32) u_mem.preload(ring_base[c] + 40'(a), '0);

    dispatcher_on = 1'b1;
    dispatch_stop = 1'b0;
    log_entries.delete();
    log_overflow = 1'b0;
    fork
      irq_dispatcher();
      log_reader();
    join_none
    fork
      port_flow(0);
      port_flow(1);
      port_flow(2);
      port_flow(3);
      release_backlog();
      random_controls();
    join
    dispatch_stop = 1'b1;
    cycles(20);
    wait (log_done);
    read_error_log();

    for (int c = 0; c < Ports; c++)
      if (!port_active(c)) continue;
      else if (software_reads(c)) check_port(c);
      else check_unread_ring(c);
    dispatcher_on = 1'b0;
    if (errors != 0) print_log_entries();
    if (u_mem.protocol_errors != 0)
      fail($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));
  endtask

  function automatic void report_streams();
    longint first = -1, last = -1, samples = 0, written = -1;
    $display("figures: %s, phase %0d", test_name, phase);
    for (int c = 0; c < Ports; c++) begin
      longint worst = 0;
      longint from = sensor_value(c, "first");
      longint to = sensor_value(c, "last");
      if (!port_active(c)) continue;
      foreach (latency[phase][c][k]) if (latency[phase][c][k] > worst) worst = latency[phase][c][k];
      if (from >= 0 && (first < 0 || from < first)) first = from;
      if (to > last) last = to;
      samples += 2 * sensor_value(c, "taken");
      if (packet_cycle[c].size() != 0 && packet_cycle[c][$] > written)
        written = packet_cycle[c][$];
      $display("  port %0d: W %0d NB %0d, %0d samples offered at %.4f a clock, taken in cycles %0d to %0d; %0d packets, longest segment latency %0d cycles, %0d lane cycles",
               c, port_setting("width", c), port_setting("bands", c), 2 * sensor_value(c, "taken"),
               2.0 * real'(port_setting("rate", c)) / 65536.0, from, to, received[c], worst,
               u_lanes.lane_cycles(c));
    end
    if (last > first)
      $display("  input: %0d samples in %0d cycles, %.3f samples per clock (offered %.3f)", samples,
               last - first + 1, real'(samples) / real'(last - first + 1),
               real'(setting("load")) / 65536.0);
    if (written > first && first >= 0)
      $display("  first beat to last packet: %0d cycles, %.3f samples per clock end to end",
               written - first, real'(samples) / real'(written - first));
    $display("  memory: %s", u_monitor.summary());
    u_occupancy.report(first, written);
  endfunction

  // Share of lane cycles over the dispatches made while every context still had
  // preloaded groups, and the longest time between two dispatches of a context.
  function automatic void report_share();
    int weight[4];
    real worst[4];
    int windows;
    int first;
    int last;
    int count[4] = '{default: 0};
    int groups = int'(setting("backlog_groups"));
    longint wait_limit[4];
    longint d;
    int weight_sum = 0;
    for (int c = 0; c < Ports; c++) begin
      weight[c] = int'(port_setting("weight", c));
      weight_sum += weight[c];
    end
    first = u_lanes.started;
    if (first != 0)
      fail($sformatf("%0d groups dispatched while every lane was disabled", first));
    if (first < 0) first = 0;
    last = u_lanes.dispatch_cycle.size();
    foreach (u_lanes.dispatch_ctx[i]) begin
      count[u_lanes.dispatch_ctx[i]]++;
      if (count[u_lanes.dispatch_ctx[i]] == groups) begin
        last = i;
        break;
      end
    end
    u_lanes.share_error(first, last, weight, worst, windows);
    $display("fair share over %0d windows of 256 dispatches (dispatches %0d to %0d of %0d, until a context had dispatched all %0d of its preloaded groups), weights %0d:%0d:%0d:%0d",
             windows, first, last, u_lanes.dispatch_cycle.size(), groups, weight[0], weight[1],
             weight[2], weight[3]);
    $display("  dispatches per context: %0d %0d %0d %0d", count[0], count[1], count[2], count[3]);
    if (windows == 0) fail("no window of 256 dispatches while every context was backlogged");
    // D from the longest dispatch-to-result time seen, which covers T and J
    d = u_lanes.longest_job + 4;
    for (int c = 0; c < Ports; c++) begin
      longint gap = u_lanes.longest_gap(c, first, last);
      longint worst_cost = port_setting("worst_cost", c);
      longint refill = (worst_cost * weight_sum + 8 * weight[c] - 1) / (8 * weight[c]);
      wait_limit[c] = (weight_sum - weight[c] + Ports) * d + 8 + refill;
      $display("  port %0d: weight %0d, worst share error %.3f, longest wait %0d cycles (bound %0d = (S - w + K) D + 8 with D = %0d, plus a refill of %0d)",
               c, weight[c], worst[c], gap, wait_limit[c], d, refill);
      if (worst[c] > ShareLimit)
        fail($sformatf("context %0d: share of lane cycles %.1f%% from its weight share", c,
                       100.0 * worst[c]));
      if (gap > wait_limit[c])
        fail($sformatf("context %0d waited %0d cycles for a lane, bound %0d", c, gap,
                       wait_limit[c]));
    end
    $display("  largest lane cost reported %0d cycles, longest dispatch to result %0d cycles",
             u_lanes.largest_cost(), u_lanes.longest_job);
  endfunction

  // milestones of every segment of the run, in cycles after its last beat
  function automatic void report_milestones();
    for (int c = 0; c < Ports; c++) begin
      if (!port_active(c)) continue;
      foreach (latency[phase][c][k])
        $display("  milestones phase %0d port %0d segment %0d latency %0d: %s", phase, c, k,
                 latency[phase][c][k], u_occupancy.milestones(phase, c, k, segment_end(c, k)));
    end
  endfunction

  `include "tb_top_random.svh"
  `include "tb_top_sustained.svh"
  `include "tb_top_checks.svh"
  `include "tb_top_race.svh"
  `include "tb_top_drain.svh"
  `include "tb_top_control.svh"
  `include "tb_top_errors.svh"

  // With +reference=FILE a fault test skips its own fault-free run and compares
  // against the latencies that streams_fault_free wrote, so the suite runs those
  // streams once without a fault. The fault run then starts straight after reset,
  // as the fault-free run does.
  task automatic test_streams();
    string reference;
    if (setting("fault") != FaultNone && $value$plusargs("reference=%s", reference)) begin
      read_reference(reference);
    end else begin
      phase = 0;
      run_phase();
      report_streams();
      report_milestones();
      if (settings.exists("sustained")) check_sustained();
      if (setting("backlog") != 0) report_share();
      if (setting("fault") == FaultNone) begin
        write_reference();
        return;
      end
      reset_block(8);
      cycles(4);
    end
    phase = 1;
    run_phase();
    report_streams();
    report_milestones();
    compare_every_segment();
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
    if (settings.exists("race")) begin
      if (errors == 0 && settings.exists("race_write") && settings["race_write"] != 0)
        test_reset_at_sos();
      else if (errors == 0) test_open_race();
    end else if (settings.exists("drain")) begin
      if (errors == 0) test_drain_ring();
    end else if (settings.exists("control")) begin
      if (errors == 0) test_control();
    end else if (settings.exists("streams")) begin
      if (errors != 0) $finish;
      by_number = 1'b1;
      watchdog_limit = setting("watchdog");
      $display("test %s: four streams, watchdog at %0d cycles", test_name, watchdog_limit);
      reset_block(10);
      cycles(4);
      test_streams();
    end else begin
      run_single();
    end
    if (u_mem.window_misses != 0)
      fail($sformatf("%0d bursts outside the slots of their store, the first %s",
                     u_mem.window_misses, u_mem.first_window_miss));
    errors += u_axil.errors + u_monitor.errors;
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s: %0d errors", test_name, errors);
    $finish;
  end

  task automatic run_single();
    load_packets(0, $sformatf("%s/%s/packets_0.hex", dir, test_name));
    if (u_sensor0.load($sformatf("%s/%s/sensor_0.hex", dir, test_name)) <= 0)
      fail("no sensor stimulus");
    if (errors != 0) $finish;
    watchdog_limit = setting("watchdog");
    $display("test %s: %0d beats, %0d packets expected, watchdog at %0d cycles", test_name,
             u_sensor0.beats.size(), expected_length[0].size(), watchdog_limit);

    reset_block(10);
    cycles(4);
    if (test_name == "reset_mid_traffic") test_reset();
    else if (settings.exists("err_id")) test_axi_error();
    else if (settings.exists("reduced")) test_reduced();
    else if (settings.exists("fill_cut")) test_fill();
    else test_stream();
  endtask

endmodule
