// Cutoff resolver. Per codeword we keep the digits of the latest pending
// checkpoint and, for the older pending ones, the byte position up to which
// each agrees with it. Every finalized byte is compared with the latest
// digits: a smaller byte resolves every pending cutoff, an equal byte resolves
// those that differ from the latest at that position. Resolved cutoffs leave
// as runs (codeword, count, length) in order.

module ith_mqc_cut
  import ith_pkg::*;
  import ith_mqc_pkg::*;
#(
    parameter int unsigned NumCw = MaxClasses,
    parameter int unsigned RunDepth = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  mq_check_t              in_i,
    // new cutoffs, in order, for the chunk lists
    output logic                   append_valid_o,
    output logic      [ClassW-1:0] append_cw_o,
    output logic      [ChunkW-1:0] append_chunk_o,
    output logic                   clear_o,
    // resolved runs
    output logic                   run_valid_o,
    input  logic                   run_ready_i,
    output mq_run_t                run_o,
    output logic                   run_room_o,
    output logic                   busy_o
);

  `include "ith_assert.svh"

  localparam int unsigned RunCntW = $clog2(RunDepth + 1);
  localparam int unsigned InFlight = 5;

  typedef struct packed {
    logic [NumDigits-1:0][DigitW-1:0]  latest;
    logic [DigitIdxW-1:0]              offset;
    logic [CutCntW-1:0]                resolved;
    logic [CutCntW-1:0]                total;
    logic [NumDigits-1:0][CutCntW-1:0] bound;
    logic [CwLenW-1:0]                 ones;
  } cw_state_t;

  // Per-codeword state, and that of the next event's codeword read one cycle
  // ahead with the update of the event before it forwarded
  cw_state_t [NumCw-1:0] state_q;
  cw_state_t cur_q;
  cw_state_t next;
  logic ev_valid_q;
  mq_check_t ev_q;

  logic [ClassW-1:0] cw;
  logic [NumDigits-1:0][DigitW-1:0] latest;
  logic [DigitIdxW-1:0] offset;
  logic [CutCntW-1:0] resolved;
  logic [CutCntW-1:0] total;
  logic [NumDigits-1:0][CutCntW-1:0] bound;
  logic pending;

  assign cw = ev_q.cw;
  assign latest = cur_q.latest;
  assign offset = cur_q.offset;
  assign resolved = cur_q.resolved;
  assign total = cur_q.total;
  assign bound = cur_q.bound;
  assign pending = resolved != total;

  // Latest digits from the current byte position on
  logic [NumDigits-1:0][DigitW-1:0] ahead;

  always_comb begin
    for (int i = 0; i < NumDigits; i++) begin
      ahead[i] = '0;
      for (int j = 0; j < NumDigits; j++) begin
        if (32'(offset) + 32'(i) == 32'(j)) begin
          ahead[i] = latest[j];
        end
      end
    end
  end

  // Byte against the latest digit
  logic [DigitW-1:0] byte_digit;
  logic byte_below;
  logic byte_above;
  logic all_ones;

  assign byte_digit = DigitW'(ev_q.data);
  assign byte_below = byte_digit < ahead[0];
  assign byte_above = byte_digit > ahead[0];
  assign all_ones   = ev_q.after_ff ? (ev_q.data == 8'h7F) : (ev_q.data == 8'hFF);

  // First digit where a new checkpoint leaves the latest one
  logic [DigitIdxW-1:0] split;

  always_comb begin
    split = DigitIdxW'(NumDigits);
    for (int i = NumDigits - 1; i >= 0; i--) begin
      if (ahead[i] != ev_q.digit[i]) begin
        split = DigitIdxW'(i);
      end
    end
  end

  // State update and runs
  logic is_byte, is_cut, is_start;
  logic run_push;
  mq_run_t run_new;
  logic [NumDigits-1:0][CutCntW-1:0] bound_new;
  logic [CutCntW-1:0] resolved_new;
  logic [CutCntW-1:0] total_new;
  logic [DigitIdxW-1:0] offset_new;
  logic [CwLenW-1:0] ones_new;
  logic latest_load;

  assign is_byte  = ev_valid_q && (ev_q.kind == KIND_BYTE);
  assign is_cut   = ev_valid_q && (ev_q.kind == KIND_CUT);
  assign is_start = ev_valid_q && (ev_q.kind == KIND_START);

  always_comb begin
    run_push = 1'b0;
    run_new = '{cw: cw, count: '0, len: ev_q.pos + 1'b1};
    bound_new = bound;
    resolved_new = resolved;
    total_new = total;
    offset_new = offset;
    ones_new = cur_q.ones;
    latest_load = 1'b0;

    if (is_byte) begin
      if (!all_ones) begin
        ones_new = ev_q.pos + 1'b1;
      end
      if (pending) begin
        if (byte_below) begin
          run_push = 1'b1;
          run_new.count = total - resolved;
          resolved_new = total;
          bound_new = {NumDigits{total}};
        end else begin
          run_push = bound[0] != resolved;
          run_new.count = bound[0] - resolved;
          resolved_new = bound[0];
          bound_new = {bound[NumDigits-1], bound[NumDigits-1:1]};
          offset_new = offset + 1'b1;
        end
      end
    end

    if (is_cut) begin
      total_new = total + 1'b1;
      if (ev_q.immediate) begin
        run_push = 1'b1;
        run_new.count = CutCntW'(1);
        run_new.len = cur_q.ones;
        resolved_new = total + 1'b1;
        bound_new = {NumDigits{total + 1'b1}};
      end else begin
        latest_load = 1'b1;
        offset_new  = '0;
        for (int i = 0; i < NumDigits; i++) begin
          if (!pending || (DigitIdxW'(i) >= split)) begin
            bound_new[i] = total;
          end
        end
      end
    end
  end

  always_comb begin
    next = '{
        latest: latest_load ? ev_q.digit : latest,
        offset: offset_new,
        resolved: resolved_new,
        total: total_new,
        bound: bound_new,
        ones: ones_new
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      cur_q <= '0;
      ev_valid_q <= 1'b0;
      ev_q <= '0;
    end else begin
      if (is_start) begin
        state_q <= '0;
      end else if (is_byte || is_cut) begin
        state_q[cw] <= next;
      end

      ev_valid_q <= in_valid_i;
      if (in_valid_i) begin
        ev_q <= in_i;
        if (is_start) begin
          cur_q <= '0;
        end else if ((is_byte || is_cut) && (in_i.cw == cw)) begin
          cur_q <= next;
        end else begin
          cur_q <= state_q[in_i.cw];
        end
      end
    end
  end

  assign busy_o = ev_valid_q;

  assign append_valid_o = is_cut;
  assign append_cw_o = cw;
  assign append_chunk_o = ev_q.chunk;
  assign clear_o = is_start;

  // Run queue
  logic run_in_ready;
  logic [RunCntW-1:0] run_count;

  ith_fifo #(
      .Width($bits(mq_run_t)),
      .Depth(RunDepth)
  ) u_runs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (run_push),
      .in_ready_o (run_in_ready),
      .in_data_i  (run_new),
      .out_valid_o(run_valid_o),
      .out_ready_i(run_ready_i),
      .out_data_o (run_o),
      .count_o    (run_count)
  );

  // Room for every event already in the digit stages and this stage
  assign run_room_o = run_count <= RunCntW'(RunDepth - InFlight);

  `ITH_ASSERT_INIT(run_depth_covers_pipeline, RunDepth > InFlight)
  `ITH_ASSERT(run_never_dropped, run_push |-> run_in_ready)
  `ITH_ASSERT(byte_never_above_hi, is_byte && pending |-> !byte_above)
  `ITH_ASSERT(digits_cover_pending, is_byte && pending |-> offset < DigitIdxW'(NumDigits))
  `ITH_ASSERT(immediate_has_no_pending, is_cut && ev_q.immediate |-> !pending)
  `ITH_ASSERT(cutoffs_fit, is_cut |-> total < CutCntW'(MaxChunks))
  `ITH_ASSERT(chunk_in_range, is_cut |-> ev_q.chunk < ChunkW'(MaxChunks))
  `ITH_ASSERT(bounds_ordered, in_valid_i && pending |-> resolved <= bound[0])
  `ITH_ASSERT(run_not_empty, run_push |-> run_new.count != '0)
  `ITH_ASSERT_HANDSHAKE(run_hs, run_valid_o, run_ready_i, run_o)

  `ITH_COVER(cover_resolve_all, is_byte && pending && byte_below)
  `ITH_COVER(cover_resolve_part,
             is_byte && pending && !byte_below && (bound[0] != resolved) && (bound[0] != total))
  `ITH_COVER(cover_resolve_late_digit, is_byte && pending && (offset >= 2))
  `ITH_COVER(cover_immediate_behind, is_cut && ev_q.immediate && (cur_q.ones < ev_q.pos))
  `ITH_COVER(cover_many_pending, is_cut && (total - resolved >= CutCntW'(200)))
  `ITH_COVER(cover_merge, is_cut && !ev_q.immediate && pending && (split < DigitIdxW'(NumDigits)))

endmodule
