// Behavioural models of the asap7 fakeram macros for gate-level simulation

// An unknown enable or address makes the read word unknown, so that an X is
// never hidden by the model.

module fakeregfile_32x46 (
    input rclk,
    input wclk,
    input ren_in,
    input [4:0] raddr_in,
    output reg [45:0] rdata_out,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);
  reg [45:0] mem[0:31];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      for (bit_index = 0; bit_index < 46; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {46{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {46{1'bx}};
  end
endmodule

module fakeregfile_64x64 (
    input rclk,
    input wclk,
    input ren_in,
    input [5:0] raddr_in,
    output reg [63:0] rdata_out,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);
  reg [63:0] mem[0:63];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {64{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {64{1'bx}};
  end
endmodule

module fakeregfile_128x64 (
    input rclk,
    input wclk,
    input ren_in,
    input [6:0] raddr_in,
    output reg [63:0] rdata_out,
    input wen_in,
    input [6:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);
  reg [63:0] mem[0:127];
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) mem[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {64{1'bx}};
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {64{1'bx}};
  end
endmodule

module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output reg [63:0] rd_out
);
  reg [63:0] mem[0:127];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      mem[addr_in] <= {64{1'bx}};
      rd_out <= {64{1'bx}};
    end
  end
endmodule

module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output reg [31:0] rd_out
);
  reg [31:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      mem[addr_in] <= {32{1'bx}};
      rd_out <= {32{1'bx}};
    end
  end
endmodule

module fakeram7_256x256 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [255:0] wd_in,
    output reg [255:0] rd_out
);
  reg [255:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      mem[addr_in] <= {256{1'bx}};
      rd_out <= {256{1'bx}};
    end
  end
endmodule

module fakeram7_2048x39 (
    input clk,
    input ce_in,
    input we_in,
    input [10:0] addr_in,
    input [38:0] wd_in,
    output reg [38:0] rd_out
);
  reg [38:0] mem[0:2047];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      mem[addr_in] <= {39{1'bx}};
      rd_out <= {39{1'bx}};
    end
  end
endmodule
