// Segment records shared by the scheduler stages.

package ith_sched_pkg;
  import ith_pkg::*;

  // four segment records a context, used in turn
  localparam int unsigned Records = 4;
  localparam int unsigned RecW = 2;

  // bin cap of a full group row before its scaling by rows
  localparam int unsigned CapBaseW = BinCapW + BandCntW + 3;

  typedef enum logic [3:0] {
    SEG_FREE,
    SEG_RECV,        // ingest is receiving it
    SEG_CLOSED,      // framed, hdwt writes still in flight
    SEG_FLUSHED,     // in the segment buffer, waiting for a coding slot
    SEG_XFORM,       // vdwt band blocks
    SEG_XFORMED,     // coefficient store complete, waiting for the lanes
    SEG_CODE,        // groups being dispatched
    SEG_CODE_WAIT,   // every group dispatched, lanes still coding
    SEG_ALLOC,       // every group coded, rda allocating
    SEG_PACK_READY,  // waiting for pack
    SEG_PACKING
  } seg_stage_e;

  typedef struct packed {
    seg_stage_e          stage;
    logic [SegNumW-1:0]  seg_num;
    segcfg_t             cfg;
    logic [SlotW-1:0]    buf_slot;
    logic [SlotW-1:0]    code_slot;
    logic                has_code_slot;
    logic                allocated;
    logic [LineCntW-1:0] lines;
    seg_flags_t          flags;
    logic [CountW-1:0]   sat_count;
    logic [15:0]         stuck_count;
  } seg_rec_t;

endpackage
