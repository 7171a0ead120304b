// Job constants of the packet writer. The slot layout takes four adds, one a
// cycle, and the cut field widths come at once, so the walk can start on the
// fifth cycle. The classes follow in order, one per cycle, to get each class
// size, length field width and area offset. They are settled after about 30
// cycles, and the table builder waits for them.

module ith_pack_setup
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    // The geometry and the per-segment set are read in part.
    // verilator lint_off UNUSEDSIGNAL
    input  geom_t      geom_i,
    input  segcfg_t    cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic       done_o,
    output logic       settled_o,
    output job_param_t param_o
);

  `include "ith_assert.svh"

  localparam int unsigned StepW = 5;
  localparam int unsigned Steps = MaxClasses + 3;
  localparam int unsigned WalkStep = 4;
  localparam int unsigned SizeW = 15;

  function automatic logic [4:0] bit_length(input logic [15:0] x);
    bit_length = '0;
    for (int i = 0; i < 16; i++) begin
      if (x[i]) bit_length = 5'(i + 1);
    end
  endfunction

  logic busy_q;
  logic [StepW-1:0] step_q;
  logic [LsW-1:0] s_q;
  logic [LxyW-1:0] q_q;
  logic [8:0] bands_q;
  logic [LsW-1:0] ls_q;
  logic [LxyW-1:0] lxy_q;
  logic [15:0] table_words_q;
  logic [17:0] table_bytes_q;
  job_param_t param_q;

  // stage 1: band size and spatial exponent
  logic stage1_valid_q;
  logic [ClassW-1:0] stage1_index_q;
  logic [8:0] stage1_band_q;
  logic [2:0] stage1_exp_q;
  logic stage1_three_q;

  // stage 2: class size
  logic stage2_valid_q;
  logic [ClassW-1:0] stage2_index_q;
  logic [SizeW-1:0] stage2_size_q;
  logic [AreaW-1:0] offset_q;

  logic [ClassW-1:0] classes;
  logic [13:0] row_words;
  assign row_words = (14'(param_q.w8_m1) + 14'd1) * 14'(param_q.classes);
  logic [LsW:0] ls_plus;
  assign ls_plus = {1'b0, geom_i.ls} + 1'b1;

  always_comb begin
    unique case (geom_i.lxy)
      2'd0: classes = ClassW'(ls_plus);
      2'd1: classes = ClassW'({ls_plus, 1'b0});
      2'd2: classes = ClassW'({ls_plus, 1'b0}) + ClassW'(ls_plus);
      default: classes = ClassW'({ls_plus, 2'b0});
    endcase
  end

  // band size of spectral class s, spatial exponent of class q
  logic [LsW-1:0] shift;
  logic [9:0] rounded;
  logic [8:0] band_size;
  logic [2:0] exponent;
  logic [LxyW:0] level;

  always_comb begin
    if (s_q == '0) begin
      shift = ls_q;
    end else begin
      shift = ls_q - s_q;
    end
    rounded = (10'(bands_q) + (10'(1) << shift) - 10'(1)) >> shift;
    band_size = (s_q == '0) ? 9'(rounded) : 9'(rounded >> 1);
    level = {1'b0, lxy_q} + 1'b1 - {1'b0, q_q};
    exponent = (q_q == '0) ? 3'(6 - 2 * int'(lxy_q)) : 3'(6 - 2 * int'(level));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      s_q <= '0;
      q_q <= '0;
      bands_q <= '0;
      ls_q <= '0;
      lxy_q <= '0;
      table_words_q <= '0;
      table_bytes_q <= '0;
      param_q <= '0;
      stage1_valid_q <= 1'b0;
      stage1_index_q <= '0;
      stage1_band_q <= '0;
      stage1_exp_q <= '0;
      stage1_three_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage2_index_q <= '0;
      stage2_size_q <= '0;
      offset_q <= '0;
    end else begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= stage1_valid_q;
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
        s_q <= '0;
        q_q <= '0;
        bands_q <= 9'(geom_i.nb_m1) + 9'd1;
        ls_q <= geom_i.ls;
        lxy_q <= geom_i.lxy;
        offset_q <= '0;
        param_q <= '0;
        param_q.prog <= geom_i.prog;
        param_q.layers_m1 <= (geom_i.prog == PROG_QUAL) ? cfg_i.layers_m1 : '0;
        param_q.classes <= classes;
        param_q.w8_m1 <= geom_i.w8_m1;
        param_q.roi_en <= cfg_i.roi_en;
        param_q.roi_gc0 <= cfg_i.roi_gc0;
        param_q.roi_gc1 <= cfg_i.roi_gc1;
        param_q.roi_gr0 <= cfg_i.roi_gr0;
        param_q.roi_gr1 <= cfg_i.roi_gr1;
        param_q.quality_width <= bit_length(16'(geom_i.nb_m1)) + FieldLenW'(14);
        // cut field width for each top bitplane, clog2(R (T + 1) + 1)
        for (int t = 0; t < int'(MaxTops); t++) begin
          param_q.cut_width[t] <= CutWidthW'(bit_length(16'(10'(classes) * 10'(t + 1))));
        end
      end else if (busy_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == StepW'(Steps - 1)) busy_q <= 1'b0;

        // slot layout, one add a cycle: the length table holds 26 R + 1
        // words and is rounded up to 256 bytes
        unique case (step_q)
          StepW'(0): begin
            table_words_q <= 16'({param_q.classes, 4'b0}) + 16'({param_q.classes, 3'b0}) +
                16'({param_q.classes, 1'b0}) + 16'd1;
            // A group row of at most four layers always fits the length store.
            param_q.cached <= (param_q.prog == PROG_QUAL) || (row_words <= 14'(LenRowWords));
          end
          StepW'(1): table_bytes_q <= ({table_words_q, 2'b0} + 18'd255) & ~18'd255;
          StepW'(2):
          param_q.table_offset <= OffsetW'({bands_q, 8'b0}) + OffsetW'({param_q.classes, 6'b0});
          StepW'(3): param_q.stride <= param_q.table_offset + OffsetW'(table_bytes_q);
          default: ;
        endcase

        // classes in order, spectral class inner
        if (step_q < StepW'(param_q.classes)) begin
          stage1_valid_q <= 1'b1;
          stage1_index_q <= ClassW'(step_q);
          stage1_band_q  <= band_size;
          stage1_exp_q   <= exponent;
          stage1_three_q <= (q_q != '0);
          if (s_q == ls_q) begin
            s_q <= '0;
            q_q <= q_q + 1'b1;
          end else begin
            s_q <= s_q + 1'b1;
          end
        end
      end

      if (stage1_valid_q) begin
        logic [SizeW-1:0] base;
        base = SizeW'(stage1_band_q) << stage1_exp_q;
        stage2_size_q  <= base + (stage1_three_q ? (base << 1) : '0);
        stage2_index_q <= stage1_index_q;
      end

      if (stage2_valid_q) begin
        offset_q <= offset_q + AreaW'({stage2_size_q, 2'b0}) + AreaW'(64);
        for (int r = 0; r < int'(MaxClasses); r++) begin
          if (stage2_index_q == ClassW'(r)) begin
            param_q.class_offset[r] <= offset_q;
            param_q.class_area[r]   <= AreaW'({stage2_size_q, 2'b0}) + AreaW'(64);
            param_q.class_width[r]  <= bit_length(16'(stage2_size_q - 1'b1)) + FieldLenW'(8);
          end
        end
      end
    end
  end

  assign done_o = busy_q && (step_q == StepW'(WalkStep));
  assign settled_o = !busy_q;
  assign param_o = param_q;

  `ITH_ASSERT(no_start_while_busy, start_i |-> !busy_q)
  `ITH_ASSERT(classes_in_range, busy_q |-> (param_q.classes <= ClassW'(MaxClasses)))

endmodule
