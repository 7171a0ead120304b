// Close stage of one lane. The coder hands a group over once its flush op is
// taken, and from then on the group needs no bank: we wait here for the mqc to
// finish the flush, for the last lengths and distortions and for the store to
// take the last bytes, write the partial beats, and pass the group to the
// report stage, which sends the cutoffs and the length table. Bytes of the
// next group are held at the mqc port from the flush done until the class
// tables and the store start on that group.

module ith_bpc_close
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        live_i,
    // next group's tables and store
    input  logic                        back_init_i,
    // verilator lint_off UNUSEDSIGNAL
    // the tables need the geometry, the store the tag and the order
    input  lane_job_t                   job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  band_tab_t                   sizes_i,
    output logic                        tables_ready_o,
    output logic                        idle_o,
    // group taken from the coder
    input  logic                        take_i,
    input  close_rec_t                  take_rec_i,
    // distortion
    input  logic                        dist_busy_i,
    input  logic                        dist_valid_i,
    input  logic       [    ChunkW-1:0] dist_chunk_i,
    input  logic       [     DistW-1:0] dist_i,
    // arithmetic coder
    input  logic                        mq_byte_valid_i,
    output logic                        mq_byte_ready_o,
    input  mq_byte_t                    mq_byte_i,
    input  logic                        mq_len_valid_i,
    output logic                        mq_len_ready_o,
    input  mq_len_t                     mq_len_i,
    input  logic                        mq_flush_done_i,
    output logic                        byte_held_o,
    output logic       [MaxClasses-1:0] near_o,
    output logic       [MaxClasses-1:0] reach_o,
    // coded store writes
    output logic                        wr_req_valid_o,
    input  logic                        wr_req_ready_i,
    output mem_req_t                    wr_req_o,
    output logic                        wr_data_valid_o,
    input  logic                        wr_data_ready_i,
    output mem_wdata_t                  wr_data_o,
    input  logic                        wr_done_i,
    // results
    output logic                        cut_valid_o,
    input  logic                        cut_ready_i,
    output cutoff_t                     cut_o,
    output logic                        done_valid_o,
    input  logic                        done_ready_i,
    output lane_done_t                  done_o
);

  `include "ith_assert.svh"

  localparam int unsigned OutstandingW = 8;

  typedef enum logic [1:0] {
    C_IDLE,
    C_WAIT,
    C_DRAIN,
    C_PASS
  } close_state_e;

  close_state_e state_q;
  close_rec_t rec_q;
  logic [ChunkW:0] lens_q;
  logic flush_seen_q, bytes_open_q, dist_clear_q;
  logic [CtxW+SlotW-1:0] tag_q;
  prog_e prog_q;
  logic tables_ready, tables_built, byte_held, byte_room, drained, words_done, report_done;
  logic len_fire, len_over, wait_done, coded, hand_over, tail_free, tail_finish;
  logic [OutstandingW-1:0] outstanding_q;

  // ---------------------------------------------------------------------------
  // Group bookkeeping
  // ---------------------------------------------------------------------------

  // tag and order of the group whose bytes the store takes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q  <= '0;
      prog_q <= PROG_RES;
    end else if (back_init_i) begin
      tag_q  <= {job_i.ctx, job_i.slot};
      prog_q <= job_i.prog;
    end
  end

  // Every byte of a group has left the mqc when its flush done comes, and a
  // byte of the next group takes a few more clocks. From then on the port is
  // shut until the store has closed the group and started the next one. An
  // empty group sends no bytes and shuts it when it is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lens_q       <= '0;
      flush_seen_q <= 1'b0;
      bytes_open_q <= 1'b0;
      dist_clear_q <= 1'b0;
    end else begin
      if (back_init_i) lens_q <= '0;
      else if (len_fire) lens_q <= lens_q + 1'b1;
      if (take_i) flush_seen_q <= 1'b0;
      else if (mq_flush_done_i) flush_seen_q <= 1'b1;
      if (back_init_i) bytes_open_q <= 1'b1;
      else if (mq_flush_done_i || (take_i && take_rec_i.empty)) bytes_open_q <= 1'b0;
      if (take_i) dist_clear_q <= 1'b0;
      else if (!dist_busy_i) dist_clear_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else if (take_i) begin
      rec_q <= take_rec_i;
    end
  end

  assign wait_done = (state_q == C_WAIT) && tables_ready &&
      (rec_q.empty || (flush_seen_q && (lens_q == rec_q.cuts) && (dist_clear_q || !dist_busy_i) &&
                       !byte_held));
  assign coded = (state_q == C_DRAIN) && drained;
  assign hand_over = (coded || (state_q == C_PASS)) && tail_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
    end else begin
      unique case (state_q)
        C_IDLE:  if (take_i) state_q <= C_WAIT;
        C_WAIT:  if (wait_done) state_q <= C_DRAIN;
        C_DRAIN: if (drained) state_q <= tail_free ? C_IDLE : C_PASS;
        C_PASS:  if (tail_free) state_q <= C_IDLE;
        default: state_q <= C_IDLE;
      endcase
    end
  end

  assign idle_o = (state_q == C_IDLE);
  // The lane reads this only for the flush or the empty close of a group whose
  // tables were started earlier, so it gets the busy flop without the start.
  // Through the start, the distortion stage's busy reached the coder's op
  // valid, which did not fit in a clock with the lane and the mqc apart.
  assign tables_ready_o = tables_built;

  // ---------------------------------------------------------------------------
  // Class tables
  // ---------------------------------------------------------------------------

  logic [MaxClasses-1:0][4:0] widths;
  logic [MaxClasses-1:0][AreaW-1:0] area_lo, area_size;
  logic [AreaW-1:0] areas_end;
  logic [4:0] width_quality;
  logic [ChunkW:0] top_word;
  logic [OffsetW-1:0] group_base;

  // the coder keeps the job steady until the tables are ready
  ith_bpc_classes u_classes (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (back_init_i),
      .sizes_i        (sizes_i),
      .ls_i           (job_i.ls),
      .lxy_i          (job_i.lxy),
      .nb_m1_i        (job_i.nb_m1),
      .group_i        (job_i.group),
      .ready_o        (tables_ready),
      .built_o        (tables_built),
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
  assign mq_len_ready_o = tables_ready && live_i;
  assign len_fire = mq_len_valid_i && mq_len_ready_o;
  assign len_over = (prog_q == PROG_QUAL) ? (mq_len_i.len > CwLenW'(areas_end)) :
      (mq_len_i.len > CwLenW'(area_size[mq_len_i.cw]));

  // ---------------------------------------------------------------------------
  // Report stage
  // ---------------------------------------------------------------------------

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
    logic                       hollow;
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
  logic  code_bank_q;
  logic tail_busy_q, tail_go_q, tail_sent_q, done_pend_q;
  logic [OutstandingW-1:0] tail_resp_q;
  logic burst_req_last, last_req_fire;
  logic [CtxW+SlotW-1:0] burst_tag;

  assign tail_free = !tail_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q      <= '0;
      code_bank_q <= 1'b0;
    end else if (hand_over) begin
      tail_q.ctx           <= rec_q.job.ctx;
      tail_q.epoch         <= rec_q.job.epoch;
      tail_q.slot          <= rec_q.job.slot;
      tail_q.group         <= rec_q.job.group;
      tail_q.lane          <= rec_q.job.lane;
      tail_q.prog          <= rec_q.job.prog;
      tail_q.layers_m1     <= rec_q.job.layers_m1;
      tail_q.top           <= rec_q.top;
      tail_q.empty         <= rec_q.empty;
      // the last cutoff sent, chunk 0 for a hollow group
      tail_q.last_chunk    <= rec_q.hollow ? '0 : ChunkW'(rec_q.cuts - 1'b1);
      tail_q.hollow        <= rec_q.hollow;
      tail_q.num_classes   <= rec_q.num_classes;
      tail_q.widths        <= widths;
      tail_q.width_quality <= width_quality;
      tail_q.top_word      <= top_word;
      tail_q.areas_end     <= areas_end;
      tail_q.group_base    <= group_base;
      tail_q.cycles        <= rec_q.cycles;
      tail_q.area_full     <= rec_q.area_full;
      tail_q.bank          <= code_bank_q;
      code_bank_q          <= !code_bank_q;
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
      .dist_valid_i   (dist_valid_i),
      .dist_chunk_i   (dist_chunk_i),
      .dist_i         (dist_i),
      .read_bank_i    (tail_q.bank),
      .start_i        (tail_go_q),
      .empty_i        (tail_q.empty),
      .hollow_i       (tail_q.hollow),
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

  // ---------------------------------------------------------------------------
  // Store writer
  // ---------------------------------------------------------------------------

  assign mq_byte_ready_o = byte_room && live_i && bytes_open_q;
  assign byte_held_o = byte_held;

  logic beat_valid, beat_ready, beat_last;
  logic [CtxW+SlotW-1:0] beat_tag;
  logic [OffsetW-1:0] beat_offset;
  logic [AxiDataW-1:0] beat_data;
  logic [AxiStrbW-1:0] beat_strb;

  ith_bpc_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_init_i  (back_init_i),
      .tables_ready_i(tables_ready && live_i),
      .group_tag_i   (tag_q),
      .prog_i        (prog_q),
      .area_lo_i     (area_lo),
      .area_size_i   (area_size),
      .areas_end_i   (areas_end),
      .group_base_i  (group_base),
      .byte_valid_i  (mq_byte_valid_i && live_i && bytes_open_q),
      .byte_ready_o  (byte_room),
      .byte_i        (mq_byte_i),
      .byte_held_o   (byte_held),
      .near_o        (near_o),
      .reach_o       (reach_o),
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

  `ITH_ASSERT(take_when_idle, take_i |-> state_q == C_IDLE)
  `ITH_ASSERT(tables_start_when_idle, back_init_i |-> state_q == C_IDLE)
  // The hand-off of the byte port relies on this gap. dv/formal/flush_byte
  // proves it at the coder's outputs.
  `ITH_ASSERT(no_byte_at_flush_done, mq_flush_done_i |-> !mq_byte_valid_i)
  `ITH_ASSERT(flush_done_after_take, mq_flush_done_i |-> state_q == C_WAIT && !rec_q.empty)
  `ITH_ASSERT(length_in_area, len_fire |-> !len_over)
  `ITH_ASSERT(len_of_closing_group,
              len_fire && state_q != C_IDLE |-> (ChunkW + 1)'(mq_len_i.chunk) < rec_q.cuts)
  `ITH_ASSERT(lengths_bounded, state_q != C_IDLE |-> lens_q <= rec_q.cuts)
  `ITH_ASSERT(cut_before_close,
              take_i |-> take_rec_i.empty || ((take_rec_i.cuts != '0) != take_rec_i.hollow))
  `ITH_ASSERT(outstanding_bounded, outstanding_q <= OutstandingW'(MaxOutstanding))
  `ITH_ASSERT(no_done_without_write, wr_done_i |-> outstanding_q != '0)
  `ITH_ASSERT(last_request_of_stage, last_req_fire |-> tail_busy_q && !tail_sent_q)
  `ITH_ASSERT(stage_responses_bounded, tail_resp_q <= outstanding_q)
  `ITH_ASSERT(responses_of_record, resp_left_q <= outstanding_q)
  `ITH_ASSERT_HANDSHAKE(done_out, done_valid_o, done_ready_i, done_o)
  `ITH_ASSERT_KNOWN(cut_valid_known, cut_valid_o)

endmodule
