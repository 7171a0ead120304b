// One coder lane. Two banks of nodes are filled and coded in turn. For the
// bank being coded, the control below loads the chunks into the walker in
// quality order (bitplane from the top, then class), ahead of the coder, and
// the emitter sends their bins to the mqc, closing every chunk with a cutoff
// when its last node is through. The bank is free once the walker has read
// its last word. The group goes to the close stage with its flush op, and the
// next group is walked while the flush, the lengths and the store drain of
// this one finish there.

module ith_bpc_lane
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // bank fill
    input  logic        [1:0] node_valid_i,
    input  node_t       [1:0] node_i,
    input  logic              ready_valid_i,
    output logic              ready_ready_o,
    input  bank_ready_t       ready_i,
    output logic              bank_free_o,
    // arithmetic coder
    output logic              mq_op_valid_o,
    input  logic              mq_op_ready_i,
    output mq_op_t            mq_op_o,
    input  logic              mq_byte_valid_i,
    output logic              mq_byte_ready_o,
    input  mq_byte_t          mq_byte_i,
    input  logic              mq_len_valid_i,
    output logic              mq_len_ready_o,
    input  mq_len_t           mq_len_i,
    input  logic              mq_flush_done_i,
    // coded store writes
    output logic              wr_req_valid_o,
    input  logic              wr_req_ready_i,
    output mem_req_t          wr_req_o,
    output logic              wr_data_valid_o,
    input  logic              wr_data_ready_i,
    output mem_wdata_t        wr_data_o,
    input  logic              wr_done_i,
    // results
    output logic              cut_valid_o,
    input  logic              cut_ready_i,
    output cutoff_t           cut_o,
    output logic              done_valid_o,
    input  logic              done_ready_i,
    output lane_done_t        done_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumBanks = 2;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_READY,
    BANK_BUSY
  } bank_state_e;

  typedef enum logic [3:0] {
    L_IDLE,
    L_INIT0,
    L_INIT1,
    L_INIT2,
    L_START,
    L_RUN,
    L_CUT,
    L_FLUSH,
    L_EMPTY
  } lane_state_e;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  bank_state_e [NumBanks-1:0] bank_state_q;
  bank_ready_t [NumBanks-1:0] bank_info_q;
  logic fill_sel_q, code_sel_q;
  logic ready_fire, bank_release;

  // no handshake is taken in reset or in the first clock after it
  logic live_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign bank_free_o = (bank_state_q[fill_sel_q] == BANK_FREE) && live_q;
  assign ready_ready_o = bank_free_o;
  assign ready_fire = ready_valid_i && ready_ready_o;

  lane_state_e state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_state_q <= {BANK_FREE, BANK_FREE};
      bank_info_q  <= '0;
      fill_sel_q   <= 1'b0;
      code_sel_q   <= 1'b0;
    end else begin
      if (ready_fire) begin
        bank_state_q[fill_sel_q] <= BANK_READY;
        bank_info_q[fill_sel_q]  <= ready_i;
        fill_sel_q               <= !fill_sel_q;
      end
      if (state_q == L_IDLE && bank_state_q[code_sel_q] == BANK_READY) begin
        bank_state_q[code_sel_q] <= BANK_BUSY;
      end
      if (bank_release) begin
        bank_state_q[code_sel_q] <= BANK_FREE;
        code_sel_q               <= !code_sel_q;
      end
    end
  end

  logic bank_req;
  logic [GaddrW-1:0] bank_addr;
  bank_word_t bank_word;

  ith_bpc_banks u_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_valid_i(node_valid_i),
      .fill_i      (node_i),
      .fill_sel_i  (fill_sel_q),
      .read_i      (bank_req),
      .read_sel_i  (code_sel_q),
      .read_addr_i (bank_addr),
      .rdata_o     (bank_word)
  );

  // ---------------------------------------------------------------------------
  // Group and chunk state
  // ---------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL
  // rows and filter are already folded into the cap and the magnitudes
  lane_job_t job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [BitplaneW-1:0] top_q;
  band_tab_t sizes_q, offsets_q;
  logic [ClassW-1:0] num_classes_q;
  logic [ChunkW-1:0] chunk_q;
  logic empty_q, first_load_q;
  logic [CycleW-1:0] cycles_q, hold_cycles;
  chunk_cfg_t cfg_q;
  logic group_init, chunk_load, kill, zero_cap;
  logic walk_busy, emit_busy, emit_cut, dist_busy, cap_hit, area_stop;
  logic rate_open, rate_reached, cut_held_q;
  logic tables_ready, close_idle, close_take, back_init, walk_done;
  logic back_cur_q, back_pending_q, byte_held;
  logic last_chunk;

  // band sizes by repeated halving
  band_tab_t sizes_d;
  always_comb begin
    logic [SizeW-1:0] low;
    logic [NumBands-1:0][SizeW-1:0] high;
    low  = SizeW'(bank_info_q[code_sel_q].job.nb_m1) + 1'b1;
    high = '0;
    for (int l = 1; l <= int'(MaxLs); l++) begin
      if (l <= int'(bank_info_q[code_sel_q].job.ls)) begin
        high[l] = low >> 1;
        low = low - (low >> 1);
      end
    end
    sizes_d = '0;
    sizes_d[0] = low;
    for (int j = 1; j <= int'(MaxLs); j++) begin
      if (j <= int'(bank_info_q[code_sel_q].job.ls)) begin
        sizes_d[j] = high[int'(bank_info_q[code_sel_q].job.ls)+1-j];
      end
    end
  end

  band_tab_t offsets_d;
  always_comb begin
    offsets_d = '0;
    for (int j = 1; j < int'(NumBands); j++) begin
      offsets_d[j] = offsets_d[j-1] + sizes_q[j-1];
    end
  end

  // tables of a chunk
  function automatic chunk_cfg_t make_cfg(input logic [BitplaneW-1:0] t, input logic [QW-1:0] q,
                                          input logic [LsW-1:0] s, input logic [LsW-1:0] ls,
                                          input logic [LxyW-1:0] lxy, input band_tab_t sizes,
                                          input band_tab_t offsets);
    chunk_cfg_t cfg;
    cfg        = '0;
    cfg.t      = t;
    cfg.q      = q;
    cfg.s      = s;
    cfg.ls     = ls;
    cfg.lxy    = lxy;
    cfg.o_cur  = offsets[s];
    cfg.n_cur  = sizes[s];
    cfg.o_prev = (s != '0) ? offsets[s-1'b1] : '0;
    cfg.n_prev = (s != '0) ? sizes[s-1'b1] : '0;
    cfg.o_next = (s < ls) ? offsets[s+1'b1] : '0;
    cfg.n_next = (s < ls) ? sizes[s+1'b1] : '0;
    return cfg;
  endfunction

  // class order: spectral class inside spatial class, then the next bitplane
  logic [BitplaneW-1:0] w_t_q, t_next;
  logic [QW-1:0] w_q_q, q_next;
  logic [LsW-1:0] w_s_q, s_next;
  logic w_more_q, w_last_next;
  chunk_cfg_t cfg_next, load_cfg;
  assign cfg_next = make_cfg(t_next, q_next, s_next, job_q.ls, job_q.lxy, sizes_q, offsets_q);

  always_comb begin
    t_next = w_t_q;
    q_next = w_q_q;
    s_next = w_s_q + 1'b1;
    if (w_s_q == job_q.ls) begin
      s_next = '0;
      q_next = w_q_q + 1'b1;
      if (w_q_q == QW'(job_q.lxy)) begin
        q_next = '0;
        t_next = w_t_q - 1'b1;
      end
    end
  end

  assign w_last_next = (t_next == '0) && (q_next == QW'(job_q.lxy)) && (s_next == job_q.ls);

  // The walker may run up to four chunks ahead of the coder. A chunk of LL
  // past the first band reads the maps of the chunk just before it, and a
  // detail chunk those of the same band one class up, Ls + 1 chunks back, so
  // the load waits until those have left the walker's read stage. At Ls 0 the
  // walker itself holds each word of a detail chunk until its maps are in.
  logic [2:0] walk_inflight, dep_limit;
  logic walk_load_free, walk_load;
  always_comb begin
    if (q_next == '0) begin
      dep_limit = (s_next == '0) ? 3'd4 : 3'd0;
    end else begin
      dep_limit = ((job_q.ls >= LsW'(3)) || (job_q.ls == '0)) ? 3'd4 : 3'(job_q.ls);
    end
  end

  // the coder's side of the same order: the chunk whose bins are being sent
  logic [BitplaneW-1:0] e_t_q;
  logic [ClassW-1:0] e_r_q;
  logic e_last;
  assign last_chunk = (e_t_q == '0) && (e_r_q == num_classes_q - 1'b1);
  assign e_last = last_chunk;

  logic op_fire, cut_offer, cut_fire, cut_open, hold_ops;
  logic [ClassW-1:0] cw;
  assign op_fire = mq_op_valid_o && mq_op_ready_i;
  // Cutoffs wait for the close stage to pass the previous group on, because
  // the report tables and the distortion of the chunk are written from then.
  // Near the rate cap a cut also waits for the coded bits of its chunk, and
  // once offered it is held until taken.
  assign cut_offer = (state_q == L_RUN) && emit_cut && cut_open && back_cur_q &&
      (rate_open || cut_held_q);

  // Full codeword areas. Once a codeword is near its area, each of its bins
  // waits until the coder has been quiet for SettleCycles, and so does every
  // op after such a bin except the cut of its own chunk. The store's count
  // then tells whether that bin was the one that filled the area. The store
  // counts for this group only once it has started on it.
  logic [MaxClasses-1:0] near, reach, store_near, store_reach;
  logic [ClassW-1:0] careful_cw_q;
  logic [ChunkW-1:0] careful_chunk_q;
  logic careful_q, area_full_q, quiet;
  logic [4:0] quiet_q;
  logic bin_fire, bin_near, bin_open;
  logic [ChunkW:0] cuts_q;

  assign near = back_cur_q ? store_near : '0;
  assign reach = back_cur_q ? store_reach : '0;
  assign bin_fire = op_fire && (mq_op_o.op == MQ_BIN);
  assign bin_near = near[cw];
  assign bin_open = !hold_ops && !area_stop && (!bin_near || quiet);
  assign quiet = (quiet_q == 5'(SettleCycles));
  assign hold_ops = careful_q && !quiet;
  assign area_stop = careful_q && quiet && reach[careful_cw_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q         <= '0;
      careful_q       <= 1'b0;
      careful_cw_q    <= '0;
      careful_chunk_q <= '0;
      area_full_q     <= 1'b0;
      cuts_q          <= '0;
      cut_held_q      <= 1'b0;
    end else if (state_q == L_INIT0) begin
      quiet_q     <= '0;
      careful_q   <= 1'b0;
      area_full_q <= 1'b0;
      cuts_q      <= '0;
    end else begin
      if (bin_fire || mq_byte_valid_i || byte_held) begin
        quiet_q <= '0;
      end else if (!quiet) begin
        quiet_q <= quiet_q + 1'b1;
      end
      if (bin_fire) begin
        careful_q       <= bin_near;
        careful_cw_q    <= cw;
        careful_chunk_q <= chunk_q;
      end
      if (area_stop && (state_q inside {L_RUN, L_CUT, L_FLUSH})) area_full_q <= 1'b1;
      if (cut_fire) cuts_q <= cuts_q + 1'b1;
      cut_held_q <= cut_offer && !cut_fire;
    end
  end

  // A stop on the cap or a full area empties the pipeline, but never while a
  // bin is offered and not yet taken, so the op handshake is kept. The cap
  // drops the chunk that holds its last bin, whose cut the emitter never
  // offers. A full area keeps its chunk only if that chunk's cut was already
  // sent. Either way the group closes on the last cut sent, and a group with
  // none goes to the close stage hollow.
  logic stop_now, stopping;
  assign stopping = cap_hit || area_stop;
  assign stop_now = stopping && (!mq_op_valid_o || mq_op_ready_i);
  assign cut_open = !careful_q || (chunk_q == careful_chunk_q) || (quiet && !reach[careful_cw_q]);
  assign cut_fire = op_fire && (cut_offer || (state_q == L_CUT));

  assign walk_load = (state_q == L_RUN) && w_more_q && walk_load_free && !stopping &&
      (walk_inflight <= dep_limit);

  assign zero_cap = !job_q.lossless && (job_q.bin_cap == '0);
  // the last distortion of the previous group is out before the next starts
  assign group_init = (state_q == L_INIT2) && !dist_busy;
  // the class tables read the job until they are ready
  assign close_take = ((state_q == L_FLUSH) && op_fire) ||
      ((state_q == L_EMPTY) && back_cur_q && tables_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= L_IDLE;
      job_q         <= '0;
      top_q         <= '0;
      w_t_q         <= '0;
      w_q_q         <= '0;
      w_s_q         <= '0;
      w_more_q      <= 1'b0;
      e_t_q         <= '0;
      e_r_q         <= '0;
      sizes_q       <= '0;
      offsets_q     <= '0;
      num_classes_q <= '0;
      chunk_q       <= '0;
      empty_q       <= 1'b0;
      cfg_q         <= '0;
    end else begin
      unique case (state_q)
        L_IDLE: begin
          if (bank_state_q[code_sel_q] == BANK_READY) state_q <= L_INIT0;
        end
        L_INIT0: begin
          job_q <= bank_info_q[code_sel_q].job;
          top_q <= bank_info_q[code_sel_q].top;
          w_t_q <= bank_info_q[code_sel_q].top;
          e_t_q <= bank_info_q[code_sel_q].top;
          sizes_q <= sizes_d;
          num_classes_q <= ClassW'((int'(bank_info_q[code_sel_q].job.ls) + 1) *
                                   (int'(bank_info_q[code_sel_q].job.lxy) + 1));
          empty_q <= (bank_info_q[code_sel_q].top == TopEmpty);
          w_q_q <= '0;
          w_s_q <= '0;
          e_r_q <= '0;
          chunk_q <= '0;
          state_q <= L_INIT1;
        end
        L_INIT1: begin
          offsets_q <= offsets_d;
          cfg_q     <= make_cfg(w_t_q, '0, '0, job_q.ls, job_q.lxy, sizes_q, offsets_d);
          w_more_q  <= (w_t_q != '0) || (num_classes_q != ClassW'(1));
          state_q   <= L_INIT2;
        end
        L_INIT2: if (group_init) state_q <= empty_q ? L_EMPTY : L_START;
        L_START: if (op_fire) state_q <= zero_cap ? L_CUT : L_RUN;
        L_RUN: begin
          if (cut_offer) begin
            if (cut_fire) begin
              if (e_last || stopping || rate_reached) begin
                state_q <= L_FLUSH;
              end else begin
                chunk_q <= chunk_q + 1'b1;
                e_r_q   <= (e_r_q == num_classes_q - 1'b1) ? '0 : e_r_q + 1'b1;
                if (e_r_q == num_classes_q - 1'b1) e_t_q <= e_t_q - 1'b1;
              end
            end
          end else if (area_stop || (cap_hit && stop_now)) begin
            state_q <= L_FLUSH;
          end
        end
        L_CUT:   if (op_fire) state_q <= L_FLUSH;
        L_FLUSH: if (op_fire) state_q <= L_IDLE;
        L_EMPTY: if (close_take) state_q <= L_IDLE;
        default: state_q <= L_IDLE;
      endcase
      if (walk_load) begin
        w_t_q    <= t_next;
        w_q_q    <= q_next;
        w_s_q    <= s_next;
        w_more_q <= !w_last_next;
      end
    end
  end

  // The walker takes the first chunk as soon as the group starts, ahead of
  // the mqc's start, which waits for the previous group's flush to end.
  assign chunk_load = ((state_q == L_START) && first_load_q) || walk_load;
  assign load_cfg = (state_q == L_START) ? cfg_q : cfg_next;
  // the walker may hold later chunks when a stop closes the group
  assign kill = ((state_q == L_RUN) && !cut_offer && stop_now) || (state_q == L_FLUSH);

  // The bank is free once the walker is done with it: every chunk loaded and
  // read, or the rest dropped by a stop.
  assign walk_done = !walk_busy && !first_load_q &&
      ((state_q inside {L_CUT, L_FLUSH}) || ((state_q == L_RUN) && !w_more_q));
  assign bank_release = (bank_state_q[code_sel_q] == BANK_BUSY) && (state_q != L_IDLE) &&
      (walk_done || close_take);

  // The close stage starts the class tables and the store on a group once it
  // has passed the previous one on.
  assign back_init = (group_init || back_pending_q) && close_idle;

  // First chunk, back of the group, and the bank-hold count. The count runs
  // from the clock after L_INIT0, so the bank-hold time is two more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_load_q   <= 1'b0;
      back_cur_q     <= 1'b0;
      back_pending_q <= 1'b0;
      cycles_q       <= '0;
    end else begin
      if (group_init) first_load_q <= !empty_q && !zero_cap;
      else if (state_q == L_START) first_load_q <= 1'b0;
      if (back_init) begin
        back_cur_q     <= 1'b1;
        back_pending_q <= 1'b0;
      end else if (group_init) begin
        back_pending_q <= 1'b1;
      end
      if (close_take) back_cur_q <= 1'b0;
      if (state_q == L_INIT0) begin
        cycles_q <= '0;
      end else if ((state_q != L_IDLE) && (bank_state_q[code_sel_q] == BANK_BUSY) &&
                   (cycles_q != '1)) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  assign hold_cycles = (cycles_q >= CycleW'('1) - CycleW'(2)) ? '1 : cycles_q + CycleW'(2);

  // ---------------------------------------------------------------------------
  // Walker, emitter and distortion
  // ---------------------------------------------------------------------------

  node_bins_t node;
  logic node_valid, node_ready;
  logic bin_valid, bin_ready, bin;
  logic [MqCtxW-1:0] bin_cx;
  logic dist_valid;
  dist_kind_e dist_kind;
  logic [UW-1:0] dist_u;

  ith_bpc_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .group_init_i(group_init),
      .init_cfg_i  (cfg_q),
      .chunk_load_i(chunk_load),
      .load_cfg_i  (load_cfg),
      .load_free_o (walk_load_free),
      .inflight_o  (walk_inflight),
      .kill_i      (kill),
      .busy_o      (walk_busy),
      .bank_req_o  (bank_req),
      .bank_addr_o (bank_addr),
      .bank_rdata_i(bank_word),
      .node_valid_o(node_valid),
      .node_ready_i(node_ready),
      .node_o      (node)
  );

  // The cap is the group's rate cap in bits, and it may code twice as many bins.
  logic [BinCountW-1:0] bin_limit;
  assign bin_limit = job_q.bin_cap << 1;

  ith_bpc_emit u_emit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .group_init_i(group_init),
      .kill_i      (kill),
      .lossless_i  (job_q.lossless),
      .cap_i       (bin_limit),
      .node_valid_i(node_valid),
      .node_ready_o(node_ready),
      .node_i      (node),
      .bin_valid_o (bin_valid),
      .bin_ready_i (bin_ready),
      .bin_cx_o    (bin_cx),
      .bin_o       (bin),
      .cut_valid_o (emit_cut),
      .cut_take_i  (cut_fire && (state_q == L_RUN)),
      .dist_valid_o(dist_valid),
      .dist_kind_o (dist_kind),
      .dist_u_o    (dist_u),
      .busy_o      (emit_busy),
      .cap_hit_o   (cap_hit)
  );

  ith_bpc_rate u_rate (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lossless_i(job_q.lossless),
      .cap_i     (job_q.bin_cap),
      .op_fire_i (op_fire),
      .op_i      (mq_op_o),
      .open_o    (rate_open),
      .reached_o (rate_reached)
  );

  logic dist_out_valid;
  logic [ChunkW-1:0] dist_out_chunk;
  logic [DistW-1:0] dist_out;

  ith_bpc_dist u_dist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .group_init_i(group_init),
      .t_i         (e_t_q),
      .bin_valid_i (dist_valid),
      .kind_i      (dist_kind),
      .u_i         (dist_u),
      .mark_i      (cut_fire),
      .chunk_i     (chunk_q),
      .busy_o      (dist_busy),
      .out_valid_o (dist_out_valid),
      .out_chunk_o (dist_out_chunk),
      .out_dist_o  (dist_out)
  );

  // ---------------------------------------------------------------------------
  // Coder ops
  // ---------------------------------------------------------------------------

  assign cw = (job_q.prog == PROG_RES) ? e_r_q : '0;

  always_comb begin
    mq_op_o = '0;
    mq_op_valid_o = 1'b0;
    bin_ready = 1'b0;
    unique case (state_q)
      L_START: begin
        mq_op_valid_o = 1'b1;
        mq_op_o.op = MQ_START;
      end
      L_CUT: begin
        mq_op_valid_o = back_cur_q;
        mq_op_o.op = MQ_CUT;
        mq_op_o.cw = cw;
        mq_op_o.chunk = chunk_q;
      end
      // a group capped before its first cut can get here ahead of the close stage
      L_FLUSH: begin
        mq_op_valid_o = back_cur_q && !hold_ops && tables_ready;
        mq_op_o.op = MQ_FLUSH;
        mq_op_o.chunk = chunk_q;
      end
      L_RUN: begin
        mq_op_o.cw = cw;
        if (cut_offer) begin
          mq_op_valid_o = 1'b1;
          mq_op_o.op = MQ_CUT;
          mq_op_o.chunk = chunk_q;
        end else begin
          mq_op_valid_o = bin_valid && bin_open;
          bin_ready = mq_op_ready_i && bin_open;
          mq_op_o.op = MQ_BIN;
          mq_op_o.cx = bin_cx;
          mq_op_o.bin = bin;
        end
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Close stage
  // ---------------------------------------------------------------------------

  close_rec_t close_rec;
  always_comb begin
    close_rec             = '0;
    close_rec.job         = job_q;
    close_rec.top         = top_q;
    close_rec.empty       = empty_q;
    close_rec.num_classes = num_classes_q;
    close_rec.cuts        = cuts_q;
    close_rec.hollow      = !empty_q && (cuts_q == '0);
    close_rec.area_full   = area_full_q;
    close_rec.cycles      = hold_cycles;
  end

  ith_bpc_close u_close (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_i         (live_q),
      .back_init_i    (back_init),
      .job_i          (job_q),
      .sizes_i        (sizes_q),
      .tables_ready_o (tables_ready),
      .idle_o         (close_idle),
      .take_i         (close_take),
      .take_rec_i     (close_rec),
      .dist_busy_i    (dist_busy),
      .dist_valid_i   (dist_out_valid),
      .dist_chunk_i   (dist_out_chunk),
      .dist_i         (dist_out),
      .mq_byte_valid_i(mq_byte_valid_i),
      .mq_byte_ready_o(mq_byte_ready_o),
      .mq_byte_i      (mq_byte_i),
      .mq_len_valid_i (mq_len_valid_i),
      .mq_len_ready_o (mq_len_ready_o),
      .mq_len_i       (mq_len_i),
      .mq_flush_done_i(mq_flush_done_i),
      .byte_held_o    (byte_held),
      .near_o         (store_near),
      .reach_o        (store_reach),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_req_o       (wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data_o),
      .wr_done_i      (wr_done_i),
      .cut_valid_o    (cut_valid_o),
      .cut_ready_i    (cut_ready_i),
      .cut_o          (cut_o),
      .done_valid_o   (done_valid_o),
      .done_ready_i   (done_ready_i),
      .done_o         (done_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(fill_free_bank, node_valid_i != '0 |-> bank_state_q[fill_sel_q] == BANK_FREE)
  `ITH_ASSERT(fill_parity_0, node_valid_i[0] |-> !node_i[0].addr[0])
  `ITH_ASSERT(fill_parity_1, node_valid_i[1] |-> node_i[1].addr[0])
  `ITH_ASSERT(read_own_bank, bank_req |-> bank_state_q[code_sel_q] == BANK_BUSY)
  `ITH_ASSERT(
      read_in_group,
      bank_req |-> (GaddrW + 1)'(bank_addr) < (GaddrW + 1)'({job_q.nb_m1, 6'd0}) + (GaddrW + 1)'(64))
  `ITH_ASSERT(ops_only_coding, mq_op_valid_o |-> state_q inside {L_START, L_RUN, L_CUT, L_FLUSH})
  // a capped group ends on the cut of the chunk before the one it stopped in
  `ITH_ASSERT(no_cut_after_cap, cap_hit |-> !cut_fire)
  // the rate flags follow a new cap one clock late
  `ITH_ASSERT(cap_fixed_while_coding, state_q inside {L_START, L_RUN} |-> $stable(job_q.bin_cap))
  `ITH_ASSERT(rate_stop_lossy_only, rate_reached |-> !job_q.lossless)
  `ITH_COVER(group_ends_on_rate_cap, cut_fire && (state_q == L_RUN) && rate_reached && !e_last)
  `ITH_COVER(cut_waits_for_coded_bits,
             (state_q == L_RUN) && emit_cut && cut_open && back_cur_q && !rate_open && !cut_held_q)
  `ITH_ASSERT(capped_group_ends_at_chunk_end,
              close_take && cap_hit |-> cuts_q == (ChunkW + 1)'(chunk_q))
  `ITH_ASSERT(cut_state_only_for_zero_cap, state_q == L_CUT |-> zero_cap && (chunk_q == '0))
  // a codeword reaches its area only through a bin sent one at a time
  `ITH_ASSERT(
      area_reached_carefully,
      (state_q == L_RUN) && quiet |-> ((reach & ~(MaxClasses'(1) << careful_cw_q)) == '0) && (careful_q || (reach == '0)))
  `ITH_ASSERT(chunks_bounded, chunk_q < ChunkW'(MaxChunks))
  `ITH_ASSERT(bitplane_in_group, state_q inside {L_RUN, L_CUT} |-> e_t_q <= top_q)
  `ITH_ASSERT(class_in_range, state_q inside {L_RUN, L_CUT} |-> e_r_q < num_classes_q)
  `ITH_ASSERT(walker_ahead, walk_load |-> w_t_q <= e_t_q)
  `ITH_ASSERT(group_starts_idle, group_init |-> !walk_busy && !emit_busy)
  `ITH_ASSERT(take_when_closed, close_take |-> close_idle && back_cur_q)
  // tables_ready leaves out the table start, which never falls where it is read
  `ITH_ASSERT(flush_after_table_start, (state_q == L_FLUSH) && back_cur_q |-> !back_init)
  `ITH_ASSERT(empty_after_table_start, (state_q == L_EMPTY) && back_cur_q |-> !back_init)
  `ITH_ASSERT(
      bank_held_to_walk_end,
      state_q inside {L_INIT0, L_INIT1, L_INIT2, L_START, L_EMPTY} |-> bank_state_q[code_sel_q] == BANK_BUSY)
  `ITH_ASSERT(no_read_after_release, walk_done |-> !bank_req && !chunk_load)
  `ITH_ASSERT_HANDSHAKE(op_out, mq_op_valid_o, mq_op_ready_i, mq_op_o)
  `ITH_ASSERT_KNOWN(op_valid_known, mq_op_valid_o)

endmodule
