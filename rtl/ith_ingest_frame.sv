// Framing stage of a sensor port. Each registered beat is placed against the
// context's geometry in one cycle: it continues the line, fills a short line,
// opens or closes a segment, or is dropped. The stage hands the port the FIFO
// entry, the open, the statistics update and the counter and error events of
// the beat, and keeps the position, slot and queue bookkeeping of the context.

module ith_ingest_frame
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned CtxIndex = 0,
    parameter bit          Archive  = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         beat_i,
    input  logic        [     WordW-1:0] data_i,
    input  logic        [           1:0] user_i,
    input  logic                         close_i,
    input  logic                         job_start_i,
    input  ctx_state_e                   state_i,
    input  logic                         bil_i,
    input  logic        [           7:0] w8_m1_i,
    input  logic        [           7:0] nb_m1_i,
    input  logic        [   SampleW-1:0] sat_level_i,
    input  logic        [     BandW-1:0] stuck_band_i,
    input  logic        [          31:0] timeout_i,
    input  logic                         slot_avail_i,
    input  logic        [     SlotW-1:0] slot_id_i,
    input  logic                         slot_pair_i,
    input  logic                         open_accepted_i,
    input  logic                         seg_room_i,
    input  logic        [InFifoCntW-1:0] fifo_count_i,
    input  logic                         close_pop_i,
    output logic                         fifo_push_o,
    output in_entry_t                    fifo_entry_o,
    output logic                         open_push_o,
    output logic        [     SlotW-1:0] open_slot_o,
    output logic        [   SegNumW-1:0] seg_num_o,
    output logic                         open_room_o,
    output stat_op_t                     stat_o,
    output ingest_evt_t                  evt_o,
    output logic                         err_first_valid_o,
    output err_evt_t                     err_first_o,
    output logic                         err_second_valid_o,
    output err_evt_t                     err_second_o,
    output logic        [  UnitIncW-1:0] unit_inc_o,
    output logic                         seg_open_o,
    output logic        [           1:0] pending_o,
    output logic        [ CloseCntW-1:0] owed_o
);

  `include "ith_assert.svh"

  localparam logic [CtxW-1:0] Ctx = CtxW'(CtxIndex);
  localparam int unsigned DataLimit = InFifoDepth - SegQueueDepth;
  localparam int unsigned RefW = ColW + 1;
  localparam logic [LineW-1:0] LastLine = LineW'(SegLines - 1);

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
  logic [31:0] quiet_q;
  logic expired_q;
  logic [CloseCntW-1:0] owed_q;
  logic room_q;
  logic can_open_q;

  // geometry
  logic [BandCntW-1:0] nb;
  logic nb_one;
  logic [7:0] w8_m1;

  assign nb = BandCntW'(nb_m1_i) + 1'b1;
  assign nb_one = (nb_m1_i == '0);
  assign w8_m1 = w8_m1_i;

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
      cont_line_end = row_end && (band_q == nb_m1_i);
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

  logic open_push;

  stat_op_t op1;
  ingest_evt_t evt;
  logic err_a_valid, err_b_valid;
  err_evt_t err_a, err_b;
  logic [UnitIncW-1:0] unit_inc;

  assign running = (state_i == CTX_RUNNING);
  assign sos = user_i[1];
  assign sol = user_i[0] || user_i[1];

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
      slot_free = slot_avail_i;
      open_slot = slot_id_i;
    end else begin
      slot_free = (pending_q == 2'd1) && slot_pair_i;
      open_slot = ~slot_q;
    end

    // a segment still open here is closed by this beat before the new one opens
    can_open = slot_free && seg_room_i && room_q &&
               ((owed_q + CloseCntW'(open_q)) < CloseCntW'(CloseQueueDepth));

    if (!running) begin
      // drain, halt or disable: the open segment ends with no lines
      if (open_q) begin
        close_now = 1'b1;
        pre_close = 1'b1;
        op1.ctl.pre_close = 1'b1;
        op1.ctl.lines = '0;
        op1.ctl.flags.partial = 1'b1;
        op1.ctl.flags.error = (state_i == CTX_HALTED);
        op1.ctl.flags.reset = (state_i != CTX_HALTED);
        op1.ctl.slot = slot_q;
        unit_inc = close_units;
      end
      open_d = 1'b0;
      skip_d = 1'b0;
      if (state_i == CTX_DISABLED) begin
        seg_count_d = '0;
      end

    end else if (job_start_i) begin
      // a job's segments are numbered from 0
      seg_count_d = '0;

    end else if (beat_i) begin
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
          sat_level_d = sat_level_i;
          stuck_band_d = stuck_band_i;
          ref_limit_d = RefW'(MaxWidth);
          short_d = 1'b0;
          op1.ctl.seg_start = 1'b1;
          evt.segment = 1'b1;
          evt.cfg_latch = 1'b1;
        end else begin
          // No slot or no room: the whole segment is dropped. It still takes
          // its segment number, so the context's packets show the gap.
          skip_d = 1'b1;
          seg_count_d = seg_count_q + SegNumW'(1);
          evt.segment = 1'b1;
          evt.overrun_beat = 1'b1;
          err_b_valid = 1'b1;
          err_b = '{
              code: ERR_OVERRUN,
              ctx: Ctx,
              seg_num: seg_count_q[23:0],
              detail: OverrunDroppedWhole
          };
        end
      end

    end else if (open_q && close_i) begin
      // last segment of a job, closed at its last complete line
      close_now = 1'b1;
      pre_close = 1'b1;
      op1.ctl.pre_close = 1'b1;
      op1.ctl.lines = LineCntW'(line_q);
      op1.ctl.flags.partial = 1'b1;
      op1.ctl.slot = slot_q;
      unit_inc = close_units;
      open_d = 1'b0;

    end else if (open_q && expired_q) begin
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
    stuck_band = opening ? stuck_band_i : stuck_band_q;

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
      fifo_wdata.data = data_i;
      cut_d = 1'b0;
      line_d = pos_line;
      op1.beat = 1'b1;
      op1.smp0 = data_i[SampleW-1:0];
      op1.smp1 = data_i[WordW-1:SampleW];
      op1.sat_level = opening ? sat_level_i : sat_level_q;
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
      // The slot offer is registered at the port, so an open stays pending
      // one cycle past its acceptance, until the offer seen is the one after it.
      accepted_q <= open_accepted_i;
      pending_q <= pending_q + 2'(open_push) - 2'(accepted_q);
      owed_q <= owed_q + CloseCntW'(close_now) - CloseCntW'(close_pop_i);
      // One entry per cycle at most, and each goes in a cycle after its
      // decision, so the count can rise by two before the entry decided on
      // this compare is written.
      room_q <= (fifo_count_i < InFifoCntW'(DataLimit - 2));
    end
  end

  // Line timeout. quiet_q counts the cycles without a beat up to the end of
  // the next cycle, if that one has none, so the compare with LINE_TIMEOUT is
  // registered and a new value applies to the segment already open.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q   <= '0;
      expired_q <= 1'b0;
    end else begin
      if (beat_i) quiet_q <= 32'd2;
      else if (quiet_q != '1) quiet_q <= quiet_q + 32'd1;
      expired_q <= (timeout_i != '0) && (beat_i ? (timeout_i == 32'd1) : (quiet_q >= timeout_i));
    end
  end

  // A job queue may open a segment when this port could open it now; slots
  // and queues change only by this port's own opens and closes in between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_open_q <= 1'b0;
    end else begin
      can_open_q <= Archive && running && !open_q && can_open;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign fifo_push_o = fifo_push;
  assign fifo_entry_o = fifo_wdata;
  assign open_push_o = open_push;
  assign open_slot_o = open_slot;
  assign seg_num_o = seg_count_q;
  assign open_room_o = can_open_q;
  assign stat_o = op1_full;
  assign evt_o = evt;
  assign err_first_valid_o = err_a_valid;
  assign err_first_o = err_a;
  assign err_second_valid_o = err_b_valid;
  assign err_second_o = err_b;
  assign unit_inc_o = unit_inc;
  assign seg_open_o = open_q;
  assign pending_o = pending_q;
  assign owed_o = owed_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(close_not_with_beat, close_i |-> !beat_i)
  `ITH_ASSERT(fed_beat_never_dropped, Archive && beat_i && running |-> !evt.overrun_beat)
  `ITH_ASSERT(marker_single, fifo_push |-> !(fifo_wdata.pre_fill && fifo_wdata.pre_close))
  `ITH_ASSERT(owed_in_range, (owed_q + CloseCntW'(open_q)) <= CloseCntW'(CloseQueueDepth))
  `ITH_ASSERT(open_pending_pair, open_push |-> (pending_q <= 2'd1))
  `ITH_ASSERT(pending_in_range, pending_q <= 2'd2)

endmodule
