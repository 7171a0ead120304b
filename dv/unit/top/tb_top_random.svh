// Seeded random runs, included in tb_top: ports left idle, memory stalls, late
// ring reads, pauses and context resets, and the error log and counters of every
// port against the model's

localparam int unsigned EventReset = 2;
localparam int unsigned ActionCommit = 3;
localparam int unsigned ActionShadow = 4;
localparam int unsigned ActionBurst = 5;
localparam logic [3:0] ErrCodedAreaFull = 4'd8;
localparam logic [3:0] ErrTooLarge = 4'd7;
localparam logic [15:0] CtxErrors = 16'h64;
localparam logic [15:0] CtxBudget = 16'h34;

// PACKET_DROPPED entries by port and segment: DATA1, and the cycles of the two
// log reads between which the entry was logged
localparam logic [3:0] ErrPacketDropped = 4'd11;
longint packet_dropped[Ports][int];
longint dropped_from[Ports][int];
longint dropped_to[Ports][int];

// RESET writes and the ends of their drains as the bench saw them
longint drain_cycles[Ports] = '{default: -1};
longint drain_start[Ports][$];
longint drain_end[Ports][$];

int logged[Ports][string];
int expected_log[Ports][string];
int area_full_entries[Ports] = '{default: 0};
bit too_large_logged[2][Ports][int];
string area_full_text[Ports][$];
int burst_until[Ports] = '{default: 0};

// DATA1 of each OVERRUN entry, by phase, port and segment number
longint overrun_lines[2][Ports][int];

// RING_WRITE as the interrupt handler read it: bytes written since enable, and
// the cycle the packet interrupt was seen
longint ring_total[Ports] = '{default: 0};
longint ring_last[Ports] = '{default: 0};
longint ring_seen_bytes[Ports][$];
longint ring_seen_cycle[Ports][$];

// cycle of the last beat taken of each segment of the stimulus
longint last_taken[Ports] = '{default: -1};
longint segment_last_beat[Ports][$];

always @(posedge clk)
  for (int c = 0; c < Ports; c++)
    if (s_tvalid[c] && s_tready[c]) begin
      if (s_tuser[c][1] && last_taken[c] >= 0) segment_last_beat[c].push_back(last_taken[c]);
      last_taken[c] = cycle;
    end

function automatic bit random_run();
  return settings.exists("random");
endfunction

function automatic bit port_active(int ctx);
  string key = $sformatf("active_%0d", ctx);
  return !settings.exists(key) || settings[key] != 0;
endfunction

// Beats the input FIFO holds; a segment that starts with it empty has at least
// these taken before the first drop.
localparam longint InputFifoBeats = 2108;

// The model closes this segment by an overrun, so its packet must come.
function automatic bit expected_overrun(int ctx, int number);
  if (number < 0 || number >= expected_length[ctx].size()) return 1'b0;
  return expected_length[ctx][number] >= 8 &&
      expected_data[ctx][expected_start[ctx][number] + 2][1];
endfunction

// DATA1[31] of an OVERRUN entry marks a segment dropped whole, which has no
// packet. Without it the entry closed its segment as partial, also at H = 0,
// and that segment's packet is still to come.
localparam logic [31:0] OverrunDroppedWhole = 32'h8000_0000;
localparam logic [31:0] OverrunLinesMask = 32'h0000_007F;

function automatic bit dropped_whole(int ctx, int number);
  if (!overrun_lines[phase][ctx].exists(number)) return 1'b0;
  return (overrun_lines[phase][ctx][number] & longint'(OverrunDroppedWhole)) != 0;
endfunction

function automatic int overrun_line_count(int ctx, int number);
  if (!overrun_lines[phase][ctx].exists(number)) return -1;
  return int'(overrun_lines[phase][ctx][number] & longint'(OverrunLinesMask));
endfunction

function automatic string entry_key(int code, int number, longint detail);
  return $sformatf("%0h %0h %0h", code, number, detail);
endfunction

function automatic string entry_text(string key);
  int code, number;
  longint detail;
  void'($sscanf(key, "%h %h %h", code, number, detail));
  return $sformatf("code %0d segment %0d detail %0d", code, number, detail);
