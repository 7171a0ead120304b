// Distortion decrement of one lane. We sum 4 * decrement / 2^t over a chunk,
// which is a small integer for every bin kind, and scale the chunk total by
// 2^(t-2) once at the cutoff. Adds are split at 24 or 32 bits with the carry
// registered.

module ith_bpc_dist
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       group_init_i,
    input  logic       [BitplaneW-1:0] t_i,
    input  logic                       bin_valid_i,
    input  dist_kind_e                 kind_i,
    input  logic       [       UW-1:0] u_i,
    input  logic                       mark_i,
    input  logic       [   ChunkW-1:0] chunk_i,
    output logic                       busy_o,
    output logic                       out_valid_o,
    output logic       [   ChunkW-1:0] out_chunk_o,
    output logic       [    DistW-1:0] out_dist_o
);

  `include "ith_assert.svh"

  localparam int unsigned TermW = 31;
  localparam int unsigned HalfW = 24;
  localparam int unsigned SumW = 2 * HalfW;
  localparam int unsigned WideW = 80;
  localparam int unsigned DHiW = 34;
  localparam logic signed [WideW-1:0] DistMax = WideW'({1'b0, {(DistW - 1) {1'b1}}});

  // stage 1: inputs
  logic v1_q, m1_q;
  dist_kind_e kind1_q;
  logic [UW-1:0] u1_q;
  logic [BitplaneW-1:0] t1_q;
  logic [ChunkW-1:0] k1_q;

  // stage 2: operands
  logic v2_q, m2_q, zero2_q;
  dist_kind_e kind2_q;
  logic [TermW-1:0] a2_q, c2_q;
  logic [BitplaneW-1:0] t2_q;
  logic [ChunkW-1:0] k2_q;

  // stage 3: term
  logic v3_q, m3_q;
  logic signed [TermW-1:0] f3_q;
  logic [BitplaneW-1:0] t3_q;
  logic [ChunkW-1:0] k3_q;

  // stage 4: chunk sum
  logic [HalfW-1:0] sum_lo_q, sum_hi_q, hi_in_q;
  logic m4_q;
  logic [HalfW-1:0] snap_lo_q, snap_hi_q, snap_in_q;
  logic [BitplaneW-1:0] t4_q;
  logic [ChunkW-1:0] k4_q;

  // stage 5: whole chunk sum, stage 6: scaled, stages 7 and 8: running total
  logic m5_q, m6_q, m7_q, m8_q;
  logic signed [SumW-1:0] f5_q;
  logic [BitplaneW-1:0] t5_q;
  logic [ChunkW-1:0] k5_q, k6_q, k7_q, k8_q;
  logic signed [DistW-1:0] d6_q;
  logic [31:0] d7_hi_q;
  logic carry7_q;
  logic [31:0] total_lo_q, out_lo_q;
  logic signed [DHiW-1:0] total_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q    <= 1'b0;
      m1_q    <= 1'b0;
      kind1_q <= DK_NONE;
      u1_q    <= '0;
      t1_q    <= '0;
      k1_q    <= '0;
    end else begin
      v1_q <= bin_valid_i && (kind_i != DK_NONE);
      m1_q <= mark_i;
      if (bin_valid_i || mark_i) begin
        kind1_q <= kind_i;
        u1_q    <= u_i;
        t1_q    <= t_i;
        k1_q    <= chunk_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q    <= 1'b0;
      m2_q    <= 1'b0;
      zero2_q <= 1'b0;
      kind2_q <= DK_NONE;
      a2_q    <= '0;
      c2_q    <= '0;
      t2_q    <= '0;
      k2_q    <= '0;
    end else begin
      v2_q <= v1_q;
      m2_q <= m1_q;
      zero2_q <= (t1_q == '0);
      kind2_q <= kind1_q;
      t2_q <= t1_q;
      k2_q <= k1_q;
      a2_q <= (kind1_q == DK_SIG1) ? (TermW'(u1_q) << 3) + (TermW'(u1_q) << 2) : TermW'(u1_q) << 2;
      c2_q <= (kind1_q == DK_REF1) ? TermW'(1) << t1_q : TermW'(3) << t1_q;
    end
  end

  logic signed [TermW-1:0] f3_d;
  always_comb begin
    f3_d = '0;
    if (zero2_q) begin
      f3_d = (kind2_q == DK_REF1) ? TermW'(0) : TermW'(1);
    end else begin
      unique case (kind2_q)
        DK_SIG1: f3_d = c2_q + a2_q;
        DK_REF1: f3_d = a2_q - c2_q;
        DK_REF0: f3_d = c2_q - a2_q;
        default: f3_d = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
      m3_q <= 1'b0;
      f3_q <= '0;
      t3_q <= '0;
      k3_q <= '0;
    end else begin
      v3_q <= v2_q;
      m3_q <= m2_q;
      f3_q <= f3_d;
      t3_q <= t2_q;
      k3_q <= k2_q;
    end
  end

  // chunk sum with the carry between halves one stage late
  logic [SumW-1:0] term;
  logic [ HalfW:0] lo_sum;
  assign term   = v3_q ? SumW'(signed'(f3_q)) : '0;
  assign lo_sum = {1'b0, sum_lo_q} + {1'b0, term[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_lo_q  <= '0;
      sum_hi_q  <= '0;
      hi_in_q   <= '0;
      m4_q      <= 1'b0;
      snap_lo_q <= '0;
      snap_hi_q <= '0;
      snap_in_q <= '0;
      t4_q      <= '0;
      k4_q      <= '0;
    end else if (group_init_i) begin
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      hi_in_q  <= '0;
      m4_q     <= 1'b0;
    end else begin
      m4_q <= m3_q;
      if (m3_q) begin
        snap_lo_q <= sum_lo_q;
        snap_hi_q <= sum_hi_q;
        snap_in_q <= hi_in_q;
        t4_q      <= t3_q;
        k4_q      <= k3_q;
        sum_lo_q  <= '0;
        sum_hi_q  <= '0;
        hi_in_q   <= '0;
      end else begin
        sum_lo_q <= lo_sum[HalfW-1:0];
        hi_in_q  <= term[SumW-1:HalfW] + HalfW'(lo_sum[HalfW]);
        sum_hi_q <= sum_hi_q + hi_in_q;
      end
    end
  end

  // scale by 2^(t-2), exact because every term carries the factor
  logic signed [WideW-1:0] wide;
  logic signed [DistW-1:0] scaled;
  always_comb begin
    wide = WideW'(f5_q);
    if (t5_q != '0) begin
      wide = (wide <<< t5_q) >>> 2;
    end
    if (wide > DistMax) begin
      scaled = {1'b0, {(DistW - 1) {1'b1}}};
    end else if (wide < -DistMax) begin
      scaled = {1'b1, {(DistW - 1) {1'b0}}};
    end else begin
      scaled = DistW'(wide);
    end
  end

  logic [32:0] total_lo_sum;
  assign total_lo_sum = {1'b0, total_lo_q} + {1'b0, d6_q[31:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m5_q       <= 1'b0;
      m6_q       <= 1'b0;
      m7_q       <= 1'b0;
      m8_q       <= 1'b0;
      f5_q       <= '0;
      t5_q       <= '0;
      k5_q       <= '0;
      k6_q       <= '0;
      k7_q       <= '0;
      k8_q       <= '0;
      d6_q       <= '0;
      d7_hi_q    <= '0;
      carry7_q   <= 1'b0;
      total_lo_q <= '0;
      total_hi_q <= '0;
      out_lo_q   <= '0;
    end else if (group_init_i) begin
      m5_q       <= 1'b0;
      m6_q       <= 1'b0;
      m7_q       <= 1'b0;
      m8_q       <= 1'b0;
      total_lo_q <= '0;
      total_hi_q <= '0;
    end else begin
      m5_q <= m4_q;
      m6_q <= m5_q;
      m7_q <= m6_q;
      m8_q <= m7_q;
      if (m4_q) begin
        f5_q <= signed'({snap_hi_q + snap_in_q, snap_lo_q});
        t5_q <= t4_q;
        k5_q <= k4_q;
      end
      if (m5_q) begin
        d6_q <= scaled;
        k6_q <= k5_q;
      end
      if (m6_q) begin
        total_lo_q <= total_lo_sum[31:0];
        carry7_q   <= total_lo_sum[32];
        d7_hi_q    <= d6_q[DistW-1:32];
        k7_q       <= k6_q;
      end
      // the low half moves on with the next cutoff, so the one that goes
      // out with the high half is kept
      if (m7_q) begin
        total_hi_q <= total_hi_q + DHiW'(signed'(d7_hi_q)) + DHiW'(carry7_q);
        out_lo_q   <= total_lo_q;
        k8_q       <= k7_q;
      end
    end
  end

  // saturate the running total to 64 bits
  always_comb begin
    if (total_hi_q < 0) begin
      out_dist_o = '0;
    end else if (total_hi_q[DHiW-1:32] != '0) begin
      out_dist_o = '1;
    end else begin
      out_dist_o = {total_hi_q[31:0], out_lo_q};
    end
  end
  assign out_valid_o = m8_q;
  assign out_chunk_o = k8_q;
  assign busy_o = m1_q || m2_q || m3_q || m4_q || m5_q || m6_q || m7_q || m8_q;

  `ITH_ASSERT(no_bin_with_mark, mark_i |-> !bin_valid_i)
  `ITH_ASSERT(total_not_negative, m8_q |-> total_hi_q >= 0)

endmodule
