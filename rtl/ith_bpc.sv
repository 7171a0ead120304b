// Eight set-partitioning coder lanes. Bank fills and ready records are routed
// to the lane they name. Cutoffs and done records of the lanes are merged
// round robin, and so are their coded-store bursts, one whole burst at a time.
// Write responses come back in order, so a queue of lane numbers routes each
// one to its lane.

module ith_bpc
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // treeprep bank fill (two nodes per clock) and ready
    input  logic        [         1:0] node_valid_i,
    input  node_t       [         1:0] node_i,
    input  logic        [   LaneW-1:0] node_lane_i,
    input  logic                       bank_ready_valid_i,
    output logic                       bank_ready_ready_o,
    input  bank_ready_t                bank_ready_i,
    output logic        [NumLanes-1:0] bank_free_o,
    // per-lane arithmetic coders
    output logic        [NumLanes-1:0] mq_op_valid_o,
    input  logic        [NumLanes-1:0] mq_op_ready_i,
    output mq_op_t      [NumLanes-1:0] mq_op_o,
    input  logic        [NumLanes-1:0] mq_byte_valid_i,
    output logic        [NumLanes-1:0] mq_byte_ready_o,
    input  mq_byte_t    [NumLanes-1:0] mq_byte_i,
    input  logic        [NumLanes-1:0] mq_len_valid_i,
    output logic        [NumLanes-1:0] mq_len_ready_o,
    input  mq_len_t     [NumLanes-1:0] mq_len_i,
    input  logic        [NumLanes-1:0] mq_flush_done_i,
    // coded store writes
    output logic                       wr_req_valid_o,
    input  logic                       wr_req_ready_i,
    output mem_req_t                   wr_req_o,
    output logic                       wr_data_valid_o,
    input  logic                       wr_data_ready_i,
    output mem_wdata_t                 wr_data_o,
    input  logic                       wr_done_i,
    input  logic                       wr_err_i,
    // results
    output logic                       cut_valid_o,
    input  logic                       cut_ready_i,
    output cutoff_t                    cut_o,
    output logic                       done_valid_o,
    input  logic                       done_ready_i,
    output lane_done_t                 done_o
);

  `include "ith_assert.svh"

  logic [NumLanes-1:0] ready_valid, ready_ready;
  logic [NumLanes-1:0] req_valid, req_ready, data_valid, data_ready, write_done;
  mem_req_t   [NumLanes-1:0] req;
  mem_wdata_t [NumLanes-1:0] data;
  logic [NumLanes-1:0] cut_valid, cut_ready, done_valid, done_ready;
  cutoff_t [NumLanes-1:0] cut;
  lane_done_t [NumLanes-1:0] done;

  logic [NumLanes-1:0] fill_pending;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    logic [1:0] fill_d, fill_q;
    node_t [1:0] fill_node_q;

    // Each lane registers its own copy of the node pair, so the treeprep
    // output register drives eight loads and not every bank RAM of the block.
    assign fill_d = node_valid_i & {2{node_lane_i == LaneW'(l)}};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q <= '0;
      end else begin
        fill_q <= fill_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_d != '0) begin
        fill_node_q <= node_i;
      end
    end

    // The ready record waits for the last pair still in the register, because
    // it switches the lane to its other bank.
    assign fill_pending[l] = (fill_q != '0);
    assign ready_valid[l] = bank_ready_valid_i && (bank_ready_i.job.lane == LaneW'(l)) &&
        !fill_pending[l];

    ith_bpc_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .node_valid_i   (fill_q),
        .node_i         (fill_node_q),
        .ready_valid_i  (ready_valid[l]),
        .ready_ready_o  (ready_ready[l]),
        .ready_i        (bank_ready_i),
        .bank_free_o    (bank_free_o[l]),
        .mq_op_valid_o  (mq_op_valid_o[l]),
        .mq_op_ready_i  (mq_op_ready_i[l]),
        .mq_op_o        (mq_op_o[l]),
        .mq_byte_valid_i(mq_byte_valid_i[l]),
        .mq_byte_ready_o(mq_byte_ready_o[l]),
        .mq_byte_i      (mq_byte_i[l]),
        .mq_len_valid_i (mq_len_valid_i[l]),
        .mq_len_ready_o (mq_len_ready_o[l]),
        .mq_len_i       (mq_len_i[l]),
        .mq_flush_done_i(mq_flush_done_i[l]),
        .wr_req_valid_o (req_valid[l]),
        .wr_req_ready_i (req_ready[l]),
        .wr_req_o       (req[l]),
        .wr_data_valid_o(data_valid[l]),
        .wr_data_ready_i(data_ready[l]),
        .wr_data_o      (data[l]),
        .wr_done_i      (write_done[l]),
        .cut_valid_o    (cut_valid[l]),
        .cut_ready_i    (cut_ready[l]),
        .cut_o          (cut[l]),
        .done_valid_o   (done_valid[l]),
        .done_ready_i   (done_ready[l]),
        .done_o         (done[l])
    );
  end

  assign bank_ready_ready_o = ready_ready[bank_ready_i.job.lane] &&
      !fill_pending[bank_ready_i.job.lane];

  // ---------------------------------------------------------------------------
  // Cutoffs and done records
  // ---------------------------------------------------------------------------

  // rda builds one hull at a time, so the records of a group leave together:
  // once a lane's first record is granted, the merge stays with that lane until
  // its last record
  logic cut_locked_q;
  logic [LaneW-1:0] cut_owner_q;
  logic [NumLanes-1:0] cut_valid_open;

  always_comb begin
    cut_valid_open = cut_valid;
    if (cut_locked_q) cut_valid_open = cut_valid & (NumLanes'(1) << cut_owner_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_locked_q <= 1'b0;
      cut_owner_q  <= '0;
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (cut_valid[l] && cut_ready[l]) begin
          cut_locked_q <= !cut[l].last;
          cut_owner_q  <= LaneW'(l);
        end
      end
    end
  end

  `ITH_ASSERT(cut_group_stays_together,
              cut_locked_q |-> ((cut_ready & ~(NumLanes'(1) << cut_owner_q)) == '0))

  // A lane's done record waits while the merge still holds a cutoff of that
  // lane, so rda sees every cutoff of a group before the scheduler its record.
  logic [LaneW-1:0] cut_index;
  logic [NumLanes-1:0] done_valid_open;

  always_comb begin
    done_valid_open = done_valid;
    if (cut_valid_o) done_valid_open[cut_index] = 1'b0;
  end

  ith_bpc_arb #(
      .Width ($bits(cutoff_t)),
      .Inputs(NumLanes)
  ) u_cut_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cut_valid_open),
      .in_ready_o (cut_ready),
      .in_data_i  (cut),
      .out_valid_o(cut_valid_o),
      .out_ready_i(cut_ready_i),
      .out_data_o (cut_o),
      .out_index_o(cut_index)
  );

  ith_bpc_arb #(
      .Width ($bits(lane_done_t)),
      .Inputs(NumLanes)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_valid_open),
      .in_ready_o (done_ready),
      .in_data_i  (done),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      // verilator lint_off PINCONNECTEMPTY
      // records carry their own lane fields
      .out_index_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Coded store writes
  // ---------------------------------------------------------------------------

  // One lane owns the write channels from its request to its last data beat,
  // so the data of a burst is never interleaved with another lane's.
  logic lock_q, req_sent_q;
  logic [LaneW-1:0] lock_lane_q, pick;
  logic any, pending_ready, pending_valid;
  logic [LaneW-1:0] pending_lane;

  always_comb begin
    pick = lock_lane_q;
    any  = 1'b0;
    for (int i = NumLanes; i >= 1; i--) begin
      if (req_valid[lock_lane_q+LaneW'(i)]) begin
        pick = lock_lane_q + LaneW'(i);
        any  = 1'b1;
      end
    end
  end

  assign wr_req_valid_o = lock_q && !req_sent_q && req_valid[lock_lane_q];
  assign wr_req_o = req[lock_lane_q];
  assign wr_data_valid_o = lock_q && req_sent_q && data_valid[lock_lane_q];
  assign wr_data_o = data[lock_lane_q];

  always_comb begin
    req_ready = '0;
    data_ready = '0;
    req_ready[lock_lane_q] = lock_q && !req_sent_q && wr_req_ready_i;
    data_ready[lock_lane_q] = lock_q && req_sent_q && wr_data_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q      <= 1'b0;
      req_sent_q  <= 1'b0;
      lock_lane_q <= '0;
    end else if (!lock_q) begin
      if (any && pending_ready) begin
        lock_q      <= 1'b1;
        lock_lane_q <= pick;
      end
    end else if (wr_req_valid_o && wr_req_ready_i) begin
      req_sent_q <= 1'b1;
    end else if (wr_data_valid_o && wr_data_ready_i && wr_data_o.last) begin
      lock_q     <= 1'b0;
      req_sent_q <= 1'b0;
    end
  end

  // lanes of the writes awaiting their response
  ith_fifo #(
      .Width(LaneW),
      .Depth(MaxOutstanding)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_req_valid_o && wr_req_ready_i),
      .in_ready_o (pending_ready),
      .in_data_i  (lock_lane_q),
      .out_valid_o(pending_valid),
      .out_ready_i(wr_done_i),
      .out_data_o (pending_lane),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy not needed, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    write_done = '0;
    write_done[pending_lane] = wr_done_i && pending_valid;
  end

  // wr_err_i is logged by the memory unit against the context; lanes ignore it
  logic unused_err;
  assign unused_err = wr_err_i;

  `ITH_ASSERT_INIT(ctx_fits, NumCtx <= MaxCtx)
  `ITH_ASSERT(done_has_write, wr_done_i |-> pending_valid)
  `ITH_ASSERT(ready_to_free_lane,
              bank_ready_valid_i && bank_ready_ready_o |-> bank_free_o[bank_ready_i.job.lane])
  `ITH_ASSERT(lock_has_room, wr_req_valid_o |-> pending_ready)
  `ITH_ASSERT_HANDSHAKE(wr_req, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ITH_ASSERT_HANDSHAKE(wr_data, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `ITH_ASSERT_HANDSHAKE(bank_ready_in, bank_ready_valid_i, bank_ready_ready_o, bank_ready_i)
  `ITH_ASSERT_KNOWN(cut_valid_known, cut_valid_o)
  `ITH_ASSERT_KNOWN(done_valid_known, done_valid_o)
  `ITH_ASSERT_KNOWN(wr_valid_known, wr_req_valid_o)

endmodule
