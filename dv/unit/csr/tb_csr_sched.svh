// Scheduler stand-in of the csr benches: one clock of a context, halted state
// aside. A disable or a reset request drains for DrainCycles, then the context
// runs again or stays disabled. The including module declares drain_left and
// drain_by_reset.

  function automatic ctx_state_e sched_next(input int i, input ctx_state_e state);
    sched_next = state;
    unique case (state)
      CTX_DISABLED: begin
        if (ctx_enable[i]) sched_next = ctx_cfg_ok[i] ? CTX_RUNNING : CTX_HALTED;
      end
      CTX_RUNNING: begin
        if (!ctx_enable[i] || ctx_reset_req[i]) begin
          sched_next = CTX_DRAINING;
          drain_left[i] = DrainCycles;
          drain_by_reset[i] = ctx_enable[i];
          ctx_epoch[i] = ctx_epoch[i] + 1'b1;
        end
      end
      CTX_DRAINING: begin
        if (drain_left[i] == 0) begin
          if (drain_by_reset[i]) ctx_drain_done[i] = 1'b1;
          sched_next = (drain_by_reset[i] && ctx_enable[i]) ? CTX_RUNNING : CTX_DISABLED;
        end else begin
          drain_left[i]--;
        end
      end
      default: ;
    endcase
  endfunction

  task automatic wait_state(input int ctx, input ctx_state_e state, input int bound = 400);
    int n = 0;
    while (ctx_state[ctx] != state) begin
      @(negedge clk);
      if (++n > bound) fail($sformatf("context %0d never reached state %0d", ctx, state));
    end
  endtask
