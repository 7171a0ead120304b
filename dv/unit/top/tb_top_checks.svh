  // ---------------------------------------------------------------------------
  // Figures of the cross-unit checks in ith_core
  // ---------------------------------------------------------------------------

  // first cutoff offered by bpc and first cutoff rda can take, in clocks after
  // the last release of rst_ni
  longint release_cycle = -1;
  longint first_beat_cycle = -1;
  longint first_cut_offer = -1;
  longint first_cut_ready = -1;
  longint cut_held = 0;

  // opens that reach sched after their context left the running state
  int leaves[Ports] = '{default: 0};
  int late_opens = 0;
  int latest_open = -1;
  int since_running[Ports] = '{default: -1};

  // RING_WRITE moves and packet reports
  int ring_moves = 0;
  int packet_reports = 0;
  int closest_report = -1;
  longint last_move[Ports] = '{default: -1};

  always @(posedge clk) begin
    if (!rst_n) begin
      release_cycle = -1;
      first_beat_cycle = -1;
      first_cut_offer = -1;
      first_cut_ready = -1;
      cut_held = 0;
    end else begin
      if (release_cycle < 0) release_cycle = cycle;
      if (first_beat_cycle < 0 && (s_tvalid & s_tready) != '0) first_beat_cycle = cycle;
      if (first_cut_offer < 0 && u_dut.u_core.cut_valid) first_cut_offer = cycle;
      if (first_cut_ready < 0 && u_dut.u_core.cut_ready) first_cut_ready = cycle;
      if (u_dut.u_core.cut_valid && !u_dut.u_core.cut_ready) cut_held++;
    end

    for (int c = 0; c < Ports; c++) begin
      if (!rst_n) begin
        since_running[c] = -1;
        last_move[c] = -1;
        continue;
      end

      if (u_dut.u_core.ctx_state[c] == CTX_RUNNING) begin
        since_running[c] = 0;
      end else if (since_running[c] >= 0) begin
        if (since_running[c] == 0) leaves[c]++;
        since_running[c]++;
      end
      if (u_dut.u_core.seg_open_valid && u_dut.u_core.seg_open.ctx == CtxW'(c) &&
          u_dut.u_core.ctx_state[c] != CTX_RUNNING) begin
        late_opens++;
        if (since_running[c] > latest_open) latest_open = since_running[c];
      end

      if (u_dut.u_core.ring_move[c]) begin
        ring_moves++;
        last_move[c] = cycle;
      end
      if (u_dut.u_core.packet_report[c]) begin
        packet_reports++;
        if (last_move[c] >= 0 && (closest_report < 0 || cycle - last_move[c] < closest_report))
          closest_report = int'(cycle - last_move[c]);
      end
    end
  end

  final begin
    if (first_cut_offer >= 0)
      $display("checks: first cutoff offered %0d clocks after reset (%0d after the first beat), rda ready from %0d, %0d clocks held",
               first_cut_offer - release_cycle, first_cut_offer - first_beat_cycle,
               first_cut_ready - release_cycle, cut_held);
    $display("checks: %0d context exits from running, %0d opens after an exit, latest %0d clocks after (limit %0d)",
             leaves.sum(), late_opens, latest_open, 2 * Ports + 4);
    $display("checks: %0d RING_WRITE moves, %0d packet reports, closest report %0d clocks after its move",
             ring_moves, packet_reports, closest_report);
  end
