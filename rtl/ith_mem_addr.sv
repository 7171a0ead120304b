// Address pipeline of one AXI direction. A granted request becomes
// window base + store base + slot term + offset over five stages (the input
// window and the descriptor ring have no store term), with the
// 40-bit add split at bit 20, and then waits in the channel queue. The
// pipeline never stalls: the arbiter only grants while the queue has room
// for everything already in flight.

module ith_mem_addr
  import ith_pkg::*;
#(
    parameter  int unsigned NumCtx     = 4,
    parameter  int unsigned NumClients = 5,
    parameter  int unsigned Depth      = 8,
    localparam int unsigned ClientW    = $clog2(NumClients),
    localparam int unsigned NumStores  = 5
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  region_t  [  NumCtx-1:0]                              region_i,
    input  logic     [  NumCtx-1:0][NumStores-1:0][ OffsetW-1:0] store_base_i,
    input  logic     [  NumCtx-1:0][NumStores-1:0][ OffsetW-1:0] store_slot_i,
    input  logic     [  NumCtx-1:0][          1:0][AxiAddrW-1:0] io_base_i,
    input  logic     [  NumCtx-1:0][          1:0][ OffsetW-1:0] io_limit_i,
    input  logic                                                 in_valid_i,
    input  logic     [ ClientW-1:0]                              in_client_i,
    input  mem_req_t                                             in_req_i,
    output logic                                                 credit_o,
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output logic     [AxiAddrW-1:0]                              out_addr_o,
    output logic     [  BeatsW-1:0]                              out_beats_m1_o,
    output logic     [ ClientW-1:0]                              out_client_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned SplitW = 20;
  localparam int unsigned RelW = OffsetW + 2;
  localparam int unsigned OccW = $clog2(Depth + 1);

  typedef enum logic [1:0] {
    WINDOW_WORK  = 2'd0,
    WINDOW_RING  = 2'd1,
    WINDOW_INPUT = 2'd2,
    WINDOW_QUEUE = 2'd3
  } window_e;

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [CtxW-1:0]    ctx;
    window_e            window;
    logic [BeatsW-1:0]  beats_m1;
  } tag_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    tag_t                tag;
  } entry_t;

  logic [OccW-1:0] occupancy_q;
  logic queue_push;
  logic queue_pop;
  logic queue_ready;
  entry_t queue_in;
  entry_t queue_out;

  // stage 1: granted request
  logic s1_valid_q;
  logic [ClientW-1:0] s1_client_q;
  mem_req_t s1_req_q;

  // stage 2: selected terms
  logic s2_valid_q;
  tag_t s2_tag_q;
  logic [OffsetW-1:0] s2_base_q;
  logic [OffsetW-1:0] s2_slot_q;
  logic [OffsetW-1:0] s2_offset_q;
  logic [AxiAddrW-1:0] s2_window_q;

  // stage 3: store base plus slot term
  logic s3_valid_q;
  tag_t s3_tag_q;
  logic [OffsetW:0] s3_part_q;
  logic [OffsetW-1:0] s3_offset_q;
  logic [AxiAddrW-1:0] s3_window_q;

  // stage 4: offset inside the window
  logic s4_valid_q;
  tag_t s4_tag_q;
  logic [RelW-1:0] s4_rel_q;
  logic [AxiAddrW-1:0] s4_window_q;

  // stage 5: low half of the address
  logic s5_valid_q;
  tag_t s5_tag_q;
  logic [SplitW:0] s5_low_q;
  logic [AxiAddrW-SplitW-1:0] s5_window_high_q;
  logic [RelW-SplitW-1:0] s5_rel_high_q;

  logic [CtxIdxW-1:0] s1_ctx;
  window_e s1_window;
  logic s1_work;
  logic [$clog2(NumStores)-1:0] s1_store;
  logic [AxiAddrW-SplitW-1:0] high;

  assign s1_ctx = s1_req_q.ctx[CtxIdxW-1:0];

  always_comb begin
    case (s1_req_q.store)
      STORE_RING: s1_window = WINDOW_RING;
      STORE_INPUT: s1_window = WINDOW_INPUT;
      STORE_QUEUE: s1_window = WINDOW_QUEUE;
      default: s1_window = WINDOW_WORK;
    endcase
  end

  assign s1_work = (s1_req_q.store <= STORE_RDTAB) || (s1_req_q.store == STORE_STAGE);
  assign s1_store = (s1_req_q.store == STORE_STAGE) ? $bits(
      s1_store
  )'(NumStores - 1) : $bits(
      s1_store
  )'(s1_req_q.store[1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_req_q <= in_req_i;
    s1_client_q <= in_client_i;

    s2_tag_q <= '{
        client: s1_client_q,
        ctx: s1_req_q.ctx,
        window: s1_window,
        beats_m1: s1_req_q.beats_m1
    };
    s2_base_q <= s1_work ? store_base_i[s1_ctx][s1_store] : '0;
    s2_slot_q <= (s1_work && s1_req_q.slot[0]) ? store_slot_i[s1_ctx][s1_store] : '0;
    s2_offset_q <= s1_req_q.offset;
    case (s1_window)
      WINDOW_RING: s2_window_q <= region_i[s1_ctx].ring_base;
      WINDOW_INPUT: s2_window_q <= io_base_i[s1_ctx][0];
      WINDOW_QUEUE: s2_window_q <= io_base_i[s1_ctx][1];
      default: s2_window_q <= region_i[s1_ctx].work_base;
    endcase

    s3_tag_q <= s2_tag_q;
    s3_part_q <= {1'b0, s2_base_q} + {1'b0, s2_slot_q};
    s3_offset_q <= s2_offset_q;
    s3_window_q <= s2_window_q;

    s4_tag_q <= s3_tag_q;
    s4_rel_q <= {1'b0, s3_part_q} + RelW'(s3_offset_q);
    s4_window_q <= s3_window_q;

    s5_tag_q <= s4_tag_q;
    s5_low_q <= {1'b0, s4_window_q[SplitW-1:0]} + {1'b0, s4_rel_q[SplitW-1:0]};
    s5_window_high_q <= s4_window_q[AxiAddrW-1:SplitW];
    s5_rel_high_q <= s4_rel_q[RelW-1:SplitW];
  end

  // high half, into the channel queue
  assign high = s5_window_high_q + (AxiAddrW - SplitW)'(s5_rel_high_q) +
      (AxiAddrW - SplitW)'(s5_low_q[SplitW]);
  assign queue_push = s5_valid_q;
  assign queue_in = '{addr: {high, s5_low_q[SplitW-1:0]}, tag: s5_tag_q};

  ith_fifo #(
      .Width($bits(entry_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (queue_out),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign queue_pop = out_valid_o && out_ready_i;

  // requests in the pipeline or the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'(in_valid_i) - OccW'(queue_pop);
    end
  end

  assign credit_o = (occupancy_q < OccW'(Depth));

  assign out_addr_o = queue_out.addr;
  assign out_beats_m1_o = queue_out.tag.beats_m1;
  assign out_client_o = queue_out.tag.client;

  `ITH_ASSERT_INIT(depth_covers_pipeline, Depth >= 6)
  `ITH_ASSERT(grant_has_credit, in_valid_i |-> credit_o)
  `ITH_ASSERT(queue_never_full, queue_push |-> queue_ready)
  `ITH_ASSERT(occupancy_bound, occupancy_q <= OccW'(Depth))

`ifndef SYNTHESIS
  // The burst at the channel head lies inside the work region, ring, input
  // window or descriptor ring it was built from. This is the property the
  // formal proof of the firewall reuses. We keep the window of every burst
  // from stage 1 in a shadow queue, because a context can be disabled and
  // enabled again with smaller windows while its bursts still wait here.
  typedef struct packed {
    logic [AxiAddrW:0] low;
    logic [AxiAddrW:0] size;
  } window_t;

  window_t s1_span;
  window_t [5:2] span_q;
  window_t [Depth-1:0] shadow_q;
  logic [$clog2(Depth)-1:0] shadow_wr_q;
  logic [$clog2(Depth)-1:0] shadow_rd_q;
  region_t s1_region;
  logic [AxiAddrW:0] window_high;
  logic [AxiAddrW:0] burst_high;

  assign s1_region = region_i[s1_ctx];

  always_comb begin
    case (s1_window)
      WINDOW_RING: begin
        s1_span.low  = {1'b0, s1_region.ring_base};
        s1_span.size = (AxiAddrW + 1)'(s1_region.ring_size);
      end
      WINDOW_INPUT, WINDOW_QUEUE: begin
        s1_span.low  = {1'b0, io_base_i[s1_ctx][0]};
        s1_span.size = (AxiAddrW + 1)'(io_limit_i[s1_ctx][0]);
      end
      default: begin
        s1_span.low  = {1'b0, s1_region.work_base};
        s1_span.size = (AxiAddrW + 1)'(s1_region.work_size);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q <= '0;
      shadow_q <= '0;
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else begin
      span_q[2] <= s1_span;
      span_q[3] <= span_q[2];
      span_q[4] <= span_q[3];
      span_q[5] <= span_q[4];
      if (queue_push) begin
        shadow_q[shadow_wr_q] <= span_q[5];
        shadow_wr_q <= (32'(shadow_wr_q) == Depth - 1) ? '0 : shadow_wr_q + 1'b1;
      end
      if (queue_pop) shadow_rd_q <= (32'(shadow_rd_q) == Depth - 1) ? '0 : shadow_rd_q + 1'b1;
    end
  end

  assign window_high = shadow_q[shadow_rd_q].low + shadow_q[shadow_rd_q].size;
  assign burst_high = {1'b0, queue_out.addr} +
      (AxiAddrW + 1)'({queue_out.tag.beats_m1, 5'd0}) + (AxiAddrW + 1)'(BeatBytes);

  `ITH_ASSERT(
      burst_inside_window,
      !out_valid_o || ({1'b0, queue_out.addr} >= shadow_q[shadow_rd_q].low && burst_high <= window_high))
`endif

endmodule
