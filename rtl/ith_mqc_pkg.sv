// Internal records of the arithmetic coder

package ith_mqc_pkg;

  import ith_pkg::*;

  localparam int unsigned StateW = 6;
  localparam int unsigned QeW = 16;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned CtW = 4;
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = 12;
  localparam int unsigned CodeW = LowW + HighW;
  localparam int unsigned SumW = CodeW + 1;
  localparam int unsigned PosW = 5;
  localparam int unsigned DigitW = 9;
  localparam int unsigned NumDigits = 5;
  localparam int unsigned DigitIdxW = 3;
  localparam int unsigned FieldW = 26;
  localparam int unsigned CutCntW = ChunkW;
  localparam int unsigned CtxAddrW = 9;

  localparam logic [QeW-1:0] AInit = 16'h8000;
  localparam logic [CtW-1:0] CtInit = 4'd12;

  typedef struct packed {
    logic [QeW-1:0]    qe;
    logic [StateW-1:0] nmps;
    logic [StateW-1:0] nlps;
    logic [QeW-1:0]    qe_nmps;
    logic [QeW-1:0]    qe_nlps;
    logic              switch_mps;
    logic [ShiftW-1:0] lps_shift;
  } mq_state_row_t;

  // adaptive context: probability state, MPS, and the state's Qe kept with
  // them so that the interval loop does not wait for the table
  typedef struct packed {
    logic [StateW-1:0] state;
    logic              mps;
    logic [QeW-1:0]    qe;
  } mq_ctx_t;

  localparam mq_ctx_t CtxInit = '{state: '0, mps: 1'b0, qe: 16'h5601};

  typedef enum logic [2:0] {
    KIND_START = 3'd0,
    KIND_BIN   = 3'd1,
    KIND_CUT   = 3'd2,
    KIND_FLUSH = 3'd3,
    KIND_END   = 3'd4,
    KIND_BYTE  = 3'd5
  } mq_kind_e;

  // op as it enters the interval stage
  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic [MqCtxW-1:0] cx;
    logic              bin;
    logic [ChunkW-1:0] chunk;
  } mq_item_t;

  // interval stage to low-register stage
  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic [ChunkW-1:0] chunk;
    logic              add;
    logic [QeW-1:0]    qe;
    logic [ShiftW-1:0] shift;
    logic [QeW-1:0]    a;
  } mq_ival_t;

  // low-register stage to byte stage. For a bin, bits holds the sum whose top
  // shift bits leave the low register; for a flush it holds the final low bits.
  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic [ChunkW-1:0] chunk;
    logic              carry;
    logic [ShiftW-1:0] shift;
    logic [LowW-1:0]   bits;
    logic [LowW-1:0]   low;
    logic [QeW-1:0]    a;
  } mq_code_t;

  // byte stage to cutoff resolver: an emitted byte or a checkpoint
  typedef struct packed {
    mq_kind_e          kind;
    logic [ClassW-1:0] cw;
    logic [ChunkW-1:0] chunk;
    logic [7:0]        data;
    logic [CwLenW-1:0] pos;
    logic              after_ff;
    logic              have_byte;
    logic [7:0]        waiting;
    logic [CtW-1:0]    ct;
    logic [HighW-1:0]  high;
    logic [LowW-1:0]   low;
    logic [QeW-1:0]    a;
  } mq_event_t;

  // a checkpoint's top of interval as digits in the byte framing
  typedef struct packed {
    mq_kind_e                         kind;
    logic [ClassW-1:0]                cw;
    logic [ChunkW-1:0]                chunk;
    logic [7:0]                       data;
    logic [CwLenW-1:0]                pos;
    logic                             after_ff;
    logic                             immediate;
    logic [NumDigits-1:0][DigitW-1:0] digit;
  } mq_check_t;

  // count consecutive pending cutoffs of one codeword resolved to one length
  typedef struct packed {
    logic [ClassW-1:0]  cw;
    logic [CutCntW-1:0] count;
    logic [CwLenW-1:0]  len;
  } mq_run_t;

endpackage
