// Packet test bench of the reduced payload top, the same for its netlist and its RTL
//
// Inputs are driven at the falling clock edge and outputs sampled 100 ps later,
// so that every handshake is decided on values that hold until the rising edge.

`timescale 1ns / 1ps

module tb_gate_top;

  localparam integer Ports = `ITH_NUM_PORTS;
  localparam integer IdW = 6;
  localparam integer AddrW = 40;
  localparam integer DataW = 256;
  localparam integer StrbW = DataW / 8;

  // memory model: work region in the low half, ring in the high half
  localparam integer MemBeats = 65536;
  localparam integer RingOffset = MemBeats / 2;
  localparam integer ReadLatency = 8;

  localparam integer MaxBeats = 65536;
  localparam integer ResetCycles = 10;
  localparam integer PollCycles = 500;
  localparam integer StatusPolls = 16;

  // registers of context 0
  localparam [15:0] RegLineTimeout = 16'h010;
  localparam [15:0] RegIrqEnable = 16'h018;
  localparam [15:0] RegErrlogStatus = 16'h01C;
  localparam [15:0] RegErrlogData0 = 16'h020;
  localparam [15:0] RegErrlogData1 = 16'h024;
  localparam [15:0] CtxStatus = 16'h104;
  localparam [15:0] CtxRingWrite = 16'h128;
  localparam [15:0] CtxPackets = 16'h154;
  localparam [15:0] CtxLastBytes = 16'h168;

  reg clk;
  reg rst_n;
  integer cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) cycle = cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  reg  [   Ports-1:0] s_tvalid;
  wire [   Ports-1:0] s_tready;
  reg  [Ports*32-1:0] s_tdata;
  reg  [ Ports*2-1:0] s_tuser;

  wire [     IdW-1:0] awid;
  wire [   AddrW-1:0] awaddr;
  wire [         7:0] awlen;
  wire [         2:0] awsize;
  wire [         1:0] awburst;
  wire [         3:0] awcache;
  wire [         2:0] awprot;
  wire                awvalid;
  reg                 awready;
  wire [   DataW-1:0] wdata;
  wire [   StrbW-1:0] wstrb;
  wire                wlast;
  wire                wvalid;
  reg                 wready;
  reg  [     IdW-1:0] bid;
  reg  [         1:0] bresp;
  reg                 bvalid;
  wire                bready;
  wire [     IdW-1:0] arid;
  wire [   AddrW-1:0] araddr;
  wire [         7:0] arlen;
  wire [         2:0] arsize;
  wire [         1:0] arburst;
  wire [         3:0] arcache;
  wire [         2:0] arprot;
  wire                arvalid;
  reg                 arready;
  reg  [     IdW-1:0] rid;
  reg  [   DataW-1:0] rdata;
  reg  [         1:0] rresp;
  reg                 rlast;
  reg                 rvalid;
  wire                rready;

  reg  [        15:0] lite_awaddr;
  reg                 lite_awvalid;
  wire                lite_awready;
  reg  [        31:0] lite_wdata;
  reg                 lite_wvalid;
  wire                lite_wready;
  wire [         1:0] lite_bresp;
  wire                lite_bvalid;
  reg                 lite_bready;
  reg  [        15:0] lite_araddr;
  reg                 lite_arvalid;
  wire                lite_arready;
  wire [        31:0] lite_rdata;
  wire [         1:0] lite_rresp;
  wire                lite_rvalid;
  reg                 lite_rready;
  wire                irq;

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
      .s_axil_awprot_i  (3'b000),
      .s_axil_awvalid_i (lite_awvalid),
      .s_axil_awready_o (lite_awready),
      .s_axil_wdata_i   (lite_wdata),
      .s_axil_wstrb_i   (4'hF),
      .s_axil_wvalid_i  (lite_wvalid),
      .s_axil_wready_o  (lite_wready),
      .s_axil_bresp_o   (lite_bresp),
      .s_axil_bvalid_o  (lite_bvalid),
      .s_axil_bready_i  (lite_bready),
      .s_axil_araddr_i  (lite_araddr),
      .s_axil_arprot_i  (3'b000),
      .s_axil_arvalid_i (lite_arvalid),
      .s_axil_arready_o (lite_arready),
      .s_axil_rdata_o   (lite_rdata),
      .s_axil_rresp_o   (lite_rresp),
      .s_axil_rvalid_o  (lite_rvalid),
      .s_axil_rready_i  (lite_rready),
      .irq_o            (irq)
  );

  // ---------------------------------------------------------------------------
  // Case settings
  // ---------------------------------------------------------------------------

  reg     [      63:0] expected_packets;
  reg     [      63:0] beat_count;
  reg     [      63:0] work_base;
  reg     [      63:0] work_size;
  reg     [      63:0] ring_base;
  reg     [      63:0] ring_size;
  reg     [      63:0] line_timeout;
  reg     [      63:0] watchdog;
  reg     [       1:0] beat_user        [0:MaxBeats-1];
  reg     [      31:0] beat_data        [0:MaxBeats-1];
  reg     [1024*8-1:0] dir;
  integer              errors;

  task read_case;
    integer fd;
    integer count;
    reg [63:0] value;
    reg [31:0] data;
    reg [1:0] user;
    begin
      fd = $fopen({dir, "/bench.txt"}, "r");
      if (fd == 0) begin
        $display("TEST FAILED: cannot open %0s/bench.txt", dir);
        $finish;
      end
      count = 0;
      count = count + $fscanf(fd, "%h", expected_packets);
      count = count + $fscanf(fd, "%h", beat_count);
      count = count + $fscanf(fd, "%h", work_base);
      count = count + $fscanf(fd, "%h", work_size);
      count = count + $fscanf(fd, "%h", ring_base);
      count = count + $fscanf(fd, "%h", ring_size);
      count = count + $fscanf(fd, "%h", line_timeout);
      count = count + $fscanf(fd, "%h", watchdog);
      $fclose(fd);
      if (count != 8) begin
        $display("TEST FAILED: %0s/bench.txt holds %0d of 8 settings", dir, count);
        $finish;
      end
      if (work_size > RingOffset * StrbW || ring_size > (MemBeats - RingOffset) * StrbW) begin
        $display("TEST FAILED: work region %0d or ring %0d bytes beyond the memory model",
                 work_size, ring_size);
        $finish;
      end

      fd = $fopen({dir, "/sensor_0.hex"}, "r");
      if (fd == 0) begin
        $display("TEST FAILED: cannot open %0s/sensor_0.hex", dir);
        $finish;
      end
      count = 0;
      while (count < MaxBeats && $fscanf(
          fd, "%h %h", user, data
      ) == 2) begin
        beat_user[count] = user;
        beat_data[count] = data;
        count = count + 1;
      end
      $fclose(fd);
      if (count != beat_count) begin
        $display("TEST FAILED: %0d sensor beats read, %0d expected", count, beat_count);
        $finish;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Control outputs known out of reset
  // ---------------------------------------------------------------------------

  reg     released;
  integer unknown;

  initial begin
    released = 1'b0;
    unknown  = 0;
  end

  always @(negedge clk) begin
    #0.1;
    if (released) begin
      if (^{s_tready, awvalid, wvalid, bready, arvalid, rready, lite_awready, lite_wready,
            lite_bvalid, lite_arready, lite_rvalid, irq} === 1'bx) begin
        if (unknown < 10)
          $display(
              "X on a control output at cycle %0d: tready %b awvalid %b wvalid %b bready %b arvalid %b rready %b lite aw %b w %b b %b ar %b r %b irq %b",
              cycle,
              s_tready,
              awvalid,
              wvalid,
              bready,
              arvalid,
              rready,
              lite_awready,
              lite_wready,
              lite_bvalid,
              lite_arready,
              lite_rvalid,
              irq
          );
        unknown = unknown + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sensor port 0 at full rate
  // ---------------------------------------------------------------------------

  reg     playing;
  reg     sensor_ready;
  integer beat_index;

  initial begin
    playing      = 1'b0;
    sensor_ready = 1'b0;
    beat_index   = 0;
    s_tvalid     = {Ports{1'b0}};
    s_tdata      = {Ports * 32{1'b0}};
    s_tuser      = {Ports * 2{1'b0}};
  end

  always @(negedge clk) begin
    if (s_tvalid[0] && sensor_ready) beat_index = beat_index + 1;
    s_tvalid[0] = playing && beat_index < beat_count;
    if (s_tvalid[0]) begin
      s_tdata[31:0] = beat_data[beat_index];
      s_tuser[1:0]  = beat_user[beat_index];
    end
    #0.1;
    sensor_ready = s_tready[0];
  end

  // ---------------------------------------------------------------------------
  // AXI4 memory, one burst at a time each way
  // ---------------------------------------------------------------------------

  reg     [DataW-1:0] mem        [0:MemBeats-1];
  integer             mem_errors;
  integer             writes;
  integer             reads;

  // beat index of a byte address, -1 outside the work region and the ring
  function integer beat_of(input [AddrW-1:0] addr);
    begin
      if (addr >= ring_base && addr < ring_base + ring_size)
        beat_of = RingOffset + (addr - ring_base) / StrbW;
      else if (addr >= work_base && addr < work_base + work_size)
        beat_of = (addr - work_base) / StrbW;
      else beat_of = -1;
    end
  endfunction

  // samples of the master's outputs, and the readies and valids driven
  reg                 aw_valid_s;
  reg     [  IdW-1:0] aw_id_s;
  reg     [AddrW-1:0] aw_addr_s;
  reg     [      7:0] aw_len_s;
  reg                 w_valid_s;
  reg     [DataW-1:0] w_data_s;
  reg     [StrbW-1:0] w_strb_s;
  reg                 w_last_s;
  reg                 b_ready_s;
  reg                 ar_valid_s;
  reg     [  IdW-1:0] ar_id_s;
  reg     [AddrW-1:0] ar_addr_s;
  reg     [      7:0] ar_len_s;
  reg                 r_ready_s;

  reg                 wr_active;
  reg     [AddrW-1:0] wr_addr;
  reg     [      7:0] wr_len;
  reg     [      8:0] wr_beat;
  reg     [  IdW-1:0] wr_id;
  reg                 b_pending;
  reg                 rd_active;
  reg     [AddrW-1:0] rd_addr;
  reg     [      7:0] rd_len;
  reg     [      8:0] rd_beat;
  reg     [  IdW-1:0] rd_id;
  integer             rd_wait;

  integer             mem_index;
  integer             byte_index;
  reg     [DataW-1:0] word;

  initial begin
    for (mem_index = 0; mem_index < MemBeats; mem_index = mem_index + 1)
    mem[mem_index] = {DataW{1'b0}};
    mem_errors = 0;
    writes     = 0;
    reads      = 0;
    wr_active  = 1'b0;
    b_pending  = 1'b0;
    rd_active  = 1'b0;
    wr_addr    = {AddrW{1'b0}};
    wr_len     = 8'd0;
    wr_beat    = 9'd0;
    wr_id      = {IdW{1'b0}};
    rd_addr    = {AddrW{1'b0}};
    rd_len     = 8'd0;
    rd_beat    = 9'd0;
    rd_id      = {IdW{1'b0}};
    rd_wait    = 0;
    awready    = 1'b0;
    wready     = 1'b0;
    bvalid     = 1'b0;
    bid        = {IdW{1'b0}};
    bresp      = 2'b00;
    arready    = 1'b0;
    rvalid     = 1'b0;
    rid        = {IdW{1'b0}};
    rdata      = {DataW{1'b0}};
    rresp      = 2'b00;
    rlast      = 1'b0;
    aw_valid_s = 1'b0;
    w_valid_s  = 1'b0;
    b_ready_s  = 1'b0;
    ar_valid_s = 1'b0;
    r_ready_s  = 1'b0;
  end

  always @(negedge clk) begin
    // handshakes of the rising edge just passed
    if (released) begin
      if (bvalid && b_ready_s) b_pending = 1'b0;
      if (wready && w_valid_s) begin
        mem_index = beat_of(wr_addr + wr_beat * StrbW);
        if (mem_index < 0) begin
          if (mem_errors < 10) $display("write outside memory at %h", wr_addr + wr_beat * StrbW);
          mem_errors = mem_errors + 1;
        end else begin
          word = mem[mem_index];
          for (byte_index = 0; byte_index < StrbW; byte_index = byte_index + 1)
          if (w_strb_s[byte_index]) word[byte_index*8+:8] = w_data_s[byte_index*8+:8];
          mem[mem_index] = word;
        end
        if (w_last_s != (wr_beat == {1'b0, wr_len})) begin
          if (mem_errors < 10) $display("WLAST %b on beat %0d of %0d", w_last_s, wr_beat, wr_len);
          mem_errors = mem_errors + 1;
        end
        wr_beat = wr_beat + 9'd1;
        if (wr_beat > {1'b0, wr_len}) begin
          wr_active = 1'b0;
          b_pending = 1'b1;
          writes = writes + 1;
        end
      end
      if (awready && aw_valid_s) begin
        wr_active = 1'b1;
        wr_addr   = aw_addr_s;
        wr_len    = aw_len_s;
        wr_beat   = 9'd0;
        wr_id     = aw_id_s;
      end
      if (rvalid && r_ready_s) begin
        rd_beat = rd_beat + 9'd1;
        if (rd_beat > {1'b0, rd_len}) begin
          rd_active = 1'b0;
          reads = reads + 1;
        end
      end
      if (arready && ar_valid_s) begin
        rd_active = 1'b1;
        rd_addr   = ar_addr_s;
        rd_len    = ar_len_s;
        rd_beat   = 9'd0;
        rd_id     = ar_id_s;
        rd_wait   = ReadLatency;
      end
    end

    // this cycle's readies and responses
    awready = released && !wr_active && !b_pending;
    wready  = wr_active;
    bvalid  = b_pending;
    bid     = wr_id;
    arready = released && !rd_active;
    if (rd_active && rd_wait > 0) rd_wait = rd_wait - 1;
    rvalid = rd_active && rd_wait == 0;
    rid    = rd_id;
    rlast  = rvalid && rd_beat == {1'b0, rd_len};
    rdata  = {DataW{1'b0}};
    rresp  = 2'b00;
    if (rvalid) begin
      mem_index = beat_of(rd_addr + rd_beat * StrbW);
      if (mem_index < 0) begin
        if (mem_errors < 10) $display("read outside memory at %h", rd_addr + rd_beat * StrbW);
        mem_errors = mem_errors + 1;
        rresp = 2'b10;
      end else rdata = mem[mem_index];
    end

    #0.1;
    aw_valid_s = awvalid === 1'b1;
    aw_id_s    = awid;
    aw_addr_s  = awaddr;
    aw_len_s   = awlen;
    w_valid_s  = wvalid === 1'b1;
    w_data_s   = wdata;
    w_strb_s   = wstrb;
    w_last_s   = wlast;
    b_ready_s  = bready === 1'b1;
    ar_valid_s = arvalid === 1'b1;
    ar_id_s    = arid;
    ar_addr_s  = araddr;
    ar_len_s   = arlen;
    r_ready_s  = rready === 1'b1;
    if (aw_valid_s && awready && awsize != 3'd5) begin
      if (mem_errors < 10) $display("AWSIZE %0d", awsize);
      mem_errors = mem_errors + 1;
    end
    if (ar_valid_s && arready && arsize != 3'd5) begin
      if (mem_errors < 10) $display("ARSIZE %0d", arsize);
      mem_errors = mem_errors + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------

  initial begin
    lite_awaddr  = 16'h0;
    lite_awvalid = 1'b0;
    lite_wdata   = 32'h0;
    lite_wvalid  = 1'b0;
    lite_bready  = 1'b0;
    lite_araddr  = 16'h0;
    lite_arvalid = 1'b0;
    lite_rready  = 1'b0;
  end

  task lite_write(input [15:0] addr, input [31:0] data);
    reg aw_done;
    reg w_done;
    reg b_done;
    begin
      @(negedge clk);
      lite_awaddr  = addr;
      lite_awvalid = 1'b1;
      lite_wdata   = data;
      lite_wvalid  = 1'b1;
      aw_done      = 1'b0;
      w_done       = 1'b0;
      while (!(aw_done && w_done)) begin
        #0.1;
        if (lite_awvalid && lite_awready === 1'b1) aw_done = 1'b1;
        if (lite_wvalid && lite_wready === 1'b1) w_done = 1'b1;
        @(negedge clk);
        if (aw_done) lite_awvalid = 1'b0;
        if (w_done) lite_wvalid = 1'b0;
      end
      lite_bready = 1'b1;
      b_done = 1'b0;
      while (!b_done) begin
        #0.1;
        b_done = lite_bvalid === 1'b1;
        if (b_done && lite_bresp !== 2'b00) begin
          $display("TEST FAILED: write of %h to %h answered %b", data, addr, lite_bresp);
          errors = errors + 1;
        end
        @(negedge clk);
      end
      lite_bready = 1'b0;
    end
  endtask

  task lite_read(input [15:0] addr, output [31:0] data);
    reg ar_done;
    reg r_done;
    begin
      @(negedge clk);
      lite_araddr  = addr;
      lite_arvalid = 1'b1;
      ar_done      = 1'b0;
      while (!ar_done) begin
        #0.1;
        ar_done = lite_arready === 1'b1;
        @(negedge clk);
      end
      lite_arvalid = 1'b0;
      lite_rready  = 1'b1;
      r_done       = 1'b0;
      data         = 32'h0;
      while (!r_done) begin
        #0.1;
        r_done = lite_rvalid === 1'b1;
        if (r_done) data = lite_rdata;
        @(negedge clk);
      end
      lite_rready = 1'b0;
    end
  endtask

  task apply_registers;
    integer fd;
    reg [15:0] addr;
    reg [31:0] data;
    begin
      fd = $fopen({dir, "/regs_0.txt"}, "r");
      if (fd == 0) begin
        $display("TEST FAILED: cannot open %0s/regs_0.txt", dir);
        $finish;
      end
      while ($fscanf(fd, "%h %h", addr, data) == 2) lite_write(addr, data);
      $fclose(fd);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  reg irq_seen;

  initial irq_seen = 1'b0;
  always @(posedge clk) if (irq === 1'b1) irq_seen = 1'b1;

  always @(posedge clk) begin
    if (released && cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d beats taken", cycle, beat_index,
               beat_count);
      $finish;
    end
  end

  integer poll;
  integer fd_ring;
  integer start_cycle;
  reg [31:0] value;
  reg [31:0] ring_write;
  reg [31:0] status;
  reg [31:0] log_status;
  reg [31:0] log_data0;
  reg [31:0] log_data1;

  initial begin
    errors = 0;
    rst_n  = 1'b1;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    read_case();
    $display("case %0s: %0d beats, %0d packets expected, watchdog at %0d cycles", dir, beat_count,
             expected_packets, watchdog);

    // rst_ni falls before the first clock edge, so that every asynchronous reset fires
    #0.2 rst_n = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    released = 1'b1;
    repeat (4) @(negedge clk);

    lite_write(RegLineTimeout, line_timeout[31:0]);
    lite_write(RegIrqEnable, 32'h0000_0101);
    apply_registers();
    status = 32'h0;
    for (poll = 0; poll < StatusPolls && status[2:0] != 3'd1; poll = poll + 1)
    lite_read(CtxStatus, status);
    if (status[2:0] != 3'd1) begin
      $display("TEST FAILED: STATUS %h after enable, expected running", status);
      errors = errors + 1;
    end

    start_cycle = cycle;
    playing = 1'b1;
    value = 32'h0;
    while (value < expected_packets) begin
      repeat (PollCycles) @(negedge clk);
      lite_read(CtxPackets, value);
    end
    lite_read(CtxRingWrite, ring_write);
    $display(
        "%0d packets after %0d cycles, %0d beats taken, RING_WRITE %0d, %0d write and %0d read bursts",
        value, cycle - start_cycle, beat_index, ring_write, writes, reads);
    if (value != expected_packets) begin
      $display("TEST FAILED: PACKETS %0d, expected %0d", value, expected_packets);
      errors = errors + 1;
    end
    lite_read(CtxLastBytes, value);
    $display("LAST_BYTES %0d", value);
    lite_read(RegErrlogStatus, log_status);
    for (poll = 0; poll < log_status[5:0] && poll < 8; poll = poll + 1) begin
      lite_read(RegErrlogData0, log_data0);
      lite_read(RegErrlogData1, log_data1);
      $display("error log: code %0d context %0d segment %0d detail %h", log_data0[31:28],
               log_data0[26:24], log_data0[23:0], log_data1);
    end

    fd_ring = $fopen({dir, "/ring.hex"}, "w");
    for (poll = 0; poll < ring_write; poll = poll + 32)
    $fdisplay(fd_ring, "%h", mem[RingOffset+poll/32]);
    $fclose(fd_ring);

    if (!irq_seen) begin
      $display("TEST FAILED: irq_o never asserted");
      errors = errors + 1;
    end
    if (unknown != 0) begin
      $display("TEST FAILED: %0d samples with an X on a control output", unknown);
      errors = errors + 1;
    end
    if (mem_errors != 0) begin
      $display("TEST FAILED: %0d memory access errors", mem_errors);
      errors = errors + 1;
    end
    if (errors == 0) $display("TEST PASSED: bench checks, ring written to ring.hex");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
