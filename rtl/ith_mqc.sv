// Per-lane arithmetic coder. Ops run through the interval and low-register
// stages at one per clock, then through a short queue into the byte stage,
// which can hold for a second byteout or for output backpressure; op_ready
// stops accepting before that queue can overflow. Every cutoff is checkpointed
// in the byte stage and resolved from the bytes that follow. A flush injects
// one flush item per codeword that saw a bin, one a clock in codeword order,
// and an end marker, and op_ready stays low until the group's last record has
// left.

module ith_mqc
  import ith_pkg::*;
  import ith_mqc_pkg::*;
#(
    parameter int unsigned NumCw = MaxClasses
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     op_valid_i,
    output logic     op_ready_o,
    input  mq_op_t   op_i,
    output logic     byte_valid_o,
    input  logic     byte_ready_i,
    output mq_byte_t byte_o,
    output logic     len_valid_o,
    input  logic     len_ready_i,
    output mq_len_t  len_o,
    output logic     flush_done_o
);

  `include "ith_assert.svh"

  localparam int unsigned CodeDepth = 8;
  localparam int unsigned CodeCntW = $clog2(CodeDepth + 1);
  // interval and low-register stages, plus the item entering now
  localparam int unsigned CodeInFlight = 3;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);

  // Intake and flush sequencer
  logic flushing_q;
  logic closing_q;
  logic [NumCw-1:0] has_bins_q, flush_left_q;
  logic [ClassW-1:0] flush_cw;
  logic [CodeCntW-1:0] code_count;
  logic code_room;
  logic op_take;
  logic seq_take;
  logic item_valid;
  mq_item_t item;

  // no op is taken in the cycle that reset ends
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign code_room = code_count <= CodeCntW'(CodeDepth - CodeInFlight);
  assign op_ready_o = alive_q && code_room && !flushing_q && !closing_q;
  assign op_take = op_valid_i && op_ready_o;
  assign seq_take = flushing_q && code_room;

  always_comb begin
    item = '0;
    item_valid = 1'b0;
    if (op_take && (op_i.op != MQ_FLUSH)) begin
      item_valid = 1'b1;
      item.cw = op_i.cw;
      item.cx = op_i.cx;
      item.bin = op_i.bin;
      item.chunk = op_i.chunk;
      unique case (op_i.op)
        MQ_START: item.kind = KIND_START;
        MQ_BIN:   item.kind = KIND_BIN;
        default:  item.kind = KIND_CUT;
      endcase
    end else if (seq_take) begin
      item_valid = 1'b1;
      if (flush_left_q == '0) begin
        item.kind = KIND_END;
      end else begin
        item.cw   = flush_cw;
        item.kind = KIND_FLUSH;
      end
    end
  end

  // lowest codeword still to flush
  always_comb begin
    flush_cw = '0;
    for (int c = NumCw - 1; c >= 0; c--) begin
      if (flush_left_q[c]) flush_cw = ClassW'(c);
    end
  end

  logic end_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushing_q   <= 1'b0;
      closing_q    <= 1'b0;
      has_bins_q   <= '0;
      flush_left_q <= '0;
    end else begin
      if (op_take) begin
        unique case (op_i.op)
          MQ_START: has_bins_q <= '0;
          MQ_BIN:   has_bins_q[op_i.cw] <= 1'b1;
          MQ_FLUSH: begin
            flushing_q   <= 1'b1;
            flush_left_q <= has_bins_q;
          end
          default:  ;
        endcase
      end
      if (seq_take) begin
        if (flush_left_q == '0) begin
          flushing_q <= 1'b0;
          closing_q  <= 1'b1;
        end else begin
          flush_left_q[flush_cw] <= 1'b0;
        end
      end
      if (end_seen) begin
        closing_q <= 1'b0;
      end
    end
  end

  // Interval and low-register stages
  logic code_valid;
  mq_code_t code;
  logic front_busy;

  ith_mqc_interval #(
      .NumCw(NumCw)
  ) u_interval (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (item_valid),
      .in_i       (item),
      .out_valid_o(code_valid),
      .out_o      (code),
      .busy_o     (front_busy)
  );

  logic code_in_ready;
  logic head_valid;
  logic head_ready;
  mq_code_t head;

  ith_fifo #(
      .Width($bits(mq_code_t)),
      .Depth(CodeDepth)
  ) u_code_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (code_valid),
      .in_ready_o (code_in_ready),
      .in_data_i  (code),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head),
      .count_o    (code_count)
  );

  // Byte stage
  logic emit_valid;
  logic emit_ready;
  mq_byte_t emit;
  logic evt_valid;
  mq_event_t evt;
  logic drained;
  logic run_room;

  ith_mqc_byte #(
      .NumCw(NumCw)
  ) u_byte (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (head_valid),
      .in_ready_o  (head_ready),
      .in_i        (head),
      .byte_valid_o(emit_valid),
      .byte_ready_i(emit_ready),
      .byte_o      (emit),
      .evt_valid_o (evt_valid),
      .evt_ready_i (run_room),
      .evt_o       (evt),
      .drained_i   (drained),
      .end_o       (end_seen)
  );

  // Resolver
  logic check_valid;
  mq_check_t check;
  logic digits_busy;

  ith_mqc_digits u_digits (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evt_valid),
      .in_i       (evt),
      .out_valid_o(check_valid),
      .out_o      (check),
      .busy_o     (digits_busy)
  );

  logic cut_busy;
  logic append_valid;
  logic [ClassW-1:0] append_cw;
  logic [ChunkW-1:0] append_chunk;
  logic clear;
  logic run_valid;
  logic run_ready;
  mq_run_t run;

  ith_mqc_cut #(
      .NumCw(NumCw)
  ) u_cut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (check_valid),
      .in_i          (check),
      .append_valid_o(append_valid),
      .append_cw_o   (append_cw),
      .append_chunk_o(append_chunk),
      .clear_o       (clear),
      .run_valid_o   (run_valid),
      .run_ready_i   (run_ready),
      .run_o         (run),
      .run_room_o    (run_room),
      .busy_o        (cut_busy)
  );

  logic rec_valid;
  logic rec_ready;
  mq_len_t rec;

  ith_mqc_walk #(
      .NumCw(NumCw)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid),
      .append_cw_i   (append_cw),
      .append_chunk_i(append_chunk),
      .clear_i       (clear),
      .run_valid_i   (run_valid),
      .run_ready_o   (run_ready),
      .run_i         (run),
      .len_valid_o   (rec_valid),
      .len_ready_i   (rec_ready),
      .len_o         (rec)
  );

  // Output queues
  logic [OutCntW-1:0] byte_count;
  logic [OutCntW-1:0] len_count;

  ith_fifo #(
      .Width($bits(mq_byte_t)),
      .Depth(OutDepth)
  ) u_byte_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit_valid),
      .in_ready_o (emit_ready),
      .in_data_i  (emit),
      .out_valid_o(byte_valid_o),
      .out_ready_i(byte_ready_i),
      .out_data_o (byte_o),
      .count_o    (byte_count)
  );

  ith_fifo #(
      .Width($bits(mq_len_t)),
      .Depth(OutDepth)
  ) u_len_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rec_valid),
      .in_ready_o (rec_ready),
      .in_data_i  (rec),
      .out_valid_o(len_valid_o),
      .out_ready_i(len_ready_i),
      .out_data_o (len_o),
      .count_o    (len_count)
  );

  // A START or the end marker waits until every older record has left.
  assign drained = !digits_busy && !cut_busy && !run_valid && (byte_count == '0) &&
      (len_count == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_done_o <= 1'b0;
    end else begin
      flush_done_o <= end_seen;
    end
  end

  `ITH_ASSERT_HANDSHAKE(op_hs, op_valid_i, op_ready_o, op_i)
  `ITH_ASSERT_HANDSHAKE(byte_hs, byte_valid_o, byte_ready_i, byte_o)
  `ITH_ASSERT_HANDSHAKE(len_hs, len_valid_o, len_ready_i, len_o)
  `ITH_ASSERT(code_never_dropped, code_valid |-> code_in_ready)
  `ITH_ASSERT(front_idle_at_end, end_seen |-> !front_busy)
  `ITH_ASSERT(flush_done_once, flush_done_o |=> !flush_done_o)
  `ITH_ASSERT_KNOWN(op_ready_known, op_ready_o)
  `ITH_ASSERT_KNOWN(byte_valid_known, byte_valid_o)
  `ITH_ASSERT_KNOWN(len_valid_known, len_valid_o)
  `ITH_ASSERT_KNOWN(flush_done_known, flush_done_o)

endmodule
