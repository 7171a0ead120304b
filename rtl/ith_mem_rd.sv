// Read side of the memory front end. Checked client requests are granted by a
// weighted round robin under the per-context quota, of which the staging
// client of a BIL context has a part of its own, turned into AR bursts, and
// the R beats are routed back to the client that owns their ID. A refused
// request is answered with error beats once every earlier burst of its client
// has returned, in cycles where no R beat is delivered.

module ith_mem_rd
  import ith_pkg::*;
#(
    parameter  int unsigned                         NumCtx      = 4,
    parameter  int unsigned                         QuotaPerCtx = 24,
    parameter  int unsigned                         StageQuota  = QuotaPerCtx / 2,
    parameter  logic        [NumRdClients-1:0][3:0] Weight      = '1,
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
    input  logic       [NumRdClients-1:0]                                           rd_req_valid_i,
    output logic       [NumRdClients-1:0]                                           rd_req_ready_o,
    input  mem_req_t   [NumRdClients-1:0]                                           rd_req_i,
    output logic       [NumRdClients-1:0]                                           rd_data_valid_o,
    output mem_rdata_t                                                              rd_data_o,
    output logic       [      NumCtx-1:0]                                           busy_o,
    output err_mark_t  [      NumCtx-1:0]                                           mark_o,
    output logic                                                                    err_valid_o,
    input  logic                                                                    err_ready_i,
    output err_evt_t                                                                err_o,
    output logic       [      AxiIdW-1:0]                                           m_axi_arid_o,
    output logic       [    AxiAddrW-1:0]                                           m_axi_araddr_o,
    output logic       [     AxiLenW-1:0]                                           m_axi_arlen_o,
    output logic                                                                    m_axi_arvalid_o,
    input  logic                                                                    m_axi_arready_i,
    input  logic       [      AxiIdW-1:0]                                           m_axi_rid_i,
    input  logic       [    AxiDataW-1:0]                                           m_axi_rdata_i,
    input  logic       [             1:0]                                           m_axi_rresp_i,
    input  logic                                                                    m_axi_rlast_i,
    input  logic                                                                    m_axi_rvalid_i,
    output logic                                                                    m_axi_rready_o
);

  `include "ith_assert.svh"

  localparam int unsigned NumClients = NumRdClients;
  localparam int unsigned ClientW = $clog2(NumClients);
  localparam int unsigned CntW = $clog2(MaxOutstanding + 1);
  localparam int unsigned PendW = 8;
  localparam int unsigned StarveW = 6;
  localparam int unsigned CtxIdxW = $clog2(NumCtx);
  localparam int unsigned StageClient = int'(RC_STAGE);
  localparam logic [NumClients-1:0] StageMask = NumClients'(1) << StageClient;

  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    store_e            store;
    logic [SlotW-1:0]  slot;
    logic              quiet;
    logic [BeatsW-1:0] beats_m1;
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
        .req_valid_i  (rd_req_valid_i[i]),
        .req_ready_o  (rd_req_ready_o[i]),
        .req_i        (rd_req_i[i]),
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
  logic throttle;
  logic credit;

  // Each count moves by at most one per clock in each direction, so we
  // register its flag from compares of the current count with the limit and
  // its two neighbours, as on the write side.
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

  // The staging reads of a BIL context get a part of the quota of their own,
  // as on the write side, and the other clients of a BIP context share all of
  // it. The check against the whole quota keeps the bound inductive.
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
        !total_full && credit && !throttle;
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

  // address pipeline and AR channel
  logic [ClientW-1:0] ar_client;
  logic [ BeatsW-1:0] ar_beats_m1;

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
      .out_valid_o   (m_axi_arvalid_o),
      .out_ready_i   (m_axi_arready_i),
      .out_addr_o    (m_axi_araddr_o),
      .out_beats_m1_o(ar_beats_m1),
      .out_client_o  (ar_client)
  );

  assign m_axi_arid_o  = RdClientId[ar_client];
  assign m_axi_arlen_o = AxiLenW'(ar_beats_m1);

  // bursts of each client in issue order
  logic   [NumClients-1:0] track_empty;
  logic   [NumClients-1:0] track_pop;
  track_t [NumClients-1:0] track_head;

  for (genvar i = 0; i < NumClients; i++) begin : g_track
    logic   track_ready;
    logic   track_valid;
    track_t track_in;
    // A descriptor read answered with an error refuses the descriptor but
    // must not halt the context, so it raises no event here.
    assign track_in = '{
            ctx: head[i].ctx,
            store: head[i].store,
            slot: head[i].slot,
            quiet: (head[i].store == STORE_QUEUE),
            beats_m1: head[i].beats_m1
        };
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

  // R capture
  logic r_valid_q;
  logic [AxiIdW-1:0] r_id_q;
  logic [AxiDataW-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;

  assign m_axi_rready_o = active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i && m_axi_rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && m_axi_rready_o) begin
      r_id_q   <= m_axi_rid_i;
      r_data_q <= m_axi_rdata_i;
      r_resp_q <= m_axi_rresp_i;
      r_last_q <= m_axi_rlast_i;
    end
  end

  // route by ID
  logic [NumClients-1:0] r_hit;
  logic [ClientW-1:0] r_client;
  logic r_known;
  logic r_beat;
  logic r_done;
  logic r_error;
  track_t r_track;
  logic [NumClients-1:0][BeatsW-1:0] r_count_q;
  logic [NumClients-1:0] r_reported_q;
  logic r_report;
  logic [NumCtx-1:0] r_flag_q;
  logic [NumCtx-1:0][1:0] r_flag_resp_q;
  logic flag_found;
  logic [$clog2(NumCtx)-1:0] flag_ctx;

  always_comb begin
    r_client = '0;
    for (int unsigned i = 0; i < NumClients; i++) begin
      r_hit[i] = (r_id_q == RdClientId[i]);
      if (r_hit[i]) r_client = ClientW'(i);
    end
  end

  assign r_known = (r_hit != '0);
  assign r_beat  = r_valid_q && r_known;
  assign r_done  = r_beat && r_last_q;
  assign r_error = r_resp_q[1];
  assign r_track = track_head[r_client];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_count_q <= '0;
    end else if (r_beat) begin
      r_count_q[r_client] <= r_last_q ? '0 : r_count_q[r_client] + 1'b1;
    end
  end

  // local answers to refused requests
  logic [NumClients-1:0] local_event_q;
  logic [NumClients-1:0][BeatsW-1:0] local_count_q;
  logic [NumClients-1:0] want_event;
  logic [NumClients-1:0] want_beat;
  logic [NumClients-1:0] local_pop;
  logic event_slot;
  logic event_found;
  logic [ClientW-1:0] event_client;
  logic beat_found;
  logic [ClientW-1:0] beat_client;
  logic beat_last;
  logic [StarveW-1:0] starve_q;

  logic err_push;
  logic err_ready;
  err_evt_t err_in;

  for (genvar i = 0; i < NumClients; i++) begin : g_want
    assign want_event[i] = refused[i] && !local_event_q[i];
    assign want_beat[i]  = refused[i] && local_event_q[i] && track_empty[i];
  end

  always_comb begin
    event_found  = 1'b0;
    event_client = '0;
    beat_found   = 1'b0;
    beat_client  = '0;
    for (int unsigned i = 0; i < NumClients; i++) begin
      if (!event_found && want_event[i]) begin
        event_found  = 1'b1;
        event_client = ClientW'(i);
      end
      if (!beat_found && want_beat[i]) begin
        beat_found  = 1'b1;
        beat_client = ClientW'(i);
      end
    end
  end

  // First error beat of each burst, and only the first error of a context
  // until its read bursts in flight have all returned: the later bursts of a
  // failing read would otherwise log an entry each.
  logic [NumCtx-1:0] r_mute_q;

  assign r_report   = r_beat && r_error && !r_reported_q[r_client] && !r_track.quiet &&
      !r_mute_q[r_track.ctx[CtxIdxW-1:0]];
  assign event_slot = err_ready && !flag_found && event_found;
  assign beat_last = (local_count_q[beat_client] == head[beat_client].beats_m1);

  logic local_beat;
  assign local_beat = beat_found && !r_valid_q;

  always_comb begin
    local_pop = '0;
    local_pop[beat_client] = local_beat && beat_last;
  end
  assign head_pop = grant | local_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_event_q <= '0;
      local_count_q <= '0;
      r_reported_q  <= '0;
      starve_q      <= '0;
    end else begin
      if (event_slot) local_event_q[event_client] <= 1'b1;
      if (local_beat) begin
        local_count_q[beat_client] <= beat_last ? '0 : local_count_q[beat_client] + 1'b1;
        if (beat_last) local_event_q[beat_client] <= 1'b0;
      end
      if (r_done) begin
        r_reported_q[r_client] <= 1'b0;
      end else if (r_report) begin
        r_reported_q[r_client] <= 1'b1;
      end
      if (local_beat || !beat_found) begin
        starve_q <= '0;
      end else if (!throttle) begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end

  // Stop granting when a local answer has waited long for a free R cycle;
  // the R channel then drains and the answer goes out.
  assign throttle = starve_q[StarveW-1];

  // read data to the clients
  logic [NumClients-1:0] data_valid_q;
  mem_rdata_t data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
    end else begin
      data_valid_q <= '0;
      if (r_beat) begin
        data_valid_q[r_client] <= 1'b1;
      end else if (local_beat) begin
        data_valid_q[beat_client] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_beat) begin
      data_q <= '{data: r_data_q, last: r_last_q, err: r_error};
    end else if (local_beat) begin
      data_q <= '{data: '0, last: beat_last, err: 1'b1};
    end
  end

  assign rd_data_valid_o = data_valid_q;
  assign rd_data_o = data_q;

  // error marks, in the clock the beat reaches its client
  logic mark_valid;
  logic [CtxW-1:0] mark_ctx;
  err_mark_t mark;
  err_mark_t [NumCtx-1:0] mark_q;

  always_comb begin
    mark_valid = 1'b0;
    mark_ctx = '0;
    mark = '0;
    if (r_beat) begin
      mark_valid = r_error;
      mark_ctx = r_track.ctx;
      mark = store_mark(r_track.store, r_track.slot);
    end else if (local_beat) begin
      mark_valid = 1'b1;
      mark_ctx = head[beat_client].ctx;
      mark = store_mark(head[beat_client].store, head[beat_client].slot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        mark_q[c] <= (mark_valid && (32'(mark_ctx) == c)) ? mark : '0;
      end
    end
  end

  assign mark_o = mark_q;

  logic [NumCtx-1:0] mark_q_any;
  for (genvar c = 0; c < NumCtx; c++) begin : g_mark_any
    assign mark_q_any[c] = (mark_q[c] != '0);
  end

  // R errors cannot wait, so each one sets a flag of its context and the
  // flags are turned into events as the queue has room. Errors of one context
  // that meet before their event is queued give a single event.
  always_comb begin
    flag_found = 1'b0;
    flag_ctx   = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (!flag_found && r_flag_q[c]) begin
        flag_found = 1'b1;
        flag_ctx   = $bits(flag_ctx)'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_flag_q      <= '0;
      r_flag_resp_q <= '0;
      r_mute_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (r_report && (32'(r_track.ctx) == c)) begin
          r_mute_q[c] <= 1'b1;
        end else if (issued_q[c] == '0) begin
          r_mute_q[c] <= 1'b0;
        end
        if (r_report && (32'(r_track.ctx) == c)) begin
          r_flag_q[c]      <= 1'b1;
          r_flag_resp_q[c] <= r_resp_q;
        end else if (err_ready && flag_found && (32'(flag_ctx) == c)) begin
          r_flag_q[c] <= 1'b0;
        end
      end
    end
  end

  // error events
  always_comb begin
    err_push = 1'b0;
    err_in   = '0;
    if (flag_found) begin
      err_push = err_ready;
      err_in = '{
          code: ERR_AXI_RESPONSE,
          ctx: CtxW'(flag_ctx),
          seg_num: '0,
          detail: 32'(r_flag_resp_q[flag_ctx])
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
  always_comb begin
    track_pop = '0;
    track_pop[r_client] = r_done;
  end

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
    logic local_done;

    // context of the one-hot grant
    for (genvar i = 0; i < NumClients; i++) begin : g_in_ctx
      assign head_in_ctx[i] = (32'(head[i].ctx) == c);
    end

    assign issue = ((grant & head_in_ctx) != '0);
    assign retire = r_done && (32'(r_track.ctx) == c);
    assign stage_issue = grant[StageClient] && head_in_ctx[StageClient];
    assign stage_retire = retire && (32'(r_client) == StageClient);
    assign other_issue = ((grant & head_in_ctx & ~StageMask) != '0);
    assign other_retire = retire && !stage_retire;
    assign local_done = local_beat && beat_last && (32'(head[beat_client].ctx) == c);

    always_comb begin
      accepted = '0;
      for (int unsigned i = 0; i < NumClients; i++) begin
        accepted = accepted + PendW'(rd_req_valid_i[i] && rd_req_ready_o[i] &&
                                     (32'(rd_req_i[i].ctx) == c));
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
        pending_q[c] <= pending_q[c] + accepted - PendW'(retire) - PendW'(local_done);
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
    `ITH_ASSERT(pending_no_underflow, !((retire || local_done) && pending_q[c] == '0))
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
      total_q <= next_count(total_q, grant_valid, r_done);
      total_full_q <= next_at_or_above(total_q, grant_valid, r_done, MaxOutstanding);
    end
  end

  `ITH_ASSERT(total_full_flag, total_full_q == (total_q >= CntW'(MaxOutstanding)))

`ifndef SYNTHESIS
  // bursts open at the ports, never more than the unit counts
  logic [CntW:0] port_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_open_q <= '0;
    end else begin
      port_open_q <= port_open_q + (CntW + 1)'(m_axi_arvalid_o && m_axi_arready_i) -
          (CntW + 1)'(m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i);
    end
  end

  `ITH_ASSERT(port_within_total, port_open_q <= (CntW + 1)'(total_q))
`endif

  // protocol checks
  `ITH_ASSERT(total_bound, total_q <= CntW'(MaxOutstanding))
  `ITH_ASSERT(total_no_underflow, !(r_done && !grant_valid && total_q == '0))
  `ITH_ASSERT_HANDSHAKE(ar_hs, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                  m_axi_arlen_o})
  `ITH_ASSERT(rready_always, m_axi_rvalid_i |-> m_axi_rready_o)
  `ITH_ASSERT(rid_known, r_valid_q |-> r_known)
  `ITH_ASSERT(rid_outstanding, r_beat |-> !track_empty[r_client])
  `ITH_ASSERT(rlast_matches_len, r_beat |-> (r_last_q == (r_count_q[r_client] == r_track.beats_m1)))
  `ITH_ASSERT(data_onehot, $onehot0(rd_data_valid_o))
  `ITH_ASSERT(mark_with_error_beat, (mark_o != '0) |-> rd_data_o.err && (rd_data_valid_o != '0))
  `ITH_ASSERT(mark_one_ctx, $onehot0(mark_q_any))
  `ITH_ASSERT(grant_only_checked, (grant & ~(head_valid & head_ok)) == '0)
  `ITH_ASSERT(local_after_earlier, local_beat |-> track_empty[beat_client])
  `ITH_ASSERT(
      ar_no_4k_cross,
      m_axi_arvalid_o |-> (13'(m_axi_araddr_o[11:0]) + 13'({ar_beats_m1, 5'd0}) + 13'(BeatBytes)) <= 13'd4096)
  `ITH_COVER(
      r_error_muted,
      r_beat && r_error && !r_reported_q[r_client] && !r_track.quiet && r_mute_q[r_track.ctx[CtxIdxW-1:0]])
  `ITH_COVER(throttled, throttle)
  `ITH_COVER(quota_reached, ctx_full[0] && head_valid[0] && head_ok[0])
  `ITH_COVER(stage_beside_full_others, grant[StageClient] && other_full[grant_req.ctx])
  `ITH_COVER(bip_others_past_part, bip_past_part != '0)
  `ITH_COVER(turned_bil_past_part, bil_past_part != '0)
  `ITH_ASSERT_INIT(stage_part_of_quota, StageQuota > 0 && StageQuota < QuotaPerCtx)

endmodule
