// Seeded random runs, included in tb_top: ports left idle, memory stalls, late
// ring reads, pauses and context resets, and the error log and counters of every
// port against the model's

localparam int unsigned EventReset = 2;
localparam int unsigned ActionCommit = 3;
localparam int unsigned ActionShadow = 4;
localparam logic [3:0] ErrCodedAreaFull = 4'd8;
localparam logic [15:0] CtxErrors = 16'h64;
localparam logic [15:0] CtxBudget = 16'h34;

int logged[Ports][string];
int expected_log[Ports][string];
int area_full_entries[Ports] = '{default: 0};

function automatic bit random_run();
  return settings.exists("random");
endfunction

function automatic bit port_active(int ctx);
  string key = $sformatf("active_%0d", ctx);
  return !settings.exists(key) || settings[key] != 0;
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
  area_full_entries[ctx] = 0;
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
  if (ctx >= Ports) return;
  // the detail of a CODED_AREA_FULL entry is not specified
  if (data0[31:28] == ErrCodedAreaFull) begin
    area_full_entries[ctx]++;
    key = entry_key(int'(data0[31:28]), int'(data0[23:0]), 64'hFFFF_FFFF);
  end else key = entry_key(int'(data0[31:28]), int'(data0[23:0]), longint'(data1));
  if (logged[ctx].exists(key)) logged[ctx][key]++;
  else logged[ctx][key] = 1;
endfunction

task automatic sensor_play(int ctx, int unsigned gap, int from, int to);
  case (ctx)
    0: u_sensor0.play(gap, from, to);
    1: u_sensor1.play(gap, from, to);
    2: u_sensor2.play(gap, from, to);
    default: u_sensor3.play(gap, from, to);
  endcase
endtask

task automatic random_send(int ctx, int from, int to);
  int unsigned gap = int'(port_setting("gap", ctx));
  if (gap != 0) sensor_play(ctx, gap, from, to);
  else sensor_pace(ctx, int'(port_setting("rate", ctx)), from, to);
endtask

// The stream, stopped at each action's beat: a pause past the line timeout, a
// RESET, the shadow writes of a new set, or its COMMIT before the segment's first beat.
task automatic random_play_port(int ctx);
  int fd;
  int beat, action, index;
  int from = 0;
  string path = $sformatf("%s/%s/actions_%0d.txt", dir, test_name, ctx);
  fd = $fopen(path, "r");
  if (fd == 0) fail($sformatf("cannot open %s", path));
  while (fd != 0 && $fscanf(fd, "%h %h %h", beat, action, index) == 3) begin
    random_send(ctx, from, beat);
    from = beat;
    case (action)
      EventReset: reset_context(ctx);
      ActionCommit:
      apply_registers($sformatf("%s/%s/commit_%0d.txt", dir, test_name, ctx));
      ActionShadow:
      apply_registers($sformatf("%s/%s/shadow_%0d_%0d.txt", dir, test_name, ctx, index));
      default: begin
        $display("port %0d: sensor paused at cycle %0d after %0d beats", ctx, cycle, beat);
        cycles(int'(port_setting("pause_cycles", ctx)));
      end
    endcase
  end
  if (fd != 0) $fclose(fd);
  random_send(ctx, from, -1);
  player_done[ctx] = 1'b1;
endtask

// Every entry the model expects, exactly once, and no other; CODED_AREA_FULL
// entries only for segments the model finds truncated, in any number.
task automatic check_random_port(int ctx);
  logic [31:0] value;
  int entries = int'(port_setting("entries", ctx));
  int overrun_seen = 0;
  int total = 0;
  int fd;
  foreach (expected_log[ctx][key]) begin
    int seen = logged[ctx].exists(key) ? logged[ctx][key] : 0;
    int code, number;
    longint detail;
    bit any = key.substr(0, 1) == "8 ";
    string times = "once";
    void'($sscanf(key, "%h %h %h", code, number, detail));
    // a segment a stalled port dropped whole raises no entry of its own
    if (may_overrun[ctx] && !numbers_read[ctx].exists(number)) continue;
    if (any) times = "at least once";
    if (any ? seen == 0 : seen != expected_log[ctx][key])
      fail($sformatf("context %0d: error log entry %s seen %0d times, expected %s", ctx,
                     entry_text(key), seen, times));
  end
  foreach (logged[ctx][key]) total += logged[ctx][key];
  foreach (logged[ctx][key])
    if (may_overrun[ctx] && key.substr(0, 1) == "1 ") overrun_seen += logged[ctx][key];
    else if (!expected_log[ctx].exists(key))
      fail($sformatf("context %0d: error log entry %s (%0d times) not expected", ctx,
                     entry_text(key), logged[ctx][key]));

  // OVERRUN entries of a stalled port, for check_packets.py
  if (may_overrun[ctx]) begin
    fd = $fopen($sformatf("%s/overrun_ctx%0d.txt", dir, ctx), "w");
    if (fd == 0) fail($sformatf("cannot write %s/overrun_ctx%0d.txt", dir, ctx));
    foreach (logged[ctx][key])
      if (fd != 0 && key.substr(0, 1) == "1 ")
        for (int i = 0; i < logged[ctx][key]; i++) $fwrite(fd, "%s\n", key);
    if (fd != 0) $fclose(fd);
  end

  // a line cut by an overrun close may count as short
  u_axil.read(ctx_reg(ctx, CtxShortLines), value);
  if (value < 32'(port_setting("short_lines", ctx)) ||
      value > 32'(port_setting("short_lines_max", ctx) + overrun_seen))
    fail($sformatf("context %0d: SHORT_LINES %0d, expected %0d to %0d", ctx, value,
                   port_setting("short_lines", ctx), port_setting("short_lines_max", ctx)));
  u_axil.expect_value(ctx_reg(ctx, CtxDropouts), 32'(port_setting("dropouts", ctx)));
  u_axil.expect_value(ctx_reg(ctx, CtxErrors), 32'(total));
  u_axil.read(ctx_reg(ctx, CtxStatus), value);
  if (value[1:0] != 2'd1 || value[2])
    fail($sformatf("context %0d: STATUS %h at the end, expected running", ctx, value));
  // the context's error bit is set by its entries, and nothing here clears it
  u_axil.read(RegIrqPending, value);
  if (value[8+ctx] != (total != 0))
    fail($sformatf("context %0d: IRQ_PENDING %h after %0d error log entries of the context", ctx,
                   value, total));
  $display("  port %0d: %0d error log entries (%0d from the model, %0d OVERRUN), SHORT_LINES and DROPOUTS as expected",
           ctx, total, entries + area_full_entries[ctx], overrun_seen);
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
