// Register map of the control and status block

package ith_csr_pkg;

  import ith_pkg::*;

  localparam int unsigned WordIdxW = 6;
  localparam int unsigned NumCtxWords = 28;

  // register words of one context
  typedef logic [NumCtxWords-1:0][LiteDataW-1:0] ctx_words_t;

  localparam logic [LiteDataW-1:0] IdValue = 32'h4948_5343;
  localparam logic [LiteDataW-1:0] VersionValue = 32'h0001_0000;
  localparam logic [LiteDataW-1:0] LineTimeoutReset = 32'h0010_0000;

  // global words
  localparam logic [WordIdxW-1:0] GlbId = 6'd0;
  localparam logic [WordIdxW-1:0] GlbVersion = 6'd1;
  localparam logic [WordIdxW-1:0] GlbConfig = 6'd2;
  localparam logic [WordIdxW-1:0] GlbCtrl = 6'd3;
  localparam logic [WordIdxW-1:0] GlbLineTimeout = 6'd4;
  localparam logic [WordIdxW-1:0] GlbIrqPending = 6'd5;
  localparam logic [WordIdxW-1:0] GlbIrqEnable = 6'd6;
  localparam logic [WordIdxW-1:0] GlbErrlogStatus = 6'd7;
  localparam logic [WordIdxW-1:0] GlbErrlogData0 = 6'd8;
  localparam logic [WordIdxW-1:0] GlbErrlogData1 = 6'd9;

  // context words
  localparam logic [WordIdxW-1:0] CtxCtrl = 6'd0;
  localparam logic [WordIdxW-1:0] CtxStatus = 6'd1;
  localparam logic [WordIdxW-1:0] CtxGeometry = 6'd2;
  localparam logic [WordIdxW-1:0] CtxWeight = 6'd3;
  localparam logic [WordIdxW-1:0] CtxWorkBaseLo = 6'd4;
  localparam logic [WordIdxW-1:0] CtxWorkBaseHi = 6'd5;
  localparam logic [WordIdxW-1:0] CtxWorkSize = 6'd6;
  localparam logic [WordIdxW-1:0] CtxRingBaseLo = 6'd7;
  localparam logic [WordIdxW-1:0] CtxRingBaseHi = 6'd8;
  localparam logic [WordIdxW-1:0] CtxRingSize = 6'd9;
  localparam logic [WordIdxW-1:0] CtxRingWrite = 6'd10;
  localparam logic [WordIdxW-1:0] CtxRingRead = 6'd11;
  localparam logic [WordIdxW-1:0] CtxSegMode = 6'd12;
  localparam logic [WordIdxW-1:0] CtxBudget = 6'd13;
  localparam logic [WordIdxW-1:0] CtxBinCap = 6'd14;
  localparam logic [WordIdxW-1:0] CtxRoiCols = 6'd15;
  localparam logic [WordIdxW-1:0] CtxRoiRows = 6'd16;
  localparam logic [WordIdxW-1:0] CtxSatLevel = 6'd17;
  localparam logic [WordIdxW-1:0] CtxStuckBand = 6'd18;
  localparam logic [WordIdxW-1:0] CtxCommit = 6'd19;
  localparam logic [WordIdxW-1:0] CtxSegments = 6'd20;
  localparam logic [WordIdxW-1:0] CtxPackets = 6'd21;
  localparam logic [WordIdxW-1:0] CtxOverrunBeats = 6'd22;
  localparam logic [WordIdxW-1:0] CtxShortLines = 6'd23;
  localparam logic [WordIdxW-1:0] CtxDropouts = 6'd24;
  localparam logic [WordIdxW-1:0] CtxErrors = 6'd25;
  localparam logic [WordIdxW-1:0] CtxLastBytes = 6'd26;
  localparam logic [WordIdxW-1:0] CtxWorkNeeded = 6'd27;

  // Writable bits of the plain context registers. Words with side effects
  // (CTRL pulses, COMMIT) keep only their stored bits here.
  localparam logic [LiteDataW-1:0] CtxRwMask[NumCtxWords] = '{
      32'h0000_0001,  // CTRL.ENABLE
      32'h0000_0000,  // STATUS
      32'h0337_FFFF,  // GEOMETRY
      32'h0000_00FF,  // WEIGHT
      32'hFFFF_F000,  // WORK_BASE_LO
      32'h0000_00FF,  // WORK_BASE_HI
      32'hFFFF_F000,  // WORK_SIZE
      32'hFFFF_FF00,  // RING_BASE_LO
      32'h0000_00FF,  // RING_BASE_HI
      32'hFFFF_FF00,  // RING_SIZE
      32'h0000_0000,  // RING_WRITE
      32'hFFFF_FFFF,  // RING_READ
      32'h0000_001F,  // SEG_MODE
      32'hFFFF_FFFF,  // BUDGET
      32'h0000_0FFF,  // BIN_CAP
      32'h0000_FFFF,  // ROI_COLS
      32'h0000_0707,  // ROI_ROWS
      32'h0000_FFFF,  // SAT_LEVEL
      32'h0000_00FF,  // STUCK_BAND
      32'h0000_0000,  // COMMIT
      32'h0000_0000,  // SEGMENTS
      32'h0000_0000,  // PACKETS
      32'h0000_0000,  // OVERRUN_BEATS
      32'h0000_0000,  // SHORT_LINES
      32'h0000_0000,  // DROPOUTS
      32'h0000_0000,  // ERRORS
      32'h0000_0000,  // LAST_BYTES
      32'h0000_0000  // WORK_NEEDED
  };

  // queue words, archive variant
  localparam int unsigned NumQueueWords = 12;
  localparam logic [WordIdxW-1:0] QBaseLo = 6'd0;
  localparam logic [WordIdxW-1:0] QBaseHi = 6'd1;
  localparam logic [WordIdxW-1:0] QEntries = 6'd2;
  localparam logic [WordIdxW-1:0] QTail = 6'd3;
  localparam logic [WordIdxW-1:0] QHead = 6'd4;
  localparam logic [WordIdxW-1:0] QCtrl = 6'd5;
  localparam logic [WordIdxW-1:0] QStatus = 6'd6;
  localparam logic [WordIdxW-1:0] QJobs = 6'd7;
  localparam logic [WordIdxW-1:0] QSkipped = 6'd8;
  localparam logic [WordIdxW-1:0] QInBaseLo = 6'd9;
  localparam logic [WordIdxW-1:0] QInBaseHi = 6'd10;
  localparam logic [WordIdxW-1:0] QInSize = 6'd11;

  // stored bits of the queue words, none for the Q_CTRL pulse
  localparam logic [LiteDataW-1:0] QueueRwMask[NumQueueWords] = '{
      32'hFFFF_FFC0,  // Q_BASE_LO
      32'h0000_00FF,  // Q_BASE_HI
      32'h0000_FFFF,  // Q_ENTRIES
      32'h0000_FFFF,  // Q_TAIL
      32'h0000_0000,  // Q_HEAD
      32'h0000_0000,  // Q_CTRL
      32'h0000_0000,  // Q_STATUS
      32'h0000_0000,  // Q_JOBS
      32'h0000_0000,  // Q_SKIPPED
      32'hFFFF_F000,  // IN_BASE_LO
      32'h0000_00FF,  // IN_BASE_HI
      32'hFFFF_F000  // IN_SIZE
  };

  localparam int unsigned QueueBlockLsb = 12;
  localparam logic [QueueIdxW-1:0] QueueEntriesMin = 16'd2;

  // first lane-enable bit of the global CTRL
  localparam int unsigned CtrlLaneLsb = 8;

  // context CTRL bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlResetBit = 1;
  localparam int unsigned CtrlResumeBit = 2;

  // IRQ_PENDING and IRQ_ENABLE
  localparam int unsigned IrqPacketLsb = 0;
  localparam int unsigned IrqCtxErrLsb = 8;
  localparam int unsigned IrqLogBit = 16;
  localparam int unsigned IrqOverflowBit = 17;

  // smallest budget the register accepts (the stub)
  localparam logic [LiteDataW-1:0] BudgetMin = 32'(StubBytes);
  localparam logic [OffsetW-1:0] RingSizeMin = 32'd512;

  // detail word of a CONFIG_INVALID entry, one bit per failed check
  localparam int unsigned NumCfgChecks = 10;
  localparam int unsigned CfgErrWidth = 0;
  localparam int unsigned CfgErrBands = 1;
  localparam int unsigned CfgErrLs = 2;
  localparam int unsigned CfgErrLxy = 3;
  localparam int unsigned CfgErrOrder = 4;
  localparam int unsigned CfgErrWeight = 5;
  localparam int unsigned CfgErrWorkSize = 6;
  localparam int unsigned CfgErrRingSize = 7;
  localparam int unsigned CfgErrEntries = 8;
  localparam int unsigned CfgErrQueueIndex = 9;

  localparam int unsigned ErrlogDepth = 32;
  localparam int unsigned ErrlogCountW = 6;

  // decoded register address
  typedef struct packed {
    logic                glb;
    logic [MaxCtx-1:0]   ctx;
    logic [MaxCtx-1:0]   job_queue;
    logic [WordIdxW-1:0] word;
  } reg_sel_t;

  // one 32-bit access, byte strobes expanded to a bit mask
  typedef struct packed {
    reg_sel_t             sel;
    logic [LiteDataW-1:0] data;
    logic [LiteDataW-1:0] mask;
  } reg_wr_t;

endpackage
