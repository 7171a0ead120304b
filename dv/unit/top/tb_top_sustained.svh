  // ---------------------------------------------------------------------------
  // Sustained throughput and isolation checks of the four-stream runs
  // ---------------------------------------------------------------------------

  localparam real SteadyLimit = 0.05;
  localparam int SteadyFirst = 3;
  localparam int SteadyCount = 4;

  function automatic real mean_latency(int ctx, int from, int count);
    longint sum = 0;
    for (int k = from; k < from + count; k++) sum += latency[phase][ctx][k];
    return real'(sum) / real'(count);
  endfunction

  // Each stream must keep pace with its input once its first segments are through:
  // packets leave at the input's segment period, and the latency of the last four
  // segments may exceed that of segments 3 to 6 by at most SteadyLimit. A fall
  // passes, because a backlog could only make the latency grow.
  function automatic void check_sustained();
    real coded = 0.0;
    $display("sustained: %s, %s mode, segments %0d to %0d against the last %0d", test_name,
             setting("lending") != 0 ? "lending" : "strict-share", SteadyFirst,
             SteadyFirst + SteadyCount - 1, SteadyCount);
    for (int c = 0; c < Ports; c++) begin
      int count = expected_length[c].size();
      int span = count - 1 - SteadyFirst;
      bit whole = 1'b1;
      string text = "";
      real input_period, output_period, early, late;
      if (!port_active(c)) continue;
      foreach (latency[phase][c][k]) begin
        if (latency[phase][c][k] < 0) whole = 1'b0;
        text = {text, $sformatf(" %0d", latency[phase][c][k])};
      end
      $display("  port %0d: W %0d NB %0d, weight %0d, %0d segments, latency of each segment in cycles:%s",
               c, port_setting("width", c), port_setting("bands", c), port_setting("weight", c),
               count, text);
      if (count < SteadyFirst + 2 * SteadyCount || latency[phase][c].size() != count) begin
        fail($sformatf("port %0d: %0d segments with %0d latencies, %0d needed for the steady state",
                       c, count, latency[phase][c].size(), SteadyFirst + 2 * SteadyCount));
        continue;
      end
      if (!whole) begin
        fail($sformatf("port %0d: a segment has no packet, so the steady state is not measured", c));
        continue;
      end

      input_period = real'(segment_end(c, count - 1) - segment_end(c, SteadyFirst)) / real'(span);
      output_period = real'(read_cycle[c][count-1] - read_cycle[c][SteadyFirst]) / real'(span);
      early = mean_latency(c, SteadyFirst, SteadyCount);
      late = mean_latency(c, count - SteadyCount, SteadyCount);
      coded += real'(port_setting("samples", c)) / real'(count) / output_period;
      $display("  port %0d: a packet every %.0f cycles from segment %0d, input every %.0f (ratio %.3f); latency %.0f over segments %0d to %0d, %.0f over the last %0d (ratio %.3f)",
               c, output_period, SteadyFirst, input_period, output_period / input_period, early,
               SteadyFirst, SteadyFirst + SteadyCount - 1, late, SteadyCount, late / early);
      if (output_period > (1.0 + SteadyLimit) * input_period)
        fail($sformatf("port %0d: packets leave every %.0f cycles, the input sends a segment every %.0f",
                       c, output_period, input_period));
      if (late > (1.0 + SteadyLimit) * early)
        fail($sformatf("port %0d: latency of the last %0d segments %.0f cycles against %.0f for segments %0d to %0d (ratio %.3f), more than %.0f%% above",
                       c, SteadyCount, late, early, SteadyFirst, SteadyFirst + SteadyCount - 1,
                       late / early, 100.0 * SteadyLimit));
    end
    $display("  steady state: %.3f samples a clock coded at the packets' pace, %.3f offered",
             coded, real'(setting("load")) / 65536.0);
  endfunction

  // Use case 3: every segment of each other stream must stay within LatencyLimit
  // of the same segment in the fault-free run, and so must the stream's worst and
  // mean segment latency.
  function automatic void compare_every_segment();
    real worst_ratio = 0.0;
    real sum_ratio = 0.0;
    int ratios = 0;
    int streams = 0;
    for (int c = 0; c < Ports; c++) begin
      longint worst[2] = '{default: 0};
      longint sum[2] = '{default: 0};
      real mean[2];
      real worst_rise, mean_rise, top = 0.0;
      int at = -1;
      int above = 0;
      int count = latency[1][c].size();
      bit whole = 1'b1;
      string text = "";
      if (c == int'(setting("fault_ctx")) || !port_active(c)) continue;
      if (latency[0][c].size() != count || count == 0) begin
        fail($sformatf("context %0d: %0d latencies without the fault, %0d with it", c,
                       latency[0][c].size(), count));
        continue;
      end
      for (int k = 0; k < count; k++) begin
        real ratio;
        if (latency[1][c][k] < 0 || latency[0][c][k] < 0) begin
          fail($sformatf("context %0d: segment %0d has no packet in the %s run", c, k,
                         latency[0][c][k] < 0 ? "fault-free" : "faulty"));
          whole = 1'b0;
          continue;
        end
        for (int run = 0; run < 2; run++) begin
          sum[run] += latency[run][c][k];
          if (latency[run][c][k] > worst[run]) worst[run] = latency[run][c][k];
        end
        ratio = real'(latency[1][c][k]) / real'(latency[0][c][k]);
        text = {text, $sformatf(" %.3f", ratio)};
        sum_ratio += ratio;
        ratios++;
        if (ratio > LatencyLimit) above++;
        if (ratio > top) begin
          top = ratio;
          at = k;
        end
      end
      if (!whole) continue;
      streams++;
      for (int run = 0; run < 2; run++) mean[run] = real'(sum[run]) / real'(count);
      worst_rise = real'(worst[1]) / real'(worst[0]);
      mean_rise = mean[1] / mean[0];
      if (top > worst_ratio) worst_ratio = top;
      $display("  port %0d: segment latency worst %0d cycles against %0d without the fault (%.3f), mean %.0f against %.0f (%.3f) over %0d segments",
               c, worst[1], worst[0], worst_rise, mean[1], mean[0], mean_rise, count);
      $display("  port %0d: ratio by segment number%s; largest %.3f (segment %0d: %0d cycles with the fault, %0d without)",
               c, text, top, at, latency[1][c][at], latency[0][c][at]);
      if (above != 0)
        fail($sformatf("context %0d: %0d of %0d segments above 10%%, the largest segment %0d at %0d cycles against %0d without the fault (%.3f)",
                       c, above, count, at, latency[1][c][at], latency[0][c][at], top));
      if (worst_rise > LatencyLimit)
        fail($sformatf("context %0d: worst segment latency %0d cycles against %0d without the fault, %.1f%% higher, above 10%%",
                       c, worst[1], worst[0], 100.0 * (worst_rise - 1.0)));
      if (mean_rise > LatencyLimit)
        fail($sformatf("context %0d: mean segment latency %.0f cycles against %.0f without the fault, %.1f%% higher, above 10%%",
                       c, mean[1], mean[0], 100.0 * (mean_rise - 1.0)));
    end
    $display("latency: %0d other streams measured (limit %.2f on each segment, the worst and the mean); by segment number the largest ratio is %.3f and the mean %.3f over %0d segments",
             streams, LatencyLimit, worst_ratio, ratios == 0 ? 0.0 : sum_ratio / real'(ratios),
             ratios);
    if (streams == 0) fail("no segment latency to compare");
  endfunction

  // Settings that differ between a fault run and its fault-free reference; all
  // others must match for the reference's latencies to stand for the first run.
  function automatic bit fault_setting(string key);
    string base = key;
    for (int i = key.len() - 1; i > 0; i--)
      if (key[i] == "_") begin
        base = key.substr(0, i - 1);
        break;
      end
    return base == "fault" || base == "watchdog" || base == "pause_beat" ||
           base == "pause_cycles" || base == "loose" || base == "held";
  endfunction

  // fault-free run's settings and latencies, for the fault runs of the same streams
  function automatic void write_reference();
    string path = $sformatf("%s/reference.txt", dir);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    $fwrite(fd, "setting seed %0d\n", seed);
    foreach (settings[key]) if (!fault_setting(key)) $fwrite(fd, "setting %s %0d\n", key, settings[key]);
    for (int c = 0; c < Ports; c++)
      foreach (latency[0][c][k]) $fwrite(fd, "latency %0d %0d %0d\n", c, k, latency[0][c][k]);
    $fclose(fd);
  endfunction

  // The reference run's latencies take the place of the first run. Every setting
  // the first run depends on must equal this test's own, or the comparison fails.
  function automatic void read_reference(string path);
    int fd;
    string line, key;
    longint value;
    int c, k, count = 0;
    longint recorded[string];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open the reference run's figures %s", path));
      return;
    end
    for (c = 0; c < Ports; c++) latency[0][c].delete();
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "setting %s %d", key, value) == 2) recorded[key] = value;
      else if ($sscanf(line, "latency %d %d %d", c, k, value) == 3 && c < Ports &&
               k == latency[0][c].size()) latency[0][c].push_back(value);
      else fail($sformatf("%s: line not understood: %s", path, line));
    end
    $fclose(fd);
    if (!recorded.exists("seed") || recorded["seed"] != longint'(seed))
      fail($sformatf("%s was recorded with another seed", path));
    foreach (settings[name])
      if (!fault_setting(name) && (!recorded.exists(name) || recorded[name] != settings[name]))
        fail($sformatf("%s: setting %s differs from this test's", path, name));
    foreach (recorded[name])
      if (name != "seed" && !settings.exists(name))
        fail($sformatf("%s: setting %s is not one of this test's", path, name));
    for (c = 0; c < Ports; c++) count += latency[0][c].size();
    $display("reference: %0d segment latencies of the fault-free run from %s", count, path);
  endfunction
