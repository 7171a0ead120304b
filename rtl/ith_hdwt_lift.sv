// One lifting lane: streams the samples of many interleaved signals, one sample
// per clock, and keeps the lifting state of every signal in RAM. Each state word
// is read and written at the pipeline stage that uses it, so a signal may recur
// on back-to-back clocks; a one-entry bypass covers the write of the clock before.
// An even sample emits one pair (5/3 lags one pair, 9/7 two), and the last sample
// also emits the pairs the right-hand reflection completes (the tail).

module ith_hdwt_lift
  import ith_pkg::*;
  import ith_dwt_pkg::*;
#(
    parameter  int unsigned Depth = 512,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic     [AddrW-1:0] addr_i,
    input  lift_in_t             in_i,
    output logic     [WordW-1:0] lo_o,
    output logic     [WordW-1:0] hi_o,
    output logic     [WordW-1:0] lo_tail_o,
    output logic     [WordW-1:0] hi_tail_o
);

  `include "ith_assert.svh"

  // Stage numbers: the sample is taken at -1, and the state word of each step
  // is read back (and rewritten) at the stage where that step starts.
  localparam int unsigned TX = 0;
  localparam int unsigned TA = TX + 1 + StepLatency;
  localparam int unsigned TB = TA + 1 + StepLatency;
  localparam int unsigned TG = TB + 1 + StepLatency;
  localparam int unsigned TD = TG + 1 + StepLatency;
  localparam int unsigned TOut = TD + StepLatency;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] addr;
    lift_op_e         op;
    filter_e          filter;
    logic             first;
    logic             second;
  } ctl_t;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] addr;
    logic [WordW-1:0] data;
  } byp_t;

  ctl_t ctl_q[TOut+1];
  logic [WordW-1:0] x_q;

  // control pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i <= int'(TOut); i++) ctl_q[i] <= '0;
    end else begin
      ctl_q[0].valid <= valid_i;
      ctl_q[0].addr <= addr_i;
      ctl_q[0].op <= in_i.op;
      ctl_q[0].filter <= in_i.filter;
      ctl_q[0].first <= in_i.first;
      ctl_q[0].second <= in_i.second;
      for (int i = 1; i <= int'(TOut); i++) ctl_q[i] <= ctl_q[i-1];
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= in_i.x;
  end

  // state RAMs, one per word
  localparam int unsigned NumState = 5;
  localparam int unsigned SxEven = 0;
  localparam int unsigned SxOdd = 1;
  localparam int unsigned SxA = 2;
  localparam int unsigned SxB = 3;
  localparam int unsigned SxG = 4;

  logic [NumState-1:0] st_we, st_re;
  logic [NumState-1:0][AddrW-1:0] st_waddr, st_raddr;
  logic [NumState-1:0][WordW-1:0] st_wdata, st_rdata, st_old;
  byp_t byp_q [NumState];
  ctl_t st_ctl[NumState];

  assign st_ctl[SxEven] = ctl_q[TX];
  assign st_ctl[SxOdd] = ctl_q[TX];
  assign st_ctl[SxA] = ctl_q[TA];
  assign st_ctl[SxB] = ctl_q[TB];
  assign st_ctl[SxG] = ctl_q[TG];

  assign st_re[SxEven] = valid_i;
  assign st_re[SxOdd] = valid_i;
  assign st_re[SxA] = ctl_q[TA-1].valid;
  assign st_re[SxB] = ctl_q[TB-1].valid;
  assign st_re[SxG] = ctl_q[TG-1].valid;
  assign st_raddr[SxEven] = addr_i;
  assign st_raddr[SxOdd] = addr_i;
  assign st_raddr[SxA] = ctl_q[TA-1].addr;
  assign st_raddr[SxB] = ctl_q[TB-1].addr;
  assign st_raddr[SxG] = ctl_q[TG-1].addr;

  for (genvar s = 0; s < int'(NumState); s++) begin : g_state
    ith_ram_1r1w #(
        .Depth(Depth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (st_we[s]),
        .waddr_i(st_waddr[s]),
        .wdata_i(st_wdata[s]),
        .re_i   (st_re[s]),
        .raddr_i(st_raddr[s]),
        .rdata_o(st_rdata[s])
    );

    assign st_waddr[s] = st_ctl[s].addr;

    // the write of the clock before has not reached the read port yet
    assign st_old[s] = (byp_q[s].valid && byp_q[s].addr == st_ctl[s].addr) ?
        byp_q[s].data : st_rdata[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        byp_q[s] <= '0;
      end else begin
        byp_q[s].valid <= st_we[s];
        byp_q[s].addr  <= st_waddr[s];
        byp_q[s].data  <= st_wdata[s];
      end
    end
  end

  // step results
  logic [WordW-1:0] a_new, b_new, g_new, g_tail, d_main, d_tail;
  logic [WordW-1:0] s_lo, s_hi, s_lo_tail, s_hi_tail;

  // alpha (5/3 predict)
  logic is_last;
  logic [WordW-1:0] al_a, al_b, al_t;
  logic [WordW-1:0] al_a_q, al_b_q, al_t_q;
  filter_e al_f_q;

  assign is_last = (ctl_q[TX].op == LIFT_LAST);
  assign st_we[SxEven] = ctl_q[TX].valid &&
      (ctl_q[TX].op == LIFT_FIRST || ctl_q[TX].op == LIFT_EVEN);
  assign st_we[SxOdd] = ctl_q[TX].valid && (ctl_q[TX].op == LIFT_ODD);
  assign st_wdata[SxEven] = x_q;
  assign st_wdata[SxOdd] = x_q;

  assign al_a = st_old[SxEven];
  assign al_b = is_last ? st_old[SxEven] : x_q;
  assign al_t = is_last ? x_q : st_old[SxOdd];

  always_ff @(posedge clk_i) begin
    al_a_q <= al_a;
    al_b_q <= al_b;
    al_t_q <= al_t;
    al_f_q <= ctl_q[TX].filter;
  end

  ith_hdwt_step #(
      .C97(Alpha),
      .C53(Predict53)
  ) u_alpha (
      .clk_i   (clk_i),
      .filter_i(al_f_q),
      .a_i     (al_a_q),
      .b_i     (al_b_q),
      .t_i     (al_t_q),
      .y_o     (a_new)
  );

  // previous even sample, for the beta step
  logic [WordW-1:0] even_q[TA];
  always_ff @(posedge clk_i) begin
    even_q[0] <= st_old[SxEven];
    for (int i = 1; i < int'(TA); i++) even_q[i] <= even_q[i-1];
  end

  // beta (5/3 update)
  logic [WordW-1:0] a_old;
  logic [WordW-1:0] be_a_q, be_b_q, be_t_q;
  filter_e be_f_q;

  assign a_old = ctl_q[TA].first ? a_new : st_old[SxA];
  assign st_we[SxA] = ctl_q[TA].valid && (ctl_q[TA].op == LIFT_EVEN);
  assign st_wdata[SxA] = a_new;

  always_ff @(posedge clk_i) begin
    be_a_q <= a_old;
    be_b_q <= a_new;
    be_t_q <= even_q[TA-1];
    be_f_q <= ctl_q[TA].filter;
  end

  ith_hdwt_step #(
      .C97(Beta),
      .C53(Update53)
  ) u_beta (
      .clk_i   (clk_i),
      .filter_i(be_f_q),
      .a_i     (be_a_q),
      .b_i     (be_b_q),
      .t_i     (be_t_q),
      .y_o     (b_new)
  );

  logic [WordW-1:0] a_old_q[TB-TA], a_new_q[TB-TA];
  always_ff @(posedge clk_i) begin
    a_old_q[0] <= a_old;
    a_new_q[0] <= a_new;
    for (int i = 1; i < int'(TB - TA); i++) begin
      a_old_q[i] <= a_old_q[i-1];
      a_new_q[i] <= a_new_q[i-1];
    end
  end

  // gamma, main and tail
  logic [WordW-1:0] b_old;
  logic [WordW-1:0] ga_a_q, ga_b_q, ga_t_q, gt_a_q, gt_t_q;
  filter_e ga_f_q;

  assign b_old = st_old[SxB];
  assign st_we[SxB] = ctl_q[TB].valid && (ctl_q[TB].op == LIFT_EVEN);
  assign st_wdata[SxB] = b_new;

  always_ff @(posedge clk_i) begin
    ga_a_q <= b_old;
    ga_b_q <= b_new;
    ga_t_q <= a_old_q[TB-TA-1];
    gt_a_q <= b_new;
    gt_t_q <= a_new_q[TB-TA-1];
    ga_f_q <= ctl_q[TB].filter;
  end

  ith_hdwt_step #(
      .C97(Gamma),
      .C53(0)
  ) u_gamma (
      .clk_i   (clk_i),
      .filter_i(ga_f_q),
      .a_i     (ga_a_q),
      .b_i     (ga_b_q),
      .t_i     (ga_t_q),
      .y_o     (g_new)
  );

  ith_hdwt_step #(
      .C97(Gamma),
      .C53(0)
  ) u_gamma_tail (
      .clk_i   (clk_i),
      .filter_i(ga_f_q),
      .a_i     (gt_a_q),
      .b_i     (gt_a_q),
      .t_i     (gt_t_q),
      .y_o     (g_tail)
  );

  logic [WordW-1:0] b_old_q[TG-TB], b_new_q[TG-TB];
  always_ff @(posedge clk_i) begin
    b_old_q[0] <= b_old;
    b_new_q[0] <= b_new;
    for (int i = 1; i < int'(TG - TB); i++) begin
      b_old_q[i] <= b_old_q[i-1];
      b_new_q[i] <= b_new_q[i-1];
    end
  end

  // delta, main and tail
  logic [WordW-1:0] g_old;
  logic [WordW-1:0] de_a_q, de_b_q, de_t_q, dt_a_q, dt_b_q, dt_t_q;
  filter_e de_f_q;

  assign g_old = ctl_q[TG].second ? g_new : st_old[SxG];
  assign st_we[SxG] = ctl_q[TG].valid && (ctl_q[TG].op == LIFT_EVEN);
  assign st_wdata[SxG] = g_new;

  always_ff @(posedge clk_i) begin
    de_a_q <= g_old;
    de_b_q <= g_new;
    de_t_q <= b_old_q[TG-TB-1];
    dt_a_q <= ctl_q[TG].first ? g_tail : g_new;
    dt_b_q <= g_tail;
    dt_t_q <= b_new_q[TG-TB-1];
    de_f_q <= ctl_q[TG].filter;
  end

  ith_hdwt_step #(
      .C97(Delta),
      .C53(0)
  ) u_delta (
      .clk_i   (clk_i),
      .filter_i(de_f_q),
      .a_i     (de_a_q),
      .b_i     (de_b_q),
      .t_i     (de_t_q),
      .y_o     (d_main)
  );

  ith_hdwt_step #(
      .C97(Delta),
      .C53(0)
  ) u_delta_tail (
      .clk_i   (clk_i),
      .filter_i(de_f_q),
      .a_i     (dt_a_q),
      .b_i     (dt_b_q),
      .t_i     (dt_t_q),
      .y_o     (d_tail)
  );

  logic [WordW-1:0] g_new_q[TD-TG], g_tail_q[TD-TG];
  always_ff @(posedge clk_i) begin
    g_new_q[0]  <= g_new;
    g_tail_q[0] <= g_tail;
    for (int i = 1; i < int'(TD - TG); i++) begin
      g_new_q[i]  <= g_new_q[i-1];
      g_tail_q[i] <= g_tail_q[i-1];
    end
  end

  // scaling
  logic [3:0][WordW-1:0] scale_in, scale_out;
  assign scale_in[0] = d_main;
  assign scale_in[1] = g_new_q[TD-TG-1];
  assign scale_in[2] = d_tail;
  assign scale_in[3] = g_tail_q[TD-TG-1];

  for (genvar i = 0; i < 4; i++) begin : g_scale
    ith_hdwt_step #(
        .C97 ((i % 2 == 0) ? ZetaL : ZetaH),
        .C53 (0),
        .UseB(1'b0),
        .UseT(1'b0)
    ) u_scale (
        .clk_i   (clk_i),
        .filter_i(ctl_q[TD].filter),
        .a_i     (scale_in[i]),
        .b_i     ('0),
        .t_i     ('0),
        .y_o     (scale_out[i])
    );
  end

  assign s_lo = scale_out[0];
  assign s_hi = scale_out[1];
  assign s_lo_tail = scale_out[2];
  assign s_hi_tail = scale_out[3];

  // 5/3 and raw results wait for the 9/7 ones
  logic [WordW-1:0] raw_q[TB-TX];
  logic [WordW-1:0] lo53_q[TOut-TB], hi53_q[TOut-TB];

  always_ff @(posedge clk_i) begin
    raw_q[0] <= x_q;
    for (int i = 1; i < int'(TB - TX); i++) raw_q[i] <= raw_q[i-1];
    lo53_q[0] <= (ctl_q[TB].op == LIFT_RAW) ? raw_q[TB-TX-1] : b_new;
    hi53_q[0] <= a_new_q[TB-TA-1];
    for (int i = 1; i < int'(TOut - TB); i++) begin
      lo53_q[i] <= lo53_q[i-1];
      hi53_q[i] <= hi53_q[i-1];
    end
  end

  logic pass;
  assign pass = (ctl_q[TOut].op == LIFT_RAW) || (ctl_q[TOut].filter == FILTER_53);
  assign lo_o = pass ? lo53_q[TOut-TB-1] : s_lo;
  assign hi_o = pass ? hi53_q[TOut-TB-1] : s_hi;
  assign lo_tail_o = s_lo_tail;
  assign hi_tail_o = s_hi_tail;

  `ITH_ASSERT_KNOWN(valid_known, valid_i)
  `ITH_ASSERT(op_legal,
              valid_i |-> in_i.op inside {LIFT_FIRST, LIFT_ODD, LIFT_EVEN, LIFT_LAST, LIFT_RAW})
  `ITH_ASSERT(first_second_exclusive, valid_i |-> !(in_i.first && in_i.second))

endmodule
