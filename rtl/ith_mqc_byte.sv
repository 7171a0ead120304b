// Byte stage of the arithmetic coder: the upper bits of C (27 to 16), CT, the
// byte in waiting and the byte count of every codeword. A bin shifts in the
// bits that left the low register and does at most one byteout per cycle; a
// bin with seven or more shifts left after its byteout takes another cycle.
// Emitted bytes go out and to the cutoff resolver, cutoffs leave as
// checkpoints.

module ith_mqc_byte
  import ith_pkg::*;
  import ith_mqc_pkg::*;
#(
    parameter int unsigned NumCw = MaxClasses
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // items from the low-register stage
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  mq_code_t  in_i,
    // emitted bytes
    output logic      byte_valid_o,
    input  logic      byte_ready_i,
    output mq_byte_t  byte_o,
    // bytes and checkpoints to the resolver
    output logic      evt_valid_o,
    input  logic      evt_ready_i,
    output mq_event_t evt_o,
    // group boundaries
    input  logic      drained_i,
    output logic      end_o
);

  `include "ith_assert.svh"

  // Written as a carry chain, so that synthesis keeps it apart from the late
  // select that picks its result instead of folding that select into a ripple
  // carry. The byte count keeps its successor in a register for the same
  // reason.
  function automatic logic [7:0] increment8(input logic [7:0] value);
    logic carry_in;
    carry_in = 1'b1;
    for (int i = 0; i < 8; i++) begin
      increment8[i] = value[i] ^ carry_in;
      carry_in = carry_in & value[i];
    end
  endfunction


  typedef enum logic [1:0] {
    PHASE_FIRST  = 2'd0,
    PHASE_SECOND = 2'd1,
    PHASE_LAST   = 2'd2
  } phase_e;

  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic [ChunkW-1:0] chunk;
    logic [LowW-1:0]   low;
    logic [QeW-1:0]    a;
  } head_t;

  typedef struct packed {
    logic [HighW-1:0]  high;
    logic [CtW-1:0]    ct;
    logic [7:0]        waiting;
    logic              have_byte;
    logic              after_ff;
    logic [CwLenW-1:0] pos;
    logic [CwLenW-1:0] pos_inc;
  } cw_state_t;

  localparam cw_state_t StateInit = '{
      high: '0,
      ct: CtInit,
      waiting: '0,
      have_byte: 1'b0,
      after_ff: 1'b0,
      pos: '0,
      pos_inc: CwLenW'(1)
  };

  // Per-codeword registers, and those of the item in work read one cycle
  // ahead, so the codeword select stays out of the byteout loop
  cw_state_t [NumCw-1:0] state_q;
  cw_state_t cur_q;
  logic head_valid_q;
  head_t head_q;

  // Item in work, decoded at load; shift and bits hold what is left of an
  // item that needs more than one cycle
  logic is_bin_q, is_flush_q, is_cut_q, is_start_q, is_end_q;
  logic carry_q;
  logic [ShiftW-1:0] shift_q;
  logic [LowW-1:0] bits_q;
  phase_e phase_q;

  logic [ClassW-1:0] cw;
  logic [HighW-1:0] high;
  logic [CtW-1:0] ct;
  logic [7:0] waiting;
  logic have_byte;
  logic after_ff;

  assign cw = head_q.cw;
  assign high = cur_q.high;
  assign ct = cur_q.ct;
  assign waiting = cur_q.waiting;
  assign have_byte = cur_q.have_byte;
  assign after_ff = cur_q.after_ff;

  logic is_bin, is_flush, is_cut, is_start, is_end;
  logic carry;
  logic [ShiftW-1:0] shift;
  logic [LowW-1:0] bits;

  assign is_bin = is_bin_q;
  assign is_flush = is_flush_q;
  assign is_cut = is_cut_q;
  assign is_start = is_start_q;
  assign is_end = is_end_q;
  assign carry = carry_q;
  assign shift = shift_q;
  assign bits = bits_q;

  // First segment: up to CT shifts, then a byteout if CT is reached
  logic byteout;
  logic [HighW:0] high_inc;
  logic [2*LowW-1:0] bits_at_ct;
  logic [LowW-1:0] seg_in;
  logic [LowW-1:0] bits_left;
  logic [2*HighW-1:0] high_wide;
  logic [HighW-1:0] high_mid;
  logic [LowW-1:0] stay_in;
  logic [2*HighW-1:0] stay_wide;
  logic [HighW-1:0] high_stay;
  logic final_emit;

  assign final_emit = is_flush && (phase_q == PHASE_LAST);
  assign byteout = (is_flush && !final_emit) || (is_bin && (ShiftW'(ct) <= shift));
  assign high_inc = {1'b0, high} + (HighW + 1)'(carry);

  // Both outcomes are shifted in parallel: up to CT with a byteout, or the
  // whole shift without one.
  assign bits_at_ct = {{LowW{1'b0}}, bits} << ct;
  assign seg_in = bits_at_ct[2*LowW-1:LowW];
  assign bits_left = bits_at_ct[LowW-1:0];
  assign high_wide = {{(HighW - 1) {1'b0}}, high_inc} << ct;
  assign high_mid = high_wide[HighW-1:0] | seg_in[HighW-1:0];

  assign stay_in = LowW'(({{LowW{1'b0}}, bits} << shift) >> LowW);
  assign stay_wide = {{(HighW - 1) {1'b0}}, high_inc} << shift;
  assign high_stay = stay_wide[HighW-1:0] | stay_in[HighW-1:0];

  // Byteout
  logic [7:0] waiting_inc;
  logic [7:0] out_data;
  logic [7:0] waiting_new;
  logic [HighW-1:0] high_new;
  logic [CtW-1:0] ct_new;

  assign waiting_inc = increment8(waiting);

  always_comb begin
    if (have_byte && (waiting == 8'hFF)) begin
      out_data = waiting;
      waiting_new = high_mid[11:4];
      high_new = {8'd0, high_mid[3:0]};
      ct_new = 4'd7;
    end else if (high_mid[11] && (waiting_inc == 8'hFF)) begin
      out_data = waiting_inc;
      waiting_new = {1'b0, high_mid[10:4]};
      high_new = {8'd0, high_mid[3:0]};
      ct_new = 4'd7;
    end else begin
      out_data = high_mid[11] ? waiting_inc : waiting;
      waiting_new = high_mid[10:3];
      high_new = {9'd0, high_mid[2:0]};
      ct_new = 4'd8;
    end
  end

  // Second segment: the shifts left after a byteout
  logic [ShiftW-1:0] rest_shift;
  logic rest_fits;
  logic [LowW-1:0] rest_in;
  logic [HighW-1:0] high_end;

  assign rest_shift = shift - ShiftW'(ct);
  // Shifts left after a byteout are applied in the same cycle below 7, which
  // fits either new CT. Seven or more wait a cycle, so the loop does not wait
  // for the byte value.
  assign rest_fits = rest_shift < ShiftW'(7);
  assign rest_in = LowW'(({{LowW{1'b0}}, bits_left} << rest_shift) >> LowW);
  assign high_end = (high_new << rest_shift) | rest_in[HighW-1:0];

  // Handshakes
  logic emit;
  logic hold_group;
  logic step;
  logic item_done;

  logic send;

  assign emit = head_valid_q && ((byteout && have_byte) || final_emit);
  assign send = emit || is_cut || is_start;
  assign hold_group = (is_start || is_end) && !drained_i;
  // Every item waits for room on both outputs, so that the stall does not
  // depend on whether it emits.
  assign step = head_valid_q && !hold_group && byte_ready_i && evt_ready_i;

  always_comb begin
    item_done = 1'b1;
    if (is_bin && byteout && !rest_fits) begin
      item_done = 1'b0;
    end
    if (is_flush && (phase_q != PHASE_LAST)) begin
      item_done = 1'b0;
    end
  end


  // Next registers of the codeword in work
  cw_state_t next;

  always_comb begin
    next = cur_q;
    if (final_emit) begin
      next.pos = cur_q.pos_inc;
      next.pos_inc = cur_q.pos + CwLenW'(2);
      next.after_ff = waiting == 8'hFF;
    end else if (byteout) begin
      next.waiting   = waiting_new;
      next.have_byte = 1'b1;
      if (have_byte) begin
        next.pos = cur_q.pos_inc;
        next.pos_inc = cur_q.pos + CwLenW'(2);
        next.after_ff = out_data == 8'hFF;
      end
      if (is_bin && rest_fits) begin
        next.high = high_end;
        next.ct   = ct_new - CtW'(rest_shift);
      end else begin
        next.high = high_new;
        next.ct   = ct_new;
      end
    end else if (is_bin) begin
      next.high = high_stay;
      next.ct   = ct - CtW'(shift);
    end
  end

  // Item load, with the registers of its codeword
  logic load;

  assign load = in_valid_i && (!head_valid_q || (step && item_done));
  assign in_ready_o = load;

  assign byte_valid_o = step && emit;
  assign byte_o = '{cw: cw, pos: cur_q.pos, data: final_emit ? waiting : out_data};

  assign end_o = step && is_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
      cur_q <= StateInit;
      is_bin_q <= 1'b0;
      is_flush_q <= 1'b0;
      is_cut_q <= 1'b0;
      is_start_q <= 1'b0;
      is_end_q <= 1'b0;
      carry_q <= 1'b0;
      shift_q <= '0;
      bits_q <= '0;
    end else begin
      if (load) begin
        head_valid_q <= 1'b1;
        head_q <= '{kind: in_i.kind, cw: in_i.cw, chunk: in_i.chunk, low: in_i.low, a: in_i.a};
        is_bin_q <= in_i.kind == KIND_BIN;
        is_flush_q <= in_i.kind == KIND_FLUSH;
        is_cut_q <= in_i.kind == KIND_CUT;
        is_start_q <= in_i.kind == KIND_START;
        is_end_q <= in_i.kind == KIND_END;
        carry_q <= (in_i.kind == KIND_BIN) && in_i.carry;
        shift_q <= (in_i.kind == KIND_BIN) ? in_i.shift : '0;
        bits_q <= in_i.bits;
        if (step && is_start) begin
          cur_q <= StateInit;
        end else if (step && (in_i.cw == cw)) begin
          cur_q <= next;
        end else begin
          cur_q <= state_q[in_i.cw];
        end
      end else begin
        if (step && item_done) begin
          head_valid_q <= 1'b0;
        end
        if (step) begin
          cur_q   <= next;
          carry_q <= 1'b0;
          shift_q <= rest_shift;
          bits_q  <= bits_left;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumCw{StateInit}};
      phase_q <= PHASE_FIRST;
    end else if (step) begin
      if (is_start) begin
        state_q <= {NumCw{StateInit}};
      end else if (is_bin || is_flush) begin
        state_q[cw] <= next;
      end

      if (is_flush) begin
        unique case (phase_q)
          PHASE_FIRST: phase_q <= PHASE_SECOND;
          PHASE_SECOND: phase_q <= PHASE_LAST;
          default: phase_q <= PHASE_FIRST;
        endcase
      end
    end
  end

  // Events to the resolver
  always_comb begin
    evt_o = '0;
    evt_o.kind = is_cut ? KIND_CUT : KIND_BYTE;
    evt_o.cw = cw;
    evt_o.chunk = head_q.chunk;
    evt_o.data = final_emit ? waiting : out_data;
    evt_o.pos = cur_q.pos;
    evt_o.after_ff = after_ff;
    evt_o.have_byte = have_byte;
    evt_o.waiting = waiting;
    evt_o.ct = ct;
    evt_o.high = high;
    evt_o.low = head_q.low;
    evt_o.a = head_q.a;
    if (is_start) begin
      evt_o.kind = KIND_START;
    end
  end

  assign evt_valid_o = step && send;

  `ITH_ASSERT(byte_push_ready, byte_valid_o |-> byte_ready_i)
  `ITH_ASSERT(evt_push_ready, evt_valid_o |-> evt_ready_i)
  `ITH_ASSERT(no_bits_above_c, head_valid_q && byteout |-> high_wide[2*HighW-1:HighW] == '0)
  `ITH_ASSERT(no_carry_without_byte, step && byteout && !have_byte |-> !high_mid[11])
  `ITH_ASSERT(segment_bits_fit, head_valid_q |-> seg_in[LowW-1:HighW] == '0)
  `ITH_ASSERT(
      stay_bits_fit,
      head_valid_q && is_bin && !byteout |-> (stay_in[LowW-1:HighW] == '0) && (stay_wide[2*HighW-1:HighW] == '0))
  // A rest of seven or more shifts is not applied in this cycle. Its bits stay
  // in bits_q and enter the next cycle's first segment, so only an applied
  // rest must fit above the kept bits of C.
  `ITH_ASSERT(
      rest_bits_fit,
      head_valid_q && is_bin && byteout && rest_fits |-> (rest_in[LowW-1:HighW] == '0) && ((high_new >> (ShiftW'(HighW) - rest_shift)) == '0))
  `ITH_ASSERT(pos_inc_matches, head_valid_q |-> cur_q.pos_inc == cur_q.pos + 1'b1)
  `ITH_ASSERT(kind_matches_head, head_valid_q |-> is_bin == (head_q.kind == KIND_BIN))
  `ITH_ASSERT(ct_in_range, head_valid_q && (is_bin || is_flush) |-> (ct >= 1) && (ct <= 12))
  `ITH_ASSERT(rest_shift_in_range, step && byteout && is_bin |-> shift >= ShiftW'(ct))
  `ITH_ASSERT_KNOWN(evt_valid_known, evt_valid_o)

  `ITH_COVER(cover_two_byteouts, step && is_bin && byteout && !rest_fits)
  `ITH_COVER(cover_second_segment, step && is_bin && byteout && rest_fits && (rest_shift != '0))
  `ITH_COVER(cover_long_rest, step && is_bin && byteout && (rest_in[LowW-1:HighW] != '0))
  `ITH_COVER(cover_stuffing, step && byteout && have_byte && (waiting == 8'hFF))
  `ITH_COVER(cover_carry_to_ff, step && byteout && high_mid[11] && (waiting_inc == 8'hFF))
  `ITH_COVER(cover_carry_after_ff, step && emit && after_ff && out_data[7])
  `ITH_COVER(cover_flush_before_first_byte,
             step && is_flush && (phase_q == PHASE_FIRST) && !have_byte)

endmodule
