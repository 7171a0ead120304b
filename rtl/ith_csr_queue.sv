// Queue registers of the archive variant. We keep the writable queue words,
// latch the ring and input window of a queue when its context is enabled, and
// refuse a Q_TAIL that is not below Q_ENTRIES. An ABORT write becomes a
// one-cycle pulse to the job queue, registered like the drain request of a
// context RESET so that both reach their units in the same cycle.

module ith_csr_queue
  import ith_pkg::*;
  import ith_csr_pkg::*;
#(
    parameter int unsigned NumCtx = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // decoded register accesses
    input  logic                     wr_valid_i,
    input  reg_wr_t                  wr_i,
    output logic                     tail_refused_o,
    input  reg_sel_t                 rd_sel_i,
    output logic     [LiteDataW-1:0] rd_data_o,

    // context side
    input  logic [NumCtx-1:0] latch_i,
    input  logic [NumCtx-1:0] ctx_on_i,
    output logic [NumCtx-1:0] abort_write_o,

    // job queues
    output queue_cfg_t    [NumCtx-1:0]                queue_cfg_o,
    output logic          [NumCtx-1:0][QueueIdxW-1:0] queue_tail_o,
    output logic          [NumCtx-1:0][QueueIdxW-1:0] queue_entries_o,
    output logic          [NumCtx-1:0]                queue_abort_o,
    input  queue_status_t [NumCtx-1:0]                queue_status_i,
    output logic          [NumCtx-1:0]                entries_short_o,
    output logic          [NumCtx-1:0]                index_outside_o,
    output logic          [NumCtx-1:0]                busy_o
);

  `include "ith_assert.svh"

  typedef logic [NumQueueWords-1:0][LiteDataW-1:0] queue_words_t;

  function automatic logic [LiteDataW-1:0] merge(input logic [LiteDataW-1:0] old,
                                                 input logic [LiteDataW-1:0] data,
                                                 input logic [LiteDataW-1:0] bits);
    merge = (old & ~bits) | (data & bits);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // address bits below the field alignment
  function automatic queue_cfg_t cfg_from(input queue_words_t words);
    // verilator lint_on UNUSEDSIGNAL
    cfg_from.queue_base = {words[QBaseHi][7:0], words[QBaseLo][31:6], 6'h00};
    cfg_from.entries = words[QEntries][QueueIdxW-1:0];
    cfg_from.in_base = {words[QInBaseHi][7:0], words[QInBaseLo][31:12], 12'h000};
    cfg_from.in_size = words[QInSize];
  endfunction

  queue_words_t [NumCtx-1:0] words_q;
  queue_cfg_t   [NumCtx-1:0] cfg_q;
  logic [NumCtx-1:0] queue_wr, tail_refused, abort_write, aborting;
  logic [NumCtx-1:0] abort_q, abort_hold_q;

  // Q_TAIL check, against the register and, while enabled, the latched ring
  for (genvar i = 0; i < NumCtx; i++) begin : g_write
    logic [QueueIdxW-1:0] tail_next;

    assign queue_wr[i] = wr_valid_i && wr_i.sel.job_queue[i];
    assign tail_next = QueueIdxW'(merge(words_q[i][QTail], wr_i.data, wr_i.mask));
    assign tail_refused[i] = queue_wr[i] && (wr_i.sel.word == QTail) &&
        ((tail_next >= words_q[i][QEntries][QueueIdxW-1:0]) ||
         (ctx_on_i[i] && (tail_next >= cfg_q[i].entries)));

    // a second ABORT while one runs has no effect
    assign aborting[i] = queue_status_i[i].aborting || abort_q[i] || abort_hold_q[i];
    assign abort_write[i] = queue_wr[i] && (wr_i.sel.word == QCtrl) && wr_i.mask[0] &&
        wr_i.data[0] && !aborting[i];
  end

  assign tail_refused_o = |tail_refused;
  assign abort_write_o  = abort_write;
  // a disabled queue still skipping for an abort or writing a record
  for (genvar i = 0; i < NumCtx; i++) begin : g_busy
    assign busy_o[i] = aborting[i] || queue_status_i[i].busy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      cfg_q <= '0;
      abort_q <= '0;
      abort_hold_q <= '0;
    end else begin
      // Q_CTRL[0] reads 1 from the write until the queue's own flag takes over
      abort_q <= abort_write;
      abort_hold_q <= abort_q;
      for (int unsigned i = 0; i < NumCtx; i++) begin
        for (int unsigned w = 0; w < NumQueueWords; w++) begin
          if (queue_wr[i] && (wr_i.sel.word == WordIdxW'(w)) && !tail_refused[i]) begin
            words_q[i][w] <= merge(words_q[i][w], wr_i.data, wr_i.mask & QueueRwMask[w]);
          end
        end
        if (latch_i[i]) cfg_q[i] <= cfg_from(words_q[i]);
      end
    end
  end

  for (genvar i = 0; i < NumCtx; i++) begin : g_out
    assign queue_tail_o[i] = words_q[i][QTail][QueueIdxW-1:0];
    assign queue_entries_o[i] = words_q[i][QEntries][QueueIdxW-1:0];
    assign entries_short_o[i] = words_q[i][QEntries][QueueIdxW-1:0] < QueueEntriesMin;
    // Q_ENTRIES rewritten below Q_HEAD or Q_TAIL while the context was disabled
    assign index_outside_o[i] = (queue_status_i[i].head >= words_q[i][QEntries][QueueIdxW-1:0]) ||
        (words_q[i][QTail][QueueIdxW-1:0] >= words_q[i][QEntries][QueueIdxW-1:0]);
  end

  assign queue_cfg_o   = cfg_q;
  assign queue_abort_o = abort_q;

  // Read mux
  logic [NumCtx-1:0][LiteDataW-1:0] queue_rd_word;

  for (genvar i = 0; i < NumCtx; i++) begin : g_read
    queue_status_t status;
    assign status = queue_status_i[i];

    always_comb begin
      unique case (rd_sel_i.word)
        QHead: queue_rd_word[i] = 32'(status.head);
        QCtrl: queue_rd_word[i] = {31'b0, status.aborting || abort_q[i] || abort_hold_q[i]};
        QStatus: queue_rd_word[i] = {16'b0, status.last_status, 6'b0, status.waiting, status.busy};
        QJobs: queue_rd_word[i] = status.jobs;
        QSkipped: queue_rd_word[i] = status.skipped;
        default: begin
          queue_rd_word[i] = (rd_sel_i.word < WordIdxW'(NumQueueWords)) ?
              words_q[i][rd_sel_i.word[3:0]] : '0;
        end
      endcase
    end
  end

  logic unused_sel;
  assign unused_sel = ^{rd_sel_i.glb, rd_sel_i.ctx};

  always_comb begin
    rd_data_o = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      if (rd_sel_i.job_queue[i]) rd_data_o = rd_data_o | queue_rd_word[i];
    end
  end

  `ITH_ASSERT_INIT(queue_count_in_range, NumCtx >= 1 && NumCtx <= MaxCtx)
  for (genvar i = 0; i < NumCtx; i++) begin : g_check
    `ITH_ASSERT(abort_one_cycle, queue_abort_o[i] |=> !queue_abort_o[i])
    `ITH_ASSERT(tail_inside_ring,
                queue_wr[i] && wr_i.sel.word == QTail && !tail_refused[i] && ctx_on_i[i] |=>
                queue_tail_o[i] < cfg_q[i].entries)
    `ITH_ASSERT(cfg_stable_while_on, ctx_on_i[i] && !latch_i[i] |=> $stable(queue_cfg_o[i]))
  end

endmodule
