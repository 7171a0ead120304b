// Shared parameters, types and unit interface records of Ithaca-HSIC.

// Sizes of the product. A reduced build for gate-level simulation overrides
// them with -D defines, and every width below is derived from them.
`ifndef ITH_NUM_PORTS
`define ITH_NUM_PORTS 4
`endif
`ifndef ITH_NUM_LANES
`define ITH_NUM_LANES 8
`endif
`ifndef ITH_MAX_WIDTH
`define ITH_MAX_WIDTH 2048
`endif
`ifndef ITH_MAX_BANDS
`define ITH_MAX_BANDS 256
`endif

package ith_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned MaxCtx = 8;
  localparam int unsigned CtxW = 3;
  localparam int unsigned NumLanes = `ITH_NUM_LANES;
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned NumPorts = `ITH_NUM_PORTS;

  localparam int unsigned SampleW = 16;
  localparam int unsigned WordW = 32;
  localparam int unsigned FracW = 5;
  localparam int unsigned SampleOffset = 32768;

  localparam int unsigned MaxWidth = `ITH_MAX_WIDTH;
  localparam int unsigned ColW = $clog2(MaxWidth);
  localparam int unsigned ColBlkW = ColW - 3;
  localparam int unsigned MaxBands = `ITH_MAX_BANDS;
  localparam int unsigned BandW = $clog2(MaxBands);
  localparam int unsigned BandCntW = $clog2(MaxBands + 1);
  localparam int unsigned BandBlkW = BandW - 3;
  localparam int unsigned SegLines = 64;
  localparam int unsigned LineW = 6;
  localparam int unsigned LineCntW = 7;
  localparam int unsigned MaxLs = 5;
  localparam int unsigned LsW = 3;
  localparam int unsigned MaxLxy = 3;
  localparam int unsigned LxyW = 2;

  localparam int unsigned MaxGroups = MaxWidth / 8 * (SegLines / 8);
  localparam int unsigned GroupW = $clog2(MaxGroups);
  localparam int unsigned GroupCoefs = 64 * MaxBands;
  localparam int unsigned GaddrW = $clog2(GroupCoefs);
  localparam int unsigned MagW = 26;
  localparam int unsigned NbitsW = 5;
  localparam int unsigned MaxClasses = 24;
  localparam int unsigned ClassW = 5;
  localparam int unsigned BitplaneW = 5;
  localparam logic [BitplaneW-1:0] TopEmpty = 5'd31;
  localparam int unsigned MqCtxNum = 19;
  localparam int unsigned MqCtxW = 5;
  localparam int unsigned MaxBitplanes = 26;
  localparam int unsigned MaxChunks = MaxBitplanes * MaxClasses;
  localparam int unsigned ChunkW = 10;
  localparam logic [ChunkW-1:0] ChunkNone = '1;
  localparam int unsigned CwLenW = 20;
  localparam int unsigned BinCapW = 12;
  localparam int unsigned BinCountW = 24;
  localparam int unsigned RateW = 32;
  localparam int unsigned DistW = 64;
  localparam int unsigned SlopeBins = 512;
  localparam int unsigned SlopeW = 9;
  localparam int unsigned SlopeOffset = 64;
  localparam int unsigned MaxLayers = 4;
  localparam int unsigned LayerW = 2;

  localparam int unsigned SegNumW = 32;
  localparam int unsigned EpochW = 4;
  localparam int unsigned SlotW = 1;
  localparam int unsigned CountW = 32;
  localparam int unsigned CycleW = 24;

  localparam int unsigned HeaderBytes = 32;
  localparam int unsigned StubBytes = 8;
  localparam logic [15:0] PacketSync = 16'h4849;

  // AXI
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned BeatsW = 3;
  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned OffsetW = 32;
  localparam int unsigned LiteAddrW = 16;
  localparam int unsigned LiteDataW = 32;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------

  typedef enum logic {
    FILTER_53 = 1'b0,
    FILTER_97 = 1'b1
  } filter_e;

  typedef enum logic {
    ORDER_BIP = 1'b0,
    ORDER_BIL = 1'b1
  } order_e;

  typedef enum logic {
    PROG_RES  = 1'b0,
    PROG_QUAL = 1'b1
  } prog_e;

  typedef enum logic [1:0] {
    CTX_DISABLED = 2'd0,
    CTX_RUNNING  = 2'd1,
    CTX_DRAINING = 2'd2,
    CTX_HALTED   = 2'd3
  } ctx_state_e;

  typedef enum logic [2:0] {
    STORE_SEGBUF = 3'd0,
    STORE_COEF   = 3'd1,
    STORE_CODED  = 3'd2,
    STORE_RDTAB  = 3'd3,
    STORE_RING   = 3'd4,
    STORE_STAGE  = 3'd5,
    STORE_INPUT  = 3'd6,
    STORE_QUEUE  = 3'd7
  } store_e;

  // memory clients, read side
  typedef enum logic [2:0] {
    RC_VDWT     = 3'd0,
    RC_TREEPREP = 3'd1,
    RC_RDA      = 3'd2,
    RC_PACK     = 3'd3,
    RC_STAGE    = 3'd4,
    RC_JOBQ     = 3'd5
  } rd_client_e;
  localparam int unsigned NumRdClients = 6;

  // memory clients, write side
  typedef enum logic [2:0] {
    WC_HDWT  = 3'd0,
    WC_VDWT  = 3'd1,
    WC_LANES = 3'd2,
    WC_RDA   = 3'd3,
    WC_PACK  = 3'd4,
    WC_STAGE = 3'd5,
    WC_JOBQ  = 3'd6
  } wr_client_e;
  localparam int unsigned NumWrClients = 7;

  // AXI ID of each client
  localparam logic [AxiIdW-1:0] RdClientId[NumRdClients] = '{6'd1, 6'd3, 6'd5, 6'd6, 6'd8, 6'd9};
  localparam logic [AxiIdW-1:0] WrClientId[NumWrClients] = '{
      6'd0,
      6'd2,
      6'd4,
      6'd5,
      6'd7,
      6'd8,
      6'd9
  };

  typedef enum logic [3:0] {
    ERR_NONE             = 4'd0,
    ERR_OVERRUN          = 4'd1,
    ERR_DROPOUT          = 4'd2,
    ERR_FIREWALL         = 4'd3,
    ERR_AXI_RESPONSE     = 4'd4,
    ERR_CONFIG_INVALID   = 4'd5,
    ERR_BUDGET_STUB      = 4'd6,
    ERR_PACKET_TOO_LARGE = 4'd7,
    ERR_CODED_AREA_FULL  = 4'd8,
    ERR_RESET_DRAIN      = 4'd9,
    ERR_BAD_DESCRIPTOR   = 4'd10,
    ERR_PACKET_DROPPED   = 4'd11
  } err_code_e;

  // detail of an OVERRUN entry for a segment dropped whole
  localparam logic [31:0] OverrunDroppedWhole = 32'h8000_0000;

  typedef enum logic [1:0] {
    MQ_START = 2'd0,
    MQ_BIN   = 2'd1,
    MQ_CUT   = 2'd2,
    MQ_FLUSH = 2'd3
  } mq_op_e;

  // ---------------------------------------------------------------------------
  // Configuration records
  // ---------------------------------------------------------------------------

  // latched at context enable
  typedef struct packed {
    logic [7:0]      w8_m1;
    logic [7:0]      nb_m1;
    logic [LsW-1:0]  ls;
    logic [LxyW-1:0] lxy;
    order_e          order;
    prog_e           prog;
  } geom_t;

  // committed per-segment set, latched at each segment's first beat
  typedef struct packed {
    filter_e            filter;
    logic               lossless;
    logic [LayerW-1:0]  layers_m1;
    logic               roi_en;
    logic [31:0]        budget;
    logic [BinCapW-1:0] bin_cap;
    logic [7:0]         roi_gc0;
    logic [7:0]         roi_gc1;
    logic [2:0]         roi_gr0;
    logic [2:0]         roi_gr1;
    logic [SampleW-1:0] sat_level;
    logic [BandW-1:0]   stuck_band;
  } segcfg_t;

  // work region layout, computed at enable (byte offsets from the region base)
  typedef struct packed {
    logic [OffsetW-1:0] segbuf_base;
    logic [OffsetW-1:0] segbuf_slot;
    logic [OffsetW-1:0] coef_base;
    logic [OffsetW-1:0] coef_slot;
    logic [OffsetW-1:0] coded_base;
    logic [OffsetW-1:0] coded_slot;
    logic [OffsetW-1:0] rdtab_base;
    logic [OffsetW-1:0] rdtab_slot;
    logic [OffsetW-1:0] needed;
  } layout_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] work_base;
    logic [OffsetW-1:0]  work_size;
    logic [AxiAddrW-1:0] ring_base;
    logic [OffsetW-1:0]  ring_size;
  } region_t;

  // packet header flags byte
  typedef struct packed {
    logic truncated;
    logic short_line;
    logic error;
    logic stub;
    logic reset;
    logic dropout;
    logic overrun;
    logic partial;
  } seg_flags_t;

  // ---------------------------------------------------------------------------
  // Sample and coefficient streams
  // ---------------------------------------------------------------------------

  // ingest to specdwt: BIP samples of one context, never spanning two pixels.
  // A beat with seg_end set carries no samples and ends the segment in flight.
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic [SlotW-1:0]   slot;
    filter_e            filter;
    logic               seg_end;
    logic [LineW-1:0]   line;
    logic [ColW-1:0]    col;
    logic [BandW-1:0]   band;
    logic               two;
    logic               pix_last;
    logic [SampleW-1:0] smp1;
    logic [SampleW-1:0] smp0;
  } smp_beat_t;

  // specdwt to hdwt: one pixel's spectral coefficients in index order
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [SlotW-1:0] slot;
    filter_e          filter;
    logic             seg_end;
    logic [LineW-1:0] line;
    logic [ColW-1:0]  col;
    logic [BandW-1:0] band;
    logic             two;
    logic             pix_last;
    logic [WordW-1:0] coef1;
    logic [WordW-1:0] coef0;
  } coef_beat_t;

  // ---------------------------------------------------------------------------
  // Segment lifecycle (ingest, hdwt, vdwt, sched)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic [SlotW-1:0]   slot;
    logic [SegNumW-1:0] seg_num;
    segcfg_t            cfg;
  } seg_open_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [SlotW-1:0]    slot;
    logic [LineCntW-1:0] lines;
    seg_flags_t          flags;
    logic [CountW-1:0]   sat_count;
    logic [15:0]         stuck_count;
  } seg_close_t;

  // hdwt: every write of the segment has its B response
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [SlotW-1:0] slot;
  } seg_flushed_t;

  // one band block of one segment for vdwt
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [EpochW-1:0]   epoch;
    logic [SlotW-1:0]    seg_slot;
    logic [SlotW-1:0]    coef_slot;
    logic [BandBlkW-1:0] band_blk;
    logic                last_blk;
    logic [LineCntW-1:0] lines;
    filter_e             filter;
    geom_t               geom;
  } vdwt_job_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [EpochW-1:0]   epoch;
    logic [SlotW-1:0]    coef_slot;
    logic [BandBlkW-1:0] band_blk;
    logic                last_blk;
  } vdwt_done_t;

  // ---------------------------------------------------------------------------
  // Lane jobs (sched, treeprep, bpc)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [EpochW-1:0]    epoch;
    logic [SlotW-1:0]     slot;
    logic [GroupW-1:0]    group;
    logic [3:0]           rows;
    logic [BinCountW-1:0] bin_cap;
    logic                 lossless;
    filter_e              filter;
    logic [7:0]           nb_m1;
    logic [LsW-1:0]       ls;
    logic [LxyW-1:0]      lxy;
    prog_e                prog;
    logic [LayerW-1:0]    layers_m1;
    logic [LaneW-1:0]     lane;
  } lane_job_t;

  // treeprep to a lane's idle bank, one node
  typedef struct packed {
    logic [GaddrW-1:0] addr;
    logic              sign;
    logic [MagW-1:0]   mag;
    logic [NbitsW-1:0] dnb;
    logic [NbitsW-1:0] gnb;
  } node_t;

  typedef struct packed {
    lane_job_t            job;
    logic [BitplaneW-1:0] top;
  } bank_ready_t;

  typedef struct packed {
    logic [LaneW-1:0]  lane;
    logic [CtxW-1:0]   ctx;
    logic [EpochW-1:0] epoch;
    logic [SlotW-1:0]  slot;
    logic [GroupW-1:0] group;
    logic [CycleW-1:0] cycles;
    logic              area_full;
  } lane_done_t;

  // ---------------------------------------------------------------------------
  // Arithmetic coder (bpc to mqc, one per lane)
  // ---------------------------------------------------------------------------

  typedef struct packed {
    mq_op_e            op;
    logic [ClassW-1:0] cw;
    logic [MqCtxW-1:0] cx;
    logic              bin;
    logic [ChunkW-1:0] chunk;
  } mq_op_t;

  typedef struct packed {
    logic [ClassW-1:0] cw;
    logic [CwLenW-1:0] pos;
    logic [7:0]        data;
  } mq_byte_t;

  typedef struct packed {
    logic [ClassW-1:0] cw;
    logic [ChunkW-1:0] chunk;
    logic [CwLenW-1:0] len;
  } mq_len_t;

  // ---------------------------------------------------------------------------
  // Rate allocation and packing
  // ---------------------------------------------------------------------------

  // one cutoff of a group, in chunk order; an all-zero group sends one record
  // with empty set
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [EpochW-1:0]    epoch;
    logic [SlotW-1:0]     slot;
    logic [GroupW-1:0]    group;
    logic [BitplaneW-1:0] top;
    logic                 empty;
    logic [ChunkW-1:0]    chunk;
    logic [RateW-1:0]     rate;
    logic [DistW-1:0]     distortion;
    logic                 last;
  } cutoff_t;

  // rda to pack: one record per group in index order
  typedef struct packed {
    logic [CtxW-1:0]                  ctx;
    logic [SlotW-1:0]                 slot;
    logic [GroupW-1:0]                group;
    logic [BitplaneW-1:0]             top;
    logic [MaxLayers-1:0][ChunkW-1:0] layer_cut;
    // budget below the fixed bits, the same in every record of a segment
    logic                             stub;
    logic                             last;
  } alloc_t;

  // sched to rda: a segment to allocate once its last group has reported
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    logic [EpochW-1:0]  epoch;
    logic [SlotW-1:0]   slot;
    logic [SegNumW-1:0] seg_num;
    logic [GroupW:0]    groups;
    geom_t              geom;
    segcfg_t            cfg;
  } rda_job_t;

  // sched to pack: one packet
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [EpochW-1:0]   epoch;
    logic [SlotW-1:0]    slot;
    logic [SegNumW-1:0]  seg_num;
    logic [LineCntW-1:0] lines;
    seg_flags_t          flags;
    logic [CountW-1:0]   sat_count;
    logic [15:0]         stuck_count;
    geom_t               geom;
    segcfg_t             cfg;
  } pack_job_t;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [SlotW-1:0] slot;
    logic [31:0]      bytes;
    logic             stub;
    // rda's budget stub, also when it did not fit the job buffer
    logic             budget_stub;
    seg_flags_t       flags;
    logic             written;
    // a write burst of the packet was answered with an error
    logic             refused;
  } pack_done_t;

  // ---------------------------------------------------------------------------
  // Memory clients
  // ---------------------------------------------------------------------------

  // A request names a store slot and a byte offset inside it. The client
  // raises a read only when it can take the whole burst without stalling.
  typedef struct packed {
    logic [CtxW-1:0]    ctx;
    store_e             store;
    logic [SlotW-1:0]   slot;
    logic [OffsetW-1:0] offset;
    logic [BeatsW-1:0]  beats_m1;
  } mem_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } mem_wdata_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
    logic                err;
  } mem_rdata_t;

  // Bursts of one context answered with an error in one clock, by the store
  // slot they addressed: the segment-buffer slot, the coding slot (coefficient
  // store, coded store and RD table) and any staging burst.
  typedef struct packed {
    logic                  stage;
    logic [(1<<SlotW)-1:0] code;
    logic [(1<<SlotW)-1:0] segbuf;
  } err_mark_t;

  function automatic err_mark_t store_mark(input store_e store, input logic [SlotW-1:0] slot);
    err_mark_t mark;
    mark = '0;
    case (store)
      STORE_SEGBUF: mark.segbuf[slot] = 1'b1;
      STORE_COEF, STORE_CODED, STORE_RDTAB: mark.code[slot] = 1'b1;
      STORE_STAGE: mark.stage = 1'b1;
      default: mark = '0;
    endcase
    return mark;
  endfunction

  // ---------------------------------------------------------------------------
  // Errors and events
  // ---------------------------------------------------------------------------

  typedef struct packed {
    err_code_e       code;
    logic [CtxW-1:0] ctx;
    logic [23:0]     seg_num;
    logic [31:0]     detail;
  } err_evt_t;

  // per-context counter increments from ingest, and the open of a segment
  // that latched the committed set
  typedef struct packed {
    logic cfg_latch;
    logic segment;
    logic overrun_beat;
    logic short_line;
    logic dropout;
  } ingest_evt_t;

  // ---------------------------------------------------------------------------
  // Archive job queues
  // ---------------------------------------------------------------------------

  localparam int unsigned QueueIdxW = 16;
  localparam int unsigned DescBytes = 64;

  typedef enum logic [7:0] {
    JOB_DONE      = 8'd0,
    JOB_REFUSED   = 8'd1,
    JOB_ABORTED   = 8'd2,
    JOB_TRUNCATED = 8'd3,
    JOB_ERROR     = 8'd4
  } job_status_e;

  // queue registers and windows, latched at enable
  typedef struct packed {
    logic [AxiAddrW-1:0]  queue_base;
    logic [QueueIdxW-1:0] entries;
    logic [AxiAddrW-1:0]  in_base;
    logic [OffsetW-1:0]   in_size;
  } queue_cfg_t;

  // queue state shown in the queue registers
  typedef struct packed {
    logic [QueueIdxW-1:0] head;
    logic                 busy;
    logic                 waiting;
    logic                 aborting;
    job_status_e          last_status;
    logic [CountW-1:0]    jobs;
    logic [CountW-1:0]    skipped;
  } queue_status_t;

  // a checked descriptor's settings, handed over at job start
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    geom_t               geom;
    segcfg_t             cfg;
    logic [AxiAddrW-1:0] out_base;
    logic [OffsetW-1:0]  out_size;
  } job_start_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Lines a BIL staging slot holds, as a power of two: 512 / P clamped to 1..16,
  // where P is W times NB with both rounded down to powers of two.
  localparam int unsigned StageLinesLgW = 3;
  localparam int unsigned StageLinesLgMax = 4;

  function automatic logic [StageLinesLgW-1:0] stage_lines_lg(input logic [7:0] w8_m1,
                                                              input logic [7:0] nb_m1);
    logic [8:0] w8, nb;
    logic [3:0] lg_w8, lg_nb;
    logic [4:0] lg_p;
    w8 = {1'b0, w8_m1} + 9'd1;
    nb = {1'b0, nb_m1} + 9'd1;
    lg_w8 = '0;
    lg_nb = '0;
    for (int i = 1; i < 9; i++) begin
      if (w8[i]) lg_w8 = 4'(i);
      if (nb[i]) lg_nb = 4'(i);
    end
    // log2 P = 3 + floor(log2 W8) + floor(log2 NB)
    lg_p = 5'd3 + 5'(lg_w8) + 5'(lg_nb);
    if (lg_p >= 5'd9) begin
      stage_lines_lg = '0;
    end else if (lg_p <= 5'(9 - StageLinesLgMax)) begin
      stage_lines_lg = StageLinesLgW'(StageLinesLgMax);
    end else begin
      stage_lines_lg = StageLinesLgW'(5'd9 - lg_p);
    end
  endfunction

  // Bands a segment buffer row keeps, as log2: NB rounded up to a power of two
  // below 8, else 8
  function automatic logic [1:0] row_bands_lg(input logic [7:0] nb_m1);
    if (nb_m1 == 8'd0) return 2'd0;
    if (nb_m1 == 8'd1) return 2'd1;
    if (nb_m1 <= 8'd3) return 2'd2;
    return 2'd3;
  endfunction

  // number of significant bits: 0 for 0, floor(log2 x) + 1 otherwise
  function automatic logic [NbitsW-1:0] nbits(input logic [MagW-1:0] x);
    nbits = '0;
    for (int i = 0; i < MagW; i++) begin
      if (x[i]) nbits = NbitsW'(i + 1);
    end
  endfunction

endpackage
