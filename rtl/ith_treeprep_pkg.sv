// Treeprep job slots and band tags

package ith_treeprep_pkg;
  import ith_pkg::*;

  localparam int unsigned JobSlots = 8;
  localparam int unsigned JobPtrW = $clog2(JobSlots);
  localparam int unsigned MaxSpecChildren = 3;
  localparam int unsigned ChildCntW = 2;

  typedef logic [BandCntW-1:0] band_count_t;

  // band layout of a group, band b: 0 is the low band, b = j is H(ls + 1 - j)
  typedef struct packed {
    logic [MaxLs:0][BandCntW-1:0] size;
    logic [MaxLs:0][BandCntW-1:0] base;
    logic [OffsetW-1:0]           offset;
  } job_layout_t;

  // one band read, carried from its request to the output buffer
  typedef struct packed {
    logic [JobPtrW-1:0]                    job;
    logic [LaneW-1:0]                      lane;
    filter_e                               filter;
    logic [LxyW-1:0]                       lxy;
    logic [BandW-1:0]                      band;
    logic [ChildCntW-1:0]                  child_count;
    logic [MaxSpecChildren-1:0][BandW-1:0] child_band;
  } band_tag_t;

endpackage
