// Sensor port of ingest. Its input registers feed the framing stage, whose
// entries go to the input FIFO together with the fill and close markers that
// the merge engine expands into whole lines. Opens queue for sched and for the
// merge engine, and the statistics pipeline builds each close record once the
// counts of the segment's last complete line are in.

module ith_ingest_port
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned CtxIndex  = 0,
    // tready rises ReadyHold + 1 clocks after reset release, the last clock
    // being its own register; 0 where the reset comes from a synchronizer
    parameter int unsigned ReadyHold = 1,
    // fed by a job queue: tready follows input FIFO room, and a job's last
    // segment is closed on request
    parameter bit          Archive   = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       s_tvalid_i,
    output logic                       s_tready_o,
    input  logic        [   WordW-1:0] s_tdata_i,
    input  logic        [         1:0] s_tuser_i,
    input  logic                       job_start_i,
    input  logic                       close_i,
    output logic                       open_room_o,
    input  ctx_state_e                 ctx_state_i,
    input  logic                       bil_i,
    input  geom_t                      geom_i,
    input  segcfg_t                    segcfg_i,
    input  logic        [        31:0] line_timeout_i,
    input  logic                       slot_avail_i,
    input  logic        [   SlotW-1:0] slot_id_i,
    input  logic                       slot_pair_i,
    output logic                       open_valid_o,
    input  logic                       open_ready_i,
    output seg_open_t                  open_o,
    input  logic                       open_accepted_i,
    output logic                       close_valid_o,
    input  logic                       close_ready_i,
    output seg_close_t                 close_o,
    output logic                       err_valid_o,
    input  logic                       err_ready_i,
    output err_evt_t                   err_o,
    output ingest_evt_t                evt_o,
    output logic        [        23:0] last_seg_num_o,
    output logic                       head_valid_o,
    input  logic                       head_ready_i,
    output in_entry_t                  head_o,
    output logic                       seg_valid_o,
    input  logic                       seg_ready_i,
    output seg_info_t                  seg_o,
    output logic        [UnitIncW-1:0] unit_inc_o
);

  `include "ith_assert.svh"

  localparam logic [CtxW-1:0] Ctx = CtxW'(CtxIndex);
  localparam int unsigned DataLimit = InFifoDepth - SegQueueDepth;
  // A fed beat reaches the FIFO count four cycles after its tready, and a
  // close marker can join it, so tready falls six entries short of the limit.
  localparam int unsigned FeedMargin = 6;

  // ---------------------------------------------------------------------------
  // Readiness and input registers
  // ---------------------------------------------------------------------------

  // tready is a register reset to zero, so the reset net never reaches the
  // port as data
  logic hold_done;
  logic ready_d, ready_q;
  logic [InFifoCntW-1:0] fifo_count;

  if (ReadyHold > 0) begin : g_hold
    logic [ReadyHold-1:0] hold_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= '0;
      end else begin
        hold_q <= ReadyHold'({hold_q, 1'b1});
      end
    end

    assign hold_done = hold_q[ReadyHold-1];
  end else begin : g_no_hold
    assign hold_done = 1'b1;
  end

  if (Archive) begin : g_feed_ready
    assign ready_d = hold_done && (fifo_count < InFifoCntW'(DataLimit - FeedMargin));
  end else begin : g_sensor_ready
    assign ready_d = hold_done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  assign s_tready_o = ready_q;

  `ITH_ASSERT(tready_after_reset, $rose(s_tready_o) |-> $past(rst_ni, ReadyHold + 1))

  logic beat_q;
  logic close_q;
  logic job_start_q;
  logic slot_avail_q;
  logic [SlotW-1:0] slot_id_q;
  logic slot_pair_q;
  logic [WordW-1:0] data_q;
  logic [1:0] user_q;
  ctx_state_e state_q;
  logic [31:0] timeout_q;
  logic [7:0] w8_m1_q, nb_m1_q;
  segcfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      close_q <= 1'b0;
      job_start_q <= 1'b0;
      slot_avail_q <= 1'b0;
      slot_id_q <= '0;
      slot_pair_q <= 1'b0;
      user_q <= '0;
      state_q <= CTX_DISABLED;
      timeout_q <= '0;
      w8_m1_q <= '0;
      nb_m1_q <= '0;
      cfg_q <= '0;
    end else begin
      beat_q <= s_tvalid_i && s_tready_o;
      close_q <= Archive && close_i;
      job_start_q <= Archive && job_start_i;
      slot_avail_q <= slot_avail_i;
      slot_id_q <= slot_id_i;
      slot_pair_q <= slot_pair_i;
      user_q <= s_tuser_i;
      state_q <= ctx_state_i;
      timeout_q <= line_timeout_i;
      w8_m1_q <= geom_i.w8_m1;
      nb_m1_q <= geom_i.nb_m1;
      cfg_q <= segcfg_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= s_tdata_i;
  end

  // the rest of the geometry matters only downstream, and the order comes
  // latched at enable
  logic unused_geom;
  assign unused_geom = ^{geom_i.ls, geom_i.lxy, geom_i.order, geom_i.prog};

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------

  logic fifo_push;
  in_entry_t fifo_wdata;
  logic fifo_in_ready;
  logic open_push, open_in_ready;
  logic [SlotW-1:0] open_slot;
  logic [SegNumW-1:0] seg_num;
  logic seg_in_ready;
  logic close_pop;
  stat_op_t stat;
  ingest_evt_t evt;
  logic err_a_valid, err_b_valid;
  err_evt_t err_a, err_b;
  logic [UnitIncW-1:0] unit_inc;
  logic seg_open;
  logic [1:0] pending;
  logic [CloseCntW-1:0] owed;

  ith_ingest_frame #(
      .CtxIndex(CtxIndex),
      .Archive (Archive)
  ) u_frame (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .beat_i            (beat_q),
      .data_i            (data_q),
      .user_i            (user_q),
      .close_i           (close_q),
      .job_start_i       (job_start_q),
      .state_i           (state_q),
      .bil_i             (bil_i),
      .w8_m1_i           (w8_m1_q),
      .nb_m1_i           (nb_m1_q),
      .sat_level_i       (cfg_q.sat_level),
      .stuck_band_i      (cfg_q.stuck_band),
      .timeout_i         (timeout_q),
      .slot_avail_i      (slot_avail_q),
      .slot_id_i         (slot_id_q),
      .slot_pair_i       (slot_pair_q),
      .open_accepted_i   (open_accepted_i),
      .seg_room_i        (seg_in_ready),
      .fifo_count_i      (fifo_count),
      .close_pop_i       (close_pop),
      .fifo_push_o       (fifo_push),
      .fifo_entry_o      (fifo_wdata),
      .open_push_o       (open_push),
      .open_slot_o       (open_slot),
      .seg_num_o         (seg_num),
      .open_room_o       (open_room_o),
      .stat_o            (stat),
      .evt_o             (evt),
      .err_first_valid_o (err_a_valid),
      .err_first_o       (err_a),
      .err_second_valid_o(err_b_valid),
      .err_second_o      (err_b),
      .unit_inc_o        (unit_inc),
      .seg_open_o        (seg_open),
      .pending_o         (pending),
      .owed_o            (owed)
  );

  // ---------------------------------------------------------------------------
  // Input FIFO and segment queue
  // ---------------------------------------------------------------------------

  logic fifo_push_q;
  in_entry_t fifo_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_push_q <= 1'b0;
    end else begin
      fifo_push_q <= fifo_push;
    end
  end

  always_ff @(posedge clk_i) begin
    fifo_wdata_q <= fifo_wdata;
  end

  ith_fifo_ram #(
      .Width($bits(in_entry_t)),
      .Depth(InFifoDepth)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_wdata_q),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_ready_i),
      .out_data_o (head_o),
      .count_o    (fifo_count)
  );

  seg_info_t seg_wdata;

  assign seg_wdata = '{slot: open_slot, filter: cfg_q.filter, w8_m1: w8_m1_q, nb_m1: nb_m1_q};

  logic [$clog2(SegQueueDepth+1)-1:0] seg_count;

  ith_fifo #(
      .Width($bits(seg_info_t)),
      .Depth(SegQueueDepth)
  ) u_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (open_push),
      .in_ready_o (seg_in_ready),
      .in_data_i  (seg_wdata),
      .out_valid_o(seg_valid_o),
      .out_ready_i(seg_ready_i),
      .out_data_o (seg_o),
      .count_o    (seg_count)
  );

  // units are counted once their entries are in the FIFO
  logic [UnitIncW-1:0] unit_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_inc_q <= '0;
      unit_inc_o <= '0;
    end else begin
      unit_inc_q <= bil_i ? '0 : unit_inc;
      unit_inc_o <= unit_inc_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Open events
  // ---------------------------------------------------------------------------

  seg_open_t open_wdata;
  logic [1:0] open_count;

  assign open_wdata = '{ctx: Ctx, slot: open_slot, seg_num: seg_num, cfg: cfg_q};

  // Number of the last segment opened, dropped ones included, for the
  // RESET_DRAIN entry. seg_num is the number the next segment takes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seg_num_o <= '0;
    end else begin
      last_seg_num_o <= (seg_num == '0) ? '0 : 24'(seg_num - SegNumW'(1));
    end
  end

  ith_fifo #(
      .Width($bits(seg_open_t)),
      .Depth(2)
  ) u_open_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (open_push),
      .in_ready_o (open_in_ready),
      .in_data_i  (open_wdata),
      .out_valid_o(open_valid_o),
      .out_ready_i(open_ready_i),
      .out_data_o (open_o),
      .count_o    (open_count)
  );

  // ---------------------------------------------------------------------------
  // Counter pulses and error entries
  // ---------------------------------------------------------------------------

  logic err_a_valid_q, err_b_valid_q;
  err_evt_t err_a_q, err_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
      err_a_valid_q <= 1'b0;
      err_b_valid_q <= 1'b0;
      err_a_q <= '0;
      err_b_q <= '0;
    end else begin
      evt_o <= evt;
      err_a_valid_q <= err_a_valid;
      err_b_valid_q <= err_b_valid;
      err_a_q <= err_a;
      err_b_q <= err_b;
    end
  end

  ith_ingest_errq #(
      .Depth(ErrQueueDepth)
  ) u_errq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (err_a_valid_q),
      .first_i       (err_a_q),
      .second_valid_i(err_b_valid_q),
      .second_i      (err_b_q),
      .valid_o       (err_valid_o),
      .ready_i       (err_ready_i),
      .err_o         (err_o)
  );

  // ---------------------------------------------------------------------------
  // Statistics and close records
  // ---------------------------------------------------------------------------

  logic close_fifo_push;
  logic close_in_ready;
  logic close_queued;
  seg_close_t close_wdata;
  logic [CloseCntW-1:0] close_count;

  ith_ingest_stats #(
      .CtxIndex(CtxIndex)
  ) u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (stat),
      .close_valid_o(close_fifo_push),
      .close_o      (close_wdata)
  );

  ith_fifo #(
      .Width($bits(seg_close_t)),
      .Depth(CloseQueueDepth)
  ) u_close_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (close_fifo_push),
      .in_ready_o (close_in_ready),
      .in_data_i  (close_wdata),
      .out_valid_o(close_queued),
      .out_ready_i(close_pop),
      .out_data_o (close_o),
      .count_o    (close_count)
  );

  // A close waits until sched has taken the open record of its segment:
  // closes go in segment order, so it is enough to count the segments whose
  // open was taken and whose close has not yet gone.
  logic [CloseCntW-1:0] opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= '0;
    end else begin
      opened_q <= opened_q + CloseCntW'(open_accepted_i) - CloseCntW'(close_pop);
    end
  end

  assign close_valid_o = close_queued && (opened_q != '0);
  assign close_pop = close_valid_o && close_ready_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(fifo_push_fits, fifo_push_q |-> fifo_in_ready)
  `ITH_ASSERT(data_within_limit,
              fifo_push_q && fifo_wdata_q.has_data |-> (fifo_count < InFifoCntW'(DataLimit)))
  `ITH_ASSERT(open_push_fits, open_push |-> (open_in_ready && seg_in_ready))
  `ITH_ASSERT(close_push_fits, close_fifo_push |-> close_in_ready)
  `ITH_ASSERT(close_owed, close_pop |-> (owed != '0))
  `ITH_ASSERT(opened_in_range, opened_q <= owed + CloseCntW'(seg_open))
  `ITH_ASSERT(open_queue_pending, open_count <= pending)
  `ITH_ASSERT(close_queue_owed, close_count <= owed)
  `ITH_ASSERT(segments_queued, seg_count >= $bits(seg_count)'(seg_open))
  `ITH_ASSERT_KNOWN(head_valid_known, head_valid_o)
  `ITH_ASSERT_KNOWN(close_valid_known, close_valid_o)

`ifndef SYNTHESIS
  // A close record with lines only after a line end or a filled line since the
  // segment start. The saturated line count of the statistics relies on it.
  logic stat_seg_start;
  logic stat_pre_commit;
  logic stat_pre_close;
  logic stat_post_close;
  logic stat_line_end;
  logic stat_lines_any;
  logic stat_fresh;
  logic stat_fresh_q;
  logic close_before_ok;
  logic close_after_ok;

  assign stat_seg_start = stat.ctl.seg_start;
  assign stat_pre_commit = stat.ctl.pre_commit;
  assign stat_pre_close = stat.ctl.pre_close;
  assign stat_post_close = stat.ctl.post_close;
  assign stat_line_end = stat.ctl.line_end;
  assign stat_lines_any = stat.ctl.lines != '0;
  assign stat_fresh = (stat_seg_start || (stat_fresh_q && !stat_pre_commit)) && !stat_line_end;
  assign close_before_ok = !(stat_pre_close && stat_lines_any) || !stat_fresh_q || stat_pre_commit;
  assign close_after_ok = !(stat_post_close && stat_lines_any) || !stat_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_fresh_q <= 1'b0;
    end else begin
      stat_fresh_q <= stat_fresh;
    end
  end

  `ITH_ASSERT(close_lines_after_line, close_before_ok && close_after_ok)
`endif

endmodule
