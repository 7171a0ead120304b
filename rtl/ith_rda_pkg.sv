// Types and slope arithmetic shared by the rate allocation stages.

package ith_rda_pkg;
  import ith_pkg::*;

  localparam int unsigned StackDepth = 1024;
  localparam int unsigned StackW = $clog2(StackDepth);
  localparam logic [SlopeW-1:0] BinMax = '1;

  // A kept cutoff is named by a tag of its group and its count in the group.
  localparam int unsigned TagW = 3;
  localparam int unsigned KeptIdW = TagW + ChunkW;

  // top points of the hull held in registers
  localparam int unsigned HullWindow = 6;
  localparam int unsigned HeldW = $clog2(HullWindow + 1);

  // available rate and the sums against it, in bits
  localparam int unsigned AvailW = 40;

  // RD table entries: 64 bits each, four a beat, 32 a burst
  localparam int unsigned EntriesPerBurst = 32;
  localparam int unsigned PointW = 10;
  localparam int unsigned ExtW = PointW - 5;
  localparam int unsigned FillBins = 3;

  // read buffer of the walk: burst slots of eight beats
  localparam int unsigned BufSlots = 16;
  localparam int unsigned BufSlotW = $clog2(BufSlots);
  localparam int unsigned BufAddrW = BufSlotW + BeatsW;

  // A segment handed from the scan to the fetch and walk stages.
  typedef struct packed {
    logic [CtxW-1:0]                ctx;
    logic [SlotW-1:0]               slot;
    logic [GroupW:0]                groups;
    logic [OffsetW-1:0]             stride;
    logic [ClassW-1:0]              classes;
    logic                           stub;
    logic [SlopeW:0]                threshold;
    logic [MaxLayers-1:0][SlopeW:0] layer_threshold;
    logic [AvailW:0]                left;
    logic [LayerW-1:0]              layer_last;
  } walk_job_t;

  // A group whose first burst has arrived: its buffer slot, top bitplane,
  // point count and the points read for the walk (the rest cannot be taken).
  typedef struct packed {
    logic [BufSlotW-1:0]  buf_slot;
    logic [BitplaneW-1:0] top;
    logic [PointW-1:0]    count;
    logic [PointW-1:0]    points;
  } rd_group_t;

  typedef struct packed {
    logic [RateW-1:0]  rate;
    logic [DistW-1:0]  distortion;
    logic [ChunkW-1:0] chunk;
    logic [SlopeW-1:0] bin;
  } point_t;

  // A finished hull: points 1 to depth - held in the bank, the top held ones
  // here, window[0] the top.
  typedef struct packed {
    logic                    bank;
    logic [GroupW-1:0]       group;
    logic [BitplaneW-1:0]    top_bitplane;
    logic                    empty;
    logic [StackW-1:0]       depth;
    logic [HeldW-1:0]        held;
    point_t [HullWindow-1:0] window;
  } hull_grp_t;

  // log-domain size: eight times the leading-one position plus three bits
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [9:0] log_q(input logic [DistW-1:0] x);
    logic [5:0] lead;
    logic [DistW-1:0] shifted;
    lead = '0;
    for (int i = 0; i < DistW; i++) begin
      if (x[i]) lead = 6'(i);
    end
    shifted = x << (6'(DistW - 1) - lead);
    return {1'b0, lead, shifted[DistW-2-:3]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SlopeW-1:0] bin_of_logs(input logic [9:0] log_dist,
                                                    input logic [9:0] log_rate);
    logic signed [11:0] value;
    value = $signed({2'b00, log_dist}) - $signed({2'b00, log_rate}) + 12'sd64;
    if (value < 0) return '0;
    if (value > 12'sd511) return BinMax;
    return SlopeW'(value);
  endfunction

  function automatic logic [SlopeW-1:0] slope_bin(input logic [DistW-1:0] step_dist,
                                                  input logic [RateW-1:0] step_rate);
    if (step_rate == '0) return BinMax;
    return bin_of_logs(log_q(step_dist), log_q(DistW'(step_rate)));
  endfunction

endpackage
