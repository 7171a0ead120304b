// One spectral level engine. It takes the signals of one level as (even, odd)
// pairs, at most one pair a cycle, applies the four lifting steps and the
// scaling, sends the high coefficient out and pairs each low coefficient with
// the next one of its signal for the next level. A token for a pixel with fewer
// levels passes through unchanged, so pixels keep their order; the engine never
// stalls and the caller reserves room for every output.

module ith_specdwt_level
  import ith_pkg::*;
  import ith_specdwt_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  sd_tok_t             in_i,
    output logic                h_valid_o,
    output logic    [WordW-1:0] h_o,
    output logic                out_valid_o,
    output sd_tok_t             out_o
);

  logic a_v, b_v, c_v, d_v;
  sd_tok_t a_tok, b_tok, c_tok, d_tok;

  ith_specdwt_step #(
      .C97(Alpha),
      .C53(P53),
      .Odd(1'b1)
  ) u_alpha (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_i       (in_i),
      .out_valid_o(a_v),
      .out_o      (a_tok)
  );

  ith_specdwt_step #(
      .C97(Beta),
      .C53(U53),
      .Odd(1'b0)
  ) u_beta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (a_v),
      .in_i       (a_tok),
      .out_valid_o(b_v),
      .out_o      (b_tok)
  );

  ith_specdwt_step #(
      .C97(Gamma),
      .C53(0),
      .Odd(1'b1)
  ) u_gamma (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_v),
      .in_i       (b_tok),
      .out_valid_o(c_v),
      .out_o      (c_tok)
  );

  ith_specdwt_step #(
      .C97(Delta),
      .C53(0),
      .Odd(1'b0)
  ) u_delta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (c_v),
      .in_i       (c_tok),
      .out_valid_o(d_v),
      .out_o      (d_tok)
  );

  // scaling, low = (ZETA_L e + 32768) >> 16, high = (ZETA_H o + 32768) >> 16;
  // the 5/3 constant 65536 is the identity, and a kept token passes the same way
  logic [WordW-1:0] yl, yh;
  logic [WordW-1:0] zero;
  logic scale_keep;
  assign zero = '0;
  assign scale_keep = d_tok.rem == '0;

  ith_lift_step #(
      .C97 (ZetaL),
      .C53 (S53),
      .UseB(1'b0),
      .UseT(1'b0)
  ) u_zl (
      .clk_i   (clk_i),
      .filter_i(d_tok.filter),
      .keep_i  (scale_keep),
      .a_i     (d_tok.e),
      .b_i     (zero),
      .t_i     (zero),
      .y_o     (yl)
  );

  ith_lift_step #(
      .C97 (ZetaH),
      .C53 (S53),
      .UseB(1'b0),
      .UseT(1'b0)
  ) u_zh (
      .clk_i   (clk_i),
      .filter_i(d_tok.filter),
      .keep_i  (scale_keep),
      .a_i     (d_tok.o),
      .b_i     (zero),
      .t_i     (zero),
      .y_o     (yh)
  );

  typedef struct packed {
    filter_e        filter;
    logic [LsW-1:0] rem;
    logic           first;
    logic           last;
    logic           has_o;
  } flags_t;

  logic [1:0] s_v;
  flags_t [1:0] s_q;
  sd_tok_t s_tok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_v <= '0;
    end else begin
      s_v <= {s_v[0], d_v};
    end
  end

  always_ff @(posedge clk_i) begin
    s_q[0] <= '{
        filter: d_tok.filter,
        rem: d_tok.rem,
        first: d_tok.first,
        last: d_tok.last,
        has_o: d_tok.has_o
    };
    s_q[1] <= s_q[0];
  end

  assign s_tok = '{
          filter: s_q[1].filter,
          rem: s_q[1].rem,
          first: s_q[1].first,
          last: s_q[1].last,
          has_o: s_q[1].has_o,
          o: yh,
          e: yl
      };

  // ---------------------------------------------------------------------------
  // Split: high coefficients out, low coefficients paired for the next level
  // ---------------------------------------------------------------------------

  logic hold_v;
  logic hold_first;
  logic [WordW-1:0] hold_w;
  logic lift;
  assign lift = s_v[1] && (s_tok.rem != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_v <= 1'b0;
      h_valid_o <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      h_valid_o <= lift && s_tok.has_o;
      if (lift) begin
        hold_v <= !hold_v && !s_tok.last;
        out_valid_o <= hold_v || s_tok.last;
      end else begin
        out_valid_o <= s_v[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    h_o <= s_tok.o;
    if (lift) begin
      if (!hold_v) begin
        hold_w <= s_tok.e;
        hold_first <= s_tok.first;
      end
      out_o.filter <= s_tok.filter;
      out_o.rem <= s_tok.rem - LsW'(1);
      out_o.last <= s_tok.last;
      out_o.first <= hold_v ? hold_first : s_tok.first;
      out_o.has_o <= hold_v;
      out_o.e <= hold_v ? hold_w : s_tok.e;
      out_o.o <= s_tok.e;
    end else begin
      out_o <= s_tok;
    end
  end

endmodule
