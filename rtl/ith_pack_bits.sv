// Bit packer of the group table. Fields enter MSB first into a 64-bit
// accumulator; every 32 bits make a word, and eight words a beat. The final
// field pads the last byte with zeros and closes the beat with its byte count.

module ith_pack_bits
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic   field_valid_i,
    output logic   field_ready_o,
    // The fixed-bit count is for the sizing pass only.
    // verilator lint_off UNUSEDSIGNAL
    input  field_t field_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output span_t beat_o
);

  `include "ith_assert.svh"

  logic [63:0] acc_q;
  logic [6:0] count_q;

  // word stage
  logic word_valid;
  logic word_final;
  logic [2:0] word_bytes;
  logic [31:0] word;

  // beat stage
  logic [WordsPerBeat-1:0][31:0] beat_q;
  logic [2:0] slot_q;
  logic out_valid_q;
  span_t out_q;
  logic stage_ready;

  assign stage_ready   = !out_valid_q || beat_ready_i;
  assign field_ready_o = stage_ready;

  // insert the field below the bits already held
  logic [63:0] aligned, merged;
  logic [6:0] total;
  logic [FieldW-1:0] value;
  assign value   = field_i.value & ~({FieldW{1'b1}} << field_i.width);
  assign aligned = {value, 40'b0} << (7'(FieldW) - 7'(field_i.width));
  assign merged  = acc_q | (aligned >> count_q);
  assign total   = count_q + 7'(field_i.width);

  always_comb begin
    word_valid = 1'b0;
    word_final = 1'b0;
    word_bytes = 3'd4;
    word = merged[63:32];
    if (field_valid_i) begin
      if (field_i.final_field) begin
        word_valid = 1'b1;
        word_final = 1'b1;
        word_bytes = 3'((count_q + 7'd7) >> 3);
      end else if (total >= 7'd32) begin
        word_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      count_q <= '0;
      beat_q <= '0;
      slot_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      if (out_valid_q && beat_ready_i) out_valid_q <= 1'b0;
      if (field_valid_i && stage_ready) begin
        if (field_i.final_field) begin
          acc_q   <= '0;
          count_q <= '0;
        end else if (total >= 7'd32) begin
          acc_q   <= merged << 32;
          count_q <= total - 7'd32;
        end else begin
          acc_q   <= merged;
          count_q <= total;
        end
      end

      // byte i of the stream goes to bits 8i+7:8i of the beat
      if (word_valid && stage_ready) begin
        logic [31:0] swapped;
        swapped = {word[7:0], word[15:8], word[23:16], word[31:24]};
        for (int w = 0; w < int'(WordsPerBeat); w++) begin
          if (slot_q == 3'(w)) beat_q[w] <= swapped;
        end
        if (word_final || slot_q == 3'd7) begin
          logic [WordsPerBeat-1:0][31:0] full;
          full = beat_q;
          for (int w = 0; w < int'(WordsPerBeat); w++) begin
            if (slot_q == 3'(w)) full[w] = swapped;
          end
          out_valid_q <= 1'b1;
          out_q.data <= full;
          out_q.bytes <= SpanBytesW'({slot_q, 2'b0}) + SpanBytesW'(word_bytes);
          out_q.last <= word_final;
          slot_q <= '0;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o = out_q;

  `ITH_ASSERT_HANDSHAKE(beat, beat_valid_o, beat_ready_i, beat_o)
  `ITH_ASSERT(count_in_range, count_q < 7'd32)
  `ITH_ASSERT(field_fits, field_valid_i |-> field_i.width <= FieldLenW'(FieldW))

endmodule
