// Class table of the current group: length field width and codeword area of
// every class, and the group's place in the coded store. Built one class per
// clock at the start of a group, alongside the coding.

module ith_bpc_classes
  import ith_pkg::*;
  import ith_bpc_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  band_tab_t                             sizes_i,
    input  logic      [       LsW-1:0]            ls_i,
    input  logic      [      LxyW-1:0]            lxy_i,
    input  logic      [           7:0]            nb_m1_i,
    input  logic      [    GroupW-1:0]            group_i,
    output logic                                  ready_o,
    output logic                                  built_o,
    output logic      [MaxClasses-1:0][      4:0] width_o,
    output logic      [MaxClasses-1:0][AreaW-1:0] area_lo_o,
    output logic      [MaxClasses-1:0][AreaW-1:0] area_hi_o,
    output logic      [MaxClasses-1:0][AreaW-1:0] area_size_o,
    output logic      [     AreaW-1:0]            areas_end_o,
    output logic      [           4:0]            width_quality_o,
    output logic      [      ChunkW:0]            top_word_o,
    output logic      [   OffsetW-1:0]            group_base_o
);

  `include "ith_assert.svh"

  localparam int unsigned LtW = 12;

  logic busy_q;
  logic [ClassW-1:0] r_q;
  logic [QW-1:0] q_q;
  logic [LsW-1:0] s_q;
  logic [AreaW-1:0] acc_q;
  logic [3:0] bit_q;
  logic [OffsetW-1:0] base_q;
  logic [AreaW:0] stride_q;
  logic classes_done_q, base_done_q;

  // coefficients of the class: band size times 1 or 3 times 4^j positions
  logic [15:0] class_size;
  always_comb begin
    logic [ 4:0] shift;
    logic [15:0] n;
    n = 16'(sizes_i[s_q]);
    shift = 5'(6 - 2 * int'(lxy_i));
    if (q_q == '0) begin
      class_size = n << shift;
    end else begin
      shift = shift + 5'(2 * (int'(q_q) - 1));
      class_size = (n << shift) + (n << (shift + 1'b1));
    end
  end

  // length table: one word per chunk and the top word at chunk index 26 R,
  // rounded up to 256 bytes
  logic [ClassW-1:0] num_classes;
  logic [LtW-1:0] lt_raw, lt_bytes;
  logic [ChunkW:0] top_word;
  assign num_classes = ClassW'((int'(ls_i) + 1) * (int'(lxy_i) + 1));
  assign lt_raw = (LtW'(num_classes) << 6) + (LtW'(num_classes) << 5) + (LtW'(num_classes) << 3) +
      LtW'(4);
  assign lt_bytes = {lt_raw[LtW-1:8] + (lt_raw[7:0] != '0), 8'h00};
  assign top_word = ((ChunkW + 1)'(num_classes) << 4) + ((ChunkW + 1)'(num_classes) << 3) +
      ((ChunkW + 1)'(num_classes) << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      r_q             <= '0;
      q_q             <= '0;
      s_q             <= '0;
      acc_q           <= '0;
      bit_q           <= '0;
      base_q          <= '0;
      stride_q        <= '0;
      classes_done_q  <= 1'b0;
      base_done_q     <= 1'b0;
      width_o         <= '0;
      area_lo_o       <= '0;
      area_hi_o       <= '0;
      area_size_o     <= '0;
      width_quality_o <= '0;
      top_word_o      <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      r_q <= '0;
      q_q <= '0;
      s_q <= '0;
      acc_q <= '0;
      bit_q <= '0;
      base_q <= '0;
      classes_done_q <= 1'b0;
      base_done_q <= 1'b0;
      stride_q <= (AreaW + 1)'({nb_m1_i, 8'h00}) + (AreaW + 1)'(256) +
          ((AreaW + 1)'(num_classes) << 6) + (AreaW + 1)'(lt_bytes);
      width_quality_o <= clog2_of(16'({nb_m1_i, 6'd0}) + 16'd64) + 5'd8;
      top_word_o <= top_word;
    end else if (busy_q) begin
      if (!classes_done_q) begin
        width_o[r_q]     <= clog2_of(class_size) + 5'd8;
        area_lo_o[r_q]   <= acc_q;
        area_hi_o[r_q]   <= acc_q + (AreaW'(class_size) << 2) + AreaW'(64);
        area_size_o[r_q] <= (AreaW'(class_size) << 2) + AreaW'(64);
        acc_q            <= acc_q + (AreaW'(class_size) << 2) + AreaW'(64);
        r_q              <= r_q + 1'b1;
        if (s_q == ls_i) begin
          s_q <= '0;
          q_q <= q_q + 1'b1;
          if (q_q == QW'(lxy_i)) classes_done_q <= 1'b1;
        end else begin
          s_q <= s_q + 1'b1;
        end
      end
      if (!base_done_q) begin
        if (group_i[bit_q]) base_q <= base_q + (OffsetW'(stride_q) << bit_q);
        bit_q <= bit_q + 1'b1;
        if (bit_q == 4'(GroupW - 1)) base_done_q <= 1'b1;
      end
      if (classes_done_q && base_done_q) busy_q <= 1'b0;
    end
  end

  assign built_o = !busy_q;
  assign ready_o = built_o && !start_i;
  assign areas_end_o = acc_q;
  assign group_base_o = base_q;

  `ITH_ASSERT(classes_in_range, busy_q && !classes_done_q |-> r_q < ClassW'(MaxClasses))
  `ITH_ASSERT(
      areas_fill_group,
      busy_q && classes_done_q && base_done_q |->
          acc_q == AreaW'({nb_m1_i, 8'h00}) + AreaW'(256) + (AreaW'(num_classes) << 6))

endmodule
