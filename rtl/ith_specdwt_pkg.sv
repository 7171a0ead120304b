// Types, constants and size arithmetic of the spectral transform

package ith_specdwt_pkg;

  import ith_pkg::*;

  // 9/7 lifting factors, 16 fraction bits
  localparam int Alpha = -103949;
  localparam int Beta = -3472;
  localparam int Gamma = 57862;
  localparam int Delta = 29066;
  localparam int ZetaL = 75340;
  localparam int ZetaH = 57007;
  // The reversible 5/3 steps are the same step(c, a, b) = (c (a + b) + 32768) >> 16
  // with c = -32768 (predict, gives -((a + b) >> 1)), c = 16384 (update, gives
  // (a + b + 2) >> 2), c = 0 for the two steps 9/7 adds, and 65536 for the
  // scaling (identity).
  localparam int P53 = -32768;
  localparam int U53 = 16384;
  localparam int S53 = 65536;

  localparam int unsigned NumFifos = MaxLs + 1;  // 0: final low band, l: H_l
  localparam int unsigned SizeW = BandCntW;  // 0 to 256

  // One token of a level engine: a pair of neighbouring samples of one signal
  // (even position e, odd position o), or a pair that only passes the level.
  // Its valid bit travels beside it.
  typedef struct packed {
    filter_e          filter;
    logic [LsW-1:0]   rem;     // levels still to apply, this one included
    logic             first;   // first pair of the signal
    logic             last;    // last pair of the signal
    logic             has_o;   // odd sample present (not on the last pair of an odd signal)
    logic [WordW-1:0] o;
    logic [WordW-1:0] e;
  } sd_tok_t;

  // Geometry of one pixel, derived from geom_t: the effective level count, the
  // words each store receives (index 0 the final low band, l the band H_l) and
  // the band sizes in Mallat order (L_Ls, H_Ls, ..., H_1).
  typedef struct packed {
    logic [LsW-1:0]                 ls;
    logic [NumFifos-1:0][SizeW-1:0] need;
    logic [NumFifos-1:0][SizeW-1:0] msz;
  } sd_geo_t;

  // floor(log2 nb) for nb in 1..256
  function automatic logic [3:0] flog2(input logic [SizeW-1:0] nb);
    flog2 = '0;
    for (int i = 0; i < int'(SizeW); i++) begin
      if (nb[i]) flog2 = 4'(i);
    end
  endfunction

  // Levels are clamped to the legal range (Ls <= 5 and Ls <= floor(log2 NB)), so
  // that an illegal register value cannot apply a level to a one-sample signal.
  // Only nb_m1 and ls of the geometry matter to the spectral transform.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sd_geo_t geo_of(input geom_t g);
    logic [SizeW-1:0] nb;
    logic [3:0] lmax;
    logic [LsW-1:0] ls;
    logic [MaxLs:0][SizeW-1:0] n;  // n[l]: low band length after l levels
    logic [MaxLs:0][SizeW-1:0] h;  // h[l]: H_l length (h[0] unused)
    sd_geo_t r;
    nb   = SizeW'(g.nb_m1) + SizeW'(1);
    lmax = flog2(nb);
    ls   = g.ls;
    if (ls > LsW'(MaxLs)) ls = LsW'(MaxLs);
    if (4'(ls) > lmax) ls = LsW'(lmax);
    for (int l = 0; l <= int'(MaxLs); l++) begin
      n[l] = SizeW'(({1'b0, nb} + 10'((1 << l) - 1)) >> l);
    end
    h[0] = '0;
    for (int l = 1; l <= int'(MaxLs); l++) begin
      h[l] = n[l-1] - n[l];
    end
    r.ls = ls;
    r.need[0] = n[ls];
    for (int l = 1; l <= int'(MaxLs); l++) begin
      r.need[l] = (LsW'(l) <= ls) ? h[l] : '0;
    end
    r.msz[0] = n[ls];
    for (int i = 1; i <= int'(MaxLs); i++) begin
      r.msz[i] = '0;
      if (LsW'(i) <= ls) r.msz[i] = h[ls+LsW'(1)-LsW'(i)];
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Level shift of one sample: s - 32768, and 5 fraction bits for the 9/7 filter
  function automatic logic [WordW-1:0] level_shift(input logic [SampleW-1:0] s, input filter_e f);
    logic [WordW-1:0] x;
    x = {{(WordW - SampleW + 1) {~s[SampleW-1]}}, s[SampleW-2:0]};
    return (f == FILTER_97) ? (x << FracW) : x;
  endfunction

endpackage
