// Write side of the memory front end. Checked client requests are granted by a
// weighted round robin under the per-context quota, of which the staging
// client of a BIL context has a part of its own, and become AW bursts. The
// grant order is also the W order, so W beats are taken from the client of the
// oldest burst whose data is still due. B responses retire bursts per client
// in issue order. A refused request has its data beats consumed once its
// client has no earlier data due, and its done once every earlier B is back.

module ith_mem_wr
  import ith_pkg::*;
#(
    parameter  int unsigned                         NumCtx      = 4,
    parameter  int unsigned                         QuotaPerCtx = 24,
    parameter  int unsigned                         StageQuota  = QuotaPerCtx / 2,
    parameter  logic        [NumWrClients-1:0][3:0] Weight      = '1,
    localparam int unsigned                         NumStores   = 5
) (
    input  logic                                                                    clk_i,
    input  logic                                                                    rst_ni,
    input  logic                                                                    active_i,
    input  region_t    [      NumCtx-1:0]                                           region_i,
    input  logic       [      NumCtx-1:0][NumStores-1:0][ OffsetW-1:0]              store_base_i,
    input  logic       [      NumCtx-1:0][NumStores-1:0][ OffsetW-1:0]              store_slot_i,
    input  logic       [      NumCtx-1:0][          1:0][AxiAddrW-1:0]              io_base_i,
    input  logic       [      NumCtx-1:0][          1:0][ OffsetW-1:0]              io_limit_i,
    input  logic       [      NumCtx-1:0][NumStores-1:0][         1:0][OffsetW-1:0] limit_i,
    input  logic       [      NumCtx-1:0]                                           limit_valid_i,
    input  logic       [      NumCtx-1:0]                                           bil_i,
    input  logic       [NumWrClients-1:0]                                           wr_req_valid_i,
    output logic       [NumWrClients-1:0]                                           wr_req_ready_o,
    input  mem_req_t   [NumWrClients-1:0]                                           wr_req_i,
    input  logic       [NumWrClients-1:0]                                           wr_data_valid_i,
    output logic       [NumWrClients-1:0]                                           wr_data_ready_o,
    input  mem_wdata_t [NumWrClients-1:0]                                           wr_data_i,
    output logic       [NumWrClients-1:0]                                           wr_done_o,
    output logic       [NumWrClients-1:0]                                           wr_err_o,
    output logic       [      NumCtx-1:0]                                           busy_o,
    output err_mark_t  [      NumCtx-1:0]                                           mark_o,
    output logic                                                                    err_valid_o,
    input  logic                                                                    err_ready_i,
    output err_evt_t                                                                err_o,
    output logic       [      AxiIdW-1:0]                                           m_axi_awid_o,
    output logic       [    AxiAddrW-1:0]                                           m_axi_awaddr_o,
    output logic       [     AxiLenW-1:0]                                           m_axi_awlen_o,
    output logic                                                                    m_axi_awvalid_o,
    input  logic                                                                    m_axi_awready_i,
    output logic       [    AxiDataW-1:0]                                           m_axi_wdata_o,
    output logic       [    AxiStrbW-1:0]                                           m_axi_wstrb_o,
    output logic                                                                    m_axi_wlast_o,
    output logic                                                                    m_axi_wvalid_o,
    input  logic                                                                    m_axi_wready_i,
    input  logic       [      AxiIdW-1:0]                                           m_axi_bid_i,
    input  logic       [             1:0]                                           m_axi_bresp_i,
    input  logic                                                                    m_axi_bvalid_i,
    output logic                                                                    m_axi_bready_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumClients = NumWrClients;
  localparam int unsigned ClientW = $clog2(NumClients);
  localparam int unsigned CntW = $clog2(MaxOutstanding + 1);
  localparam int unsigned PendW = 8;
  localparam int unsigned StageClient = int'(WC_STAGE);
  localparam logic [NumClients-1:0] StageMask = NumClients'(1) << StageClient;

  typedef struct packed {
    logic [ClientW-1:0] client;
    logic [BeatsW-1:0]  beats_m1;
  } order_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } bresp_t;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    store_e           store;
    logic [SlotW-1:0] slot;
  } track_t;

  // client fronts
  logic [NumClients-1:0] head_valid;
  logic [NumClients-1:0] head_ok;
  logic [NumClients-1:0] head_pop;
  mem_req_t [NumClients-1:0] head;
  logic [NumClients-1:0] refused;

  for (genvar i = 0; i < NumClients; i++) begin : g_front
    ith_mem_front #(
        .NumCtx(NumCtx)
    ) u_front (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active_i),
        .limit_i      (limit_i),
        .limit_valid_i(limit_valid_i),
        .region_i     (region_i),
        .io_limit_i   (io_limit_i),
        .req_valid_i  (wr_req_valid_i[i]),
        .req_ready_o  (wr_req_ready_o[i]),
        .req_i        (wr_req_i[i]),
        .head_valid_o (head_valid[i]),
        .head_ok_o    (head_ok[i]),
        .head_o       (head[i]),
        .head_pop_i   (head_pop[i])
    );
    assign refused[i] = head_valid[i] && !head_ok[i];
  end

  // quota and total outstanding
  logic [NumCtx-1:0][CntW-1:0] issued_q;
  logic [NumCtx-1:0][CntW-1:0] stage_q;
  logic [NumCtx-1:0][CntW-1:0] other_q;
  logic [NumCtx-1:0] ctx_full_q;
  logic [NumCtx-1:0] stage_full_q;
  logic [NumCtx-1:0] other_part_q;
  logic [NumCtx-1:0] bil_q;
  logic [CntW-1:0] total_q;
  logic total_full_q;
  logic [MaxCtx-1:0] ctx_full;
  logic [MaxCtx-1:0] stage_full;
  logic [MaxCtx-1:0] other_full;
  logic total_full;
  logic credit;

  // Each count moves by at most one per clock in each direction, so we
  // register its flag from compares of the current count with the limit and
  // its two neighbours. The arbiter then sees flops, not subtracts and
  // compares in front of the grant.
  function automatic logic next_at_or_above(input logic [CntW-1:0] count, input logic up,
                                            input logic down, input int unsigned limit);
    if (up && !down) return 32'(count) + 1 >= limit;
    if (down && !up) return 32'(count) >= limit + 1;
    return 32'(count) >= limit;
  endfunction

  // The late issue and retire only select between precomputed values.
  function automatic logic [CntW-1:0] next_count(input logic [CntW-1:0] count, input logic up,
                                                 input logic down);
    if (up && !down) return count + 1'b1;
    if (down && !up) return count - 1'b1;
    return count;
  endfunction

  // The BIL flags are registered here, beside the arbiter, because a flag
  // taken straight from the port starts the grant path too late.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bil_q <= '0;
    end else begin
      bil_q <= bil_i;
    end
  end

  // Staging bursts of a BIL line come one every 16 samples, so they get a
  // part of the quota that the other clients cannot take. A BIP context has no
  // staging and its other clients share all of it. The check against the
  // whole quota stays for every client and keeps the bound inductive.
  for (genvar c = 0; c < MaxCtx; c++) begin : g_full
    if (c < NumCtx) begin : g_used
      assign ctx_full[c]   = ctx_full_q[c];
      assign stage_full[c] = stage_full_q[c];
      assign other_full[c] = bil_q[c] && other_part_q[c];
    end else begin : g_unused
      assign ctx_full[c]   = 1'b1;
      assign stage_full[c] = 1'b1;
      assign other_full[c] = 1'b1;
    end
  end
  assign total_full = total_full_q;

  // arbitration
  logic [NumClients-1:0] eligible;
  logic [NumClients-1:0] grant;
  logic [ClientW-1:0] grant_index;
  logic grant_valid;
  mem_req_t grant_req;

  for (genvar i = 0; i < NumClients; i++) begin : g_eligible
    logic part_full;
    if (i == StageClient) begin : g_stage
      assign part_full = stage_full[head[i].ctx];
    end else begin : g_other
      assign part_full = other_full[head[i].ctx];
    end
    assign eligible[i] = head_valid[i] && head_ok[i] && !ctx_full[head[i].ctx] && !part_full &&
        !total_full && credit;
  end

  ith_mem_arb #(
      .NumClients(NumClients),
      .WeightW   (4),
      .Weight    (Weight)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  assign grant_req = head[grant_index];

  // address pipeline and AW channel
  logic [ClientW-1:0] aw_client;
  logic [ BeatsW-1:0] aw_beats_m1;

  ith_mem_addr #(
      .NumCtx    (NumCtx),
      .NumClients(NumClients),
      .Depth     (8)
  ) u_addr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .region_i      (region_i),
      .store_base_i  (store_base_i),
      .store_slot_i  (store_slot_i),
      .io_base_i     (io_base_i),
      .io_limit_i    (io_limit_i),
      .in_valid_i    (grant_valid),
      .in_client_i   (grant_index),
      .in_req_i      (grant_req),
      .credit_o      (credit),
      .out_valid_o   (m_axi_awvalid_o),
      .out_ready_i   (m_axi_awready_i),
      .out_addr_o    (m_axi_awaddr_o),
      .out_beats_m1_o(aw_beats_m1),
      .out_client_o  (aw_client)
  );

  assign m_axi_awid_o  = WrClientId[aw_client];
  assign m_axi_awlen_o = AxiLenW'(aw_beats_m1);

  // W order, one entry per granted burst
  logic   order_valid;
  logic   order_ready;
  logic   order_pop;
  order_t order_head;

  order_t order_in;

  assign order_in = '{client: grant_index, beats_m1: grant_req.beats_m1};

  ith_fifo #(
      .Width($bits(order_t)),
      .Depth(MaxOutstanding)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_valid),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // W beats into the channel queue
  logic w_ready;
  logic w_take;
  logic w_last;
  logic [BeatsW-1:0] w_count_q;
  wbeat_t w_in;
  wbeat_t w_out;
  logic [NumClients-1:0] w_select;

  for (genvar i = 0; i < NumClients; i++) begin : g_wsel
    assign w_select[i] = order_valid && w_ready && (32'(order_head.client) == i);
  end

  assign w_take = order_valid && w_ready && wr_data_valid_i[order_head.client];
  assign w_last = (w_count_q == order_head.beats_m1);
  assign w_in = '{
          data: wr_data_i[order_head.client].data,
          strb: wr_data_i[order_head.client].strb,
          last: w_last
      };
  assign order_pop = w_take && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_take) begin
      w_count_q <= w_last ? '0 : w_count_q + 1'b1;
    end
  end

  ith_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(2)
  ) u_wbeat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_take),
      .in_ready_o (w_ready),
      .in_data_i  (w_in),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_out),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = w_out.strb;
  assign m_axi_wlast_o = w_out.last;

  // data still due per client
  logic [NumClients-1:0][CntW-1:0] due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumClients; i++) begin
        due_q[i] <= due_q[i] + CntW'(grant[i]) - CntW'(order_pop && (32'(order_head.client) == i));
      end
    end
  end

  // bursts of each client awaiting B
  logic   [NumClients-1:0] track_empty;
  logic   [NumClients-1:0] track_pop;
  track_t [NumClients-1:0] track_head;

  for (genvar i = 0; i < NumClients; i++) begin : g_track
    logic   track_ready;
    logic   track_valid;
    track_t track_in;
    assign track_in = '{ctx: head[i].ctx, store: head[i].store, slot: head[i].slot};
    ith_fifo #(
        .Width($bits(track_t)),
        .Depth(MaxOutstanding)
    ) u_track (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (grant[i]),
        .in_ready_o (track_ready),
        .in_data_i  (track_in),
        .out_valid_o(track_valid),
        .out_ready_i(track_pop[i]),
        .out_data_o (track_head[i]),
        // verilator lint_off PINCONNECTEMPTY
        // fill level unused, the ready output is enough
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );
    assign track_empty[i] = !track_valid;
    `ITH_ASSERT(track_never_full, grant[i] |-> track_ready)
  end

  // B capture
  logic b_ready;
  logic b_valid;
  logic b_go;
  bresp_t b_head;
  logic [NumClients-1:0] b_hit;
  logic [ClientW-1:0] b_client;
  logic b_known;
  logic b_error;
  logic [CtxW-1:0] b_ctx;

  bresp_t b_in;

  assign b_in = '{id: m_axi_bid_i, resp: m_axi_bresp_i};

  ith_fifo #(
      .Width($bits(bresp_t)),
      .Depth(2)
  ) u_bresp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (m_axi_bvalid_i && m_axi_bready_o),
      .in_ready_o (b_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid),
      .out_ready_i(b_go),
      .out_data_o (b_head),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign m_axi_bready_o = b_ready && active_i;

  always_comb begin
    b_client = '0;
    for (int unsigned i = 0; i < NumClients; i++) begin
      b_hit[i] = (b_head.id == WrClientId[i]);
      if (b_hit[i]) b_client = ClientW'(i);
    end
  end

  assign b_known = (b_hit != '0);
  assign b_error = b_head.resp[1];
  assign b_ctx   = track_head[b_client].ctx;

  logic err_ready;
  logic err_push;
  err_evt_t err_in;

  // A B error waits for room in the event queue, so it is never lost.
  assign b_go = b_valid && (!b_error || err_ready);

  always_comb begin
    track_pop = '0;
    track_pop[b_client] = b_go && b_known;
  end

  // local answers to refused requests
  logic [NumClients-1:0] local_event_q;
  logic [NumClients-1:0] local_data_q;
  logic [NumClients-1:0][BeatsW-1:0] local_count_q;
  logic [NumClients-1:0] local_take;
  logic [NumClients-1:0] local_done;
  logic [NumClients-1:0] want_event;
  logic event_found;
  logic event_slot;
  logic [ClientW-1:0] event_client;

  for (genvar i = 0; i < NumClients; i++) begin : g_local
    logic take_ready;
    assign want_event[i] = refused[i] && !local_event_q[i];
    assign take_ready = refused[i] && !local_data_q[i] && (due_q[i] == '0);
    assign local_take[i] = take_ready && wr_data_valid_i[i];
    assign local_done[i] = refused[i] && local_event_q[i] && local_data_q[i] && track_empty[i];
    assign wr_data_ready_o[i] = active_i && (w_select[i] || take_ready);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        local_data_q[i]  <= 1'b0;
        local_count_q[i] <= '0;
      end else if (local_done[i]) begin
        local_data_q[i]  <= 1'b0;
        local_count_q[i] <= '0;
      end else if (local_take[i]) begin
        local_count_q[i] <= local_count_q[i] + 1'b1;
        if (local_count_q[i] == head[i].beats_m1) local_data_q[i] <= 1'b1;
      end
    end

    `ITH_ASSERT(local_data_last,
                local_take[i] |-> (wr_data_i[i].last == (local_count_q[i] == head[i].beats_m1)))
    `ITH_ASSERT(local_or_channel, !(w_select[i] && take_ready))
  end

  always_comb begin
    event_found  = 1'b0;
    event_client = '0;
    for (int unsigned i = 0; i < NumClients; i++) begin
      if (!event_found && want_event[i]) begin
        event_found  = 1'b1;
        event_client = ClientW'(i);
      end
    end
  end

  assign event_slot = event_found && err_ready && !(b_valid && b_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_event_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumClients; i++) begin
        if (local_done[i]) begin
          local_event_q[i] <= 1'b0;
        end else if (event_slot && (32'(event_client) == i)) begin
          local_event_q[i] <= 1'b1;
        end
      end
    end
  end

  assign head_pop = grant | local_done;

  // done pulses
  logic [NumClients-1:0] done_q;
  logic [NumClients-1:0] done_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      done_err_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumClients; i++) begin
        done_q[i] <= local_done[i] || (b_go && b_known && (32'(b_client) == i));
        done_err_q[i] <= local_done[i] || (b_go && b_known && (32'(b_client) == i) && b_error);
      end
    end
  end

  assign wr_done_o = done_q;
  assign wr_err_o  = done_err_q;

  // error marks, in the clock of the client's done pulse
  err_mark_t [NumCtx-1:0] mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        err_mark_t mark;
        mark = '0;
        for (int unsigned i = 0; i < NumClients; i++) begin
          if (local_done[i] && (32'(head[i].ctx) == c)) begin
            mark = mark | store_mark(head[i].store, head[i].slot);
          end
        end
        if (b_go && b_known && b_error && (32'(b_ctx) == c)) begin
          mark = mark | store_mark(track_head[b_client].store, track_head[b_client].slot);
        end
        mark_q[c] <= mark;
      end
    end
  end

  assign mark_o = mark_q;

  // error events
  always_comb begin
    err_push = 1'b0;
    err_in   = '0;
    if (b_valid && b_error) begin
      err_push = err_ready;
      err_in = '{
          code: ERR_AXI_RESPONSE,
          ctx: b_ctx,
          seg_num: '0,
          detail: 32'(b_head.resp) | 32'h10
      };
    end else if (event_found) begin
      err_push = err_ready;
      err_in = '{
          code: ERR_FIREWALL,
          ctx: head[event_client].ctx,
          seg_num: '0,
          detail: head[event_client].offset
      };
    end
  end

  ith_fifo #(
      .Width($bits(err_evt_t)),
      .Depth(4)
  ) u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (err_push),
      .in_ready_o (err_ready),
      .in_data_i  (err_in),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o (err_o),
      // verilator lint_off PINCONNECTEMPTY
      // fill level unused, the ready output is enough
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // outstanding counts
  logic [NumCtx-1:0][PendW-1:0] pending_q;
`ifndef SYNTHESIS
  logic [NumCtx-1:0] other_within_part;
  logic [NumCtx-1:0] bip_past_part;
  logic [NumCtx-1:0] bil_past_part;
  logic [NumCtx-1:0] part_held_q;
`endif

  for (genvar c = 0; c < NumCtx; c++) begin : g_count
    logic [NumClients-1:0] head_in_ctx;
    logic issue;
    logic retire;
    logic stage_issue;
    logic stage_retire;
    logic other_issue;
    logic other_retire;
    logic [PendW-1:0] accepted;
    logic [PendW-1:0] answered;

    // The context of the grant is taken from the one-hot grant, not through
    // grant_index, to keep the counts one mux level closer to the arbiter.
    for (genvar i = 0; i < NumClients; i++) begin : g_in_ctx
      assign head_in_ctx[i] = (32'(head[i].ctx) == c);
    end

    assign issue = ((grant & head_in_ctx) != '0);
    assign retire = b_go && b_known && (32'(b_ctx) == c);
    assign stage_issue = grant[StageClient] && head_in_ctx[StageClient];
    assign stage_retire = retire && (32'(b_client) == StageClient);
    assign other_issue = ((grant & head_in_ctx & ~StageMask) != '0);
    assign other_retire = retire && !stage_retire;

    always_comb begin
      accepted = '0;
      answered = '0;
      for (int unsigned i = 0; i < NumClients; i++) begin
        accepted = accepted + PendW'(wr_req_valid_i[i] && wr_req_ready_o[i] &&
                                     (32'(wr_req_i[i].ctx) == c));
        answered = answered + PendW'(local_done[i] && (32'(head[i].ctx) == c));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q[c]     <= '0;
        stage_q[c]      <= '0;
        other_q[c]      <= '0;
        pending_q[c]    <= '0;
        ctx_full_q[c]   <= 1'b0;
        stage_full_q[c] <= 1'b0;
        other_part_q[c] <= 1'b0;
      end else begin
        issued_q[c] <= next_count(issued_q[c], issue, retire);
        stage_q[c] <= next_count(stage_q[c], stage_issue, stage_retire);
        other_q[c] <= next_count(other_q[c], other_issue, other_retire);
        pending_q[c] <= pending_q[c] + accepted - PendW'(retire) - answered;
        ctx_full_q[c] <= next_at_or_above(issued_q[c], issue, retire, QuotaPerCtx);
        stage_full_q[c] <= next_at_or_above(stage_q[c], stage_issue, stage_retire, StageQuota);
        other_part_q[c] <= next_at_or_above(
            other_q[c], other_issue, other_retire, QuotaPerCtx - StageQuota
        );
      end
    end

    assign busy_o[c] = (pending_q[c] != '0);

`ifndef SYNTHESIS
    // A context laid out anew as BIL may still have more other bursts in
    // flight than their part. It grants them no more until they drop below
    // it, so we check the part from the first clock they are within it.
    assign other_within_part[c] = (issued_q[c] - stage_q[c] <= CntW'(QuotaPerCtx - StageQuota));
    assign bip_past_part[c] = !bil_q[c] && !other_within_part[c];
    assign bil_past_part[c] = bil_q[c] && !other_within_part[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_held_q[c] <= 1'b0;
      end else begin
        part_held_q[c] <= bil_q[c] && (part_held_q[c] || other_within_part[c]);
      end
    end
`endif

    `ITH_ASSERT(quota_bound, issued_q[c] <= CntW'(QuotaPerCtx))
    `ITH_ASSERT(stage_quota_bound, stage_q[c] <= CntW'(StageQuota))
    `ITH_ASSERT(stage_within_issued, stage_q[c] <= issued_q[c])
    `ITH_ASSERT(other_quota_bound, part_held_q[c] |-> other_within_part[c])
    `ITH_ASSERT(issued_no_underflow, !(retire && !issue && issued_q[c] == '0))
    `ITH_ASSERT(pending_no_underflow, pending_q[c] >= PendW'(retire) + answered)
    `ITH_ASSERT(issued_within_pending, PendW'(issued_q[c]) <= pending_q[c])
    `ITH_ASSERT(issue_matches_grant, issue == (grant_valid && (32'(grant_req.ctx) == c)))
    `ITH_ASSERT(other_count, other_q[c] == issued_q[c] - stage_q[c])
    `ITH_ASSERT(ctx_full_flag, ctx_full_q[c] == (issued_q[c] >= CntW'(QuotaPerCtx)))
    `ITH_ASSERT(stage_full_flag, stage_full_q[c] == (stage_q[c] >= CntW'(StageQuota)))
    `ITH_ASSERT(other_part_flag,
                other_part_q[c] == (issued_q[c] - stage_q[c] >= CntW'(QuotaPerCtx - StageQuota)))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
      total_full_q <= 1'b0;
    end else begin
      total_q <= next_count(total_q, grant_valid, b_go && b_known);
      total_full_q <= next_at_or_above(total_q, grant_valid, b_go && b_known, MaxOutstanding);
    end
  end

  `ITH_ASSERT(total_full_flag, total_full_q == (total_q >= CntW'(MaxOutstanding)))

  // protocol checks
  logic [AxiLenW:0] w_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
    end else if (m_axi_wvalid_o && m_axi_wready_i) begin
      w_beats_q <= m_axi_wlast_o ? '0 : w_beats_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // AW lengths in channel order, matched with each W burst as it ends. W may
  // run ahead of AW, so a W burst waits for its AW before the check.
  localparam int unsigned LenPtrW = $clog2(MaxOutstanding);
  logic [MaxOutstanding-1:0][AxiLenW-1:0] aw_len_q;
  logic [MaxOutstanding-1:0][AxiLenW-1:0] w_len_q;
  logic [LenPtrW:0] aw_ptr_q;
  logic [LenPtrW:0] w_ptr_q;
  logic [LenPtrW:0] check_ptr_q;
  logic len_check;

  assign len_check = (check_ptr_q != aw_ptr_q) && (check_ptr_q != w_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      check_ptr_q <= '0;
    end else begin
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        aw_len_q[aw_ptr_q[LenPtrW-1:0]] <= m_axi_awlen_o;
        aw_ptr_q <= aw_ptr_q + 1'b1;
      end
      if (m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o) begin
        w_len_q[w_ptr_q[LenPtrW-1:0]] <= w_beats_q[AxiLenW-1:0];
        w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (len_check) check_ptr_q <= check_ptr_q + 1'b1;
    end
  end

  `ITH_ASSERT(w_count_matches_awlen,
              len_check |-> w_len_q[check_ptr_q[LenPtrW-1:0]] == aw_len_q[check_ptr_q[LenPtrW-1:0]])

  // bursts open at the ports, never more than the unit counts
  logic [CntW:0] port_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= '0;
    end else begin
      port_open_q <= port_open_q + (CntW + 1)'(m_axi_awvalid_o && m_axi_awready_i) -
          (CntW + 1)'(m_axi_bvalid_i && m_axi_bready_o);
    end
  end

  `ITH_ASSERT(port_within_total, port_open_q <= (CntW + 1)'(total_q))
`endif

  `ITH_ASSERT(total_bound, total_q <= CntW'(MaxOutstanding))
  `ITH_ASSERT(total_no_underflow, !(b_go && b_known && !grant_valid && total_q == '0))
  `ITH_ASSERT(order_never_full, grant_valid |-> order_ready)
  `ITH_ASSERT_HANDSHAKE(aw_hs, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                                  m_axi_awlen_o})
  `ITH_ASSERT_HANDSHAKE(w_hs, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                               m_axi_wlast_o})
  `ITH_ASSERT_HANDSHAKE(b_hs, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i, m_axi_bresp_i})
  `ITH_ASSERT(bid_known, b_valid |-> b_known)
  `ITH_ASSERT(bid_outstanding, b_valid && b_known |-> !track_empty[b_client])
  `ITH_ASSERT(client_wlast_matches, w_take |-> (wr_data_i[order_head.client].last == w_last))
  `ITH_ASSERT(w_count_below_len, w_beats_q <= (AxiLenW + 1)'(BurstBeats - 1))
  `ITH_ASSERT(err_with_done, (wr_err_o & ~wr_done_o) == '0)
  `ITH_ASSERT(mark_with_err, (mark_o != '0) |-> (wr_err_o != '0))
  `ITH_ASSERT(
      aw_no_4k_cross,
      m_axi_awvalid_o |-> (13'(m_axi_awaddr_o[11:0]) + 13'({aw_beats_m1, 5'd0}) + 13'(BeatBytes)) <= 13'd4096)
  `ITH_COVER(w_burst_open, (w_beats_q != '0) && !m_axi_wvalid_o)
  `ITH_COVER(stage_beside_full_others, grant[StageClient] && other_full[grant_req.ctx])
  `ITH_COVER(bip_others_past_part, bip_past_part != '0)
  `ITH_COVER(turned_bil_past_part, bil_past_part != '0)
  `ITH_ASSERT_INIT(stage_part_of_quota, StageQuota > 0 && StageQuota < QuotaPerCtx)

endmodule
