// Types shared by the line engine of ith_hdwt and its drain

package ith_hdwt_pkg;

  import ith_pkg::*;

  // Buffer entries of one context. A context has at most one row open per
  // band block (32), so a ring of 33 or more cannot deadlock, and the rest of
  // the ring holds finished rows while they drain. An entry takes two words
  // of each of the 32 word banks.
  localparam int unsigned LineRing = 96;
  localparam int unsigned LineEntryW = $clog2(LineRing) + CtxW;

  // A finished segment buffer row, or the end of a segment
  typedef struct packed {
    logic                  marker;
    logic [CtxW-1:0]       ctx;
    logic [SlotW-1:0]      slot;
    logic [LineW-1:0]      line;
    logic [BandBlkW-1:0]   bb;
    logic [ColBlkW-1:0]    gc;
    logic [LineEntryW-1:0] entry;   // buffer entry {ring index, context}
  } line_unit_t;

endpackage
