// Group loader. Jobs from the scheduler take one of eight job slots and are set
// up in a short pipeline, the band reads of the set-up jobs go out ahead under
// a read credit of whole bursts, and the map stage turns the returned bands
// into lane nodes, two per clock, group after group. Each slot claims its lane
// from acceptance to the hand-over of the bank, and only unclaimed lanes with
// a free bank are offered to the scheduler, so every group in flight has a bank
// to drain into and no group waits behind another lane's busy bank.

module ith_treeprep
  import ith_pkg::*;
  import ith_treeprep_pkg::*;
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

    input  logic [NumLanes-1:0] bank_free_i,
    output logic [NumLanes-1:0] lane_open_o
);

  `include "ith_assert.svh"

  localparam int unsigned BeatsPerBand = 8;
  localparam int unsigned SlotCntW = $clog2(JobSlots + 1);
  localparam int unsigned FifoCntW = $clog2(FifoBeats + 1);
  localparam int unsigned CreditW = $clog2(FifoBeats + 1);
  localparam int unsigned TagDepth = 16;
  localparam int unsigned ProductW = GroupW + 8;

  // ---------------------------------------------------------------------------
  // Job slots and lane claims
  // ---------------------------------------------------------------------------

  lane_job_t [JobSlots-1:0] slot_job_q;
  job_layout_t [JobSlots-1:0] slot_layout_q;
  logic [JobSlots-1:0] slot_done_q;
  logic [JobSlots-1:0][BitplaneW-1:0] slot_top_q;
  logic [JobPtrW-1:0] alloc_ptr_q, head_ptr_q;
  logic [SlotCntW-1:0] live_count_q;
  logic [SlotCntW-1:0] setup_count_q;
  logic [NumLanes-1:0] claimed_q;
  logic job_fire, ready_fire;

  logic done_valid;
  logic [JobPtrW-1:0] done_job;
  logic [BitplaneW-1:0] done_top;

  logic issue_taken;
  logic [JobPtrW-1:0] issue_ptr;

  logic setup_write;
  logic [JobPtrW-1:0] setup_write_ptr;
  lane_job_t setup_write_job;
  job_layout_t setup_write_layout;

  assign job_ready_o = (live_count_q != SlotCntW'(JobSlots));
  assign job_fire = job_valid_i && job_ready_o;
  assign lane_open_o = bank_free_i & ~claimed_q;

  assign bank_ready_valid_o = slot_done_q[head_ptr_q];
  assign bank_ready_o.job = slot_job_q[head_ptr_q];
  assign bank_ready_o.top = slot_top_q[head_ptr_q];
  assign ready_fire = bank_ready_valid_o && bank_ready_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      head_ptr_q <= '0;
      live_count_q <= '0;
      setup_count_q <= '0;
      claimed_q <= '0;
      slot_done_q <= '0;
    end else begin
      live_count_q <= live_count_q + SlotCntW'(job_fire) - SlotCntW'(ready_fire);
      setup_count_q <= setup_count_q + SlotCntW'(setup_write) - SlotCntW'(issue_taken);

      if (job_fire) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end

      if (ready_fire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
        slot_done_q[head_ptr_q] <= 1'b0;
        claimed_q[bank_ready_o.job.lane] <= 1'b0;
      end
      if (job_fire) begin
        claimed_q[job_i.lane] <= 1'b1;
      end

      if (done_valid) begin
        slot_done_q[done_job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_write) begin
      slot_job_q[setup_write_ptr] <= setup_write_job;
      slot_layout_q[setup_write_ptr] <= setup_write_layout;
    end
    if (done_valid) begin
      slot_top_q[done_job] <= done_top;
    end
  end

  // ---------------------------------------------------------------------------
  // Job setup: band sizes, band bases and the group offset g * NB * 256
  // ---------------------------------------------------------------------------

  // The low band after i halvings holds ceil(NB / 2^i) = (NB - 1) / 2^i + 1
  // bands, and the bases of the bands are these low sizes, so the layout needs
  // shifts, increments and one subtraction per band.
  logic [1:0] setup_valid_q;
  lane_job_t [1:0] setup_job_q;
  logic [1:0][JobPtrW-1:0] setup_ptr_q;
  logic [MaxLs:0][BandCntW-1:0] low_q;
  logic [ProductW-1:0] product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_valid_q <= '0;
    end else begin
      setup_valid_q <= {setup_valid_q[0], job_fire};
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      setup_job_q[0] <= job_i;
      setup_ptr_q[0] <= alloc_ptr_q;
    end
    if (setup_valid_q[0]) begin
      setup_job_q[1] <= setup_job_q[0];
      setup_ptr_q[1] <= setup_ptr_q[0];
      for (int i = 0; i <= MaxLs; i++) begin
        low_q[i] <= BandCntW'(setup_job_q[0].nb_m1 >> i) + 1'b1;
      end
      product_q <= ProductW'(setup_job_q[0].group) * ProductW'(setup_job_q[0].nb_m1);
    end
  end

  always_comb begin
    int ls;
    ls = int'(setup_job_q[1].ls);
    setup_write = setup_valid_q[1];
    setup_write_ptr = setup_ptr_q[1];
    setup_write_job = setup_job_q[1];
    setup_write_layout = '0;
    setup_write_layout.offset = OffsetW'(product_q + ProductW'(setup_job_q[1].group)) << 8;
    for (int b = 0; b <= MaxLs; b++) begin
      if (b == 0) begin
        setup_write_layout.size[b] = low_q[ls];
      end else if (b <= ls) begin
        setup_write_layout.size[b] = low_q[ls-b] - low_q[ls+1-b];
        setup_write_layout.base[b] = low_q[ls+1-b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Band reads under credit
  // ---------------------------------------------------------------------------

  logic issue_valid, issue_ready;
  mem_req_t issue_req;
  band_tag_t issue_tag;
  logic [CreditW-1:0] credits_q;
  logic credit_ok;
  logic req_fire;
  logic tag_in_ready, tag_valid, tag_ready;
  band_tag_t tag;
  logic beat_valid, beat_ready, beat_fire;
  logic fifo_in_ready;
  logic [FifoCntW-1:0] fifo_count;
  mem_rdata_t beat;

  ith_treeprep_issue u_issue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(setup_count_q != '0),
      .job_taken_o(issue_taken),
      .job_ptr_o  (issue_ptr),
      .job_i      (slot_job_q[issue_ptr]),
      .layout_i   (slot_layout_q[issue_ptr]),
      .req_valid_o(issue_valid),
      .req_ready_i(issue_ready),
      .req_o      (issue_req),
      .tag_o      (issue_tag)
  );

  assign credit_ok = (credits_q >= CreditW'(BeatsPerBand));
  assign rd_req_valid_o = issue_valid && credit_ok && tag_in_ready;
  assign issue_ready = rd_req_ready_i && credit_ok && tag_in_ready;
  assign rd_req_o = issue_req;
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign beat_fire = beat_valid && beat_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(FifoBeats);
    end else begin
      credits_q <= credits_q - (req_fire ? CreditW'(BeatsPerBand) : '0) + CreditW'(beat_fire);
    end
  end

  ith_fifo #(
      .Width($bits(band_tag_t)),
      .Depth(TagDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_fire),
      .in_ready_o (tag_in_ready),
      .in_data_i  (issue_tag),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_ready),
      .out_data_o (tag),
      // verilator lint_off PINCONNECTEMPTY
      // the credit bounds the tags in flight
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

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
  // Maps and nodes
  // ---------------------------------------------------------------------------

  ith_treeprep_map u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .tag_valid_i (tag_valid),
      .tag_ready_o (tag_ready),
      .tag_i       (tag),
      .node_valid_o(node_valid_o),
      .node_o      (node_o),
      .node_lane_o (node_lane_o),
      .done_valid_o(done_valid),
      .done_job_o  (done_job),
      .done_top_o  (done_top),
      .bank_free_i (bank_free_i)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ITH_ASSERT_HANDSHAKE(rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ITH_ASSERT_HANDSHAKE(bank_ready, bank_ready_valid_o, bank_ready_ready_i, bank_ready_o)
  `ITH_ASSERT(job_context_in_range, job_valid_i |-> (32'(job_i.ctx) < NumCtx))
  `ITH_ASSERT(job_to_unclaimed_lane, job_fire |-> !claimed_q[job_i.lane])
  `ITH_ASSERT(fifo_takes_read_data, rd_data_valid_i |-> fifo_in_ready)
  `ITH_ASSERT(read_data_has_room, rd_data_valid_i |-> (fifo_count < FifoCntW'(FifoBeats)))
  `ITH_ASSERT(credits_bounded, credits_q <= CreditW'(FifoBeats))
  `ITH_ASSERT(tags_bounded_by_credit, req_fire |-> tag_in_ready)
  `ITH_ASSERT(slots_bounded, live_count_q <= SlotCntW'(JobSlots))
  `ITH_ASSERT(setup_within_live, setup_count_q <= live_count_q)
  `ITH_ASSERT(done_once, done_valid |-> !slot_done_q[done_job])
  `ITH_ASSERT(nodes_to_claimed_lane, node_valid_o[0] |-> claimed_q[node_lane_o])

endmodule
