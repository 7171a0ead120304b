// Group walker of the packet writer. In the sizing pass it takes rda's
// allocation records, works out each group's cut class and base chunk, keeps
// the record in a RAM and queues a table item for it. In the writing pass a
// cursor walks the table (unless its beats were kept) and then the portions
// tier by tier, class or layer, group by group, reading one record a cycle;
// kept items join the same queue. A sender hands each queued item out with its
// length requests: table reads, or a run of the length store when the sizing
// pass kept the words, so the writing pass then reads only portion data.

module ith_pack_walk
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       start_size_i,
    input logic       start_write_i,
    // the table beats were kept, so the writing pass begins at the portions
    input logic       table_kept_i,
    // verilator lint_off UNUSEDSIGNAL
    // The walker needs the layout and ROI constants only.
    input job_param_t param_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic   alloc_valid_i,
    output logic   alloc_ready_o,
    // Context and slot are checked at the top.
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_t alloc_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic                len_we_i,
    input logic [LenAddrW-1:0] len_waddr_i,
    input logic [  CwLenW-1:0] len_wdata_i,

    output logic  item_valid_o,
    input  logic  item_ready_i,
    output item_t item_o,

    output logic       req_valid_o,
    input  logic       req_ready_i,
    output fetch_req_t req_o,

    output logic busy_o
);

  `include "ith_assert.svh"

  localparam int unsigned RecW = $bits(group_rec_t);
  localparam int unsigned MaxReqs = MaxLayers;
  // Room for the two records in flight and two more, so the cursor can issue
  // every cycle from counts alone.
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  typedef enum logic [2:0] {
    W_IDLE  = 3'd0,
    W_TAKE  = 3'd1,
    W_MOD   = 3'd2,
    W_STORE = 3'd3,
    W_ITEM  = 3'd4,
    W_WALK  = 3'd5,
    W_END   = 3'd6
  } walk_state_e;

  // an item with what its length requests need
  typedef struct packed {
    item_t               item;
    logic [ChunkW-1:0]   chunk;
    logic [ChunkW-1:0]   prev;
    logic [LenAddrW-1:0] run_first;
    logic [ClassW-1:0]   run_words;
    logic                run_zero;
  } entry_t;

  // an item on its way through the record read
  typedef struct packed {
    item_kind_e         kind;
    logic [ClassW-1:0]  index;
    logic [OffsetW-1:0] base;
    logic               last;
  } slot_t;

  // Job constants, copied at the start of the sizing pass so that the setup
  // registers do not fan out into the walk's decisions.
  // verilator lint_off UNUSEDSIGNAL
  job_param_t param_q;
  // verilator lint_on UNUSEDSIGNAL

  walk_state_e state_q;
  logic writing_q;
  logic portions_q;
  logic tier_q;
  logic [ClassW-1:0] index_q;
  logic [GroupW:0] group_q;
  logic [GroupW:0] groups_q;
  logic last_group_q;
  // record RAM write address, a copy of the group index that drives the RAM alone
  logic [GroupW-1:0] ram_addr_q;
  logic store_q;
  logic [2:0] row_q;
  logic [7:0] col_q;
  logic [OffsetW-1:0] base_q;
  logic last_q;
  group_rec_t rec_q;

  // cut class by restoring division
  logic [ChunkW-1:0] cut_q;
  logic [ChunkW-1:0] rem_q;
  logic [ChunkW+4:0] divisor_q;
  logic [2:0] bit_q;

  // length store: the next group's first word
  logic [LenAddrW-1:0] len_next_q;

  // record read of the writing pass
  logic read_en_q;
  logic [GroupW-1:0] read_addr_q;
  logic s1_valid_q, s2_valid_q;
  slot_t s1_q, s2_q;

  // record RAM
  logic ram_we;
  group_rec_t ram_wdata, ram_rdata;
  logic [RecW-1:0] ram_rdata_raw;

  ith_ram_1r1w #(
      .Depth(MaxGroups),
      .Width(RecW)
  ) u_records (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_addr_q),
      .wdata_i(ram_wdata),
      .re_i   (read_en_q),
      .raddr_i(read_addr_q),
      .rdata_o(ram_rdata_raw)
  );

  assign ram_rdata = group_rec_t'(ram_rdata_raw);

  // the record is written in the cycle after it is complete
  assign ram_wdata = rec_q;
  assign ram_we = store_q;

  logic resolution;
  logic [ChunkW-1:0] classes_chunk;
  logic [ClassW-1:0] group_words;
  logic [ClassW-1:0] last_index;
  assign resolution = (param_q.prog == PROG_RES);
  assign classes_chunk = ChunkW'(param_q.classes);
  assign group_words = resolution ? param_q.classes : ClassW'(param_q.layers_m1) + 1'b1;
  assign last_index = resolution ? param_q.classes - 1'b1 : ClassW'(param_q.layers_m1);

  // division step
  logic [ChunkW-1:0] rem_next;
  assign rem_next = ((ChunkW + 5)'(rem_q) >= divisor_q) ? rem_q - ChunkW'(divisor_q) : rem_q;

  // ---------------------------------------------------------------------------
  // Item queue
  // ---------------------------------------------------------------------------

  logic queue_push, queue_ready, queue_valid, queue_pop;
  entry_t queue_in, queue_head;
  logic [QueueCountW-1:0] queue_count;

  ith_fifo #(
      .Width($bits(entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Writing pass cursor
  // ---------------------------------------------------------------------------

  // tier membership
  logic in_roi, selected;
  assign in_roi = param_q.roi_en && (col_q >= param_q.roi_gc0) && (col_q <= param_q.roi_gc1) &&
      (row_q >= param_q.roi_gr0) && (row_q <= param_q.roi_gr1);
  assign selected = !portions_q || (tier_q ? !in_roi : in_roi);

  // The cursor moves on from registers only: a record is read when the queue
  // has room for it and every record already in flight.
  logic room, issue, skip, advance;
  assign room = (QueueCountW + 1)'(queue_count) + (QueueCountW + 1)'(s1_valid_q) +
      (QueueCountW + 1)'(s2_valid_q) < (QueueCountW + 1)'(QueueDepth);
  assign issue = (state_q == W_WALK) && selected && room;
  assign skip = (state_q == W_WALK) && !selected;
  assign advance = issue || skip;

  // ---------------------------------------------------------------------------
  // Decision on the record read back
  // ---------------------------------------------------------------------------

  logic [ChunkW-1:0] layer_count, layer_prev;
  logic portion_keep;
  logic [ChunkW-1:0] portion_chunk;

  always_comb begin
    layer_count = ram_rdata.cut_count[s2_q.index[1:0]];
    layer_prev = (s2_q.index[1:0] == 2'd0) ? '0 : ram_rdata.cut_count[s2_q.index[1:0]-2'd1];
    portion_keep = 1'b0;
    portion_chunk = '0;
    if (ram_rdata.top != TopEmpty) begin
      if (resolution) begin
        if (ram_rdata.cut_count[0] != '0) begin
          if (s2_q.index <= ram_rdata.cut_class) begin
            portion_keep  = 1'b1;
            portion_chunk = ram_rdata.base_chunk + ChunkW'(s2_q.index);
          end else if (ram_rdata.base_chunk >= classes_chunk) begin
            portion_keep  = 1'b1;
            portion_chunk = ram_rdata.base_chunk - classes_chunk + ChunkW'(s2_q.index);
          end
        end
      end else begin
        portion_keep = (layer_count != '0) && (layer_count != layer_prev);
      end
    end
  end

  // Runs of the length store. A group keeps one word per class or layer, and
  // a layer portion takes the layer before it too, or a zero for the first.
  logic s2_portion, s2_zero, s2_keep;
  logic [  ClassW-1:0] s2_words;
  logic [LenAddrW-1:0] s2_offset;
  assign s2_portion = (s2_q.kind == ITEM_PORTION);
  assign s2_zero = s2_portion && !resolution && (s2_q.index == '0);
  assign s2_offset = (!s2_portion || s2_zero) ? '0 :
      resolution ? LenAddrW'(s2_q.index) : LenAddrW'(s2_q.index) - 1'b1;
  assign s2_words = s2_portion ? (resolution ? ClassW'(1) : ClassW'(2)) :
      (ram_rdata.top != TopEmpty) ? group_words : '0;
  assign s2_keep = s2_valid_q && (!s2_portion || portion_keep);

  entry_t walk_entry, size_entry;

  always_comb begin
    walk_entry = '0;
    walk_entry.item.kind = s2_q.kind;
    walk_entry.item.rec = ram_rdata;
    walk_entry.item.index = s2_q.index;
    walk_entry.item.base = s2_q.base;
    walk_entry.item.last = s2_q.last;
    walk_entry.chunk = resolution ? portion_chunk : layer_count;
    walk_entry.prev = layer_prev;
    walk_entry.run_first = ram_rdata.len_base + s2_offset;
    walk_entry.run_zero = s2_zero;
    walk_entry.run_words = s2_words - ClassW'(s2_zero);
    // the end item carries no record
    if (s2_q.kind == ITEM_END) begin
      walk_entry.item.rec  = '0;
      walk_entry.run_words = '0;
      walk_entry.run_zero  = 1'b0;
    end
  end

  always_comb begin
    size_entry = '0;
    size_entry.item.kind = ITEM_TABLE;
    size_entry.item.rec = rec_q;
    size_entry.item.base = base_q;
    size_entry.item.last = last_q;
  end

  logic size_push;
  assign size_push  = (state_q == W_ITEM) && queue_ready;
  assign queue_push = size_push || s2_keep;
  assign queue_in   = writing_q ? walk_entry : size_entry;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
      writing_q <= 1'b0;
      portions_q <= 1'b0;
      tier_q <= 1'b0;
      index_q <= '0;
      group_q <= '0;
      groups_q <= '0;
      last_group_q <= 1'b0;
      ram_addr_q <= '0;
      store_q <= 1'b0;
      param_q <= '0;
      divisor_q <= '0;
      row_q <= '0;
      col_q <= '0;
      base_q <= '0;
      last_q <= 1'b0;
      rec_q <= '0;
      cut_q <= '0;
      rem_q <= '0;
      bit_q <= '0;
      len_next_q <= '0;
      read_en_q <= 1'b0;
      read_addr_q <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_q <= '0;
      s2_q <= '0;
    end else begin
      store_q <= 1'b0;
      read_en_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= s1_valid_q;
      s2_q <= s1_q;

      unique case (state_q)
        W_IDLE: begin
          group_q <= '0;
          last_group_q <= (groups_q == (GroupW + 1)'(1));
          row_q <= '0;
          col_q <= '0;
          base_q <= '0;
          // The RAM address is loaded on a start only. Loaded like group_q,
          // synthesis would merge the two registers again.
          if (start_size_i) begin
            param_q <= param_i;
            writing_q <= 1'b0;
            portions_q <= 1'b0;
            groups_q <= '0;
            ram_addr_q <= '0;
            len_next_q <= '0;
            state_q <= W_TAKE;
          end else if (start_write_i) begin
            writing_q <= 1'b1;
            portions_q <= table_kept_i;
            index_q <= '0;
            tier_q <= !param_q.roi_en;
            state_q <= W_WALK;
          end
        end

        W_TAKE: begin
          if (alloc_valid_i) begin
            rec_q.top <= alloc_i.top;
            for (int l = 0; l < int'(MaxLayers); l++) begin
              rec_q.cut_count[l] <= (alloc_i.layer_cut[l] == ChunkNone ||
                                     l > int'(param_q.layers_m1)) ? '0 :
                  alloc_i.layer_cut[l] + 1'b1;
            end
            cut_q <= alloc_i.layer_cut[0];
            rem_q <= alloc_i.layer_cut[0];
            divisor_q <= (ChunkW + 5)'(param_q.classes) << 4;
            bit_q <= 3'd4;
            last_q <= alloc_i.last;
            // only resolution order uses the cut class
            state_q <= resolution ? W_MOD : W_STORE;
          end
        end

        W_MOD: begin
          rem_q <= rem_next;
          divisor_q <= divisor_q >> 1;
          if (bit_q == '0) begin
            state_q <= W_STORE;
          end else begin
            bit_q <= bit_q - 1'b1;
          end
        end

        W_STORE: begin
          rec_q.cut_width  <= (32'(rec_q.top) >= MaxTops) ? '0 : param_q.cut_width[rec_q.top];
          rec_q.cut_class  <= ClassW'(rem_q);
          rec_q.base_chunk <= cut_q - rem_q;
          rec_q.len_base   <= len_next_q;
          if (rec_q.top != TopEmpty) len_next_q <= len_next_q + LenAddrW'(group_words);
          groups_q <= group_q + 1'b1;
          store_q  <= 1'b1;
          state_q  <= W_ITEM;
        end

        W_ITEM: begin
          if (queue_ready) begin
            group_q <= group_q + 1'b1;
            ram_addr_q <= group_q[GroupW-1:0] + 1'b1;
            base_q <= base_q + param_q.stride;
            state_q <= last_q ? W_IDLE : W_TAKE;
          end
        end

        W_WALK: begin
          if (issue) begin
            read_en_q   <= 1'b1;
            read_addr_q <= group_q[GroupW-1:0];
            s1_valid_q  <= 1'b1;
            s1_q.kind   <= portions_q ? ITEM_PORTION : ITEM_TABLE;
            s1_q.index  <= index_q;
            s1_q.base   <= base_q;
            s1_q.last   <= last_group_q;
          end
          if (advance) begin
            if (!last_group_q) begin
              group_q <= group_q + 1'b1;
              last_group_q <= (group_q + (GroupW + 1)'(2) == groups_q);
              base_q <= base_q + param_q.stride;
              if (col_q == param_q.w8_m1) begin
                col_q <= '0;
                row_q <= row_q + 1'b1;
              end else begin
                col_q <= col_q + 1'b1;
              end
            end else begin
              group_q <= '0;
              last_group_q <= (groups_q == (GroupW + 1)'(1));
              base_q <= '0;
              row_q <= '0;
              col_q <= '0;
              if (!portions_q) begin
                portions_q <= 1'b1;
                index_q <= '0;
                tier_q <= !param_q.roi_en;
              end else if (index_q != last_index) begin
                index_q <= index_q + 1'b1;
              end else if (!tier_q) begin
                index_q <= '0;
                tier_q  <= 1'b1;
              end else begin
                state_q <= W_END;
              end
            end
          end
        end

        // the end item follows the last records through the read
        W_END: begin
          if (room) begin
            s1_valid_q <= 1'b1;
            s1_q <= '0;
            s1_q.kind <= ITEM_END;
            state_q <= W_IDLE;
          end
        end

        default: state_q <= W_IDLE;
      endcase
    end
  end

  assign alloc_ready_o = (state_q == W_TAKE);

  // ---------------------------------------------------------------------------
  // Sender
  // ---------------------------------------------------------------------------

  // length words of the sizing pass
  logic run_valid, run_ready;
  logic cache_valid, cache_ready;
  logic [CwLenW-1:0] cache_word;
  logic cache_mode;
  assign cache_mode = param_q.cached && writing_q;

  ith_pack_lengths u_lengths (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (len_we_i),
      .waddr_i     (len_waddr_i),
      .wdata_i     (len_wdata_i),
      .run_valid_i (run_valid),
      .run_ready_o (run_ready),
      .run_first_i (queue_head.run_first),
      .run_words_i (queue_head.run_words),
      .run_zero_i  (queue_head.run_zero),
      .word_valid_o(cache_valid),
      .word_ready_i(cache_ready),
      .word_o      (cache_word)
  );

  // requests of the queued item
  logic [OffsetW-1:0] table_base;
  fetch_req_t [MaxReqs-1:0] reqs;
  logic [2:0] req_count;
  // verilator lint_off UNUSEDSIGNAL
  group_rec_t head_rec;
  // verilator lint_on UNUSEDSIGNAL
  assign head_rec   = queue_head.item.rec;
  assign table_base = queue_head.item.base + param_q.table_offset;

  always_comb begin
    logic [ClassW-1:0] upper;
    reqs = '0;
    req_count = '0;
    for (int i = 0; i < int'(MaxReqs); i++) begin
      reqs[i].table_offset = table_base;
    end
    upper = param_q.classes - ClassW'(2) - head_rec.cut_class;
    unique case (queue_head.item.kind)
      ITEM_TABLE: begin
        if (head_rec.top == TopEmpty) begin
          req_count = '0;
        end else if (resolution) begin
          if (head_rec.cut_count[0] == '0) begin
            reqs[0].literal = 1'b1;
            reqs[0].count_m1 = param_q.classes - 1'b1;
            req_count = 3'd1;
          end else begin
            reqs[0].first = head_rec.base_chunk;
            reqs[0].count_m1 = head_rec.cut_class;
            req_count = 3'd1;
            if (head_rec.cut_class + 1'b1 < param_q.classes) begin
              req_count = 3'd2;
              reqs[1].count_m1 = upper;
              if (head_rec.base_chunk >= classes_chunk) begin
                reqs[1].first = head_rec.base_chunk - classes_chunk +
                    ChunkW'(head_rec.cut_class) + 1'b1;
              end else begin
                reqs[1].literal = 1'b1;
              end
            end
          end
        end else begin
          req_count = 3'(param_q.layers_m1) + 3'd1;
          for (int l = 0; l < int'(MaxLayers); l++) begin
            reqs[l].literal = (head_rec.cut_count[l] == '0);
            reqs[l].first   = head_rec.cut_count[l] - 1'b1;
          end
        end
      end
      ITEM_PORTION: begin
        if (resolution) begin
          reqs[0].first = queue_head.chunk;
          req_count = 3'd1;
        end else begin
          reqs[0].literal = (queue_head.prev == '0);
          reqs[0].first = queue_head.prev - 1'b1;
          reqs[1].first = queue_head.chunk - 1'b1;
          req_count = 3'd2;
        end
      end
      default: req_count = '0;
    endcase
  end

  // An item leaves the queue once it has gone out and its requests (or its
  // run of the length store) have been taken.
  logic item_sent_q, run_sent_q;
  logic [2:0] req_index_q;
  logic has_run, item_go, req_go, reqs_done;
  assign has_run = (queue_head.run_words != '0) || queue_head.run_zero;
  assign item_go = queue_valid && !item_sent_q && item_ready_i;
  assign run_valid = queue_valid && cache_mode && has_run && !run_sent_q;

  assign req_go = req_valid_o && req_ready_i && !cache_mode;

  always_comb begin
    if (cache_mode) begin
      reqs_done = !has_run || run_sent_q || run_ready;
    end else begin
      reqs_done = (req_index_q == req_count) || (req_go && (req_index_q + 3'd1 == req_count));
    end
  end
  assign queue_pop = queue_valid && (item_sent_q || item_go) && reqs_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_sent_q <= 1'b0;
      run_sent_q  <= 1'b0;
      req_index_q <= '0;
    end else if (queue_pop) begin
      item_sent_q <= 1'b0;
      run_sent_q  <= 1'b0;
      req_index_q <= '0;
    end else begin
      if (item_go) item_sent_q <= 1'b1;
      if (run_valid && run_ready) run_sent_q <= 1'b1;
      if (req_go) req_index_q <= req_index_q + 1'b1;
    end
  end

  assign item_valid_o = queue_valid && !item_sent_q;
  assign item_o = queue_head.item;

  // in the writing pass the kept words stand for the requests
  assign cache_ready = cache_mode && cache_valid && req_ready_i;
  always_comb begin
    req_o = reqs[req_index_q[1:0]];
    if (cache_mode) begin
      req_o = '0;
      req_o.literal = 1'b1;
      req_o.value = cache_word;
    end
  end
  assign req_valid_o = cache_mode ? cache_valid : (queue_valid && (req_index_q < req_count));

  assign busy_o = (state_q != W_IDLE) || s1_valid_q || s2_valid_q || queue_valid;

  `ITH_ASSERT_HANDSHAKE(item, item_valid_o, item_ready_i, item_o)
  `ITH_ASSERT_HANDSHAKE(req, req_valid_o, req_ready_i, req_o)
  `ITH_ASSERT(alloc_in_group_order,
              alloc_valid_i && alloc_ready_o |-> alloc_i.group == group_q[GroupW-1:0])
  `ITH_ASSERT(groups_in_range, group_q <= (GroupW + 1)'(MaxGroups))
  `ITH_ASSERT(queue_has_room, queue_push |-> queue_ready)
  `ITH_ASSERT(one_pass_pushes, !(size_push && s2_keep))
  `ITH_ASSERT(record_read_before_use, s2_valid_q && s2_q.kind != ITEM_END |-> $past(read_en_q))
  // the sizing pass never places a group's words past the length store
  `ITH_ASSERT(
      length_store_fits,
      store_q && param_q.cached && rec_q.top != TopEmpty |-> 32'(rec_q.len_base) + 32'(group_words) <= LenSlots)
  `ITH_ASSERT(
      length_run_inside,
      run_valid && resolution |-> queue_head.run_words <= group_words && !queue_head.run_zero)
  `ITH_ASSERT(write_address_of_group, store_q |-> ram_addr_q == group_q[GroupW-1:0])
  `ITH_ASSERT(last_group_flag, state_q == W_WALK |-> last_group_q == (group_q + 1'b1 == groups_q))
  `ITH_ASSERT(requests_fit, queue_valid |-> req_count <= 3'(MaxReqs))
  `ITH_ASSERT(no_words_while_sizing, cache_valid |-> cache_mode)

endmodule
