// Merge engine of ingest. It serves one context at a time for one unit, a unit
// being a column block (8 pixels by all bands) or a segment end marker, and
// picks a context only once its port has counted a whole unit into the FIFO, so
// a started unit never waits on its sensor. FIFO words are cut into beats that
// never span two pixels, fill and close markers are expanded into fill samples
// up to the line end, and each context's position is kept across switches.

module ith_ingest_merge
  import ith_pkg::*;
  import ith_ingest_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic      [NumCtx-1:0]               head_valid_i,
    output logic      [NumCtx-1:0]               head_ready_o,
    input  in_entry_t [NumCtx-1:0]               head_i,
    input  logic      [NumCtx-1:0]               seg_valid_i,
    output logic      [NumCtx-1:0]               seg_ready_o,
    input  seg_info_t [NumCtx-1:0]               seg_i,
    input  logic      [NumCtx-1:0][UnitIncW-1:0] unit_inc_i,
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    output smp_beat_t                            out_o
);

  `include "ith_assert.svh"

  localparam int unsigned IdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned BlkW = ColW - 3;
  localparam logic [LineW-1:0] LastLine = LineW'(SegLines - 1);

  // ---------------------------------------------------------------------------
  // Unit counts
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0][UnitCntW-1:0] units_q;
  logic [NumCtx-1:0][UnitIncW-1:0] inc_q;
  logic [NumCtx-1:0] dec, dec_q;
  logic [NumCtx-1:0] has_unit;

  // a decrement still on its way is taken off here
  for (genvar c = 0; c < NumCtx; c++) begin : g_units
    assign has_unit[c] = (units_q[c] != '0) && !(dec_q[c] && (units_q[c] == UnitCntW'(1)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_q <= '0;
      inc_q   <= '0;
      dec_q   <= '0;
    end else begin
      inc_q <= unit_inc_i;
      dec_q <= dec;
      for (int c = 0; c < NumCtx; c++) begin
        units_q[c] <= units_q[c] + UnitCntW'(inc_q[c]) - UnitCntW'(dec_q[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-context position, kept while other contexts are served
  // ---------------------------------------------------------------------------

  logic [NumCtx-1:0][LineW-1:0] saved_line_q;
  logic [NumCtx-1:0][ BlkW-1:0] saved_blk_q;
  logic [NumCtx-1:0] saved_fill_q, saved_close_q, saved_pre_done_q;

  // ---------------------------------------------------------------------------
  // Active unit
  // ---------------------------------------------------------------------------

  logic act_q, act_d;
  logic [IdxW-1:0] ctx_q, ctx_d;
  logic mark_q, mark_d;
  logic fill_q, fill_d;
  logic close_q, close_d;
  logic pre_done_q, pre_done_d;
  logic carry_valid_q, carry_valid_d;
  logic [SampleW-1:0] carry_q, carry_d;
  logic [LineW-1:0] line_q, line_d;
  logic [BlkW-1:0] blk_q, blk_d;
  logic [2:0] pix_q, pix_d;
  logic [BandW-1:0] band_q, band_d;
  logic need2_q, need2_d;
  logic last_q, last_d;
  logic [BandCntW-1:0] nb_q, nb_d;
  logic [7:0] w8_m1_q, w8_m1_d;
  logic [SlotW-1:0] slot_q, slot_d;
  filter_e filter_q, filter_d;

  in_entry_t head;
  logic head_valid;
  logic room;
  logic at_start;
  logic pre_pending;

  assign head = head_i[ctx_q];
  assign head_valid = head_valid_i[ctx_q];
  assign at_start = (blk_q == '0) && (pix_q == '0) && (band_q == '0);
  assign pre_pending = (head.pre_fill || head.pre_close) && !(head.has_data && pre_done_q);

  // step of the active unit
  logic emit, pop, seg_pop, advance, unit_end;
  logic mark_now, fill_now;
  logic [SampleW-1:0] smp0, smp1;
  smp_beat_t beat;
  logic step_mark, step_fill, step_close, step_pre_done, step_carry_valid;
  logic [SampleW-1:0] step_carry;
  logic [LineW-1:0] step_line;
  logic [BlkW-1:0] step_blk;
  logic [2:0] step_pix;
  logic [BandW-1:0] step_band;
  logic [BandCntW-1:0] step_rest;

  always_comb begin
    emit = 1'b0;
    pop = 1'b0;
    seg_pop = 1'b0;
    advance = 1'b0;
    unit_end = 1'b0;
    smp0 = '0;
    smp1 = '0;
    step_mark = mark_q;
    step_fill = fill_q;
    step_close = close_q;
    step_pre_done = pre_done_q;
    step_carry_valid = carry_valid_q;
    step_carry = carry_q;
    step_line = line_q;
    step_blk = blk_q;
    step_pix = pix_q;
    step_band = band_q;

    mark_now = mark_q;
    fill_now = fill_q;
    if (act_q && room) begin
      // A marker ahead of the next word is taken in the cycle that makes its
      // first beat: fill to the line end, then close.
      if (!mark_q && !fill_q && !(carry_valid_q && !need2_q) && head_valid && pre_pending) begin
        if (head.has_data) begin
          step_pre_done = 1'b1;
        end else begin
          pop = 1'b1;
        end
        if (at_start) begin
          mark_now = 1'b1;
        end else begin
          fill_now   = 1'b1;
          step_close = close_q || head.pre_close;
        end
      end

      if (mark_now) begin
        // segment end marker
        emit = 1'b1;
        seg_pop = 1'b1;
        unit_end = 1'b1;
        step_mark = 1'b0;
        step_fill = 1'b0;
        step_close = 1'b0;
        step_line = '0;
        step_blk = '0;
      end else if (fill_now) begin
        emit = 1'b1;
        advance = 1'b1;
        smp0 = carry_valid_q ? carry_q : FillSample;
        smp1 = FillSample;
        step_fill = 1'b1;
        step_carry_valid = 1'b0;
      end else if (carry_valid_q && !need2_q) begin
        emit = 1'b1;
        advance = 1'b1;
        smp0 = carry_q;
        step_carry_valid = 1'b0;
      end else if (head_valid) begin
        pop = 1'b1;
        emit = 1'b1;
        advance = 1'b1;
        step_pre_done = 1'b0;
        if (carry_valid_q) begin
          smp0 = carry_q;
          smp1 = head.data[SampleW-1:0];
          step_carry = head.data[WordW-1:SampleW];
        end else if (need2_q) begin
          smp0 = head.data[SampleW-1:0];
          smp1 = head.data[WordW-1:SampleW];
        end else begin
          smp0 = head.data[SampleW-1:0];
          step_carry = head.data[WordW-1:SampleW];
          step_carry_valid = 1'b1;
        end
      end
    end

    if (advance) begin
      if (last_q) begin
        step_band = '0;
        step_pix  = pix_q + 3'd1;
        if (pix_q == 3'd7) begin
          unit_end = 1'b1;
          if (blk_q == w8_m1_q) begin
            step_blk  = '0;
            step_fill = 1'b0;
            if (line_q == LastLine) begin
              step_line  = '0;
              step_close = 1'b1;
            end else begin
              step_line = line_q + LineW'(1);
            end
          end else begin
            step_blk = blk_q + BlkW'(1);
          end
          step_mark = step_close && (step_blk == '0);
        end
      end else begin
        step_band = band_q + (need2_q ? BandW'(2) : BandW'(1));
      end
    end

    step_rest = nb_q - BandCntW'(step_band);

    beat = '0;
    beat.ctx = CtxW'(ctx_q);
    beat.slot = slot_q;
    beat.filter = filter_q;
    if (mark_now) begin
      beat.seg_end = 1'b1;
    end else begin
      beat.line = line_q;
      beat.col = {blk_q, pix_q};
      beat.band = band_q;
      beat.two = need2_q;
      beat.pix_last = last_q;
      beat.smp0 = smp0;
      beat.smp1 = need2_q ? smp1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Context choice, round robin over contexts holding a unit
  // ---------------------------------------------------------------------------

  logic [IdxW-1:0] rr_q;
  logic [IdxW-1:0] pick;
  logic any;
  logic can_start, start, same;

  always_comb begin
    int unsigned idx;
    pick = rr_q;
    any  = 1'b0;
    for (int unsigned i = 1; i <= NumCtx; i++) begin
      idx = int'(rr_q) + i;
      if (idx >= NumCtx) begin
        idx = idx - NumCtx;
      end
      if (!any && has_unit[idx]) begin
        any  = 1'b1;
        pick = IdxW'(idx);
      end
    end
  end

  // After its own marker a context waits one cycle, so that the record of its
  // next segment is at the head of the segment queue when it is loaded.
  assign same = act_q && (pick == ctx_q);
  assign can_start = !act_q || (unit_end && !(mark_now && same));
  assign start = can_start && any;

  always_comb begin
    dec = '0;
    act_d = act_q;
    ctx_d = ctx_q;
    mark_d = step_mark;
    fill_d = step_fill;
    close_d = step_close;
    pre_done_d = step_pre_done;
    carry_valid_d = step_carry_valid;
    carry_d = step_carry;
    line_d = step_line;
    blk_d = step_blk;
    pix_d = step_pix;
    band_d = step_band;
    need2_d = (step_rest >= BandCntW'(2));
    last_d = (step_rest <= BandCntW'(2));
    nb_d = nb_q;
    w8_m1_d = w8_m1_q;
    slot_d = slot_q;
    filter_d = filter_q;

    if (start) begin
      dec[pick] = 1'b1;
      act_d = 1'b1;
      ctx_d = pick;
      if (!same) begin
        line_d = saved_line_q[pick];
        blk_d = saved_blk_q[pick];
        pix_d = '0;
        band_d = '0;
        fill_d = saved_fill_q[pick];
        close_d = saved_close_q[pick];
        pre_done_d = saved_pre_done_q[pick];
        mark_d = saved_close_q[pick] && (saved_blk_q[pick] == '0);
        carry_valid_d = 1'b0;
        nb_d = BandCntW'(seg_i[pick].nb_m1) + BandCntW'(1);
        w8_m1_d = seg_i[pick].w8_m1;
        slot_d = seg_i[pick].slot;
        filter_d = seg_i[pick].filter;
        need2_d = (seg_i[pick].nb_m1 != '0);
        last_d = (seg_i[pick].nb_m1 <= 8'd1);
      end
    end else if (unit_end) begin
      act_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
      ctx_q <= '0;
      rr_q <= IdxW'(NumCtx - 1);
      mark_q <= 1'b0;
      fill_q <= 1'b0;
      close_q <= 1'b0;
      pre_done_q <= 1'b0;
      carry_valid_q <= 1'b0;
      carry_q <= '0;
      line_q <= '0;
      blk_q <= '0;
      pix_q <= '0;
      band_q <= '0;
      need2_q <= 1'b0;
      last_q <= 1'b0;
      nb_q <= '0;
      w8_m1_q <= '0;
      slot_q <= '0;
      filter_q <= FILTER_53;
      saved_line_q <= '0;
      saved_blk_q <= '0;
      saved_fill_q <= '0;
      saved_close_q <= '0;
      saved_pre_done_q <= '0;
    end else begin
      act_q <= act_d;
      ctx_q <= ctx_d;
      mark_q <= mark_d;
      fill_q <= fill_d;
      close_q <= close_d;
      pre_done_q <= pre_done_d;
      carry_valid_q <= carry_valid_d;
      carry_q <= carry_d;
      line_q <= line_d;
      blk_q <= blk_d;
      pix_q <= pix_d;
      band_q <= band_d;
      need2_q <= need2_d;
      last_q <= last_d;
      nb_q <= nb_d;
      w8_m1_q <= w8_m1_d;
      slot_q <= slot_d;
      filter_q <= filter_d;
      if (start) begin
        rr_q <= pick;
      end
      if (unit_end) begin
        saved_line_q[ctx_q] <= step_line;
        saved_blk_q[ctx_q] <= step_blk;
        saved_fill_q[ctx_q] <= step_fill;
        saved_close_q[ctx_q] <= step_close;
        saved_pre_done_q[ctx_q] <= step_pre_done;
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ready
    assign head_ready_o[c] = pop && (ctx_q == IdxW'(c));
    assign seg_ready_o[c]  = seg_pop && (ctx_q == IdxW'(c));
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic [1:0] out_count;
  logic out_in_ready;
  logic room_q;
  logic [1:0] out_count_next;

  // The engine's own copy of the output stage's room: its enable reaches every
  // engine register, too far for the stage's count to drive.
  assign out_count_next = out_count + 2'(emit) - 2'(out_valid_o && out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else begin
      room_q <= (out_count_next != 2'd2);
    end
  end

  assign room = room_q;

  ith_fifo #(
      .Width($bits(smp_beat_t)),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit),
      .in_ready_o (out_in_ready),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(pop_has_head, pop |-> head_valid)
  `ITH_ASSERT(marker_has_segment, seg_pop |-> seg_valid_i[ctx_q])
  `ITH_ASSERT(load_has_segment, start && !same |-> seg_valid_i[pick])
  // a fill marker is written only inside a line
  logic marker_at_line_start;
  assign marker_at_line_start = act_q && room && !mark_q && !fill_q &&
      !(carry_valid_q && !need2_q) && head_valid && pre_pending && at_start;
  `ITH_ASSERT(fill_never_at_line_start, marker_at_line_start |-> !head.pre_fill)
  `ITH_ASSERT(carry_empty_at_block_end, unit_end |-> !step_carry_valid)
  for (genvar c = 0; c < NumCtx; c++) begin : g_assert
    `ITH_ASSERT(units_no_underflow, dec_q[c] |-> (units_q[c] != '0))
    `ITH_ASSERT(units_no_overflow, units_q[c] != '1)
  end
  `ITH_ASSERT(out_count_matches, (out_count != '0) == out_valid_o)
  `ITH_ASSERT(room_matches, room_q == out_in_ready)
  `ITH_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
