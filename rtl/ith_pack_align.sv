// Byte aligner of the packet writer. The header, the table beats and the
// portion bytes arrive as spans (a beat, the first byte, a byte count); we
// rotate each span to the current fill position, merge it with the bytes held
// and send out every full beat. At the end of the packet the held bytes go out
// as a last beat padded with zeros.

module ith_pack_align
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  head_valid_i,
    output logic  head_ready_o,
    input  span_t head_i,

    input  logic  table_valid_i,
    output logic  table_ready_o,
    input  span_t table_i,

    input  logic     portion_valid_i,
    output logic     portion_ready_o,
    input  portion_t portion_i,

    input  logic                data_valid_i,
    output logic                data_ready_o,
    input  logic [AxiDataW-1:0] data_i,

    output logic                out_valid_o,
    input  logic                out_ready_i,
    output logic [AxiDataW-1:0] out_data_o,
    output logic                out_last_o,
    output logic                idle_o
);

  `include "ith_assert.svh"

  typedef enum logic [1:0] {
    A_HEAD  = 2'd0,
    A_TABLE = 2'd1,
    A_DATA  = 2'd2,
    A_FLUSH = 2'd3
  } align_state_e;

  align_state_e state_q;
  logic first_q;
  logic [AreaW-1:0] remain_q;
  logic [4:0] fill_q;
  logic [AxiDataW-1:0] held_q;
  logic out_valid_q;
  logic out_last_q;
  logic [AxiDataW-1:0] out_q;
  logic ended_q;

  logic out_free;
  assign out_free = !out_valid_q || out_ready_i;

  // the span of this cycle
  logic span_valid;
  logic [AxiDataW-1:0] span_data;
  logic [4:0] span_first;
  logic [SpanBytesW-1:0] span_bytes;
  logic [AreaW-1:0] remain;
  logic [SpanBytesW-1:0] room;

  assign remain = first_q ? portion_i.length : remain_q;
  assign room   = SpanBytesW'(32) - SpanBytesW'(span_first);

  always_comb begin
    span_valid = 1'b0;
    span_data  = data_i;
    span_first = '0;
    span_bytes = '0;
    unique case (state_q)
      A_HEAD: begin
        span_valid = head_valid_i;
        span_data  = head_i.data;
        span_bytes = head_i.bytes;
      end
      A_TABLE: begin
        span_valid = table_valid_i;
        span_data  = table_i.data;
        span_bytes = table_i.bytes;
      end
      A_DATA: begin
        span_valid = portion_valid_i && !portion_i.last && data_valid_i;
        span_first = first_q ? portion_i.first : '0;
        span_bytes = (remain < AreaW'(room)) ? SpanBytesW'(remain) : room;
      end
      default: ;
    endcase
  end

  logic take;
  assign take = span_valid && out_free;

  // rotate the span to the fill position and merge
  logic [4:0] rotate;
  logic [AxiDataW-1:0] rotated, merged, held_mask;
  logic [SpanBytesW:0] total;
  assign rotate = fill_q - span_first;
  assign rotated = (span_data << {rotate, 3'b0}) | (span_data >> (AxiDataW'(256) - AxiDataW'({rotate, 3'b0})));
  assign total = (SpanBytesW + 1)'(fill_q) + (SpanBytesW + 1)'(span_bytes);

  always_comb begin
    for (int b = 0; b < int'(AxiStrbW); b++) begin
      held_mask[8*b+:8] = (5'(b) < fill_q) ? 8'hFF : 8'h00;
    end
  end
  assign merged = (held_q & held_mask) | (rotated & ~held_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= A_HEAD;
      first_q <= 1'b1;
      remain_q <= '0;
      fill_q <= '0;
      held_q <= '0;
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
      out_q <= '0;
      ended_q <= 1'b0;
    end else begin
      if (out_valid_q && out_ready_i) out_valid_q <= 1'b0;

      if (take) begin
        if (total >= (SpanBytesW + 1)'(32)) begin
          out_valid_q <= 1'b1;
          out_last_q <= 1'b0;
          out_q <= merged;
          held_q <= rotated;
          fill_q <= 5'(total - (SpanBytesW + 1)'(32));
        end else begin
          held_q <= merged;
          fill_q <= 5'(total);
        end
      end

      unique case (state_q)
        A_HEAD: begin
          if (take) begin
            ended_q <= 1'b0;
            state_q <= head_i.last ? A_FLUSH : A_TABLE;
          end
        end
        A_TABLE: begin
          if (take && table_i.last) state_q <= A_DATA;
        end
        A_DATA: begin
          if (portion_valid_i && portion_i.last) begin
            state_q <= A_FLUSH;
          end else if (take) begin
            if (remain == AreaW'(span_bytes)) begin
              first_q <= 1'b1;
            end else begin
              first_q  <= 1'b0;
              remain_q <= remain - AreaW'(span_bytes);
            end
          end
        end
        A_FLUSH: begin
          if (fill_q == '0) begin
            ended_q <= 1'b1;
            state_q <= A_HEAD;
          end else if (out_free) begin
            ended_q <= 1'b1;
            out_valid_q <= 1'b1;
            out_last_q <= 1'b1;
            out_q <= held_q & held_mask;
            fill_q <= '0;
            state_q <= A_HEAD;
          end
        end
        default: state_q <= A_HEAD;
      endcase
    end
  end

  assign head_ready_o = (state_q == A_HEAD) && take;
  assign table_ready_o = (state_q == A_TABLE) && take;
  assign data_ready_o = (state_q == A_DATA) && take;
  assign portion_ready_o = (state_q == A_DATA) && portion_valid_i &&
      (portion_i.last || (take && remain == AreaW'(span_bytes)));

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_q;
  assign out_last_o = out_last_q;
  assign idle_o = ended_q && !out_valid_q && !head_valid_i;

  `ITH_ASSERT_HANDSHAKE(out, out_valid_o, out_ready_i, {out_data_o, out_last_o})
  `ITH_ASSERT(span_in_beat,
              span_valid |-> (SpanBytesW'(span_first) + span_bytes) <= SpanBytesW'(32))
  `ITH_ASSERT(portion_not_empty, portion_valid_i && !portion_i.last |-> portion_i.length != '0)

endmodule
