// Synthesis RAM wrappers against a plain array, with the macro models of fakeram.v

module ith_ram_check #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 8,
    parameter bit          OnePort = 1'b1,
    parameter int unsigned Ops = 3000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned reads_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic             req;
  logic             we;
  logic             re;
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  if (OnePort) begin : g_1p
    ith_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i,
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end else begin : g_1r1w
    ith_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i,
        .we_i   (we),
        .waddr_i(addr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end

  logic [Width-1:0] expected_mem[Depth];
  logic             written[Depth];
  logic [Width-1:0] expected;
  logic             check;

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    reads_o = 0;
    check = 1'b0;
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    raddr = '0;
    wdata = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      written[index] = 1'b0;
    end

    for (int unsigned op = 0; op < Ops; op++) begin
      @(negedge clk_i);

      // result of the read one clock ago
      if (check) begin
        reads_o++;
        if (rdata !== expected) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("%0d x %0d %s: read %h, expected %h", Depth, Width,
                     OnePort ? "1p" : "1r1w", rdata, expected);
          end
        end
      end
      check = 1'b0;

      // next operation, reads of unwritten words and of the word being written unchecked
      addr = AddrW'($urandom_range(Depth - 1));
      raddr = AddrW'($urandom_range(Depth - 1));
      for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
        wdata[bit_index] = 1'($urandom);
      end
      if (OnePort) begin
        req = $urandom_range(3) != 0;
        we = 1'($urandom);
        if (req && !we && written[addr]) begin
          expected = expected_mem[addr];
          check = 1'b1;
        end
      end else begin
        we = 1'($urandom);
        re = $urandom_range(3) != 0;
        if (re && written[raddr] && !(we && addr == raddr)) begin
          expected = expected_mem[raddr];
          check = 1'b1;
        end
      end
      if (we && (req || !OnePort)) begin
        expected_mem[addr] = wdata;
        written[addr] = 1'b1;
      end
    end

    @(negedge clk_i);
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    done_o = 1'b1;
  end

endmodule

module tb_ram_tiling;

  // one-port sizes then one-read one-write sizes, for a flop limit of 64 bits
  localparam int unsigned Num1p = 8;
  localparam int unsigned Depth1p[Num1p] = '{2, 8, 2, 24, 300, 16, 130, 3000};
  localparam int unsigned Width1p[Num1p] = '{1, 8, 40, 5, 20, 256, 70, 5};
  localparam int unsigned Num2p = 9;
  localparam int unsigned Depth2p[Num2p] = '{2, 3, 4, 16, 8, 40, 100, 24, 200};
  localparam int unsigned Width2p[Num2p] = '{1, 5, 20, 46, 47, 10, 100, 300, 64};
  localparam int unsigned NumChecks = Num1p + Num2p;

  logic clk;
  logic done[NumChecks];
  int unsigned errors[NumChecks];
  int unsigned reads[NumChecks];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar index = 0; index < Num1p; index++) begin : g_1p
    ith_ram_check #(
        .Depth  (Depth1p[index]),
        .Width  (Width1p[index]),
        .OnePort(1'b1)
    ) u_check (
        .clk_i   (clk),
        .done_o  (done[index]),
        .errors_o(errors[index]),
        .reads_o (reads[index])
    );
  end

  for (genvar index = 0; index < Num2p; index++) begin : g_1r1w
    ith_ram_check #(
        .Depth  (Depth2p[index]),
        .Width  (Width2p[index]),
        .OnePort(1'b0)
    ) u_check (
        .clk_i   (clk),
        .done_o  (done[Num1p+index]),
        .errors_o(errors[Num1p+index]),
        .reads_o (reads[Num1p+index])
    );
  end

  initial begin
    int unsigned total_errors;
    int unsigned total_reads;
    bit all_done;

    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int index = 0; index < NumChecks; index++) begin
        all_done &= done[index];
      end
    end

    total_errors = 0;
    total_reads = 0;
    for (int index = 0; index < NumChecks; index++) begin
      total_errors += errors[index];
      total_reads += reads[index];
    end
    if (total_errors == 0 && total_reads > NumChecks * 500) begin
      $display("PASS %0d sizes, %0d reads checked", NumChecks, total_reads);
    end else begin
      $display("FAIL %0d of %0d reads differ", total_errors, total_reads);
    end
    $finish;
  end

endmodule
