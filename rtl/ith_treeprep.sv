// Group loader. We read a group's bands from the coefficient store in
// descending spectral index, round each word to sign and magnitude, and build
// the descendant and grand-descendant bit-length maps on the fly: spatial maps
// inside each band's 8x8 block, spectral maps through a per-band table of the LL
// positions, which is complete for every child band because children always
// have a higher index. Nodes go to the lane's idle bank at two per clock.

module ith_treeprep
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4,
    parameter int unsigned FifoBeats = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  lane_job_t job_i,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output mem_req_t   rd_req_o,
    input  logic       rd_data_valid_i,
    input  mem_rdata_t rd_data_i,

    output logic  [      1:0] node_valid_o,
    output node_t [      1:0] node_o,
    output logic  [LaneW-1:0] node_lane_o,

    output logic        bank_ready_valid_o,
    input  logic        bank_ready_ready_i,
    output bank_ready_t bank_ready_o,

    input logic [NumLanes-1:0] bank_free_i
);

  `include "ith_assert.svh"

  localparam int unsigned Positions = 64;
  localparam int unsigned WordsPerBeat = AxiDataW / WordW;
  localparam int unsigned BeatsPerBand = Positions / WordsPerBeat;
  localparam int unsigned FifoCntW = $clog2(FifoBeats + 3);
  localparam int unsigned CreditW = $clog2(FifoBeats + 1);
  localparam int unsigned MapW = 2 * NbitsW;
  localparam int unsigned BandsW = BandCntW;
  localparam int unsigned MaxSpecChildren = 3;

  typedef logic [NbitsW-1:0] nb_t;

  typedef struct packed {
    logic            sign;
    logic [MagW-1:0] mag;
    nb_t             bits;
  } coef_t;

  // ---------------------------------------------------------------------------
  // Job and band structure
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_SETUP,
    JOB_WAIT_BANK,
    JOB_RUN,
    JOB_READY
  } job_state_e;

  job_state_e job_state_q;
  lane_job_t job_q;
  logic [2:0] setup_step_q;
  logic [BandsW-1:0] nb_q;
  logic [OffsetW-1:0] group_offset_q;
  logic [OffsetW-1:0] product_q;
  logic [OffsetW-1:0] mult_group_q;
  logic [BandsW-1:0] mult_bands_q;

  // band b: 0 is the low band, b = j is H(ls + 1 - j)
  logic [MaxLs:0][BandsW-1:0] band_size_q;
  logic [MaxLs:0][BandsW-1:0] band_base_q;
  logic [BandsW-1:0] low_size_q;

  logic all_read, all_written;
  logic run_start;
  logic [BitplaneW-1:0] top_q;
  nb_t max_bits_q;

  assign job_ready_o = (job_state_q == JOB_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JOB_IDLE;
      job_q <= '0;
      setup_step_q <= '0;
      nb_q <= '0;
      group_offset_q <= '0;
      product_q <= '0;
      mult_group_q <= '0;
      mult_bands_q <= '0;
      band_size_q <= '0;
      band_base_q <= '0;
      low_size_q <= '0;
    end else begin
      unique case (job_state_q)
        JOB_IDLE: begin
          if (job_valid_i) begin
            job_q <= job_i;
            nb_q <= BandsW'(job_i.nb_m1) + 1'b1;
            low_size_q <= BandsW'(job_i.nb_m1) + 1'b1;
            band_size_q <= '0;
            band_base_q <= '0;
            setup_step_q <= '0;
            product_q <= '0;
            mult_group_q <= OffsetW'(job_i.group);
            mult_bands_q <= BandsW'(job_i.nb_m1) + 1'b1;
            job_state_q <= JOB_SETUP;
          end
        end

        // Band sizes by repeated halving, and the group offset g * NB * 256 by
        // shift and add over the nine bits of NB.
        JOB_SETUP: begin
          if (mult_bands_q[0]) begin
            product_q <= product_q + (mult_group_q << 8);
          end
          mult_bands_q <= mult_bands_q >> 1;
          mult_group_q <= mult_group_q << 1;

          if (setup_step_q < 3'(job_q.ls)) begin
            band_size_q[3'(job_q.ls)-setup_step_q] <= low_size_q >> 1;
            low_size_q <= low_size_q - (low_size_q >> 1);
          end else if (setup_step_q == 3'(job_q.ls)) begin
            band_size_q[0] <= low_size_q;
          end
          if (setup_step_q <= 3'(job_q.ls)) begin
            setup_step_q <= setup_step_q + 1'b1;
          end

          if (mult_bands_q == '0 && setup_step_q > 3'(job_q.ls)) begin
            group_offset_q <= product_q;
            job_state_q <= JOB_WAIT_BANK;
          end
        end

        JOB_WAIT_BANK: begin
          for (int b = 1; b <= MaxLs; b++) begin
            band_base_q[b] <= band_base_q[b-1] + band_size_q[b-1];
          end
          if (run_start) begin
            job_state_q <= JOB_RUN;
          end
        end

        JOB_RUN: begin
          if (all_read && all_written) begin
            job_state_q <= JOB_READY;
          end
        end

        JOB_READY: begin
          if (bank_ready_ready_i) begin
            job_state_q <= JOB_IDLE;
          end
        end

        default: job_state_q <= JOB_IDLE;
      endcase
    end
  end

  // The band bases settle one level per cycle, so the run waits five cycles in
  // the bank wait state.
  logic [2:0] base_settle_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_settle_q <= '0;
    end else if (job_state_q != JOB_WAIT_BANK) begin
      base_settle_q <= '0;
    end else if (base_settle_q != 3'(MaxLs)) begin
      base_settle_q <= base_settle_q + 1'b1;
    end
  end

  assign run_start = (job_state_q == JOB_WAIT_BANK) && bank_free_i[job_q.lane] &&
      (base_settle_q == 3'(MaxLs));

  assign bank_ready_valid_o = (job_state_q == JOB_READY);
  assign bank_ready_o.job = job_q;
  assign bank_ready_o.top = top_q;

  // ---------------------------------------------------------------------------
  // Read requests, one burst per band, highest band first
  // ---------------------------------------------------------------------------

  logic [BandsW-1:0] read_bands_left_q;
  logic [CreditW-1:0] credits_q;
  logic req_fire;
  logic [FifoCntW-1:0] fifo_count;
  logic beat_valid, beat_ready;
  logic fifo_in_ready;
  mem_rdata_t beat;

  assign all_read = (read_bands_left_q == '0);
  assign rd_req_valid_o = (job_state_q == JOB_RUN) && !all_read && (credits_q >= CreditW'(BeatsPerBand));
  assign rd_req_o.ctx = job_q.ctx;
  assign rd_req_o.store = STORE_COEF;
  assign rd_req_o.slot = job_q.slot;
  assign rd_req_o.offset = group_offset_q + (OffsetW'(read_bands_left_q - 1'b1) << 8);
  assign rd_req_o.beats_m1 = BeatsW'(BeatsPerBand - 1);
  assign req_fire = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bands_left_q <= '0;
      credits_q <= CreditW'(FifoBeats);
    end else begin
      if (run_start) begin
        read_bands_left_q <= nb_q;
      end else if (req_fire) begin
        read_bands_left_q <= read_bands_left_q - 1'b1;
      end
      credits_q <= credits_q - (req_fire ? CreditW'(BeatsPerBand) : '0) +
          CreditW'(beat_valid && beat_ready);
    end
  end

  // Credits reserve room for whole bursts, so the read data never waits.
  ith_fifo_ram #(
      .Width($bits(mem_rdata_t)),
      .Depth(FifoBeats)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_data_valid_i),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (rd_data_i),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat),
      .count_o    (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Band collection and rounding
  // ---------------------------------------------------------------------------

  coef_t [Positions-1:0] band_buf_q, map_coef_q;
  logic band_full_q;
  logic [$clog2(BeatsPerBand)-1:0] beat_index_q;
  logic band_take;

  function automatic coef_t round_word(input logic [WordW-1:0] word, input filter_e filter);
    logic [WordW-1:0] magnitude;
    logic [WordW-1:0] rounded;
    magnitude = word[WordW-1] ? (~word + 1'b1) : word;
    rounded = (filter == FILTER_97) ? ((magnitude + WordW'(16)) >> FracW) : magnitude;
    round_word.mag = rounded[MagW-1:0];
    round_word.sign = word[WordW-1] && (rounded != '0);
    round_word.bits = nbits(rounded[MagW-1:0]);
  endfunction

  assign beat_ready = !band_full_q;

  // A read error halts the context through the memory unit's error event, and
  // the lane result of this group is then dropped by its epoch, so the word is
  // coded as it came.
  logic unused_read_error;
  assign unused_read_error = beat.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_full_q  <= 1'b0;
      beat_index_q <= '0;
    end else begin
      if (beat_valid && beat_ready) begin
        beat_index_q <= beat_index_q + 1'b1;
        if (beat_index_q == $clog2(BeatsPerBand)'(BeatsPerBand - 1)) begin
          band_full_q <= 1'b1;
        end
      end
      if (band_take) begin
        band_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid && beat_ready) begin
      for (int w = 0; w < WordsPerBeat; w++) begin
        band_buf_q[WordsPerBeat*beat_index_q+w] <=
            round_word(beat.data[WordW*w+:WordW], job_q.filter);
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
  function automatic nb_t bits_max(input nb_t a, input nb_t b);
    return (a > b) ? a : b;
  endfunction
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

  typedef enum logic [2:0] {
    MAP_IDLE,
    MAP_READ,
    MAP_MERGE,
    MAP_HOLD
  } map_state_e;

  map_state_e              map_state_q;
  logic       [BandsW-1:0] band_q;  // spectral index of the band being mapped
  logic       [   LsW-1:0] band_class_q;  // its band b
  logic       [BandsW-1:0] band_local_q;  // its index inside band b
  logic                    map_load_q;
  nb_t [Positions-1:0] map_desc_q, map_grand_q;
  logic [1:0] child_count_q;
  logic [MaxSpecChildren-1:0][BandsW-1:0] child_band_q;
  logic [1:0] read_index_q;
  logic [1:0] recv_index_q;
  logic table_read_pending_q;
  logic [Positions*MapW-1:0] table_rdata;
  logic [MaxSpecChildren-1:0][Positions*MapW-1:0] child_word_q;
  logic table_we;
  logic [Positions*MapW-1:0] table_wdata;

  // output ping-pong buffers
  logic [1:0] out_full_q;
  logic out_fill_sel_q;
  logic out_drain_sel_q;
  node_t [1:0][Positions-1:0] out_node;

  // Children of band k in the spectral tree, from its band b and index i.
  logic [1:0] next_child_count;
  logic [MaxSpecChildren-1:0][BandsW-1:0] next_child_band;
  logic [LsW-1:0] next_class;
  logic [BandsW-1:0] next_local;
  logic [BandsW-1:0] next_band;

  always_comb begin
    next_band  = nb_q - 1'b1;
    next_class = job_q.ls;
    next_local = next_band - band_base_q[job_q.ls];
    if (map_state_q != MAP_IDLE || band_q != nb_q) begin
      next_band  = band_q - 1'b1;
      next_class = band_class_q;
      next_local = band_local_q - 1'b1;
      if (band_local_q == '0) begin
        next_class = band_class_q - 1'b1;
        next_local = band_size_q[band_class_q-1'b1] - 1'b1;
      end
    end

    next_child_count = '0;
    next_child_band  = '0;
    if (next_class == '0 && job_q.ls != '0) begin
      if (next_local < band_size_q[1]) begin
        next_child_count   = 2'd1;
        next_child_band[0] = band_base_q[1] + next_local;
      end
    end else if (next_class != '0 && next_class < job_q.ls) begin
      next_child_band[0] = band_base_q[next_class+1'b1] + (next_local << 1);
      next_child_band[1] = next_child_band[0] + 1'b1;
      next_child_band[2] = next_child_band[0] + BandsW'(2);
      if ((next_local << 1) + 1'b1 < band_size_q[next_class+1'b1]) begin
        next_child_count = 2'd2;
      end else begin
        next_child_count = 2'd1;
      end
      if (next_local == band_size_q[next_class] - 1'b1 &&
          band_size_q[next_class+1'b1] == (band_size_q[next_class] << 1) + 1'b1) begin
        next_child_count = 2'd3;
      end
    end
  end

  assign band_take = band_full_q && (map_state_q == MAP_IDLE) && (job_state_q == JOB_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_state_q <= MAP_IDLE;
      band_q <= '0;
      band_class_q <= '0;
      band_local_q <= '0;
      child_count_q <= '0;
      child_band_q <= '0;
      read_index_q <= '0;
      recv_index_q <= '0;
      table_read_pending_q <= 1'b0;
    end else begin
      if (run_start) begin
        band_q <= nb_q;
      end
      table_read_pending_q <= 1'b0;
      unique case (map_state_q)
        MAP_IDLE: begin
          if (band_take) begin
            band_q <= next_band;
            band_class_q <= next_class;
            band_local_q <= next_local;
            child_count_q <= next_child_count;
            child_band_q <= next_child_band;
            read_index_q <= '0;
            recv_index_q <= '0;
            map_state_q <= MAP_READ;
          end
        end

        // up to three child words from the band table, one per cycle
        MAP_READ: begin
          if (read_index_q < child_count_q) begin
            read_index_q <= read_index_q + 1'b1;
            table_read_pending_q <= 1'b1;
          end
          if (table_read_pending_q) begin
            recv_index_q <= recv_index_q + 1'b1;
          end
          if (read_index_q == child_count_q && !table_read_pending_q) begin
            map_state_q <= MAP_MERGE;
          end
        end

        MAP_MERGE: begin
          map_state_q <= MAP_HOLD;
        end

        MAP_HOLD: begin
          if (!out_full_q[out_fill_sel_q]) begin
            map_state_q <= MAP_IDLE;
          end
        end

        default: map_state_q <= MAP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_load_q <= 1'b0;
    end else begin
      map_load_q <= band_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (band_take) begin
      map_coef_q  <= band_buf_q;
      half_desc_q <= desc_pass[job_q.lxy][2];
    end
    if (map_load_q) begin
      map_desc_q  <= desc_by_lxy[job_q.lxy];
      map_grand_q <= grand_by_lxy[job_q.lxy];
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
    ll_size = 8 >> job_q.lxy;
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
          if (c < int'(child_count_q)) begin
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
      .waddr_i(band_q[BandW-1:0]),
      .wdata_i(table_wdata),
      .re_i   ((map_state_q == MAP_READ) && (read_index_q < child_count_q)),
      .raddr_i(child_band_q[read_index_q][BandW-1:0]),
      .rdata_o(table_rdata)
  );

  // ---------------------------------------------------------------------------
  // Output to the lane bank, two nodes per clock
  // ---------------------------------------------------------------------------

  logic [4:0] drain_index_q;
  logic [BandsW-1:0] bands_written_q;
  logic drain_active;
  logic node_valid_q;
  node_t [1:0] node_q;
  nb_t pair_bits;

  assign pair_bits = bits_max(nbits(node_q[0].mag), nbits(node_q[1].mag));

  assign drain_active = out_full_q[out_drain_sel_q];
  assign all_written = (bands_written_q == nb_q) && (job_state_q == JOB_RUN) &&
      (out_full_q == '0) && !node_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_full_q <= '0;
      out_fill_sel_q <= 1'b0;
      out_drain_sel_q <= 1'b0;
      drain_index_q <= '0;
      bands_written_q <= '0;
      max_bits_q <= '0;
      top_q <= '0;
    end else begin
      if (run_start) begin
        bands_written_q <= '0;
        max_bits_q <= '0;
      end

      if (map_state_q == MAP_HOLD && !out_full_q[out_fill_sel_q]) begin
        out_full_q[out_fill_sel_q] <= 1'b1;
        out_fill_sel_q <= !out_fill_sel_q;
      end

      if (drain_active) begin
        drain_index_q <= drain_index_q + 1'b1;
        if (drain_index_q == 5'd31) begin
          out_full_q[out_drain_sel_q] <= 1'b0;
          out_drain_sel_q <= !out_drain_sel_q;
          bands_written_q <= bands_written_q + 1'b1;
        end
      end

      if (node_valid_q && pair_bits > max_bits_q) begin
        max_bits_q <= pair_bits;
      end

      if (all_written) begin
        top_q <= (max_bits_q == '0) ? TopEmpty : BitplaneW'(max_bits_q - 1'b1);
      end
    end
  end

  // Both buffers are written with constant indices; a dynamic index into the
  // whole ping-pong array makes elaboration very slow.
  for (genvar half = 0; half < 2; half++) begin : g_out_buffer
    node_t [Positions-1:0] buffer_q;

    always_ff @(posedge clk_i) begin
      if (map_state_q == MAP_HOLD && !out_full_q[half] && out_fill_sel_q == 1'(half)) begin
        for (int p = 0; p < Positions; p++) begin
          buffer_q[p].addr <= GaddrW'({band_q[BandW-1:0], 6'(p)});
          buffer_q[p].sign <= map_coef_q[p].sign;
          buffer_q[p].mag  <= map_coef_q[p].mag;
          buffer_q[p].dnb  <= merged_desc[p];
          buffer_q[p].gnb  <= merged_grand[p];
        end
      end
    end

    assign out_node[half] = buffer_q;
  end

  // output pair register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q <= 1'b0;
    end else begin
      node_valid_q <= drain_active;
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
  assign node_lane_o = job_q.lane;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT_HANDSHAKE(bank_ready, bank_ready_valid_o, bank_ready_ready_i, bank_ready_o)
  `ITH_ASSERT(job_context_in_range, job_valid_i |-> (32'(job_i.ctx) < NumCtx))
  `ITH_ASSERT(fifo_takes_read_data, rd_data_valid_i |-> fifo_in_ready)
  `ITH_ASSERT(burst_ends_on_band,
              (beat_valid && beat_ready) |-> (beat.last == (beat_index_q == $clog2(BeatsPerBand)
              '(BeatsPerBand - 1))))
  `ITH_ASSERT(read_data_has_room, rd_data_valid_i |-> (fifo_count < FifoCntW'(FifoBeats)))
  `ITH_ASSERT(credits_bounded, credits_q <= CreditW'(FifoBeats))
  `ITH_ASSERT(nodes_only_when_running, node_valid_o[0] |-> (job_state_q == JOB_RUN))
  `ITH_ASSERT(bank_free_while_writing, node_valid_o[0] |-> bank_free_i[node_lane_o])
  `ITH_ASSERT(maps_before_merge, map_load_q |-> map_state_q == MAP_READ)
  `ITH_ASSERT(band_order_descends, (map_state_q == MAP_IDLE && band_take) |-> (next_band < nb_q))

endmodule
