// Top-level testbench of the archive variant

`define TB_TOP_ARCHIVE 1'b1

`ifndef ARCHIVE_CORE
`define ARCHIVE_CORE u_dut.u_core
`endif

module tb_archive;
  import ith_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Latency = 115;
  localparam int unsigned PollGap = 200;
  localparam longint Watchdog = 10_000_000;
  localparam longint LateLimit = 3000;
  localparam logic [15:0] RegErrlogStatus = 16'h01C;
  localparam logic [15:0] RegErrlogData0 = 16'h020;
  localparam logic [15:0] RegErrlogData1 = 16'h024;
  localparam logic [5:0] JobqId = 6'd9;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT and memory
  // ---------------------------------------------------------------------------

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  // a falling rst_ni before the first clock edge, so that every asynchronous reset fires
  initial #0.2 rst_n = 1'b0;

  always #0.87 clk = !clk;
  always @(posedge clk) cycle++;

  `include "tb_top_buses.svh"

  ith_archive_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .s_axil_awaddr_i (lite_awaddr),
      .s_axil_awprot_i (lite_awprot),
      .s_axil_awvalid_i(lite_awvalid),
      .s_axil_awready_o(lite_awready),
      .s_axil_wdata_i  (lite_wdata),
      .s_axil_wstrb_i  (lite_wstrb),
      .s_axil_wvalid_i (lite_wvalid),
      .s_axil_wready_o (lite_wready),
      .s_axil_bresp_o  (lite_bresp),
      .s_axil_bvalid_o (lite_bvalid),
      .s_axil_bready_i (lite_bready),
      .s_axil_araddr_i (lite_araddr),
      .s_axil_arprot_i (lite_arprot),
      .s_axil_arvalid_i(lite_arvalid),
      .s_axil_arready_o(lite_arready),
      .s_axil_rdata_o  (lite_rdata),
      .s_axil_rresp_o  (lite_rresp),
      .s_axil_rvalid_o (lite_rvalid),
      .s_axil_rready_i (lite_rready),
      .irq_o           (irq)
  );

  // the core channels the payload top bench watches for its share figures
  tb_archive_lanes u_lanes (
      .clk_i       (clk),
      .job_valid_i (`ARCHIVE_CORE.prep_job_valid),
      .job_ready_i (`ARCHIVE_CORE.prep_job_ready),
      .job_i       (`ARCHIVE_CORE.prep_job),
      .done_valid_i(`ARCHIVE_CORE.lane_done_valid),
      .done_ready_i(`ARCHIVE_CORE.lane_done_ready),
      .done_i      (`ARCHIVE_CORE.lane_done)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string test_name = "registers";
  string dir = ".";
  int unsigned errors = 0;
  int phase = 0;
  int traffic = 0;
  int timeouts = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("TEST FAILED: %s: cycle %0d: %s", test_name, cycle, what);
  endfunction

  task automatic cycles(longint count);
    repeat (count) @(negedge clk);
  endtask

  always @(posedge clk)
    if (cycle > Watchdog) begin
      fail($sformatf("watchdog at %0d cycles", Watchdog));
      $display("TEST FAILED: %s: %s", test_name, u_monitor.summary());
      $finish;
    end

  // rst_ni is asserted and released at a falling edge
  task automatic reset_block(int count);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(count);
    rst_n = 1'b1;
    cycles(4);
  endtask

  longint since_release = 0;

  always @(negedge clk) begin
    #20ps;
    if (!rst_n) since_release = 0;
    else since_release++;
    if ((!rst_n || since_release <= 3) && (lite_awready || lite_wready || lite_arready))
      fail($sformatf(
           "register port ready %s",
           rst_n ? $sformatf(
               "in cycle %0d after reset", since_release
           ) : "while rst_ni is asserted"
           ));
  end

  // ---------------------------------------------------------------------------
  // Memory traffic of the job queues and the job buffers
  // ---------------------------------------------------------------------------

  // ID 9 reads and the writes of IDs 7 and 9 of the phase, for the checker
  logic [39:0] read_addr[$];
  logic [39:0] read_end[$];
  longint last_aw[64];

  initial foreach (last_aw[i]) last_aw[i] = 0;

  always @(negedge clk) begin
    #20ps;
    if (rst_n && arvalid && arready && arid == JobqId) begin
      read_addr.push_back(araddr);
      read_end.push_back(araddr + 40'(32 * (int'(arlen) + 1)));
      if (traffic != 0) $fdisplay(traffic, "R %0d %0d %h %0d", cycle, arid, araddr, arlen + 1);
    end
    if (rst_n && awvalid && awready) begin
      last_aw[awid] = cycle;
      if (traffic != 0 && (awid == JobqId || awid == 6'd7))
        $fdisplay(traffic, "W %0d %0d %h %0d", cycle, awid, awaddr, awlen + 1);
    end
  end

  // a read that overlaps [low, high), from index position on; position moves past
  // the reads looked at
  function automatic bit read_seen(logic [39:0] low, logic [39:0] high, inout int position);
    while (position < read_addr.size()) begin
      if (read_addr[position] < high && read_end[position] > low) return 1'b1;
      position++;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Script commands
  // ---------------------------------------------------------------------------

  task automatic load_memory(string path);
    int fd;
    logic [39:0] addr;
    logic [31:0] word[8];
    logic [AxiDataW-1:0] data;
    int count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h",
        addr,
        word[0],
        word[1],
        word[2],
        word[3],
        word[4],
        word[5],
        word[6],
        word[7]
    ) == 9) begin
      for (int i = 0; i < 8; i++) data[32*i+:32] = word[i];
      u_mem.preload(addr, data);
      count++;
    end
    $fclose(fd);
    $display("loaded %0d memory words from %s", count, path);
  endtask

  task automatic fill(logic [39:0] addr, longint bytes, logic [31:0] pattern);
    for (longint offset = 0; offset < bytes; offset += 32)
      u_mem.preload(addr + 40'(offset), {8{pattern}});
  endtask

  task automatic dump(string name, logic [39:0] addr, longint bytes);
    int fd = $fopen($sformatf("%s/%s.hex", dir, name), "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", name));
      return;
    end
    for (longint offset = 0; offset < bytes; offset += 32)
      $fdisplay(fd, "%064h", u_mem.peek(addr + 40'(offset)));
    $fclose(fd);
  endtask

  task automatic poll(logic [15:0] addr, logic [31:0] value, logic [31:0] mask, longint limit,
                      string what);
    logic [31:0] data;
    longint start = cycle;
    // after a few waits in vain the rest of the script only looks, so that it ends
    if (timeouts >= 3 && limit > LateLimit) limit = LateLimit;
    forever begin
      u_axil.read(addr, data);
      if ((data & mask) == (value & mask)) begin
        $display("cycle %0d: %s: %h = %h after %0d cycles", cycle, what, addr, data, cycle - start);
        return;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %h = %h, waited %0d cycles for %h under mask %h",
             what,
             addr,
             data,
             limit,
             value,
             mask
             ));
        timeouts++;
        $display("  %s", u_monitor.summary());
        return;
      end
      cycles(PollGap);
    end
  endtask

  // waits until the field under mask reaches value, for counters that may step past it
  task automatic poll_at_least(logic [15:0] addr, logic [31:0] value, logic [31:0] mask,
                               longint limit, string what);
    logic [31:0] data;
    longint start = cycle;
    if (timeouts >= 3 && limit > LateLimit) limit = LateLimit;
    forever begin
      u_axil.read(addr, data);
      if ((data & mask) >= value) begin
        $display("cycle %0d: %s: %h = %h after %0d cycles", cycle, what, addr, data, cycle - start);
        return;
      end
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %h = %h, waited %0d cycles for at least %h under mask %h",
             what,
             addr,
             data,
             limit,
             value,
             mask
             ));
        timeouts++;
        $display("  %s", u_monitor.summary());
        return;
      end
      cycles(PollGap);
    end
  endtask

  task automatic read_check(logic [15:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    u_axil.read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s: %h = %h, expected %h under mask %h", what, addr, data, value, mask));
  endtask

  task automatic wait_read(logic [39:0] low, logic [39:0] high, longint limit);
    longint start = cycle;
    int position = 0;
    if (timeouts >= 3 && limit > LateLimit) limit = LateLimit;
    while (!read_seen(
        low, high, position
    )) begin
      if (cycle - start > limit) begin
        fail($sformatf("no ID 9 read of %h to %h in %0d cycles", low, high, limit));
        timeouts++;
        return;
      end
      @(negedge clk);
    end
    $display("cycle %0d: ID 9 read in %h to %h", cycle, low, high);
  endtask

  task automatic wait_quiet(int id, longint gap, longint limit);
    longint start = cycle;
    if (timeouts >= 3 && limit > LateLimit) limit = LateLimit;
    while (cycle - last_aw[id] < gap) begin
      if (cycle - start > limit) begin
        fail($sformatf("ID %0d still writing after %0d cycles", id, limit));
        return;
      end
      @(negedge clk);
    end
    $display("cycle %0d: no ID %0d write for %0d cycles", cycle, id, gap);
  endtask

  task automatic error_log(string name);
    logic [31:0] status, data0, data1;
    int fd = $fopen($sformatf("%s/%s.txt", dir, name), "w");
    u_axil.read(RegErrlogStatus, status);
    $fdisplay(fd, "status %h", status);
    for (int i = 0; i < 40 && status[5:0] != 0; i++) begin
      u_axil.read(RegErrlogData0, data0);
      u_axil.read(RegErrlogData1, data1);
      $fdisplay(fd, "entry %h %h", data0, data1);
      u_axil.read(RegErrlogStatus, status);
    end
    $fclose(fd);
  endtask

  task automatic run_script(string path);
    int fd;
    string line, command, text;
    logic [63:0] a, b, c, d, e;
    int line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s (run gen.py)", path));
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      line_number++;
      if ($sscanf(line, "%s", command) != 1) continue;
      case (command)
        "phase": begin
          void'($sscanf(line, "%s %h", command, a));
          if (traffic != 0) $fclose(traffic);
          phase   = int'(a);
          traffic = $fopen($sformatf("%s/p%0d_traffic.txt", dir, phase), "w");
          read_addr.delete();
          read_end.delete();
          $display("phase %0d at cycle %0d", phase, cycle);
        end
        "reset": begin
          void'($sscanf(line, "%s %h", command, a));
          reset_block(int'(a));
          read_addr.delete();
          read_end.delete();
          u_lanes.clear();
        end
        "load": begin
          void'($sscanf(line, "%s %s", command, text));
          load_memory($sformatf("%s/%s/%s", dir, test_name, text));
        end
        "fill": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          fill(40'(a), longint'(b), 32'(c));
        end
        "write": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          u_axil.write(16'(a), 32'(b), 2'(c));
        end
        "read": begin
          void'($sscanf(line, "%s %h %h %h %s", command, a, b, c, text));
          read_check(16'(a), 32'(b), 32'(c), text);
        end
        "poll": begin
          void'($sscanf(line, "%s %h %h %h %h %s", command, a, b, c, d, text));
          poll(16'(a), 32'(b), 32'(c), longint'(d), text);
        end
        "poll_ge": begin
          void'($sscanf(line, "%s %h %h %h %h %s", command, a, b, c, d, text));
          poll_at_least(16'(a), 32'(b), 32'(c), longint'(d), text);
        end
        "irq": begin
          void'($sscanf(line, "%s %h %s", command, a, text));
          cycles(4);
          if (irq !== a[0]) fail($sformatf("%s: irq_o %b, expected %0d", text, irq, a[0]));
        end
        "backpressure": begin
          void'($sscanf(line, "%s %h %h %h %h %h", command, a, b, c, d, e));
          u_mem.set_backpressure(int'(a), int'(b), int'(c), int'(d), int'(e));
          $display("cycle %0d: memory stalls AW %0d%% W %0d%% AR %0d%%, gaps R %0d%% B %0d%%",
                   cycle, a, b, c, d, e);
        end
        "error": begin
          void'($sscanf(line, "%s %h %h %h %h %h", command, a, b, c, d, e));
          u_mem.add_error_range(40'(a), 40'(b), 2'(c), d[0], e[0]);
        end
        "noerror": u_mem.clear_error_ranges();
        "latency": begin
          void'($sscanf(line, "%s %h %h", command, a, b));
          u_mem.set_latency(int'(a), int'(b));
          $display("cycle %0d: memory latency %0d to %0d clocks", cycle, a, b);
        end
        "wait": begin
          void'($sscanf(line, "%s %h", command, a));
          cycles(longint'(a));
        end
        "wait_read": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          wait_read(40'(a), 40'(b), longint'(c));
        end
        "wait_quiet": begin
          void'($sscanf(line, "%s %h %h %h", command, a, b, c));
          wait_quiet(int'(a), longint'(b), longint'(c));
        end
        "lanes_start": begin
          u_lanes.start();
          $display("cycle %0d: lanes measured from here", cycle);
        end
        "lanes_dump": begin
          void'($sscanf(line, "%s %s", command, text));
          u_lanes.dump($sformatf("%s/%s.txt", dir, text));
        end
        "errlog": begin
          void'($sscanf(line, "%s %s", command, text));
          error_log(text);
        end
        "dump": begin
          void'($sscanf(line, "%s %s %h %h", command, text, a, b));
          dump(text, 40'(a), longint'(b));
        end
        default:   fail($sformatf("%s line %0d: unknown command %s", path, line_number, command));
      endcase
    end
    $fclose(fd);
    if (traffic != 0) $fclose(traffic);
    traffic = 0;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("dir=%s", dir));
    $display("test %s", test_name);
    run_script($sformatf("%s/%s/script.txt", dir, test_name));
    errors += u_axil.errors + u_monitor.errors + u_mem.protocol_errors;
    $display("memory: %s", u_monitor.summary());
    $display("memory by ID (writes/reads):%s", u_monitor.by_id());
    if (errors == 0) $display("script of %s complete at cycle %0d", test_name, cycle);
    else $display("TEST FAILED: %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
