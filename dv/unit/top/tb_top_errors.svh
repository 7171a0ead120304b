  // ---------------------------------------------------------------------------
  // Error responses, the reduced top and the fill of lossy segments
  // ---------------------------------------------------------------------------

  localparam int unsigned ErrSettle = 20_000;

  function automatic void error_line(string what);
    errors++;
    $display("ERROR: %s: %s", test_name, what);
  endfunction

  function automatic logic [1:0] error_response();
    return settings.exists("err_resp") ? 2'(setting("err_resp")) : RespSlverr;
  endfunction

  function automatic string response_name(logic [1:0] resp);
    return resp == RespDecerr ? "DECERR" : "SLVERR";
  endfunction

  function automatic string error_case();
    string direction = "read";
    if (setting("err_write") != 0) direction = "write";
    return $sformatf("ID %0d %s bursts %0d to %0d %s", setting("err_id"), direction,
                     setting("err_first"), setting("err_first") + setting("err_count") - 1,
                     response_name(error_response()));
  endfunction

  // reads every packet up to RING_WRITE without comparing it
  task automatic drain_ring_plain(int ctx, ref byte unsigned packets[$][$]);
    logic [31:0] value;
    byte unsigned bytes[$];
    longint length;
    u_axil.read(ctx_reg(ctx, CtxRingWrite), value);
    while (ring_read[ctx] != longint'(value) && packets.size() < 8) begin
      read_packet(ctx, bytes, length);
      dump_packet(ctx, bytes);
      packets.push_back(bytes);
      packet_bytes[ctx].push_back(int'(length));
      received[ctx]++;
      ring_read[ctx] = (ring_read[ctx] + ((length + 31) / 32) * 32) % ring_size[ctx];
      u_axil.write(ctx_reg(ctx, CtxRingRead), 32'(ring_read[ctx]));
    end
  endtask

  // The header of the packet of a segment whose burst was answered with an
  // error: the error flag, and either the header-only packet of a segment being
  // received (0x21) or a packet of the whole segment.
  function automatic void check_error_packet(byte unsigned seen[$]);
    byte unsigned want[$];
    int kind = int'(setting("err_kind"));
    int length, table_bytes;
    bit header_only;
    expected_packet(0, 0, want);
    if (seen.size() < 8) begin
      error_line($sformatf("%s: a packet of %0d bytes", error_case(), seen.size()));
      return;
    end
    header_only = seen[3] == 0;
    if (!seen[2][5])
      error_line($sformatf("%s: expected the error flag [5] in the packet of segment 0, seen flags %02h (%s)",
                           error_case(), seen[2], header_text(seen)));
    if (segment_number(seen) != 0)
      error_line($sformatf("%s: expected segment 0, seen %s", error_case(), header_text(seen)));
    if (kind == 1 && !header_only)
      error_line($sformatf("%s: the burst came while the segment was received, expected the header-only packet with flags 21, seen %s",
                           error_case(), header_text(seen)));
    if (kind == 2 && header_only)
      error_line($sformatf("%s: the segment was received whole, expected a packet of its 64 lines, seen %s",
                           error_case(), header_text(seen)));
    if (header_only) begin
      if (seen[2] != 8'h21 || seen.size() != 32 || {seen[23], seen[22], seen[21], seen[20]} != 0)
        error_line($sformatf("%s: expected the 32-byte header-only packet, flags 21, no table, seen %0d bytes, %s",
                             error_case(), seen.size(), header_text(seen)));
    end else begin
      if (seen[3] != 8'd64 || seen[2][0])
        error_line($sformatf("%s: expected 64 lines without the partial flag, seen %s",
                             error_case(), header_text(seen)));
      if (!seen[2][4]) begin
        length = int'({seen[19], seen[18], seen[17], seen[16]});
        table_bytes = int'({seen[23], seen[22], seen[21], seen[20]});
        if (length != seen.size() || 32 + table_bytes > length || length > setting("budget"))
          error_line($sformatf("%s: packet length %0d, table %0d, %0d bytes read, budget %0d",
                               error_case(), length, table_bytes, seen.size(),
                               setting("budget")));
      end
    end
    // The error flag, and a stub, are the only flags that the error adds to
    // those of the model's packet. A truncated flag needs its own entry.
    if (settings.exists("err_exact") && seen.size() >= 3 && want.size() >= 3 &&
        (seen[2] & ~(want[2] | 8'h30)) != 0)
      error_line($sformatf("%s: expected the flags of the model's packet (%02h) with the error flag and at most the stub flag, seen flags %02h (%s)",
                           error_case(), want[2], seen[2], header_text(seen)));
    // context, geometry and mode as the model's header
    if (seen.size() >= 16 && want.size() >= 16)
      for (int i = 8; i < 16; i++)
        if (seen[i] != want[i]) begin
          error_line($sformatf("%s: header byte %0d (%s) %02h, expected %02h", error_case(), i,
                               field_name(i, 0), seen[i], want[i]));
          break;
        end
  endfunction

  task automatic test_axi_error();
    byte unsigned packets[$][$];
    logic [31:0] status, data0, data1, value;
    longint start;
    int axi_entries = 0;
    int other_entries = 0;
    int count = int'(setting("err_count"));
    bit write = setting("err_write") != 0;
    logic [1:0] resp = error_response();
    int to = settings.exists("err_reset") ? int'(setting("segment_beats")) : -1;

    u_mem.add_burst_error(AxiIdW'(setting("err_id")), write, int'(setting("err_first")),
                          count, resp);
    if (settings.exists("mem_latency_low"))
      u_mem.set_latency(int'(setting("mem_latency_low")), int'(setting("mem_latency_high")));
    if (settings.exists("err_stale")) u_mem.set_stale(1'b1);
    check_identity();
    configure(0);
    start = cycle;
    fork
      u_sensor0.pace(int'(setting("rate")), 0, to);
      begin
        while (packets.size() == 0 && cycle - start < setting("err_wait")) begin
          cycles(PollCycles);
          drain_ring_plain(0, packets);
        end
        while (u_sensor0.busy && cycle - start < setting("err_wait")) cycles(100);
        if (u_sensor0.busy) begin
          error_line($sformatf("%s: the sensor port took %0d of %0d beats in %0d cycles",
                               error_case(), u_sensor0.accepted, u_sensor0.beats.size(),
                               cycle - start));
          u_sensor0.stop();
        end
      end
    join
    cycles(ErrSettle);
    drain_ring_plain(0, packets);
    $display("%s: %s, %0d error responses given, %0d packets read", test_name, error_case(),
             u_mem.burst_errors, packets.size());

    if (u_mem.burst_errors != count)
      error_line($sformatf("%s: the memory answered %0d bursts with %s, the test needs %0d",
                           error_case(), u_mem.burst_errors, response_name(resp), count));
    if (packets.size() != 1)
      error_line($sformatf("%s: expected exactly 1 packet (segment 0), seen %0d", error_case(),
                           packets.size()));
    foreach (packets[i]) $display("  packet %0d: %0d bytes, %s", i, packets[i].size(),
                                  header_text(packets[i]));
    if (packets.size() != 0) check_error_packet(packets[0]);

    // one AXI_RESPONSE entry and nothing else
    u_axil.read(RegErrlogStatus, status);
    for (int i = 0; i < int'(status[5:0]); i++) begin
      u_axil.read(RegErrlogData0, data0);
      u_axil.read(RegErrlogData1, data1);
      $display("  error log: code %0d context %0d segment %0d detail %h", data0[31:28],
               data0[26:24], data0[23:0], data1);
      if (data0[31:28] == ErrAxiResponse && data0[26:24] == 3'd0 && data1[1:0] == resp &&
          data1[4] == write)
        axi_entries++;
      else other_entries++;
    end
    if (axi_entries != 1 || other_entries != 0)
      error_line($sformatf("%s: expected one AXI_RESPONSE entry (context 0, DATA1[1:0] %0d, [4] %0d) and no other, seen %0d and %0d others",
                           error_case(), resp, write, axi_entries, other_entries));

    u_axil.read(ctx_reg(0, CtxStatus), status);
    if (status[1:0] != 2'd3 || status[2])
      error_line($sformatf("%s: expected STATUS halted (state 3, configuration valid), seen %h",
                           error_case(), status));
    u_axil.read(ctx_reg(0, CtxSegments), value);
    if (value != 1) error_line($sformatf("%s: SEGMENTS %0d, expected 1", error_case(), value));
    u_axil.read(ctx_reg(0, CtxPackets), value);
    if (value != 32'(packets.size()) || value != 1)
      error_line($sformatf("%s: PACKETS %0d, expected 1, %0d read", error_case(), value,
                           packets.size()));
    u_axil.read(ctx_reg(0, CtxErrors), value);
    if (value != 1) error_line($sformatf("%s: ERRORS %0d, expected 1", error_case(), value));
    if (packets.size() != 0) begin
      u_axil.read(ctx_reg(0, CtxLastBytes), value);
      if (value != 32'(packets[$].size()))
        error_line($sformatf("%s: LAST_BYTES %0d, the last packet has %0d bytes", error_case(),
                             value, packets[$].size()));
    end
    if (settings.exists("err_reset")) error_reset_next(packets.size());
    if (u_mem.protocol_errors != 0)
      error_line($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));
  endtask

  // A RESET with ENABLE kept takes the halted context back to running, and the
  // next segment is coded as the model codes it.
  task automatic error_reset_next(int read);
    int per_segment = int'(setting("segment_beats"));
    logic [31:0] value, status, segments, packets, data0[$], data1[$];
    string stimulus, entries;
    longint start = cycle;
    bit taken;
    int drains = 0;

    stimulus = $sformatf("%s, then a RESET and segment 1", error_case());
    u_mem.clear_burst_errors();
    u_axil.write(ctx_reg(0, CtxCtrl), 32'h3);
    do begin
      cycles(ControlPoll);
      u_axil.read(ctx_reg(0, CtxCtrl), value);
    end while (value[1] && cycle - start < DrainLimit);
    u_axil.read(ctx_reg(0, CtxStatus), status);
    $display("context 0: RESET at cycle %0d, drain complete after %0d cycles, STATUS %h", start,
             cycle - start, status);
    if (value[1] || status[1:0] != 2'd1) begin
      error_line($sformatf("%s: expected the context running after the drain, seen CTRL %h STATUS %h after %0d cycles",
                           stimulus, value, status, cycle - start));
      return;
    end

    u_sensor0.pace(int'(setting("rate")), per_segment, 2 * per_segment);
    control_take(1, PacketLimit, stimulus, taken);
    if (!taken)
      error_line($sformatf("%s: expected the packet of segment 1, none within %0d cycles",
                           stimulus, PacketLimit));

    u_axil.read(ctx_reg(0, CtxSegments), segments);
    u_axil.read(ctx_reg(0, CtxPackets), packets);
    u_axil.read(ctx_reg(0, CtxStatus), status);
    control_log(data0, data1, entries);
    $display("  context 0: SEGMENTS %0d PACKETS %0d STATUS %h; error log: %s", segments,
             packets, status, entries);
    foreach (data0[i])
      if (data0[i][31:28] == ErrResetDrain && data0[i][26:24] == 3'd0 &&
          data1[i] == 32'(status[7:4]))
        drains++;
    if (drains != 1 || data0.size() != 1)
      error_line($sformatf("%s: expected one RESET_DRAIN entry with epoch %0d and no other, seen %s",
                           stimulus, status[7:4], entries));
    if (segments != 2 || packets != 32'(read + int'(taken)))
      error_line($sformatf("%s: expected SEGMENTS 2 and PACKETS %0d, seen %0d and %0d", stimulus,
                           read + int'(taken), segments, packets));
  endtask

  // The reduced top has another CONFIG value, so the identity is not checked.
  // Each packet must come within ReducedWait cycles of the last beat, and no
  // beat may be dropped.
  localparam longint ReducedWait = 200_000;

  function automatic string reduced_case();
    return $sformatf("%0d beats at %0d/65536 beats a clock, line timeout %0d",
                     setting("beats"), settings.exists("rate") ? setting("rate") : 65536,
                     setting("line_timeout"));
  endfunction

  task automatic test_reduced();
    logic [31:0] value, status, data0, data1;
    longint done;
    configure(0);
    reader_stop[0] = 1'b0;
    fork
      begin
        if (settings.exists("rate")) u_sensor0.pace(int'(setting("rate")));
        else u_sensor0.play(int'(setting("gap")));
        done = cycle;
        while (received[0] < expected_length[0].size() && cycle - done < ReducedWait)
          cycles(100);
        if (received[0] < expected_length[0].size()) begin
          // the reader polls back to back while irq_o is high, so it stops first
          reader_stop[0] = 1'b1;
          u_axil.read(ctx_reg(0, CtxStatus), status);
          u_axil.read(ctx_reg(0, CtxOverrunBeats), value);
          error_line($sformatf("%s: expected %0d packets, %0d read %0d cycles after the last beat (STATUS %h, OVERRUN_BEATS %0d)",
                               reduced_case(), expected_length[0].size(), received[0], ReducedWait,
                               status, value));
        end
      end
      ring_reader(0);
    join
    u_axil.read(ctx_reg(0, CtxOverrunBeats), value);
    if (value != 0)
      error_line($sformatf("%s: OVERRUN_BEATS %0d, expected 0", reduced_case(), value));
    u_axil.read(RegErrlogStatus, status);
    for (int i = 0; i < int'(status[5:0]); i++) begin
      u_axil.read(RegErrlogData0, data0);
      u_axil.read(RegErrlogData1, data1);
      $display("  error log: code %0d context %0d segment %0d detail %h", data0[31:28],
               data0[26:24], data0[23:0], data1);
      if (data0[31:28] == ErrOverrun)
        error_line($sformatf("%s: an OVERRUN entry, segment %0d closed at line %0d", reduced_case(),
                             data0[23:0], data1[6:0]));
    end
    if (errors == 0) final_checks(0);
  endtask

  // Every segment whose allocation cut a group must fill the target share of its budget.
  task automatic test_fill();
    longint cut = setting("fill_cut");
    longint floor = setting("fill_floor");
    int errors_before = errors;
    int lengths = 0;
    test_stream();
    for (int i = 0; i < packet_bytes[0].size() && i < expected_length[0].size(); i++)
      if (packet_bytes[0][i] != expected_length[0][i]) begin
        lengths++;
        error_line($sformatf("segment %0d, budget %0d bytes at BIN_CAP %03h: expected the model's packet of %0d bytes, seen %0d",
                             i, setting("budget"), setting("bin_cap"), expected_length[0][i],
                             packet_bytes[0][i]));
      end
    if (errors != errors_before && lengths == 0)
      error_line("the packets differ from the model's, see the first mismatch above");
    if (cut == 0 && settings.exists("fill_over"))
      error_line("no segment of the stimulus codes above its budget at the largest cap, so the fill cannot be checked");
    else if (cut == 0)
      error_line("no segment of the stimulus has a group cut by the allocation, so the fill cannot be checked");
    for (int i = 0; i < packet_bytes[0].size(); i++) begin
      if (!cut[i]) continue;
      if (packet_bytes[0][i] < floor)
        error_line($sformatf("segment %0d, budget %0d bytes at BIN_CAP %03h: expected at least %0d bytes (97%%), seen %0d (%.1f%%)",
                             i, setting("budget"), setting("bin_cap"), floor,
                             packet_bytes[0][i],
                             100.0 * packet_bytes[0][i] / real'(setting("budget"))));
      else
        $display("fill: segment %0d, %0d of %0d bytes (%.1f%%)", i, packet_bytes[0][i],
                 setting("budget"), 100.0 * packet_bytes[0][i] / real'(setting("budget")));
    end
  endtask
