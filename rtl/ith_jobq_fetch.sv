// Descriptor fetch and checks, shared by every queue. We read one entry at a
// time (one 2-beat burst), decode it, and run the checks of the archive
// variant over a few cycles. The cube size L * W * NB * 2 comes from a
// shift-and-add multiplier over the 16 bits of L, because descriptors are
// rare and a full multiplier would not fit the clock.

module ith_jobq_fetch
  import ith_pkg::*;
  import ith_jobq_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic       [NumCtx-1:0]                want_i,
    input  logic       [NumCtx-1:0][QueueIdxW-1:0] index_i,
    input  queue_cfg_t [NumCtx-1:0]                queue_cfg_i,
    input  region_t    [NumCtx-1:0]                region_i,
    output logic       [NumCtx-1:0]                take_o,
    output logic                                   req_valid_o,
    input  logic                                   req_ready_i,
    output mem_req_t                               req_o,
    input  logic                                   data_valid_i,
    input  mem_rdata_t                             data_i,
    output logic       [NumCtx-1:0]                done_o,
    output desc_t                                  desc_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned AddrRelW = AxiAddrW + 1;
  localparam int unsigned BeatProdW = LinesW + LineBeatW;
  localparam int unsigned MulSteps = LinesW;

  typedef enum logic [2:0] {
    F_IDLE,
    F_REQ,
    F_DATA,
    F_DECODE,
    F_PRODUCT,
    F_MUL,
    F_RANGE,
    F_CHECK
  } fetch_e;

  fetch_e state_q;
  logic [CtxIdxW-1:0] ctx_q;
  logic [CtxIdxW-1:0] pointer_q;
  logic [QueueIdxW-1:0] index_q;
  logic [15:0][31:0] words_q;
  logic read_err_q;
  logic beat_q;
  logic [$clog2(MulSteps+1)-1:0] step_q;

  // decoded fields and partial checks
  logic [NumChecks-1:0] failed_q;
  logic [AddrRelW-1:0] src_rel_q;
  logic [AddrRelW-1:0] out_rel_q;
  logic [AddrRelW-1:0] out_end_q;
  logic [AddrRelW-1:0] src_end_q;
  logic [8:0] w8_q;
  logic [8:0] nb_q;
  logic [LineBeatW-1:0] line_beats_q;
  logic [BeatProdW-1:0] multiplicand_q;
  logic [LinesW-1:0] multiplier_q;
  logic [BeatProdW-1:0] beats_q;
  logic [CubeWordW-1:0] cube_words_q;

  // ---------------------------------------------------------------------------
  // Queue pick, round robin from the pointer
  // ---------------------------------------------------------------------------

  logic pick_found;
  logic [CtxIdxW-1:0] pick_ctx;

  always_comb begin
    pick_found = 1'b0;
    pick_ctx   = '0;
    for (int unsigned k = 0; k < NumCtx; k++) begin
      int unsigned index;
      index = 32'(pointer_q) + k;
      if (index >= NumCtx) index = index - NumCtx;
      if (!pick_found && want_i[index]) begin
        pick_found = 1'b1;
        pick_ctx   = CtxIdxW'(index);
      end
    end
  end

  always_comb begin
    take_o = '0;
    take_o[pick_ctx] = (state_q == F_IDLE) && pick_found;
  end

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------

  logic [LinesW-1:0] lines;
  geom_t geom;
  segcfg_t cfg;
  logic [AxiAddrW-1:0] src_addr;
  logic [AxiAddrW-1:0] out_base;
  logic [OffsetW-1:0] out_size;
  logic [8:0] nb;
  logic [2:0] max_ls;

  assign lines = words_q[1][31:16];
  assign src_addr = {words_q[1][7:0], words_q[0][31:5], 5'd0};
  assign out_base = {words_q[9][7:0], words_q[8][31:8], 8'd0};
  assign out_size = words_q[10];

  assign geom = '{
          w8_m1: words_q[2][7:0],
          nb_m1: words_q[2][15:8],
          ls: words_q[2][18:16],
          lxy: words_q[2][21:20],
          order: order_e'(words_q[2][24]),
          prog: prog_e'(words_q[2][25])
      };

  assign cfg = '{
          filter: filter_e'(words_q[3][0]),
          lossless: words_q[3][1],
          layers_m1: words_q[3][3:2],
          roi_en: words_q[3][4],
          budget: words_q[4],
          bin_cap: words_q[3][27:16],
          roi_gc0: words_q[5][7:0],
          roi_gc1: words_q[5][15:8],
          roi_gr0: words_q[5][18:16],
          roi_gr1: words_q[5][22:20],
          sat_level: words_q[6][15:0],
          stuck_band: words_q[6][23:16]
      };

  // spectral levels allowed by NB, min(5, floor(log2 NB))
  assign nb = 9'(geom.nb_m1) + 9'd1;

  always_comb begin
    max_ls = 3'd0;
    for (int unsigned b = 1; b <= MaxLs; b++) begin
      if (nb >= 9'(1 << b)) max_ls = 3'(b);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      ctx_q <= '0;
      pointer_q <= '0;
      index_q <= '0;
      read_err_q <= 1'b0;
      beat_q <= 1'b0;
      step_q <= '0;
    end else begin
      unique case (state_q)
        F_IDLE: begin
          if (pick_found) begin
            ctx_q <= pick_ctx;
            index_q <= index_i[pick_ctx];
            pointer_q <= (32'(pick_ctx) == NumCtx - 1) ? '0 : pick_ctx + 1'b1;
            state_q <= F_REQ;
          end
        end

        F_REQ: begin
          read_err_q <= 1'b0;
          beat_q <= 1'b0;
          if (req_ready_i) state_q <= F_DATA;
        end

        F_DATA: begin
          if (data_valid_i) begin
            read_err_q <= read_err_q || data_i.err;
            beat_q <= 1'b1;
            if (beat_q) state_q <= F_DECODE;
          end
        end

        F_DECODE: state_q <= F_PRODUCT;
        F_PRODUCT: begin
          step_q  <= '0;
          state_q <= F_MUL;
        end

        F_MUL: begin
          step_q <= step_q + 1'b1;
          if (32'(step_q) == MulSteps - 1) state_q <= F_RANGE;
        end

        F_RANGE: state_q <= F_CHECK;
        F_CHECK: state_q <= F_IDLE;
        default: state_q <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == F_DATA && data_valid_i) begin
      if (beat_q) begin
        words_q[15:8] <= data_i.data;
      end else begin
        words_q[7:0] <= data_i.data;
      end
    end

    unique case (state_q)
      F_DECODE: begin
        failed_q <= '0;
        failed_q[CheckLines] <= (lines == '0);
        failed_q[CheckLevels] <= (geom.ls > max_ls);
        failed_q[CheckBudget] <= (words_q[4] < 32'd8);
        failed_q[CheckReserved] <= (words_q[15:11] != '0);
        failed_q[CheckBuffer] <= (words_q[8][7:0] != '0) || (out_size[4:0] != '0) ||
            (out_size < 32'(BeatBytes));
        failed_q[CheckRead] <= read_err_q;
        src_rel_q <= {1'b0, src_addr} - {1'b0, queue_cfg_i[ctx_q].in_base};
        out_rel_q <= {1'b0, out_base} - {1'b0, region_i[ctx_q].ring_base};
        w8_q <= 9'(geom.w8_m1) + 9'd1;
        nb_q <= nb;
      end

      F_PRODUCT: begin
        // W * NB / 2 = W8 * NB * 4
        line_beats_q <= LineBeatW'({w8_q * nb_q, 2'b00});
        out_end_q <= out_rel_q + AddrRelW'(out_size);
        beats_q <= '0;
      end

      F_MUL: begin
        if (step_q == '0) begin
          multiplicand_q <= BeatProdW'(line_beats_q) << 1;
          multiplier_q <= lines >> 1;
          beats_q <= lines[0] ? BeatProdW'(line_beats_q) : '0;
        end else begin
          multiplicand_q <= multiplicand_q << 1;
          multiplier_q   <= multiplier_q >> 1;
          if (multiplier_q[0]) beats_q <= beats_q + multiplicand_q;
        end
        if (step_q == '0) begin
          failed_q[CheckBuffer] <= failed_q[CheckBuffer] || out_rel_q[AddrRelW-1] ||
              (out_end_q > AddrRelW'(region_i[ctx_q].ring_size));
        end
      end

      F_RANGE: begin
        // four bytes per beat
        src_end_q <= src_rel_q + AddrRelW'({beats_q, 2'b00});
        cube_words_q <= CubeWordW'((beats_q + BeatProdW'(7)) >> 3);
      end

      F_CHECK: begin
        failed_q[CheckSource] <= (words_q[0][4:0] != '0) || src_rel_q[AddrRelW-1] ||
            (src_end_q > AddrRelW'(queue_cfg_i[ctx_q].in_size));
      end

      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign req_valid_o = (state_q == F_REQ);
  assign req_o = '{
          ctx: CtxW'(ctx_q),
          store: STORE_QUEUE,
          slot: '0,
          offset: OffsetW'(index_q) << $clog2(DescBytes),
          beats_m1: BeatsW'(1)
      };

  // the result leaves the cycle after F_CHECK, with the source check in
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (state_q == F_CHECK);
    end
  end

  always_comb begin
    done_o = '0;
    done_o[ctx_q] = done_q;
  end

  assign desc_o = '{
          index: index_q,
          failed: failed_q,
          geom: geom,
          cfg: cfg,
          out_base: out_base,
          out_size: out_size,
          tag: words_q[7],
          segments: JobSegW'((17'(lines) + 17'd63) >> 6),
          stream: '{
              offset: src_rel_q[OffsetW-1:0],
              lines: lines,
              line_beats: line_beats_q,
              words: cube_words_q
          }
      };

  `ITH_ASSERT_INIT(num_ctx_range, NumCtx >= 1 && NumCtx <= MaxCtx)
  `ITH_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `ITH_ASSERT(data_when_waiting, data_valid_i |-> state_q == F_DATA)
  `ITH_ASSERT(second_beat_last, state_q == F_DATA && data_valid_i |-> data_i.last == beat_q)
  `ITH_ASSERT(take_onehot, $onehot0(take_o))

endmodule
