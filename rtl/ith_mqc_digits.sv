// Checkpoint to digits. The top of a cutoff's interval, hi = C + A with the
// byte in waiting above it, is cut into the digits that the byte stream will
// carry from the byte in waiting on: 8 bits each, 7 after an 0xFF. A cutoff
// whose hi already passes the byte in waiting is resolved at once. Three
// stages, no stall; bytes ride along to keep their order.

module ith_mqc_digits
  import ith_pkg::*;
  import ith_mqc_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      in_valid_i,
    input  mq_event_t in_i,
    output logic      out_valid_o,
    output mq_check_t out_o,
    output logic      busy_o
);

  `include "ith_assert.svh"

  typedef enum logic [1:0] {
    MODE_FIRST = 2'd0,
    MODE_FF_WAITING = 2'd1,
    MODE_WAITING = 2'd2
  } mode_e;

  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic [ChunkW-1:0] chunk;
    logic [7:0]        data;
    logic [CwLenW-1:0] pos;
    logic              after_ff;
  } pass_t;

  // Stage 1: hi relative to the byte in waiting
  logic r1_valid_q;
  pass_t r1_pass_q;
  logic [SumW-1:0] r1_top_q;
  logic [PosW-1:0] r1_lsb_q;
  logic r1_low_carry_q;
  mode_e r1_mode_q;
  logic [7:0] r1_waiting_q;

  logic [CodeW-1:0] code;
  logic [PosW-1:0] lsb;

  assign code = {in_i.high, in_i.low};
  assign lsb  = PosW'(27) - PosW'(in_i.ct);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_pass_q <= '0;
      r1_top_q <= '0;
      r1_lsb_q <= '0;
      r1_low_carry_q <= 1'b0;
      r1_mode_q <= MODE_FIRST;
      r1_waiting_q <= '0;
    end else begin
      r1_valid_q <= in_valid_i;
      if (in_valid_i) begin
        r1_pass_q <= '{
            kind: in_i.kind,
            cw: in_i.cw,
            chunk: in_i.chunk,
            data: in_i.data,
            pos: in_i.pos,
            after_ff: in_i.after_ff
        };
        r1_top_q <= SumW'(code) + SumW'(in_i.a);
        r1_lsb_q <= lsb;
        r1_low_carry_q <= code[lsb];
        r1_waiting_q <= in_i.waiting;
        if (!in_i.have_byte) begin
          r1_mode_q <= MODE_FIRST;
        end else if (!in_i.after_ff && (in_i.waiting == 8'hFF)) begin
          r1_mode_q <= MODE_FF_WAITING;
        end else begin
          r1_mode_q <= MODE_WAITING;
        end
      end
    end
  end

  // Stage 2: leading digits, the rest left-aligned
  logic [SumW-1:0] top_above;
  logic [2:0] carry_in;
  logic [DigitW-1:0] lead_waiting;
  logic [DigitW-1:0] low_waiting;
  logic [DigitW-1:0] lead_ff;
  logic [PosW-1:0] rest_bits;
  logic [FieldW-1:0] aligned;
  logic immediate;

  assign top_above = r1_top_q >> r1_lsb_q;
  assign carry_in = top_above[2:0];
  assign lead_waiting = DigitW'(r1_waiting_q) + DigitW'(carry_in);
  assign low_waiting = DigitW'(r1_waiting_q) + DigitW'(r1_low_carry_q);
  assign lead_ff = DigitW'(r1_top_q >> (r1_lsb_q - PosW'(7)));
  assign rest_bits = (r1_mode_q == MODE_FF_WAITING) ? r1_lsb_q - PosW'(7) : r1_lsb_q;
  assign aligned = FieldW'(r1_top_q << (PosW'(FieldW) - rest_bits));

  // Resolved at once when hi passes the byte in waiting and no carry sits in
  // the low end of the interval; such a carry lands after an 0xFF and the
  // prefix must then reach past it.
  always_comb begin
    unique case (r1_mode_q)
      MODE_FIRST: immediate = carry_in != '0;
      MODE_FF_WAITING: immediate = !r1_low_carry_q && (carry_in != '0);
      default: begin
        if (r1_pass_q.after_ff) begin
          immediate = (low_waiting < DigitW'(128)) && (lead_waiting >= DigitW'(128));
        end else begin
          immediate = lead_waiting >= DigitW'(256);
        end
      end
    endcase
  end

  logic r2_valid_q;
  pass_t r2_pass_q;
  mode_e r2_mode_q;
  logic r2_immediate_q;
  logic [DigitW-1:0] r2_lead_q;
  logic [FieldW-1:0] r2_field_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
      r2_pass_q <= '0;
      r2_mode_q <= MODE_FIRST;
      r2_immediate_q <= 1'b0;
      r2_lead_q <= '0;
      r2_field_q <= '0;
    end else begin
      r2_valid_q <= r1_valid_q;
      if (r1_valid_q) begin
        r2_pass_q <= r1_pass_q;
        r2_mode_q <= r1_mode_q;
        r2_immediate_q <= immediate;
        r2_lead_q <= (r1_mode_q == MODE_FF_WAITING) ? lead_ff : lead_waiting;
        r2_field_q <= aligned;
      end
    end
  end

  // Stage 3: the remaining digits, 7 bits after each 0xFF
  logic [NumDigits-1:0][DigitW-1:0] field_digit;
  logic [NumDigits-1:0][DigitW-1:0] digit;
  logic first_after_ff;

  always_comb begin
    unique case (r2_mode_q)
      MODE_FIRST: first_after_ff = 1'b0;
      default: first_after_ff = r2_lead_q == DigitW'(8'hFF);
    endcase
  end

  always_comb begin
    logic [FieldW-1:0] field;
    logic prev_ff;
    field   = r2_field_q;
    prev_ff = first_after_ff;
    for (int j = 0; j < NumDigits; j++) begin
      if (prev_ff) begin
        field_digit[j] = DigitW'(field[FieldW-1-:7]);
        field = field << 7;
        prev_ff = 1'b0;
      end else begin
        field_digit[j] = DigitW'(field[FieldW-1-:8]);
        field = field << 8;
        prev_ff = field_digit[j] == DigitW'(8'hFF);
      end
    end
  end

  always_comb begin
    unique case (r2_mode_q)
      MODE_FIRST: digit = field_digit;
      MODE_FF_WAITING: digit = {field_digit[2:0], r2_lead_q, DigitW'(8'hFF)};
      default: digit = {field_digit[3:0], r2_lead_q};
    endcase
  end

  logic r3_valid_q;
  mq_check_t r3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_valid_q <= 1'b0;
      r3_q <= '0;
    end else begin
      r3_valid_q <= r2_valid_q;
      if (r2_valid_q) begin
        r3_q.kind <= r2_pass_q.kind;
        r3_q.cw <= r2_pass_q.cw;
        r3_q.chunk <= r2_pass_q.chunk;
        r3_q.data <= r2_pass_q.data;
        r3_q.pos <= r2_pass_q.pos;
        r3_q.after_ff <= r2_pass_q.after_ff;
        r3_q.immediate <= r2_immediate_q;
        r3_q.digit <= digit;
      end
    end
  end

  assign out_valid_o = r3_valid_q;
  assign out_o = r3_q;
  assign busy_o = r1_valid_q || r2_valid_q || r3_valid_q;

  `ITH_ASSERT(lsb_in_range, in_valid_i && (in_i.kind == KIND_CUT) |-> (lsb >= 15) && (lsb <= 26))
  `ITH_ASSERT(hi_carry_small, r1_valid_q && (r1_pass_q.kind == KIND_CUT) |-> (top_above >> 2) == '0)
  `ITH_ASSERT_KNOWN(out_valid_known, out_valid_o)

  `ITH_COVER(cover_cut_first,
             r1_valid_q && (r1_pass_q.kind == KIND_CUT) && (r1_mode_q == MODE_FIRST))
  `ITH_COVER(cover_cut_ff_waiting,
             r1_valid_q && (r1_pass_q.kind == KIND_CUT) && (r1_mode_q == MODE_FF_WAITING))
  `ITH_COVER(
      cover_cut_ff_waiting_carry,
      r1_valid_q && (r1_pass_q.kind == KIND_CUT) && (r1_mode_q == MODE_FF_WAITING) && r1_low_carry_q)
  `ITH_COVER(
      cover_cut_after_ff_carry,
      r1_valid_q && (r1_pass_q.kind == KIND_CUT) && (r1_mode_q == MODE_WAITING) && r1_pass_q.after_ff && !immediate && (low_waiting >= DigitW'(128)))
  `ITH_COVER(cover_immediate,
             r1_valid_q && (r1_pass_q.kind == KIND_CUT) && immediate && (r1_mode_q != MODE_FIRST))

endmodule
