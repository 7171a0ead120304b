// One lifting step of a streamed level engine, on tokens of (even, odd) pairs.
//
// Odd = 1, a predict step: o[n] += step(c, e[n], e[n+1]). It needs the next
// pair's even sample, so the token waits in a one-deep pending register until
// the next token of its signal arrives. The last pair of a signal reflects
// (e[n+1] = e[n], x[N] = x[N-2]) and leaves without waiting, so a token that
// arrives always pushes the pending one out: one token in, one token out.
//
// Odd = 0, an update step: e[n] += step(c, o[n-1], o[n]). It keeps the previous
// pair's odd sample; the first pair reflects (o[-1] = o[0]) and the last pair
// of an odd-length signal, which has no odd sample, uses o[n-1] twice.
//
// Tokens with rem = 0 pass unchanged: the step adds zero to them (keep_i), so
// the updated word always goes through the arithmetic and only the other word
// and the flags travel beside it. The step never stalls: tokens move every
// cycle, and the valid bits carry the gaps.

module ith_specdwt_step
  import ith_pkg::*;
  import ith_specdwt_pkg::*;
#(
    parameter int C97 = Alpha,
    parameter int C53 = P53,
    parameter bit Odd = 1'b1
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    in_valid_i,
    input  sd_tok_t in_i,
    output logic    out_valid_o,
    output sd_tok_t out_o
);

  logic x_v;  // token entering the arithmetic
  sd_tok_t x;
  logic [WordW-1:0] op_a, op_b, op_t, y;

  if (Odd) begin : g_predict
    logic pend_v;
    sd_tok_t pend_q;
    logic emit, load;

    assign emit = pend_v && ((pend_q.rem == '0) || pend_q.last || in_valid_i);
    assign load = !pend_v || emit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_v <= 1'b0;
      end else if (load) begin
        pend_v <= in_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) pend_q <= in_i;
    end

    assign x_v = emit;
    assign x = pend_q;
    assign op_a = pend_q.e;
    assign op_b = pend_q.last ? pend_q.e : in_i.e;
    assign op_t = pend_q.o;
  end else begin : g_update
    logic [WordW-1:0] prev_q;

    always_ff @(posedge clk_i) begin
      if (in_valid_i && (in_i.rem != '0)) prev_q <= in_i.o;
    end

    assign x_v = in_valid_i;
    assign x = in_i;
    assign op_a = in_i.first ? in_i.o : prev_q;
    assign op_b = in_i.has_o ? in_i.o : prev_q;
    assign op_t = in_i.e;
  end

  // a token that is not lifted here, and the missing odd sample of the last
  // pair of an odd-length signal, keep their value
  logic keep;
  assign keep = (x.rem == '0) || (Odd && !x.has_o);

  ith_lift_step #(
      .C97 (C97),
      .C53 (C53),
      .UseB(1'b1),
      .UseT(1'b1)
  ) u_lift (
      .clk_i   (clk_i),
      .filter_i(x.filter),
      .keep_i  (keep),
      .a_i     (op_a),
      .b_i     (op_b),
      .t_i     (op_t),
      .y_o     (y)
  );

  // the flags and the word that this step does not update, beside the two
  // arithmetic stages
  typedef struct packed {
    filter_e          filter;
    logic [LsW-1:0]   rem;
    logic             first;
    logic             last;
    logic             has_o;
    logic [WordW-1:0] w;
  } dly_t;

  logic [1:0] d_v;
  dly_t x_dly;
  dly_t [1:0] d_q;

  assign x_dly = '{
          filter: x.filter,
          rem: x.rem,
          first: x.first,
          last: x.last,
          has_o: x.has_o,
          w: Odd ? x.e : x.o
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_v <= '0;
    end else begin
      d_v <= {d_v[0], x_v};
    end
  end

  always_ff @(posedge clk_i) begin
    d_q[0] <= x_dly;
    d_q[1] <= d_q[0];
  end

  assign out_o.filter = d_q[1].filter;
  assign out_o.rem = d_q[1].rem;
  assign out_o.first = d_q[1].first;
  assign out_o.last = d_q[1].last;
  assign out_o.has_o = d_q[1].has_o;
  assign out_o.o = Odd ? y : d_q[1].w;
  assign out_o.e = Odd ? d_q[1].w : y;
  assign out_valid_o = d_v[1];

endmodule
