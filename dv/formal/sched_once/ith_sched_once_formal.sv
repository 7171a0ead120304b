// Every group of a coding segment dispatched exactly once

module ith_sched_once_formal
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic       [NumCtx-1:0]       w8_m1_i,
    input logic       [NumCtx-1:0][ 2:0] nb_m1_i,
    input logic                          open_valid_i,
    input logic                          open_ctx_i,
    input logic                          close_valid_i,
    input logic                          close_ctx_i,
    input logic       [           1:0]   close_rows_i,
    input logic                          flushed_valid_i,
    input logic                          flushed_ctx_i,
    input logic                          vdwt_job_ready_i,
    input logic                          vdwt_done_valid_i,
    input logic                          vdwt_done_ctx_i,
    input logic                          prep_job_ready_i,
    input logic       [  NumLanes-1:0]   bank_free_i,
    input logic                          lane_done_valid_i,
    input logic                          lane_done_pick_i,
    input logic       [           1:0]   lane_cost_i,
    input logic                          rda_job_ready_i,
    input logic                          rda_done_valid_i,
    input logic                          rda_done_ctx_i,
    input logic                          rda_done_slot_i,
    input logic                          pack_job_ready_i,
    input logic                          pack_done_valid_i,
    input logic                          pack_done_ctx_i,
    input logic                          err_ready_i
);

  localparam int unsigned PoolSize = 2;
  localparam int unsigned MaxGroups = 4;

  geom_t [NumCtx-1:0] geom;
  logic [NumCtx-1:0] slot_avail;
  logic [NumCtx-1:0][SlotW-1:0] slot_id;
  seg_open_t seg_open;
  seg_close_t seg_close;
  seg_flushed_t seg_flushed;
  logic vdwt_job_valid;
  vdwt_job_t vdwt_job;
  vdwt_done_t vdwt_done;
  logic prep_job_valid;
  lane_job_t prep_job;
  lane_done_t lane_done;
  logic rda_job_valid;
  rda_job_t rda_job;
  seg_flushed_t rda_done;
  logic pack_job_valid;
  pack_job_t pack_job;
  pack_done_t pack_done;

  // Fixed weights of 2 and 1 and four lane costs (128 to 1024 cycles) keep
  // the deficits moving with few free bits.
  logic [NumCtx-1:0][7:0] weight;
  logic [4:0] close_lines;

  for (genvar c = 0; c < NumCtx; c++) begin : g_weight
    assign weight[c] = (c == 0) ? 8'd2 : 8'd1;
  end

  // no lines, a partial row, one row or two rows
  always_comb begin
    unique case (close_rows_i)
      2'd0: close_lines = 5'd0;
      2'd1: close_lines = 5'd5;
      2'd2: close_lines = 5'd8;
      default: close_lines = 5'd16;
    endcase
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_geom
    assign geom[c] = '{
            w8_m1: 8'(w8_m1_i[c]),
            nb_m1: 8'(nb_m1_i[c]),
            ls: '0,
            lxy: '0,
            order: ORDER_BIP,
            prog: PROG_RES
        };
  end

  // Lending mode: strict-share buckets would hold the second group of a
  // context past the depth this proof reaches.
  ith_sched #(
      .NumCtx(NumCtx)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctx_enable_i       ('1),
      .ctx_cfg_ok_i       ('1),
      .geom_i             (geom),
      .weight_i           (weight),
      .share_lending_i    (1'b1),
      .lane_enable_i      ('1),
      .ctx_reset_req_i    ('0),
      .ctx_resume_i       ('0),
      .ctx_halt_req_i     ('0),
      .ctx_mem_idle_i     ('1),
      .ctx_job_start_i    ('0),
      .ctx_state_o        (),
      .ctx_epoch_o        (),
      .ctx_drain_done_o   (),
      .ctx_seg_pending_o  (),
      .slot_avail_o       (slot_avail),
      .slot_id_o          (slot_id),
      .seg_open_valid_i   (open_valid_i),
      .seg_open_ready_o   (),
      .seg_open_i         (seg_open),
      .seg_close_valid_i  (close_valid_i),
      .seg_close_ready_o  (),
      .seg_close_i        (seg_close),
      .seg_flushed_valid_i(flushed_valid_i),
      .seg_flushed_ready_o(),
      .seg_flushed_i      (seg_flushed),
      .vdwt_job_valid_o   (vdwt_job_valid),
      .vdwt_job_ready_i   (vdwt_job_ready_i),
      .vdwt_job_o         (vdwt_job),
      .vdwt_done_valid_i  (vdwt_done_valid_i),
      .vdwt_done_ready_o  (),
      .vdwt_done_i        (vdwt_done),
      .prep_job_valid_o   (prep_job_valid),
      .prep_job_ready_i   (prep_job_ready_i),
      .prep_job_o         (prep_job),
      .bank_free_i        (bank_free_i),
      .lane_done_valid_i  (lane_done_valid_i),
      .lane_done_ready_o  (),
      .lane_done_i        (lane_done),
      .rda_job_valid_o    (rda_job_valid),
      .rda_job_ready_i    (rda_job_ready_i),
      .rda_job_o          (rda_job),
      .rda_done_valid_i   (rda_done_valid_i),
      .rda_done_ready_o   (),
      .rda_done_i         (rda_done),
      .pack_job_valid_o   (pack_job_valid),
      .pack_job_ready_i   (pack_job_ready_i),
      .pack_job_o         (pack_job),
      .pack_done_valid_i  (pack_done_valid_i),
      .pack_done_ready_o  (),
      .pack_done_i        (pack_done),
      .err_valid_o        (),
      .err_ready_i        (err_ready_i),
      .err_o              ()
  );

  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) rst_ni == started_q);

  // geometry latched at enable
  assume property (@(posedge clk_i) !started_q ||
                   (w8_m1_i == $past(w8_m1_i) && nb_m1_i == $past(nb_m1_i)));

  logic prep_fire;
  logic rda_fire;
  logic pack_fire;
  logic vdwt_fire;

  assign prep_fire = prep_job_valid && prep_job_ready_i;
  assign rda_fire = rda_job_valid && rda_job_ready_i;
  assign pack_fire = pack_job_valid && pack_job_ready_i;
  assign vdwt_fire = vdwt_job_valid && vdwt_job_ready_i;

  // Ingest. Segments open on a free slot and close and flush in order.
  logic [NumCtx-1:0][2:0] receiving_q;
  logic [NumCtx-1:0][2:0] closed_q;

  always_comb begin
    seg_open = '0;
    seg_open.ctx = CtxW'(open_ctx_i);
    seg_open.slot = slot_id[open_ctx_i];
    seg_close = '0;
    seg_close.ctx = CtxW'(close_ctx_i);
    seg_close.lines = LineCntW'(close_lines);
    seg_close.flags.partial = (close_lines != 5'd16);
    seg_flushed = '0;
    seg_flushed.ctx = CtxW'(flushed_ctx_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      receiving_q <= '0;
      closed_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        receiving_q[c] <= receiving_q[c] + 3'(open_valid_i && open_ctx_i == c) -
            3'(close_valid_i && close_ctx_i == c);
        closed_q[c] <= closed_q[c] + 3'(close_valid_i && close_ctx_i == c) -
            3'(flushed_valid_i && flushed_ctx_i == c);
      end
    end
  end

  assume property (@(posedge clk_i) !open_valid_i || slot_avail[open_ctx_i]);
  assume property (@(posedge clk_i) !close_valid_i ||
                   receiving_q[close_ctx_i] != '0);
  assume property (@(posedge clk_i) !flushed_valid_i || closed_q[flushed_ctx_i] != '0);

  // vdwt: one band block in flight per context
  logic [NumCtx-1:0] vdwt_busy_q;

  always_comb begin
    vdwt_done = '0;
    vdwt_done.ctx = CtxW'(vdwt_done_ctx_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vdwt_busy_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (vdwt_fire && vdwt_job.ctx == CtxW'(c)) begin
          vdwt_busy_q[c] <= 1'b1;
        end else if (vdwt_done_valid_i && vdwt_done_ctx_i == c) begin
          vdwt_busy_q[c] <= 1'b0;
        end
      end
    end
  end

  assume property (@(posedge clk_i) !vdwt_done_valid_i || vdwt_busy_q[vdwt_done_ctx_i]);

  // Treeprep and lanes: a pool of jobs that finish in any order
  logic [PoolSize-1:0] pool_valid_q;
  logic [PoolSize-1:0][CtxW-1:0] pool_ctx_q;
  logic [PoolSize-1:0][SlotW-1:0] pool_slot_q;
  logic [PoolSize-1:0][GroupW-1:0] pool_group_q;
  logic pool_full;
  logic pool_free;

  always_comb begin
    pool_full = 1'b1;
    pool_free = '0;
    for (int p = PoolSize - 1; p >= 0; p--) begin
      if (!pool_valid_q[p]) begin
        pool_full = 1'b0;
        pool_free = 1'(p);
      end
    end
    lane_done = '0;
    lane_done.ctx = pool_ctx_q[lane_done_pick_i];
    lane_done.slot = pool_slot_q[lane_done_pick_i];
    lane_done.group = pool_group_q[lane_done_pick_i];
    lane_done.cycles = CycleW'(128) << lane_cost_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pool_valid_q <= '0;
    end else begin
      if (lane_done_valid_i) pool_valid_q[lane_done_pick_i] <= 1'b0;
      if (prep_fire) begin
        pool_valid_q[pool_free] <= 1'b1;
        pool_ctx_q[pool_free] <= prep_job.ctx;
        pool_slot_q[pool_free] <= prep_job.slot;
        pool_group_q[pool_free] <= prep_job.group;
      end
    end
  end

  assume property (@(posedge clk_i) !prep_job_ready_i || !pool_full);
  assume property (@(posedge clk_i) !lane_done_valid_i || pool_valid_q[lane_done_pick_i]);

  // rda: answers a coding segment once all its groups are coded
  logic [NumCtx-1:0][1:0] rda_pending_q;
  logic [NumCtx-1:0][1:0][GroupW:0] rda_groups_q;
  logic [NumCtx-1:0][1:0][GroupW:0] coded_q;
  logic [GroupW:0] coded_now;

  always_comb begin
    rda_done = '0;
    rda_done.ctx = CtxW'(rda_done_ctx_i);
    rda_done.slot = rda_done_slot_i;
    coded_now = coded_q[rda_done_ctx_i][rda_done_slot_i] +
        (GroupW + 1)'(lane_done_valid_i && lane_done.ctx == CtxW'(rda_done_ctx_i) &&
                      lane_done.slot == rda_done_slot_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rda_pending_q <= '0;
      rda_groups_q <= '0;
      coded_q <= '0;
    end else begin
      if (lane_done_valid_i) begin
        coded_q[lane_done.ctx[0]][lane_done.slot] <= coded_q[lane_done.ctx[0]][lane_done.slot] + 1'b1;
      end
      if (rda_fire) begin
        rda_pending_q[rda_job.ctx[0]][rda_job.slot] <= 1'b1;
        rda_groups_q[rda_job.ctx[0]][rda_job.slot] <= rda_job.groups;
      end
      if (rda_done_valid_i) begin
        rda_pending_q[rda_done_ctx_i][rda_done_slot_i] <= 1'b0;
        coded_q[rda_done_ctx_i][rda_done_slot_i] <= '0;
      end
    end
  end

  assume property (@(posedge clk_i) !rda_done_valid_i ||
                   (rda_pending_q[rda_done_ctx_i][rda_done_slot_i] &&
                    coded_now == rda_groups_q[rda_done_ctx_i][rda_done_slot_i]));

  // pack: one packet per context at a time
  logic [NumCtx-1:0] pack_busy_q;
  logic [NumCtx-1:0][SlotW-1:0] pack_slot_q;

  always_comb begin
    pack_done = '0;
    pack_done.ctx = CtxW'(pack_done_ctx_i);
    pack_done.slot = pack_slot_q[pack_done_ctx_i];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pack_busy_q <= '0;
      pack_slot_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (pack_fire && pack_job.ctx == CtxW'(c)) begin
          pack_busy_q[c] <= 1'b1;
          pack_slot_q[c] <= pack_job.slot;
        end else if (pack_done_valid_i && pack_done_ctx_i == c) begin
          pack_busy_q[c] <= 1'b0;
        end
      end
    end
  end

  assume property (@(posedge clk_i) !pack_done_valid_i || pack_busy_q[pack_done_ctx_i]);

  // Dispatch record per context and coding slot, checked and cleared when the
  // segment goes to pack. A segment without lines holds no coding slot.
  logic [NumCtx-1:0][1:0][MaxGroups-1:0] seen_q;
  logic [MaxGroups-1:0] expected;
  logic [2:0] rows;
  logic prep_ctx;
  logic pack_ctx;

  assign prep_ctx = prep_job.ctx[0];
  assign pack_ctx = pack_job.ctx[0];
  assign rows = 3'((pack_job.lines + LineCntW'(7)) >> 3);
  assign expected = (rows == 3'd1) ? (w8_m1_i[pack_ctx] ? 4'b0011 : 4'b0001) :
                                     (w8_m1_i[pack_ctx] ? 4'b1111 : 4'b0011);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      if (prep_fire) seen_q[prep_ctx][prep_job.slot][prep_job.group[1:0]] <= 1'b1;
      if (pack_fire && pack_job.lines != '0) seen_q[pack_ctx][pack_job.slot] <= '0;
    end
  end

  group_in_range :
  assert property (@(posedge clk_i) !rst_ni || !prep_fire ||
                   (prep_job.ctx < CtxW'(NumCtx) && prep_job.group < GroupW'(MaxGroups)));
  group_not_repeated :
  assert property (@(posedge clk_i) !rst_ni || !prep_fire ||
                   !seen_q[prep_ctx][prep_job.slot][prep_job.group[1:0]]);
  segment_complete :
  assert property (@(posedge clk_i) !rst_ni || !pack_fire || pack_job.lines == '0 ||
                   seen_q[pack_ctx][pack_job.slot] == expected);

  // dispatch and a packed coded segment within the proof depth
  dispatched :
  cover property (@(posedge clk_i) rst_ni && prep_fire);
  segment_packed :
  cover property (@(posedge clk_i) rst_ni && pack_fire && pack_job.lines != '0);

endmodule
