// Types shared by the line engine of ith_hdwt and its drain

package ith_hdwt_pkg;

  import ith_pkg::*;

  // Buffer entries of one context and front. A front has at most one unit open
  // per band block (32), so a ring of 33 or more cannot deadlock. The rest of
  // the ring holds finished units while they drain. With 48 the hdwt bench
  // keeps two coefficients a clock at NB = 256, where 40 lost about 1%.
  localparam int unsigned LineRing = 48;
  localparam int unsigned LineEntryW = $clog2(LineRing) + CtxW;

  // A finished segment buffer unit, or the end of a segment
  typedef struct packed {
    logic                  marker;
    logic [CtxW-1:0]       ctx;
    logic [SlotW-1:0]      slot;
    logic [LineW-1:0]      line;
    logic [BandBlkW-1:0]   bb;
    logic [ColBlkW-1:0]    cb;
    logic [LineEntryW-1:0] entry;      // buffer entry {slot, context} of its front
    logic                  low_half;   // columns 0 to 3 only
    logic                  high_half;  // columns 4 to 7 only
  } line_unit_t;

endpackage
