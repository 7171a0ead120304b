// Context states and drains. A context runs while enabled, and a disable, a
// halt or a RESET drains it: the epoch moves on, and the context waits until
// it holds no segment and its memory traffic is idle. A reset drain logs a
// RESET_DRAIN entry, and a RESET of a halted context drains it the same way.
// A RESUME that arrives while a halt still drains is held until the context
// settles.
// While a context drains, its allocations and packets never wait for ring
// room, so the drain ends once the work in flight has retired.

module ith_sched_drain
  import ith_pkg::*;
#(
    parameter int unsigned NumCtx = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [NumCtx-1:0]             ctx_enable_i,
    input  logic       [NumCtx-1:0]             ctx_cfg_ok_i,
    input  logic       [NumCtx-1:0]             ctx_reset_req_i,
    input  logic       [NumCtx-1:0]             ctx_resume_i,
    input  logic       [NumCtx-1:0]             ctx_halt_req_i,
    input  logic       [NumCtx-1:0]             ctx_mem_idle_i,
    input  logic       [NumCtx-1:0]             ctx_empty_i,
    input  logic       [NumCtx-1:0][      23:0] last_seg_num_i,
    output ctx_state_e [NumCtx-1:0]             state_o,
    output logic       [NumCtx-1:0][EpochW-1:0] epoch_o,
    output logic       [NumCtx-1:0]             drain_done_o,
    output logic       [NumCtx-1:0]             draining_o,
    output logic       [NumCtx-1:0]             open_window_o,
    output logic       [NumCtx-1:0]             start_o,

    output logic     err_valid_o,
    input  logic     err_ready_i,
    output err_evt_t err_o
);

  `include "ith_assert.svh"

  localparam int unsigned CtxIdxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  // Ingest decides an open from the state a clock old, and the open then
  // queues behind at most two opens of each context in the event channel.
  localparam int unsigned OpenLag = 2 * NumCtx + 4;
  localparam int unsigned OpenLagW = $clog2(OpenLag + 1);

  typedef enum logic [1:0] {
    DRAIN_NONE,
    DRAIN_RESET,
    DRAIN_HALT,
    DRAIN_DISABLE
  } drain_e;

  ctx_state_e [NumCtx-1:0] state_q;
  drain_e [NumCtx-1:0] drain_q;
  logic [NumCtx-1:0] enable_q;
  logic [NumCtx-1:0][EpochW-1:0] epoch_q;
  logic [NumCtx-1:0] drain_done_q;
  logic [NumCtx-1:0] log_reset_q;
  logic [NumCtx-1:0] log_hold_q;
  logic [NumCtx-1:0][23:0] log_seg_q;
  logic [NumCtx-1:0] log_ready;
  logic [CtxIdxW-1:0] log_ctx;
  logic [NumCtx-1:0][OpenLagW-1:0] leave_wait_q;
  logic [NumCtx-1:0] settled;
  logic [NumCtx-1:0] resume_held_q;

  // A context that has left the running state stays out of the disabled and
  // running states until every open that ingest made before it saw the change
  // has arrived, so that such a segment gets its record and its packet.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      settled[c] = ctx_empty_i[c] && ctx_mem_idle_i[c] && (leave_wait_q[c] == '0);
      open_window_o[c] = (state_q[c] == CTX_RUNNING) || (leave_wait_q[c] != '0);
      start_o[c] = (state_q[c] == CTX_DISABLED) && ctx_enable_i[c] && !enable_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: CTX_DISABLED};
      drain_q <= '{default: DRAIN_NONE};
      enable_q <= '0;
      epoch_q <= '0;
      drain_done_q <= '0;
      log_reset_q <= '0;
      log_hold_q <= '0;
      log_seg_q <= '0;
      leave_wait_q <= '0;
      resume_held_q <= '0;
    end else begin
      drain_done_q <= '0;
      for (int c = 0; c < NumCtx; c++) begin
        enable_q[c] <= ctx_enable_i[c];
        // RESUME is a one-clock pulse. A halted context keeps it until it
        // leaves the halted state, and drops it with an invalid
        // configuration, where RESUME has no effect.
        resume_held_q[c] <= (state_q[c] == CTX_HALTED) && ctx_cfg_ok_i[c] &&
            (ctx_resume_i[c] || resume_held_q[c]);
        if (state_q[c] == CTX_RUNNING) leave_wait_q[c] <= OpenLagW'(OpenLag);
        else if (leave_wait_q[c] != '0) leave_wait_q[c] <= leave_wait_q[c] - 1'b1;
        if (err_valid_o && err_ready_i && log_ctx == CtxIdxW'(c)) log_reset_q[c] <= 1'b0;

        // A RESET entry names the last segment the port opened, dropped ones
        // included. The port still opens segments for a few clocks after the
        // state change, so the entry follows last_seg_num_i for OpenLag clocks.
        if (log_hold_q[c]) begin
          log_seg_q[c] <= last_seg_num_i[c];
          if (leave_wait_q[c] == '0) log_hold_q[c] <= 1'b0;
        end

        unique case (state_q[c])
          CTX_DISABLED: begin
            if (ctx_enable_i[c] && !enable_q[c]) begin
              state_q[c] <= ctx_cfg_ok_i[c] ? CTX_RUNNING : CTX_HALTED;
              drain_q[c] <= ctx_cfg_ok_i[c] ? DRAIN_NONE : DRAIN_HALT;
            end
          end

          CTX_RUNNING: begin
            if (!ctx_enable_i[c]) begin
              state_q[c] <= CTX_DRAINING;
              drain_q[c] <= DRAIN_DISABLE;
              epoch_q[c] <= epoch_q[c] + 1'b1;
            end else if (ctx_halt_req_i[c]) begin
              state_q[c] <= CTX_HALTED;
              drain_q[c] <= DRAIN_HALT;
              epoch_q[c] <= epoch_q[c] + 1'b1;
            end else if (ctx_reset_req_i[c]) begin
              state_q[c] <= CTX_DRAINING;
              drain_q[c] <= DRAIN_RESET;
              epoch_q[c] <= epoch_q[c] + 1'b1;
              log_reset_q[c] <= 1'b1;
              log_hold_q[c] <= 1'b1;
              log_seg_q[c] <= last_seg_num_i[c];
            end
          end

          CTX_DRAINING: begin
            if (settled[c]) begin
              drain_q[c] <= DRAIN_NONE;
              if (drain_q[c] == DRAIN_RESET && ctx_enable_i[c]) begin
                state_q[c] <= ctx_cfg_ok_i[c] ? CTX_RUNNING : CTX_HALTED;
                drain_done_q[c] <= 1'b1;
              end else begin
                state_q[c] <= CTX_DISABLED;
                drain_done_q[c] <= (drain_q[c] == DRAIN_RESET);
              end
            end
          end

          // A halted context finishes the segments it already received, then
          // waits for RESUME, a RESET or a disable.
          CTX_HALTED: begin
            if (ctx_reset_req_i[c] && ctx_enable_i[c]) begin
              state_q[c] <= CTX_DRAINING;
              drain_q[c] <= DRAIN_RESET;
              epoch_q[c] <= epoch_q[c] + 1'b1;
              log_reset_q[c] <= 1'b1;
              log_hold_q[c] <= 1'b1;
              log_seg_q[c] <= last_seg_num_i[c];
            end else if (settled[c]) begin
              drain_q[c] <= DRAIN_NONE;
              if (!ctx_enable_i[c]) begin
                state_q[c] <= CTX_DISABLED;
              end else if ((ctx_resume_i[c] || resume_held_q[c]) && ctx_cfg_ok_i[c]) begin
                state_q[c] <= CTX_RUNNING;
              end
            end
          end

          default: state_q[c] <= CTX_DISABLED;
        endcase
      end
    end
  end

  assign state_o = state_q;
  assign epoch_o = epoch_q;
  assign drain_done_o = drain_done_q;

  // from the start of a drain until it completes
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      draining_o[c] = (drain_q[c] != DRAIN_NONE);
    end
  end

  // drain entries for the error log
  assign log_ready = log_reset_q & ~log_hold_q;

  always_comb begin
    log_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (log_ready[c]) log_ctx = CtxIdxW'(c);
    end
  end
  assign err_valid_o = (log_ready != '0);
  assign err_o.code = ERR_RESET_DRAIN;
  assign err_o.ctx = CtxW'(log_ctx);
  assign err_o.seg_num = log_seg_q[log_ctx];
  assign err_o.detail = 32'(epoch_q[log_ctx]);

  `ITH_ASSERT_HANDSHAKE(err, err_valid_o, err_ready_i, err_o)
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    // a drain ends only with its context settled, and covers the draining state
    `ITH_ASSERT(drain_ends_settled, $past(draining_o[c]) && !draining_o[c] |-> $past(settled[c]))
    `ITH_ASSERT(draining_state_drains, state_q[c] == CTX_DRAINING |-> draining_o[c])
    `ITH_ASSERT(resume_held_while_halted, resume_held_q[c] |-> $past(state_q[c] == CTX_HALTED))
    `ITH_ASSERT(leave_after_open_lag,
                $past(
                    state_q[c]
                ) inside {CTX_DRAINING, CTX_HALTED} &&
                    state_q[c] inside {CTX_DISABLED, CTX_RUNNING} |-> $past(
                    leave_wait_q[c]
                ) == '0)
  end

endmodule
