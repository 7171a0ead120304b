// Open races, included in tb_top: a context RESET or disable swept across a
// start of segment on port 0 while port 1 streams

localparam logic [3:0] ErrResetDrain = 4'd9;
localparam int unsigned RaceQuiet = 200;
localparam longint RaceCollectLimit = 400_000;

// first cycle port 0's context is seen out of the running state, and the cycle of
// the last start-of-segment beat taken on port 0, both at the falling edge
longint race_left = -1;
longint race_sos = -1;

// clock of the last write of port 0's CTRL, once both its address and data are taken
longint race_write = -1;
bit race_aw_taken = 1'b0;
bit race_w_taken = 1'b0;

always @(negedge clk) begin
  #30ps;
  if (rst_n) begin
    if (race_left < 0 && u_dut.u_core.ctx_state[0] != CTX_RUNNING) race_left = cycle;
    if (s_tvalid[0] && s_tready[0] && s_tuser[0][1]) race_sos = cycle;
    if (lite_awvalid && lite_awready && lite_awaddr == ctx_reg(0, CtxCtrl)) race_aw_taken = 1'b1;
    if (lite_wvalid && lite_wready && lite_awaddr == ctx_reg(0, CtxCtrl)) race_w_taken = 1'b1;
    if (race_aw_taken && race_w_taken) begin
      race_write = cycle;
      race_aw_taken = 1'b0;
      race_w_taken = 1'b0;
    end
  end
end

// packets port 0 must write, in ring order: the model's packet and the segment number
int race_index[$];
int race_number[$];
int race_read = 0;
int race_drains = 0;
string race_outcomes[$];

