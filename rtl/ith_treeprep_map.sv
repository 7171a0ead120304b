// Map stage of treeprep. Bands arrive in the order they were requested, each
// with its tag, and we round every word to sign and magnitude, build the
// descendant and grand-descendant bit-length maps (spatial maps inside the
// band's 8x8 block, spectral maps through a per-band table of the LL
// positions), and drain the nodes two per clock to the lane named in the tag.
// Groups follow each other without a gap, so the band table is rewritten by
// the next group only after every band that reads it has been merged.

module ith_treeprep_map
  import ith_pkg::*;
  import ith_treeprep_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  mem_rdata_t beat_i,

    input  logic      tag_valid_i,
    output logic      tag_ready_o,
    input  band_tag_t tag_i,

    output logic  [      1:0] node_valid_o,
    output node_t [      1:0] node_o,
    output logic  [LaneW-1:0] node_lane_o,

    // a group's last node pair has left, with the group's top bit-plane
    output logic                 done_valid_o,
    output logic [  JobPtrW-1:0] done_job_o,
    output logic [BitplaneW-1:0] done_top_o,

    input logic [NumLanes-1:0] bank_free_i
);

  `include "ith_assert.svh"

  localparam int unsigned Positions = 64;
  localparam int unsigned WordsPerBeat = AxiDataW / WordW;
  localparam int unsigned BeatsPerBand = Positions / WordsPerBeat;
  localparam int unsigned BeatIndexW = $clog2(BeatsPerBand);
  localparam int unsigned PairIndexW = $clog2(Positions / 2);
  localparam int unsigned MapW = 2 * NbitsW;

  typedef logic [NbitsW-1:0] nb_t;

  typedef struct packed {
    logic            sign;
    logic [MagW-1:0] mag;
    nb_t             bits;
  } coef_t;

  function automatic nb_t bits_max(input nb_t a, input nb_t b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Band collection and rounding
  // ---------------------------------------------------------------------------

  coef_t [Positions-1:0] band_buf_q, map_coef_q;
  logic band_full_q;
  logic [BeatIndexW-1:0] beat_index_q;
  logic band_take;
  logic beat_fire;

  function automatic coef_t round_word(input logic [WordW-1:0] word, input filter_e filter);
    logic [WordW-1:0] magnitude;
    logic [WordW-1:0] rounded;
    magnitude = word[WordW-1] ? (~word + 1'b1) : word;
    rounded = (filter == FILTER_97) ? ((magnitude + WordW'(16)) >> FracW) : magnitude;
    round_word.mag = rounded[MagW-1:0];
    round_word.sign = word[WordW-1] && (rounded != '0);
    round_word.bits = nbits(rounded[MagW-1:0]);
  endfunction

  assign beat_ready_o = !band_full_q;
  assign beat_fire = beat_valid_i && beat_ready_o;

  // A read error halts the context through the memory unit's error event, and
  // the lane result of this group is then dropped by its epoch, so the word is
  // coded as it came.
  logic unused_read_error;
  assign unused_read_error = beat_i.err;

  // the filter is needed only while the band is collected
  logic unused_map_filter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_full_q  <= 1'b0;
      beat_index_q <= '0;
    end else begin
      if (beat_fire) begin
        beat_index_q <= beat_index_q + 1'b1;
        if (beat_index_q == BeatIndexW'(BeatsPerBand - 1)) begin
          band_full_q <= 1'b1;
        end
      end
      if (band_take) begin
        band_full_q <= 1'b0;
      end
    end
  end

  // the band being collected is the one at the head of the tag queue
  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        band_buf_q[WordsPerBeat*beat_index_q+w] <=
            round_word(beat_i.data[WordW*w+:WordW], tag_i.filter);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spatial maps of one band
  // ---------------------------------------------------------------------------

  // child j (0 to 3) of local position p at a given Lxy, or NoChild
  localparam int unsigned NoChild = Positions;

  function automatic int spatial_child(input int p, input int lxy, input int j);
    int y, x, size, level;
    y = p / 8;
    x = p % 8;
    if (lxy == 0) return NoChild;
    size = 8 >> lxy;
    if (y < size && x < size) begin
      if (j == 0) return y * 8 + x + size;
      if (j == 1) return (y + size) * 8 + x;
      if (j == 2) return (y + size) * 8 + x + size;
      return NoChild;
    end
    level = 1;
    for (int l = 1; l <= lxy; l++) begin
      if (y < (16 >> l) && x < (16 >> l)) level = l;
    end
    if (level == 1) return NoChild;
    return (2 * y + j / 2) * 8 + 2 * x + j % 2;
  endfunction

  // Gather passes for every Lxy (constant child indices), the third from flops
  nb_t [Positions-1:0] half_desc_q;
  nb_t [MaxLxy:0][Positions-1:0] desc_by_lxy, grand_by_lxy;
  nb_t [MaxLxy:0][3:0][Positions-1:0] desc_pass, grand_pass;

  for (genvar lxy = 0; lxy <= MaxLxy; lxy++) begin : g_lxy
    for (genvar p = 0; p < Positions; p++) begin : g_pos
      assign desc_pass[lxy][0][p]  = '0;
      assign grand_pass[lxy][0][p] = '0;
      for (genvar pass = 1; pass <= 3; pass++) begin : g_pass
        nb_t [3:0] child_desc, child_max;
        for (genvar j = 0; j < 4; j++) begin : g_child
          localparam int Child = spatial_child(p, lxy, j);
          if (Child == NoChild) begin : g_none
            assign child_desc[j] = '0;
            assign child_max[j]  = '0;
          end else begin : g_some
            assign child_desc[j] = (pass == 3) ? half_desc_q[Child] : desc_pass[lxy][pass-1][Child];
            assign child_max[j] = bits_max(
                (pass == 3) ? map_coef_q[Child].bits : band_buf_q[Child].bits, child_desc[j]
            );
          end
        end
        assign desc_pass[lxy][pass][p] = bits_max(
            bits_max(child_max[0], child_max[1]), bits_max(child_max[2], child_max[3])
        );
        assign grand_pass[lxy][pass][p] = bits_max(
            bits_max(child_desc[0], child_desc[1]), bits_max(child_desc[2], child_desc[3])
        );
      end
      assign desc_by_lxy[lxy][p]  = desc_pass[lxy][3][p];
      assign grand_by_lxy[lxy][p] = grand_pass[lxy][3][p];
    end
  end

  // ---------------------------------------------------------------------------
  // Map pipeline: spatial maps, spectral children reads, merge
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MAP_IDLE,
    MAP_READ,
    MAP_MERGE,
    MAP_HOLD
  } map_state_e;

  map_state_e map_state_q;
  band_tag_t map_tag_q;
  assign unused_map_filter = ^map_tag_q.filter;
  logic map_load_q;
  nb_t [Positions-1:0] map_desc_q, map_grand_q;
  logic [ChildCntW-1:0] read_index_q;
  logic [ChildCntW-1:0] recv_index_q;
  logic table_read_pending_q;
  logic [Positions*MapW-1:0] table_rdata;
  logic [MaxSpecChildren-1:0][Positions*MapW-1:0] child_word_q;
  logic table_we;
  logic table_re;
  logic [Positions*MapW-1:0] table_wdata;

  // output ping-pong buffers
  logic [1:0] out_full_q;
  logic out_fill_sel_q;
  logic out_drain_sel_q;
  logic out_fill;

  assign band_take = band_full_q && (map_state_q == MAP_IDLE);
  assign tag_ready_o = band_take;
  assign out_fill = (map_state_q == MAP_HOLD) && !out_full_q[out_fill_sel_q];
  assign table_re = (map_state_q == MAP_READ) && (read_index_q < map_tag_q.child_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_state_q <= MAP_IDLE;
      map_tag_q <= '0;
      read_index_q <= '0;
      recv_index_q <= '0;
      table_read_pending_q <= 1'b0;
      map_load_q <= 1'b0;
    end else begin
      map_load_q <= band_take;
      table_read_pending_q <= table_re;
      unique case (map_state_q)
        MAP_IDLE: begin
          if (band_take) begin
            map_tag_q <= tag_i;
            read_index_q <= '0;
            recv_index_q <= '0;
            map_state_q <= MAP_READ;
          end
        end

        // up to three child words from the band table, one per cycle
        MAP_READ: begin
          if (table_re) begin
            read_index_q <= read_index_q + 1'b1;
          end
          if (table_read_pending_q) begin
            recv_index_q <= recv_index_q + 1'b1;
          end
          if (read_index_q == map_tag_q.child_count && !table_read_pending_q) begin
            map_state_q <= MAP_MERGE;
          end
        end

        MAP_MERGE: begin
          map_state_q <= MAP_HOLD;
        end

        MAP_HOLD: begin
          if (out_fill) begin
            map_state_q <= MAP_IDLE;
          end
        end

        default: map_state_q <= MAP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (band_take) begin
      map_coef_q  <= band_buf_q;
      half_desc_q <= desc_pass[tag_i.lxy][2];
    end
    if (map_load_q) begin
      map_desc_q  <= desc_by_lxy[map_tag_q.lxy];
      map_grand_q <= grand_by_lxy[map_tag_q.lxy];
    end
    if (table_read_pending_q) begin
      child_word_q[recv_index_q] <= table_rdata;
    end
  end

  // spectral merge of the LL positions
  nb_t [Positions-1:0] merged_desc, merged_grand;
  logic [Positions*MapW-1:0] merged_word;

  always_comb begin
    int  ll_size;
    nb_t child_max;
    nb_t child_desc;
    ll_size = 8 >> map_tag_q.lxy;
    child_max = '0;
    child_desc = '0;
    merged_desc = map_desc_q;
    merged_grand = map_grand_q;
    merged_word = '0;
    for (int p = 0; p < Positions; p++) begin
      if ((p / 8) < ll_size && (p % 8) < ll_size) begin
        for (int c = 0; c < MaxSpecChildren; c++) begin
          child_max  = child_word_q[c][MapW*p+NbitsW+:NbitsW];
          child_desc = child_word_q[c][MapW*p+:NbitsW];
          if (c < int'(map_tag_q.child_count)) begin
            if (child_max > merged_desc[p]) merged_desc[p] = child_max;
            if (child_desc > merged_grand[p]) merged_grand[p] = child_desc;
          end
        end
        merged_word[MapW*p+:NbitsW] = merged_desc[p];
        merged_word[MapW*p+NbitsW+:NbitsW] =
            (map_coef_q[p].bits > merged_desc[p]) ? map_coef_q[p].bits : merged_desc[p];
      end
    end
  end

  assign table_we = (map_state_q == MAP_MERGE);
  assign table_wdata = merged_word;

  ith_ram_1r1w #(
      .Depth(MaxBands),
      .Width(Positions * MapW)
  ) u_band_table (
      .clk_i  (clk_i),
      .we_i   (table_we),
      .waddr_i(map_tag_q.band),
      .wdata_i(table_wdata),
      .re_i   (table_re),
      .raddr_i(map_tag_q.child_band[read_index_q]),
      .rdata_o(table_rdata)
  );

  // ---------------------------------------------------------------------------
  // Output buffers, two nodes per clock to the band's lane
  // ---------------------------------------------------------------------------

  logic [PairIndexW-1:0] drain_index_q;
  logic drain_active;
  logic [1:0][LaneW-1:0] out_lane_q;
  logic [1:0][JobPtrW-1:0] out_job_q;
  logic [1:0] out_last_q;
  node_t [1:0][Positions-1:0] out_node;

  // the drain waits for the lane's idle bank
  assign drain_active = out_full_q[out_drain_sel_q] && bank_free_i[out_lane_q[out_drain_sel_q]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_full_q <= '0;
      out_fill_sel_q <= 1'b0;
      out_drain_sel_q <= 1'b0;
      drain_index_q <= '0;
      out_lane_q <= '0;
      out_job_q <= '0;
      out_last_q <= '0;
    end else begin
      if (out_fill) begin
        out_full_q[out_fill_sel_q] <= 1'b1;
        out_fill_sel_q <= !out_fill_sel_q;
        out_lane_q[out_fill_sel_q] <= map_tag_q.lane;
        out_job_q[out_fill_sel_q] <= map_tag_q.job;
        out_last_q[out_fill_sel_q] <= (map_tag_q.band == '0);
      end

      if (drain_active) begin
        drain_index_q <= drain_index_q + 1'b1;
        if (drain_index_q == PairIndexW'(Positions / 2 - 1)) begin
          out_full_q[out_drain_sel_q] <= 1'b0;
          out_drain_sel_q <= !out_drain_sel_q;
        end
      end
    end
  end

  // Both buffers are written with constant indices; a dynamic index into the
  // whole ping-pong array makes elaboration very slow.
  for (genvar half = 0; half < 2; half++) begin : g_out_buffer
    node_t [Positions-1:0] buffer_q;

    always_ff @(posedge clk_i) begin
      if (out_fill && out_fill_sel_q == 1'(half)) begin
        for (int p = 0; p < Positions; p++) begin
          buffer_q[p].addr <= GaddrW'({map_tag_q.band, 6'(p)});
          buffer_q[p].sign <= map_coef_q[p].sign;
          buffer_q[p].mag  <= map_coef_q[p].mag;
          buffer_q[p].dnb  <= merged_desc[p];
          buffer_q[p].gnb  <= merged_grand[p];
        end
      end
    end

    assign out_node[half] = buffer_q;
  end

  // Output pair register. The pair selected from the buffers is registered
  // here and again in every lane, so the drain index drives no bank RAM.
  logic node_valid_q;
  node_t [1:0] node_q;
  logic [LaneW-1:0] node_lane_q;
  logic [JobPtrW-1:0] node_job_q;
  logic node_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= 1'b0;
      node_last_q  <= 1'b0;
      node_lane_q  <= '0;
      node_job_q   <= '0;
    end else begin
      node_valid_q <= drain_active;
      if (drain_active) begin
        node_last_q <= out_last_q[out_drain_sel_q] &&
            (drain_index_q == PairIndexW'(Positions / 2 - 1));
        node_lane_q <= out_lane_q[out_drain_sel_q];
        node_job_q  <= out_job_q[out_drain_sel_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_active) begin
      node_q[0] <= out_node[out_drain_sel_q][{drain_index_q, 1'b0}];
      node_q[1] <= out_node[out_drain_sel_q][{drain_index_q, 1'b1}];
    end
  end

  assign node_valid_o = {2{node_valid_q}};
  assign node_o = node_q;
  assign node_lane_o = node_lane_q;

  // ---------------------------------------------------------------------------
  // Top bit-plane of each group
  // ---------------------------------------------------------------------------

  nb_t max_bits_q;
  nb_t group_bits;

  assign group_bits = bits_max(max_bits_q, bits_max(nbits(node_q[0].mag), nbits(node_q[1].mag)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_bits_q <= '0;
    end else if (node_valid_q) begin
      max_bits_q <= node_last_q ? '0 : group_bits;
    end
  end

  assign done_valid_o = node_valid_q && node_last_q;
  assign done_job_o = node_job_q;
  assign done_top_o = (group_bits == '0) ? TopEmpty : BitplaneW'(group_bits - 1'b1);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT(beat_has_tag, beat_valid_i |-> tag_valid_i)
  `ITH_ASSERT(take_has_tag, band_take |-> tag_valid_i)
  `ITH_ASSERT(burst_ends_on_band,
              beat_fire |-> (beat_i.last == (beat_index_q == BeatIndexW'(BeatsPerBand - 1))))
  `ITH_ASSERT(bank_free_while_writing, node_valid_o[0] |-> bank_free_i[node_lane_o])
  `ITH_ASSERT(maps_before_merge, map_load_q |-> map_state_q == MAP_READ)
  `ITH_ASSERT(reads_within_children, table_re |-> read_index_q < ChildCntW'(MaxSpecChildren))

endmodule
