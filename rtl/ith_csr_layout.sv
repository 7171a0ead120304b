// Work region layout and configuration check of one context, run once at
// enable. The slot sizes are products of the column block count with small
// geometry terms; we form them with a shift-and-add multiplier that takes one
// bit of W/8 per cycle, then round each slot up to 4 KiB and add up the bases
// one per cycle. A BIL context adds its two staging slots at the end, each of
// NL lines. A run takes 20 cycles from start to done.

module ith_csr_layout
  import ith_pkg::*;
  import ith_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                start_i,
    input geom_t               geom_i,
    input logic  [        7:0] weight_i,
    input logic  [OffsetW-1:0] work_size_i,
    input logic  [OffsetW-1:0] ring_size_i,

    output logic                       busy_o,
    output logic                       done_o,
    output layout_t                    layout_o,
    output logic                       cfg_ok_o,
    output logic    [NumCfgChecks-1:0] cfg_err_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumProducts = 4;
  localparam int unsigned MultBits = 9;
  localparam int unsigned ClassCntW = 6;
  localparam int unsigned ChunkCntW = 10;
  localparam logic [OffsetW-1:0] PageMask = 32'h0000_0FFF;

  typedef enum logic [3:0] {
    StIdle,
    StClasses,
    StChunks,
    StTables,
    StMultiply,
    StRound,
    StCoefBase,
    StCodedBase,
    StRdtabBase,
    StNeeded,
    StStage,
    StCheck
  } step_e;

  // product index
  localparam int unsigned PrSegbuf = 0;
  localparam int unsigned PrCoef = 1;
  localparam int unsigned PrCoded = 2;
  localparam int unsigned PrRdtab = 3;

  step_e step_q;
  geom_t geom_q;
  logic [7:0] weight_q;
  logic [OffsetW-1:0] work_size_q, ring_size_q;
  logic [ClassCntW-1:0] classes_q;
  logic [ChunkCntW-1:0] chunks_q;
  logic [NumProducts-1:0][OffsetW-1:0] mcand_q, acc_q;
  logic [3:0] bit_q;
  layout_t layout_q;
  logic done_q;
  logic cfg_ok_q;
  logic [NumCfgChecks-1:0] cfg_err_q;
  logic [OffsetW-1:0] stage_bytes_q, stage_slot_q;

  // geometry terms
  logic [MultBits-1:0] w8;
  logic [MultBits-1:0] nb;
  logic [5:0] nbb;
  logic [3:0] ls_p1;
  logic [ClassCntW-1:0] classes;
  logic [2:0] log2_nb;

  assign w8 = {1'b0, geom_q.w8_m1} + 1'b1;
  assign nb = {1'b0, geom_q.nb_m1} + 1'b1;
  assign nbb = {1'b0, geom_q.nb_m1[7:3]} + 1'b1;
  assign ls_p1 = {1'b0, geom_q.ls} + 1'b1;

  // lines a staging slot holds, as a power of two
  logic [StageLinesLgW-1:0] stage_lg;
  assign stage_lg = stage_lines_lg(geom_q.w8_m1, geom_q.nb_m1);

  always_comb begin
    unique case (geom_q.lxy)
      2'd0: classes = ClassCntW'(ls_p1);
      2'd1: classes = ClassCntW'(ls_p1) << 1;
      2'd2: classes = (ClassCntW'(ls_p1) << 1) + ClassCntW'(ls_p1);
      default: classes = ClassCntW'(ls_p1) << 2;
    endcase
  end

  // floor(log2 NB), NB from 1 to 256 gives 0 to 8; 8 only at 256, which
  // the 3-bit value wraps to 0, so that case is handled in the check
  always_comb begin
    log2_nb = '0;
    for (int unsigned i = 1; i < MultBits - 1; i++) begin
      if (nb[i]) log2_nb = 3'(i);
    end
  end

  // LT = ceil(4 (K + 1) / 256) * 256, RT = ceil(8 (K + 1) / 256) * 256
  logic [OffsetW-1:0] length_table, rd_table;

  assign length_table = ((OffsetW'(chunks_q) + 32'd64) >> 6) << 8;
  assign rd_table = ((OffsetW'(chunks_q) + 32'd32) >> 5) << 8;

  function automatic logic [OffsetW-1:0] round_page(input logic [OffsetW-1:0] x);
    round_page = (x + PageMask) & ~PageMask;
  endfunction

  // the layout does not depend on the progression order
  logic unused_prog;
  assign unused_prog = geom_q.prog;

  // configuration checks
  logic [NumCfgChecks-1:0] cfg_err;
  logic ls_too_deep;

  assign ls_too_deep = (geom_q.ls > 3'(MaxLs)) || (!nb[MultBits-1] && (geom_q.ls > log2_nb));

  always_comb begin
    cfg_err = '0;
    cfg_err[CfgErrWidth] = {1'b0, geom_q.w8_m1} > MultBits'(MaxWidth / 8 - 1);
    cfg_err[CfgErrBands] = {1'b0, geom_q.nb_m1} > MultBits'(MaxBands - 1);
    cfg_err[CfgErrLs] = ls_too_deep;
    cfg_err[CfgErrLxy] = {1'b0, geom_q.lxy} > 3'(MaxLxy);
    cfg_err[CfgErrOrder] = 1'b0;
    cfg_err[CfgErrWeight] = (weight_q == '0);
    cfg_err[CfgErrWorkSize] = (work_size_q < layout_q.needed);
    cfg_err[CfgErrRingSize] = (ring_size_q < RingSizeMin);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StIdle;
      geom_q <= '0;
      weight_q <= '0;
      work_size_q <= '0;
      ring_size_q <= '0;
      classes_q <= '0;
      chunks_q <= '0;
      mcand_q <= '0;
      acc_q <= '0;
      bit_q <= '0;
      layout_q <= '0;
      stage_bytes_q <= '0;
      stage_slot_q <= '0;
      done_q <= 1'b0;
      cfg_ok_q <= 1'b0;
      cfg_err_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (step_q)
        StIdle: begin
          if (start_i) begin
            geom_q <= geom_i;
            weight_q <= weight_i;
            work_size_q <= work_size_i;
            ring_size_q <= ring_size_i;
            step_q <= StClasses;
          end
        end

        // R = (Ls + 1)(Lxy + 1)
        StClasses: begin
          classes_q <= classes;
          step_q <= StChunks;
        end

        // K = 26 R
        StChunks: begin
          chunks_q <= (ChunkCntW'(classes_q) << 4) + (ChunkCntW'(classes_q) << 3) +
              (ChunkCntW'(classes_q) << 1);
          step_q <= StTables;
        end

        // multiplicands NBB, NB, 256 NB + 64 R + LT and RT
        StTables: begin
          mcand_q[PrSegbuf] <= OffsetW'(nbb);
          mcand_q[PrCoef] <= OffsetW'(nb);
          mcand_q[PrCoded] <= (OffsetW'(nb) << 8) + (OffsetW'(classes_q) << 6) + length_table;
          mcand_q[PrRdtab] <= rd_table;
          step_q <= StMultiply;
          bit_q <= 4'(MultBits - 1);
          acc_q <= '0;
        end

        // one bit of W/8 per cycle, most significant first
        StMultiply: begin
          for (int unsigned p = 0; p < NumProducts; p++) begin
            acc_q[p] <= (acc_q[p] << 1) + (w8[bit_q] ? mcand_q[p] : '0);
          end
          bit_q <= bit_q - 1'b1;
          if (bit_q == '0) step_q <= StRound;
        end

        // a segment buffer row keeps PB bands: 64 rows of 32 PB bytes a strip
        StRound: begin
          layout_q.segbuf_base <= '0;
          layout_q.segbuf_slot <= round_page(
              acc_q[PrSegbuf] << (4'd11 + 4'(row_bands_lg(geom_q.nb_m1)))
          );
          layout_q.coef_slot <= round_page(acc_q[PrCoef] << 11);
          layout_q.coded_slot <= round_page(acc_q[PrCoded] << 3);
          layout_q.rdtab_slot <= round_page(acc_q[PrRdtab] << 3);
          // staging: NL lines of ceil(W8 / 2) tiles of NBB units of 256 bytes
          stage_bytes_q <= ((acc_q[PrSegbuf] + (w8[0] ? OffsetW'(nbb) : '0)) << 7) << stage_lg;
          step_q <= StCoefBase;
        end

        StCoefBase: begin
          layout_q.coef_base <= layout_q.segbuf_slot << 1;
          stage_slot_q <= round_page(stage_bytes_q);
          step_q <= StCodedBase;
        end

        StCodedBase: begin
          layout_q.coded_base <= layout_q.coef_base + (layout_q.coef_slot << 1);
          step_q <= StRdtabBase;
        end

        StRdtabBase: begin
          layout_q.rdtab_base <= layout_q.coded_base + (layout_q.coded_slot << 1);
          step_q <= StNeeded;
        end

        StNeeded: begin
          layout_q.needed <= layout_q.rdtab_base + (layout_q.rdtab_slot << 1);
          step_q <= StStage;
        end

        StStage: begin
          if (geom_q.order == ORDER_BIL) begin
            layout_q.needed <= layout_q.needed + (stage_slot_q << 1);
          end
          step_q <= StCheck;
        end

        StCheck: begin
          cfg_err_q <= cfg_err;
          cfg_ok_q <= (cfg_err == '0);
          done_q <= 1'b1;
          step_q <= StIdle;
        end

        default: step_q <= StIdle;
      endcase
    end
  end

  assign busy_o = (step_q != StIdle);
  assign done_o = done_q;
  assign layout_o = layout_q;
  assign cfg_ok_o = cfg_ok_q;
  assign cfg_err_o = cfg_err_q;

  `ITH_ASSERT(start_only_when_idle, start_i |-> !busy_o)
  `ITH_ASSERT(done_after_check, done_o |-> $past(step_q == StCheck))
  `ITH_ASSERT(needed_covers_stores, done_o |-> layout_o.needed >= layout_o.rdtab_base)
  logic [OffsetW-1:0] slot_bits;
  assign slot_bits = layout_q.segbuf_slot | layout_q.coef_slot | layout_q.coded_slot |
      layout_q.rdtab_slot;
  `ITH_ASSERT(slots_page_aligned, done_o |-> (slot_bits & PageMask) == '0)
  `ITH_ASSERT_KNOWN(step_known, step_q)

endmodule
