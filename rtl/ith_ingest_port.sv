// Sensor port front end of ingest. Each accepted beat is framed in one stage
// against the context's geometry (segment open and close, short and long lines,
// overrun, dropout, drain) and written to the input FIFO, together with the fill
// and close markers that the merge engine expands into whole lines. Behind the
// framing stage, a statistics pipeline counts saturated samples, follows the
// stuck band of every column in a small RAM, and builds the close record once
// the counts of the segment's last complete line are in.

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
  localparam int unsigned RefW = ColW + 1;
  localparam int unsigned OwedW = $clog2(CloseQueueDepth + 1);
  localparam logic [LineW-1:0] LastLine = LineW'(SegLines - 1);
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

  // ---------------------------------------------------------------------------
  // Framing state
  // ---------------------------------------------------------------------------

  logic open_q, open_d;
  logic accepted_q;
  logic skip_q, skip_d;
  logic cut_q, cut_d;
  logic short_q, short_d;
  logic [1:0] pending_q;
  logic [ColW-1:0] col_q, col_d;
  logic [BandW-1:0] band_q, band_d;
  logic [LineW-1:0] line_q, line_d;
  logic [SlotW-1:0] slot_q, slot_d;
  logic [SegNumW-1:0] seg_count_q, seg_count_d;
  logic [23:0] open_num_q, open_num_d;
  logic [SampleW-1:0] sat_level_q, sat_level_d;
  logic [BandW-1:0] stuck_band_q, stuck_band_d;
  logic [RefW-1:0] ref_limit_q, ref_limit_d;
  logic [31:0] remain_q, remain_d;
  logic [OwedW-1:0] owed_q;
  logic room_q;
  logic can_open_q;

  // geometry
  logic [BandCntW-1:0] nb;
  logic nb_one;
  logic [7:0] w8_m1;

  // the rest of the geometry matters only downstream, and the order comes
  // latched at enable
  logic unused_geom;
  assign unused_geom = ^{geom_i.ls, geom_i.lxy, geom_i.order, geom_i.prog};

  assign nb = BandCntW'(nb_m1_q) + 1'b1;
  assign nb_one = (nb_m1_q == '0);
  assign w8_m1 = w8_m1_q;

  // next position after a beat that continues the line
  logic [BandCntW-1:0] band_plus2;
  logic [ColW-1:0] cont_col;
  logic [BandW-1:0] cont_band;
  logic cont_blk_end, cont_line_end;

  assign band_plus2 = BandCntW'(band_q) + BandCntW'(2);

  // In BIL a line is band rows of W samples. Column blocks are counted by the
  // staging reader, not here.
  logic row_end;

  assign row_end = (col_q[ColW-1:3] == w8_m1) && (col_q[2:0] == 3'd6);

  always_comb begin
    if (bil_i) begin
      cont_col  = row_end ? '0 : col_q + ColW'(2);
      cont_band = row_end ? band_q + BandW'(1) : band_q;
    end else if (nb_one) begin
      cont_col  = col_q + ColW'(2);
      cont_band = '0;
    end else if (band_plus2 < nb) begin
      cont_col  = col_q;
      cont_band = band_plus2[BandW-1:0];
    end else if (band_plus2 == nb) begin
      cont_col  = col_q + ColW'(1);
      cont_band = '0;
    end else begin
      cont_col  = col_q + ColW'(1);
      cont_band = BandW'(1);
    end
    if (bil_i) begin
      cont_blk_end = 1'b0;
    end else if (nb_one) begin
      cont_blk_end = (col_q[2:0] == 3'd6);
    end else begin
      cont_blk_end = (band_plus2 == nb) && (col_q[2:0] == 3'd7);
    end
    if (bil_i) begin
      cont_line_end = row_end && (band_q == nb_m1_q);
    end else begin
      cont_line_end = cont_blk_end && (col_q[ColW-1:3] == w8_m1);
    end
  end

  // next position after the first beat of a line
  logic [ ColW-1:0] fresh_col;
  logic [BandW-1:0] fresh_band;

  always_comb begin
    if (nb_one || bil_i) begin
      fresh_col  = ColW'(2);
      fresh_band = '0;
    end else if (nb == BandCntW'(2)) begin
      fresh_col  = ColW'(1);
      fresh_band = '0;
    end else begin
      fresh_col  = '0;
      fresh_band = BandW'(2);
    end
  end

  logic mid;
  logic [UnitIncW-1:0] rest_blocks;
  logic [UnitIncW-1:0] close_units;

  assign mid = (col_q != '0) || (band_q != '0);
  assign rest_blocks = UnitIncW'(w8_m1) + UnitIncW'(1) - UnitIncW'(col_q[ColW-1:3]);
  assign close_units = (mid ? rest_blocks : '0) + UnitIncW'(1);

  // ---------------------------------------------------------------------------
  // Framing decision
  // ---------------------------------------------------------------------------

  logic running, sos, sol;
  logic fresh, opening, write, try_open, can_open;
  logic slot_free;
  logic [SlotW-1:0] open_slot;
  logic pre_fill, pre_close, close_now;
  logic [LineW-1:0] pos_line;
  logic [ColW-1:0] pos_col;
  logic [BandW-1:0] pos_band;
  logic [BandW-1:0] stuck_band;

  logic fifo_push;
  in_entry_t fifo_wdata;
  logic fifo_in_ready;

  logic open_push, open_in_ready;
  logic seg_in_ready;
  logic close_pop;

  stat_op_t op1;
  ingest_evt_t evt;
  logic err_a_valid, err_b_valid;
  err_evt_t err_a, err_b;
  logic [UnitIncW-1:0] unit_inc;

  assign running = (state_q == CTX_RUNNING);
  assign sos = user_q[1];
  assign sol = user_q[0] || user_q[1];

  always_comb begin
    open_d = open_q;
    skip_d = skip_q;
    cut_d = cut_q;
    short_d = short_q;
    col_d = col_q;
    band_d = band_q;
    line_d = line_q;
    slot_d = slot_q;
    seg_count_d = seg_count_q;
    open_num_d = open_num_q;
    sat_level_d = sat_level_q;
    stuck_band_d = stuck_band_q;
    ref_limit_d = ref_limit_q;
    remain_d = remain_q;

    op1 = '0;
    evt = '0;
    err_a_valid = 1'b0;
    err_a = '0;
    err_b_valid = 1'b0;
    err_b = '0;
    fifo_push = 1'b0;
    fifo_wdata = '0;
    open_push = 1'b0;
    unit_inc = '0;

    fresh = 1'b0;
    opening = 1'b0;
    write = 1'b0;
    try_open = 1'b0;
    pre_fill = 1'b0;
    pre_close = 1'b0;
    close_now = 1'b0;
    pos_line = line_q;

    // While an open is on its way to sched, the registered offer has not seen
    // it yet and still names the slot it took. A second open then goes to the
    // other slot, and only if the offer has both slots free now, which also
    // covers a slot that sched freed after the first open.
    if (pending_q == '0) begin
      slot_free = slot_avail_q;
      open_slot = slot_id_q;
    end else begin
      slot_free = (pending_q == 2'd1) && slot_pair_q;
      open_slot = ~slot_q;
    end

    // a segment still open here is closed by this beat before the new one opens
    can_open = slot_free && seg_in_ready && room_q &&
               ((owed_q + OwedW'(open_q)) < OwedW'(CloseQueueDepth));

    if (open_q && !beat_q && (remain_q != '0)) begin
      remain_d = remain_q - 32'd1;
    end

    if (!running) begin
      // drain, halt or disable: the open segment ends with no lines
      if (open_q) begin
        close_now = 1'b1;
        pre_close = 1'b1;
        op1.ctl.pre_close = 1'b1;
        op1.ctl.lines = '0;
        op1.ctl.flags.partial = 1'b1;
        op1.ctl.flags.error = (state_q == CTX_HALTED);
        op1.ctl.flags.reset = (state_q != CTX_HALTED);
        op1.ctl.slot = slot_q;
        unit_inc = close_units;
      end
      open_d = 1'b0;
      skip_d = 1'b0;
      if (state_q == CTX_DISABLED) begin
        seg_count_d = '0;
      end

    end else if (job_start_q) begin
      // a job's segments are numbered from 0
      seg_count_d = '0;

    end else if (beat_q) begin
      remain_d = timeout_q;

      // early start of segment closes the open one at its last complete line
      if (sos && open_q) begin
        close_now = 1'b1;
        pre_close = 1'b1;
        op1.ctl.pre_close = 1'b1;
        op1.ctl.lines = LineCntW'(line_q);
        op1.ctl.flags.partial = 1'b1;
        op1.ctl.flags.dropout = 1'b1;
        op1.ctl.flags.short_line = short_q && (line_q != '0);
        op1.ctl.slot = slot_q;
        unit_inc = close_units;
        evt.dropout = 1'b1;
        err_a_valid = 1'b1;
        err_a = '{code: ERR_DROPOUT, ctx: Ctx, seg_num: open_num_q, detail: 32'(line_q)};
        open_d = 1'b0;
      end
      if (sos) begin
        skip_d = 1'b0;
      end

      if (skip_q && !sos) begin
        evt.overrun_beat = 1'b1;

      end else if (open_q && !sos) begin
        if (!room_q) begin
          // overrun
          close_now = 1'b1;
          pre_close = 1'b1;
          op1.ctl.pre_close = 1'b1;
          op1.ctl.lines = LineCntW'(line_q);
          op1.ctl.flags.partial = 1'b1;
          op1.ctl.flags.overrun = 1'b1;
          op1.ctl.flags.short_line = short_q && (line_q != '0);
          op1.ctl.slot = slot_q;
          unit_inc = close_units;
          evt.overrun_beat = 1'b1;
          err_a_valid = 1'b1;
          err_a = '{code: ERR_OVERRUN, ctx: Ctx, seg_num: open_num_q, detail: 32'(line_q)};
          open_d = 1'b0;
          skip_d = 1'b1;

        end else if (sol && mid) begin
          // short line: the rest of the line is filled
          evt.short_line = 1'b1;
          short_d = 1'b1;
          pre_fill = 1'b1;
          op1.ctl.pre_commit = 1'b1;
          unit_inc = rest_blocks;
          if (line_q == '0) begin
            if (!bil_i) begin
              ref_limit_d = RefW'(col_q) + RefW'(stuck_band_q < band_q);
            end else if (stuck_band_q < band_q) begin
              ref_limit_d = RefW'(MaxWidth);
            end else if (stuck_band_q == band_q) begin
              ref_limit_d = RefW'(col_q);
            end else begin
              ref_limit_d = '0;
            end
          end
          if (line_q == LastLine) begin
            close_now = 1'b1;
            op1.ctl.pre_close = 1'b1;
            op1.ctl.lines = LineCntW'(SegLines);
            op1.ctl.flags.short_line = 1'b1;
            op1.ctl.slot = slot_q;
            unit_inc = rest_blocks + UnitIncW'(1);
            open_d = 1'b0;
            try_open = 1'b1;
          end else begin
            fresh = 1'b1;
            write = 1'b1;
            pos_line = line_q + LineW'(1);
          end

        end else if (!sol && !mid) begin
          // long line
          evt.overrun_beat = 1'b1;
          if (!cut_q) begin
            evt.short_line = 1'b1;
            short_d = 1'b1;
            cut_d = 1'b1;
          end

        end else begin
          write = 1'b1;
        end

      end else if (sol) begin
        try_open = 1'b1;

      end else begin
        evt.overrun_beat = 1'b1;
      end

      if (try_open) begin
        if (can_open) begin
          opening = 1'b1;
          fresh = 1'b1;
          write = 1'b1;
          pos_line = '0;
          open_push = 1'b1;
          open_d = 1'b1;
          slot_d = open_slot;
          seg_count_d = seg_count_q + SegNumW'(1);
          open_num_d = seg_count_q[23:0];
          sat_level_d = cfg_q.sat_level;
          stuck_band_d = cfg_q.stuck_band;
          ref_limit_d = RefW'(MaxWidth);
          short_d = 1'b0;
          op1.ctl.seg_start = 1'b1;
          evt.segment = 1'b1;
        end else begin
          // No slot or no room: the whole segment is dropped. It still takes
          // its segment number, so the context's packets show the gap.
          skip_d = 1'b1;
          seg_count_d = seg_count_q + SegNumW'(1);
          evt.segment = 1'b1;
          evt.overrun_beat = 1'b1;
          err_b_valid = 1'b1;
          err_b = '{code: ERR_OVERRUN, ctx: Ctx, seg_num: seg_count_q[23:0], detail: '0};
        end
      end

    end else if (open_q && close_q) begin
      // last segment of a job, closed at its last complete line
      close_now = 1'b1;
      pre_close = 1'b1;
      op1.ctl.pre_close = 1'b1;
      op1.ctl.lines = LineCntW'(line_q);
      op1.ctl.flags.partial = 1'b1;
      op1.ctl.slot = slot_q;
      unit_inc = close_units;
      open_d = 1'b0;

    end else if (open_q && (remain_q == 32'd1)) begin
      // dropout by line timeout
      close_now = 1'b1;
      pre_close = 1'b1;
      op1.ctl.pre_close = 1'b1;
      op1.ctl.lines = LineCntW'(line_q);
      op1.ctl.flags.partial = 1'b1;
      op1.ctl.flags.dropout = 1'b1;
      op1.ctl.flags.short_line = short_q && (line_q != '0);
      op1.ctl.slot = slot_q;
      unit_inc = close_units;
      evt.dropout = 1'b1;
      err_a_valid = 1'b1;
      err_a = '{code: ERR_DROPOUT, ctx: Ctx, seg_num: open_num_q, detail: 32'(line_q)};
      open_d = 1'b0;
    end

    // position of the written beat
    pos_col = fresh ? '0 : col_q;
    pos_band = fresh ? '0 : band_q;
    stuck_band = opening ? cfg_q.stuck_band : stuck_band_q;

    if (close_now || !running) begin
      col_d  = '0;
      band_d = '0;
      line_d = '0;
    end

    if (write) begin
      fifo_push = 1'b1;
      fifo_wdata.has_data = 1'b1;
      fifo_wdata.pre_fill = pre_fill;
      fifo_wdata.pre_close = pre_close;
      fifo_wdata.data = data_q;
      cut_d = 1'b0;
      line_d = pos_line;
      op1.beat = 1'b1;
      op1.smp0 = data_q[SampleW-1:0];
      op1.smp1 = data_q[WordW-1:SampleW];
      op1.sat_level = opening ? cfg_q.sat_level : sat_level_q;
      op1.stuck.line = pos_line;
      if (fresh) begin
        col_d  = fresh_col;
        band_d = fresh_band;
      end else begin
        col_d  = cont_col;
        band_d = cont_band;
        if (cont_blk_end) begin
          unit_inc = unit_inc + UnitIncW'(1);
        end
        if (cont_line_end) begin
          op1.ctl.line_end = 1'b1;
          col_d = '0;
          band_d = '0;
          if (line_q == LastLine) begin
            // the segment is complete
            close_now = 1'b1;
            op1.ctl.post_close = 1'b1;
            op1.ctl.lines = LineCntW'(SegLines);
            op1.ctl.flags.short_line = short_q;
            op1.ctl.slot = slot_q;
            unit_inc = unit_inc + UnitIncW'(1);
            open_d = 1'b0;
            line_d = '0;
          end else begin
            line_d = line_q + LineW'(1);
          end
        end
      end
    end else if (pre_fill || pre_close) begin
      fifo_push = 1'b1;
      fifo_wdata.pre_fill = pre_fill;
      fifo_wdata.pre_close = pre_close;
    end
  end

  // stuck band samples of the written beat, at most one per RAM bank
  logic [ColW-1:0] stuck_col0, stuck_col1;
  logic stuck_hit0, stuck_hit1;
  logic [BandCntW-1:0] pos_band_plus1;

  assign pos_band_plus1 = BandCntW'(pos_band) + BandCntW'(1);
  assign stuck_col0 = pos_col;
  assign stuck_hit0 = (pos_band == stuck_band);

  always_comb begin
    if (bil_i) begin
      stuck_col1 = pos_col + ColW'(1);
      stuck_hit1 = (pos_band == stuck_band);
    end else if (nb_one || (pos_band_plus1 >= nb)) begin
      stuck_col1 = pos_col + ColW'(1);
      stuck_hit1 = (stuck_band == '0);
    end else begin
      stuck_col1 = pos_col;
      stuck_hit1 = (pos_band_plus1[BandW-1:0] == stuck_band);
    end
  end

  stat_op_t op1_full;
  logic [1:0] stuck_take0, stuck_take1;

  always_comb begin
    op1_full = op1;
    for (int b = 0; b < 2; b++) begin
      stuck_take0[b] = stuck_hit0 && (stuck_col0[0] == b[0]) &&
                       ((pos_line == '0) || (RefW'(stuck_col0) < ref_limit_d));
      stuck_take1[b] = stuck_hit1 && (stuck_col1[0] == b[0]) &&
                       ((pos_line == '0) || (RefW'(stuck_col1) < ref_limit_d));
      op1_full.stuck.valid[b] = write && (stuck_take0[b] || stuck_take1[b]);
      op1_full.stuck.addr[b] = stuck_take0[b] ? stuck_col0[ColW-1:1] : stuck_col1[ColW-1:1];
      op1_full.stuck.value[b] = stuck_take0[b] ? op1.smp0 : op1.smp1;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing registers
  // ---------------------------------------------------------------------------

  logic close_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      skip_q <= 1'b0;
      cut_q <= 1'b0;
      short_q <= 1'b0;
      col_q <= '0;
      band_q <= '0;
      line_q <= '0;
      slot_q <= '0;
      seg_count_q <= '0;
      open_num_q <= '0;
      sat_level_q <= '0;
      stuck_band_q <= '0;
      ref_limit_q <= '0;
      remain_q <= '0;
      pending_q <= '0;
      accepted_q <= 1'b0;
      owed_q <= '0;
      room_q <= 1'b0;
    end else begin
      open_q <= open_d;
      skip_q <= skip_d;
      cut_q <= cut_d;
      short_q <= short_d;
      col_q <= col_d;
      band_q <= band_d;
      line_q <= line_d;
      slot_q <= slot_d;
      seg_count_q <= seg_count_d;
      open_num_q <= open_num_d;
      sat_level_q <= sat_level_d;
      stuck_band_q <= stuck_band_d;
      ref_limit_q <= ref_limit_d;
      remain_q <= remain_d;
      // The slot offer is registered here, so an open stays pending one
      // cycle past its acceptance, until the offer seen is the one after it.
      accepted_q <= open_accepted_i;
      pending_q <= pending_q + 2'(open_push) - 2'(accepted_q);
      owed_q <= owed_q + OwedW'(close_now) - OwedW'(close_pop);
      // One entry per cycle at most, and each goes in a cycle after its
      // decision, so the count can rise by two before the entry decided on
      // this compare is written.
      room_q <= (fifo_count < InFifoCntW'(DataLimit - 2));
    end
  end

  // A job queue may open a segment when this port could open it now; slots
  // and queues change only by this port's own opens and closes in between.
  assign open_room_o = can_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_open_q <= 1'b0;
    end else begin
      can_open_q <= Archive && running && !open_q && can_open;
    end
  end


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

  assign open_wdata = '{ctx: Ctx, slot: open_slot, seg_num: seg_count_q, cfg: cfg_q};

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
  logic close_queued;
  seg_close_t close_wdata;
  logic [OwedW-1:0] close_count;

  ith_ingest_stats #(
      .CtxIndex(CtxIndex)
  ) u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op1_full),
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
  logic [OwedW-1:0] opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= '0;
    end else begin
      opened_q <= opened_q + OwedW'(open_accepted_i) - OwedW'(close_pop);
    end
  end

  assign close_valid_o = close_queued && (opened_q != '0);
  assign close_pop = close_valid_o && close_ready_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(fifo_push_fits, fifo_push_q |-> fifo_in_ready)
  `ITH_ASSERT(close_not_with_beat, close_q |-> !beat_q)
  `ITH_ASSERT(fed_beat_never_dropped, Archive && beat_q && running |-> !evt.overrun_beat)
  `ITH_ASSERT(data_within_limit,
              fifo_push_q && fifo_wdata_q.has_data |-> (fifo_count < InFifoCntW'(DataLimit)))
  `ITH_ASSERT(marker_single, fifo_push |-> !(fifo_wdata.pre_fill && fifo_wdata.pre_close))
  `ITH_ASSERT(open_push_fits, open_push |-> (open_in_ready && seg_in_ready))
  `ITH_ASSERT(close_push_fits, close_fifo_push |-> close_in_ready)
  `ITH_ASSERT(owed_in_range, (owed_q + OwedW'(open_q)) <= OwedW'(CloseQueueDepth))
  `ITH_ASSERT(close_owed, close_pop |-> (owed_q != '0))
  `ITH_ASSERT(opened_in_range, opened_q <= owed_q + OwedW'(open_q))
  `ITH_ASSERT(open_pending_pair, open_push |-> (pending_q <= 2'd1))
  `ITH_ASSERT(open_queue_pending, open_count <= pending_q)
  `ITH_ASSERT(pending_in_range, pending_q <= 2'd2)
  `ITH_ASSERT(close_queue_owed, close_count <= owed_q)
  `ITH_ASSERT(segments_queued, seg_count >= $bits(seg_count)'(open_q))
  `ITH_ASSERT_KNOWN(head_valid_known, head_valid_o)
  `ITH_ASSERT_KNOWN(close_valid_known, close_valid_o)

endmodule
