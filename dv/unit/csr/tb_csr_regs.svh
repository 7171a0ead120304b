// Register offsets of ith_csr, shared by the csr benches

  // global registers
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegConfig = 16'h008;
  localparam logic [15:0] RegCtrl = 16'h00C;
  localparam logic [15:0] RegLineTimeout = 16'h010;
  localparam logic [15:0] RegIrqPending = 16'h014;
  localparam logic [15:0] RegIrqEnable = 16'h018;
  localparam logic [15:0] RegErrlogStatus = 16'h01C;
  localparam logic [15:0] RegErrlogData0 = 16'h020;
  localparam logic [15:0] RegErrlogData1 = 16'h024;

  // context registers, from 0x100 * (i + 1)
  localparam logic [15:0] CtxCtrl = 16'h00;
  localparam logic [15:0] CtxStatus = 16'h04;
  localparam logic [15:0] CtxGeometry = 16'h08;
  localparam logic [15:0] CtxWeight = 16'h0C;
  localparam logic [15:0] CtxWorkBaseLo = 16'h10;
  localparam logic [15:0] CtxWorkBaseHi = 16'h14;
  localparam logic [15:0] CtxWorkSize = 16'h18;
  localparam logic [15:0] CtxRingBaseLo = 16'h1C;
  localparam logic [15:0] CtxRingBaseHi = 16'h20;
  localparam logic [15:0] CtxRingSize = 16'h24;
  localparam logic [15:0] CtxRingWrite = 16'h28;
  localparam logic [15:0] CtxRingRead = 16'h2C;
  localparam logic [15:0] CtxSegMode = 16'h30;
  localparam logic [15:0] CtxBudget = 16'h34;
  localparam logic [15:0] CtxBinCap = 16'h38;
  localparam logic [15:0] CtxRoiCols = 16'h3C;
  localparam logic [15:0] CtxRoiRows = 16'h40;
  localparam logic [15:0] CtxSatLevel = 16'h44;
  localparam logic [15:0] CtxStuckBand = 16'h48;
  localparam logic [15:0] CtxCommit = 16'h4C;
  localparam logic [15:0] CtxSegments = 16'h50;
  localparam logic [15:0] CtxPackets = 16'h54;
  localparam logic [15:0] CtxOverrunBeats = 16'h58;
  localparam logic [15:0] CtxShortLines = 16'h5C;
  localparam logic [15:0] CtxDropouts = 16'h60;
  localparam logic [15:0] CtxErrors = 16'h64;
  localparam logic [15:0] CtxLastBytes = 16'h68;
  localparam logic [15:0] CtxWorkNeeded = 16'h6C;

  // queue registers, from 0x1000 + 0x40 * i
  localparam logic [15:0] QBaseLo = 16'h00;
  localparam logic [15:0] QBaseHi = 16'h04;
  localparam logic [15:0] QEntries = 16'h08;
  localparam logic [15:0] QTail = 16'h0C;
  localparam logic [15:0] QHead = 16'h10;
  localparam logic [15:0] QCtrl = 16'h14;
  localparam logic [15:0] QStatus = 16'h18;
  localparam logic [15:0] QJobs = 16'h1C;
  localparam logic [15:0] QSkipped = 16'h20;
  localparam logic [15:0] QInBaseLo = 16'h24;
  localparam logic [15:0] QInBaseHi = 16'h28;
  localparam logic [15:0] QInSize = 16'h2C;
