// Cutoff reporter of one lane. It keeps the resolved length and the running
// distortion of every chunk, and once the group's codewords are resolved it
// walks the chunks in order: rate of each cutoff for rda and one length table
// word for the coded store. The rate in resolution order keeps the latest
// length of every codeword and updates a running sum, one chunk per clock. The
// chunk memories hold two groups, so the next group is coded into one bank
// while the walk reads the other. A hollow group, stopped before the end of
// chunk 0, reports chunk 0 with length and distortion 0.

module ith_bpc_report
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // chunk results while coding, into the coding bank
    input  logic                          write_bank_i,
    input  logic                          len_valid_i,
    input  logic    [    ChunkW-1:0]      len_chunk_i,
    input  logic    [    CwLenW-1:0]      len_i,
    input  logic                          dist_valid_i,
    input  logic    [    ChunkW-1:0]      dist_chunk_i,
    input  logic    [     DistW-1:0]      dist_i,
    // group, read from its own bank
    input  logic                          read_bank_i,
    input  logic                          start_i,
    input  logic                          empty_i,
    input  logic                          hollow_i,
    input  logic    [    ChunkW-1:0]      last_chunk_i,
    input  logic    [    ClassW-1:0]      num_classes_i,
    input  prog_e                         prog_i,
    input  logic    [MaxClasses-1:0][4:0] width_i,
    input  logic    [           4:0]      width_quality_i,
    input  logic    [    LayerW-1:0]      layers_m1_i,
    input  logic    [      ChunkW:0]      top_word_i,
    input  logic    [ BitplaneW-1:0]      top_i,
    input  logic    [      CtxW-1:0]      ctx_i,
    input  logic    [    EpochW-1:0]      epoch_i,
    input  logic    [     SlotW-1:0]      slot_i,
    input  logic    [    GroupW-1:0]      group_i,
    // cutoffs and length table words
    output logic                          cut_valid_o,
    input  logic                          cut_ready_i,
    output cutoff_t                       cut_o,
    output logic                          word_valid_o,
    input  logic                          word_ready_i,
    output logic    [      ChunkW:0]      word_index_o,
    output logic    [          31:0]      word_o,
    output logic                          words_done_o,
    output logic                          done_o
);

  `include "ith_assert.svh"

  localparam int unsigned OutDepth = 8;
  localparam int unsigned CntW = $clog2(OutDepth + 1);
  localparam int unsigned SumW = 26;
  localparam int unsigned WSumW = 11;

  typedef struct packed {
    logic [ChunkW:0] index;
    logic [31:0]     data;
  } table_word_t;

  // ---------------------------------------------------------------------------
  // Chunk memories
  // ---------------------------------------------------------------------------

  localparam int unsigned BankMemDepth = 2 * ChunkMemDepth;

  logic rd_en;
  logic [ChunkW-1:0] rd_chunk;
  logic [CwLenW-1:0] len_rdata;
  logic [DistW-1:0] dist_rdata;

  ith_ram_1r1w #(
      .Depth(BankMemDepth),
      .Width(CwLenW)
  ) u_len_ram (
      .clk_i  (clk_i),
      .we_i   (len_valid_i),
      .waddr_i({write_bank_i, len_chunk_i}),
      .wdata_i(len_i),
      .re_i   (rd_en),
      .raddr_i({read_bank_i, rd_chunk}),
      .rdata_o(len_rdata)
  );

  ith_ram_1r1w #(
      .Depth(BankMemDepth),
      .Width(DistW)
  ) u_dist_ram (
      .clk_i  (clk_i),
      .we_i   (dist_valid_i),
      .waddr_i({write_bank_i, dist_chunk_i}),
      .wdata_i(dist_i),
      .re_i   (rd_en),
      .raddr_i({read_bank_i, rd_chunk}),
      .rdata_o(dist_rdata)
  );

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    W_IDLE,
    W_CHUNKS,
    W_TOP,
    W_DONE
  } walk_e;

  walk_e state_q;
  logic [ChunkW-1:0] issue_k_q;
  logic [ClassW-1:0] issue_r_q;
  logic [1:0] inflight_q;
  logic [CntW-1:0] cut_count, word_count;
  logic cut_push, word_push, cut_in_ready, word_in_ready;
  logic credit;
  cutoff_t cut_rec;
  table_word_t word_rec, word_out;

  assign credit = (32'(cut_count) + 32'(inflight_q) < OutDepth - 1) &&
      (32'(word_count) + 32'(inflight_q) < OutDepth - 1);
  assign rd_en = (state_q == W_CHUNKS) && credit;
  assign rd_chunk = issue_k_q;

  // stage 1: RAM data, length change of the codeword
  logic v1_q, last1_q;
  logic [ChunkW-1:0] k1_q;
  logic [ClassW-1:0] r1_q;
  logic [MaxClasses-1:0][CwLenW-1:0] cur_len_q;

  // stage 2: running sums
  logic v2_q, last2_q;
  logic [ChunkW-1:0] k2_q;
  logic [CwLenW-1:0] len2_q;
  logic [DistW-1:0] dist2_q;
  logic signed [CwLenW:0] diff2_q;
  logic signed [6:0] wdelta2_q;

  // stage 3: rate
  logic v3_q, last3_q;
  logic [ChunkW-1:0] k3_q;
  logic [CwLenW-1:0] len3_q;
  logic [DistW-1:0] dist3_q;
  logic signed [SumW-1:0] sum_q;
  logic signed [WSumW-1:0] wsum_q;

  logic [CwLenW-1:0] old_len;
  logic cw_sel_quality;
  assign cw_sel_quality = (prog_i == PROG_QUAL);
  assign old_len = cur_len_q[cw_sel_quality?'0 : r1_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= W_IDLE;
      issue_k_q  <= '0;
      issue_r_q  <= '0;
      inflight_q <= '0;
      v1_q       <= 1'b0;
      last1_q    <= 1'b0;
      k1_q       <= '0;
      r1_q       <= '0;
      cur_len_q  <= '0;
      v2_q       <= 1'b0;
      last2_q    <= 1'b0;
      k2_q       <= '0;
      len2_q     <= '0;
      dist2_q    <= '0;
      diff2_q    <= '0;
      wdelta2_q  <= '0;
      v3_q       <= 1'b0;
      last3_q    <= 1'b0;
      k3_q       <= '0;
      len3_q     <= '0;
      dist3_q    <= '0;
      sum_q      <= '0;
      wsum_q     <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(rd_en) - 2'(v3_q);
      unique case (state_q)
        W_IDLE: begin
          if (start_i) begin
            state_q   <= empty_i ? W_TOP : W_CHUNKS;
            issue_k_q <= '0;
            issue_r_q <= '0;
            cur_len_q <= '0;
            sum_q     <= '0;
            wsum_q    <= '0;
          end
        end
        W_CHUNKS: begin
          if (rd_en) begin
            issue_k_q <= issue_k_q + 1'b1;
            issue_r_q <= (issue_r_q == num_classes_i - 1'b1) ? '0 : issue_r_q + 1'b1;
            if (issue_k_q == last_chunk_i) state_q <= W_TOP;
          end
        end
        W_TOP: begin
          if (word_push && (inflight_q == '0) && !v3_q) state_q <= W_DONE;
        end
        W_DONE: begin
          if (start_i) begin
            state_q   <= empty_i ? W_TOP : W_CHUNKS;
            issue_k_q <= '0;
            issue_r_q <= '0;
            cur_len_q <= '0;
            sum_q     <= '0;
            wsum_q    <= '0;
          end
        end
        default: state_q <= W_IDLE;
      endcase

      v1_q    <= rd_en;
      k1_q    <= issue_k_q;
      r1_q    <= issue_r_q;
      last1_q <= (issue_k_q == last_chunk_i);

      v2_q    <= v1_q;
      k2_q    <= k1_q;
      last2_q <= last1_q;
      if (v1_q) begin
        len2_q  <= len_rdata;
        dist2_q <= dist_rdata;
        diff2_q <= signed'({1'b0, len_rdata}) - signed'({1'b0, old_len});
        if ((len_rdata != '0) && (old_len == '0)) begin
          wdelta2_q <= signed'(7'(width_i[r1_q]));
        end else if ((len_rdata == '0) && (old_len != '0)) begin
          wdelta2_q <= -signed'(7'(width_i[r1_q]));
        end else begin
          wdelta2_q <= '0;
        end
        cur_len_q[cw_sel_quality?'0 : r1_q] <= len_rdata;
      end

      v3_q    <= v2_q;
      k3_q    <= k2_q;
      last3_q <= last2_q;
      // A hollow group's chunk 0 was never cut, so its entries are stale. They
      // are dropped here rather than at the RAM outputs, which feed the adders.
      if (v2_q && hollow_i) begin
        len3_q  <= '0;
        dist3_q <= '0;
      end else if (v2_q) begin
        len3_q  <= len2_q;
        dist3_q <= dist2_q;
        sum_q   <= sum_q + SumW'(diff2_q);
        wsum_q  <= wsum_q + WSumW'(wdelta2_q);
      end
    end
  end

  // stage 3 output: one cutoff and one table word
  logic [RateW-1:0] rate;
  always_comb begin
    if (cw_sel_quality) begin
      rate = (RateW'(len3_q) << 3) +
          ((len3_q != '0) ? RateW'(width_quality_i) * (RateW'(layers_m1_i) + 1'b1) : '0);
    end else begin
      rate = (RateW'(unsigned'(sum_q)) << 3) + RateW'(unsigned'(wsum_q));
    end
  end

  always_comb begin
    cut_rec            = '0;
    cut_rec.ctx        = ctx_i;
    cut_rec.epoch      = epoch_i;
    cut_rec.slot       = slot_i;
    cut_rec.group      = group_i;
    cut_rec.top        = top_i;
    cut_rec.empty      = empty_i;
    cut_rec.chunk      = k3_q;
    cut_rec.rate       = rate;
    cut_rec.distortion = dist3_q;
    cut_rec.last       = last3_q;
    if (state_q == W_TOP && empty_i) begin
      cut_rec.chunk = '0;
      cut_rec.rate = '0;
      cut_rec.distortion = '0;
      cut_rec.last = 1'b1;
    end
  end

  // the empty group's single record goes out with its top word
  logic top_push;
  assign top_push = (state_q == W_TOP) && (inflight_q == '0) && !v3_q && word_in_ready &&
      (!empty_i || cut_in_ready);
  assign cut_push = v3_q || (top_push && empty_i);
  assign word_push = v3_q || top_push;

  always_comb begin
    if (v3_q) begin
      word_rec.index = {1'b0, k3_q};
      word_rec.data  = {last3_q, 11'd0, len3_q};
    end else begin
      word_rec.index = top_word_i;
      word_rec.data  = 32'(top_i);
    end
  end

  ith_fifo #(
      .Width($bits(cutoff_t)),
      .Depth(OutDepth)
  ) u_cut_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cut_push),
      .in_ready_o (cut_in_ready),
      .in_data_i  (cut_rec),
      .out_valid_o(cut_valid_o),
      .out_ready_i(cut_ready_i),
      .out_data_o (cut_o),
      .count_o    (cut_count)
  );

  ith_fifo #(
      .Width($bits(table_word_t)),
      .Depth(OutDepth)
  ) u_word_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (word_push),
      .in_ready_o (word_in_ready),
      .in_data_i  (word_rec),
      .out_valid_o(word_valid_o),
      .out_ready_i(word_ready_i),
      .out_data_o (word_out),
      .count_o    (word_count)
  );

  assign word_index_o = word_out.index;
  assign word_o = word_out.data;
  assign words_done_o = (state_q == W_DONE) && !word_valid_o;
  assign done_o = (state_q == W_DONE) && !cut_valid_o && !word_valid_o;

  `ITH_ASSERT(chunks_in_order, v3_q && v2_q |-> k2_q == k3_q + 1'b1)
  `ITH_ASSERT(last_is_last, cut_push && cut_rec.last |-> state_q == W_TOP || last3_q)
  `ITH_ASSERT(cut_fifo_room, cut_push |-> cut_in_ready)
  `ITH_ASSERT(word_fifo_room, word_push |-> word_in_ready)
  `ITH_ASSERT(start_when_idle, start_i |-> (state_q == W_IDLE) || (state_q == W_DONE))
  `ITH_ASSERT(lengths_grow, v1_q |-> len_rdata >= old_len)
  `ITH_ASSERT(hollow_only_chunk_zero, start_i && hollow_i |-> !empty_i && (last_chunk_i == '0))
  `ITH_ASSERT(writes_off_read_bank,
              len_valid_i || dist_valid_i |-> state_q != W_CHUNKS || write_bank_i != read_bank_i)
  `ITH_ASSERT(rate_fits, v3_q |-> sum_q >= 0 && wsum_q >= 0)
  `ITH_ASSERT_HANDSHAKE(cut_out, cut_valid_o, cut_ready_i, cut_o)
  `ITH_ASSERT_HANDSHAKE(word_out, word_valid_o, word_ready_i, {word_index_o, word_o})

endmodule
