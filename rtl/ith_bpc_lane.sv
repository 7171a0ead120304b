// One coder lane. Two banks of nodes are filled and coded in turn. For the
// bank being coded, the control below loads the chunks into the walker in
// quality order (bitplane from the top, then class), ahead of the coder, and
// the emitter sends their bins to the mqc, closing every chunk with a cutoff
// when its last node is through. Once the mqc has resolved every length and
// the partial beats are written, the bank is free and the group moves to the
// report stage, which sends the cutoffs to rda and the length table to the
// coded store while the next group is coded.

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
  localparam int unsigned OutstandingW = 8;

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
    L_WAIT,
    L_CLOSE,
    L_PASS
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
  logic empty_q, flush_seen_q;
  logic [ChunkW:0] lens_q;
  logic [CycleW-1:0] cycles_q, hold_cycles;
  chunk_cfg_t cfg_q;
  logic group_init, chunk_load, kill;
  logic walk_busy, emit_busy, emit_cut, dist_busy, cap_hit, area_stop;
  logic len_fire, len_over;
  logic [ChunkW-1:0] report_last;
  logic report_done, words_done, tables_ready, drained, byte_held, byte_room;
  logic coded, hand_over, tail_free, tail_finish;
  logic code_bank_q;
  logic [OutstandingW-1:0] outstanding_q;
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
  assign op_fire   = mq_op_valid_o && mq_op_ready_i;
  assign cut_offer = (state_q == L_RUN) && emit_cut && cut_open;

  // Full codeword areas. Once a codeword is near its area, each of its bins
  // waits until the coder has been quiet for SettleCycles, and so does every
  // op after such a bin except the cut of its own chunk. The store's count
  // then tells whether that bin was the one that filled the area.
  logic [MaxClasses-1:0] near, reach;
  logic [ClassW-1:0] careful_cw_q;
  logic [ChunkW-1:0] careful_chunk_q;
  logic careful_q, area_full_q, quiet;
  logic [4:0] quiet_q;
  logic bin_fire, bin_near, bin_open;
  logic [ChunkW:0] cuts_q;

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
    end
  end

  // A stop on the cap or a full area empties the pipeline, but never while a
  // bin is offered and not yet taken, so the op handshake is kept. A cap
  // closes the current chunk. A full area keeps its chunk only if that chunk's
  // cut was already sent.
  logic stop_now, stopping;
  assign stopping = cap_hit || area_stop;
  assign stop_now = stopping && (!mq_op_valid_o || mq_op_ready_i);
  assign cut_open = !careful_q || (chunk_q == careful_chunk_q) || (quiet && !reach[careful_cw_q]);
  assign cut_fire = op_fire && (cut_offer || (state_q == L_CUT));

  assign walk_load = (state_q == L_RUN) && w_more_q && walk_load_free && !stopping &&
      (walk_inflight <= dep_limit);

  logic lens_complete, wait_done;
  assign lens_complete = (lens_q == cuts_q);
  assign wait_done = (state_q == L_WAIT) && tables_ready &&
      (empty_q || (flush_seen_q && lens_complete && !dist_busy && !mq_byte_valid_i && !byte_held));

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
        L_INIT2: state_q <= empty_q ? L_WAIT : L_START;
        L_START: begin
          if (op_fire) begin
            if (!job_q.lossless && (job_q.bin_cap == '0)) begin
              state_q <= L_CUT;
            end else begin
              state_q <= L_RUN;
            end
          end
        end
        L_RUN: begin
          if (cut_offer) begin
            if (cut_fire) begin
              if (e_last || stopping) begin
                state_q <= L_FLUSH;
              end else begin
                chunk_q <= chunk_q + 1'b1;
                e_r_q   <= (e_r_q == num_classes_q - 1'b1) ? '0 : e_r_q + 1'b1;
                if (e_r_q == num_classes_q - 1'b1) e_t_q <= e_t_q - 1'b1;
              end
            end
          end else if (area_stop) begin
            state_q <= L_FLUSH;
          end else if (cap_hit && stop_now) begin
            state_q <= L_CUT;
          end
        end
        L_CUT:   if (op_fire) state_q <= L_FLUSH;
        L_FLUSH: if (op_fire) state_q <= L_WAIT;
        L_WAIT:  if (wait_done) state_q <= L_CLOSE;
        L_CLOSE: begin
          if (drained) state_q <= tail_free ? L_IDLE : L_PASS;
        end
        L_PASS:  if (tail_free) state_q <= L_IDLE;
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

  assign group_init = (state_q == L_INIT2);
  // the walker loads the first chunk in the clock that the start is taken
  assign chunk_load = (op_fire && (state_q == L_START) && (job_q.lossless || (job_q.bin_cap != '0))) ||
      walk_load;
  assign load_cfg = (state_q == L_START) ? cfg_q : cfg_next;
  // the walker may hold later chunks when a stop closes the group
  assign kill = ((state_q == L_RUN) && !cut_offer && stop_now) || (state_q == L_FLUSH);
  // The bank is held until the group's coding is closed: every length is in
  // and every partial beat has left for the burst builder. The report stage
  // then takes the group as soon as it is free.
  assign coded = (state_q == L_CLOSE) && drained;
  assign bank_release = coded;
  assign hand_over = (coded || (state_q == L_PASS)) && tail_free;

  // Flush completion, lengths and the group's lane cycles. The count runs
  // from the clock after L_INIT0, so the bank-hold time is two more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_seen_q <= 1'b0;
      lens_q       <= '0;
      cycles_q     <= '0;
      code_bank_q  <= 1'b0;
    end else begin
      if (state_q == L_INIT0) begin
        flush_seen_q <= 1'b0;
        lens_q       <= '0;
        cycles_q     <= '0;
      end else begin
        if (mq_flush_done_i) flush_seen_q <= 1'b1;
        if (len_fire) lens_q <= lens_q + 1'b1;
        if (!(state_q inside {L_IDLE, L_PASS}) && (cycles_q != '1)) begin
          cycles_q <= cycles_q + 1'b1;
        end
      end
      if (hand_over) code_bank_q <= !code_bank_q;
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

  ith_bpc_emit u_emit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .group_init_i(group_init),
      .kill_i      (kill),
      .lossless_i  (job_q.lossless),
      .cap_i       (job_q.bin_cap),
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
        mq_op_valid_o = 1'b1;
        mq_op_o.op = MQ_CUT;
        mq_op_o.cw = cw;
        mq_op_o.chunk = chunk_q;
      end
      L_FLUSH: begin
        mq_op_valid_o = !hold_ops;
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
  // Class tables, report stage and store writer
  // ---------------------------------------------------------------------------

  logic [MaxClasses-1:0][4:0] widths;
  logic [MaxClasses-1:0][AreaW-1:0] area_lo, area_size;
  logic [AreaW-1:0] areas_end;
  logic [4:0] width_quality;
  logic [ChunkW:0] top_word;
  logic [OffsetW-1:0] group_base;

  ith_bpc_classes u_classes (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (group_init),
      .sizes_i        (sizes_q),
      .ls_i           (job_q.ls),
      .lxy_i          (job_q.lxy),
      .nb_m1_i        (job_q.nb_m1),
      .group_i        (job_q.group),
      .ready_o        (tables_ready),
      .width_o        (widths),
      .area_lo_o      (area_lo),
      // verilator lint_off PINCONNECTEMPTY
      // the store compares positions with the sizes
      .area_hi_o      (),
      // verilator lint_on PINCONNECTEMPTY
      .area_size_o    (area_size),
      .areas_end_o    (areas_end),
      .width_quality_o(width_quality),
      .top_word_o     (top_word),
      .group_base_o   (group_base)
  );

  // Lengths wait for the class table, which sizes the areas. A stop on a full
  // area keeps every resolved length inside its area.
  assign mq_len_ready_o = tables_ready && live_q;
  assign len_fire = mq_len_valid_i && mq_len_ready_o;
  assign len_over = (job_q.prog == PROG_QUAL) ? (mq_len_i.len > CwLenW'(areas_end)) :
      (mq_len_i.len > CwLenW'(area_size[mq_len_i.cw]));

  // the last cutoff sent, none only for an empty group
  assign report_last = ChunkW'(cuts_q - 1'b1);

  // group held by the report stage
  typedef struct packed {
    logic [CtxW-1:0]            ctx;
    logic [EpochW-1:0]          epoch;
    logic [SlotW-1:0]           slot;
    logic [GroupW-1:0]          group;
    logic [LaneW-1:0]           lane;
    prog_e                      prog;
    logic [LayerW-1:0]          layers_m1;
    logic [BitplaneW-1:0]       top;
    logic                       empty;
    logic [ChunkW-1:0]          last_chunk;
    logic [ClassW-1:0]          num_classes;
    logic [MaxClasses-1:0][4:0] widths;
    logic [4:0]                 width_quality;
    logic [ChunkW:0]            top_word;
    logic [AreaW-1:0]           areas_end;
    logic [OffsetW-1:0]         group_base;
    logic [CycleW-1:0]          cycles;
    logic                       area_full;
    logic                       bank;
  } tail_t;

  tail_t tail_q;
  logic [CycleW-1:0] hold_q;
  logic tail_busy_q, tail_go_q, tail_sent_q, done_pend_q;
  logic [OutstandingW-1:0] tail_resp_q;
  logic burst_req_last, last_req_fire;
  logic [CtxW+SlotW-1:0] burst_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (coded) begin
      hold_q <= hold_cycles;
    end
  end

  assign tail_free = !tail_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (hand_over) begin
      tail_q.ctx           <= job_q.ctx;
      tail_q.epoch         <= job_q.epoch;
      tail_q.slot          <= job_q.slot;
      tail_q.group         <= job_q.group;
      tail_q.lane          <= job_q.lane;
      tail_q.prog          <= job_q.prog;
      tail_q.layers_m1     <= job_q.layers_m1;
      tail_q.top           <= top_q;
      tail_q.empty         <= empty_q;
      tail_q.last_chunk    <= report_last;
      tail_q.num_classes   <= num_classes_q;
      tail_q.widths        <= widths;
      tail_q.width_quality <= width_quality;
      tail_q.top_word      <= top_word;
      tail_q.areas_end     <= areas_end;
      tail_q.group_base    <= group_base;
      tail_q.cycles        <= coded ? hold_cycles : hold_q;
      tail_q.area_full     <= area_full_q;
      tail_q.bank          <= code_bank_q;
    end
  end

  // The report starts in the clock after the hand-over, from the copy. The
  // stage is done once its last cutoff has left and the burst with its last
  // table beat is requested; from then on its responses are counted.
  assign last_req_fire = wr_req_valid_o && wr_req_ready_i && burst_req_last;
  assign tail_finish   = tail_busy_q && tail_sent_q && report_done && !done_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_busy_q <= 1'b0;
      tail_go_q   <= 1'b0;
      tail_sent_q <= 1'b0;
      tail_resp_q <= '0;
    end else begin
      tail_go_q <= hand_over;
      if (hand_over) begin
        tail_busy_q <= 1'b1;
        tail_sent_q <= 1'b0;
      end else if (tail_finish) begin
        tail_busy_q <= 1'b0;
      end
      if (last_req_fire) begin
        tail_sent_q <= 1'b1;
        tail_resp_q <= outstanding_q + 1'b1 - OutstandingW'(wr_done_i);
      end else if (wr_done_i && (tail_resp_q != '0)) begin
        tail_resp_q <= tail_resp_q - 1'b1;
      end
    end
  end

  logic word_valid, word_ready;
  logic [ChunkW:0] word_index;
  logic [31:0] word;

  ith_bpc_report u_report (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_bank_i   (code_bank_q),
      .len_valid_i    (len_fire),
      .len_chunk_i    (mq_len_i.chunk),
      .len_i          (mq_len_i.len),
      .dist_valid_i   (dist_out_valid),
      .dist_chunk_i   (dist_out_chunk),
      .dist_i         (dist_out),
      .read_bank_i    (tail_q.bank),
      .start_i        (tail_go_q),
      .empty_i        (tail_q.empty),
      .last_chunk_i   (tail_q.last_chunk),
      .num_classes_i  (tail_q.num_classes),
      .prog_i         (tail_q.prog),
      .width_i        (tail_q.widths),
      .width_quality_i(tail_q.width_quality),
      .layers_m1_i    (tail_q.layers_m1),
      .top_word_i     (tail_q.top_word),
      .top_i          (tail_q.top),
      .ctx_i          (tail_q.ctx),
      .epoch_i        (tail_q.epoch),
      .slot_i         (tail_q.slot),
      .group_i        (tail_q.group),
      .cut_valid_o    (cut_valid_o),
      .cut_ready_i    (cut_ready_i),
      .cut_o          (cut_o),
      .word_valid_o   (word_valid),
      .word_ready_i   (word_ready),
      .word_index_o   (word_index),
      .word_o         (word),
      .words_done_o   (words_done),
      .done_o         (report_done)
  );

  assign mq_byte_ready_o = byte_room && live_q;

  logic beat_valid, beat_ready, beat_last;
  logic [CtxW+SlotW-1:0] beat_tag;
  logic [OffsetW-1:0] beat_offset;
  logic [AxiDataW-1:0] beat_data;
  logic [AxiStrbW-1:0] beat_strb;

  ith_bpc_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_init_i  (group_init),
      .tables_ready_i(tables_ready && live_q),
      .group_tag_i   ({job_q.ctx, job_q.slot}),
      .prog_i        (job_q.prog),
      .area_lo_i     (area_lo),
      .area_size_i   (area_size),
      .areas_end_i   (areas_end),
      .group_base_i  (group_base),
      .byte_valid_i  (mq_byte_valid_i && live_q),
      .byte_ready_o  (byte_room),
      .byte_i        (mq_byte_i),
      .byte_held_o   (byte_held),
      .near_o        (near),
      .reach_o       (reach),
      .table_start_i (tail_go_q),
      .table_end_i   (tail_q.areas_end),
      .table_base_i  (tail_q.group_base),
      .table_tag_i   ({tail_q.ctx, tail_q.slot}),
      .table_close_i (words_done),
      // verilator lint_off PINCONNECTEMPTY
      // the last table beat's burst request marks the end instead
      .table_done_o  (),
      // verilator lint_on PINCONNECTEMPTY
      .word_valid_i  (word_valid),
      .word_ready_o  (word_ready),
      .word_index_i  (word_index),
      .word_i        (word),
      .drain_i       (wait_done),
      .drained_o     (drained),
      .beat_valid_o  (beat_valid),
      .beat_ready_i  (beat_ready),
      .beat_tag_o    (beat_tag),
      .beat_last_o   (beat_last),
      .beat_offset_o (beat_offset),
      .beat_data_o   (beat_data),
      .beat_strb_o   (beat_strb)
  );

  logic [ BeatsW-1:0] burst_beats_m1;
  logic [OffsetW-1:0] burst_offset;

  ith_bpc_burst u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .beat_tag_i    (beat_tag),
      .beat_last_i   (beat_last),
      .beat_offset_i (beat_offset),
      .beat_data_i   (beat_data),
      .beat_strb_i   (beat_strb),
      .req_valid_o   (wr_req_valid_o),
      .req_ready_i   (wr_req_ready_i),
      .req_tag_o     (burst_tag),
      .req_last_o    (burst_req_last),
      .req_offset_o  (burst_offset),
      .req_beats_m1_o(burst_beats_m1),
      .data_valid_o  (wr_data_valid_o),
      .data_ready_i  (wr_data_ready_i),
      .data_o        (wr_data_o)
  );

  always_comb begin
    wr_req_o                      = '0;
    {wr_req_o.ctx, wr_req_o.slot} = burst_tag;
    wr_req_o.store                = STORE_CODED;
    wr_req_o.offset               = burst_offset;
    wr_req_o.beats_m1             = burst_beats_m1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(wr_req_valid_o && wr_req_ready_i) -
          OutstandingW'(wr_done_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Done record
  // ---------------------------------------------------------------------------

  // The record waits here for the write responses counted from the group's
  // last request, while the report stage takes the next group. Responses come
  // back in order, so once they are in, every write of the group is done.
  lane_done_t done_rec_q;
  logic [OutstandingW-1:0] resp_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pend_q <= 1'b0;
      done_rec_q  <= '0;
      resp_left_q <= '0;
    end else if (tail_finish) begin
      done_pend_q          <= 1'b1;
      done_rec_q           <= '0;
      done_rec_q.lane      <= tail_q.lane;
      done_rec_q.ctx       <= tail_q.ctx;
      done_rec_q.epoch     <= tail_q.epoch;
      done_rec_q.slot      <= tail_q.slot;
      done_rec_q.group     <= tail_q.group;
      done_rec_q.cycles    <= tail_q.cycles;
      done_rec_q.area_full <= tail_q.area_full;
      resp_left_q          <= tail_resp_q - OutstandingW'(wr_done_i && (tail_resp_q != '0));
    end else begin
      if (wr_done_i && (resp_left_q != '0)) resp_left_q <= resp_left_q - 1'b1;
      if (done_valid_o && done_ready_i) done_pend_q <= 1'b0;
    end
  end

  assign done_valid_o = done_pend_q && (resp_left_q == '0);
  assign done_o = done_rec_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(fill_free_bank, node_valid_i != '0 |-> bank_state_q[fill_sel_q] == BANK_FREE)
  `ITH_ASSERT(fill_parity_0, node_valid_i[0] |-> !node_i[0].addr[0])
  `ITH_ASSERT(fill_parity_1, node_valid_i[1] |-> node_i[1].addr[0])
  `ITH_ASSERT(read_own_bank, bank_req |-> bank_state_q[code_sel_q] == BANK_BUSY)
  `ITH_ASSERT(
      read_in_group,
      bank_req |-> bank_addr < GaddrW'({job_q.nb_m1, 6'd0}) + GaddrW'(64) || job_q.nb_m1 == 8'hff)
  `ITH_ASSERT(ops_only_coding, mq_op_valid_o |-> state_q inside {L_START, L_RUN, L_CUT, L_FLUSH})
  `ITH_ASSERT(len_in_group, mq_len_valid_i |-> mq_len_i.chunk <= chunk_q)
  `ITH_ASSERT(length_in_area, len_fire |-> !len_over)
  `ITH_ASSERT(cut_before_full_area, state_q == L_WAIT && !empty_q |-> cuts_q != '0)
  // a codeword reaches its area only through a bin sent one at a time
  `ITH_ASSERT(
      area_reached_carefully,
      (state_q == L_RUN) && quiet |-> ((reach & ~(MaxClasses'(1) << careful_cw_q)) == '0) && (careful_q || (reach == '0)))
  `ITH_ASSERT(bytes_in_group,
              mq_byte_valid_i |-> state_q inside {L_START, L_RUN, L_CUT, L_FLUSH, L_WAIT})
  `ITH_ASSERT(lengths_bounded, lens_q <= (ChunkW + 1)'(chunk_q) + 1'b1)
  `ITH_ASSERT(chunks_bounded, chunk_q < ChunkW'(MaxChunks))
  `ITH_ASSERT(bitplane_in_group, state_q inside {L_RUN, L_CUT} |-> e_t_q <= top_q)
  `ITH_ASSERT(class_in_range, state_q inside {L_RUN, L_CUT} |-> e_r_q < num_classes_q)
  `ITH_ASSERT(walker_ahead, walk_load |-> w_t_q <= e_t_q)
  `ITH_ASSERT(group_starts_idle, group_init |-> !walk_busy && !emit_busy)
  `ITH_ASSERT(outstanding_bounded, outstanding_q <= OutstandingW'(MaxOutstanding))
  `ITH_ASSERT(no_done_without_write, wr_done_i |-> outstanding_q != '0)
  `ITH_ASSERT(last_request_of_stage, last_req_fire |-> tail_busy_q && !tail_sent_q)
  `ITH_ASSERT(stage_responses_bounded, tail_resp_q <= outstanding_q)
  `ITH_ASSERT(
      bank_held_to_close,
      state_q inside {L_INIT0, L_INIT1, L_INIT2, L_START, L_RUN, L_CUT, L_FLUSH, L_WAIT, L_CLOSE} |-> bank_state_q[code_sel_q] == BANK_BUSY)
  `ITH_ASSERT(responses_of_record, resp_left_q <= outstanding_q)
  `ITH_ASSERT_HANDSHAKE(op_out, mq_op_valid_o, mq_op_ready_i, mq_op_o)
  `ITH_ASSERT_HANDSHAKE(done_out, done_valid_o, done_ready_i, done_o)
  `ITH_ASSERT_KNOWN(op_valid_known, mq_op_valid_o)
  `ITH_ASSERT_KNOWN(cut_valid_known, cut_valid_o)

endmodule