task automatic race_enable(int ctx);
  logic [31:0] value;
  apply_registers($sformatf("%s/%s/regs_%0d.txt", dir, test_name, ctx));
  for (int i = 0; i < StatusPolls; i++) begin
    u_axil.read(ctx_reg(ctx, CtxStatus), value);
    if (value[1:0] == 2'd1) break;
  end
  if (value[1:0] != 2'd1) fail($sformatf("context %0d STATUS %h after enable", ctx, value));
  // a run given a WORK_SIZE of its own leaves the layout to the other runs
  if (!settings.exists("layout_unchecked"))
    u_axil.expect_value(ctx_reg(ctx, CtxWorkNeeded), 32'(port_setting("work_needed", ctx)));
  ring_base[ctx] = {8'(port_setting("ring_base_hi", ctx)), 32'(port_setting("ring_base_lo", ctx))};
  ring_size[ctx] = port_setting("ring_size", ctx);
  watch_slots(ctx);
  ring_read[ctx] = 0;
  received[ctx] = 0;
  open_packet_file(ctx);
endtask

// one packet of port 0 against the model's packet listed for it, apart from the
// segment number, which must be the one the bench counted
function automatic void race_check(byte unsigned seen[$]);
  byte unsigned want[$];
  int first = -1;
  if (race_read >= race_index.size()) begin
    fail($sformatf("context 0: packet %0d not expected (%0d expected so far): %s", race_read,
                   race_index.size(), header_text(seen)));
    return;
  end
  expected_packet(0, race_index[race_read], want);
  for (int i = 0; i < want.size() && i < seen.size(); i++)
    if (!(i inside {[4 : 7]}) && want[i] != seen[i]) begin
      first = i;
      break;
    end
  if (first < 0 && want.size() != seen.size()) first = want.size() < seen.size() ? want.size() :
      seen.size();
  if (first >= 0)
    fail($sformatf("context 0: packet %0d differs at byte %0d (%s): expected %0d bytes, %s; seen %0d bytes, %s",
                   race_read, first, field_name(first, 0), want.size(), header_text(want),
                   seen.size(), header_text(seen)));
  else if (seen.size() >= 8 && segment_number(seen) != race_number[race_read])
    fail($sformatf("context 0: packet %0d has segment number %0d, expected %0d: %s", race_read,
                   segment_number(seen), race_number[race_read], header_text(seen)));
  race_read++;
endfunction

// Reads port 0's ring until every packet expected so far is in, or the limit.
task automatic race_collect();
  logic [31:0] value;
  longint length;
  longint start = cycle;
  byte unsigned bytes[$];
  while (race_read < race_index.size() && cycle - start < RaceCollectLimit) begin
    u_axil.read(ctx_reg(0, CtxRingWrite), value);
    while (ring_read[0] != longint'(value)) begin
      read_packet(0, bytes, length);
      race_check(bytes);
      dump_packet(0, bytes);
      ring_read[0] = (ring_read[0] + ((length + 31) / 32) * 32) % ring_size[0];
    end
    u_axil.write(ctx_reg(0, CtxRingRead), 32'(ring_read[0]));
    if (race_read < race_index.size()) cycles(500);
  end
  if (race_read < race_index.size())
    fail($sformatf("context 0: %0d packets read after %0d cycles, %0d expected", race_read,
                   RaceCollectLimit, race_index.size()));
endtask

function automatic longint race_offset();
  return race_sos < 0 || race_left < 0 ? 0 : race_sos - race_left;
endfunction

// Waits for the drain: CTRL[1] back to 0 after a RESET, the disabled state after
// a disable, which is then enabled again. A new enable restarts the segment
// numbers; the specification does not say whether it resets RING_WRITE, so the
// bench takes the value it reads and hands the ring back from there.
task automatic race_settle(bit disable_variant, output logic [31:0] status);
  logic [31:0] value;
  longint start = cycle;
  race_drains++;
  do begin
    cycles(20);
    if (disable_variant) u_axil.read(ctx_reg(0, CtxStatus), value);
    else u_axil.read(ctx_reg(0, CtxCtrl), value);
  end while ((disable_variant ? value[1:0] != 2'd0 : value[1]) && cycle - start < DrainLimit);
  if (disable_variant ? value[1:0] != 2'd0 : value[1])
    fail($sformatf("context 0: drain %0d not complete after %0d cycles", race_drains,
                   DrainLimit));
  u_axil.read(ctx_reg(0, CtxStatus), status);
  if (!disable_variant && (status[1:0] != 2'd1 || status[7:4] != 4'(race_drains)))
    fail($sformatf("context 0: STATUS %h after RESET %0d, expected running with epoch %0d",
                   status, race_drains, race_drains % 16));
endtask

task automatic race_reenable();
  logic [31:0] value;
  race_collect();
  u_axil.write(ctx_reg(0, CtxCtrl), 32'h1);
  for (int i = 0; i < StatusPolls; i++) begin
    u_axil.read(ctx_reg(0, CtxStatus), value);
    if (value[1:0] == 2'd1) break;
  end
  if (value[1:0] != 2'd1)
    fail($sformatf("context 0: STATUS %h after the enable that follows disable %0d", value,
                   race_drains));
  u_axil.read(ctx_reg(0, CtxRingWrite), value);
  if (longint'(value) != ring_read[0]) begin
    $display("context 0: RING_WRITE %0d after the enable, ring read up to %0d", value,
             ring_read[0]);
    ring_read[0] = longint'(value);
    u_axil.write(ctx_reg(0, CtxRingRead), value);
  end
endtask

// Entries of the request: one RESET_DRAIN of context 0 naming the segment being
// received, or the last one opened, and the new epoch; none for a disable.
task automatic race_entries(bit disable_variant, int named, logic [31:0] status);
  logic [31:0] count, data0, data1;
  int found = 0;
  u_axil.read(RegErrlogStatus, count);
  u_axil.read(RegIrqPending, data0);
  if (data0[16] != (count[5:0] != 0) || data0[8] != !disable_variant)
    fail($sformatf("context 0: IRQ_PENDING %h with %0d error log entries held after request %0d",
                   data0, count[5:0], race_drains));
  u_axil.write(RegIrqPending, 32'h0000_0100);
  for (int i = 0; i < int'(count[5:0]); i++) begin
    u_axil.read(RegErrlogData0, data0);
    u_axil.read(RegErrlogData1, data1);
    if (!disable_variant && data0[31:28] == ErrResetDrain && data0[27:24] == 4'd0 &&
        int'(data0[23:0]) == named && data1 == 32'(status[7:4]) && found == 0)
      found++;
    else
      fail($sformatf("context 0: error log entry %h %h after request %0d, expected %s", data0,
                     data1, race_drains, disable_variant ? "none" :
                     $sformatf("one RESET_DRAIN of segment %0d with epoch %0d", named,
                               status[7:4])));
  end
  if (!disable_variant && found == 0)
    fail($sformatf("context 0: no RESET_DRAIN entry after RESET %0d (segment %0d expected)",
                   race_drains, named));
endtask

task automatic test_open_race();
  bit disable_variant = setting("race_disable") != 0;
  int first = int'(32'(setting("race_first")));
  int count = int'(setting("race_count"));
  int per_segment = int'(setting("race_beats"));
  int drained = 0;
  int number = 0;
  int latency, waited;
  int opens = 0;
  longint start, length;
  logic [31:0] segments_before, segments_after, status, value;

  load_packets(0, $sformatf("%s/%s/packets_0.hex", dir, test_name));
  load_packets(1, $sformatf("%s/%s/packets_1.hex", dir, test_name));
  if (u_sensor0.load($sformatf("%s/%s/sensor_0.hex", dir, test_name)) <= 0 ||
      u_sensor1.load($sformatf("%s/%s/sensor_1.hex", dir, test_name)) <= 0)
    fail("no sensor stimulus");
  if (errors != 0) return;
  drained = expected_length[0].size() - 1;
  watchdog_limit = setting("watchdog");
  $display("test %s: %s of context 0 at %0d offsets from %0d around a start of segment",
           test_name, disable_variant ? "disable" : "RESET", count, first);

  reset_block(10);
  cycles(4);
  check_identity();
  u_axil.write(RegLineTimeout, 32'(setting("line_timeout")));
  race_enable(0);
  race_enable(1);
  fork
    u_sensor1.play(int'(setting("gap")));
  join_none

  // segment 0, then a request with no segment being received, which sets the
  // clocks from the start of the request to the context leaving the running state
  u_sensor0.play(0, 0, per_segment);
  race_index.push_back(0);
  race_number.push_back(number++);
  cycles(RaceQuiet);
  u_axil.read(ctx_reg(0, CtxSegments), segments_before);
  race_left = -1;
  start = cycle;
  u_axil.write(ctx_reg(0, CtxCtrl), disable_variant ? 32'h0 : 32'h3);
  while (race_left < 0 && cycle - start < 1000) @(negedge clk);
  latency = int'(race_left - start);
  $display("context 0: %s seen out of running %0d cycles after the write began", disable_variant ?
           "disable" : "RESET", latency);
  race_settle(disable_variant, status);
  u_axil.expect_value(ctx_reg(0, CtxSegments), segments_before);
  race_entries(disable_variant, number - 1, status);
  if (disable_variant) begin
    race_reenable();
    number = 0;
  end

  for (int k = 0; k < count; k++) begin
    int offset = first + k;
    int sos = k * (per_segment + 1) + per_segment;
    int opened;
    longint seen;
    cycles(RaceQuiet);
    u_axil.read(ctx_reg(0, CtxSegments), segments_before);
    race_left = -1;
    race_sos = -1;
    fork
      begin
        cycles(latency + offset < 0 ? -(latency + offset) : 0);
        u_axil.write(ctx_reg(0, CtxCtrl), disable_variant ? 32'h0 : 32'h3);
      end
      begin
        cycles(latency + offset > 0 ? latency + offset : 0);
        u_sensor0.offer(u_sensor0.beats[sos].tuser, u_sensor0.beats[sos].tdata, waited);
      end
    join
    while (race_left < 0) @(negedge clk);
    seen = race_offset();
    race_settle(disable_variant, status);
    u_axil.read(ctx_reg(0, CtxSegments), segments_after);
    opened = int'(segments_after - segments_before);
    race_outcomes.push_back($sformatf("%0d:%0d:%s", offset, seen, opened == 1 ? "open" :
                                      opened == 0 ? "none" : "?"));
    $display("context 0: request %0d, start of segment taken %0d cycles from the exit from running, %s",
             race_drains, seen, opened == 1 ? $sformatf("segment %0d opened", number) :
             opened == 0 ? "no segment opened" : $sformatf("SEGMENTS grew by %0d", opened));
    if (opened != 0 && opened != 1)
      fail($sformatf("context 0: SEGMENTS %0d after %0d across one start of segment", segments_after,
                     segments_before));
    // one clock either way of the exit is left to the state's own register stages
    if (seen <= -2 && opened != 1)
      fail($sformatf("context 0: start of segment taken %0d cycles before the exit from running opened no segment",
                     -seen));
    if (seen >= 2 && opened != 0)
      fail($sformatf("context 0: start of segment taken %0d cycles after the exit from running opened a segment",
                     seen));
    if (opened == 1) begin
      opens++;
      race_index.push_back(drained);
      race_number.push_back(number++);
    end
    race_entries(disable_variant, number - 1, status);
    if (disable_variant) begin
      race_reenable();
      number = 0;
    end

    // the next whole segment
    u_sensor0.play(0, sos + 1, sos + 1 + per_segment);
    race_index.push_back(k + 1);
    race_number.push_back(number++);
  end

  race_collect();
  while (u_sensor1.busy) cycles(1000);
  start = cycle;
  while (received[1] < expected_length[1].size() && cycle - start < RaceCollectLimit) begin
    u_axil.read(ctx_reg(1, CtxRingWrite), value);
    while (ring_read[1] != longint'(value)) take_packet(1, length);
    u_axil.write(ctx_reg(1, CtxRingRead), 32'(ring_read[1]));
    cycles(500);
  end

  // counters and log at the end
  if (received[1] != expected_length[1].size())
    fail($sformatf("context 1: %0d packets read, %0d expected", received[1],
                   expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxPackets), 32'(expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxSegments), 32'(expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxOverrunBeats), 32'h0);
  u_axil.expect_value(ctx_reg(1, CtxErrors), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxOverrunBeats), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxDropouts), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxShortLines), 32'h0);
  if (!disable_variant) begin
    u_axil.expect_value(ctx_reg(0, CtxSegments), 32'(race_index.size()));
    u_axil.expect_value(ctx_reg(0, CtxPackets), 32'(race_index.size()));
  end
  u_axil.expect_value(ctx_reg(0, CtxErrors), disable_variant ? 32'h0 : 32'(race_drains));
  u_axil.expect_value(ctx_reg(0, CtxLastBytes), 32'(expected_length[0][race_index[$]]));
  u_axil.expect_value(RegErrlogStatus, 32'h0);
  // a pop of the empty log reads zero and leaves it empty
  u_axil.expect_value(RegErrlogData1, 32'h0);
  u_axil.expect_value(RegErrlogStatus, 32'h0);
  u_axil.expect_value(RegIrqPending, 32'h0, 32'h0001_0000);
  if (u_mem.protocol_errors != 0)
    fail($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));

  $display("figures: %s", test_name);
  $display("  offsets (requested:seen:outcome): %s", race_text());
  $display("  %0d starts of segment opened a segment, %0d did not; %0d packets of context 0 and %0d of context 1 read",
           opens, count - opens, race_read, received[1]);
endtask

function automatic string race_text();
  string text = "";
  foreach (race_outcomes[i]) text = {text, i == 0 ? "" : " ", race_outcomes[i]};
  return text;
endfunction

// A RESET of port 0 whose write is taken at a set offset from the clock a start
// of segment is taken, one offset a segment. After each drain the next
// segment's first beat, a STATUS read and an IRQ_ENABLE write go out in the
// first clock after CTRL[1] reads 0, and the rest of that segment follows.
task automatic test_reset_at_sos();
  int first = int'(32'(setting("race_first")));
  int count = int'(setting("race_count"));
  int per_segment = int'(setting("race_beats"));
  int drained, number = 0, opens = 0, handshake, waited, switches = 0, last_outcome = 1;
  int read_waited, write_waited;
  longint start, length;
  logic [31:0] segments_before, segments_after, status, value;

  load_packets(0, $sformatf("%s/%s/packets_0.hex", dir, test_name));
  load_packets(1, $sformatf("%s/%s/packets_1.hex", dir, test_name));
  if (u_sensor0.load($sformatf("%s/%s/sensor_0.hex", dir, test_name)) <= 0 ||
      u_sensor1.load($sformatf("%s/%s/sensor_1.hex", dir, test_name)) <= 0)
    fail("no sensor stimulus");
  if (errors != 0) return;
  drained = expected_length[0].size() - 1;
  watchdog_limit = setting("watchdog");
  $display("test %s: RESET of context 0 taken %0d to %0d clocks from a start of segment",
           test_name, first, first + count - 1);

  reset_block(10);
  cycles(4);
  check_identity();
  u_axil.write(RegLineTimeout, 32'(setting("line_timeout")));
  race_enable(0);
  race_enable(1);
  fork
    u_sensor1.play(int'(setting("gap")));
  join_none

  // waits of a read and a write sent together with no drain
  u_axil.read_and_write(ctx_reg(0, CtxStatus), status, RegIrqEnable, 32'h0002_0000,
                        access_read_waited, access_write_waited);
  u_axil.write(RegIrqEnable, 32'h0);
  $display("context 0: with no drain a read and a write sent together wait %0d and %0d cycles",
           access_read_waited, access_write_waited);

  // segment 0, then a RESET with no segment being received, which gives the
  // clocks from the call of the write to its handshake
  u_sensor0.play(0, 0, per_segment);
  race_index.push_back(0);
  race_number.push_back(number++);
  cycles(RaceQuiet);
  race_write = -1;
  start = cycle;
  drain_start[0].push_back(start);
  u_axil.write(ctx_reg(0, CtxCtrl), 32'h3);
  handshake = int'(race_write - start);
  drain_then_access(0, -1, start, 32'h0, status);
  race_drains++;
  race_entries(1'b0, number - 1, status);
  $display("context 0: RESET write taken %0d cycles after the call", handshake);

  for (int k = 0; k < count; k++) begin
    int offset = first + k;
    int sos = k * (per_segment + 1) + per_segment;
    int opened, outcome;
    longint seen;
    cycles(RaceQuiet);
    u_axil.read(ctx_reg(0, CtxSegments), segments_before);
    race_write = -1;
    race_sos = -1;
    fork
      begin
        cycles(handshake + offset < 0 ? -(handshake + offset) : 0);
        start = cycle;
        drain_start[0].push_back(start);
        u_axil.write(ctx_reg(0, CtxCtrl), 32'h3);
      end
      begin
        cycles(handshake + offset > 0 ? handshake + offset : 0);
        u_sensor0.offer(u_sensor0.beats[sos].tuser, u_sensor0.beats[sos].tdata, waited);
      end
    join
    seen = race_sos < 0 || race_write < 0 ? 999 : race_sos - race_write;
    drain_then_access(0, sos + 1, start, 32'h0, status);
    race_drains++;
    u_sensor0.play(0, sos + 2, sos + 1 + per_segment);
    cycles(RaceQuiet);
    u_axil.read(ctx_reg(0, CtxSegments), segments_after);

    // the segment after the drain opened as well
    opened = int'(segments_after - segments_before) - 1;
    outcome = opened == 1;
    race_outcomes.push_back($sformatf("%0d:%0d:%s", offset, seen, opened == 1 ? "open" :
                                      opened == 0 ? "none" : "?"));
    $display("context 0: RESET %0d, start of segment taken %0d cycles after the RESET write (asked %0d), %s, drain %0d cycles",
             race_drains, seen, offset, opened == 1 ? $sformatf("segment %0d opened", number) :
             opened == 0 ? "no segment opened" : $sformatf("SEGMENTS grew by %0d", opened + 1),
             drain_cycles[0]);
    if (opened != 0 && opened != 1)
      fail($sformatf("context 0: SEGMENTS %0d after %0d across one start of segment and the segment after the drain",
                     segments_after, segments_before));
    // a beat taken before the write or with it meets a running context
    if (seen <= 0 && opened != 1)
      fail($sformatf("context 0: start of segment taken %0d cycles before the RESET write opened no segment",
                     -seen));
    if (k > 0 && outcome != last_outcome) switches++;
    last_outcome = outcome;
    if (opened == 1) begin
      opens++;
      race_index.push_back(drained);
      race_number.push_back(number++);
    end
    race_entries(1'b0, number - 1, status);
    race_index.push_back(k + 1);
    race_number.push_back(number++);
  end
  if (switches > 1 || (switches == 1 && last_outcome == 1))
    fail($sformatf("context 0: outcomes along the offsets change %0d times: %s", switches,
                   race_text()));
  if (opens == 0 || opens == count)
    fail($sformatf("context 0: every start of segment %s, so the sweep missed the clock the RESET takes effect: %s",
                   opens == 0 ? "was dropped" : "opened a segment", race_text()));

  race_collect();
  while (u_sensor1.busy) cycles(1000);
  start = cycle;
  while (received[1] < expected_length[1].size() && cycle - start < RaceCollectLimit) begin
    u_axil.read(ctx_reg(1, CtxRingWrite), value);
    while (ring_read[1] != longint'(value)) take_packet(1, length);
    u_axil.write(ctx_reg(1, CtxRingRead), 32'(ring_read[1]));
    cycles(500);
  end

  // counters and log at the end
  if (received[1] != expected_length[1].size())
    fail($sformatf("context 1: %0d packets read, %0d expected", received[1],
                   expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxPackets), 32'(expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxSegments), 32'(expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxOverrunBeats), 32'h0);
  u_axil.expect_value(ctx_reg(1, CtxErrors), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxOverrunBeats), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxDropouts), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxShortLines), 32'h0);
  u_axil.expect_value(ctx_reg(0, CtxSegments), 32'(race_index.size()));
  u_axil.expect_value(ctx_reg(0, CtxPackets), 32'(race_index.size()));
  u_axil.expect_value(ctx_reg(0, CtxErrors), 32'(race_drains));
  u_axil.expect_value(ctx_reg(0, CtxLastBytes), 32'(expected_length[0][race_index[$]]));
  u_axil.expect_value(RegErrlogStatus, 32'h0);
  if (u_mem.protocol_errors != 0)
    fail($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));

  $display("figures: %s", test_name);
  $display("  offsets (asked:seen:outcome), seen as the clock the start of segment was taken less the clock the RESET write was: %s",
           race_text());
  $display("  %0d starts of segment opened a segment, %0d did not; %0d packets of context 0 and %0d of context 1 read",
           opens, count - opens, race_read, received[1]);
endtask
