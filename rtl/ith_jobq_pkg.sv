// Types of the archive job queues

package ith_jobq_pkg;

  import ith_pkg::*;

  // 256-bit words held per context between the memory and its ingest port
  localparam int unsigned StreamDepth = 16;
  localparam int unsigned HeldW = $clog2(StreamDepth + 1);
  // beats of one line, W * NB / 2, up to 2048 * 256 / 2
  localparam int unsigned LineBeatW = 19;
  localparam int unsigned LinesW = 16;
  // 32-byte words of a cube, up to 2^36 bytes
  localparam int unsigned CubeWordW = 31;
  // segments of a job, up to ceil(65535 / 64)
  localparam int unsigned JobSegW = 11;
  localparam int unsigned TagDepth = 32;
  localparam int unsigned SettleW = 6;

  // failed checks, word 13 of a completion record
  localparam int unsigned CheckLines = 0;
  localparam int unsigned CheckLevels = 1;
  localparam int unsigned CheckBudget = 2;
  localparam int unsigned CheckReserved = 3;
  localparam int unsigned CheckSource = 4;
  localparam int unsigned CheckBuffer = 5;
  localparam int unsigned CheckWork = 6;
  localparam int unsigned CheckRead = 7;
  localparam int unsigned NumChecks = 8;

  // what the memory source needs of a job
  typedef struct packed {
    logic [OffsetW-1:0]   offset;
    logic [LinesW-1:0]    lines;
    logic [LineBeatW-1:0] line_beats;
    logic [CubeWordW-1:0] words;
  } stream_t;

  // a fetched and checked descriptor
  typedef struct packed {
    logic [QueueIdxW-1:0] index;
    logic [NumChecks-1:0] failed;
    geom_t                geom;
    segcfg_t              cfg;
    logic [AxiAddrW-1:0]  out_base;
    logic [OffsetW-1:0]   out_size;
    logic [31:0]          tag;
    logic [JobSegW-1:0]   segments;
    stream_t              stream;
  } desc_t;

  // one completion record to write
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [QueueIdxW-1:0] index;
    job_status_e          status;
    err_code_e            error;
    logic [31:0]          bytes;
    logic [31:0]          packets;
    seg_flags_t           flags;
    logic [31:0]          tag;
    logic [NumChecks-1:0] failed;
  } record_t;

  // a read burst of the queues' client, in issue order
  typedef struct packed {
    logic              desc;
    logic [CtxW-1:0]   ctx;
    logic [BeatsW-1:0] beats_m1;
  } read_tag_t;

endpackage
