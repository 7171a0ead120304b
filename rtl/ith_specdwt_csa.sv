// Carry-save reduction of N operands to two (sum and carry), modulo 2^W, with
// levels of 3:2 full-adder compressors. Purely combinational: a level is one
// full-adder delay, so the whole tree for N <= 16 is about six of them.

module ith_specdwt_csa #(
    parameter int unsigned N = 3,
    parameter int unsigned W = 32
) (
    input  logic [N-1:0][W-1:0] in_i,
    output logic [W-1:0]        sum_o,
    output logic [W-1:0]        carry_o
);

  // operands left after lv levels
  function automatic int unsigned cnt(input int unsigned n0, input int unsigned lv);
    int unsigned n;
    n = n0;
    for (int unsigned i = 0; i < lv; i++) begin
      n = 2 * (n / 3) + (n % 3);
    end
    return n;
  endfunction

  function automatic int unsigned levels(input int unsigned n0);
    int unsigned n, l;
    n = n0;
    l = 0;
    while (n > 2) begin
      n = 2 * (n / 3) + (n % 3);
      l++;
    end
    return l;
  endfunction

  localparam int unsigned NumLv = levels(N);
  localparam int unsigned NumIn = (N < 2) ? 2 : N;

  logic [W-1:0] v[NumLv+1][NumIn]  /* verilator split_var */;

  for (genvar i = 0; i < int'(NumIn); i++) begin : g_in
    if (i < int'(N)) begin : g_op
      assign v[0][i] = in_i[i];
    end else begin : g_zero
      assign v[0][i] = '0;
    end
  end

  for (genvar lv = 0; lv < int'(NumLv); lv++) begin : g_lv
    localparam int unsigned Ni = cnt(N, lv);
    localparam int unsigned Ng = Ni / 3;
    localparam int unsigned Nr = Ni % 3;
    localparam int unsigned No = 2 * Ng + Nr;
    for (genvar g = 0; g < int'(Ng); g++) begin : g_fa
      logic [W-1:0] x, y, z;
      assign x = v[lv][3*g];
      assign y = v[lv][3*g+1];
      assign z = v[lv][3*g+2];
      assign v[lv+1][2*g] = x ^ y ^ z;
      assign v[lv+1][2*g+1] = {
        ((x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0]) | (y[W-2:0] & z[W-2:0])), 1'b0
      };
    end
    for (genvar r = 0; r < int'(Nr); r++) begin : g_pass
      assign v[lv+1][2*Ng+r] = v[lv][3*Ng+r];
    end
    for (genvar u = int'(No); u < int'(NumIn); u++) begin : g_unused
      assign v[lv+1][u] = '0;
    end
  end

  assign sum_o   = v[NumLv][0];
  assign carry_o = v[NumLv][1];

endmodule
