// Sensor port driver: plays a file of beats with TUSER

module tb_top_sensor #(
    parameter int unsigned Port = 0
) (
    input  logic        clk_i,
    output logic        tvalid_o,
    input  logic        tready_i,
    output logic [31:0] tdata_o,
    output logic [ 1:0] tuser_o
);

  timeunit 1ns; timeprecision 1ps;

  typedef struct {
    logic [1:0]  tuser;
    logic [31:0] tdata;
  } beat_t;

  beat_t beats[$];

  longint cycle = 0;
  longint unsigned accepted = 0;
  longint first_cycle = -1;
  longint last_cycle = -1;
  bit busy = 1'b0;
  bit abort = 1'b0;

  // the cycles each segment's first and last beats were taken, in segment order
  bit segment_last[$];
  longint segment_start[$];
  longint segment_end[$];

  // beats of each segment of the loaded file
  longint segment_beats[$];
  int unsigned rng = 1;

  initial begin
    tvalid_o = 1'b0;
    tdata_o  = '0;
    tuser_o  = '0;
  end

  always @(posedge clk_i) cycle++;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void seed(int unsigned value);
    rng = (value * 32'h9E37_79B9) ^ (Port + 1);
    if (rng == 0) rng = 1;
  endfunction

  // beats as "tuser tdata" lines, hexadecimal
  function automatic int load(string path);
    int fd;
    beat_t beat;
    beats.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while ($fscanf(fd, "%h %h", beat.tuser, beat.tdata) == 2) beats.push_back(beat);
    $fclose(fd);
    segment_last.delete();
    segment_beats.delete();
    foreach (beats[i]) begin
      segment_last.push_back(i + 1 == beats.size() || beats[i+1].tuser[1]);
      if (i == 0 || beats[i].tuser[1]) segment_beats.push_back(0);
      segment_beats[$]++;
    end
    segment_start.delete();
    segment_end.delete();
    return beats.size();
  endfunction

  // Drive at the falling edge and sample tready there. tready does not depend on
  // tvalid, so the value seen at the falling edge is the one the next rising edge uses.
  task automatic present(beat_t beat);
    tvalid_o = 1'b1;
    tdata_o  = beat.tdata;
    tuser_o  = beat.tuser;
    #10ps;
    while (!tready_i && !abort) begin
      @(negedge clk_i);
      #10ps;
    end
    if (!abort) begin
      accepted++;
      if (first_cycle < 0) first_cycle = cycle;
      if (beat.tuser[1] || segment_start.size() == 0) segment_start.push_back(cycle);
      last_cycle = cycle;
    end
    @(negedge clk_i);
  endtask

  // plays beats [from, to) of the loaded file with a random gap before each beat
  task automatic play(int unsigned gap_pct, int from = 0, int to = -1);
    busy = 1'b1;
    if (to < 0) to = beats.size();
    @(negedge clk_i);
    for (int i = from; i < to && !abort; i++) begin
      while (gap_pct != 0 && next_random() % 100 < gap_pct) begin
        tvalid_o = 1'b0;
        @(negedge clk_i);
      end
      present(beats[i]);
    end
    tvalid_o = 1'b0;
    busy = 1'b0;
  endtask

  // Plays beats [from, to) at a steady rate in 1/65536 beats per cycle, as a
  // sensor with a fixed line period would.
  task automatic pace(int unsigned rate, int from = 0, int to = -1);
    longint credit = 65536;
    busy = 1'b1;
    if (to < 0) to = beats.size();
    @(negedge clk_i);
    for (int i = from; i < to && !abort;) begin
      if (credit >= 65536) begin
        credit -= 65536;
        present(beats[i]);
        if (!abort && segment_last[i]) segment_end.push_back(last_cycle);
        i++;
      end else begin
        tvalid_o = 1'b0;
        @(negedge clk_i);
      end
      credit += rate;
    end
    tvalid_o = 1'b0;
    busy = 1'b0;
  endtask

  // one beat held from now on; returns after the cycle that took it
  task automatic offer(logic [1:0] tuser, logic [31:0] tdata, output int waited);
    waited = 0;
    tvalid_o = 1'b1;
    tdata_o  = tdata;
    tuser_o  = tuser;
    #10ps;
    while (!tready_i) begin
      @(negedge clk_i);
      #10ps;
      waited++;
    end
    @(negedge clk_i);
    tvalid_o = 1'b0;
  endtask

  function automatic void stop();
    abort = 1'b1;
    tvalid_o = 1'b0;
  endfunction

  function automatic void restart();
    abort = 1'b0;
    accepted = 0;
    first_cycle = -1;
    last_cycle = -1;
  endfunction

endmodule
