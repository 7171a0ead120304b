// Horizontal wavelet transform. The line engine runs level-1 lifting on every
// band of the pixel stream from specdwt, two coefficients per clock in two lanes
// (even and odd bands), and collects each segment buffer row (low and high
// outputs 4g to 4g + 3 of a band block) in a write-combining buffer, from which
// ith_hdwt_drain writes the row as one burst. A beat is issued only when the
// buffer entry of the row it opens has been drained. The strip engine
// (ith_hdwt_strip) runs H2 and H3 for ith_vdwt on its own channels.

module ith_hdwt
  import ith_pkg::*;
  import ith_dwt_pkg::*;
  import ith_hdwt_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  geom_t        [NumCtx-1:0] geom_i,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  coef_beat_t                in_i,
    output logic                      seg_flushed_valid_o,
    input  logic                      seg_flushed_ready_i,
    output seg_flushed_t              seg_flushed_o,
    output logic                      wr_req_valid_o,
    input  logic                      wr_req_ready_i,
    output mem_req_t                  wr_req_o,
    output logic                      wr_data_valid_o,
    input  logic                      wr_data_ready_i,
    output mem_wdata_t                wr_data_o,
    input  logic                      wr_done_i,
    input  logic                      wr_err_i,
    // strip engine
    input  logic                      ll1_valid_i,
    output logic                      ll1_ready_o,
    input  strip_beat_t               ll1_i,
    output logic                      h2_valid_o,
    input  logic                      h2_ready_i,
    output strip_beat_t               h2_o,
    input  logic                      ll2_valid_i,
    output logic                      ll2_ready_o,
    input  strip_beat_t               ll2_i,
    output logic                      h3_valid_o,
    input  logic                      h3_ready_i,
    output strip_beat_t               h3_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned RingW = $clog2(LineRing);
  localparam int unsigned EntryW = RingW + CtxIdxW;
  localparam int unsigned NumEntries = LineRing << CtxIdxW;
  localparam int unsigned UsedW = $clog2(LineRing + 1);
  localparam int unsigned LaneDepth = NumCtx * MaxBands / 2;
  localparam int unsigned LaneAddrW = $clog2(LaneDepth);
  localparam int unsigned Latency = LiftLatency;
  localparam int unsigned UnitFifoDepth = 256;
  localparam int unsigned UnitCntW = $clog2(UnitFifoDepth + 3);
  // the credit is checked on the count of the clock before, and a unit is
  // pushed one clock after the lanes
  localparam int unsigned CreditLimit = UnitFifoDepth - Latency - 6;

  // decoded beat
  typedef struct packed {
    logic                marker;
    logic [CtxIdxW-1:0]  ctx;
    logic [SlotW-1:0]    slot;
    logic [LineW-1:0]    line;
    logic [BandBlkW-1:0] bb;
    logic [2:0]          band;
    logic                two;
    lift_op_e            op;
    filter_e             filter;
    logic                first;
    logic                second;
    logic                raw;
    logic [ColW-1:0]     col_low;
    logic                main_out;
    logic                tail_out;
    logic                unit_first;
    logic                unit_done;
    logic [WordW-1:0]    x1;
    logic [WordW-1:0]    x0;
  } dec_t;

  // what the write stage needs of a beat
  typedef struct packed {
    logic                marker;
    logic [CtxIdxW-1:0]  ctx;
    logic [SlotW-1:0]    slot;
    logic [LineW-1:0]    line;
    logic [BandBlkW-1:0] bb;
    logic [2:1]          band_pair;
    logic                two;
    logic                raw;
    logic [ColW-1:0]     col_low;
    logic                main_out;
    logic                tail_out;
    logic                unit_done;
    logic [EntryW-1:0]   entry;
  } tag_t;

  logic alive_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // decode
  dec_t dec;
  logic [8:0] w8;
  logic raw_in;
  logic [ColW:0] width;
  logic [ColW-1:0] col, j;
  logic f97, band0, blk_last;

  assign w8 = {1'b0, geom_i[in_i.ctx[CtxIdxW-1:0]].w8_m1} + 9'd1;
  assign raw_in = (geom_i[in_i.ctx[CtxIdxW-1:0]].lxy == '0);
  assign width = {w8, 3'b000};
  assign col = in_i.col;
  assign f97 = (in_i.filter == FILTER_97);
  assign band0 = (in_i.band[2:0] == 3'd0);
  assign blk_last = (in_i.band[2:0] == 3'd6) || in_i.pix_last;

  always_comb begin
    dec = '0;
    dec.marker = in_i.seg_end;
    dec.ctx = in_i.ctx[CtxIdxW-1:0];
    dec.slot = in_i.slot;
    dec.line = in_i.line;
    dec.bb = in_i.band[BandW-1:3];
    dec.band = in_i.band[2:0];
    dec.two = in_i.two;
    dec.filter = in_i.filter;
    dec.raw = raw_in;
    dec.x0 = in_i.coef0;
    dec.x1 = in_i.coef1;

    if (dec.raw) dec.op = LIFT_RAW;
    else if (col == '0) dec.op = LIFT_FIRST;
    else if ({1'b0, col} == width - 1'b1) dec.op = LIFT_LAST;
    else if (col[0]) dec.op = LIFT_ODD;
    else dec.op = LIFT_EVEN;

    j = (dec.op == LIFT_LAST) ? ColW'({w8, 2'b00}) : (col >> 1);
    dec.first = (dec.op == LIFT_EVEN || dec.op == LIFT_LAST) && (j == ColW'(1));
    dec.second = (dec.op == LIFT_EVEN || dec.op == LIFT_LAST) && (j == ColW'(2));

    unique case (dec.op)
      LIFT_RAW:  dec.main_out = 1'b1;
      LIFT_EVEN: dec.main_out = f97 ? (j >= ColW'(2)) : 1'b1;
      LIFT_LAST: dec.main_out = 1'b1;
      default:   dec.main_out = 1'b0;
    endcase
    dec.tail_out = (dec.op == LIFT_LAST) && f97;
    dec.col_low = dec.raw ? col : (j - (f97 ? ColW'(2) : ColW'(1)));

    // first write and completion of the row this beat touches
    dec.unit_first = dec.main_out && band0 &&
        (dec.raw ? (dec.col_low[2:0] == 3'd0) : (dec.col_low[1:0] == 2'd0));
    dec.unit_done = dec.main_out && blk_last &&
        (dec.raw ? (dec.col_low[2:0] == 3'd7) :
                   (dec.op == LIFT_LAST || dec.col_low[1:0] == 2'd3));
  end

  // decode register and issue
  //
  // Each context has a ring of LineRing buffer entries, entry {index,
  // context}. A row takes the next entry at its first write and keeps it (per
  // band block) until it has been drained. Entries leave a ring in the order
  // they were taken, so a count of entries in use per ring is all the
  // bookkeeping needed.
  dec_t d_q;
  logic d_valid_q, issue, entry_free, credit_ok_q;
  logic [UnitCntW-1:0] unit_count;
  logic [RingW-1:0] next_q[NumCtx];
  logic [EntryW-1:0] cur_q[NumCtx][MaxBands/8];
  logic [EntryW-1:0] entry;
  logic [UsedW-1:0] used_q[NumCtx];
  logic [NumCtx-1:0] full_q;
  logic take;

  assign entry = d_q.unit_first ? {next_q[d_q.ctx], d_q.ctx} : cur_q[d_q.ctx][d_q.bb];
  assign entry_free = !(d_q.unit_first && full_q[d_q.ctx]);
  assign issue = d_valid_q && credit_ok_q && (d_q.marker || entry_free);
  assign in_ready_o = alive_q && (!d_valid_q || issue);
  assign take = issue && !d_q.marker && d_q.unit_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      d_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) d_q <= dec;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ok_q <= 1'b0;
    end else begin
      credit_ok_q <= (unit_count < UnitCntW'(CreditLimit));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < int'(NumCtx); c++) begin
        next_q[c] <= '0;
        for (int b = 0; b < int'(MaxBands / 8); b++) cur_q[c][b] <= '0;
      end
    end else begin
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (take && d_q.ctx == CtxIdxW'(c)) begin
          next_q[c] <= (next_q[c] == RingW'(LineRing - 1)) ? '0 : next_q[c] + 1'b1;
        end
      end
      if (take) cur_q[d_q.ctx][d_q.bb] <= entry;
    end
  end

  // entries in use per ring
  logic clr_valid;
  logic [CtxIdxW-1:0] clr_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < int'(NumCtx); c++) used_q[c] <= '0;
      full_q <= '0;
    end else begin
      for (int c = 0; c < int'(NumCtx); c++) begin
        logic [UsedW-1:0] used_next;
        used_next = used_q[c] + UsedW'(take && d_q.ctx == CtxIdxW'(c)) -
            UsedW'(clr_valid && clr_ctx == CtxIdxW'(c));
        used_q[c] <= used_next;
        full_q[c] <= (used_next == UsedW'(LineRing));
      end
    end
  end

  // lanes
  logic lane_valid[2];
  lift_in_t lane_in[2];
  logic [1:0][WordW-1:0] lane_lo, lane_hi, lane_lo_tail, lane_hi_tail;
  logic [LaneAddrW-1:0] lane_addr;

  assign lane_addr = LaneAddrW'({d_q.ctx, d_q.bb, d_q.band[2:1]});

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign lane_valid[l] = issue && !d_q.marker && (l == 0 || d_q.two);
    assign lane_in[l].op = d_q.op;
    assign lane_in[l].filter = d_q.filter;
    assign lane_in[l].first = d_q.first;
    assign lane_in[l].second = d_q.second;
    assign lane_in[l].x = (l == 0) ? d_q.x0 : d_q.x1;

    ith_hdwt_lift #(
        .Depth(LaneDepth)
    ) u_lift (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (lane_valid[l]),
        .addr_i   (lane_addr),
        .in_i     (lane_in[l]),
        .lo_o     (lane_lo[l]),
        .hi_o     (lane_hi[l]),
        .lo_tail_o(lane_lo_tail[l]),
        .hi_tail_o(lane_hi_tail[l])
    );
  end

  // beat descriptions travel beside the lanes
  tag_t tag_in;
  tag_t [Latency-1:0] tag_q;
  logic [Latency-1:0] tag_valid_q;

  always_comb begin
    tag_in.marker = d_q.marker;
    tag_in.ctx = d_q.ctx;
    tag_in.slot = d_q.slot;
    tag_in.line = d_q.line;
    tag_in.bb = d_q.bb;
    tag_in.band_pair = d_q.band[2:1];
    tag_in.two = d_q.two;
    tag_in.raw = d_q.raw;
    tag_in.col_low = d_q.col_low;
    tag_in.main_out = d_q.main_out;
    tag_in.tail_out = d_q.tail_out;
    tag_in.unit_done = d_q.unit_done;
    tag_in.entry = entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[Latency-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_in;
    for (int i = 1; i < int'(Latency); i++) tag_q[i] <= tag_q[i-1];
  end

  // Buffer writes. Word (position p, band j) of a row sits in bank {p[2],
  // j ^ {p[1], 00}, p[0]} at address {entry, p[1]}. The band rotation puts the
  // eight words of every drained beat in eight different banks, whatever the
  // bands a row keeps. Each bank is registered on its own, so that every macro
  // pin is driven by its own flop.
  tag_t t_out;
  logic out_valid;
  logic [31:0] bank_we, bank_we_q;
  logic [31:0][EntryW:0] bank_addr, bank_addr_q;
  logic [31:0][WordW-1:0] bank_data, bank_data_q;

  assign t_out = tag_q[Latency-1];
  assign out_valid = tag_valid_q[Latency-1] && !t_out.marker;

  always_comb begin
    for (int b = 0; b < 32; b++) begin
      logic [2:0] p, band;
      logic lane_on;
      p = 3'b000;
      band = 3'(b >> 1) ^ {t_out.col_low[1], 2'b00};
      bank_we[b] = 1'b0;
      bank_data[b] = '0;
      if (t_out.raw) begin
        p = t_out.col_low[2:0];
        if (t_out.main_out && p[2] == b[4] && p[0] == b[0]) begin
          bank_we[b]   = 1'b1;
          bank_data[b] = lane_lo[band[0]];
        end
      end else if (t_out.main_out && t_out.col_low[0] == b[0]) begin
        p = {b[4], t_out.col_low[1:0]};
        bank_we[b] = 1'b1;
        bank_data[b] = b[4] ? lane_hi[band[0]] : lane_lo[band[0]];
      end else if (t_out.tail_out && b[0]) begin
        // the 9/7 tail is output 4g + 3 beside main output 4g + 2
        p = {b[4], 2'b11};
        band = 3'(b >> 1) ^ 3'b100;
        bank_we[b] = 1'b1;
        bank_data[b] = b[4] ? lane_hi_tail[band[0]] : lane_lo_tail[band[0]];
      end
      lane_on = out_valid && (band[2:1] == t_out.band_pair) && (!band[0] || t_out.two);
      bank_we[b] = bank_we[b] && lane_on;
      bank_addr[b] = {t_out.entry, p[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_we_q <= '0;
    else bank_we_q <= bank_we;
  end

  // Load a bank's address and data only with its own write, so that synthesis
  // cannot merge the copies of different banks into one register.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 32; b++) begin
      if (bank_we[b]) begin
        bank_addr_q[b] <= bank_addr[b];
        bank_data_q[b] <= bank_data[b];
      end
    end
  end

  // finished rows, pushed with their last write
  logic unit_push, unit_push_q;
  line_unit_t unit, unit_q;

  assign unit_push = tag_valid_q[Latency-1] && (t_out.marker || t_out.unit_done);

  always_comb begin
    unit = '0;
    unit.marker = t_out.marker;
    unit.ctx = CtxW'(t_out.ctx);
    unit.slot = t_out.slot;
    unit.line = t_out.line;
    unit.bb = t_out.bb;
    unit.gc = t_out.raw ? t_out.col_low[ColW-1:3] : ColBlkW'(t_out.col_low[ColW-1:2]);
    unit.entry = LineEntryW'(t_out.entry);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unit_push_q <= 1'b0;
    else unit_push_q <= unit_push;
  end

  always_ff @(posedge clk_i) begin
    unit_q <= unit;
  end

  ith_hdwt_drain #(
      .NumCtx    (NumCtx),
      .NumEntries(NumEntries),
      .FifoDepth (UnitFifoDepth)
  ) u_drain (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .geom_i             (geom_i),
      .bank_we_i          (bank_we_q),
      .bank_addr_i        (bank_addr_q),
      .bank_data_i        (bank_data_q),
      .unit_push_i        (unit_push_q),
      .unit_i             (unit_q),
      .unit_count_o       (unit_count),
      .clr_valid_o        (clr_valid),
      .clr_ctx_o          (clr_ctx),
      .seg_flushed_valid_o(seg_flushed_valid_o),
      .seg_flushed_ready_i(seg_flushed_ready_i),
      .seg_flushed_o      (seg_flushed_o),
      .wr_req_valid_o     (wr_req_valid_o),
      .wr_req_ready_i     (wr_req_ready_i),
      .wr_req_o           (wr_req_o),
      .wr_data_valid_o    (wr_data_valid_o),
      .wr_data_ready_i    (wr_data_ready_i),
      .wr_data_o          (wr_data_o),
      .wr_done_i          (wr_done_i),
      .wr_err_i           (wr_err_i)
  );

  ith_hdwt_strip #(
      .NumCtx(NumCtx)
  ) u_strip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .geom_i     (geom_i),
      .ll1_valid_i(ll1_valid_i),
      .ll1_ready_o(ll1_ready_o),
      .ll1_i      (ll1_i),
      .h2_valid_o (h2_valid_o),
      .h2_ready_i (h2_ready_i),
      .h2_o       (h2_o),
      .ll2_valid_i(ll2_valid_i),
      .ll2_ready_o(ll2_ready_o),
      .ll2_i      (ll2_i),
      .h3_valid_o (h3_valid_o),
      .h3_ready_i (h3_ready_i),
      .h3_o       (h3_o)
  );

  `ITH_ASSERT_HANDSHAKE(in_hs, in_valid_i, in_ready_o, in_i)
  `ITH_ASSERT(ctx_in_range, in_valid_i && in_ready_o |-> int'(in_i.ctx) < int'(NumCtx))
  `ITH_ASSERT(band_pairs_even, in_valid_i && in_ready_o && !in_i.seg_end |-> !in_i.band[0])
  `ITH_ASSERT(col_in_range, in_valid_i && in_ready_o && !in_i.seg_end |-> {1'b0, in_i.col} < width)
  for (genvar c = 0; c < int'(NumCtx); c++) begin : g_ring_check
    `ITH_ASSERT(ring_in_range, used_q[c] <= UsedW'(LineRing))
    `ITH_ASSERT(clear_in_use, clr_valid && clr_ctx == CtxIdxW'(c) |-> used_q[c] != '0)
  end
  `ITH_ASSERT(
      entry_in_ring,
      take |-> entry[CtxIdxW-1:0] == d_q.ctx && int'(entry[EntryW-1:CtxIdxW]) < int'(LineRing))
  `ITH_ASSERT(unit_fifo_room, unit_count < UnitCntW'(UnitFifoDepth))

endmodule
