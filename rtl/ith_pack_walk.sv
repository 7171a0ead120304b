// Group walker of the packet writer. In the sizing pass it takes rda's
// allocation records, works out each group's cut class and base chunk, keeps
// the record in a RAM and asks for the length words of the group table. In the
// writing pass it replays the table from the RAM, then walks the portions tier
// by tier, class or layer, group by group. Each item goes out with its length
// requests: table reads, or the words of the sizing pass from the length
// store when a group row of them fits, so the writing pass then reads only
// portion data.

module ith_pack_walk
  import ith_pkg::*;
  import ith_pack_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       start_size_i,
    input logic       start_write_i,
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

  typedef enum logic [3:0] {
    W_IDLE  = 4'd0,
    W_TAKE  = 4'd1,
    W_MOD   = 4'd2,
    W_STORE = 4'd3,
    W_SCAN  = 4'd4,
    W_RAMRD = 4'd5,
    W_ITEM  = 4'd6,
    W_REQ   = 4'd7,
    W_END   = 4'd8,
    W_CACHE = 4'd9
  } walk_state_e;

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
  // record RAM address, a copy of the group index that drives the RAM alone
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

  // portion lookups
  logic [ChunkW-1:0] chunk_q;
  logic [ChunkW-1:0] prev_q;

  fetch_req_t [MaxReqs-1:0] reqs_q;
  logic [2:0] req_count_q;
  logic [1:0] req_index_q;

  // length store: the next group's first word in the sizing pass, the run
  // being sent in the writing pass
  logic [LenAddrW-1:0] len_next_q;
  logic [ClassW-1:0] cache_left_q;
  logic cache_zero_q;

  // record RAM read port, decided a cycle ahead
  logic read_en_q;
  logic [GroupW-1:0] read_addr_q;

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

  // length words of the sizing pass
  logic run_start;
  logic [LenAddrW-1:0] run_first;
  logic [ClassW-1:0] run_words;
  logic cache_valid, cache_ready;
  logic [CwLenW-1:0] cache_word;

  ith_pack_lengths u_lengths (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (len_we_i),
      .waddr_i     (len_waddr_i),
      .wdata_i     (len_wdata_i),
      .run_start_i (run_start),
      .run_first_i (run_first),
      .run_words_i (run_words),
      .word_valid_o(cache_valid),
      .word_ready_i(cache_ready),
      .word_o      (cache_word)
  );

  // division step
  logic [ChunkW-1:0] rem_next;
  assign rem_next = ((ChunkW + 5)'(rem_q) >= divisor_q) ? rem_q - ChunkW'(divisor_q) : rem_q;

  // the record is written in the cycle after it is complete
  assign ram_wdata = rec_q;
  assign ram_we = store_q;

  // tier membership
  logic in_roi, selected;
  assign in_roi = param_q.roi_en && (col_q >= param_q.roi_gc0) && (col_q <= param_q.roi_gc1) &&
      (row_q >= param_q.roi_gr0) && (row_q <= param_q.roi_gr1);
  assign selected = !portions_q || (tier_q ? !in_roi : in_roi);

  // The writing pass reads a record every cycle from a registered address,
  // which keeps the tier decision and the handshakes off the RAM pins. A scan
  // reads its own group, and an item reads the next group over and over, so
  // that the record is there whenever the item's requests finish. Only the
  // read before a record cycle is used.
  logic read_ahead;
  logic [GroupW-1:0] next_addr;
  assign next_addr = last_group_q ? '0 : ram_addr_q + 1'b1;

  // portion decision on the record read back
  logic resolution;
  logic [ChunkW-1:0] classes_chunk;
  logic [ChunkW-1:0] layer_count, layer_prev;
  logic portion_keep;
  logic [ChunkW-1:0] portion_chunk;
  assign resolution = (param_q.prog == PROG_RES);
  assign classes_chunk = ChunkW'(param_q.classes);

  always_comb begin
    layer_count = ram_rdata.cut_count[index_q[1:0]];
    layer_prev = (index_q[1:0] == 2'd0) ? '0 : ram_rdata.cut_count[index_q[1:0]-2'd1];
    portion_keep = 1'b0;
    portion_chunk = '0;
    if (ram_rdata.top != TopEmpty) begin
      if (resolution) begin
        if (ram_rdata.cut_count[0] != '0) begin
          if (index_q <= ram_rdata.cut_class) begin
            portion_keep  = 1'b1;
            portion_chunk = ram_rdata.base_chunk + ChunkW'(index_q);
          end else if (ram_rdata.base_chunk >= classes_chunk) begin
            portion_keep  = 1'b1;
            portion_chunk = ram_rdata.base_chunk - classes_chunk + ChunkW'(index_q);
          end
        end
      end else begin
        portion_keep = (layer_count != '0) && (layer_count != layer_prev);
      end
    end
  end

  // requests of the current item
  logic [OffsetW-1:0] table_base;
  fetch_req_t [MaxReqs-1:0] reqs;
  logic [2:0] req_count;
  assign table_base = base_q + param_q.table_offset;

  // Runs of the length store. A group keeps one word per class or layer, and
  // a layer portion takes the layer before it too, or a zero for the first.
  logic cache_mode;
  logic [ClassW-1:0] group_words;
  logic cache_zero;
  logic [LenAddrW-1:0] run_offset;
  assign cache_mode = param_q.cached && writing_q;
  assign group_words = resolution ? param_q.classes : ClassW'(param_q.layers_m1) + 1'b1;
  assign cache_zero = portions_q && !resolution && (index_q == '0);
  assign run_offset  = (!portions_q || cache_zero) ? '0 :
      resolution ? LenAddrW'(index_q) : LenAddrW'(index_q) - 1'b1;

  function automatic logic [ClassW-1:0] run_count(logic [BitplaneW-1:0] top);
    if (portions_q) return resolution ? ClassW'(1) : ClassW'(2);
    return (top != TopEmpty) ? group_words : '0;
  endfunction

  logic [ClassW-1:0] cache_count, next_count;
  assign cache_count = run_count(rec_q.top);
  assign next_count  = run_count(ram_rdata.top);

  always_comb begin
    logic [ClassW-1:0] upper;
    reqs = '0;
    req_count = '0;
    for (int i = 0; i < int'(MaxReqs); i++) begin
      reqs[i].table_offset = table_base;
    end
    upper = param_q.classes - ClassW'(2) - rec_q.cut_class;
    if (cache_mode) begin
      // the length store's run stands for the requests
      req_count = (cache_count != '0) ? 3'd1 : 3'd0;
    end else if (!portions_q) begin
      if (rec_q.top == TopEmpty) begin
        req_count = '0;
      end else if (resolution) begin
        if (rec_q.cut_count[0] == '0) begin
          reqs[0].literal = 1'b1;
          reqs[0].count_m1 = param_q.classes - 1'b1;
          req_count = 3'd1;
        end else begin
          reqs[0].first = rec_q.base_chunk;
          reqs[0].count_m1 = rec_q.cut_class;
          req_count = 3'd1;
          if (rec_q.cut_class + 1'b1 < param_q.classes) begin
            req_count = 3'd2;
            reqs[1].count_m1 = upper;
            if (rec_q.base_chunk >= classes_chunk) begin
              reqs[1].first = rec_q.base_chunk - classes_chunk + ChunkW'(rec_q.cut_class) + 1'b1;
            end else begin
              reqs[1].literal = 1'b1;
            end
          end
        end
      end else begin
        req_count = 3'(param_q.layers_m1) + 3'd1;
        for (int l = 0; l < int'(MaxLayers); l++) begin
          reqs[l].literal = (rec_q.cut_count[l] == '0);
          reqs[l].first   = rec_q.cut_count[l] - 1'b1;
        end
      end
    end else if (resolution) begin
      reqs[0].first = chunk_q;
      req_count = 3'd1;
    end else begin
      reqs[0].literal = (prev_q == '0);
      reqs[0].first = prev_q - 1'b1;
      reqs[1].first = chunk_q - 1'b1;
      req_count = 3'd2;
    end
  end

  // the next group of the walk
  logic at_last_group;
  logic [ClassW-1:0] last_index;
  assign at_last_group = last_group_q;
  assign last_index = resolution ? param_q.classes - 1'b1 : ClassW'(param_q.layers_m1);

  // A cached word is taken only once it has been read, and the zero of a first
  // layer needs no read.
  logic cache_take;
  assign cache_take  = (state_q == W_CACHE) && req_ready_i && (cache_zero_q || cache_valid);
  assign cache_ready = cache_take && !cache_zero_q;

  // the run of the item about to go out starts with its record
  logic to_item;
  assign to_item   = selected && (!portions_q || portion_keep);
  assign run_start = (state_q == W_RAMRD) && to_item && cache_mode && (next_count != '0);
  assign run_first = ram_rdata.len_base + run_offset;
  assign run_words = next_count - ClassW'(cache_zero);

  logic advance;
  always_comb begin
    advance = 1'b0;
    unique case (state_q)
      W_SCAN:  advance = !selected;
      W_RAMRD: advance = !selected || (portions_q && !portion_keep);
      W_ITEM:  advance = item_ready_i && (req_count == '0);
      W_REQ:   advance = req_ready_i && (3'(req_index_q) + 3'd1 == req_count_q);
      W_CACHE: advance = cache_take && (cache_left_q == '0);
      default: advance = 1'b0;
    endcase
  end
  assign read_ahead = advance && writing_q &&
      ((state_q == W_ITEM) || (state_q == W_REQ) || (state_q == W_CACHE));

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
      chunk_q <= '0;
      prev_q <= '0;
      reqs_q <= '0;
      req_count_q <= '0;
      req_index_q <= '0;
      len_next_q <= '0;
      cache_left_q <= '0;
      cache_zero_q <= 1'b0;
      read_en_q <= 1'b0;
      read_addr_q <= '0;
    end else begin
      store_q <= 1'b0;
      unique case (state_q)
        W_IDLE: begin
          group_q <= '0;
          last_group_q <= (groups_q == (GroupW + 1)'(1));
          row_q <= '0;
          col_q <= '0;
          base_q <= '0;
          portions_q <= 1'b0;
          // The RAM address is loaded on a start only. Loaded like group_q,
          // synthesis would merge the two registers again.
          if (start_size_i) begin
            param_q    <= param_i;
            writing_q  <= 1'b0;
            groups_q   <= '0;
            ram_addr_q <= '0;
            len_next_q <= '0;
            state_q    <= W_TAKE;
          end else if (start_write_i) begin
            writing_q   <= 1'b1;
            ram_addr_q  <= '0;
            read_en_q   <= 1'b1;
            read_addr_q <= '0;
            state_q     <= W_SCAN;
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

        W_SCAN: begin
          if (selected) state_q <= W_RAMRD;
        end

        W_RAMRD: begin
          rec_q <= ram_rdata;
          chunk_q <= resolution ? portion_chunk : layer_count;
          prev_q <= layer_prev;
          last_q <= at_last_group;
          read_addr_q <= next_addr;
          if (to_item) state_q <= W_ITEM;
        end

        W_ITEM: begin
          if (item_ready_i) begin
            reqs_q <= reqs;
            req_count_q <= req_count;
            req_index_q <= '0;
            cache_left_q <= cache_count - 1'b1;
            cache_zero_q <= cache_zero;
            if (req_count != '0) state_q <= cache_mode ? W_CACHE : W_REQ;
          end
        end

        W_REQ: begin
          if (req_ready_i) req_index_q <= req_index_q + 1'b1;
        end

        W_CACHE: begin
          if (cache_take && cache_left_q != '0) begin
            cache_left_q <= cache_left_q - 1'b1;
            cache_zero_q <= 1'b0;
          end
        end

        W_END: begin
          if (item_ready_i) begin
            read_en_q <= 1'b0;
            state_q   <= W_IDLE;
          end
        end

        default: state_q <= W_IDLE;
      endcase

      if (advance) begin
        if (!writing_q) begin
          group_q <= group_q + 1'b1;
          ram_addr_q <= group_q[GroupW-1:0] + 1'b1;
          base_q <= base_q + param_q.stride;
          state_q <= last_q ? W_IDLE : W_TAKE;
        end else if (!at_last_group) begin
          group_q <= group_q + 1'b1;
          ram_addr_q <= group_q[GroupW-1:0] + 1'b1;
          read_addr_q <= group_q[GroupW-1:0] + 1'b1;
          last_group_q <= (group_q + (GroupW + 1)'(2) == groups_q);
          base_q <= base_q + param_q.stride;
          if (col_q == param_q.w8_m1) begin
            col_q <= '0;
            row_q <= row_q + 1'b1;
          end else begin
            col_q <= col_q + 1'b1;
          end
          state_q <= read_ahead ? W_RAMRD : W_SCAN;
        end else begin
          group_q <= '0;
          ram_addr_q <= '0;
          read_addr_q <= '0;
          last_group_q <= (groups_q == (GroupW + 1)'(1));
          base_q <= '0;
          row_q <= '0;
          col_q <= '0;
          state_q <= read_ahead ? W_RAMRD : W_SCAN;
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
  end

  assign alloc_ready_o = (state_q == W_TAKE);

  always_comb begin
    item_o = '0;
    item_o.kind = portions_q ? ITEM_PORTION : ITEM_TABLE;
    item_o.rec = rec_q;
    item_o.index = index_q;
    item_o.base = base_q;
    item_o.last = writing_q ? at_last_group : last_q;
    if (state_q == W_END) item_o.kind = ITEM_END;
  end
  assign item_valid_o = (state_q == W_ITEM) || (state_q == W_END);

  always_comb begin
    req_o = reqs_q[req_index_q];
    if (state_q == W_CACHE) begin
      req_o = '0;
      req_o.literal = 1'b1;
      req_o.value = cache_zero_q ? '0 : cache_word;
    end
  end
  assign req_valid_o = (state_q == W_REQ) || ((state_q == W_CACHE) && (cache_zero_q || cache_valid));

  assign busy_o = (state_q != W_IDLE);

  `ITH_ASSERT_HANDSHAKE(item, item_valid_o, item_ready_i, item_o)
  `ITH_ASSERT_HANDSHAKE(req, req_valid_o, req_ready_i, req_o)
  `ITH_ASSERT(alloc_in_group_order,
              alloc_valid_i && alloc_ready_o |-> alloc_i.group == group_q[GroupW-1:0])
  `ITH_ASSERT(groups_in_range, group_q <= (GroupW + 1)'(MaxGroups))
  `ITH_ASSERT(read_address_of_group,
              state_q == W_SCAN |-> read_en_q && read_addr_q == group_q[GroupW-1:0])
  `ITH_ASSERT(
      read_ahead_of_next_group,
      read_ahead |-> read_en_q && read_addr_q == (at_last_group ? '0 : group_q[GroupW-1:0] + 1'b1))
  `ITH_ASSERT(record_read_before_use, state_q == W_RAMRD |-> $past(read_en_q) && $past(read_addr_q)
                                      == group_q[GroupW-1:0])
  // the sizing pass never places a group's words past the length store
  `ITH_ASSERT(
      length_store_fits,
      store_q && param_q.cached && rec_q.top != TopEmpty |-> 32'(rec_q.len_base) + 32'(group_words) <= LenSlots)
  `ITH_ASSERT(length_run_inside,
              state_q == W_CACHE && resolution |-> cache_left_q < group_words && !cache_zero_q)
  `ITH_ASSERT(write_address_of_group, store_q |-> ram_addr_q == group_q[GroupW-1:0])
  `ITH_ASSERT(last_group_flag,
              writing_q && state_q != W_IDLE |-> last_group_q == (group_q + 1'b1 == groups_q))
  `ITH_ASSERT(requests_fit, (state_q == W_ITEM) |-> req_count <= 3'(MaxReqs))

endmodule
