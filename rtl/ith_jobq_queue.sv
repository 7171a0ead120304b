// Bookkeeping of one job queue: head and fetch indices, the descriptor that
// waits for its turn, the job in progress and its counts, the abort, and the
// completion record the queue asks for. A job ends when its last packet is
// in and the stub entries its packets' reports call for are in the log, when
// the drain of an abort, a disable or a RESET is over, or when a halt has
// drained the context.

module ith_jobq_queue
  import ith_pkg::*;
  import ith_jobq_pkg::*;
#(
    parameter int unsigned CtxIndex = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    input  ctx_state_e                    state_i,
    input  logic                          mem_idle_i,
    input  logic          [QueueIdxW-1:0] entries_i,
    input  logic          [QueueIdxW-1:0] entries_next_i,
    input  logic          [QueueIdxW-1:0] tail_i,
    input  logic                          abort_i,
    output queue_status_t                 status_o,
    output logic                          done_o,
    // descriptor fetch
    output logic                          fetch_want_o,
    output logic          [QueueIdxW-1:0] fetch_index_o,
    input  logic                          fetch_take_i,
    input  logic                          fetch_done_i,
    input  desc_t                         desc_i,
    // job start
    output logic                          start_want_o,
    output desc_t                         desc_o,
    input  logic                          start_take_i,
    input  logic                          ack_valid_i,
    input  logic                          ack_ok_i,
    // memory source
    output logic                          stream_start_o,
    output logic                          stream_run_o,
    input  logic                          stream_done_i,
    input  logic                          stream_idle_i,
    // events of the context
    input  logic                          opened_i,
    input  logic                          packet_i,
    input  pack_done_t                    packet_info_i,
    input  logic                          log_i,
    input  err_code_e                     log_code_i,
    input  logic                          log_pending_i,
    // completion record
    output logic                          rec_want_o,
    output record_t                       rec_o,
    input  logic                          rec_take_i,
    input  logic                          rec_done_i
);

  `include "ith_assert.svh"

  localparam logic [CtxW-1:0] Ctx = CtxW'(CtxIndex);
  localparam int unsigned HaltSettle = 8;

  typedef enum logic [2:0] {
    Q_IDLE,
    Q_START,
    Q_ACK,
    Q_JOB,
    Q_RECORD,
    Q_WRITING
  } phase_e;

  function automatic logic [QueueIdxW-1:0] next_index(input logic [QueueIdxW-1:0] index,
                                                      input logic [QueueIdxW-1:0] entries);
    next_index = (index + 1'b1 == entries) ? '0 : index + 1'b1;
  endfunction

  phase_e phase_q;
  logic [QueueIdxW-1:0] head_q;
  logic [QueueIdxW-1:0] fetch_q;
  logic fetch_busy_q;
  logic fetch_drop_q;
  logic desc_valid_q;
  desc_t desc_q;
  desc_t job_q;

  // abort
  logic aborting_q;
  logic [QueueIdxW-1:0] abort_tail_q;
  logic [QueueIdxW-1:0] abort_entries_q;
  logic expect_drain_q;
  logic saw_drain_q;

  // job in progress
  logic job_error_q;
  logic job_aborted_q;
  logic job_disabled_q;
  logic job_off_q;
  logic job_reset_q;
  logic start_reset_q;
  logic truncated_q;
  // a packet of the job had a write burst refused
  logic refused_q;
  logic [JobSegW:0] opened_q;
  logic [JobSegW:0] packets_q;
  logic [31:0] written_q;
  logic [31:0] bytes_q;
  // stub entries the job's packets call for, and those logged
  logic [JobSegW:0] budget_due_q;
  logic [JobSegW:0] budget_logged_q;
  logic [JobSegW:0] large_due_q;
  logic [JobSegW:0] large_logged_q;
  seg_flags_t flags_q;
  err_code_e first_err_q;
  logic [SettleW-1:0] settle_q;
  logic [NumChecks-1:0] refuse_q;

  // counters shown to software
  logic [CountW-1:0] jobs_q;
  logic [CountW-1:0] skipped_q;
  job_status_e last_status_q;
  logic done_q;

  logic running;
  logic settled;
  logic drained;
  logic halt_drained;
  logic disable_drained;
  logic reset_drained;
  logic job_next;
  logic job_complete;
  logic pending_zero;
  logic entries_in;
  logic reset_drain;
  logic skip_now;
  logic [QueueIdxW-1:0] skip_count;

  // Q_ENTRIES is latched at enable and used from the fetch on, many clocks
  // later, so we take it through a register to keep the port off the index and
  // skip arithmetic.
  logic [QueueIdxW-1:0] entries_q;
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      enable_q  <= 1'b0;
    end else begin
      entries_q <= entries_i;
      enable_q  <= enable_i;
    end
  end

  assign running = enable_i && (state_i == CTX_RUNNING);
  assign pending_zero = (opened_q == packets_q);
  assign entries_in = (budget_logged_q >= budget_due_q) && (large_logged_q >= large_due_q) &&
      !log_pending_i;
  // only a RESET drains a context that stays enabled
  assign reset_drain = enable_i && (state_i == CTX_DRAINING) && !aborting_q && !abort_i;
  assign settled = (settle_q == SettleW'(HaltSettle));
  assign drained = (!expect_drain_q || (saw_drain_q && state_i != CTX_DRAINING)) &&
      stream_idle_i && !fetch_busy_q && pending_zero && settled && entries_in;
  assign halt_drained = (state_i == CTX_HALTED) && pending_zero && mem_idle_i && stream_idle_i &&
      settled && entries_in;
  // the context may be enabled again before the last entries are in
  assign disable_drained = (job_off_q || state_i == CTX_DISABLED) && pending_zero && mem_idle_i &&
      stream_idle_i && settled && entries_in;
  assign reset_drained = job_reset_q && (state_i != CTX_DRAINING) && stream_idle_i &&
      pending_zero && settled && entries_in;
  // A packet may be reported before its stub entry is raised, so the record
  // waits for the entries that the packet reports call for, not only for
  // those already raised, and for the settle time, in which a halt caused by
  // the last packet's write reaches the state input.
  assign job_complete = stream_done_i && (packets_q == (JobSegW + 1)'(job_q.segments)) &&
      settled && entries_in;
  // the entry after the one in hand, where a disable resumes
  assign job_next = (phase_q == Q_JOB) || (phase_q == Q_RECORD) || (phase_q == Q_WRITING);
  assign skip_now = (phase_q == Q_IDLE) && aborting_q && drained;
  // Q_ENTRIES rewritten below Q_HEAD while disabled leaves the entries from
  // Q_HEAD on outside the ring, so only those below Q_TAIL are counted.
  assign skip_count = (head_q >= abort_entries_q) ? abort_tail_q :
      (abort_tail_q >= head_q) ? abort_tail_q - head_q : abort_tail_q + abort_entries_q - head_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  assign fetch_want_o = running && !aborting_q && !desc_valid_q && !fetch_busy_q &&
      (fetch_q != tail_i);
  assign fetch_index_o = fetch_q;

  assign start_want_o = (phase_q == Q_START) && running && !aborting_q;
  assign desc_o = job_q;

  assign stream_run_o = running && (phase_q == Q_JOB) && !aborting_q && !job_error_q &&
      !job_reset_q;

  always_comb begin
    rec_o = '0;
    rec_o.ctx = Ctx;
    rec_o.index = job_q.index;
    rec_o.tag = job_q.tag;
    if (refuse_q != '0) begin
      rec_o.status = JOB_REFUSED;
      rec_o.error  = ERR_BAD_DESCRIPTOR;
      rec_o.failed = refuse_q;
    end else begin
      if (job_error_q) begin
        rec_o.status = JOB_ERROR;
      end else if (job_aborted_q) begin
        rec_o.status = JOB_ABORTED;
      end else if (truncated_q) begin
        rec_o.status = JOB_TRUNCATED;
      end else begin
        rec_o.status = JOB_DONE;
      end
      rec_o.error   = first_err_q;
      rec_o.bytes   = bytes_q;
      rec_o.packets = written_q;
      rec_o.flags   = flags_q;
    end
  end

  assign rec_want_o = (phase_q == Q_RECORD);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  logic unused_packet;
  assign unused_packet = ^{packet_info_i.ctx, packet_info_i.slot};

  logic packet_counted;
  logic [31:0] padded_bytes;

  assign packet_counted = packet_i && (phase_q == Q_JOB);
  assign padded_bytes   = (packet_info_i.bytes + 32'd31) & ~32'd31;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= Q_IDLE;
      head_q <= '0;
      fetch_q <= '0;
      fetch_busy_q <= 1'b0;
      fetch_drop_q <= 1'b0;
      desc_valid_q <= 1'b0;
      desc_q <= '0;
      job_q <= '0;
      aborting_q <= 1'b0;
      abort_tail_q <= '0;
      abort_entries_q <= '0;
      expect_drain_q <= 1'b0;
      saw_drain_q <= 1'b0;
      job_error_q <= 1'b0;
      job_aborted_q <= 1'b0;
      job_disabled_q <= 1'b0;
      job_off_q <= 1'b0;
      job_reset_q <= 1'b0;
      start_reset_q <= 1'b0;
      truncated_q <= 1'b0;
      refused_q <= 1'b0;
      opened_q <= '0;
      packets_q <= '0;
      written_q <= '0;
      bytes_q <= '0;
      budget_due_q <= '0;
      budget_logged_q <= '0;
      large_due_q <= '0;
      large_logged_q <= '0;
      flags_q <= '0;
      first_err_q <= ERR_NONE;
      settle_q <= '0;
      refuse_q <= '0;
      jobs_q <= '0;
      skipped_q <= '0;
      last_status_q <= JOB_DONE;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // fetch, dropped when an abort or a disable came in between
      if (fetch_take_i) begin
        fetch_busy_q <= 1'b1;
        fetch_drop_q <= 1'b0;
      end
      if (fetch_done_i) begin
        fetch_busy_q <= 1'b0;
        if (!fetch_drop_q && !aborting_q && enable_i) begin
          desc_valid_q <= 1'b1;
          desc_q <= desc_i;
          fetch_q <= next_index(fetch_q, entries_q);
        end
      end

      // settle time after the last event of the context
      if (packet_i || log_i || stream_start_o) begin
        settle_q <= '0;
      end else if (!settled) begin
        settle_q <= settle_q + 1'b1;
      end

      // events of the job in progress
      if (phase_q == Q_JOB) begin
        if (opened_i) opened_q <= opened_q + 1'b1;
        if (packet_counted) begin
          packets_q <= packets_q + 1'b1;
          flags_q   <= flags_q | packet_info_i.flags;
          // words 9 and 10 end before the first packet with a refused burst
          if (packet_info_i.refused) refused_q <= 1'b1;
          if (packet_info_i.written && !packet_info_i.refused && !refused_q) begin
            written_q <= written_q + 32'd1;
            bytes_q   <= bytes_q + padded_bytes;
          end
          // Pack raises PACKET_TOO_LARGE for every stub it makes for want of
          // room, which is a stub that is not a written budget stub. We do not
          // go by the truncated flag, which a coded-area stop also sets and
          // which leaves the status DONE.
          if (packet_info_i.stub && (!packet_info_i.budget_stub || !packet_info_i.written)) begin
            large_due_q <= large_due_q + 1'b1;
            truncated_q <= 1'b1;
          end
          if (packet_info_i.budget_stub) budget_due_q <= budget_due_q + 1'b1;
        end
        if (log_i && first_err_q == ERR_NONE) first_err_q <= log_code_i;
        if (log_i && log_code_i == ERR_BUDGET_STUB) budget_logged_q <= budget_logged_q + 1'b1;
        if (log_i && log_code_i == ERR_PACKET_TOO_LARGE) large_logged_q <= large_logged_q + 1'b1;
        if (state_i == CTX_HALTED) job_error_q <= 1'b1;
        // a RESET or ABORT of a halted context ends its job as aborted
        if (enable_i && state_i == CTX_DRAINING) job_error_q <= 1'b0;
        if (!enable_i) job_disabled_q <= 1'b1;
        if (job_disabled_q && state_i == CTX_DISABLED) job_off_q <= 1'b1;
        if (reset_drain) job_reset_q <= 1'b1;
      end

      // a RESET after the start went to csr ends the job once it is answered
      if (phase_q == Q_ACK && reset_drain) start_reset_q <= 1'b1;

      // abort request, taken while disabled as well
      if (abort_i && !aborting_q) begin
        aborting_q <= 1'b1;
        abort_tail_q <= tail_i;
        // a disabled queue counts the skip in the ring it will be enabled with
        abort_entries_q <= enable_q ? entries_q : entries_next_i;
        expect_drain_q <= (state_i == CTX_RUNNING);
        saw_drain_q <= 1'b0;
        if (fetch_busy_q && !fetch_done_i) fetch_drop_q <= 1'b1;
      end else if (aborting_q && state_i == CTX_DRAINING) begin
        saw_drain_q <= 1'b1;
      end

      unique case (phase_q)
        Q_IDLE: begin
          if (aborting_q) begin
            if (skip_now) begin
              // skip up to the tail of the abort cycle
              skipped_q <= skipped_q + CountW'(skip_count);
              head_q <= abort_tail_q;
              fetch_q <= abort_tail_q;
              desc_valid_q <= 1'b0;
              aborting_q <= 1'b0;
            end
          end else if (desc_valid_q && running) begin
            job_q <= desc_q;
            desc_valid_q <= 1'b0;
            if (desc_q.failed != '0) begin
              refuse_q <= desc_q.failed;
              phase_q  <= Q_RECORD;
            end else begin
              refuse_q <= '0;
              start_reset_q <= 1'b0;
              phase_q <= Q_START;
            end
          end
        end

        // an abort before csr has the start skips the entry with the others
        Q_START: begin
          if (start_take_i) begin
            phase_q <= Q_ACK;
          end else if (aborting_q) begin
            phase_q <= Q_IDLE;
          end
        end

        Q_ACK: begin
          if (ack_valid_i) begin
            if (ack_ok_i) begin
              phase_q <= Q_JOB;
              job_error_q <= 1'b0;
              job_aborted_q <= 1'b0;
              job_disabled_q <= 1'b0;
              job_off_q <= 1'b0;
              job_reset_q <= start_reset_q || reset_drain;
              truncated_q <= 1'b0;
              refused_q <= 1'b0;
              opened_q <= '0;
              packets_q <= '0;
              written_q <= '0;
              bytes_q <= '0;
              budget_due_q <= '0;
              budget_logged_q <= '0;
              large_due_q <= '0;
              large_logged_q <= '0;
              flags_q <= '0;
              first_err_q <= ERR_NONE;
            end else begin
              refuse_q <= NumChecks'(1) << CheckWork;
              phase_q  <= Q_RECORD;
            end
          end
        end

        // a disable drains the context as an abort does, and an abort that
        // meets it still skips once the record is written
        Q_JOB: begin
          if (job_disabled_q || !enable_i) begin
            if (disable_drained) begin
              job_aborted_q <= !job_complete || aborting_q;
              phase_q <= Q_RECORD;
            end
          end else if (aborting_q) begin
            if (drained) begin
              job_aborted_q <= 1'b1;
              phase_q <= Q_RECORD;
            end
          end else if (job_reset_q) begin
            // a RESET ends the job as a disable does, and the queue goes on
            if (reset_drained) begin
              job_aborted_q <= !job_complete;
              phase_q <= Q_RECORD;
            end
          end else if (job_error_q) begin
            if (halt_drained) phase_q <= Q_RECORD;
          end else if (job_complete) begin
            phase_q <= Q_RECORD;
          end
        end

        Q_RECORD: begin
          if (rec_take_i) phase_q <= Q_WRITING;
        end

        Q_WRITING: begin
          if (rec_done_i) begin
            head_q <= next_index(head_q, entries_q);
            jobs_q <= jobs_q + 1'b1;
            last_status_q <= rec_o.status;
            done_q <= 1'b1;
            phase_q <= Q_IDLE;
          end
        end

        default: phase_q <= Q_IDLE;
      endcase

      // A disabled queue forgets its work, except the job in hand, its record
      // and an abort, which still skips the pending entries.
      if (!enable_i) begin
        if (!job_next) phase_q <= Q_IDLE;
        desc_valid_q <= 1'b0;
        if (!skip_now) fetch_q <= job_next ? next_index(head_q, entries_i) : head_q;
        if (fetch_busy_q && !fetch_done_i) fetch_drop_q <= 1'b1;
      end
    end
  end

  assign stream_start_o = (phase_q == Q_ACK) && ack_valid_i && ack_ok_i;

  assign done_o = done_q;
  assign status_o = '{
          head: head_q,
          busy: (phase_q != Q_IDLE),
          waiting: desc_valid_q,
          aborting: aborting_q,
          last_status: last_status_q,
          jobs: jobs_q,
          skipped: skipped_q
      };

  `ITH_ASSERT(take_when_wanted, fetch_take_i |-> fetch_want_o)
  `ITH_ASSERT(fetch_done_when_busy, fetch_done_i |-> fetch_busy_q)
  `ITH_ASSERT(start_take_when_wanted, start_take_i |-> start_want_o)
  `ITH_ASSERT(record_take_when_wanted, rec_take_i |-> rec_want_o)
  `ITH_ASSERT(record_done_when_writing, rec_done_i |-> phase_q == Q_WRITING)
  `ITH_ASSERT(packets_within_opened, packets_q <= opened_q || phase_q != Q_JOB)
  `ITH_ASSERT(stream_start_idle, stream_start_o |-> stream_idle_i)
  `ITH_ASSERT(entries_steady, running |-> entries_q == entries_i)
  // csr refuses an enable with Q_HEAD or Q_TAIL outside the ring
  `ITH_ASSERT(head_inside_ring, running && enable_q |-> head_q < entries_q && fetch_q < entries_q)
  // the record is decided only once the entries of the job's packets are in
  `ITH_ASSERT(
      packet_entries_in_job,
      log_i && (log_code_i inside {ERR_BUDGET_STUB, ERR_PACKET_TOO_LARGE, ERR_CODED_AREA_FULL}) |-> phase_q == Q_JOB)

endmodule
