// One-port RAM for ASAP7 synthesis. Arrays over 4,096 bits (ITH_MAX_FLOP_BITS
// when defined) are tiled from the platform's one-port fakeram macros (no write
// mask), using the macro shape that covers the array in the least area, and
// smaller arrays are left to flops. The read latency is one cycle as in the
// simulation model.

module ith_ram_1p #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // The gate-level run lowers the limit, so that its small arrays become
  // macros and stay out of the flops that Yosys and Icarus must handle.
`ifdef ITH_MAX_FLOP_BITS
  localparam int unsigned MaxFlopBits = `ITH_MAX_FLOP_BITS;
`else
  localparam int unsigned MaxFlopBits = 4096;
`endif

  // fakeram7 shapes, footprint in 0.01 um2 from the LEF
  localparam int unsigned NumShapes = 4;
  localparam int unsigned ShapeDepth[NumShapes] = '{128, 256, 256, 2048};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 32, 256, 39};
  localparam int unsigned ShapeArea[NumShapes] = '{36115, 35112, 279300, 338698};

  function automatic int unsigned tiled_area(int unsigned shape);
    int unsigned rows = (Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape];
    int unsigned cols = (Width + ShapeWidth[shape] - 1) / ShapeWidth[shape];
    return rows * cols * ShapeArea[shape];
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      if (tiled_area(shape) < tiled_area(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  if (Depth * Width <= MaxFlopBits) begin : g_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned Shape = best_shape();
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [RowW+MacroAddrW-1:0] addr_wide;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_row [Rows];
    logic [        RowW-1:0] read_row_q;

    assign addr_wide  = (RowW + MacroAddrW)'(addr_i);
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_req;

      assign row_req = req_i && (addr_wide[MacroAddrW+:RowW] == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Shape == 0) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(addr_wide[MacroAddrW-1:0]),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(addr_wide[MacroAddrW-1:0]),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 2) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(addr_wide[MacroAddrW-1:0]),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_req),
              .we_in  (we_i),
              .addr_in(addr_wide[MacroAddrW-1:0]),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // read row select, held like the read data
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= addr_wide[MacroAddrW+:RowW];
      end
    end

    assign rdata_o = rdata_row[read_row_q][Width-1:0];

  end

endmodule