endfunction

// the model's entries of one port, "code segment detail" in hexadecimal
function automatic void load_expected_log(int ctx);
  int fd;
  int code, number;
  longint detail;
  string key;
  expected_log[ctx].delete();
  logged[ctx].delete();
  too_large_logged[phase][ctx].delete();
  area_full_entries[ctx] = 0;
  area_full_text[ctx].delete();
  ring_total[ctx] = 0;
  ring_last[ctx] = 0;
  ring_seen_bytes[ctx].delete();
  ring_seen_cycle[ctx].delete();
  last_taken[ctx] = -1;
  segment_last_beat[ctx].delete();
  fd = $fopen($sformatf("%s/%s/errlog_%0d.txt", dir, test_name, ctx), "r");
  if (fd == 0) begin
    fail($sformatf("cannot open the expected error log of port %0d", ctx));
    return;
  end
  while ($fscanf(fd, "%h %h %h", code, number, detail) == 3) begin
    key = entry_key(code, number, detail);
    if (expected_log[ctx].exists(key)) expected_log[ctx][key]++;
    else expected_log[ctx][key] = 1;
  end
  $fclose(fd);
endfunction

function automatic void log_entry(int ctx, logic [31:0] data0, logic [31:0] data1);
  string key;
  if (random_run() && data0[27])
    fail($sformatf("error log entry %h %h: reserved bit 27 of word 0 set", data0, data1));
  if (ctx >= Ports) begin
    fail($sformatf("error log entry %h %h names context %0d of %0d", data0, data1, ctx, Ports));
    return;
  end
  if (data0[31:28] == ErrOverrun) begin
    overrun_lines[phase][ctx][int'(data0[23:0])] = longint'(data1);
    if ((data1 & ~(OverrunDroppedWhole | OverrunLinesMask)) != 0 || data1[6:0] > 7'd64 ||
        (data1[31] && data1[6:0] != 0))
      fail($sformatf("context %0d: OVERRUN entry of segment %0d with DATA1 %h, expected a line count of 0 to 64, or 0 with bit 31 for a segment dropped whole",
                     ctx, data0[23:0], data1));
  end
  if (data0[31:28] == ErrPacketDropped) begin
    int number = int'(data0[23:0]);
    if (packet_dropped[ctx].exists(number))
      fail($sformatf("context %0d: a second PACKET_DROPPED entry of segment %0d", ctx, number));
    packet_dropped[ctx][number] = longint'(data1);
    dropped_from[ctx][number] = log_from;
    dropped_to[ctx][number] = log_to;
    return;
  end
  // the scheduler's entry is in the log before the segment's pack job starts
  if (data0[31:28] == ErrTooLarge) too_large_logged[phase][ctx][int'(data0[23:0])] = 1'b1;
  if (data0[31:28] == ErrCodedAreaFull && too_large_logged[phase][ctx].exists(int'(data0[23:0])))
    fail($sformatf("context %0d: CODED_AREA_FULL entry of segment %0d after its PACKET_TOO_LARGE entry",
                   ctx, data0[23:0]));
  if (data0[31:28] == ErrCodedAreaFull) begin
    area_full_entries[ctx]++;
    area_full_text[ctx].push_back($sformatf("segment %0d detail %h", data0[23:0], data1));
  end
  key = entry_key(int'(data0[31:28]), int'(data0[23:0]), longint'(data1));
  if (logged[ctx].exists(key)) logged[ctx][key]++;
  else logged[ctx][key] = 1;
endfunction

function automatic void clear_drains(int ctx);
  packet_dropped[ctx].delete();
  dropped_from[ctx].delete();
  dropped_to[ctx].delete();
  drain_start[ctx].delete();
  drain_end[ctx].delete();
endfunction

// A packet may be dropped only while its context drains: the entry was logged
// between a RESET write and the end of that drain as the bench saw it.
function automatic bit dropped_in_drain(int ctx, int number);
  foreach (drain_start[ctx][i]) begin
    longint finish = i < drain_end[ctx].size() ? drain_end[ctx][i] : cycle;
    if (dropped_from[ctx][number] <= finish && dropped_to[ctx][number] >= drain_start[ctx][i])
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bit packet_drop_logged(int ctx, int number);
  return packet_dropped[ctx].exists(number);
endfunction

// a dropped packet's entry: logged in a drain, with the packet's padded length
function automatic void check_packet_drop(int ctx, int number);
  longint padded = (expected_length[ctx][number] + 31) / 32 * 32;
  if (!dropped_in_drain(ctx, number))
    fail($sformatf("context %0d: PACKET_DROPPED entry of segment %0d, logged between cycles %0d and %0d, while the context was not draining",
                   ctx, number, dropped_from[ctx][number], dropped_to[ctx][number]));
  if (packet_dropped[ctx][number] != padded)
    fail($sformatf("context %0d: PACKET_DROPPED entry of segment %0d with DATA1 %0d, expected the padded length %0d",
                   ctx, number, packet_dropped[ctx][number], padded));
endfunction

// segment numbers of the packets dropped in a drain, for check_packets.py
function automatic void write_packets_dropped(int ctx, string numbers);
  int fd;
  if (!random_run()) return;
  fd = $fopen($sformatf("%s/packets_dropped_ctx%0d.txt", dir, ctx), "w");
  if (fd == 0) begin
    fail($sformatf("cannot write %s/packets_dropped_ctx%0d.txt", dir, ctx));
    return;
  end
  $fwrite(fd, "%s\n", numbers);
  $fclose(fd);
endfunction

// Called by the interrupt handler after it cleared the packet bits it found.
task automatic note_ring_writes(logic [31:0] pending, longint seen);
  logic [31:0] value;
  if (!random_run()) return;
  for (int c = 0; c < Ports; c++) begin
    if (!pending[c] || ring_size[c] == 0) continue;
    u_axil.read(ctx_reg(c, CtxRingWrite), value);
    ring_total[c] += (longint'(value) - ring_last[c] + ring_size[c]) % ring_size[c];
    ring_last[c] = longint'(value);
    ring_seen_bytes[c].push_back(ring_total[c]);
    ring_seen_cycle[c].push_back(seen);
  end
endtask

task automatic sensor_play(int ctx, int unsigned gap, int from, int to);
  case (ctx)
    0: u_sensor0.play(gap, from, to);
    1: u_sensor1.play(gap, from, to);
    2: u_sensor2.play(gap, from, to);
    default: u_sensor3.play(gap, from, to);
  endcase
endtask

// beats up to burst_until go one a clock, the rest at the port's own rate
task automatic random_send(int ctx, int from, int to);
  int unsigned gap = int'(port_setting("gap", ctx));
  if (from < burst_until[ctx]) begin
    int last = to >= 0 && to < burst_until[ctx] ? to : burst_until[ctx];
    $display("port %0d: beats %0d to %0d at one a clock from cycle %0d", ctx, from, last - 1,
             cycle);
    sensor_play(ctx, 0, from, last);
    from = last;
    if (from == to) return;
  end
  if (gap != 0) sensor_play(ctx, gap, from, to);
  else sensor_pace(ctx, int'(port_setting("rate", ctx)), from, to);
endtask

// The stream, stopped at each action's beat: a pause past the line timeout, a
// RESET, the shadow writes of a new set, its COMMIT before the segment's first
// beat, or the start of a stretch sent at one beat a clock.
task automatic random_play_port(int ctx);
  int fd;
  int beat, action, index;
  int beats[$], actions[$], indices[$];
  int from = 0;
  string path = $sformatf("%s/%s/actions_%0d.txt", dir, test_name, ctx);
  burst_until[ctx] = 0;
  if (port_setting("burst_beats", ctx) != 0) may_overrun[ctx] = 1'b1;
  fd = $fopen(path, "r");
  if (fd == 0) fail($sformatf("cannot open %s", path));
  while (fd != 0 && $fscanf(fd, "%h %h %h", beat, action, index) == 3) begin
    beats.push_back(beat);
    actions.push_back(action);
    indices.push_back(index);
  end
  if (fd != 0) $fclose(fd);

  foreach (beats[i]) begin
    beat = beats[i];
    random_send(ctx, from, beat);
    from = beat;
    case (actions[i])
      // the next beat goes with the first access unless another action needs it held
      EventReset: begin
        bit offer = beat < sensor_beats(ctx) && !(i + 1 < beats.size() && beats[i+1] == beat);
        reset_then_access(ctx, offer ? beat : -1);
        if (offer) from = beat + 1;
      end
      ActionCommit:
      apply_registers($sformatf("%s/%s/commit_%0d.txt", dir, test_name, ctx));
      ActionShadow:
      apply_registers($sformatf("%s/%s/shadow_%0d_%0d.txt", dir, test_name, ctx, indices[i]));
      ActionBurst: burst_until[ctx] = beat + indices[i];
      default: begin
        $display("port %0d: sensor paused at cycle %0d after %0d beats", ctx, cycle, beat);
        cycles(int'(port_setting("pause_cycles", ctx)));
      end
    endcase
  end
  random_send(ctx, from, -1);
  player_done[ctx] = 1'b1;
endtask

function automatic int sensor_beats(int ctx);
  case (ctx)
    0: return u_sensor0.beats.size();
    1: return u_sensor1.beats.size();
    2: return u_sensor2.beats.size();
    default: return u_sensor3.beats.size();
  endcase
endfunction

// one beat of the stimulus, held from this falling edge until taken
task automatic sensor_offer(int ctx, int index, output int waited);
  case (ctx)
    0: u_sensor0.offer(u_sensor0.beats[index].tuser, u_sensor0.beats[index].tdata, waited);
    1: u_sensor1.offer(u_sensor1.beats[index].tuser, u_sensor1.beats[index].tdata, waited);
    2: u_sensor2.offer(u_sensor2.beats[index].tuser, u_sensor2.beats[index].tdata, waited);
    default: u_sensor3.offer(u_sensor3.beats[index].tuser, u_sensor3.beats[index].tdata, waited);
  endcase
endtask

// RESET while the sensor holds its beats. CTRL is read back to back until the
// drain is complete, and at the falling edge that ends that read a STATUS read,
// an IRQ_ENABLE write and the port's next beat (the next segment's first) go out
// together. The register port is held from the last CTRL read on, so that no
// other access comes between. A ring reader that waits for the port gets it
// between two CTRL reads, as software that keeps reading its ring would. With
// +unread_in_drain the context's own reader reads nothing until the drain is
// complete, which a drain that never waits for ring room must allow.
int resets_done[Ports] = '{default: 0};

// waits of a read and a write sent together with no drain, once measured
int access_read_waited = -1;
int access_write_waited = -1;

task automatic reset_then_access(int ctx, int beat);
  logic [31:0] status;
  longint start = cycle;
  drain_start[ctx].push_back(start);
  u_axil.write(ctx_reg(ctx, CtxCtrl), 32'h3);
  drain_then_access(ctx, beat, start, 32'((1 << Ports) - 1), status);
endtask

// The drain of a RESET written at cycle start, then the first-cycle accesses.
// enable is IRQ_ENABLE as the test keeps it, and is back at that value on return.
task automatic drain_then_access(int ctx, int beat, longint start, logic [31:0] enable,
                                 output logic [31:0] status, input longint limit = DrainLimit);
  logic [31:0] value;
  logic [1:0] resp;
  int read_waited, write_waited, beat_waited = 0;
  status = 'x;
  reader_hold[ctx] = $test$plusargs("unread_in_drain");
  do begin
    u_axil.acquire();
    u_axil.read_raw(ctx_reg(ctx, CtxCtrl), value, resp);
    if (value[1]) begin
      u_axil.release_port();
      if (u_axil.waiting != 0) repeat (2) @(negedge clk);
    end
  end while (value[1] && cycle - start < limit);
  reader_hold[ctx] = 1'b0;
  if (value[1]) begin
    fail($sformatf("context %0d: drain not complete after %0d cycles", ctx, limit));
    drain_cycles[ctx] = -1;
    return;
  end
  u_axil.release_port();
  drain_cycles[ctx] = cycle - start;
  drain_end[ctx].push_back(cycle);
  resets_done[ctx]++;
  fork
    u_axil.read_and_write(ctx_reg(ctx, CtxStatus), status, RegIrqEnable, enable | 32'h0002_0000,
                          read_waited, write_waited);
    if (beat >= 0) sensor_offer(ctx, beat, beat_waited);
  join
  $display("context %0d: RESET at cycle %0d, drain seen complete after %0d cycles; STATUS read in the next cycle %h (waited %0d), IRQ_ENABLE write waited %0d%s",
           ctx, start, cycle - start, status, read_waited, write_waited,
           beat >= 0 ? $sformatf(", beat %0d taken after %0d cycles", beat, beat_waited) :
           ", no beat offered");
  if (status[1:0] != 2'd1 || status[7:4] != 4'(resets_done[ctx]))
    fail($sformatf("context %0d: STATUS %h in the first cycle after the drain, expected running with epoch %0d",
                   ctx, status, resets_done[ctx] % 16));
  if (access_read_waited >= 0 &&
      (read_waited != access_read_waited || write_waited != access_write_waited))
    fail($sformatf("context %0d: in the first cycle after the drain the register read waited %0d cycles and the write %0d, %0d and %0d with no drain",
                   ctx, read_waited, write_waited, access_read_waited, access_write_waited));
  if (beat_waited != 0)
    fail($sformatf("context %0d: the beat offered in the first cycle after the drain waited %0d cycles",
                   ctx, beat_waited));
  u_axil.expect_value(RegIrqEnable, enable | 32'h0002_0000);
  u_axil.write(RegIrqEnable, enable);
endtask

// Segments of a port allowed to overrun that were dropped or closed by an
// overrun: check_packets.py checks their entries against their line count.
// Those the model closes itself are checked here against its entries.
function automatic bit overrun_segment(int ctx, int number);
  if (slot_drop(ctx, number)) return 1'b1;
  if (!may_overrun[ctx] || expected_overrun(ctx, number)) return 1'b0;
  return !numbers_read[ctx].exists(number) || overrun_flag[ctx][number];
endfunction

function automatic int key_number(string key);
  int code, number;
  longint detail;
  void'($sscanf(key, "%h %h %h", code, number, detail));
  return number;
endfunction

// Every entry the model expects, exactly once, and no other, in any order. A
// segment whose codewords stopped at their areas has one CODED_AREA_FULL entry
// with the number of those groups, and it may come before or after the
// segment's BUDGET_STUB entry.
task automatic check_entries(int ctx, output int total);
  int fd;
  total = 0;
  foreach (expected_log[ctx][key]) begin
    int seen = logged[ctx].exists(key) ? logged[ctx][key] : 0;
    if (overrun_segment(ctx, key_number(key))) continue;
    if (seen != expected_log[ctx][key])
      fail($sformatf("context %0d: error log entry %s seen %0d times, expected %0d", ctx,
                     entry_text(key), seen, expected_log[ctx][key]));
  end
  foreach (logged[ctx][key]) begin
    total += logged[ctx][key];
    if (overrun_segment(ctx, key_number(key))) continue;
    if (!expected_log[ctx].exists(key))
      fail($sformatf("context %0d: error log entry %s (%0d times) not expected", ctx,
                     entry_text(key), logged[ctx][key]));
  end
  foreach (area_full_text[ctx][i]) $display("  port %0d: CODED_AREA_FULL %s", ctx, area_full_text[ctx][i]);

  // every entry of a port allowed to overrun, for check_packets.py
  if (may_overrun[ctx]) begin
    fd = $fopen($sformatf("%s/errlog_seen_ctx%0d.txt", dir, ctx), "w");
    if (fd == 0) fail($sformatf("cannot write %s/errlog_seen_ctx%0d.txt", dir, ctx));
    foreach (logged[ctx][key])
      if (fd != 0)
        for (int i = 0; i < logged[ctx][key]; i++) $fwrite(fd, "%s\n", key);
    if (fd != 0) $fclose(fd);
  end
endtask

// Beats of the segments an overrun closed: the beats taken before the drop are
// the H whole lines of the OVERRUN entry and at most one line begun, and
// OVERRUN_BEATS holds the rest plus every beat of a segment dropped whole.
// Returns the bounds on the lines left incomplete, exact for one such segment.
task automatic check_overrun_beats(int ctx, output int incomplete_min, output int incomplete_max);
  logic [31:0] overrun;
  longint per_line = port_setting("width", ctx) * port_setting("bands", ctx) / 2;
  longint sent = 0, whole = 0, lines = 0, kept, extra;
  int closed = 0, first_line = 0;
  incomplete_min = 0;
  incomplete_max = 0;
  if (!may_overrun[ctx]) return;
  foreach (logged[ctx][key]) begin
    int code, number;
    longint detail;
    void'($sscanf(key, "%h %h %h", code, number, detail));
    if (code != int'(ErrOverrun)) continue;
    if (!numbers_read[ctx].exists(number)) whole += sensor_segment_beats(ctx, number);
    else if (overrun_flag[ctx][number]) begin
      closed++;
      if (detail == 0 && expected_overrun(ctx, number)) first_line++;
      sent += sensor_segment_beats(ctx, number);
      lines += detail & longint'(OverrunLinesMask);
    end
  end
  u_axil.read(ctx_reg(ctx, CtxOverrunBeats), overrun);
  kept = sent + whole - longint'(overrun);
  extra = kept - lines * per_line;
  $display("  port %0d: %0d segments closed by an overrun, %0d whole lines and %0d beats of a line begun taken of their %0d beats; %0d beats of segments dropped whole; OVERRUN_BEATS %0d",
           ctx, closed, lines, extra, sent, whole, overrun);
  if (extra < 0 || extra > closed * (per_line - 1)) begin
    fail($sformatf("context %0d: OVERRUN_BEATS %0d, expected %0d to %0d from the %0d beats sent in %0d segments closed by an overrun after %0d lines, and %0d beats of segments dropped whole",
                   ctx, overrun, sent + whole - lines * per_line - closed * (per_line - 1),
                   sent + whole - lines * per_line, sent, closed, lines, whole));
    return;
  end
  // A segment the model closes in its first line starts with the FIFO empty, so
  // the whole FIFO was taken before its first drop.
  if (first_line == closed && closed > 0 && extra < closed * InputFifoBeats)
    fail($sformatf("context %0d: %0d beats taken of %0d segments closed by an overrun in their first line, expected at least the %0d of the input FIFO for each",
                   ctx, extra, closed, InputFifoBeats));
  if (extra > 0) incomplete_min = int'((extra + per_line - 2) / (per_line - 1));
  incomplete_max = extra < closed ? int'(extra) : closed;
endtask

// Segment latency, from the last beat of a segment to the interrupt of the
// RING_WRITE update that covers its packet.
task automatic segment_latency(int ctx);
  longint worst = -1, written = 0;
  int worst_number = -1, index = 0, seen = 0;
  foreach (read_cycle[ctx][number]) begin
    longint update, span;
    written += (packet_bytes[ctx][index] + 31) / 32 * 32;
    index++;
    while (seen < ring_seen_bytes[ctx].size() && ring_seen_bytes[ctx][seen] < written) seen++;
    if (seen == ring_seen_bytes[ctx].size()) begin
      fail($sformatf("context %0d: no interrupt seen for the RING_WRITE update of the packet of segment %0d",
                     ctx, number));
      break;
    end
    update = ring_seen_cycle[ctx][seen];
    // the last segment ends with the last beat taken
    if (number < segment_last_beat[ctx].size()) span = update - segment_last_beat[ctx][number];
    else if (number == segment_last_beat[ctx].size()) span = update - last_taken[ctx];
    else continue;
    latency[phase][ctx].push_back(span);
    if (span > worst) begin
      worst = span;
      worst_number = number;
    end
  end
  if (worst_number >= 0)
    $display("  port %0d: longest segment latency %0d cycles (segment %0d), last beat to the interrupt of its RING_WRITE update",
             ctx, worst, worst_number);
endtask

task automatic check_random_port(int ctx);
  logic [31:0] value, short_seen;
  int entries = int'(port_setting("entries", ctx));
  int total, incomplete_min, incomplete_max, cut, short_min, short_max;
  check_entries(ctx, total);
  check_overrun_beats(ctx, incomplete_min, incomplete_max);

  // an overrun leaves a line incomplete when its drop comes after a line's first beat
  cut = int'(port_setting("short_lines", ctx));
  short_min = cut + (setting("incomplete_short") != 0 ? incomplete_min : 0);
  short_max = cut + (setting("incomplete_short") != 0 ? incomplete_max : 0);
  u_axil.read(ctx_reg(ctx, CtxShortLines), short_seen);
  if (short_seen < 32'(short_min) || short_seen > 32'(short_max))
    fail($sformatf("context %0d: SHORT_LINES %0d, expected %0d%s", ctx, short_seen, short_min,
                   short_max == short_min ? "" : $sformatf(" to %0d", short_max)));
  u_axil.expect_value(ctx_reg(ctx, CtxDropouts), 32'(port_setting("dropouts", ctx)));
  total += packet_dropped[ctx].num();
  u_axil.expect_value(ctx_reg(ctx, CtxErrors), 32'(total));
  u_axil.read(ctx_reg(ctx, CtxStatus), value);
  if (value[1:0] != 2'd1 || value[2])
    fail($sformatf("context %0d: STATUS %h at the end, expected running", ctx, value));
  // the context's error bit is set by its entries, and nothing here clears it
  u_axil.read(RegIrqPending, value);
  if (value[8+ctx] != (total != 0))
    fail($sformatf("context %0d: IRQ_PENDING %h after %0d error log entries of the context", ctx,
                   value, total));
  // LAST_BYTES after an overrun packet, whose length only check_packets.py knows
  if (may_overrun[ctx] && last_number[ctx] >= 0 && overrun_flag[ctx][last_number[ctx]])
    u_axil.expect_value(ctx_reg(ctx, CtxLastBytes), 32'(packet_bytes[ctx][$]));
  segment_latency(ctx);
  $display("  port %0d: %0d error log entries (%0d from the model), SHORT_LINES %0d, DROPOUTS as expected",
           ctx, total, entries + area_full_entries[ctx], short_seen);
endtask

function automatic void set_memory_stalls();
  if (!settings.exists("mem_aw")) return;
  u_mem.set_backpressure(int'(setting("mem_aw")), int'(setting("mem_w")), int'(setting("mem_ar")),
                         int'(setting("mem_r")), int'(setting("mem_b")));
endfunction

// A BUDGET write below 8 is refused with SLVERR and leaves the shadow field as it was.
task automatic check_budget_refused(int ctx);
  logic [31:0] value;
  u_axil.read(ctx_reg(ctx, CtxBudget), value);
  u_axil.write(ctx_reg(ctx, CtxBudget), 32'(seed % 8), 2'b10);
  u_axil.expect_value(ctx_reg(ctx, CtxBudget), value);
endtask

// Lanes switched off and on, and the share mode switched, while the streams run;
// neither may change a packet. Each setting holds for 2,000 to 22,000 clocks, a
// short one when few lanes are left, and the start setting is back at the end.
task automatic random_controls();
  int unsigned state = seed * 32'h2545_F491 + 1;
  logic [31:0] start_value;
  if (!random_run() || setting("controls") == 0) return;
  start_value = 32'(setting("lending")) | 32'h0000_FF00;
  while (!(player_done[0] && player_done[1] && player_done[2] && player_done[3])) begin
    logic [7:0] lanes;
    logic share;
    int unsigned hold;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    lanes = state[7:0];
    if ($countones(lanes) < 4) lanes |= 8'h0F << state[10:8];
    if (state[12:11] == 2'd0) lanes = 8'h01 << state[15:13];
    share = setting("controls") > 1 ? state[16] : start_value[0];
    hold = $countones(lanes) < 4 ? 2000 : 2000 + state[31:18] % 20000;
    u_axil.write(RegCtrl, {16'h0, lanes, 7'h0, share});
    cycles(int'(hold));
  end
  u_axil.write(RegCtrl, start_value);
  $display("controls: lanes and share mode back at %h at cycle %0d", start_value, cycle);
endtask
