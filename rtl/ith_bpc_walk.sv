// Tree walker of one lane: finds the visible nodes of each chunk and turns
// each into its bins. Word flags (one bit per spectral index and spatial class)
// say which 64-node words hold a visible node, so a chunk scans only those
// words with a priority encoder, and per-word significance maps in a small RAM
// give the visible positions inside a word. Invisible subtrees are never read.
// Up to four chunks are in the pipeline at once, each stage reading the tables
// of its own chunk, and the last node of a chunk carries the cut. The lane
// loads a chunk only once the chunks whose maps it reads have left the read
// stage, except a detail chunk at Ls 0, which follows the chunk just before it
// straight away. It scans that chunk's words, and each of them waits in the
// word stage until that chunk has left, catching its map as it is written,
// and is dropped there if it turned out hidden.

module ith_bpc_walk
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    group_init_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the first band's size is needed at the start of a group
    input  chunk_cfg_t              init_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    chunk_load_i,
    input  chunk_cfg_t              load_cfg_i,
    output logic                    load_free_o,
    output logic       [       2:0] inflight_o,
    input  logic                    kill_i,
    output logic                    busy_o,
    // bank read, data one cycle later
    output logic                    bank_req_o,
    output logic       [GaddrW-1:0] bank_addr_o,
    input  bank_word_t              bank_rdata_i,
    // visited nodes
    output logic                    node_valid_o,
    input  logic                    node_ready_i,
    output node_bins_t              node_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumWords = 256;
  localparam int unsigned NumQ = 4;
  localparam int unsigned SigAw = QW + KW;
  localparam int unsigned NumTags = 4;
  localparam int unsigned TagW = 2;

  // index of the lowest set bit, 0 when none, by halving
  function automatic logic [3:0] lowest16(input logic [15:0] v);
    logic [7:0] v8;
    logic [3:0] v4;
    logic [1:0] v2;
    logic [3:0] idx;
    idx[3] = (v[7:0] == '0);
    v8 = idx[3] ? v[15:8] : v[7:0];
    idx[2] = (v8[3:0] == '0);
    v4 = idx[2] ? v8[7:4] : v8[3:0];
    idx[1] = (v4[1:0] == '0);
    v2 = idx[1] ? v4[3:2] : v4[1:0];
    idx[0] = !v2[0] && v2[1];
    return (v == '0) ? '0 : idx;
  endfunction

  // at most one bit set, as a tree of pairs
  function automatic logic at_most_one16(input logic [15:0] v);
    logic [15:0] any, one;
    logic [15:0] any_next, one_next;
    any = v;
    one = '1;
    for (int level = 0; level < 4; level++) begin
      any_next = '0;
      one_next = '1;
      for (int i = 0; i < (8 >> level); i++) begin
        any_next[i] = any[2*i] || any[2*i+1];
        one_next[i] = one[2*i] && one[2*i+1] && !(any[2*i] && any[2*i+1]);
      end
      any = any_next;
      one = one_next;
    end
    return one[0];
  endfunction

  // per-word metadata carried with every node
  typedef struct packed {
    logic [KW-1:0]    k;
    logic             has_ch;
    logic             has_gc;
    logic [SizeW-1:0] child_lo;
    logic [SizeW-1:0] child_hi;
  } word_meta_t;

  // one scanned word, or the end of a chunk without words (marker), with the
  // address of the map it needs
  typedef struct packed {
    logic [KW-1:0]    k;
    logic [TagW-1:0]  tag;
    logic             last;
    logic             marker;
    logic             read;
    logic             check;
    logic [SigAw-1:0] sig_addr;
  } word_item_t;

  logic [NumQ-1:0][NumWords-1:0] word_flags_q;
  logic [NumWords-1:0] rem_q;

  // ---------------------------------------------------------------------------
  // Chunk tables by tag
  // ---------------------------------------------------------------------------

  // A tag is taken when its chunk is loaded and given back when the chunk's
  // last node leaves the read stage.
  chunk_cfg_t [NumTags-1:0] cfg_q;
  logic [NumTags-1:0] tag_busy_q;
  logic [TagW-1:0] load_tag_q, scan_tag_q;
  logic scan_open_q, scan_check_q;
  logic tag_release;
  logic [TagW-1:0] release_tag;

  // ---------------------------------------------------------------------------
  // Word scan
  // ---------------------------------------------------------------------------

  logic [SizeW-1:0] load_hi;
  logic [NumWords-1:0] band_mask;
  assign load_hi = load_cfg_i.o_cur + load_cfg_i.n_cur;
  always_comb begin
    for (int i = 0; i < NumWords; i++) begin
      band_mask[i] = (SizeW'(i) >= load_cfg_i.o_cur) && (SizeW'(i) < load_hi);
    end
  end

  // A detail chunk at Ls 0 whose class above is still in flight scans the
  // words that chunk scanned, a superset of its own.
  logic [NumWords-1:0] prev_scan_q, load_words;
  logic load_check;
  assign load_check = (load_cfg_i.q != '0) && (load_cfg_i.ls == '0) && tag_busy_q[load_tag_q-1'b1];
  assign load_words = load_check ? prev_scan_q : word_flags_q[load_cfg_i.q] & band_mask;

  // Lowest set word and whether it is the only one, as two levels of 16. Each
  // group is encoded in parallel and the group picked after, and the encoders
  // are trees, which keeps the scan's last flag short on its way to the load.
  logic [NumWords-1:0] rem_first;
  logic [KW-1:0] rem_k;
  logic rem_single;
  always_comb begin
    logic [15:0] nz, group_single;
    logic [15:0][3:0] group_low;
    logic [3:0] hi_idx;
    for (int j = 0; j < 16; j++) begin
      nz[j] = |rem_q[16*j+:16];
      group_single[j] = at_most_one16(rem_q[16*j+:16]);
      group_low[j] = lowest16(rem_q[16*j+:16]);
    end
    hi_idx = lowest16(nz);
    rem_k = {hi_idx, group_low[hi_idx]};
    rem_single = at_most_one16(nz) && (&group_single);
    rem_first = '0;
    rem_first[rem_k] = |rem_q;
  end

  // Map address of the scanned word. It is worked out here and queued with
  // the word, so that the map RAM's address comes from the queue head alone.
  // An LL word past band 0 reads its parent's map: clamped halving, or the same
  // index from band 1. A detail word reads the map of the class above.
  // verilator lint_off UNUSEDSIGNAL
  // the scan reads only the fields it needs from its chunk's tables
  chunk_cfg_t scan_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic scan_root;
  logic [KW-1:0] word_index, parent_index, parent_k;
  logic [SigAw-1:0] scan_sig_addr;
  assign scan_cfg   = cfg_q[scan_tag_q];
  assign scan_root  = (scan_cfg.q == '0) && (scan_cfg.s == '0);
  assign word_index = KW'(SizeW'(rem_k) - scan_cfg.o_cur);
  always_comb begin
    logic [KW-1:0] last_prev;
    last_prev = KW'(scan_cfg.n_prev - 1'b1);
    if (scan_cfg.s == LsW'(1)) begin
      parent_index = word_index;
    end else if ((word_index >> 1) > last_prev) begin
      parent_index = last_prev;
    end else begin
      parent_index = word_index >> 1;
    end
  end
  assign parent_k = KW'(scan_cfg.o_prev) + parent_index;
  assign scan_sig_addr = (scan_cfg.q == '0) ? {QW'(0), parent_k} : {scan_cfg.q - 1'b1, rem_k};

  logic word_push, word_ready, word_valid, word_pop, scan_last, scan_marker;
  word_item_t word_in, word_head;
  assign scan_last = rem_single;
  assign scan_marker = (rem_q == '0);
  assign word_push = scan_open_q && word_ready;
  assign word_in = '{
          k: rem_k,
          tag: scan_tag_q,
          last: scan_last,
          marker: scan_marker,
          read: !scan_root && !scan_marker,
          check: scan_check_q,
          sig_addr: scan_sig_addr
      };

  // a new chunk may load once the open one has pushed its last word and the
  // next tag is free
  assign load_free_o = (!scan_open_q || (word_push && scan_last)) && !tag_busy_q[load_tag_q];
  always_comb begin
    inflight_o = '0;
    for (int i = 0; i < NumTags; i++) inflight_o = inflight_o + 3'(tag_busy_q[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q        <= '0;
      prev_scan_q  <= '0;
      scan_open_q  <= 1'b0;
      scan_check_q <= 1'b0;
      scan_tag_q   <= '0;
      load_tag_q   <= '0;
      cfg_q        <= '0;
    end else if (kill_i || group_init_i) begin
      rem_q       <= '0;
      scan_open_q <= 1'b0;
      load_tag_q  <= '0;
    end else if (chunk_load_i) begin
      rem_q             <= load_words;
      prev_scan_q       <= load_words;
      scan_open_q       <= 1'b1;
      scan_check_q      <= load_check;
      scan_tag_q        <= load_tag_q;
      load_tag_q        <= load_tag_q + 1'b1;
      cfg_q[load_tag_q] <= load_cfg_i;
    end else if (word_push) begin
      rem_q <= rem_q & ~rem_first;
      if (scan_last) scan_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else if (kill_i || group_init_i) begin
      tag_busy_q <= '0;
    end else begin
      if (tag_release) tag_busy_q[release_tag] <= 1'b0;
      if (chunk_load_i) tag_busy_q[load_tag_q] <= 1'b1;
    end
  end

  ith_fifo #(
      .Width($bits(word_item_t)),
      .Depth(2)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (kill_i),
      .in_valid_i (word_push),
      .in_ready_o (word_ready),
      .in_data_i  (word_in),
      .out_valid_o(word_valid),
      .out_ready_i(word_pop),
      .out_data_o (word_head),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Significance maps: bit p of entry {q, k} is dmax > 2^t (S) or gmax (G)
  // ---------------------------------------------------------------------------

  logic sig_we;
  logic [SigAw-1:0] sig_waddr, sig_raddr;
  logic [2*Positions-1:0] sig_wdata, sig_rdata;
  // verilator lint_off UNUSEDSIGNAL
  // each stage reads only the fields it needs from its chunk's tables
  chunk_cfg_t head_cfg, stage_cfg, read_cfg;
  // verilator lint_on UNUSEDSIGNAL
  assign head_cfg  = cfg_q[word_head.tag];
  assign sig_raddr = word_head.sig_addr;

  ith_ram_1r1w #(
      .Depth(NumQ * NumWords),
      .Width(2 * Positions)
  ) u_sig_ram (
      .clk_i  (clk_i),
      .we_i   (sig_we),
      .waddr_i(sig_waddr),
      .wdata_i(sig_wdata),
      .re_i   (word_pop && word_head.read),
      .raddr_i(sig_raddr),
      .rdata_o(sig_rdata)
  );

  // ---------------------------------------------------------------------------
  // Word stage: map read, then visible and set-active positions
  // ---------------------------------------------------------------------------

  logic word_stage_q, stage_byp_q;
  // verilator lint_off UNUSEDSIGNAL
  // the map address and read flag are used at the queue head only
  word_item_t stage_q;
  // verilator lint_on UNUSEDSIGNAL
  logic stage_root;
  logic word_load;
  logic [Positions-1:0] vis_raw, act_raw, vis_mask, act_mask;
  logic [2*Positions-1:0] stage_map_q, stage_map;
  logic stage_marker, stage_wait, stage_seen;

  // A checked word waits here for the chunk before it to leave the read
  // stage. Its map may be written after the RAM read, so a write to its
  // address is caught on the side. Its own flag then says whether the word is
  // seen at all, because the map of a hidden word is stale.
  assign stage_wait = stage_q.check && tag_busy_q[stage_q.tag-1'b1];
  assign stage_seen = !stage_q.check || word_flags_q[stage_cfg.q][stage_q.k];
  assign stage_map  = stage_byp_q ? stage_map_q : sig_rdata;
  assign word_pop   = word_valid && (!word_stage_q || word_load);
  assign stage_cfg  = cfg_q[stage_q.tag];
  assign stage_root = (stage_cfg.q == '0) && (stage_cfg.s == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_stage_q <= 1'b0;
      stage_q      <= '0;
    end else if (kill_i) begin
      word_stage_q <= 1'b0;
    end else if (word_pop) begin
      word_stage_q <= 1'b1;
      stage_q      <= word_head;
    end else if (word_load) begin
      word_stage_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_byp_q <= 1'b0;
      stage_map_q <= '0;
    end else if (word_pop) begin
      stage_byp_q <= word_head.check && sig_we && (sig_waddr == word_head.sig_addr);
      stage_map_q <= sig_wdata;
    end else if (word_stage_q && stage_q.check && sig_we && (sig_waddr == stage_q.sig_addr)) begin
      stage_byp_q <= 1'b1;
      stage_map_q <= sig_wdata;
    end
  end

  always_comb begin
    logic [Positions-1:0] ll_mask;
    ll_mask = pos_mask(stage_cfg.lxy, '0);
    if (stage_q.marker) begin
      vis_raw = '0;
      act_raw = '0;
    end else if (stage_root) begin
      vis_raw = ll_mask;
      act_raw = '1;
    end else if (stage_cfg.q == '0) begin
      vis_raw = stage_map[Positions-1:0] & ll_mask;
      act_raw = stage_map[2*Positions-1:Positions];
    end else begin
      vis_raw = expand_spatial(stage_map[Positions-1:0], stage_cfg.lxy, stage_cfg.q);
      act_raw = expand_spatial(stage_map[2*Positions-1:Positions], stage_cfg.lxy, stage_cfg.q);
    end
  end

  // a hidden word is dropped, or becomes the chunk's marker when it is the last
  assign vis_mask = stage_seen ? vis_raw : '0;
  assign act_mask = stage_seen ? act_raw : '0;
  assign stage_marker = stage_q.marker || (!stage_seen && stage_q.last);

  // structure of the word: children, grandchildren, spectral child words
  word_meta_t stage_meta;
  always_comb begin
    logic [SizeW-1:0] idx;
    logic [SizeW-1:0] count;
    logic spectral;
    idx = SizeW'(stage_q.k) - stage_cfg.o_cur;
    count = '0;
    stage_meta.child_lo = stage_cfg.o_next + idx;
    if (stage_cfg.s >= stage_cfg.ls) begin
      count = '0;
    end else if (stage_cfg.s == '0) begin
      count = (idx < stage_cfg.n_next) ? SizeW'(1) : SizeW'(0);
    end else begin
      stage_meta.child_lo = stage_cfg.o_next + (idx << 1);
      count = ((idx << 1) + 1'b1 < stage_cfg.n_next) ? SizeW'(2) : SizeW'(1);
      if ((idx == stage_cfg.n_cur - 1'b1) && (stage_cfg.n_next == (stage_cfg.n_cur << 1) + 1'b1)) begin
        count = count + 1'b1;
      end
    end
    spectral = (count != '0);
    stage_meta.child_hi = stage_meta.child_lo + count;
    stage_meta.k = stage_q.k;
    if (stage_cfg.q == '0) begin
      stage_meta.has_ch = (stage_cfg.lxy != '0) || spectral;
      stage_meta.has_gc = (stage_cfg.lxy >= LxyW'(2)) || ((stage_cfg.lxy == LxyW'(1)) && spectral) ||
          ((stage_cfg.lxy == '0) && spectral && (LsW'(stage_cfg.s + 1'b1) < stage_cfg.ls));
    end else begin
      stage_meta.has_ch = (LxyW'(stage_cfg.q) < stage_cfg.lxy);
      stage_meta.has_gc = (3'(stage_cfg.q) + 3'd2 <= 3'(stage_cfg.lxy));
    end
  end

  // ---------------------------------------------------------------------------
  // Position iterator: one bank read per visible node, one slot per marker
  // ---------------------------------------------------------------------------

  logic [Positions-1:0] pos_rem_q, act_q;
  word_meta_t pos_meta_q;
  logic [TagW-1:0] pos_tag_q;
  logic pos_last_word_q, pos_marker_q;
  logic pos_issue, pos_last, pos_free, pos_pending;
  logic [PosW-1:0] pos_p;
  logic [Positions-1:0] pos_first;
  logic read_free;

  // lowest visible position, as two levels of 8
  logic pos_single;
  always_comb begin
    logic [7:0] nz, group_single;
    logic [7:0][2:0] group_low;
    logic [2:0] hi_idx;
    for (int j = 0; j < 8; j++) begin
      nz[j] = |pos_rem_q[8*j+:8];
      group_single[j] = at_most_one16({8'd0, pos_rem_q[8*j+:8]});
      group_low[j] = 3'(lowest16({8'd0, pos_rem_q[8*j+:8]}));
    end
    hi_idx = 3'(lowest16({8'd0, nz}));
    pos_p = {hi_idx, group_low[hi_idx]};
    pos_single = at_most_one16({8'd0, nz}) && (&group_single);
    pos_first = '0;
    pos_first[pos_p] = |pos_rem_q;
  end

  assign pos_pending = (pos_rem_q != '0) || pos_marker_q;
  assign pos_issue = pos_pending && read_free;
  assign pos_last = pos_single;
  assign pos_free = !pos_pending || (pos_issue && pos_last);
  assign word_load = word_stage_q && !stage_wait && pos_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_rem_q       <= '0;
      act_q           <= '0;
      pos_meta_q      <= '0;
      pos_tag_q       <= '0;
      pos_last_word_q <= 1'b0;
      pos_marker_q    <= 1'b0;
    end else if (kill_i) begin
      pos_rem_q    <= '0;
      pos_marker_q <= 1'b0;
    end else if (word_load) begin
      pos_rem_q       <= vis_mask;
      act_q           <= act_mask;
      pos_meta_q      <= stage_meta;
      pos_tag_q       <= stage_q.tag;
      pos_last_word_q <= stage_q.last;
      pos_marker_q    <= stage_marker;
    end else if (pos_issue) begin
      pos_rem_q    <= pos_rem_q & ~pos_first;
      pos_marker_q <= 1'b0;
    end
  end

  assign bank_req_o  = pos_issue && !pos_marker_q;
  assign bank_addr_o = {pos_meta_q.k, pos_p};

  // ---------------------------------------------------------------------------
  // Read stage and node decode
  // ---------------------------------------------------------------------------

  logic read_q;
  word_meta_t read_meta_q;
  logic [TagW-1:0] read_tag_q;
  logic [PosW-1:0] read_p_q;
  logic read_act_q, read_last_q, read_cut_q, read_marker_q;
  logic read_fire;
  logic out_valid_q;
  node_bins_t out_q;
  assign read_cfg  = cfg_q[read_tag_q];

  assign read_fire = read_q && (!out_valid_q || node_ready_i);
  assign read_free = !read_q || read_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_meta_q   <= '0;
      read_tag_q    <= '0;
      read_p_q      <= '0;
      read_act_q    <= 1'b0;
      read_last_q   <= 1'b0;
      read_cut_q    <= 1'b0;
      read_marker_q <= 1'b0;
    end else if (kill_i) begin
      read_q <= 1'b0;
    end else if (pos_issue) begin
      read_q        <= 1'b1;
      read_meta_q   <= pos_meta_q;
      read_tag_q    <= pos_tag_q;
      read_p_q      <= pos_p;
      read_act_q    <= act_q[pos_p];
      read_last_q   <= pos_last && !pos_marker_q;
      read_cut_q    <= pos_last && pos_last_word_q;
      read_marker_q <= pos_marker_q;
    end else if (read_fire) begin
      read_q <= 1'b0;
    end
  end

  assign tag_release = read_fire && read_cut_q;
  assign release_tag = read_tag_q;

  node_bins_t decoded;
  logic dnb_above, gnb_above;
  always_comb begin
    logic [NbitsW:0] nb, t1, t2;
    logic is_ref, sig_bit;
    logic [UW-1:0] low_mask;
    nb = (NbitsW + 1)'(nbits(bank_rdata_i.mag));
    t1 = (NbitsW + 1)'(read_cfg.t) + 1'b1;
    t2 = (NbitsW + 1)'(read_cfg.t) + (NbitsW + 1)'(2);
    is_ref = nb >= t2;
    sig_bit = (nb == t1);
    dnb_above = (NbitsW + 1)'(bank_rdata_i.dnb) >= t1;
    gnb_above = (NbitsW + 1)'(bank_rdata_i.gnb) >= t1;
    low_mask = ~(UW'('1) << read_cfg.t);

    decoded = '0;
    decoded.cut = read_cut_q;
    decoded.q = read_cfg.q;
    decoded.pend[SLOT_MAG] = 1'b1;
    decoded.u = bank_rdata_i.mag[UW-1:0] & low_mask;
    if (is_ref) begin
      decoded.bits[SLOT_MAG] = bank_rdata_i.mag[read_cfg.t];
      decoded.mag_cx = (nb == t2) ? MqCtxW'(9) : MqCtxW'(10);
      decoded.kind = bank_rdata_i.mag[read_cfg.t] ? DK_REF1 : DK_REF0;
    end else begin
      decoded.bits[SLOT_MAG] = sig_bit;
      decoded.mag_cx = MqCtxW'({read_cfg.q, 1'b0}) + MqCtxW'(read_cfg.s != '0);
      decoded.kind = sig_bit ? DK_SIG1 : DK_NONE;
      decoded.pend[SLOT_SIGN] = sig_bit;
      decoded.bits[SLOT_SIGN] = bank_rdata_i.sign;
    end
    decoded.pend[SLOT_DESC] = read_meta_q.has_ch && read_act_q &&
        ((NbitsW + 1)'(bank_rdata_i.dnb) <= t1);
    decoded.bits[SLOT_DESC] = dnb_above;
    decoded.pend[SLOT_GRAND] = read_meta_q.has_gc && dnb_above &&
        ((NbitsW + 1)'(bank_rdata_i.gnb) <= t1);
    decoded.bits[SLOT_GRAND] = gnb_above;
    if (read_marker_q) begin
      decoded     = '0;
      decoded.cut = 1'b1;
      decoded.q   = read_cfg.q;
      dnb_above   = 1'b0;
      gnb_above   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (kill_i) begin
      out_valid_q <= 1'b0;
    end else if (read_fire) begin
      out_valid_q <= 1'b1;
      out_q       <= decoded;
    end else if (node_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign node_valid_o = out_valid_q;
  assign node_o = out_q;

  // ---------------------------------------------------------------------------
  // Map and flag updates of a decoded node
  // ---------------------------------------------------------------------------

  logic [Positions-1:0] acc_s_q, acc_g_q, new_s, new_g;
  logic [Positions-1:0] read_bit;
  assign read_bit = Positions'(1) << read_p_q;
  assign new_s = acc_s_q | (dnb_above ? read_bit : '0);
  assign new_g = acc_g_q | (gnb_above ? read_bit : '0);

  assign sig_we = read_fire && read_last_q;
  assign sig_waddr = {read_cfg.q, read_meta_q.k};
  assign sig_wdata = {new_g, new_s};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_s_q <= '0;
      acc_g_q <= '0;
    end else if (kill_i || sig_we) begin
      acc_s_q <= '0;
      acc_g_q <= '0;
    end else if (read_fire && !read_marker_q) begin
      acc_s_q <= new_s;
      acc_g_q <= new_g;
    end
  end

  logic opens;
  assign opens = read_fire && !read_marker_q && dnb_above && read_meta_q.has_ch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_flags_q <= '0;
    end else if (group_init_i) begin
      word_flags_q <= '0;
      for (int i = 0; i < NumWords; i++) begin
        word_flags_q[0][i] <= (SizeW'(i) < init_cfg_i.n_cur);
      end
    end else if (opens) begin
      if (read_cfg.q == '0) begin
        if (read_cfg.lxy != '0) word_flags_q[1][read_meta_q.k] <= 1'b1;
        for (int i = 0; i < NumWords; i++) begin
          if ((SizeW'(i) >= read_meta_q.child_lo) && (SizeW'(i) < read_meta_q.child_hi)) begin
            word_flags_q[0][i] <= 1'b1;
          end
        end
      end else if (LxyW'(read_cfg.q) < read_cfg.lxy) begin
        word_flags_q[read_cfg.q+1'b1][read_meta_q.k] <= 1'b1;
      end
    end
  end

  assign busy_o = scan_open_q || word_valid || word_stage_q || pos_pending || read_q || out_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(load_when_free, chunk_load_i |-> load_free_o)
  `ITH_ASSERT(init_when_idle, group_init_i |-> !busy_o)
  `ITH_ASSERT(
      word_in_band,
      word_pop && !word_head.marker |-> (SizeW'(word_head.k) >= head_cfg.o_cur) && (SizeW'(word_head.k) < head_cfg.o_cur + head_cfg.n_cur))
  `ITH_ASSERT(visible_word_not_empty,
              word_load && !kill_i && !stage_q.marker && stage_seen |-> vis_mask != '0)
  // a checked word leaves only once no node of the chunk before it is left ahead
  logic [TagW-1:0] stage_dep_tag;
  assign stage_dep_tag = stage_q.tag - 1'b1;
  `ITH_ASSERT(
      checked_word_after_chunk,
      word_load && stage_q.check |-> !(pos_pending && (pos_tag_q == stage_dep_tag)) && !(read_q && (read_tag_q == stage_dep_tag)))
  `ITH_ASSERT(unchecked_word_seen, word_stage_q && !stage_q.check |-> stage_seen)
  `ITH_ASSERT(release_own_tag, tag_release |-> tag_busy_q[release_tag])
  logic [Positions-1:0] class_positions;
  assign class_positions = pos_mask(cfg_q[pos_tag_q].lxy, cfg_q[pos_tag_q].q);
  `ITH_ASSERT(node_in_class, bank_req_o |-> class_positions[pos_p])
  `ITH_ASSERT(bank_data_known, read_q && !read_marker_q |-> !$isunknown(bank_rdata_i))
  `ITH_ASSERT(children_in_range,
              opens && (read_cfg.q == '0) |-> read_meta_q.child_hi <= SizeW'(256))
  `ITH_ASSERT(node_out_hold, node_valid_o && !node_ready_i && !kill_i |=> node_valid_o)
  `ITH_ASSERT(node_out_stable, node_valid_o && !node_ready_i && !kill_i |=> $stable(node_o))
  `ITH_ASSERT_KNOWN(node_valid_known, node_valid_o)

endmodule
