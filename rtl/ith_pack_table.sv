// Group table fields. For each table item we turn the group record and its
// length words into the fields of the group table, one field a cycle, and
// send them to the bit packer in both passes. The sizing pass also counts
// them (table bits, fixed bits and portion bytes) and gives every length word
// to the walker's length store. A final field flushes the packer.

module ith_pack_table
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       start_i,
    input logic       writing_i,
    // The table needs the field widths only.
    // verilator lint_off UNUSEDSIGNAL
    input job_param_t param_i,
    // verilator lint_on UNUSEDSIGNAL
    // the class widths are known
    input logic       settled_i,

    input  logic  item_valid_i,
    output logic  item_ready_o,
    // Table items carry the record; base and index are for portions.
    // verilator lint_off UNUSEDSIGNAL
    input  item_t item_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic              word_valid_i,
    output logic              word_ready_o,
    input  logic [CwLenW-1:0] word_i,

    output logic   field_valid_o,
    input  logic   field_ready_i,
    output field_t field_o,

    // length words kept for the writing pass when they fit
    output logic                len_we_o,
    output logic [LenAddrW-1:0] len_waddr_o,
    output logic [  CwLenW-1:0] len_wdata_o,

    output logic        done_o,
    output logic [31:0] table_bits_o,
    output logic [31:0] fixed_bits_o,
    output logic [31:0] portion_bytes_o
);

  `include "ith_assert.svh"

  typedef enum logic [2:0] {
    T_IDLE  = 3'd0,
    T_TOP   = 3'd1,
    T_CUT   = 3'd2,
    T_RES   = 3'd3,
    T_QPRES = 3'd4,
    T_QLEN  = 3'd5,
    T_FLUSH = 3'd6
  } table_state_e;

  table_state_e state_q;
  logic [ClassW-1:0] index_q;
  logic [MaxLayers-1:0][CwLenW-1:0] layer_len_q;
  logic [2:0] loaded_q;
  logic [31:0] table_bits_q, fixed_bits_q, portion_bytes_q;
  logic done_q;
  logic [LenAddrW:0] len_addr_q;

  logic is_table;
  assign is_table = item_valid_i && (item_i.kind == ITEM_TABLE);

  logic resolution;
  logic [ClassW-1:0] last_class;
  logic [1:0] last_layer;
  logic empty;
  logic [CutWidthW-1:0] cut_width;
  assign resolution = (param_i.prog == PROG_RES);
  assign last_class = param_i.classes - 1'b1;
  assign last_layer = param_i.layers_m1;
  assign empty = (item_i.rec.top == TopEmpty);
  assign cut_width = item_i.rec.cut_width;

  // In quality order the layer words are loaded while the cut fields go out.
  logic loaded_all, load;
  logic [CwLenW-1:0] previous_len;
  assign loaded_all = (loaded_q == 3'(last_layer) + 3'd1);
  assign load = !resolution && is_table && !empty && !loaded_all && word_valid_i &&
      (state_q == T_TOP || state_q == T_CUT || state_q == T_QPRES);
  assign previous_len = (loaded_q == '0) ? '0 : layer_len_q[loaded_q[1:0]-2'd1];

  // field of the current state
  logic field_valid;
  field_t field;
  logic [FieldLenW-1:0] class_width;
  logic pair;
  logic [ChunkW-1:0] cut_this, cut_next;
  assign class_width = param_i.class_width[index_q];
  assign pair = (index_q[1:0] != last_layer);
  assign cut_this = item_i.rec.cut_count[index_q[1:0]];
  assign cut_next = item_i.rec.cut_count[index_q[1:0]+2'd1];

  always_comb begin
    field_valid = 1'b0;
    field = '0;
    unique case (state_q)
      // the top bitplane and the first cut field go out together
      T_TOP: begin
        field_valid = is_table && settled_i;
        field.value = FieldW'(item_i.rec.top);
        field.width = FieldLenW'(BitplaneW);
        if (!empty) begin
          field.value = (FieldW'(item_i.rec.top) << cut_width) | FieldW'(item_i.rec.cut_count[0]);
          field.width = FieldLenW'(BitplaneW) + FieldLenW'(cut_width);
        end
        field.fixed = field.width;
      end
      // the other layers' cut fields, two at a time
      T_CUT: begin
        field_valid = 1'b1;
        field.value = FieldW'(cut_this);
        field.width = FieldLenW'(cut_width);
        if (pair) begin
          field.value = (FieldW'(cut_this) << cut_width) | FieldW'(cut_next);
          field.width = FieldLenW'({cut_width, 1'b0});
        end
        field.fixed = field.width;
      end
      T_RES: begin
        field_valid = word_valid_i;
        field.fixed = FieldLenW'(1);
        if (word_i != '0) begin
          field.value = FieldW'(word_i) | (FieldW'(1) << class_width);
          field.width = class_width + 1'b1;
        end else begin
          field.width = FieldLenW'(1);
        end
      end
      // the presence bit and the first layer length
      T_QPRES: begin
        field_valid = loaded_all;
        field.fixed = FieldLenW'(1);
        if (layer_len_q[last_layer] != '0) begin
          field.value = FieldW'(layer_len_q[0]) | (FieldW'(1) << param_i.quality_width);
          field.width = param_i.quality_width + 1'b1;
        end else begin
          field.width = FieldLenW'(1);
        end
      end
      T_QLEN: begin
        field_valid = 1'b1;
        field.value = FieldW'(layer_len_q[index_q[1:0]]);
        field.width = param_i.quality_width;
      end
      T_FLUSH: begin
        field_valid = 1'b1;
        field.final_field = 1'b1;
      end
      default: ;
    endcase
  end

  logic take;
  assign take = field_valid && field_ready_i;
  assign field_valid_o = field_valid;
  assign field_o = field;

  // next state at the end of a group
  logic group_end;
  table_state_e after_group;
  assign after_group = item_i.last ? T_FLUSH : T_TOP;

  always_comb begin
    group_end = 1'b0;
    unique case (state_q)
      T_TOP:   group_end = take && empty;
      T_RES:   group_end = take && (index_q == last_class);
      T_QPRES: group_end = take && ((layer_len_q[last_layer] == '0) || (last_layer == '0));
      T_QLEN:  group_end = take && (index_q[1:0] == last_layer);
      default: group_end = 1'b0;
    endcase
  end

  assign item_ready_o = group_end;
  assign word_ready_o = ((state_q == T_RES) && take) || load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= T_IDLE;
      index_q <= '0;
      layer_len_q <= '0;
      loaded_q <= '0;
      table_bits_q <= '0;
      fixed_bits_q <= '0;
      portion_bytes_q <= '0;
      done_q <= 1'b0;
      len_addr_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (take) begin
        table_bits_q <= table_bits_q + 32'(field.width);
        fixed_bits_q <= fixed_bits_q + 32'(field.fixed);
      end
      if (load) begin
        for (int l = 0; l < int'(MaxLayers); l++) begin
          if (loaded_q[1:0] == 2'(l)) layer_len_q[l] <= word_i;
        end
        if (word_i > previous_len) begin
          portion_bytes_q <= portion_bytes_q + 32'(word_i - previous_len);
        end
        loaded_q <= loaded_q + 1'b1;
      end
      unique case (state_q)
        T_IDLE: begin
          if (start_i) begin
            state_q <= T_TOP;
            loaded_q <= '0;
            len_addr_q <= '0;
            table_bits_q <= '0;
            fixed_bits_q <= '0;
            portion_bytes_q <= '0;
          end
        end
        T_TOP: begin
          if (take) begin
            index_q <= resolution ? '0 : ClassW'(1);
            state_q <= resolution ? T_RES : (last_layer == '0) ? T_QPRES : T_CUT;
          end
        end
        T_CUT: begin
          if (take) begin
            if (index_q[1:0] == last_layer || index_q[1:0] + 2'd1 == last_layer) begin
              state_q <= T_QPRES;
            end else begin
              index_q <= index_q + ClassW'(2);
            end
          end
        end
        T_RES: begin
          if (take) begin
            index_q <= index_q + 1'b1;
            portion_bytes_q <= portion_bytes_q + 32'(word_i);
          end
        end
        T_QPRES: begin
          if (take) index_q <= ClassW'(1);
          if (take) state_q <= T_QLEN;
        end
        T_QLEN: begin
          if (take) index_q <= index_q + 1'b1;
        end
        T_FLUSH: begin
          if (field_ready_i) begin
            state_q <= T_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= T_IDLE;
      endcase
      if (group_end) begin
        state_q  <= after_group;
        loaded_q <= '0;
      end
      if (len_we_o) len_addr_q <= len_addr_q + 1'b1;
    end
  end

  // every word of the sizing pass, in the order the walker asked for them
  assign len_we_o = !writing_i && param_i.cached && (((state_q == T_RES) && take) || load);
  assign len_waddr_o = len_addr_q[LenAddrW-1:0];
  assign len_wdata_o = word_i;

  assign done_o = done_q;
  assign table_bits_o = table_bits_q;
  assign fixed_bits_o = fixed_bits_q;
  assign portion_bytes_o = portion_bytes_q;

  `ITH_ASSERT_HANDSHAKE(field, field_valid_o, field_ready_i, field_o)
  `ITH_ASSERT(words_only_for_table_items, word_ready_o |-> is_table)
  `ITH_ASSERT(no_start_while_busy, start_i |-> state_q == T_IDLE)
  `ITH_ASSERT(length_store_fits, len_we_o |-> !len_addr_q[LenAddrW])
  `ITH_ASSERT(pair_fits, field_valid_o |-> field_o.width <= FieldLenW'(FieldW))
  `ITH_ASSERT(layers_loaded_at_end, group_end && !resolution && !empty |-> loaded_all)

endmodule
