// Types shared by the ingest port front ends and the merge engine

package ith_ingest_pkg;

  import ith_pkg::*;

  // Input FIFO sizing: two column blocks at the largest band count, plus slack
  localparam int unsigned ColBlkPixels = 8;
  localparam int unsigned InFifoDepth = 2 * ColBlkPixels * MaxBands / 2 + 64;
  localparam int unsigned InFifoCntW = $clog2(InFifoDepth + 3);
  localparam int unsigned SegQueueDepth = 4;
  localparam int unsigned CloseQueueDepth = 4;
  localparam int unsigned CloseCntW = $clog2(CloseQueueDepth + 1);
  localparam int unsigned ErrQueueDepth = 4;

  // output units: a column block or a segment end marker
  localparam int unsigned UnitIncW = 9;
  localparam int unsigned UnitCntW = 20;

  // One input FIFO entry. pre_fill and pre_close act before the data word:
  // pre_fill completes the current line with fill samples, pre_close ends the
  // segment (completing its current line first). An entry without data carries
  // only one of the two.
  typedef struct packed {
    logic             has_data;
    logic             pre_fill;
    logic             pre_close;
    logic [WordW-1:0] data;
  } in_entry_t;

  // per-segment record for the merge engine
  typedef struct packed {
    logic [SlotW-1:0] slot;
    filter_e          filter;
    logic [7:0]       w8_m1;
    logic [7:0]       nb_m1;
  } seg_info_t;

  localparam logic [SampleW-1:0] FillSample = 16'h8000;

  // stuck column RAM, even and odd columns in two banks
  localparam int unsigned StuckDepth = MaxWidth / 2;
  localparam int unsigned StuckAddrW = $clog2(StuckDepth);
  localparam int unsigned StuckCntW = 16;

  // framing to statistics: count updates and the close record of one beat
  typedef struct packed {
    logic                pre_commit;
    logic                pre_close;
    logic                seg_start;
    logic                line_end;
    logic                post_close;
    logic [LineCntW-1:0] lines;
    seg_flags_t          flags;
    logic [SlotW-1:0]    slot;
  } stat_ctl_t;

  typedef struct packed {
    logic [1:0]                 valid;
    logic [1:0][StuckAddrW-1:0] addr;
    logic [1:0][SampleW-1:0]    value;
    logic [LineW-1:0]           line;
  } stat_stuck_t;

  typedef struct packed {
    logic               beat;
    logic [SampleW-1:0] smp1;
    logic [SampleW-1:0] smp0;
    logic [SampleW-1:0] sat_level;
    stat_stuck_t        stuck;
    stat_ctl_t          ctl;
  } stat_op_t;

  // BIL staging: lines in a ring of line positions, two slots of up to 16 lines
  // each, in 16-pixel tiles; read back a tile at a time into a ring of beats,
  // then sent on in BIP order through a FIFO per context that holds at least
  // one column block
  localparam int unsigned StageRingBeats = 512;
  localparam int unsigned StagePtrW = $clog2(StageRingBeats) + 1;
  localparam int unsigned StageWriteDepth = 4;
  localparam int unsigned StageTrackDepth = 64;
  localparam int unsigned StageLineDepth = 16;
  localparam int unsigned StageJobDepth = 16;
  localparam int unsigned StageMaxLines = 2 << StageLinesLgMax;
  localparam int unsigned StageInUseW = $clog2(StageMaxLines + 1);
  localparam int unsigned StageIndexW = StageLinesLgMax;
  // line start in a slot, in 256-byte units
  localparam int unsigned StageBaseW = $clog2((1 << StageLinesLgMax) * ((MaxBands + 7) / 8));
  localparam int unsigned BilFifoDepth = ColBlkPixels * MaxBands / 2 + 32;
  localparam int unsigned BilFifoCntW = $clog2(BilFifoDepth + 3);

  // a staged line handed from the staging writer to the reader; a record
  // without a line carries only the close of the segment
  typedef struct packed {
    logic                  line;
    logic [SlotW-1:0]      slot;
    logic [StageBaseW-1:0] base;
    logic                  stopped;
    logic [BandW-1:0]      stop_band;
    logic [ColW-1:0]       stop_col;
    logic                  close;
  } stage_line_t;

endpackage
