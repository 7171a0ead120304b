// AXI4-Lite register port driver

module tb_top_axil (
    input  logic        clk_i,
    output logic [15:0] awaddr_o,
    output logic [ 2:0] awprot_o,
    output logic        awvalid_o,
    input  logic        awready_i,
    output logic [31:0] wdata_o,
    output logic [ 3:0] wstrb_o,
    output logic        wvalid_o,
    input  logic        wready_i,
    input  logic [ 1:0] bresp_i,
    input  logic        bvalid_i,
    output logic        bready_o,
    output logic [15:0] araddr_o,
    output logic [ 2:0] arprot_o,
    output logic        arvalid_o,
    input  logic        arready_i,
    input  logic [31:0] rdata_i,
    input  logic [ 1:0] rresp_i,
    input  logic        rvalid_i,
    output logic        rready_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Timeout = 1000;

  bit lock = 1'b0;
  int unsigned errors = 0;
  int unsigned accesses = 0;

  initial begin
    awaddr_o  = '0;
    awprot_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arprot_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  function automatic void fail(string what);
    errors++;
    $display("TEST FAILED: register port: %s", what);
  endfunction

  // one process at a time on the port; the check and the set take no time
  int unsigned waiting = 0;

  task automatic acquire();
    waiting++;
    while (lock) @(negedge clk_i);
    lock = 1'b1;
    waiting--;
  endtask

  function automatic void release_port();
    lock = 1'b0;
  endfunction

  // Every handshake is driven at the falling edge and its ready sampled there, after
  // the DUT's combinational paths have settled.
  task automatic write_raw(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp);
    bit aw_done, w_done;
    int unsigned waited;
    @(negedge clk_i);
    awaddr_o  = addr;
    awvalid_o = 1'b1;
    wdata_o   = data;
    wstrb_o   = 4'hF;
    wvalid_o  = 1'b1;
    aw_done   = 1'b0;
    w_done    = 1'b0;
    waited    = 0;
    while (!(aw_done && w_done)) begin
      #10ps;
      if (awready_i && awvalid_o) aw_done = 1'b1;
      if (wready_i && wvalid_o) w_done = 1'b1;
      @(negedge clk_i);
      if (aw_done) awvalid_o = 1'b0;
      if (w_done) wvalid_o = 1'b0;
      if (++waited > Timeout) begin
        fail($sformatf("write %h: no AWREADY or WREADY", addr));
        awvalid_o = 1'b0;
        wvalid_o = 1'b0;
        resp = 2'bxx;
        return;
      end
    end
    bready_o = 1'b1;
    #10ps;
    waited = 0;
    while (!bvalid_i) begin
      @(negedge clk_i);
      #10ps;
      if (++waited > Timeout) begin
        fail($sformatf("write %h: no BVALID", addr));
        bready_o = 1'b0;
        resp = 2'bxx;
        return;
      end
    end
    resp = bresp_i;
    @(negedge clk_i);
    bready_o = 1'b0;
    accesses++;
  endtask

  task automatic read_raw(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned waited;
    @(negedge clk_i);
    araddr_o  = addr;
    arvalid_o = 1'b1;
    #10ps;
    waited = 0;
    while (!arready_i) begin
      @(negedge clk_i);
      #10ps;
      if (++waited > Timeout) begin
        fail($sformatf("read %h: no ARREADY", addr));
        arvalid_o = 1'b0;
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end
    @(negedge clk_i);
    arvalid_o = 1'b0;
    rready_o  = 1'b1;
    #10ps;
    waited = 0;
    while (!rvalid_i) begin
      @(negedge clk_i);
      #10ps;
      if (++waited > Timeout) begin
        fail($sformatf("read %h: no RVALID", addr));
        rready_o = 1'b0;
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end
    data = rdata_i;
    resp = rresp_i;
    @(negedge clk_i);
    rready_o = 1'b0;
    accesses++;
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, logic [1:0] expect_resp = 2'b00);
    logic [1:0] resp;
    acquire();
    write_raw(addr, data, resp);
    release_port();
    if (resp !== expect_resp)
      fail($sformatf("write %h = %h: response %0d, expected %0d", addr, data, resp, expect_resp));
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    acquire();
    read_raw(addr, data, resp);
    release_port();
    if (resp !== 2'b00) fail($sformatf("read %h: response %0d", addr, resp));
  endtask

  task automatic expect_value(logic [15:0] addr, logic [31:0] value,
                              logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("read %h = %h, expected %h under mask %h", addr, data, value, mask));
  endtask

  // Read and write presented in the same cycle from the current falling edge on;
  // reports the cycles each waited for its address handshake.
  task automatic read_and_write(input logic [15:0] read_addr, output logic [31:0] data,
                                input logic [15:0] write_addr, input logic [31:0] value,
                                output int read_waited, output int write_waited);
    bit ar_done, aw_done, w_done, r_done, b_done;
    int unsigned cycles;
    acquire();
    araddr_o  = read_addr;
    arvalid_o = 1'b1;
    awaddr_o  = write_addr;
    awvalid_o = 1'b1;
    wdata_o   = value;
    wstrb_o   = 4'hF;
    wvalid_o  = 1'b1;
    rready_o  = 1'b1;
    bready_o  = 1'b1;
    {ar_done, aw_done, w_done, r_done, b_done} = '0;
    read_waited = -1;
    write_waited = -1;
    data = 'x;
    cycles = 0;
    while (!(r_done && b_done) && cycles < Timeout) begin
      #10ps;
      if (arvalid_o && arready_i) begin
        ar_done = 1'b1;
        read_waited = cycles;
      end
      if (awvalid_o && awready_i) begin
        aw_done = 1'b1;
        write_waited = cycles;
      end
      if (wvalid_o && wready_i) w_done = 1'b1;
      if (rvalid_i && rready_o) begin
        r_done = 1'b1;
        data = rdata_i;
      end
      if (bvalid_i && bready_o) b_done = 1'b1;
      @(negedge clk_i);
      if (ar_done) arvalid_o = 1'b0;
      if (aw_done) awvalid_o = 1'b0;
      if (w_done) wvalid_o = 1'b0;
      if (r_done) rready_o = 1'b0;
      if (b_done) bready_o = 1'b0;
      cycles++;
    end
    {arvalid_o, awvalid_o, wvalid_o, rready_o, bready_o} = '0;
    release_port();
    if (!(r_done && b_done)) fail("read and write in one cycle: no response");
  endtask

endmodule
