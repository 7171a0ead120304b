// Group side of the packet writer. The walker turns rda's allocation records
// into items, whose length words are fetched from the length tables. In the
// sizing pass the table builder counts and packs the table, and its beats are
// kept when they fit. In the writing pass the planner reads each group's
// portions from the coded store, and the aligner merges the header, the table
// beats and the portion bytes into the packet's beats towards the ring writer.

module ith_pack_stream
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       start_size_i,
    input logic       start_write_i,
    input logic       table_start_i,
    input logic       table_writing_i,
    input job_param_t param_i,
    input logic       settled_i,

    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    input  alloc_t alloc_i,

    output logic        table_done_o,
    output logic [31:0] table_bits_o,
    output logic [31:0] fixed_bits_o,
    output logic [31:0] portion_bytes_o,

    input logic [ CtxW-1:0] ctx_i,
    input logic [SlotW-1:0] slot_i,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output mem_req_t   rd_req_o,
    input  logic       rd_data_valid_i,
    input  mem_rdata_t rd_data_i,

    input  logic  head_valid_i,
    output logic  head_ready_o,
    input  span_t head_i,

    output logic                beat_valid_o,
    input  logic                beat_ready_i,
    output logic [AxiDataW-1:0] beat_o,
    output logic                idle_o
);

  `include "ith_assert.svh"

  localparam int unsigned ItemDepth = 32;
  // every portion holds at least one beat of the data buffer, and one more
  // waits for room
  localparam int unsigned PortionDepth = DataBeats + 1;

  // ---------------------------------------------------------------------------
  // Walk and length words
  // ---------------------------------------------------------------------------

  // The table is built again in the writing pass only when its beats were
  // not kept.
  logic table_kept;
  logic walk_busy;
  logic len_we;
  logic [LenAddrW-1:0] len_waddr;
  logic [CwLenW-1:0] len_wdata;
  logic walk_item_valid, walk_item_ready;
  item_t walk_item;
  logic fetch_req_valid, fetch_req_ready;
  fetch_req_t fetch_req;

  ith_pack_walk u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_size_i (start_size_i),
      .start_write_i(start_write_i),
      .table_kept_i (table_kept),
      .param_i      (param_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_o(alloc_ready_o),
      .alloc_i      (alloc_i),
      .len_we_i     (len_we),
      .len_waddr_i  (len_waddr),
      .len_wdata_i  (len_wdata),
      .item_valid_o (walk_item_valid),
      .item_ready_i (walk_item_ready),
      .item_o       (walk_item),
      .req_valid_o  (fetch_req_valid),
      .req_ready_i  (fetch_req_ready),
      .req_o        (fetch_req),
      .busy_o       (walk_busy)
  );

  // Items wait here while their length words are read. The head item is held
  // in a register, so the table and the planner decide on a flop rather than
  // on a 32-way read. The walker fills the head itself only when the head and
  // the queue are both empty. Whether to push never depends on the pop, which
  // settles late in the clock.
  logic item_valid_q, item_pop;
  item_t item_q;
  logic queue_valid, queue_pop, queue_push, head_free, head_from_walk;
  item_t queue_item;
  logic [$clog2(ItemDepth+1)-1:0] item_count;

  assign head_free = !item_valid_q || item_pop;
  assign head_from_walk = !item_valid_q && !queue_valid;
  assign queue_pop = head_free && queue_valid;
  assign queue_push = walk_item_valid && !head_from_walk;

  ith_fifo #(
      .Width($bits(item_t)),
      .Depth(ItemDepth)
  ) u_items (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (walk_item_ready),
      .in_data_i  (walk_item),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_item),
      .count_o    (item_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
      item_q       <= '0;
    end else if (head_free) begin
      item_valid_q <= queue_valid || (head_from_walk && walk_item_valid);
      item_q       <= queue_valid ? queue_item : walk_item;
    end
  end

  logic len_rd_valid, len_rd_ready;
  logic [OffsetW-1:0] len_rd_offset;
  logic [BeatsW-1:0] len_rd_beats_m1;
  logic len_beat_valid;
  logic fetch_word_valid, fetch_word_ready;
  logic [CwLenW-1:0] fetch_word;
  logic word_valid, word_ready;
  logic [CwLenW-1:0] word;

  ith_pack_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (fetch_req_valid),
      .req_ready_o  (fetch_req_ready),
      .req_i        (fetch_req),
      .rd_valid_o   (len_rd_valid),
      .rd_ready_i   (len_rd_ready),
      .rd_offset_o  (len_rd_offset),
      .rd_beats_m1_o(len_rd_beats_m1),
      .beat_valid_i (len_beat_valid),
      .beat_i       (rd_data_i.data),
      .word_valid_o (fetch_word_valid),
      .word_ready_i (fetch_word_ready),
      .word_o       (fetch_word)
  );

  // register slice: the fetch stage's word select and the table's length
  // sums would not fit in one cycle
  logic [1:0] word_count;

  ith_fifo #(
      .Width(CwLenW),
      .Depth(2)
  ) u_word_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fetch_word_valid),
      .in_ready_o (fetch_word_ready),
      .in_data_i  (fetch_word),
      .out_valid_o(word_valid),
      .out_ready_i(word_ready),
      .out_data_o (word),
      .count_o    (word_count)
  );

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  logic table_item_ready, table_word_ready;
  logic field_valid, field_ready;
  field_t field;

  ith_pack_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (table_start_i && !(start_write_i && table_kept)),
      .writing_i      (table_writing_i),
      .param_i        (param_i),
      .settled_i      (settled_i),
      .item_valid_i   (item_valid_q),
      .item_ready_o   (table_item_ready),
      .item_i         (item_q),
      .word_valid_i   (word_valid),
      .word_ready_o   (table_word_ready),
      .word_i         (word),
      .field_valid_o  (field_valid),
      .field_ready_i  (field_ready),
      .field_o        (field),
      .len_we_o       (len_we),
      .len_waddr_o    (len_waddr),
      .len_wdata_o    (len_wdata),
      .done_o         (table_done_o),
      .table_bits_o   (table_bits_o),
      .fixed_bits_o   (fixed_bits_o),
      .portion_bytes_o(portion_bytes_o)
  );

  logic packed_valid, packed_ready;
  span_t packed_beat;
  logic kept_valid, kept_ready;
  span_t kept_beat;
  logic table_beat_valid, table_beat_ready;
  span_t table_beat;

  // register slice: the field mux and the bit packer shifts would not fit
  // in one cycle
  logic slice_valid, slice_ready;
  field_t slice;
  logic [1:0] slice_count;

  ith_fifo #(
      .Width($bits(field_t)),
      .Depth(2)
  ) u_field_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (field_valid),
      .in_ready_o (field_ready),
      .in_data_i  (field),
      .out_valid_o(slice_valid),
      .out_ready_i(slice_ready),
      .out_data_o (slice),
      .count_o    (slice_count)
  );

  ith_pack_bits u_bits (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .field_valid_i(slice_valid),
      .field_ready_o(slice_ready),
      .field_i      (slice),
      .beat_valid_o (packed_valid),
      .beat_ready_i (packed_ready),
      .beat_o       (packed_beat)
  );

  ith_pack_keep u_keep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_size_i),
      .beat_valid_i(packed_valid && !table_writing_i),
      .beat_i      (packed_beat),
      .kept_o      (table_kept),
      .replay_i    (start_write_i && table_kept),
      .out_valid_o (kept_valid),
      .out_ready_i (kept_ready),
      .out_o       (kept_beat)
  );

  // the sizing pass packs into the store, the writing pass sends the kept
  // beats or packs again
  assign packed_ready = !table_writing_i || (!table_kept && table_beat_ready);
  assign kept_ready = table_kept && table_beat_ready;
  assign table_beat_valid = table_kept ? kept_valid : (table_writing_i && packed_valid);
  assign table_beat = table_kept ? kept_beat : packed_beat;

  // ---------------------------------------------------------------------------
  // Portions
  // ---------------------------------------------------------------------------

  logic plan_item_ready, plan_word_ready;
  logic plan_portion_valid, plan_portion_ready;
  portion_t plan_portion;
  logic portion_valid, portion_ready;
  portion_t portion;
  logic data_rd_valid, data_rd_ready;
  logic [OffsetW-1:0] data_rd_offset;
  logic [BeatsW-1:0] data_rd_beats_m1;
  logic data_pop;

  ith_pack_plan u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .param_i        (param_i),
      .item_valid_i   (item_valid_q),
      .item_ready_o   (plan_item_ready),
      .item_i         (item_q),
      .word_valid_i   (word_valid),
      .word_ready_o   (plan_word_ready),
      .word_i         (word),
      .portion_valid_o(plan_portion_valid),
      .portion_ready_i(plan_portion_ready),
      .portion_o      (plan_portion),
      .rd_valid_o     (data_rd_valid),
      .rd_ready_i     (data_rd_ready),
      .rd_offset_o    (data_rd_offset),
      .rd_beats_m1_o  (data_rd_beats_m1),
      .data_pop_i     (data_pop)
  );

  // portions wait here until the aligner has taken their bytes
  logic [$clog2(PortionDepth+3)-1:0] portion_count;

  ith_fifo_ram #(
      .Width($bits(portion_t)),
      .Depth(PortionDepth)
  ) u_portions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (plan_portion_valid),
      .in_ready_o (plan_portion_ready),
      .in_data_i  (plan_portion),
      .out_valid_o(portion_valid),
      .out_ready_i(portion_ready),
      .out_data_o (portion),
      .count_o    (portion_count)
  );

  assign item_pop   = table_item_ready || plan_item_ready;
  assign word_ready = table_word_ready || plan_word_ready;

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  logic data_valid;
  logic [AxiDataW-1:0] data;

  ith_pack_read u_read (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctx_i             (ctx_i),
      .slot_i            (slot_i),
      .data_rd_valid_i   (data_rd_valid),
      .data_rd_ready_o   (data_rd_ready),
      .data_rd_offset_i  (data_rd_offset),
      .data_rd_beats_m1_i(data_rd_beats_m1),
      .len_rd_valid_i    (len_rd_valid),
      .len_rd_ready_o    (len_rd_ready),
      .len_rd_offset_i   (len_rd_offset),
      .len_rd_beats_m1_i (len_rd_beats_m1),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req_o),
      .rd_data_valid_i   (rd_data_valid_i),
      .rd_data_i         (rd_data_i),
      .len_beat_valid_o  (len_beat_valid),
      .data_valid_o      (data_valid),
      .data_ready_i      (data_pop),
      .data_o            (data)
  );

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------

  logic beat_last;

  ith_pack_align u_align (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_valid_i   (head_valid_i),
      .head_ready_o   (head_ready_o),
      .head_i         (head_i),
      .table_valid_i  (table_beat_valid),
      .table_ready_o  (table_beat_ready),
      .table_i        (table_beat),
      .portion_valid_i(portion_valid),
      .portion_ready_o(portion_ready),
      .portion_i      (portion),
      .data_valid_i   (data_valid),
      .data_ready_o   (data_pop),
      .data_i         (data),
      .out_valid_o    (beat_valid_o),
      .out_ready_i    (beat_ready_i),
      .out_data_o     (beat_o),
      .out_last_o     (beat_last),
      .idle_o         (idle_o)
  );

  logic unused;
  assign unused = ^{beat_last, walk_busy, item_count, portion_count, slice_count, word_count};

endmodule
