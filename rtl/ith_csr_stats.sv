// Context counters and interrupt of the register block. Each context counts
// the events of ingest, pack and the error log, and keeps its two pending
// interrupt bits, which a write of 1 clears unless a new event arrives in the
// same cycle. An archive context raises its first bit per completion record of
// its queue instead of per packet.

module ith_csr_stats
  import ith_pkg::*;
  import ith_csr_pkg::*;
#(
    parameter int unsigned NumCtx  = 4,
    parameter bit          Archive = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input ingest_evt_t [NumCtx-1:0]       ingest_evt_i,
    input logic                           packet_valid_i,
    input pack_done_t                     packet_i,
    input logic        [NumCtx-1:0]       queue_done_i,
    input logic                           log_evt_valid_i,
    input err_evt_t                       log_evt_i,
    input ctx_state_e  [NumCtx-1:0]       ctx_state_i,
    input logic        [NumCtx-1:0][31:0] ring_write_i,

    input logic [      NumCtx-1:0] clear_packet_i,
    input logic [      NumCtx-1:0] clear_error_i,
    input logic [ErrlogCountW-1:0] log_count_i,
    input logic                    log_overflow_i,
    input logic [   LiteDataW-1:0] irq_enable_i,

    // counter words of the context registers, zero for the other words
    input  logic [WordIdxW-1:0]                rd_word_i,
    output logic [  NumCtx-1:0][LiteDataW-1:0] rd_data_o,

    output logic [LiteDataW-1:0] irq_pending_o,
    output logic                 irq_o
);

  `include "ith_assert.svh"

  logic [NumCtx-1:0][CountW-1:0] segments_q, overruns_q, short_lines_q, dropouts_q;
  logic [NumCtx-1:0][CountW-1:0] packets_q, errors_q, last_bytes_q;
  logic [NumCtx-1:0][31:0] ring_write_q;
  logic [NumCtx-1:0] packet_pending_q, error_pending_q, halted_q;
  logic [NumCtx-1:0] packet_hit, packet_event, error_hit, halt_rise;
  logic irq_q;
  logic [LiteDataW-1:0] irq_pending;

  for (genvar i = 0; i < NumCtx; i++) begin : g_events
    // an archive packet that found no room in its job buffer is not counted
    assign packet_hit[i] = packet_valid_i && (packet_i.ctx == CtxW'(i)) &&
        (packet_i.written || !Archive);
    assign packet_event[i] = Archive ? queue_done_i[i] : packet_hit[i];
    assign error_hit[i] = log_evt_valid_i && (log_evt_i.ctx == CtxW'(i));
    assign halt_rise[i] = (ctx_state_i[i] == CTX_HALTED) && !halted_q[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segments_q <= '0;
      overruns_q <= '0;
      short_lines_q <= '0;
      dropouts_q <= '0;
      packets_q <= '0;
      errors_q <= '0;
      last_bytes_q <= '0;
      ring_write_q <= '0;
      packet_pending_q <= '0;
      error_pending_q <= '0;
      halted_q <= '0;
    end else begin
      ring_write_q <= ring_write_i;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        halted_q[i] <= (ctx_state_i[i] == CTX_HALTED);
        if (ingest_evt_i[i].segment) segments_q[i] <= segments_q[i] + 1'b1;
        if (ingest_evt_i[i].overrun_beat) overruns_q[i] <= overruns_q[i] + 1'b1;
        if (ingest_evt_i[i].short_line) short_lines_q[i] <= short_lines_q[i] + 1'b1;
        if (ingest_evt_i[i].dropout) dropouts_q[i] <= dropouts_q[i] + 1'b1;
        if (packet_hit[i]) begin
          packets_q[i] <= packets_q[i] + 1'b1;
          last_bytes_q[i] <= packet_i.bytes;
        end
        if (error_hit[i]) errors_q[i] <= errors_q[i] + 1'b1;
      end

      // a new event wins over a write-1-to-clear in the same cycle
      packet_pending_q <= packet_event | (packet_pending_q & ~clear_packet_i);
      error_pending_q  <= error_hit | halt_rise | (error_pending_q & ~clear_error_i);
    end
  end

  always_comb begin
    irq_pending = '0;
    irq_pending[IrqPacketLsb+:NumCtx] = packet_pending_q;
    irq_pending[IrqCtxErrLsb+:NumCtx] = error_pending_q;
    irq_pending[IrqLogBit] = (log_count_i != '0);
    irq_pending[IrqOverflowBit] = log_overflow_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_pending & irq_enable_i);
    end
  end

  assign irq_pending_o = irq_pending;
  assign irq_o = irq_q;

  for (genvar i = 0; i < NumCtx; i++) begin : g_read
    always_comb begin
      unique case (rd_word_i)
        CtxRingWrite: rd_data_o[i] = ring_write_q[i];
        CtxSegments: rd_data_o[i] = segments_q[i];
        CtxPackets: rd_data_o[i] = packets_q[i];
        CtxOverrunBeats: rd_data_o[i] = overruns_q[i];
        CtxShortLines: rd_data_o[i] = short_lines_q[i];
        CtxDropouts: rd_data_o[i] = dropouts_q[i];
        CtxErrors: rd_data_o[i] = errors_q[i];
        CtxLastBytes: rd_data_o[i] = last_bytes_q[i];
        default: rd_data_o[i] = '0;
      endcase
    end
  end

  logic unused_fields;
  assign unused_fields = ^{packet_i.slot, packet_i.stub, packet_i.budget_stub, packet_i.flags,
                           packet_i.refused, log_evt_i.code, log_evt_i.seg_num, log_evt_i.detail,
                           queue_done_i};

  `ITH_ASSERT(packet_ctx_in_range, packet_valid_i |-> 32'(packet_i.ctx) < NumCtx)
  `ITH_ASSERT(irq_follows_pending, irq_o == $past(|(irq_pending & irq_enable_i)))
  `ITH_ASSERT(pending_after_event, $past(packet_event) != '0 |-> (packet_pending_q & $past
                                   (packet_event)) == $past(packet_event))

endmodule
