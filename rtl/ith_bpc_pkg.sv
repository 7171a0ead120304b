// Lane-local types and position tables of the set-partitioning coder

package ith_bpc_pkg;

  import ith_pkg::*;

  localparam int unsigned NumBands = MaxLs + 1;
  localparam int unsigned KW = 8;
  localparam int unsigned PosW = 6;
  localparam int unsigned Positions = 64;
  localparam int unsigned SizeW = 9;
  localparam int unsigned QW = 2;
  localparam int unsigned BankHalfDepth = GroupCoefs / 2;
  localparam int unsigned UW = MagW - 1;
  localparam int unsigned AreaW = 17;
  localparam int unsigned ChunkMemDepth = 1024;
  // A codeword stops once its bytes plus those of a flush pass its area.
  // Within AreaMargin bytes of that point the lane sends one bin at a time and
  // reads the byte count after each, once the coder has been quiet for
  // SettleCycles. The margin covers two bytes for each bin the coder can hold.
  localparam int unsigned FlushBytes = 3;
  localparam int unsigned AreaMargin = 48;
  localparam int unsigned SettleCycles = 16;

  typedef logic [NumBands-1:0][SizeW-1:0] band_tab_t;

  // per-chunk tables of the current class: its band, the band before and the band after
  typedef struct packed {
    logic [BitplaneW-1:0] t;
    logic [QW-1:0]        q;
    logic [LsW-1:0]       s;
    logic [LsW-1:0]       ls;
    logic [LxyW-1:0]      lxy;
    logic [SizeW-1:0]     o_cur;
    logic [SizeW-1:0]     n_cur;
    logic [SizeW-1:0]     o_prev;
    logic [SizeW-1:0]     n_prev;
    logic [SizeW-1:0]     o_next;
    logic [SizeW-1:0]     n_next;
  } chunk_cfg_t;

  // one coefficient as stored in a bank half
  typedef struct packed {
    logic              sign;
    logic [MagW-1:0]   mag;
    logic [NbitsW-1:0] dnb;
    logic [NbitsW-1:0] gnb;
  } bank_word_t;

  // distortion kinds of a magnitude bin
  typedef enum logic [1:0] {
    DK_NONE = 2'd0,
    DK_SIG1 = 2'd1,
    DK_REF1 = 2'd2,
    DK_REF0 = 2'd3
  } dist_kind_e;

  // bin slots of one node, emitted lowest first
  typedef enum logic [1:0] {
    SLOT_MAG   = 2'd0,
    SLOT_SIGN  = 2'd1,
    SLOT_DESC  = 2'd2,
    SLOT_GRAND = 2'd3
  } bin_slot_e;

  // a visited node with its bins, ready for the emitter; cut marks the last
  // node of a chunk, and a node with cut and no bins stands for an empty chunk
  typedef struct packed {
    logic              cut;
    logic [QW-1:0]     q;
    logic [3:0]        pend;
    logic [3:0]        bits;
    logic [MqCtxW-1:0] mag_cx;
    dist_kind_e        kind;
    logic [UW-1:0]     u;
  } node_bins_t;

  // a group handed from the coder to the close stage after its flush op
  typedef struct packed {
    lane_job_t            job;
    logic [BitplaneW-1:0] top;
    logic                 empty;
    logic [ClassW-1:0]    num_classes;
    logic [ChunkW:0]      cuts;
    logic                 hollow;
    logic                 area_full;
    logic [CycleW-1:0]    cycles;
  } close_rec_t;

  // spatial class of local position p: 0 for LL, lxy + 1 - l for level l
  function automatic logic [QW-1:0] pos_class(input logic [PosW-1:0] p, input logic [LxyW-1:0] lxy);
    logic [2:0] y, x;
    logic [QW-1:0] q;
    y = p[5:3];
    x = p[2:0];
    q = '0;
    for (int lev = 1; lev <= 3; lev++) begin
      if ((lev <= int'(lxy)) && (int'(y) < (16 >> lev)) && (int'(x) < (16 >> lev)) &&
          !((int'(y) < (8 >> lev)) && (int'(x) < (8 >> lev)))) begin
        q = QW'(int'(lxy) + 1 - lev);
      end
    end
    return q;
  endfunction

  function automatic logic [Positions-1:0] pos_mask(input logic [LxyW-1:0] lxy,
                                                    input logic [QW-1:0] q);
    logic [Positions-1:0] m;
    for (int p = 0; p < Positions; p++) begin
      m[p] = (pos_class(PosW'(p), lxy) == q) && (q <= lxy);
    end
    return m;
  endfunction

  // spatial parent of a detail position of class q >= 1
  function automatic logic [PosW-1:0] spatial_parent(
      input logic [PosW-1:0] p, input logic [LxyW-1:0] lxy, input logic [QW-1:0] q);
    logic [2:0] y, x, keep;
    y = p[5:3];
    x = p[2:0];
    keep = 3'((8 >> lxy) - 1);
    if (q == QW'(1)) begin
      return {y & keep, x & keep};
    end
    return {1'b0, y[2:1], 1'b0, x[2:1]};
  endfunction

  // children of the class q - 1 positions flagged in parents, as class q positions
  function automatic logic [Positions-1:0] expand_spatial(
      input logic [Positions-1:0] parents, input logic [LxyW-1:0] lxy, input logic [QW-1:0] q);
    logic [Positions-1:0] m;
    logic [Positions-1:0] cls;
    cls = pos_mask(lxy, q);
    for (int p = 0; p < Positions; p++) begin
      m[p] = cls[p] && parents[spatial_parent(PosW'(p), lxy, q)];
    end
    return m;
  endfunction

  // positions of spatial class q, as a count of the form 1 or 3 times 4^j
  function automatic logic [PosW:0] pos_count(input logic [LxyW-1:0] lxy, input logic [QW-1:0] q);
    logic [PosW:0] base;
    base = (PosW + 1)'(64 >> (2 * lxy));
    if (q == '0) begin
      return base;
    end
    return (PosW + 1)'(3 * (int'(base) << (2 * (int'(q) - 1))));
  endfunction

  // ceil(log2(n)) for n >= 1
  function automatic logic [4:0] clog2_of(input logic [15:0] n);
    logic [15:0] v;
    logic [ 4:0] r;
    v = n - 16'd1;
    r = '0;
    for (int i = 0; i < 16; i++) begin
      if (v[i]) r = 5'(i + 1);
    end
    return r;
  endfunction

endpackage
