// One-read one-write RAM for ASAP7 synthesis. Arrays over 4,096 bits
// (ITH_MAX_FLOP_BITS when defined) are tiled from the platform's fakeregfile
// macros, using the macro shape that covers the array in the least area, and
// smaller arrays are left to flops. The read latency is one cycle as in the
// simulation model, but a read of the address being written in the same cycle
// follows the macro, not the model.

module ith_ram_1r1w #(
    parameter  int unsigned Depth = 1024,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // The gate-level run lowers the limit, so that its small arrays become
  // macros and stay out of the flops that Yosys and Icarus must handle.
`ifdef ITH_MAX_FLOP_BITS
  localparam int unsigned MaxFlopBits = `ITH_MAX_FLOP_BITS;
`else
  localparam int unsigned MaxFlopBits = 4096;
`endif

  // fakeregfile shapes, footprint in 0.01 um2 from the LEF
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam int unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam int unsigned ShapeArea[NumShapes] = '{10214, 23408, 28090};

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
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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

    logic [RowW+MacroAddrW-1:0] waddr_wide;
    logic [RowW+MacroAddrW-1:0] raddr_wide;
    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_row [Rows];
    logic [        RowW-1:0] read_row_q;

    assign waddr_wide = (RowW + MacroAddrW)'(waddr_i);
    assign raddr_wide = (RowW + MacroAddrW)'(raddr_i);
    assign wdata_wide = (Cols * MacroWidth)'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (waddr_wide[MacroAddrW+:RowW] == RowW'(row));
      assign row_re = re_i && (raddr_wide[MacroAddrW+:RowW] == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Shape == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_wide[MacroAddrW-1:0]),
              .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth]),
              .wen_in   (row_we),
              .waddr_in (waddr_wide[MacroAddrW-1:0]),
              .wdata_in (wdata_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Shape == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_wide[MacroAddrW-1:0]),
              .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth]),
              .wen_in   (row_we),
              .waddr_in (waddr_wide[MacroAddrW-1:0]),
              .wdata_in (wdata_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_wide[MacroAddrW-1:0]),
              .rdata_out(rdata_row[row][col*MacroWidth+:MacroWidth]),
              .wen_in   (row_we),
              .waddr_in (waddr_wide[MacroAddrW-1:0]),
              .wdata_in (wdata_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // read row select, held like the read data
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= raddr_wide[MacroAddrW+:RowW];
      end
    end

    assign rdata_o = rdata_row[read_row_q][Width-1:0];

  end

endmodule
