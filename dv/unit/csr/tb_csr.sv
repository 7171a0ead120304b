// Unit testbench of ith_csr: AXI4-Lite driver, scheduler stand-in and models

`timescale 1ns / 1ps

module tb_csr;

  import ith_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned NumErrSrc = 4;
  localparam int unsigned WatchdogCycles = 500_000;
  localparam int unsigned LogDepth = 32;
  localparam int unsigned DrainCycles = 24;
  localparam bit Archive = 1'b0;

  `include "tb_csr_regs.svh"

  // kinds in regs.txt
  localparam int KindRo = 0;
  localparam int KindRw = 1;
  localparam int KindW1c = 2;
  localparam int KindWo = 3;
  localparam int KindCtrl = 4;
  localparam int KindBudget = 5;
  localparam int KindPop = 6;
  localparam int KindNone = 7;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT, without job queues
  `include "tb_csr_dut.svh"

  assign queue_status = '0;
  assign queue_done = '0;
  assign job_start_valid = 1'b0;
  assign job_start = '0;

  tb_csr_archive u_archive ();

  // ---------------------------------------------------------------------------
  // Failure, watchdog
  // ---------------------------------------------------------------------------

  string test_name = "setup";
  longint unsigned cycle = 0;

  `include "tb_csr_bench.svh"

  // ---------------------------------------------------------------------------
  // Handshake sampling; inputs change at the falling edge only
  // ---------------------------------------------------------------------------

  logic aw_hs, w_hs, b_hs, ar_hs, r_hs;
  logic [1:0] b_resp_s, r_resp_s;
  logic [31:0] r_data_s;
  logic [NumErrSrc-1:0] err_hs;

  always_ff @(posedge clk) begin
    aw_hs <= awvalid && awready;
    w_hs <= wvalid && wready;
    b_hs <= bvalid && bready;
    ar_hs <= arvalid && arready;
    r_hs <= rvalid && rready;
    b_resp_s <= bresp;
    r_resp_s <= rresp;
    r_data_s <= rdata;
    err_hs <= err_valid & err_ready;
  end

  int unsigned max_delay = 3;
  int writes_in_flight = 0;
  int unsigned ready_pct = 70;
  bit hold_ready_low = 0;

  always @(negedge clk) begin
    bready <= !hold_ready_low && ($urandom_range(99) < ready_pct);
    rready <= !hold_ready_low && ($urandom_range(99) < ready_pct);
  end

  function automatic int unsigned pick_delay();
    return (max_delay == 0) ? 0 : $urandom_range(max_delay);
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  int n_regs;
  logic [15:0] reg_addr[$];
  logic [31:0] reg_reset[int];
  logic [31:0] reg_mask[int];
  int reg_kind[int];
  string reg_name[int];
  logic [31:0] model[int];

  function automatic logic [31:0] strb_bits(input logic [3:0] strb);
    for (int b = 0; b < 4; b++) strb_bits[8*b+:8] = {8{strb[b]}};
  endfunction

  // expected response and model update of a write
  function automatic logic [1:0] model_write(input logic [15:0] addr, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [31:0] bits, merged;
    int a = int'(addr & 16'hFFFC);
    model_write = AxiRespOkay;
    if (!reg_kind.exists(a)) return model_write;
    bits   = strb_bits(strb);
    merged = (model[a] & ~(bits & reg_mask[a])) | (data & bits & reg_mask[a]);
    case (reg_kind[a])
      KindRw, KindCtrl: model[a] = merged;
      KindBudget: begin
        if (merged < 32'd8) model_write = AxiRespSlvErr;
        else model[a] = merged;
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver
  // ---------------------------------------------------------------------------

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    writes_in_flight++;
    fork
      begin
        cycles(pick_delay());
        awaddr  = addr;
        awvalid = 1'b1;
        do @(negedge clk); while (!aw_hs);
        awvalid = 1'b0;
        awaddr  = 'x;
      end
      begin
        cycles(pick_delay());
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        do @(negedge clk); while (!w_hs);
        wvalid = 1'b0;
        wdata  = 'x;
      end
    join
    do @(negedge clk); while (!b_hs);
    resp = b_resp_s;
    writes_in_flight--;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    cycles(pick_delay());
    araddr  = addr;
    arvalid = 1'b1;
    do @(negedge clk); while (!ar_hs);
    arvalid = 1'b0;
    araddr  = 'x;
    do @(negedge clk); while (!r_hs);
    data = r_data_s;
    resp = r_resp_s;
  endtask

  // write with the model's expected response, model updated
  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [1:0] resp, expected;
    expected = model_write(addr, data, strb);
    axil_write(addr, data, strb, resp);
    if (resp !== expected) begin
      fail($sformatf(
           "write %h <= %h strb %b: expected resp %0d seen %0d", addr, data, strb, expected, resp));
    end
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== AxiRespOkay) fail($sformatf("read %h: resp %0d", addr, resp));
  endtask

  task automatic expect_rd(input logic [15:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("read %h %s: expected %h seen %h (mask %h)", addr, what, expected, data, mask
           ));
    end
  endtask

  task automatic expect_model(input logic [15:0] addr);
    expect_rd(addr, model[int'(addr)], '1, reg_name[int'(addr)]);
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler stand-in
  // ---------------------------------------------------------------------------

  bit sched_auto = 1;
  ctx_state_e sched_state[NumCtx];
  int drain_left[NumCtx];
  bit drain_by_reset[NumCtx];
  int reset_req_pulses[NumCtx];
  int resume_pulses[NumCtx];

  `include "tb_csr_sched.svh"

  always @(negedge clk) begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_drain_done[i] = 1'b0;
      if (ctx_reset_req[i]) reset_req_pulses[i]++;
      if (ctx_resume[i]) resume_pulses[i]++;
      if (!rst_n) begin
        sched_state[i] = CTX_DISABLED;
        ctx_epoch[i]   = '0;
      end else if (sched_auto) begin
        if (sched_state[i] != CTX_HALTED) begin
          sched_state[i] = sched_next(i, sched_state[i]);
        end else if (!ctx_enable[i]) begin
          sched_state[i] = CTX_DRAINING;
          drain_left[i] = DrainCycles;
          drain_by_reset[i] = 1'b0;
        end else if (ctx_resume[i] && ctx_cfg_ok[i]) begin
          sched_state[i] = CTX_RUNNING;
        end
      end
      if (sched_auto) ctx_state[i] = sched_state[i];
    end
  end

  task automatic wait_enable(input int ctx, input bit level, input int bound = 200);
    int n = 0;
    while (ctx_enable[ctx] !== level) begin
      @(negedge clk);
      if (++n > bound) fail($sformatf("ctx_enable_o[%0d] never became %0b", ctx, level));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Events: error sources, packets, ingest counters
  // ---------------------------------------------------------------------------

  err_evt_t log_model[$];
  bit overflow_model;
  int errors_model[NumCtx];
  int segments_model[NumCtx], overruns_model[NumCtx], shorts_model[NumCtx];
  int dropouts_model[NumCtx], packets_model[NumCtx];
  logic [31:0] last_bytes_model[NumCtx];
  logic [NumCtx-1:0] pkt_pend_model, err_pend_model;
  int err_accepted  [NumErrSrc];
  bit bg_errors = 0;
  bit bg_events = 0;
  bit bg_active = 0;
  int err_pct = 5;

  function automatic void log_push(input err_evt_t e);
    if (log_model.size() < LogDepth) log_model.push_back(e);
    else overflow_model = 1'b1;
    if (32'(e.ctx) < NumCtx) begin
      errors_model[e.ctx]++;
      err_pend_model[e.ctx] = 1'b1;
    end
  endfunction

  function automatic err_evt_t random_err();
    err_evt_t e;
    e.code = err_code_e'($urandom_range(9, 1));
    e.ctx = CtxW'($urandom_range(NumCtx - 1));
    e.seg_num = 24'($urandom);
    e.detail = $urandom;
    return e;
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < NumErrSrc; s++) begin
      if (err_valid[s] && err_hs[s]) begin
        log_push(err[s]);
        err_accepted[s]++;
        err_valid[s] = 1'b0;
      end
      if (bg_errors && !err_valid[s] && ($urandom_range(99) < err_pct)) begin
        err[s] = random_err();
        err_valid[s] = 1'b1;
      end
    end
  end

  task automatic push_error(input int src, input err_evt_t e);
    int count_at_start = err_accepted[src];
    err[src] = e;
    err_valid[src] = 1'b1;
    while (err_accepted[src] == count_at_start) @(negedge clk);
  endtask

  task automatic send_packet(input int ctx, input logic [31:0] bytes);
    packet_valid = 1'b1;
    packet.ctx   = CtxW'(ctx);
    packet.slot  = '0;
    packet.bytes = bytes;
    packet.stub  = 1'b0;
    packets_model[ctx]++;
    last_bytes_model[ctx] = bytes;
    pkt_pend_model[ctx]   = 1'b1;
    @(negedge clk);
    packet_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (bg_events) begin
      bg_active = 1;
      for (int i = 0; i < NumCtx; i++) begin
        ingest_evt[i] = ingest_evt_t'(5'($urandom_range(15) & $urandom_range(15)));
        if (ingest_evt[i].segment) segments_model[i]++;
        if (ingest_evt[i].overrun_beat) overruns_model[i]++;
        if (ingest_evt[i].short_line) shorts_model[i]++;
        if (ingest_evt[i].dropout) dropouts_model[i]++;
      end
      packet_valid = ($urandom_range(99) < 10);
      if (packet_valid) begin
        int c = $urandom_range(NumCtx - 1);
        packet.ctx   = CtxW'(c);
        packet.slot  = 1'($urandom);
        packet.bytes = $urandom;
        packet.stub  = 1'($urandom);
        packets_model[c]++;
        last_bytes_model[c] = packet.bytes;
        pkt_pend_model[c]   = 1'b1;
      end
    end else if (bg_active) begin
      ingest_evt = '0;
      packet_valid = 1'b0;
      bg_active = 0;
    end
  end

  task automatic stop_background();
    bg_events = 0;
    bg_errors = 0;
    while (bg_active) @(negedge clk);
    while (err_valid != '0) @(negedge clk);
    cycles(4);
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  segcfg_t segcfg_prev[NumCtx];
  int segcfg_changes[NumCtx];

  always @(negedge clk) begin
    for (int i = 0; i < NumCtx; i++) begin
      if (segcfg[i] !== segcfg_prev[i]) segcfg_changes[i]++;
      segcfg_prev[i] = segcfg[i];
    end
  end

  // error sources: one accepted per cycle, only when valid, none waits past a round
  int err_wait[NumErrSrc];

  always @(posedge clk) begin
    if (rst_n) begin
      if ((err_ready & ~err_valid) != '0)
        fail($sformatf("err_ready_o %b without valid", err_ready));
      if (err_valid != '0 && !$onehot(err_ready)) begin
        fail($sformatf("err_valid_i %b accepted as %b", err_valid, err_ready));
      end
      for (int s = 0; s < NumErrSrc; s++) begin
        err_wait[s] = (err_valid[s] && !err_ready[s]) ? err_wait[s] + 1 : 0;
        if (err_wait[s] > NumErrSrc) fail($sformatf("error source %0d starved", s));
      end
    end
  end

  // the ring pointer outputs always follow RING_READ
  always @(negedge clk) begin
    if (rst_n && test_name != "reset" && writes_in_flight == 0) begin
      for (int i = 0; i < NumCtx; i++) begin
        if (ring_read[i] !== model[int'(caddr(i, CtxRingRead))]) begin
          fail($sformatf(
               "ring_read_o[%0d] expected %h seen %h",
               i,
               model[int'(caddr(
                   i, CtxRingRead
               ))],
               ring_read[i]
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks shared by tests
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] pending_model();
    logic [31:0] p = '0;
    p[NumCtx-1:0] = pkt_pend_model;
    p[8+:NumCtx] = err_pend_model;
    p[16] = (log_model.size() != 0);
    p[17] = overflow_model;
    return p;
  endfunction

  task automatic check_irq();
    logic [31:0] pend;
    cycles(3);
    pend = pending_model();
    expect_rd(RegIrqPending, pend, '1, "IRQ_PENDING");
    if (irq !== |(pend & model[int'(RegIrqEnable)])) begin
      fail($sformatf(
           "irq_o expected %0b seen %0b (pending %h enable %h)",
           |(pend & model[int'(RegIrqEnable)]),
           irq,
           pend,
           model[int'(RegIrqEnable)]
           ));
    end
  endtask

  task automatic check_log_status();
    expect_rd(RegErrlogStatus, {23'b0, overflow_model, 2'b0, 6'(log_model.size())}, '1,
              "ERRLOG_STATUS");
  endtask

  task automatic pop_check();
    err_evt_t e = '0;
    if (log_model.size() != 0) e = log_model.pop_front();
    expect_rd(RegErrlogData0, {e.code, 1'b0, e.ctx, e.seg_num}, '1, "ERRLOG_DATA0");
    expect_rd(RegErrlogData1, e.detail, '1, "ERRLOG_DATA1");
  endtask

  task automatic check_counters();
    for (int i = 0; i < NumCtx; i++) begin
      expect_rd(caddr(i, CtxSegments), segments_model[i], '1, "SEGMENTS");
      expect_rd(caddr(i, CtxOverrunBeats), overruns_model[i], '1, "OVERRUN_BEATS");
      expect_rd(caddr(i, CtxShortLines), shorts_model[i], '1, "SHORT_LINES");
      expect_rd(caddr(i, CtxDropouts), dropouts_model[i], '1, "DROPOUTS");
      expect_rd(caddr(i, CtxPackets), packets_model[i], '1, "PACKETS");
      expect_rd(caddr(i, CtxErrors), errors_model[i], '1, "ERRORS");
      expect_rd(caddr(i, CtxLastBytes), last_bytes_model[i], '1, "LAST_BYTES");
    end
  endtask

  function automatic segcfg_t shadow_set(input int ctx);
    segcfg_t s;
    logic [31:0] mode = model[int'(caddr(ctx, CtxSegMode))];
    s.filter = filter_e'(mode[0]);
    s.lossless = mode[1];
    s.layers_m1 = mode[3:2];
    s.roi_en = mode[4];
    s.budget = model[int'(caddr(ctx, CtxBudget))];
    s.bin_cap = model[int'(caddr(ctx, CtxBinCap))][11:0];
    s.roi_gc0 = model[int'(caddr(ctx, CtxRoiCols))][7:0];
    s.roi_gc1 = model[int'(caddr(ctx, CtxRoiCols))][15:8];
    s.roi_gr0 = model[int'(caddr(ctx, CtxRoiRows))][2:0];
    s.roi_gr1 = model[int'(caddr(ctx, CtxRoiRows))][10:8];
    s.sat_level = model[int'(caddr(ctx, CtxSatLevel))][15:0];
    s.stuck_band = model[int'(caddr(ctx, CtxStuckBand))][7:0];
    return s;
  endfunction

  function automatic geom_t geom_of(input logic [31:0] word);
    geom_t g;
    g.w8_m1 = word[7:0];
    g.nb_m1 = word[15:8];
    g.ls = word[18:16];
    g.lxy = word[21:20];
    g.order = order_e'(word[24]);
    g.prog = prog_e'(word[25]);
    return g;
  endfunction

  function automatic region_t region_of(input int ctx);
    region_t r;
    r.work_base = {
      model[int'(caddr(ctx, CtxWorkBaseHi))][7:0],
      model[int'(caddr(ctx, CtxWorkBaseLo))][31:12],
      12'h0
    };
    r.work_size = model[int'(caddr(ctx, CtxWorkSize))];
    r.ring_base = {
      model[int'(caddr(ctx, CtxRingBaseHi))][7:0],
      model[int'(caddr(ctx, CtxRingBaseLo))][31:8],
      8'h0
    };
    r.ring_size = model[int'(caddr(ctx, CtxRingSize))];
    return r;
  endfunction

  task automatic shadow_random(input int ctx);
    wr(caddr(ctx, CtxSegMode), $urandom);
    wr(caddr(ctx, CtxBudget), $urandom_range(32'h7FFF_FFFF, 8));
    wr(caddr(ctx, CtxBinCap), $urandom);
    wr(caddr(ctx, CtxRoiCols), $urandom);
    wr(caddr(ctx, CtxRoiRows), $urandom);
    wr(caddr(ctx, CtxSatLevel), $urandom);
    wr(caddr(ctx, CtxStuckBand), $urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  string dir;
  int seed;

  task automatic load_regs();
    int fd, n;
    logic [31:0] addr, reset, mask;
    int kind;
    string name;
    fd = $fopen({dir, "/regs.txt"}, "r");
    if (fd == 0) fail("cannot open regs.txt");
    void'($fscanf(fd, "%d", n_regs));
    for (int k = 0; k < n_regs; k++) begin
      n = $fscanf(fd, "%h %h %h %d %s", addr, reset, mask, kind, name);
      if (n != 5) fail("bad line in regs.txt");
      reg_addr.push_back(addr[15:0]);
      reg_reset[int'(addr)] = reset;
      reg_mask[int'(addr)]  = mask;
      reg_kind[int'(addr)]  = kind;
      reg_name[int'(addr)]  = name;
    end
    $fclose(fd);
  endtask

  function automatic void model_reset();
    foreach (reg_addr[k]) model[int'(reg_addr[k])] = reg_reset[int'(reg_addr[k])];
    log_model.delete();
    overflow_model = 0;
    pkt_pend_model = '0;
    err_pend_model = '0;
    for (int i = 0; i < NumCtx; i++) begin
      errors_model[i] = 0;
      segments_model[i] = 0;
      overruns_model[i] = 0;
      shorts_model[i] = 0;
      dropouts_model[i] = 0;
      packets_model[i] = 0;
      last_bytes_model[i] = '0;
    end
  endfunction

  // every register: reset value, then its access type
  task automatic test_reset_values();
    test_name = "reset_values";
    foreach (reg_addr[k]) begin
      expect_rd(reg_addr[k], reg_reset[int'(reg_addr[k])], '1, $sformatf(
                "%s reset", reg_name[int'(reg_addr[k])]));
    end
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    test_name = "access_types";
    foreach (reg_addr[k]) begin
      int a = int'(reg_addr[k]);
      unique case (reg_kind[a])
        KindRo, KindW1c, KindWo, KindPop, KindNone: begin
          wr(reg_addr[k], '1);
          expect_model(reg_addr[k]);
          wr(reg_addr[k], '0);
          expect_model(reg_addr[k]);
        end
        KindRw: begin
          wr(reg_addr[k], '1);
          expect_model(reg_addr[k]);
          for (int r = 0; r < 3; r++) begin
            wr(reg_addr[k], $urandom, 4'($urandom_range(15)));
            expect_model(reg_addr[k]);
          end
          wr(reg_addr[k], '0);
          expect_model(reg_addr[k]);
          wr(reg_addr[k], reg_reset[a]);
          expect_model(reg_addr[k]);
        end
        KindBudget: begin
          wr(reg_addr[k], '1);
          expect_model(reg_addr[k]);
          wr(reg_addr[k], 32'd7);
          expect_model(reg_addr[k]);
          wr(reg_addr[k], 32'd8);
          expect_model(reg_addr[k]);
          wr(reg_addr[k], 32'd0);
          expect_model(reg_addr[k]);
          wr(reg_addr[k], 32'h100);
          wr(reg_addr[k], 32'h03, 4'b0001);  // 0x103, accepted
          expect_model(reg_addr[k]);
          wr(reg_addr[k], 32'h0, 4'b0010);  // 0x003, refused
          expect_model(reg_addr[k]);
          wr(reg_addr[k], 32'h0000_0000, 4'b0000);  // no strobe, 0x103 stays
          expect_model(reg_addr[k]);
        end
        KindCtrl: begin
          // RESET of a disabled context is ignored, RESUME always pulses
          int reset_count, resume_count;
          reset_count  = reset_req_pulses[(a>>8)-1];
          resume_count = resume_pulses[(a>>8)-1];
          wr(reg_addr[k], 32'hFFFF_FFFE);
          expect_model(reg_addr[k]);
          cycles(2);
          if (reset_req_pulses[(a>>8)-1] != reset_count ||
              resume_pulses[(a>>8)-1] != resume_count + 1) begin
            fail($sformatf(
                 "%s: reset pulses %0d resume pulses %0d after RESET|RESUME write",
                 reg_name[a],
                 reset_req_pulses[(a>>8)-1] - reset_count,
                 resume_pulses[(a>>8)-1] - resume_count
                 ));
          end
        end
        default: fail("unknown register kind");
      endcase
    end
    if (line_timeout !== model[int'(RegLineTimeout)]) fail("line_timeout_o after RW test");
    wr(RegCtrl, 32'h0000_2401);
    cycles(1);
    if (share_lending !== 1'b1) fail("share_lending_o not set by CTRL[0]");
    if (lane_enable !== 8'h24) fail("lane_enable_o not following CTRL[15:8]");
    wr(RegLineTimeout, 32'h1234_5678);
    cycles(1);
    if (line_timeout !== 32'h1234_5678) fail("line_timeout_o not following LINE_TIMEOUT");
    wr(RegCtrl, 32'h0000_FF00);
    wr(RegLineTimeout, 32'h0010_0000);
    cycles(1);
    if (share_lending !== 1'b0 || lane_enable !== 8'hFF || line_timeout !== 32'h0010_0000)
      fail("global outputs restore");
    rd(RegId, value);
  endtask

  // configuration check and layout against the independent model in gen.py
  task automatic test_layout();
    int fd, n_cases;
    logic [31:0] v[15];
    test_name = "layout";
    fd = $fopen({dir, "/layout.txt"}, "r");
    if (fd == 0) fail("cannot open layout.txt");
    void'($fscanf(fd, "%d", n_cases));
    for (int c = 0; c < n_cases; c++) begin
      int ctx = c % NumCtx;
      logic [31:0] geometry, wt, work, ring, needed, err_mask;
      bit geom_ok;
      layout_t exp_layout;
      for (int k = 0; k < 15; k++) void'($fscanf(fd, "%h", v[k]));
      {geometry, wt, work, ring} = {v[0], v[1], v[2], v[3]};
      exp_layout.segbuf_slot = v[4];
      exp_layout.coef_slot = v[5];
      exp_layout.coded_slot = v[6];
      exp_layout.rdtab_slot = v[7];
      exp_layout.segbuf_base = v[8];
      exp_layout.coef_base = v[9];
      exp_layout.coded_base = v[10];
      exp_layout.rdtab_base = v[11];
      exp_layout.needed = v[12];
      needed = v[12];
      geom_ok = v[13][0];
      err_mask = v[14];

      wr(caddr(ctx, CtxGeometry), geometry);
      wr(caddr(ctx, CtxWeight), wt);
      wr(caddr(ctx, CtxWorkBaseLo), $urandom);
      wr(caddr(ctx, CtxWorkBaseHi), $urandom);
      wr(caddr(ctx, CtxWorkSize), work);
      wr(caddr(ctx, CtxRingBaseLo), $urandom);
      wr(caddr(ctx, CtxRingBaseHi), $urandom);
      wr(caddr(ctx, CtxRingSize), ring);
      shadow_random(ctx);
      wr(caddr(ctx, CtxCtrl), 32'h1);
      wait_enable(ctx, 1'b1);

      if (ctx_cfg_ok[ctx] !== (err_mask == 0)) begin
        fail($sformatf(
             "case %0d geometry %h weight %h work %h ring %h: cfg_ok expected %0b",
             c,
             geometry,
             wt,
             work,
             ring,
             err_mask == 0
             ));
      end
      if (geom[ctx] !== geom_of(geometry)) fail($sformatf("case %0d: geom_o %h", c, geom[ctx]));
      if (weight[ctx] !== wt[7:0]) fail($sformatf("case %0d: weight_o %h", c, weight[ctx]));
      if (region[ctx] !== region_of(ctx)) fail($sformatf("case %0d: region_o %h", c, region[ctx]));
      if (segcfg[ctx] !== shadow_set(ctx)) fail($sformatf("case %0d: enable did not commit", c));
      if (geom_ok && layout[ctx] !== exp_layout) begin
        fail(
            $sformatf(
            "case %0d geometry %h: layout expected %h seen %h", c, geometry, exp_layout, layout[ctx]
            ));
      end
      if (geom_ok) expect_rd(caddr(ctx, CtxWorkNeeded), needed, '1, "WORK_NEEDED");
      expect_rd(caddr(ctx, CtxStatus), {29'b0, err_mask != 0, 2'b0}, 32'h4, "STATUS[2]");
      if (err_mask != 0) begin
        err_evt_t e;
        e.code = ERR_CONFIG_INVALID;
        e.ctx = CtxW'(ctx);
        e.seg_num = '0;
        e.detail = err_mask;
        log_push(e);
        wait_state(ctx, CTX_HALTED);
        check_log_status();
        pop_check();
        expect_rd(caddr(ctx, CtxErrors), errors_model[ctx], '1, "ERRORS");
      end
      wr(caddr(ctx, CtxCtrl), 32'h0);
      wait_enable(ctx, 1'b0);
      wait_state(ctx, CTX_DISABLED);
    end
    $fclose(fd);
    check_irq();
    wr(RegIrqPending, '1);
    err_pend_model = '0;
    pkt_pend_model = '0;
    overflow_model = 0;
    check_irq();
  endtask

  // geometry group latched at enable, applied only at the next enable
  task automatic test_latching();
    logic [31:0] g1, g2;
    geom_t g_before;
    region_t r_before;
    layout_t l_before;
    logic [7:0] w_before;
    int ctx = 1;
    test_name = "latching";
    g1 = 32'h0021_0F1F;  // W = 256, NB = 16, Ls = 1, Lxy = 2
    g2 = 32'h0202_0307;  // W = 64, NB = 4, Ls = 2, Lxy = 0, quality order
    wr(caddr(ctx, CtxGeometry), g1);
    wr(caddr(ctx, CtxWeight), 32'd4);
    wr(caddr(ctx, CtxWorkBaseLo), 32'h1000_0000);
    wr(caddr(ctx, CtxWorkBaseHi), 32'h1);
    wr(caddr(ctx, CtxWorkSize), 32'hFFFF_F000);
    wr(caddr(ctx, CtxRingBaseLo), 32'h2000_0000);
    wr(caddr(ctx, CtxRingBaseHi), 32'h2);
    wr(caddr(ctx, CtxRingSize), 32'h0001_0000);
    wr(caddr(ctx, CtxCtrl), 32'h1);
    wait_enable(ctx, 1'b1);
    wait_state(ctx, CTX_RUNNING);
    if (geom[ctx] !== geom_of(g1) || region[ctx] !== region_of(ctx)) fail("first enable");
    g_before = geom[ctx];
    r_before = region[ctx];
    l_before = layout[ctx];
    w_before = weight[ctx];

    // writes while running are kept but not applied
    wr(caddr(ctx, CtxGeometry), g2);
    wr(caddr(ctx, CtxWeight), 32'd9);
    wr(caddr(ctx, CtxWorkBaseLo), 32'h3000_0000);
    wr(caddr(ctx, CtxWorkSize), 32'h8000_0000);
    wr(caddr(ctx, CtxRingBaseLo), 32'h4000_0000);
    wr(caddr(ctx, CtxRingSize), 32'h0002_0000);
    expect_model(caddr(ctx, CtxGeometry));
    expect_model(caddr(ctx, CtxWeight));
    cycles(30);
    if (geom[ctx] !== g_before || region[ctx] !== r_before || layout[ctx] !== l_before ||
        weight[ctx] !== w_before) begin
      fail("latched copies changed while the context was enabled");
    end

    // ENABLE 0 then 1 while draining: no enable before the context is disabled
    wr(caddr(ctx, CtxCtrl), 32'h0);
    wait_enable(ctx, 1'b0);
    if (ctx_state[ctx] != CTX_DRAINING) wait_state(ctx, CTX_DRAINING);
    wr(caddr(ctx, CtxCtrl), 32'h1);
    while (ctx_state[ctx] == CTX_DRAINING) begin
      if (ctx_enable[ctx]) fail("ctx_enable_o raised while the context was draining");
      if (geom[ctx] !== g_before) fail("geometry latched while the context was draining");
      @(negedge clk);
    end
    wait_enable(ctx, 1'b1);
    if (geom[ctx] !== geom_of(g2) || weight[ctx] !== 8'd9 || region[ctx] !== region_of(ctx)) begin
      fail("re-enable did not latch the new geometry group");
    end
    if (layout[ctx] === l_before) fail("layout not recomputed at re-enable");
    wr(caddr(ctx, CtxCtrl), 32'h0);
    wait_state(ctx, CTX_DISABLED);
  endtask

  // COMMIT copies the whole shadow set in one cycle; segment starts see old or new
  // the open event of a segment that latched the committed set, one clock
  task automatic latch_set(input int ctx);
    @(negedge clk);
    ingest_evt[ctx].cfg_latch = 1'b1;
    @(negedge clk);
    ingest_evt[ctx].cfg_latch = 1'b0;
  endtask

  task automatic test_commit();
    segcfg_t old_set, new_set;
    int ctx = 2;
    int changes;
    bit probing;
    test_name = "commit";
    wr(caddr(ctx, CtxGeometry), 32'h0000_0707);
    wr(caddr(ctx, CtxWeight), 32'd1);
    wr(caddr(ctx, CtxWorkSize), 32'hFFFF_F000);
    wr(caddr(ctx, CtxRingSize), 32'h0000_1000);
    shadow_random(ctx);
    wr(caddr(ctx, CtxCtrl), 32'h1);
    wait_enable(ctx, 1'b1);
    old_set = shadow_set(ctx);
    if (segcfg[ctx] !== old_set) fail("enable did not commit the shadow set");
    expect_rd(caddr(ctx, CtxStatus), 32'h100, 32'h100, "STATUS[8] after the enable");
    latch_set(ctx);
    expect_rd(caddr(ctx, CtxStatus), 32'h0, 32'h100, "STATUS[8] after the first segment");

    for (int round = 0; round < 4; round++) begin
      changes = segcfg_changes[ctx];
      shadow_random(ctx);
      new_set = shadow_set(ctx);
      if (segcfg[ctx] !== old_set || segcfg_changes[ctx] != changes) begin
        fail("a shadow write changed segcfg_o before COMMIT");
      end
      expect_rd(caddr(ctx, CtxStatus), 32'h0, 32'h100, "STATUS[8] after shadow writes");
      wr(caddr(ctx, CtxCommit), 32'h0);
      cycles(3);
      if (segcfg[ctx] !== old_set) fail("COMMIT written with 0 committed");
      probing = 1;
      fork
        begin
          wr(caddr(ctx, CtxCommit), 32'h1);
          cycles(1);
          probing = 0;
        end
        begin
          // segment probe: every cycle is a possible first beat
          while (probing) begin
            if (segcfg[ctx] !== old_set && segcfg[ctx] !== new_set) begin
              fail($sformatf("segment would latch a mixed set %h", segcfg[ctx]));
            end
            @(negedge clk);
          end
        end
      join
      if (segcfg[ctx] !== new_set) fail("COMMIT did not copy the shadow set");
      if (segcfg_changes[ctx] != changes + 1) begin
        fail($sformatf("segcfg_o changed %0d times for one COMMIT", segcfg_changes[ctx] - changes));
      end
      expect_rd(caddr(ctx, CtxStatus), 32'h100, 32'h100, "STATUS[8] after COMMIT");

      // The port latches the committed set two clocks after the COMMIT, and
      // its open event reaches csr a clock later. An open event up to two
      // clocks after the COMMIT is of a segment that latched the set before.
      fork
        wr(caddr(ctx, CtxCommit), 32'h1);
        begin
          do @(negedge clk); while (!dut.commit[ctx]);
          repeat (round) @(negedge clk);
          ingest_evt[ctx].cfg_latch = 1'b1;
          @(negedge clk);
          ingest_evt[ctx].cfg_latch = 1'b0;
        end
      join
      expect_rd(caddr(ctx, CtxStatus), (round < 3) ? 32'h100 : 32'h0, 32'h100,
                $sformatf("STATUS[8] after an open %0d clocks behind COMMIT", round));
      latch_set(ctx);
      expect_rd(caddr(ctx, CtxStatus), 32'h0, 32'h100, "STATUS[8] cleared by the next segment");
      old_set = new_set;
    end
    wr(caddr(ctx, CtxCtrl), 32'h0);
    wait_state(ctx, CTX_DISABLED);
  endtask

  // RESET and RESUME pulses, STATUS fields, ring pointers
  task automatic test_control();
    int ctx = 3;
    int count_at_start;
    test_name = "control";
    wr(caddr(ctx, CtxGeometry), 32'h0000_0000);
    wr(caddr(ctx, CtxWeight), 32'd2);
    wr(caddr(ctx, CtxWorkSize), 32'hFFFF_F000);
    wr(caddr(ctx, CtxRingSize), 32'h0000_0200);
    wr(caddr(ctx, CtxCtrl), 32'h1);
    wait_state(ctx, CTX_RUNNING);
    count_at_start = reset_req_pulses[ctx];
    wr(caddr(ctx, CtxCtrl), 32'h3);
    cycles(1);
    if (reset_req_pulses[ctx] != count_at_start + 1) fail("RESET write gave no single pulse");
    expect_rd(caddr(ctx, CtxCtrl), 32'h3, '1, "CTRL while draining");
    wait_state(ctx, CTX_RUNNING);
    // a register access in the first cycle after the drain completed
    expect_rd(caddr(ctx, CtxCtrl), 32'h1, '1, "CTRL after the drain");
    expect_rd(caddr(ctx, CtxStatus), {24'b0, ctx_epoch[ctx], 4'h1}, 32'hF3,
              "STATUS epoch and state");

    sched_auto = 0;
    for (int k = 0; k < 8; k++) begin
      logic [31:0] status;
      ctx_state[ctx] = ctx_state_e'($urandom_range(2));
      ctx_epoch[ctx] = 4'($urandom);
      ring_wait[ctx] = 1'($urandom);
      ring_write[ctx] = $urandom & 32'hFFFF_FFE0;
      // the enable committed a set that no segment has latched
      status = {23'b0, 1'b1, ctx_epoch[ctx], ring_wait[ctx], 1'b0, ctx_state[ctx]};
      cycles(2);
      expect_rd(caddr(ctx, CtxStatus), status, '1, "STATUS");
      expect_rd(caddr(ctx, CtxRingWrite), ring_write[ctx], '1, "RING_WRITE");
      wr(caddr(ctx, CtxRingRead), $urandom);
      expect_model(caddr(ctx, CtxRingRead));
    end
    ring_wait[ctx] = 1'b0;
    ring_write[ctx] = '0;

    // halted edge sets the context error bit once
    ctx_state[ctx] = CTX_HALTED;
    err_pend_model[ctx] = 1'b1;
    check_irq();
    wr(RegIrqPending, 32'(1) << (8 + ctx));
    err_pend_model[ctx] = 1'b0;
    check_irq();
    count_at_start = resume_pulses[ctx];
    wr(caddr(ctx, CtxCtrl), 32'h5);
    cycles(1);
    if (resume_pulses[ctx] != count_at_start + 1) fail("RESUME write gave no single pulse");
    expect_rd(caddr(ctx, CtxCtrl), 32'h1, '1, "CTRL RESUME reads 0");
    ctx_state[ctx] = CTX_RUNNING;
    sched_state[ctx] = CTX_RUNNING;
    sched_auto = 1;
    wr(caddr(ctx, CtxCtrl), 32'h0);
    wait_state(ctx, CTX_DISABLED);
  endtask

  // error log: fill, overflow, order, pop of empty
  task automatic test_errlog();
    test_name = "errlog";
    wr(RegIrqEnable, 32'h0003_0F0F);
    for (int k = 0; k < LogDepth; k++) push_error(k % NumErrSrc, random_err());
    cycles(3);
    check_log_status();
    check_irq();
    push_error(1, random_err());
    push_error(2, random_err());
    cycles(3);
    if (!overflow_model) fail("model did not overflow");
    check_log_status();
    check_irq();
    for (int k = 0; k < LogDepth; k++) begin
      pop_check();
      if (k == 5) check_log_status();
    end
    check_log_status();
    pop_check();  // empty log reads zero
    check_log_status();
    check_counters();
    // overflow clears only by W1C
    check_irq();
    wr(RegIrqPending, 32'h0001_0000);  // bit 16 is read only
    check_irq();
    wr(RegIrqPending, 32'h0002_0F0F);
    overflow_model = 0;
    err_pend_model = '0;
    pkt_pend_model = '0;
    check_irq();
    check_log_status();
  endtask

  // a push in the cycle of a pop of a full log is kept
  task automatic test_push_pop();
    err_evt_t extra, first;
    bit seen_both;
    logic [31:0] data;
    test_name = "push_pop";
    for (int k = 0; k < LogDepth; k++) push_error(k % NumErrSrc, random_err());
    cycles(3);
    check_log_status();
    extra = random_err();
    seen_both = 0;
    max_delay = 0;
    fork
      rd(RegErrlogData1, data);
      begin
        // the read decodes in the cycle after its handshake; an error accepted
        // then reaches the log in the cycle of the pop
        while (!dut.u_axil.ar_held_q) @(negedge clk);
        first = log_model.pop_front();
        err[3] = extra;
        err_valid[3] = 1'b1;
        @(negedge clk);
        if (dut.u_errlog.push && dut.u_errlog.pop && dut.u_errlog.count == 6'd32) seen_both = 1;
      end
    join
    max_delay = 3;
    if (!seen_both) fail("push and pop were not in the same cycle");
    if (data !== first.detail) fail($sformatf("pop returned %h, expected %h", data, first.detail));
    cycles(3);
    check_log_status();
    if (overflow_model) fail("push with a pop of a full log overflowed");
    while (log_model.size() != 0) pop_check();
    check_log_status();
  endtask

  // write-1-to-clear against a new event in the same cycle
  task automatic test_w1c_race();
    logic [1:0] resp;
    test_name = "w1c_race";
    wr(RegIrqEnable, 32'h0003_0F0F);

    // packet bit
    send_packet(0, 32'd100);
    check_irq();
    max_delay = 0;
    fork
      wr(RegIrqPending, 32'h1);
      begin
        while (!dut.u_axil.wr_stage_q) @(negedge clk);
        send_packet(0, 32'd200);
      end
    join
    check_irq();
    if (!irq) fail("packet bit cleared by a W1C in the cycle of a new packet");
    wr(RegIrqPending, 32'h1);
    pkt_pend_model[0] = 1'b0;
    check_irq();

    // context error bit, the error reaches the bank one cycle after acceptance
    push_error(0, '{code: ERR_FIREWALL, ctx: 3'd1, seg_num: 24'd7, detail: 32'hABCD});
    check_irq();
    fork
      wr(RegIrqPending, 32'h200);
      begin
        while (!(dut.u_axil.aw_held_q && dut.u_axil.w_held_q)) @(negedge clk);
        push_error(2, '{code: ERR_AXI_RESPONSE, ctx: 3'd1, seg_num: 24'd8, detail: 32'h2});
      end
    join
    check_irq();
    wr(RegIrqPending, 32'h200);
    err_pend_model[1] = 1'b0;
    check_irq();

    // overflow bit
    while (log_model.size() < LogDepth) push_error(1, random_err());
    push_error(1, random_err());
    check_irq();
    fork
      wr(RegIrqPending, 32'h2_0000);
      begin
        while (!(dut.u_axil.aw_held_q && dut.u_axil.w_held_q)) @(negedge clk);
        push_error(3, random_err());
      end
    join
    check_irq();
    check_log_status();
    max_delay = 3;
    axil_write(RegIrqPending, 32'h2_0F0F, 4'hF, resp);
    overflow_model = 0;
    pkt_pend_model = '0;
    err_pend_model = '0;
    while (log_model.size() != 0) pop_check();
    check_irq();
    check_counters();
  endtask

  // read and write accepted in the same cycle: the read sees the old value
  task automatic test_same_cycle();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [15:0] addr;
    test_name = "same_cycle";
    max_delay = 0;
    for (int k = 0; k < 4; k++) begin
      logic [31:0] old_value, new_value;
      addr = (k % 2 == 0) ? RegLineTimeout : caddr(k, CtxRingRead);
      old_value = model[int'(addr)];
      new_value = $urandom;
      void'(model_write(addr, new_value, 4'hF));
      fork
        begin
          axil_write(addr, new_value, 4'hF, resp);
        end
        begin
          axil_read(addr, data, resp);
        end
      join
      if (data !== old_value) begin
        fail($sformatf(
             "read with a same-cycle write of %h to %h returned %h, expected %h",
             new_value,
             addr,
             data,
             old_value
             ));
      end
      expect_model(addr);
    end
    wr(RegLineTimeout, 32'h0010_0000);
    max_delay = 3;
  endtask

  // random register traffic with background events
  task automatic test_random(input int ops);
    logic [15:0] rw_regs[$];
    test_name = "random";
    foreach (reg_addr[k]) begin
      int a = int'(reg_addr[k]);
      if (reg_kind[a] == KindRw && reg_addr[k] != RegIrqEnable) rw_regs.push_back(reg_addr[k]);
    end
    bg_events = 1;
    bg_errors = 1;
    err_pct   = 1;
    for (int k = 0; k < ops; k++) begin
      logic [15:0] addr = rw_regs[$urandom_range(rw_regs.size()-1)];
      if ($urandom_range(2) == 0) expect_model(addr);
      else wr(addr, $urandom, 4'($urandom_range(15)));
      // every source at once for the first operations, then sparse errors
      err_pct = (k < 10) ? 100 : (log_model.size() > 24) ? 0 : 1;
    end
    stop_background();
    check_counters();
    check_log_status();
    while (log_model.size() != 0) pop_check();
    wr(RegIrqPending, '1);
    overflow_model = 0;
    pkt_pend_model = '0;
    err_pend_model = '0;
    check_irq();
    wr(RegLineTimeout, 32'h0010_0000);
    wr(RegCtrl, 32'h0);
  endtask

  // rst_ni in the middle of a write and a read, then an access in the first
  // cycle after the two-cycle window
  task automatic test_reset();
    int edges;
    bit aw_done, ar_done;
    test_name = "reset";
    wr(caddr(0, CtxGeometry), 32'h0011_2233);
    wr(caddr(0, CtxWeight), 32'd5);
    wr(caddr(0, CtxWorkSize), 32'hFFFF_F000);
    wr(caddr(0, CtxRingSize), 32'h0001_0000);
    wr(caddr(0, CtxCtrl), 32'h1);
    wr(RegIrqEnable, 32'h0003_0F0F);
    push_error(0, random_err());
    wait_enable(0, 1'b1);

    // AW accepted, W held back, read waiting for RREADY
    hold_ready_low = 1;
    @(negedge clk);
    awaddr  = RegLineTimeout;
    awvalid = 1'b1;
    araddr  = RegId;
    arvalid = 1'b1;
    do @(negedge clk); while (!aw_hs);
    awvalid = 1'b0;
    if (!ar_hs) fail("read not accepted together with the write");
    arvalid = 1'b0;
    cycles(3);
    if (!rvalid) fail("read not waiting on RREADY before the reset");
    #2 rst_n = 1'b0;
    #1;
    if (awready || wready || arready || bvalid || rvalid || irq || ctx_enable != '0 ||
        line_timeout !== 32'h0010_0000 || ctx_reset_req != '0 || ctx_resume != '0) begin
      fail("outputs not reset while rst_ni is asserted");
    end
    hold_ready_low = 0;
    model_reset();
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      if (awready || wready || arready || bvalid || rvalid) fail("ready or valid in reset");
    end

    // accesses wait at the port while reset is released
    awaddr  = caddr(2, CtxWeight);
    awvalid = 1'b1;
    wdata   = 32'h0000_00A5;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = caddr(0, CtxGeometry);
    arvalid = 1'b1;
    #2 rst_n = 1'b1;
    edges   = 0;
    aw_done = 0;
    ar_done = 0;
    while (!(aw_done && ar_done)) begin
      @(posedge clk);
      edges++;
      #1;
      if (aw_hs) aw_done = 1;
      if (ar_hs) ar_done = 1;
      if (edges <= 2 && (aw_hs || w_hs || ar_hs))
        fail($sformatf("transfer accepted at edge %0d after release", edges));
      if (edges == 3 && !(aw_hs && w_hs && ar_hs))
        fail("transfer not accepted in the first cycle after the window");
      if (edges > 3) fail("transfer accepted late");
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    void'(model_write(caddr(2, CtxWeight), 32'h0000_00A5, 4'hF));
    aw_done = 0;
    ar_done = 0;
    while (!(aw_done && ar_done)) begin
      @(negedge clk);
      if (r_hs) begin
        ar_done = 1;
        if (r_data_s !== 32'h0) fail($sformatf("GEOMETRY after reset read %h", r_data_s));
      end
      if (b_hs) begin
        aw_done = 1;
        if (b_resp_s !== AxiRespOkay) fail("write after reset refused");
      end
    end
    expect_model(caddr(2, CtxWeight));
    test_reset_values_quick();
  endtask

  task automatic test_reset_values_quick();
    foreach (reg_addr[k]) begin
      if ($urandom_range(3) == 0 || reg_addr[k] < 16'h100) expect_model(reg_addr[k]);
    end
    check_log_status();
    check_irq();
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    // the archive instance runs on its own
    if ($test$plusargs("test=archive")) wait (0);
    for (int i = 0; i < NumCtx; i++) begin
      sched_state[i] = CTX_DISABLED;
      drain_left[i] = 0;
      drain_by_reset[i] = 0;
      reset_req_pulses[i] = 0;
      resume_pulses[i] = 0;
      segcfg_changes[i] = 0;
      segcfg_prev[i] = '0;
    end
    for (int s = 0; s < NumErrSrc; s++) begin
      err_accepted[s] = 0;
      err_wait[s] = 0;
    end

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    load_regs();
    model_reset();

    repeat (4) @(negedge clk);
    #2 rst_n = 1'b1;
    cycles(3);

    test_reset_values();
    test_access_types();
    test_layout();
    test_latching();
    test_commit();
    test_control();
    test_errlog();
    test_push_pop();
    test_w1c_race();
    test_same_cycle();
    test_random(400);
    test_reset();
    test_random(200);

    $display("TEST PASSED: csr seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

endmodule
