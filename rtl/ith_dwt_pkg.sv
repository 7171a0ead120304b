// Types and constants shared by the spatial transform units (ith_hdwt, ith_vdwt)

package ith_dwt_pkg;

  import ith_pkg::*;

  // 9/7 lifting factors with 16 fraction bits. The 5/3 predict and update are
  // the same rounded step with -32768 and 16384.
  localparam int Alpha = -103949;
  localparam int Beta = -3472;
  localparam int Gamma = 57862;
  localparam int Delta = 29066;
  localparam int ZetaL = 75340;
  localparam int ZetaH = 57007;
  localparam int Predict53 = -32768;
  localparam int Update53 = 16384;

  // ith_hdwt_step stages, and clocks from a lane's input to its results
  localparam int unsigned StepLatency = 5;
  localparam int unsigned LiftLatency = 5 * StepLatency + 5;

  // What one sample does to the lifting state of its signal
  typedef enum logic [2:0] {
    LIFT_FIRST = 3'd0,  // position 0: keep as the previous even sample
    LIFT_ODD   = 3'd1,  // odd position before the last: keep as the previous odd sample
    LIFT_EVEN  = 3'd2,  // even position 2j, j >= 1: emit pair j - 1 (5/3) or j - 2 (9/7)
    LIFT_LAST  = 3'd3,  // last (odd) position: emit every remaining pair
    LIFT_RAW   = 3'd4   // no lifting, the sample passes through
  } lift_op_e;

  // One lifting operation for a lane
  typedef struct packed {
    lift_op_e         op;
    filter_e          filter;
    logic             first;   // j = 1: the left neighbour reflects
    logic             second;  // j = 2: the left neighbour of the last step reflects
    logic [WordW-1:0] x;
  } lift_in_t;

  // Strip engine channel beat: two coefficients of one LL row (LL1 or LL2 into
  // ith_hdwt) or of one horizontally transformed row (H2 or H3 out of ith_hdwt)
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    filter_e          filter;
    logic [LineW-1:0] row;
    logic [ColW-1:0]  col;
    logic [2:0]       band;
    logic [WordW-1:0] coef1;
    logic [WordW-1:0] coef0;
  } strip_beat_t;

  // A segment buffer read burst of ith_vdwt: the strip and the coded row of its
  // first beat
  typedef struct packed {
    logic [CtxW-1:0]  job;
    logic [7:0]       gc;
    logic [LineW-1:0] row;
    logic [2:0]       beats_m1;
  } vdwt_tag_t;

endpackage
