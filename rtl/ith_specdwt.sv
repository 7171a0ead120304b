// Spectral transform of every pixel, streamed at one beat (two samples) a cycle
// in and out for any band and level count. A pixel is admitted only when every
// coefficient store can hold it, then five level engines in a chain each lift
// one pair a cycle, writing their high band to a store and passing the low band
// on. A reader walks the pixels in order and reads each in Mallat order once its
// final low band is complete.

module ith_specdwt
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input geom_t [NumCtx-1:0] geom_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input smp_beat_t in_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output coef_beat_t out_o
);

  import ith_specdwt_pkg::*;

  `include "ith_assert.svh"

  // Store sizes in words. A pixel holds its room from admission until it is read
  // out, about 2 x 128 + 75 cycles at NB = 256, so three pixels of 128 cycles
  // overlap at one beat a cycle: store 0 takes three pixels of 256 words (Ls = 0),
  // store l three of 256 >> l words, each rounded up to a power of two.
  function automatic int unsigned store_depth(input int unsigned j);
    case (j)
      0: return 1024;
      1: return 512;
      2: return 256;
      3: return 128;
      default: return 64;
    endcase
  endfunction

  localparam int unsigned DescDepth = 256;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned FreeW = 11;
  localparam int unsigned ReadyW = 9;
  localparam int unsigned BeatW = 7;

  `ITH_ASSERT_INIT(num_ctx_range, NumCtx >= 1 && NumCtx <= MaxCtx)

  // status outputs of the primitives that this unit does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] in_cnt_unused;
  logic [$clog2(DescDepth+3)-1:0] desc_cnt_unused;
  logic out_in_ready_unused;  // the read credit keeps the output FIFO from filling
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Geometry of each context
  // ---------------------------------------------------------------------------

  sd_geo_t [NumCtx-1:0] geo_q;

  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_geo
    always_ff @(posedge clk_i) begin
      geo_q[c] <= geo_of(geom_i[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Input buffer and admission
  // ---------------------------------------------------------------------------

  typedef struct packed {
    smp_beat_t beat;
    sd_geo_t   geo;
  } in_ent_t;

  typedef struct packed {
    logic                           marker;
    logic [CtxW-1:0]                ctx;
    logic [SlotW-1:0]               slot;
    filter_e                        filter;
    logic [LineW-1:0]               line;
    logic [ColW-1:0]                col;
    logic [BandW-1:0]               band;
    logic                           two;
    logic                           pix_last;
    logic [LsW-1:0]                 ls;
    logic [NumFifos-1:0][SizeW-1:0] msz;
  } desc_t;

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  logic [CtxIdxW-1:0] in_ctx;
  in_ent_t in_ent, hd;
  logic hd_v, hd_pop;

  assign in_ctx = (32'(in_i.ctx) < NumCtx) ? CtxIdxW'(in_i.ctx) : '0;
  assign in_ent.beat = in_i;
  assign in_ent.geo = geo_q[in_ctx];

  // no transfer is taken while rst_ni is asserted, nor in the first cycle after
  logic live_q, in_fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign in_ready_o = in_fifo_ready && live_q;

  ith_fifo #(
      .Width($bits(in_ent_t)),
      .Depth(2)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i && live_q),
      .in_ready_o (in_fifo_ready),
      .in_data_i  (in_ent),
      .out_valid_o(hd_v),
      .out_ready_i(hd_pop),
      .out_data_o (hd),
      .count_o    (in_cnt_unused)
  );

  logic in_pix_q;
  logic is_marker, fits, desc_ready, desc_push, pix_start;
  logic [NumFifos-1:0][FreeW-1:0] free_q;
  logic [NumFifos-1:0][1:0] rd_n, rd_n_q;
  desc_t desc_in;

  assign is_marker = hd.beat.seg_end;

  logic [NumFifos-1:0][FreeW-1:0] free_back;
  for (genvar j = 0; j < int'(NumFifos); j++) begin : g_free
    assign free_back[j] = free_q[j] + FreeW'(rd_n_q[j]);
  end

  always_comb begin
    fits = 1'b1;
    for (int j = 0; j < int'(NumFifos); j++) begin
      if (free_q[j] < FreeW'(hd.geo.need[j])) fits = 1'b0;
    end
  end

  always_comb begin
    hd_pop = 1'b0;
    if (hd_v) begin
      if (is_marker) hd_pop = desc_ready;
      else if (in_pix_q) hd_pop = 1'b1;
      else hd_pop = desc_ready && fits;
    end
  end

  assign pix_start = hd_pop && !is_marker && !in_pix_q;
  assign desc_push = hd_pop && (is_marker || !in_pix_q);

  always_comb begin
    desc_in.marker = is_marker;
    desc_in.ctx = hd.beat.ctx;
    desc_in.slot = hd.beat.slot;
    desc_in.filter = hd.beat.filter;
    desc_in.line = hd.beat.line;
    desc_in.col = hd.beat.col;
    desc_in.band = hd.beat.band;
    desc_in.two = hd.beat.two;
    desc_in.pix_last = hd.beat.pix_last;
    desc_in.ls = hd.geo.ls;
    desc_in.msz = hd.geo.msz;
  end

  // token into the first engine
  logic tok_v;
  sd_tok_t tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pix_q <= 1'b0;
      tok_v <= 1'b0;
      for (int j = 0; j < int'(NumFifos); j++) free_q[j] <= FreeW'(store_depth(j));
      rd_n_q <= '0;
    end else begin
      tok_v <= hd_pop && !is_marker;
      if (hd_pop && !is_marker) in_pix_q <= !hd.beat.pix_last;
      // words read out return one cycle late, which only delays their reuse
      rd_n_q <= rd_n;
      for (int j = 0; j < int'(NumFifos); j++) begin
        free_q[j] <= pix_start ? free_back[j] - FreeW'(hd.geo.need[j]) : free_back[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tok_q.filter <= hd.beat.filter;
    tok_q.rem <= hd.geo.ls;
    tok_q.first <= !in_pix_q;
    tok_q.last <= hd.beat.pix_last;
    tok_q.has_o <= hd.beat.two;
    tok_q.o <= level_shift(hd.beat.smp1, hd.beat.filter);
    tok_q.e <= level_shift(hd.beat.smp0, hd.beat.filter);
  end

  // ---------------------------------------------------------------------------
  // Level engines
  // ---------------------------------------------------------------------------

  logic [MaxLs:0] eng_v;
  sd_tok_t eng_tok[MaxLs+1];
  logic [MaxLs:1] h_v;
  logic [WordW-1:0] h_w[MaxLs+1];

  assign eng_v[0] = tok_v;
  assign eng_tok[0] = tok_q;
  assign h_w[0] = '0;

  for (genvar l = 1; l <= int'(MaxLs); l++) begin : g_level
    ith_specdwt_level u_level (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (eng_v[l-1]),
        .in_i       (eng_tok[l-1]),
        .h_valid_o  (h_v[l]),
        .h_o        (h_w[l]),
        .out_valid_o(eng_v[l]),
        .out_o      (eng_tok[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Coefficient stores
  // ---------------------------------------------------------------------------

  logic [NumFifos-1:0] st_we0, st_we1;
  logic [WordW-1:0] st_wd0[NumFifos], st_wd1[NumFifos];
  logic [WordW-1:0] st_rw0[NumFifos], st_rw1[NumFifos];
  logic pix_done;

  // the final low band comes out of the last engine, whatever Ls is
  assign st_we0[0] = eng_v[MaxLs];
  assign st_we1[0] = eng_v[MaxLs] && eng_tok[MaxLs].has_o;
  assign st_wd0[0] = eng_tok[MaxLs].e;
  assign st_wd1[0] = eng_tok[MaxLs].o;
  assign pix_done  = eng_v[MaxLs] && eng_tok[MaxLs].last;

  for (genvar j = 1; j < int'(NumFifos); j++) begin : g_hwr
    assign st_we0[j] = h_v[j];
    assign st_we1[j] = 1'b0;
    assign st_wd0[j] = h_w[j];
    assign st_wd1[j] = '0;
  end

  for (genvar j = 0; j < int'(NumFifos); j++) begin : g_store
    ith_specdwt_store #(
        .Depth(store_depth(j))
    ) u_store (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .we0_i   (st_we0[j]),
        .we1_i   (st_we1[j]),
        .wdata0_i(st_wd0[j]),
        .wdata1_i(st_wd1[j]),
        .rd_n_i  (rd_n[j]),
        .rd_w0_o (st_rw0[j]),
        .rd_w1_o (st_rw1[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------

  desc_t d;
  logic d_v, d_pop;

  ith_fifo_ram #(
      .Width($bits(desc_t)),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (desc_push),
      .in_ready_o (desc_ready),
      .in_data_i  (desc_in),
      .out_valid_o(d_v),
      .out_ready_i(d_pop),
      .out_data_o (d),
      .count_o    (desc_cnt_unused)
  );

  // ---------------------------------------------------------------------------
  // Reader
  // ---------------------------------------------------------------------------

  logic fresh_q;
  logic [2:0] pos_q;
  logic [SizeW-1:0] rem_q;
  logic [BeatW-1:0] beat_q;
  logic [ReadyW-1:0] ready_q;

  logic [$clog2(OutDepth+1)-1:0] out_cnt;
  logic s1_v;
  logic credit, go_pix, go_mark;

  logic [2:0] pos, pos_n;
  logic [SizeW-1:0] remw, rem_n, sz1, sz2, sz1_m1;
  logic [BeatW-1:0] beat;
  logic has_next, has_next2, pair_same, pair_next, pix_end;
  logic [2:0] f0, f1;
  logic [7:0][SizeW-1:0] msz8;

  assign credit  = (32'(out_cnt) + 32'(s1_v)) < OutDepth;
  assign go_pix  = d_v && !d.marker && credit && (!fresh_q || (ready_q != '0));
  assign go_mark = d_v && d.marker && credit;

  always_comb begin
    msz8 = '0;
    for (int i = 0; i < int'(NumFifos); i++) msz8[i] = d.msz[i];
  end

  // store of Mallat band p: 0 for L_Ls, Ls + 1 - p for H_(Ls+1-p)
  function automatic logic [2:0] store_of(input logic [2:0] p, input logic [LsW-1:0] ls);
    return (p == 3'd0) ? 3'd0 : 3'(ls) + 3'd1 - p;
  endfunction

  always_comb begin
    pos = fresh_q ? 3'd0 : pos_q;
    remw = fresh_q ? d.msz[0] : rem_q;
    beat = fresh_q ? '0 : beat_q;
    has_next = pos < 3'(d.ls);
    has_next2 = (pos + 3'd1) < 3'(d.ls);
    sz1 = msz8[pos+3'd1];
    sz2 = msz8[pos+3'd2];
    sz1_m1 = sz1 - SizeW'(1);
    f0 = store_of(pos, d.ls);
    f1 = store_of(pos + 3'd1, d.ls);
    pair_same = remw >= SizeW'(2);
    pair_next = (remw == SizeW'(1)) && has_next;
    pos_n = pos;
    rem_n = remw - SizeW'(2);
    pix_end = 1'b0;
    if (remw > SizeW'(2)) begin
      pos_n = pos;
      rem_n = remw - SizeW'(2);
    end else if (remw == SizeW'(2)) begin
      pix_end = !has_next;
      pos_n   = pos + 3'd1;
      rem_n   = sz1;
    end else if (!has_next) begin
      pix_end = 1'b1;
    end else if (sz1_m1 != '0) begin
      pos_n = pos + 3'd1;
      rem_n = sz1_m1;
    end else begin
      pix_end = !has_next2;
      pos_n   = pos + 3'd2;
      rem_n   = sz2;
    end
  end

  always_comb begin
    for (int j = 0; j < int'(NumFifos); j++) begin
      rd_n[j] = 2'd0;
      if (go_pix) begin
        if (f0 == 3'(j)) rd_n[j] = pair_same ? 2'd2 : 2'd1;
        if (pair_next && (f1 == 3'(j))) rd_n[j] = 2'd1;
      end
    end
  end

  assign d_pop = go_mark || (go_pix && pix_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      pos_q   <= '0;
      rem_q   <= '0;
      beat_q  <= '0;
      ready_q <= '0;
    end else begin
      if (go_pix) begin
        fresh_q <= pix_end;
        pos_q   <= pos_n;
        rem_q   <= rem_n;
        beat_q  <= beat + BeatW'(1);
      end
      ready_q <= ready_q + ReadyW'(pix_done) - ReadyW'(go_pix && fresh_q);
    end
  end

  // read data stage
  typedef struct packed {
    logic       marker;
    logic [2:0] f0;
    logic [2:0] f1;
    logic       same;
    logic       next;
    coef_beat_t beat;
  } s1_t;

  s1_t s1_q;
  coef_beat_t out_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_v <= 1'b0;
    end else begin
      s1_v <= go_pix || go_mark;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q.marker <= d.marker;
    s1_q.f0 <= f0;
    s1_q.f1 <= f1;
    s1_q.same <= pair_same;
    s1_q.next <= pair_next;
    s1_q.beat.ctx <= d.ctx;
    s1_q.beat.slot <= d.slot;
    s1_q.beat.filter <= d.filter;
    s1_q.beat.seg_end <= d.marker;
    s1_q.beat.line <= d.line;
    s1_q.beat.col <= d.col;
    s1_q.beat.band <= d.marker ? d.band : {beat, 1'b0};
    s1_q.beat.two <= d.marker ? d.two : (pair_same || pair_next);
    s1_q.beat.pix_last <= d.marker ? d.pix_last : pix_end;
    s1_q.beat.coef1 <= '0;
    s1_q.beat.coef0 <= '0;
  end

  always_comb begin
    out_beat = s1_q.beat;
    if (!s1_q.marker) begin
      out_beat.coef0 = st_rw0[s1_q.f0];
      if (s1_q.same) out_beat.coef1 = st_rw1[s1_q.f0];
      else if (s1_q.next) out_beat.coef1 = st_rw0[s1_q.f1];
    end
  end

  ith_fifo #(
      .Width($bits(coef_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_v),
      .in_ready_o (out_in_ready_unused),
      .in_data_i  (out_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_cnt)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(ctx_in_range, in_valid_i |-> (32'(in_i.ctx) < NumCtx))
  `ITH_ASSERT(marker_between_pixels, hd_v && is_marker |-> !in_pix_q)
  `ITH_ASSERT(ready_no_overflow, pix_done |-> (ready_q != '1))
  `ITH_ASSERT_HANDSHAKE(out_hs, out_valid_o, out_ready_i, out_o)

`ifndef SYNTHESIS
  // the beats of a pixel agree with its band count
  logic [SizeW-1:0] chk_beats_q;
  logic [SizeW-1:0] chk_nb;
  always_comb begin
    chk_nb = '0;
    for (int j = 0; j < int'(NumFifos); j++) chk_nb = chk_nb + hd.geo.need[j];
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_beats_q <= '0;
    end else if (hd_pop && !is_marker) begin
      chk_beats_q <= hd.beat.pix_last ? '0 : chk_beats_q + SizeW'(1);
    end
  end
  `ITH_ASSERT(
      pixel_beats_match_nb,
      hd_pop && !is_marker |-> (hd.beat.pix_last == ((chk_beats_q + SizeW'(1)) == ((chk_nb + SizeW'(1)) >> 1))))
  `ITH_ASSERT(pixel_pairing_match_nb,
              hd_pop && !is_marker |-> (hd.beat.two == (!hd.beat.pix_last || !chk_nb[0])))
  `ITH_ASSERT(out_fifo_never_full, s1_v |-> (32'(out_cnt) < OutDepth) || out_ready_i)
`endif

endmodule
