// Types shared by the packet writer and its stages.

package ith_pack_pkg;
  import ith_pkg::*;

  localparam int unsigned CutWidthW = 4;
  localparam int unsigned AreaW = 20;
  localparam int unsigned FieldW = 24;
  localparam int unsigned FieldLenW = 5;
  localparam int unsigned SpanBytesW = 6;
  localparam int unsigned MaxTops = MaxBitplanes;
  localparam int unsigned WordsPerBeat = AxiDataW / 32;
  // Read buffers hold more beats than a memory round trip delivers at one
  // beat a cycle, so the credits never stop a burst while memory keeps up.
  localparam int unsigned LenBeats = 64;
  localparam int unsigned DataBeats = 128;
  localparam int unsigned CreditW = 8;
  // A table of up to this many beats is kept from the sizing pass.
  localparam int unsigned TableBeats = 32;
  // length store: the words of the sizing pass, one after another
  localparam int unsigned LenSlots = MaxGroups * MaxLayers;
  localparam int unsigned LenAddrW = $clog2(LenSlots);
  localparam int unsigned LenRowWords = LenSlots / (SegLines / 8);

  // per-group record kept between the two passes
  typedef struct packed {
    logic [BitplaneW-1:0]             top;
    logic [CutWidthW-1:0]             cut_width;
    logic [MaxLayers-1:0][ChunkW-1:0] cut_count;
    logic [ChunkW-1:0]                base_chunk;
    logic [ClassW-1:0]                cut_class;
    logic [LenAddrW-1:0]              len_base;
  } group_rec_t;

  typedef enum logic [1:0] {
    ITEM_TABLE   = 2'd0,
    ITEM_PORTION = 2'd1,
    ITEM_END     = 2'd2
  } item_kind_e;

  typedef struct packed {
    item_kind_e         kind;
    group_rec_t         rec;
    logic [ClassW-1:0]  index;
    logic [OffsetW-1:0] base;
    logic               last;
  } item_t;

  // a run of length-table words, or copies of a known word that need no read
  typedef struct packed {
    logic               literal;
    logic [CwLenW-1:0]  value;
    logic [OffsetW-1:0] table_offset;
    logic [ChunkW-1:0]  first;
    logic [ClassW-1:0]  count_m1;
  } fetch_req_t;

  typedef struct packed {
    logic [FieldW-1:0]    value;
    logic [FieldLenW-1:0] width;
    logic [FieldLenW-1:0] fixed;
    logic                 final_field;
  } field_t;

  // bytes [0, bytes) of a beat, in stream order
  typedef struct packed {
    logic [AxiDataW-1:0]   data;
    logic [SpanBytesW-1:0] bytes;
    logic                  last;
  } span_t;

  typedef struct packed {
    logic [4:0]       first;
    logic [AreaW-1:0] length;
    logic             last;
  } portion_t;

  // job constants computed once per packet
  typedef struct packed {
    prog_e                                prog;
    logic                                 cached;
    logic [LayerW-1:0]                    layers_m1;
    logic [ClassW-1:0]                    classes;
    logic [7:0]                           w8_m1;
    logic                                 roi_en;
    logic [7:0]                           roi_gc0;
    logic [7:0]                           roi_gc1;
    logic [2:0]                           roi_gr0;
    logic [2:0]                           roi_gr1;
    logic [OffsetW-1:0]                   stride;
    logic [OffsetW-1:0]                   table_offset;
    logic [FieldLenW-1:0]                 quality_width;
    logic [MaxClasses-1:0][FieldLenW-1:0] class_width;
    logic [MaxClasses-1:0][AreaW-1:0]     class_offset;
    logic [MaxClasses-1:0][AreaW-1:0]     class_area;
    logic [MaxTops-1:0][CutWidthW-1:0]    cut_width;
  } job_param_t;

endpackage
