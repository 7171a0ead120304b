// Context side of the register block. A context is enabled in steps: when
// ENABLE is set and the scheduler reports the context disabled, we latch its
// geometry, region, weight and shadow set, run the shared layout calculator,
// and only then raise ctx_enable_o with the result of the configuration
// check. The latched copies and the committed set never change while the
// context runs, except for a COMMIT, which replaces the committed set in one
// cycle, and in the archive variant for a job start, which lays out the job's
// geometry on the same calculator.

module ith_csr_ctx
  import ith_pkg::*;
  import ith_csr_pkg::*;
#(
    parameter int unsigned NumCtx  = 4,
    parameter bit          Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // register words and write pulses
    input ctx_words_t [NumCtx-1:0] words_i,
    input logic       [NumCtx-1:0] enable_bit_i,
    input logic       [NumCtx-1:0] commit_i,
    input logic       [NumCtx-1:0] reset_write_i,
    input logic       [NumCtx-1:0] resume_write_i,
    input logic       [NumCtx-1:0] abort_write_i,
    input logic       [NumCtx-1:0] entries_short_i,
    input logic       [NumCtx-1:0] index_outside_i,
    input logic       [NumCtx-1:0] queue_busy_i,

    // latched configuration
    output logic    [NumCtx-1:0]      ctx_enable_o,
    output logic    [NumCtx-1:0]      latch_o,
    output logic    [NumCtx-1:0]      cfg_ok_o,
    output logic    [NumCtx-1:0]      cfg_invalid_o,
    output geom_t   [NumCtx-1:0]      geom_o,
    output logic    [NumCtx-1:0][7:0] weight_o,
    output region_t [NumCtx-1:0]      region_o,
    output layout_t [NumCtx-1:0]      layout_o,
    output segcfg_t [NumCtx-1:0]      segcfg_o,
    output logic    [NumCtx-1:0]      layout_change_o,

    // context control
    output logic       [NumCtx-1:0] ctx_reset_req_o,
    output logic       [NumCtx-1:0] ctx_resume_o,
    output logic       [NumCtx-1:0] reset_pending_o,
    input  ctx_state_e [NumCtx-1:0] ctx_state_i,
    input  logic       [NumCtx-1:0] ctx_drain_done_i,

    // archive job starts
    input  logic                    job_start_valid_i,
    output logic                    job_start_ready_o,
    input  job_start_t              job_start_i,
    output logic                    job_ack_valid_o,
    output logic                    job_ack_ok_o,
    output logic       [  CtxW-1:0] job_ack_ctx_o,
    output logic       [NumCtx-1:0] ctx_job_start_o,

    // CONFIG_INVALID entries
    output logic     cfg_err_valid_o,
    input  logic     cfg_err_ready_i,
    output err_evt_t cfg_err_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  // the archive variant checks the geometry per descriptor, not at enable
  localparam logic [NumCfgChecks-1:0] ArchiveEnableChecks = NumCfgChecks'(
      (1 << CfgErrWeight) | (1 << CfgErrRingSize));

  typedef enum logic [1:0] {
    EnOff,
    EnWait,
    EnCalc,
    EnOn
  } en_state_e;

  // verilator lint_off UNUSEDSIGNAL
  // reserved GEOMETRY bits
  function automatic geom_t geom_from(input logic [LiteDataW-1:0] word);
    // verilator lint_on UNUSEDSIGNAL
    geom_from.w8_m1 = word[7:0];
    geom_from.nb_m1 = word[15:8];
    geom_from.ls = word[18:16];
    geom_from.lxy = word[21:20];
    geom_from.order = order_e'(word[24]);
    geom_from.prog = prog_e'(word[25]);
  endfunction

  function automatic region_t region_from(input ctx_words_t words);
    region_from.work_base = {words[CtxWorkBaseHi][7:0], words[CtxWorkBaseLo][31:12], 12'h000};
    region_from.work_size = words[CtxWorkSize];
    region_from.ring_base = {words[CtxRingBaseHi][7:0], words[CtxRingBaseLo][31:8], 8'h00};
    region_from.ring_size = words[CtxRingSize];
  endfunction

  function automatic segcfg_t segcfg_from(input ctx_words_t words);
    segcfg_from.filter = filter_e'(words[CtxSegMode][0]);
    segcfg_from.lossless = words[CtxSegMode][1];
    segcfg_from.layers_m1 = words[CtxSegMode][3:2];
    segcfg_from.roi_en = words[CtxSegMode][4];
    segcfg_from.budget = words[CtxBudget];
    segcfg_from.bin_cap = words[CtxBinCap][BinCapW-1:0];
    segcfg_from.roi_gc0 = words[CtxRoiCols][7:0];
    segcfg_from.roi_gc1 = words[CtxRoiCols][15:8];
    segcfg_from.roi_gr0 = words[CtxRoiRows][2:0];
    segcfg_from.roi_gr1 = words[CtxRoiRows][10:8];
    segcfg_from.sat_level = words[CtxSatLevel][SampleW-1:0];
    segcfg_from.stuck_band = words[CtxStuckBand][BandW-1:0];
  endfunction

  // Enable sequence and layout
  en_state_e [NumCtx-1:0] en_state_q;
  logic [NumCtx-1:0] calc_request, calc_grant;
  logic [CtxIdxW-1:0] grant_idx, calc_ctx_q;
  logic calc_busy, calc_done, calc_ok;
  layout_t calc_layout;
  logic [NumCfgChecks-1:0] calc_err;

  // An archive enable waits while the disabled queue still skips for an abort
  // or writes a record, so that the ring check sees the Q_HEAD the queue will
  // start from.
  for (genvar i = 0; i < NumCtx; i++) begin : g_request
    assign calc_request[i] = (en_state_q[i] == EnWait) && enable_bit_i[i] &&
        (ctx_state_i[i] == CTX_DISABLED) && !(Archive && queue_busy_i[i]);
  end

  always_comb begin
    calc_grant = '0;
    grant_idx  = '0;
    if (!calc_busy) begin
      for (int i = NumCtx - 1; i >= 0; i--) begin
        if (calc_request[i]) begin
          calc_grant = '0;
          calc_grant[i] = 1'b1;
          grant_idx = CtxIdxW'(i);
        end
      end
    end
  end

  // Job starts share the calculator and wait for enables. The job's own
  // geometry is laid out against the work region latched at enable.
  logic job_grant, job_busy_q, job_done, job_ok;
  job_start_t job_q;
  logic [CtxIdxW-1:0] job_idx;
  region_t [NumCtx-1:0] region_q;

  assign job_start_ready_o = Archive && !calc_busy && (calc_request == '0) && !job_busy_q;
  assign job_grant = job_start_valid_i && job_start_ready_o;
  assign job_idx = CtxIdxW'(job_start_i.ctx);
  assign job_done = calc_done && job_busy_q;
  assign job_ok = !calc_err[CfgErrWorkSize];

  geom_t calc_geom;
  logic [7:0] calc_weight;
  logic [OffsetW-1:0] calc_work_size, calc_ring_size;

  always_comb begin
    if (job_grant) begin
      calc_geom = job_start_i.geom;
      calc_weight = 8'd1;
      calc_work_size = region_q[job_idx].work_size;
      calc_ring_size = RingSizeMin;
    end else begin
      calc_geom = geom_from(words_i[grant_idx][CtxGeometry]);
      calc_weight = words_i[grant_idx][CtxWeight][7:0];
      calc_work_size = words_i[grant_idx][CtxWorkSize];
      calc_ring_size = words_i[grant_idx][CtxRingSize];
    end
  end

  ith_csr_layout u_layout (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    ((|calc_grant) || job_grant),
      .geom_i     (calc_geom),
      .weight_i   (calc_weight),
      .work_size_i(calc_work_size),
      .ring_size_i(calc_ring_size),
      .busy_o     (calc_busy),
      .done_o     (calc_done),
      .layout_o   (calc_layout),
      .cfg_ok_o   (calc_ok),
      .cfg_err_o  (calc_err)
  );

  // checks at enable, with Q_ENTRIES and without the geometry in the archive variant
  logic entries_short_q;
  logic index_outside_q;
  logic [NumCfgChecks-1:0] enable_err;
  logic enable_ok;

  always_comb begin
    enable_err = calc_err;
    if (Archive) begin
      enable_err = calc_err & ArchiveEnableChecks;
      enable_err[CfgErrEntries] = entries_short_q;
      enable_err[CfgErrQueueIndex] = index_outside_q;
    end
  end

  assign enable_ok = Archive ? (enable_err == '0) : calc_ok;

  geom_t [NumCtx-1:0] geom_q;
  logic [NumCtx-1:0][7:0] weight_q;
  layout_t [NumCtx-1:0] layout_q;
  segcfg_t [NumCtx-1:0] segcfg_q;
  logic [NumCtx-1:0] cfg_ok_q, cfg_invalid_q;
  logic [NumCtx-1:0] cfg_err_req_q;
  logic [NumCtx-1:0][NumCfgChecks-1:0] cfg_err_detail_q;
  logic [NumCtx-1:0] calc_finish, job_latch;

  for (genvar i = 0; i < NumCtx; i++) begin : g_finish
    assign calc_finish[i] = calc_done && !job_busy_q && (calc_ctx_q == CtxIdxW'(i)) &&
        (en_state_q[i] == EnCalc) && enable_bit_i[i];
    assign job_latch[i] = job_done && job_ok && (job_q.ctx == CtxW'(i));
  end

  logic cfg_src_valid_q;
  logic [CtxIdxW-1:0] cfg_src_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_state_q <= {NumCtx{EnOff}};
      calc_ctx_q <= '0;
      geom_q <= '0;
      weight_q <= '0;
      region_q <= '0;
      layout_q <= '0;
      segcfg_q <= '0;
      cfg_ok_q <= '0;
      cfg_invalid_q <= '0;
      cfg_err_req_q <= '0;
      cfg_err_detail_q <= '0;
      entries_short_q <= 1'b0;
      index_outside_q <= 1'b0;
    end else begin
      if (|calc_grant) begin
        calc_ctx_q <= grant_idx;
        entries_short_q <= entries_short_i[grant_idx];
        index_outside_q <= index_outside_i[grant_idx];
      end

      for (int unsigned i = 0; i < NumCtx; i++) begin
        if (!enable_bit_i[i]) begin
          en_state_q[i] <= EnOff;
        end else begin
          unique case (en_state_q[i])
            EnOff:   en_state_q[i] <= EnWait;
            EnWait:  if (calc_grant[i]) en_state_q[i] <= EnCalc;
            EnCalc:  if (calc_finish[i]) en_state_q[i] <= EnOn;
            default: ;
          endcase
        end

        // Enabling latches the geometry group and commits the shadow set. An
        // archive context gets its geometry, settings and job buffer from each
        // job instead, and until its first job the ring is the output window.
        if (calc_grant[i]) begin
          geom_q[i]   <= Archive ? '0 : geom_from(words_i[i][CtxGeometry]);
          weight_q[i] <= words_i[i][CtxWeight][7:0];
          region_q[i] <= region_from(words_i[i]);
          segcfg_q[i] <= Archive ? '0 : segcfg_from(words_i[i]);
        end else if (job_latch[i]) begin
          geom_q[i] <= job_q.geom;
          segcfg_q[i] <= job_q.cfg;
          region_q[i].ring_base <= job_q.out_base;
          region_q[i].ring_size <= job_q.out_size;
          layout_q[i] <= calc_layout;
        end else if (commit_i[i]) begin
          segcfg_q[i] <= segcfg_from(words_i[i]);
        end

        if (calc_finish[i]) begin
          layout_q[i] <= Archive ? '0 : calc_layout;
          cfg_ok_q[i] <= enable_ok;
          cfg_invalid_q[i] <= !enable_ok;
          cfg_err_detail_q[i] <= enable_err;
        end

        if (calc_finish[i] && !enable_ok) begin
          cfg_err_req_q[i] <= 1'b1;
        end else if (cfg_err_ready_i && (cfg_src_ctx_q == CtxIdxW'(i))) begin
          cfg_err_req_q[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < NumCtx; i++) begin : g_enable_out
    assign ctx_enable_o[i] = (en_state_q[i] == EnOn);
  end

  // job answers, one cycle after the latch so that the new fields are visible
  logic job_ack_valid_q, job_ack_ok_q;
  logic [  CtxW-1:0] job_ack_ctx_q;
  logic [NumCtx-1:0] ctx_job_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= 1'b0;
      job_q <= '0;
      job_ack_valid_q <= 1'b0;
      job_ack_ok_q <= 1'b0;
      job_ack_ctx_q <= '0;
      ctx_job_start_q <= '0;
    end else begin
      if (job_grant) begin
        job_busy_q <= 1'b1;
        job_q <= job_start_i;
      end else if (job_done) begin
        job_busy_q <= 1'b0;
      end
      job_ack_valid_q <= job_done;
      job_ack_ok_q <= job_done && job_ok;
      if (job_done) job_ack_ctx_q <= job_q.ctx;
      ctx_job_start_q <= job_latch;
    end
  end

  assign job_ack_valid_o = job_ack_valid_q;
  assign job_ack_ok_o = job_ack_ok_q;
  assign job_ack_ctx_o = job_ack_ctx_q;
  assign ctx_job_start_o = ctx_job_start_q;

  // the region or layout of a context changed in this cycle
  logic [NumCtx-1:0] layout_change_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_change_q <= '0;
    end else begin
      layout_change_q <= calc_grant | calc_finish | job_latch;
    end
  end

  assign layout_change_o = layout_change_q;
  assign cfg_ok_o = cfg_ok_q;
  assign cfg_invalid_o = cfg_invalid_q;
  assign latch_o = calc_grant;
  assign geom_o = geom_q;
  assign weight_o = weight_q;
  assign region_o = region_q;
  assign layout_o = layout_q;
  assign segcfg_o = segcfg_q;

  // CONFIG_INVALID entries, one context at a time
  logic [CtxIdxW-1:0] cfg_pick;

  always_comb begin
    cfg_pick = '0;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      if (cfg_err_req_q[i]) cfg_pick = CtxIdxW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_src_valid_q <= 1'b0;
      cfg_src_ctx_q   <= '0;
    end else if (cfg_src_valid_q) begin
      if (cfg_err_ready_i) cfg_src_valid_q <= 1'b0;
    end else if (|cfg_err_req_q) begin
      cfg_src_valid_q <= 1'b1;
      cfg_src_ctx_q   <= cfg_pick;
    end
  end

  assign cfg_err_valid_o = cfg_src_valid_q;
  always_comb begin
    cfg_err_o = '0;
    cfg_err_o.code = ERR_CONFIG_INVALID;
    cfg_err_o.ctx = CtxW'(cfg_src_ctx_q);
    cfg_err_o.detail = 32'(cfg_err_detail_q[cfg_src_ctx_q]);
  end


  // Context control pulses; an ABORT drains the context as a RESET does
  logic [NumCtx-1:0] reset_req_q, resume_q, reset_pending_q;
  logic [NumCtx-1:0] reset_write, reset_over;

  for (genvar i = 0; i < NumCtx; i++) begin : g_control
    assign reset_write[i] = (reset_write_i[i] || abort_write_i[i]) && (en_state_q[i] == EnOn);
    assign reset_over[i] = ctx_drain_done_i[i] ||
        ((ctx_state_i[i] == CTX_DISABLED) && (en_state_q[i] != EnOn));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_req_q <= '0;
      resume_q <= '0;
      reset_pending_q <= '0;
    end else begin
      reset_req_q <= reset_write;
      resume_q <= resume_write_i;
      // a new request wins over the end of an earlier drain
      reset_pending_q <= reset_write | (reset_pending_q & ~reset_over);
    end
  end

  assign ctx_reset_req_o = reset_req_q;
  assign ctx_resume_o = resume_q;
  assign reset_pending_o = reset_pending_q;


  `ITH_ASSERT_INIT(ctx_count_in_range, NumCtx >= 1 && NumCtx <= MaxCtx)
  `ITH_ASSERT(single_calc_grant, $onehot0(calc_grant))
  `ITH_ASSERT_HANDSHAKE(job_start_handshake, job_start_valid_i, job_start_ready_o, job_start_i)
  `ITH_ASSERT(job_ack_once, job_ack_valid_o |-> $past(job_busy_q) && !job_busy_q)
  `ITH_ASSERT(job_start_with_ok_ack, (|ctx_job_start_o) |-> job_ack_valid_o && job_ack_ok_o)
  `ITH_ASSERT(job_start_of_acked_ctx,
              job_ack_ok_o |-> ctx_job_start_o == NumCtx'(1) << job_ack_ctx_o[CtxIdxW-1:0])
  `ITH_ASSERT(job_and_enable_apart, !(job_grant && (|calc_grant)))
  `ITH_ASSERT_HANDSHAKE(cfg_err_handshake, cfg_err_valid_o, cfg_err_ready_i, cfg_err_o)

  for (genvar i = 0; i < NumCtx; i++) begin : g_check
    `ITH_ASSERT(enable_after_calc, $rose(ctx_enable_o[i]) |-> $past(calc_finish[i]))
    `ITH_ASSERT(enable_from_disabled, calc_grant[i] |-> ctx_state_i[i] == CTX_DISABLED)
    `ITH_ASSERT(latched_stable,
                ctx_enable_o[i] && $past(
                    ctx_enable_o[i]
                ) |-> $stable(
                    geom_o[i]
                ) && $stable(
                    weight_o[i]
                ) && $stable(
                    region_o[i]
                ) && $stable(
                    layout_o[i]
                ) || $past(
                    job_latch[i]
                ))
    `ITH_ASSERT(segcfg_changes_on_commit,
                ctx_enable_o[i] && $past(
                    ctx_enable_o[i]
                ) && !$stable(
                    segcfg_o[i]
                ) |-> $past(
                    commit_i[i] || job_latch[i]
                ))
    `ITH_ASSERT(pulses_single, ctx_reset_req_o[i] |=> !ctx_reset_req_o[i])
  end

endmodule
