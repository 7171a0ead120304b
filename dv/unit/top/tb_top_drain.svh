// Bounded drains, included in tb_top: a RESET of port 0 while its unread ring
// has less room than the drain's packets need, and port 1 streaming

localparam int unsigned DrainKindUnread = 0;
localparam int unsigned DrainKindHeaderRoom = 1;
localparam int unsigned DrainKindShort = 2;
localparam int unsigned DrainSlack = 1000;
localparam int unsigned DrainPoll = 100;

// RING_WRITE of port 0, polled until it moves from 0 or the limit passes
task automatic wait_ring_write(longint limit, output longint seen);
  logic [31:0] value;
  longint start = cycle;
  seen = -1;
  do begin
    cycles(DrainPoll);
    u_axil.read(ctx_reg(0, CtxRingWrite), value);
  end while (value == 0 && cycle - start < limit);
  if (value != 0) seen = cycle;
endtask

task automatic test_drain_ring();
  int kind = int'(setting("drain_kind"));
  int per_segment = int'(setting("drain_beats"));
  int written[3] = '{default: 0};
  int dropped[3] = '{default: 0};
  int dropped_detail[3] = '{default: 0};
  int drain_entries = 0;
  int count = 0, errors_before;
  longint seen, first_latency, bound, reset_at, length, ring_bytes = 0;
  logic [31:0] status, value, data0, data1;
  byte unsigned bytes[$];

  load_packets(0, $sformatf("%s/%s/packets_0.hex", dir, test_name));
  load_packets(1, $sformatf("%s/%s/packets_1.hex", dir, test_name));
  if (u_sensor0.load($sformatf("%s/%s/sensor_0.hex", dir, test_name)) <= 0 ||
      u_sensor1.load($sformatf("%s/%s/sensor_1.hex", dir, test_name)) <= 0)
    fail("no sensor stimulus");
  if (errors != 0) return;
  watchdog_limit = setting("watchdog");
  $display("test %s: ring of port 0 never read, %0d bytes, RESET halfway through segment 2",
           test_name, port_setting("ring_size", 0));

  reset_block(10);
  cycles(4);
  check_identity();
  u_axil.write(RegLineTimeout, 32'(setting("line_timeout")));
  race_enable(0);
  race_enable(1);
  fork
    u_sensor1.play(int'(setting("gap")));
  join_none

  // Segment 0 goes to the empty ring. Its latency, from its last beat to
  // RING_WRITE seen moving, covers the whole work of one segment of this port.
  u_sensor0.play(0, 0, per_segment);
  wait_ring_write(DrainLimit, seen);
  if (seen < 0) begin
    fail("context 0: packet 0 not written to the empty ring");
    return;
  end
  first_latency = seen - u_sensor0.last_cycle;

  // Segment 1 is coded and then waits for room for its budget, which the ring
  // cannot give while software reads nothing.
  u_sensor0.play(0, per_segment, 2 * per_segment);
  cycles(int'(first_latency));
  u_axil.read(ctx_reg(0, CtxStatus), status);
  u_axil.read(ctx_reg(0, CtxRingWrite), value);
  $display("context 0: packet 0 seen %0d cycles after its last beat; %0d cycles after segment 1, STATUS %h, RING_WRITE %0d",
           first_latency, first_latency, status, value);
  if (longint'(value) != (expected_length[0][0] + 31) / 32 * 32)
    fail($sformatf("context 0: RING_WRITE %0d before the RESET, expected packet 0 alone (%0d bytes)",
                   value, (expected_length[0][0] + 31) / 32 * 32));

  // The drain has at most one segment's work left, packet 1 from its
  // allocation on, plus the header-only packet of segment 2.
  bound = first_latency + DrainSlack;
  u_sensor0.play(0, 2 * per_segment, 2 * per_segment + per_segment / 2);
  reset_at = cycle;
  drain_start[0].push_back(reset_at);
  u_axil.write(ctx_reg(0, CtxCtrl), 32'h3);
  drain_then_access(0, -1, reset_at, 32'h0, status, 2 * bound);
  $display("context 0: drain %s, bound %0d (segment 0's latency %0d plus %0d)",
           drain_cycles[0] < 0 ? $sformatf("not complete %0d cycles after the RESET write",
                                           2 * bound) :
           $sformatf("complete %0d cycles after the RESET write", drain_cycles[0]), bound,
           first_latency, DrainSlack);
  if (drain_cycles[0] < 0) u_axil.read(ctx_reg(0, CtxStatus), status);
  else if (drain_cycles[0] > bound)
    fail($sformatf("context 0: CTRL[1] cleared %0d cycles after the RESET, bound %0d",
                   drain_cycles[0], bound));

  // entries: RESET_DRAIN of segment 2, and PACKET_DROPPED of each packet not written
  u_axil.read(RegErrlogStatus, value);
  for (int i = 0; i < int'(value[5:0]); i++) begin
    u_axil.read(RegErrlogData0, data0);
    u_axil.read(RegErrlogData1, data1);
    $display("  error log: code %0d context %0d segment %0d detail %h", data0[31:28],
             data0[26:24], data0[23:0], data1);
    if (data0[31:28] == ErrResetDrain && data0[26:24] == 3'd0 && data0[23:0] == 24'd2 &&
        data1 == 32'(status[7:4]))
      drain_entries++;
    else if (data0[31:28] == ErrPacketDropped && data0[26:24] == 3'd0 && data0[23:0] < 24'd3) begin
      dropped[data0[23:0]]++;
      dropped_detail[data0[23:0]] = int'(data1);
    end else
      fail($sformatf("context 0: error log entry %h %h not expected", data0, data1));
  end
  if (drain_entries != 1)
    fail($sformatf("context 0: %0d RESET_DRAIN entries of segment 2 with epoch %0d, expected one",
                   drain_entries, status[7:4]));

  // the ring, read once at the end
  u_axil.read(ctx_reg(0, CtxRingWrite), value);
  while (ring_read[0] != longint'(value) && count < 4) begin
    int number;
    read_packet(0, bytes, length);
    dump_packet(0, bytes);
    number = bytes.size() >= 8 ? segment_number(bytes) : -1;
    if (number < 0 || number > 2 || written[number] != 0) begin
      fail($sformatf("context 0: packet %0d in the ring is %s", count, header_text(bytes)));
      break;
    end
    written[number]++;
    compare_packet(0, number, bytes);
    ring_bytes += (length + 31) / 32 * 32;
    ring_read[0] = (ring_read[0] + (length + 31) / 32 * 32) % ring_size[0];
    count++;
  end

  // each packet is written whole or dropped with its entry, never both
  for (int k = 0; k < 3; k++) begin
    int padded = (expected_length[0][k] + 31) / 32 * 32;
    $display("  context 0 segment %0d (%0d bytes padded): %s", k, padded,
             written[k] != 0 ? "written" : dropped[k] != 0 ?
             $sformatf("dropped, DATA1 %0d", dropped_detail[k]) : "missing");
    if (written[k] + dropped[k] != 1)
      fail($sformatf("context 0: segment %0d written %0d times, %0d PACKET_DROPPED entries, expected exactly one of the two",
                     k, written[k], dropped[k]));
    if (dropped[k] != 0 && dropped_detail[k] != padded)
      fail($sformatf("context 0: PACKET_DROPPED of segment %0d with DATA1 %0d, expected %0d",
                     k, dropped_detail[k], padded));
  end
  if (written[0] == 0) fail("context 0: packet 0 not in the ring");
  if (kind == DrainKindHeaderRoom && (written[1] == 0 || written[2] == 0))
    fail("context 0: with 32 bytes free for the drain's header-only packet, packets 1 and 2 must both be written");
  if (kind == DrainKindShort && (written[1] == 0 || dropped[2] == 0))
    fail("context 0: with the ring full after packet 1, the header-only packet must be dropped with its entry");

  // counters: a dropped packet counts in none of them, and RING_WRITE stays
  u_axil.expect_value(ctx_reg(0, CtxSegments), 32'd3);
  u_axil.expect_value(ctx_reg(0, CtxPackets), 32'(written.sum()));
  u_axil.expect_value(ctx_reg(0, CtxRingWrite), 32'(ring_bytes % ring_size[0]));
  u_axil.expect_value(ctx_reg(0, CtxErrors), 32'(1 + dropped.sum()));
  for (int k = 2; k >= 0; k--)
    if (written[k] != 0) begin
      u_axil.expect_value(ctx_reg(0, CtxLastBytes), 32'(expected_length[0][k]));
      break;
    end

  // port 1 as if port 0 had never drained
  while (u_sensor1.busy) cycles(1000);
  seen = cycle;
  while (received[1] < expected_length[1].size() && cycle - seen < RaceCollectLimit) begin
    u_axil.read(ctx_reg(1, CtxRingWrite), value);
    while (ring_read[1] != longint'(value)) take_packet(1, length);
    u_axil.write(ctx_reg(1, CtxRingRead), 32'(ring_read[1]));
    cycles(500);
  end
  if (received[1] != expected_length[1].size())
    fail($sformatf("context 1: %0d packets read, %0d expected", received[1],
                   expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxPackets), 32'(expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxSegments), 32'(expected_length[1].size()));
  u_axil.expect_value(ctx_reg(1, CtxOverrunBeats), 32'h0);
  u_axil.expect_value(ctx_reg(1, CtxErrors), 32'h0);
  u_axil.expect_value(RegErrlogStatus, 32'h0);
  if (u_mem.protocol_errors != 0)
    fail($sformatf("%0d AXI protocol errors in the memory model", u_mem.protocol_errors));

  $display("figures: %s", test_name);
  $display("  port 0: ring %0d bytes, packets written %0d %0d %0d, dropped %0d %0d %0d, drain %0d cycles (bound %0d)",
           ring_size[0], written[0], written[1], written[2], dropped[0], dropped[1], dropped[2],
           drain_cycles[0], bound);
  $display("  port 1: %0d packets read, equal to the model's", received[1]);
endtask
