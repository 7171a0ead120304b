// Directed control tests on port 0, included in tb_top

localparam int unsigned ControlResume = 1;
localparam int unsigned ControlBilRate = 2;
localparam int unsigned ControlLineTimeout = 3;
localparam int unsigned ControlWholeDrops = 4;
localparam int unsigned ControlCommit = 5;
localparam int unsigned ControlWorkNeeded = 6;
localparam int unsigned ControlReadDepth = 7;
localparam int unsigned ContextQuota = 24;
localparam int unsigned StagingQuota = 12;
localparam logic [15:0] CtxCommit = 16'h4C;
localparam logic [3:0] ErrAxiResponse = 4'd4;
localparam logic [1:0] RespSlverr = 2'b10;
localparam logic [1:0] RespDecerr = 2'b11;
localparam longint ControlPoll = 50;
localparam longint HaltLimit = 200_000;
localparam longint ResumeLimit = 300_000;
localparam longint PacketLimit = 200_000;
// clocks between the last ring write of a drain and its completion, and of a
// register poll
localparam longint ResumeSlack = 1000;
localparam longint TimeoutSlack = 64;

function automatic void control_error(string what);
  fail({"ERROR: ", what});
endfunction

task automatic control_start(bit set_timeout);
  load_packets(0, $sformatf("%s/%s/packets_0.hex", dir, test_name));
  if (u_sensor0.load($sformatf("%s/%s/sensor_0.hex", dir, test_name)) <= 0)
    fail("no sensor stimulus");
  if (errors != 0) return;
  watchdog_limit = setting("watchdog");
  reset_block(10);
  cycles(4);
  check_identity();
  if (set_timeout) u_axil.write(RegLineTimeout, 32'(setting("line_timeout")));
  race_enable(0);
endtask

// The next packet of port 0 against the model's packet index, whole, or with
// index -1 against the packet of the segment it names. Returns 0 when
// RING_WRITE does not move within limit.
task automatic control_take(int index, longint limit, string stimulus, output bit taken);
  logic [31:0] value;
  longint length;
  longint start = cycle;
  byte unsigned want[$];
  byte unsigned seen[$];
  int first = -1;
  taken = 1'b0;
  do begin
    u_axil.read(ctx_reg(0, CtxRingWrite), value);
    if (longint'(value) == ring_read[0]) cycles(ControlPoll);
  end while (longint'(value) == ring_read[0] && cycle - start < limit);
  if (longint'(value) == ring_read[0]) return;
  taken = 1'b1;
  read_packet(0, seen, length);
  dump_packet(0, seen);
  ring_read[0] = (ring_read[0] + (length + 31) / 32 * 32) % ring_size[0];
  u_axil.write(ctx_reg(0, CtxRingRead), 32'(ring_read[0]));
  received[0]++;
  if (index < 0) index = segment_number(seen);
  if (index >= expected_length[0].size()) begin
    control_error($sformatf("%s: packet of segment %0d, only %0d segments sent", stimulus, index,
                            expected_length[0].size()));
    return;
  end
  expected_packet(0, index, want);
  for (int i = 0; i < want.size() && i < seen.size(); i++)
    if (want[i] != seen[i]) begin
      first = i;
      break;
    end
  if (first < 0 && want.size() != seen.size())
    first = want.size() < seen.size() ? want.size() : seen.size();
  if (first >= 0)
    control_error($sformatf("%s: packet differs from the model's at byte %0d (%s): expected %0d bytes, %s; seen %0d bytes, %s",
                            stimulus, first, field_name(first, 0), want.size(),
                            header_text(want), seen.size(), header_text(seen)));
endtask

function automatic string control_entry_text(logic [31:0] data0, logic [31:0] data1);
  return $sformatf("code %0d context %0d segment %0d detail %h", data0[31:28], data0[26:24],
                   data0[23:0], data1);
endfunction

// every entry in the log, popped
task automatic control_log(output logic [31:0] data0[$], output logic [31:0] data1[$],
                           output string text);
  logic [31:0] status, word0, word1;
  data0.delete();
  data1.delete();
  text = "";
  u_axil.read(RegErrlogStatus, status);
  for (int i = 0; i < int'(status[5:0]); i++) begin
    u_axil.read(RegErrlogData0, word0);
    u_axil.read(RegErrlogData1, word1);
    data0.push_back(word0);
    data1.push_back(word1);
    text = {text, text == "" ? "" : "; ", control_entry_text(word0, word1)};
  end
  if (text == "") text = "none";
endtask

// A RESUME written while the drain of a halt still codes the segment received
// before the error must take effect at the latest when that drain completes.
task automatic control_resume();
  int per_segment = int'(setting("segment_beats"));
  int unsigned rate = int'(setting("rate"));
  longint start, halted_at = -1, resumed_at, written_at = -1, running_at = -1, last_beat;
  logic [31:0] status, value, segments, packets;
  logic [31:0] data0[$], data1[$];
  string stimulus, entries;
  bit taken;
  byte unsigned seen[$];
  longint length;

  stimulus = $sformatf("first ID %0d read answered SLVERR, CTRL = 0x5 written once STATUS read halted",
                       setting("fault_id"));
  u_mem.add_burst_error(AxiIdW'(setting("fault_id")), 1'b0, 1, 1, RespSlverr);
  u_sensor0.pace(rate, 0, per_segment);
  last_beat = u_sensor0.last_cycle;
  start = cycle;
  do begin
    cycles(ControlPoll);
    u_axil.read(ctx_reg(0, CtxStatus), status);
  end while (status[1:0] != 2'd3 && cycle - start < HaltLimit);
  if (status[1:0] != 2'd3) begin
    control_error($sformatf("%s: expected the context halted, seen STATUS %h %0d cycles after segment 0",
                            stimulus, status, cycle - start));
    return;
  end
  halted_at = cycle;
  u_axil.write(ctx_reg(0, CtxCtrl), 32'h5);
  resumed_at = cycle;
  u_axil.read(ctx_reg(0, CtxRingWrite), value);
  $display("context 0: STATUS %h at cycle %0d, %0d cycles after the last beat of segment 0; RESUME written at cycle %0d, RING_WRITE %0d",
           status, halted_at, halted_at - last_beat, resumed_at, value);

  // the drain ends with the packet of segment 0 in the ring
  start = cycle;
  forever begin
    u_axil.read(ctx_reg(0, CtxStatus), status);
    if (running_at < 0 && status[1:0] == 2'd1) running_at = cycle;
    u_axil.read(ctx_reg(0, CtxRingWrite), value);
    if (written_at < 0 && value != 0) written_at = cycle;
    if (running_at >= 0 && written_at >= 0) break;
    if (written_at >= 0 && cycle > written_at + ResumeSlack) break;
    if (cycle - start > ResumeLimit) break;
    cycles(ControlPoll);
  end
  $display("context 0: packet 0 in the ring at cycle %0d, running seen at cycle %0d", written_at,
           running_at);
  if (written_at < 0)
    control_error($sformatf("%s: expected the packet of segment 0 in the ring as the drain completes, RING_WRITE still 0 after %0d cycles (STATUS %h)",
                            stimulus, ResumeLimit, status));
  else if (running_at < 0 || running_at > written_at + ResumeSlack)
    control_error($sformatf("%s: RESUME written at cycle %0d before the drain completed (packet 0 in the ring at cycle %0d): expected running by cycle %0d, seen STATUS %h at cycle %0d",
                            stimulus, resumed_at, written_at, written_at + ResumeSlack, status,
                            cycle));

  // Packet 0 went through the refused read, so only its number is checked.
  if (written_at >= 0) begin
    read_packet(0, seen, length);
    dump_packet(0, seen);
    if (seen.size() < 8 || segment_number(seen) != 0)
      control_error($sformatf("%s: expected the packet of segment 0 first, seen %s", stimulus,
                              header_text(seen)));
    ring_read[0] = (ring_read[0] + (length + 31) / 32 * 32) % ring_size[0];
    u_axil.write(ctx_reg(0, CtxRingRead), 32'(ring_read[0]));
    received[0]++;
  end

  // a later segment opens and is coded as the model codes it
  u_mem.clear_burst_errors();
  u_sensor0.pace(rate, per_segment, 2 * per_segment);
  control_take(1, PacketLimit, {stimulus, ", then segment 1"}, taken);
  u_axil.read(ctx_reg(0, CtxSegments), segments);
  u_axil.read(ctx_reg(0, CtxPackets), packets);
  u_axil.read(ctx_reg(0, CtxStatus), status);
  control_log(data0, data1, entries);
  $display("  context 0: SEGMENTS %0d PACKETS %0d STATUS %h; error log: %s", segments, packets,
           status, entries);
  if (!taken)
    control_error($sformatf("%s, then segment 1 sent: expected its packet, seen none within %0d cycles (SEGMENTS %0d, PACKETS %0d, STATUS %h)",
                            stimulus, PacketLimit, segments, packets, status));
  if (data0.size() == 0 || data0[0][31:28] != ErrAxiResponse)
    control_error($sformatf("%s: expected an AXI_RESPONSE entry first, seen %s", stimulus,
                            entries));
  $display("figures: %s", test_name);
  $display("  halted %0d cycles after segment 0's last beat, RESUME %0d cycles later, packet 0 written %0d cycles after the RESUME, running seen %0d cycles after it",
           halted_at - last_beat, resumed_at - halted_at, written_at - resumed_at,
           running_at < 0 ? -1 : running_at - resumed_at);
endtask

// A BIL port offered its stated rate never overruns.
task automatic control_bil_rate();
  int unsigned rate = int'(setting("rate"));
  int count = expected_length[0].size();
  logic [31:0] overrun, packets;
  logic [31:0] data0[$], data1[$];
  string entries;
  bit taken;

  u_sensor0.pace(rate);
  $display("input: %0d beats in %0d cycles (%.3f samples a clock)", u_sensor0.accepted,
           u_sensor0.last_cycle - u_sensor0.first_cycle + 1,
           2.0 * u_sensor0.accepted / real'(u_sensor0.last_cycle - u_sensor0.first_cycle + 1));
  for (int k = 0; k < count; k++) begin
    control_take(k, PacketLimit, $sformatf("%s, segment %0d", test_name, k), taken);
    if (!taken) begin
      control_error($sformatf("%s at %.3f samples a clock: expected packet %0d of %0d, none within %0d cycles",
                              test_name, 2.0 * rate / 65536.0, k, count, PacketLimit));
      break;
    end
  end
  u_axil.read(ctx_reg(0, CtxOverrunBeats), overrun);
  u_axil.read(ctx_reg(0, CtxPackets), packets);
  control_log(data0, data1, entries);
  if (overrun != 0 || data0.size() != 0)
    control_error($sformatf("%s at %.3f samples a clock, memory %0d clocks: expected no overrun, seen OVERRUN_BEATS %0d, error log: %s",
                            test_name, 2.0 * rate / 65536.0, Latency, overrun, entries));
  if (packets != 32'(count))
    control_error($sformatf("%s: expected PACKETS %0d, seen %0d", test_name, count, packets));
  $display("figures: %s", test_name);
  $display("  %0d packets read, OVERRUN_BEATS %0d, error log: %s", received[0], overrun, entries);
endtask

// Polls DROPOUTS until the segment closes, from the LINE_TIMEOUT write on.
task automatic control_timeout_case(string label, int from, int to, longint wait_cycles,
                                    longint timeout, longint limit, int index);
  logic [31:0] value;
  logic [31:0] data0[$], data1[$];
  longint written, closed = -1, bound;
  string stimulus, entries;
  bit taken;

  u_axil.read(RegLineTimeout, value);
  stimulus = $sformatf("%s: LINE_TIMEOUT %0d, %0d beats of a segment, LINE_TIMEOUT written with %0d %0d cycles after the last beat",
                       label, value, to - from, timeout, wait_cycles);
  u_sensor0.play(0, from, to);
  while (cycle < u_sensor0.last_cycle + wait_cycles) @(negedge clk);
  u_axil.write(RegLineTimeout, 32'(timeout));
  written = cycle;
  bound = written + timeout + TimeoutSlack;
  do begin
    u_axil.read(ctx_reg(0, CtxDropouts), value);
    if (value != 0) closed = cycle;
    else cycles(10);
  end while (closed < 0 && cycle - written < limit);
  $display("context 0: %s, closed %s", stimulus, closed < 0 ? "never" :
           $sformatf("%0d cycles after the write", closed - written));
  if (closed < 0) begin
    control_error($sformatf("%s: expected a DROPOUT close by %0d cycles after the write, seen DROPOUTS 0 after %0d cycles",
                            stimulus, timeout + TimeoutSlack, limit));
    return;
  end
  if (closed > bound)
    control_error($sformatf("%s: expected a DROPOUT close by %0d cycles after the write, seen it %0d cycles after",
                            stimulus, timeout + TimeoutSlack, closed - written));
  control_take(index, PacketLimit, stimulus, taken);
  if (!taken) control_error($sformatf("%s: no packet after the close", stimulus));
  control_log(data0, data1, entries);
  if (data0.size() != 1 || data0[0][31:28] != ErrDropout || data0[0][26:24] != 3'd0 ||
      data0[0][23:0] != 24'd0)
    control_error($sformatf("%s: expected one DROPOUT entry of segment 0, seen %s", stimulus,
                            entries));
endtask

// LINE_TIMEOUT is neither latched nor shadowed, so a write applies to the segment
// already open: from 0 with two lines in, and from its reset value with part of
// a line in.
task automatic control_line_timeout();
  int first_beats = int'(setting("first_beats"));
  int part_beats = int'(setting("part_beats"));
  u_axil.write(RegLineTimeout, 32'h0);
  control_timeout_case("case a", 0, first_beats, setting("first_wait"), setting("first_timeout"),
                       20_000, 0);
  reset_block(10);
  cycles(4);
  u_axil.expect_value(RegLineTimeout, LineTimeoutReset);
  race_enable(0);
  control_timeout_case("case b", first_beats, first_beats + part_beats, setting("second_wait"),
                       setting("second_timeout"), 30_000, 1);
endtask

// Segments dropped whole still take their numbers, so a RESET after them names
// the last one.
task automatic control_whole_drops();
  int named = int'(setting("named"));
  logic [31:0] status, value, segments, overrun;
  logic [31:0] data0[$], data1[$];
  string stimulus, entries;
  longint start;
  int found = 0;

  stimulus = $sformatf("%0d one-beat segments back to back, then a whole line with start of segment and one more, then a context RESET",
                       setting("singles"));
  u_sensor0.play(0);
  cycles(1000);
  u_axil.read(ctx_reg(0, CtxSegments), segments);
  u_axil.read(ctx_reg(0, CtxOverrunBeats), overrun);
  start = cycle;
  u_axil.write(ctx_reg(0, CtxCtrl), 32'h3);
  do begin
    cycles(ControlPoll);
    u_axil.read(ctx_reg(0, CtxCtrl), value);
  end while (value[1] && cycle - start < DrainLimit);
  if (value[1]) control_error($sformatf("%s: drain not complete after %0d cycles", stimulus,
                                        DrainLimit));
  u_axil.read(ctx_reg(0, CtxStatus), status);
  control_log(data0, data1, entries);
  $display("context 0: SEGMENTS %0d, OVERRUN_BEATS %0d before the RESET; STATUS %h after it; error log: %s",
           segments, overrun, status, entries);
  foreach (data0[i])
    if (data0[i][31:28] == ErrResetDrain && data0[i][26:24] == 3'd0) begin
      found++;
      if (int'(data0[i][23:0]) != named || data1[i] != 32'(status[7:4]))
        control_error($sformatf("%s: expected the RESET_DRAIN entry to name segment %0d with epoch %0d, seen segment %0d with DATA1 %0d",
                                stimulus, named, status[7:4], data0[i][23:0], data1[i]));
    end
  if (found != 1)
    control_error($sformatf("%s: expected one RESET_DRAIN entry naming segment %0d, seen %0d (%s)",
                            stimulus, named, found, entries));
  if (segments != 32'(named + 1))
    control_error($sformatf("%s: expected SEGMENTS %0d, seen %0d", stimulus, named + 1, segments));
endtask

task automatic control_status_bit(string stimulus, bit want);
  logic [31:0] status;
  u_axil.read(ctx_reg(0, CtxStatus), status);
  $display("context 0: %s: STATUS %h", stimulus, status);
  if (status[8] != want)
    control_error($sformatf("%s: expected STATUS[8] %0d, seen STATUS %h", stimulus, want, status));
endtask

// a shadow write of the value already there, then COMMIT
task automatic control_commit();
  logic [31:0] value;
  u_axil.read(ctx_reg(0, CtxBudget), value);
  u_axil.write(ctx_reg(0, CtxBudget), value);
  u_axil.write(ctx_reg(0, CtxCommit), 32'h1);
endtask

// STATUS[8] is set from a COMMIT until a segment's first beat latches the set.
// Each segment waits for the packet of the one before, so that it finds a free
// slot.
task automatic control_status_commit();
  int per_segment = int'(setting("segment_beats"));
  int per_line = per_segment / 64;
  int unsigned rate = int'(setting("rate")) / 2;
  logic [31:0] data0[$], data1[$];
  string entries;

  u_sensor0.pace(rate, 0, per_segment);
  control_commit_take(0);
  control_status_bit("segment 0 sent after the enable", 1'b0);
  control_commit();
  control_status_bit("COMMIT with no segment open, STATUS read after its B response", 1'b1);
  u_sensor0.pace(rate, per_segment, per_segment + per_line);
  cycles(20);
  control_status_bit("first line of segment 1 sent after that COMMIT", 1'b0);
  control_commit();
  control_status_bit("COMMIT with segment 1 open, STATUS read after its B response", 1'b1);
  u_sensor0.pace(rate, per_segment + per_line, 2 * per_segment);
  control_commit_take(1);
  control_status_bit("rest of segment 1 sent, which latched its set before the COMMIT", 1'b1);
  u_sensor0.pace(rate, 2 * per_segment, 3 * per_segment);
  cycles(20);
  control_status_bit("segment 2 sent after the COMMIT", 1'b0);
  control_commit_take(2);
  control_log(data0, data1, entries);
  if (data0.size() != 0)
    control_error($sformatf("%s: expected an empty error log, seen %s", test_name, entries));
endtask

task automatic control_commit_take(int index);
  bit taken;
  control_take(index, PacketLimit, $sformatf("%s, segment %0d", test_name, index), taken);
  if (!taken)
    control_error($sformatf("%s: expected packet %0d, none within %0d cycles", test_name, index,
                            PacketLimit));
endtask

// Each geometry is enabled with a WORK_SIZE of exactly the WORK_NEEDED of the
// layout, so the context must run and read that value back.
task automatic control_work_needed();
  int count = int'(setting("geometries"));
  int wrong = 0;
  string first = "";
  logic [31:0] status, needed;
  logic [31:0] data0[$], data1[$];
  string entries;

  reset_block(10);
  cycles(4);
  check_identity();
  $display("test %s: %0d geometries", test_name, count);
  for (int k = 0; k < count; k++) begin
    string geometry = $sformatf("W %0d NB %0d %s", setting($sformatf("layout_width_%0d", k)),
                                setting($sformatf("layout_bands_%0d", k)),
                                setting($sformatf("layout_bil_%0d", k)) != 0 ? "BIL" : "BIP");
    longint want = setting($sformatf("layout_needed_%0d", k));
    apply_registers($sformatf("%s/%s/regs_0_%0d.txt", dir, test_name, k));
    for (int i = 0; i < StatusPolls; i++) begin
      u_axil.read(ctx_reg(0, CtxStatus), status);
      if (status[1:0] != 2'd0) break;
    end
    u_axil.read(ctx_reg(0, CtxWorkNeeded), needed);
    $display("  %s: WORK_NEEDED %0d, expected %0d, STATUS %h", geometry, needed, want, status);
    if (longint'(needed) != want || status[2:0] != 3'd1) begin
      if (wrong == 0)
        first = $sformatf("%s (expected %0d and running, seen %0d and STATUS %h)", geometry, want,
                          needed, status);
      wrong++;
    end
    u_axil.write(ctx_reg(0, CtxCtrl), 32'h0);
    for (int i = 0; i < StatusPolls; i++) begin
      u_axil.read(ctx_reg(0, CtxStatus), status);
      if (status[1:0] == 2'd0) break;
    end
    control_log(data0, data1, entries);
  end
  if (wrong != 0)
    control_error($sformatf("%s: WORK_NEEDED differs from the layout or WORK_SIZE = WORK_NEEDED is refused for %0d of %0d geometries, the first %s",
                            test_name, wrong, count, first));
endtask

// A lone BIP context with work for many reads must have more read bursts in
// flight than half its quota, since no part of it is kept for staging.
task automatic control_read_depth();
  int unsigned rate = int'(setting("rate"));
  int count = expected_length[0].size();
  int per_segment = int'(setting("segment_beats"));
  logic [31:0] value, overrun;
  longint start, last_move;
  bit taken;

  u_sensor0.pace(rate);
  $display("input: %0d beats in %0d cycles (%.3f samples a clock)", u_sensor0.accepted,
           u_sensor0.last_cycle - u_sensor0.first_cycle + 1,
           2.0 * u_sensor0.accepted / real'(u_sensor0.last_cycle - u_sensor0.first_cycle + 1));

  // segments dropped whole have no packet, so read until every segment is accounted for
  start = cycle;
  last_move = cycle;
  do begin
    u_axil.read(ctx_reg(0, CtxOverrunBeats), overrun);
    u_axil.read(ctx_reg(0, CtxRingWrite), value);
    if (longint'(value) != ring_read[0]) begin
      control_take(-1, ControlPoll, test_name, taken);
      last_move = cycle;
    end else begin
      cycles(ControlPoll);
    end
  end while (received[0] + int'(overrun) / per_segment < count && cycle - last_move < PacketLimit);
  if (received[0] + int'(overrun) / per_segment < count)
    control_error($sformatf("%s: expected a packet or a whole drop of each of %0d segments, seen %0d packets and OVERRUN_BEATS %0d after %0d cycles",
                            test_name, count, received[0], overrun, cycle - start));

  $display("figures: %s", test_name);
  $display("  %0d packets, OVERRUN_BEATS %0d; most bursts in flight: context 0 %0d reads %0d writes, block %0d reads %0d writes",
           received[0], overrun, u_monitor.max_reads_of[0], u_monitor.max_writes_of[0],
           u_monitor.max_reads, u_monitor.max_writes);
  if (u_monitor.max_reads_of[0] <= int'(StagingQuota) ||
      u_monitor.max_reads_of[0] > int'(ContextQuota))
    control_error($sformatf("%s: W 16 NB 2 BIP alone at %.3f samples a clock, memory %0d clocks: expected the most read bursts of context 0 in flight above %0d and at most %0d, seen %0d",
                            test_name, 2.0 * rate / 65536.0, Latency, StagingQuota, ContextQuota,
                            u_monitor.max_reads_of[0]));
  if (u_monitor.max_reads > 32)
    control_error($sformatf("%s: expected at most 32 read bursts of the block in flight, seen %0d",
                            test_name, u_monitor.max_reads));
endtask

task automatic test_control();
  int kind = int'(setting("control"));
  if (kind == ControlWorkNeeded) begin
    control_work_needed();
    return;
  end
  control_start(kind != ControlLineTimeout);
  if (errors != 0) return;
  $display("test %s: %0d beats, %0d packets expected, watchdog at %0d cycles", test_name,
           u_sensor0.beats.size(), expected_length[0].size(), watchdog_limit);
  case (kind)
    ControlResume: control_resume();
    ControlBilRate: control_bil_rate();
    ControlLineTimeout: control_line_timeout();
    ControlWholeDrops: control_whole_drops();
    ControlCommit: control_status_commit();
    ControlReadDepth: control_read_depth();
    default: fail($sformatf("control test kind %0d unknown", kind));
  endcase
  if (u_mem.protocol_errors != 0)
    fail($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));
endtask
