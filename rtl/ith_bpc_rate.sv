// Rate cap of one lane. A copy of the coder's interval stage takes every op
// the lane hands its mqc and counts the renormalization shifts of the group,
// which are its coded bits. A lossy group stops after the first chunk at whose
// end they reach the group's cap. The count lags the ops by the two stages of
// the copy, so near the cap a cut is offered only once the copy has settled.

module ith_bpc_rate
  import ith_pkg::*;
  import ith_mqc_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   lossless_i,
    input  logic   [BinCountW-1:0] cap_i,
    input  logic                   op_fire_i,
    input  mq_op_t                 op_i,
    output logic                   open_o,
    output logic                   reached_o
);

  `include "ith_assert.svh"

  // two ops in the copy, at most 15 shifts each
  localparam int unsigned Margin = 32;
  localparam int unsigned BitsW = BinCountW + 1;

  mq_item_t item;
  logic item_valid;

  always_comb begin
    item = '0;
    item.cw = op_i.cw;
    item.cx = op_i.cx;
    item.bin = op_i.bin;
    item.chunk = op_i.chunk;
    item.kind = (op_i.op == MQ_START) ? KIND_START : ((op_i.op == MQ_BIN) ? KIND_BIN : KIND_CUT);
  end

  assign item_valid = op_fire_i && (op_i.op != MQ_FLUSH);

  logic code_valid, busy;
  // only the kind and the shift of a code are counted
  // verilator lint_off UNUSEDSIGNAL
  mq_code_t code;
  // verilator lint_on UNUSEDSIGNAL

  ith_mqc_interval #(
      .NumCw(MaxClasses)
  ) u_interval (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (item_valid),
      .in_i       (item),
      .out_valid_o(code_valid),
      .out_o      (code),
      .busy_o     (busy)
  );

  // Coded bits of the group. The count saturates, which only a lossless group
  // can reach, and the start of the next group clears it.
  logic [BitsW-1:0] bits_q, bits_sum, limit;
  logic clear, count, far_now, over_now, far_q, over_q, settled;

  assign limit = BitsW'(cap_i);
  assign clear = item_valid && (item.kind == KIND_START);
  assign count = code_valid && (code.kind == KIND_BIN) && (bits_q != '1);
  assign bits_sum = (bits_q > ~BitsW'(code.shift)) ? '1 : bits_q + BitsW'(code.shift);
  assign settled = !busy;

  function automatic logic far_of(input logic [BitsW-1:0] bits, input logic [BitsW-1:0] cap);
    return (bits + BitsW'(Margin)) < cap;
  endfunction

  function automatic logic over_of(input logic [BitsW-1:0] bits, input logic [BitsW-1:0] cap);
    return bits >= cap;
  endfunction

  assign far_now  = far_of(bits_q, limit);
  assign over_now = over_of(bits_q, limit);

  // The compares with the cap are registered beside the count, because the
  // cut they open reaches the mqc's interval stage in the same clock. Every
  // clock recomputes them, so they follow a new cap one clock late, which is
  // long before the group's first cut.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      far_q  <= 1'b0;
      over_q <= 1'b1;
    end else if (clear) begin
      bits_q <= '0;
      far_q  <= far_of('0, limit);
      over_q <= over_of('0, limit);
    end else if (count) begin
      bits_q <= bits_sum;
      far_q  <= far_of(bits_sum, limit);
      over_q <= over_of(bits_sum, limit);
    end else begin
      far_q  <= far_now;
      over_q <= over_now;
    end
  end

  assign open_o = lossless_i || far_q || settled;
  assign reached_o = !lossless_i && settled && over_q;

  `ITH_ASSERT(start_with_copy_empty, item_valid && (item.kind == KIND_START) |-> !busy)
  `ITH_ASSERT(flags_follow_count, $stable(cap_i) |-> (far_q == far_now) && (over_q == over_now))
  `ITH_ASSERT(shift_of_a_bin_only, code_valid && (code.kind != KIND_BIN) |-> code.shift == '0)

endmodule
