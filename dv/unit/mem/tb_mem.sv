// Unit testbench of the memory front end

module tb_mem;
  import ith_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NumCtx = 4;
  // bursts in flight per context and direction, and the part of them that
  // only the staging client can take (the defaults of ith_mem)
  localparam int unsigned Quota = 24;
  localparam int unsigned StageQuota = Quota / 2;
  localparam int unsigned OtherQuota = Quota - StageQuota;
  localparam int unsigned Latency = 115;
  localparam string MemName = "ddr";
  localparam longint WatchdogCycles = 600_000;
  localparam longint StallCycles = 20_000;
  localparam int unsigned NumRd = NumRdClients;
  localparam int unsigned NumWr = NumWrClients;

  typedef logic [AxiAddrW-1:0] addr_t;
  typedef longint unsigned word_t;

  // one client request and what we expect of it
  typedef struct {
    int unsigned serial;
    mem_req_t req;
    bit allowed;
    bit axi_err;
    logic [1:0] resp;
    addr_t addr;
    bit known[BurstBeats];
    logic [AxiDataW-1:0] data[BurstBeats];
    logic [AxiStrbW-1:0] strb[BurstBeats];
  } txn_t;

  typedef struct {
    err_code_e code;
    logic [CtxW-1:0] ctx;
    logic [31:0] detail;
  } event_t;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT and memory model
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  region_t [NumCtx-1:0] region;
  layout_t [NumCtx-1:0] layout;
  queue_cfg_t [NumCtx-1:0] queue_cfg;
  logic [NumCtx-1:0] layout_change = '0;

  logic [NumRd-1:0] rd_req_valid;
  logic [NumRd-1:0] rd_req_ready;
  mem_req_t [NumRd-1:0] rd_req;
  logic [NumRd-1:0] rd_data_valid;
  mem_rdata_t rd_data;
  logic [NumWr-1:0] wr_req_valid;
  logic [NumWr-1:0] wr_req_ready;
  mem_req_t [NumWr-1:0] wr_req;
  logic [NumWr-1:0] wr_data_valid;
  logic [NumWr-1:0] wr_data_ready;
  mem_wdata_t [NumWr-1:0] wr_data;
  logic [NumWr-1:0] wr_done;
  logic [NumWr-1:0] wr_err;
  logic [NumCtx-1:0] ctx_mem_idle;
  logic mem_err_valid;
  logic mem_err_ready;
  err_evt_t mem_err;

  `include "tb_mem_port.svh"

  // ---------------------------------------------------------------------------
  // Random numbers and failure reporting
  // ---------------------------------------------------------------------------

  longint unsigned rng_state;
  longint cycle = 0;
  int since_reset = 0;
  bit failed = 1'b0;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned urand(int unsigned range);
    return int'(rand64() % longint'(range));
  endfunction

  function automatic bit chance(int unsigned pct);
    return urand(100) < pct;
  endfunction

  function automatic logic [AxiDataW-1:0] rand_word();
    logic [AxiDataW-1:0] word;
    for (int i = 0; i < AxiDataW / 64; i++) word[i*64+:64] = rand64();
    return word;
  endfunction

  function automatic string describe(txn_t t);
    return $sformatf(
        "#%0d ctx %0d store %0d slot %0d offset %h beats %0d allowed %0b axi_err %0b addr %h",
        t.serial,
        t.req.ctx,
        t.req.store,
        t.req.slot,
        t.req.offset,
        t.req.beats_m1 + 1,
        t.allowed,
        t.axi_err,
        t.addr
    );
  endfunction

  function automatic void fail(string what);
    if (!failed) begin
      $display("TEST FAILED at cycle %0d: %s", cycle, what);
      failed = 1'b1;
      $finish;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Regions, layouts and the expected address of a request
  // ---------------------------------------------------------------------------

  localparam longint unsigned SegbufSlot = 'h4000;
  localparam longint unsigned CoefSlot = 'h3000;
  localparam longint unsigned CodedSlot = 'h2000;
  localparam longint unsigned RdtabSlot = 'h2000;
  localparam longint unsigned SegbufBase = 0;
  localparam longint unsigned CoefBase = SegbufBase + 2 * SegbufSlot;
  localparam longint unsigned CodedBase = CoefBase + 2 * CoefSlot;
  localparam longint unsigned RdtabBase = CodedBase + 2 * CodedSlot;
  localparam longint unsigned Needed = RdtabBase + 2 * RdtabSlot;
  localparam longint unsigned StageSlot = 'h2000;
  localparam longint unsigned StageBase = Needed;
  localparam longint unsigned NeededBil = StageBase + 2 * StageSlot;
  localparam longint unsigned RingSize = 'h1800;
  // contexts 0 to 2 take BIL input and have a staging store, context 3 none
  localparam logic [NumCtx-1:0] BilCtx = 4'b0111;
  // order of each context's layout now, and the contexts whose other clients
  // the monitor holds to their part of the quota
  logic [NumCtx-1:0] bil_ctx = BilCtx;
  logic [NumCtx-1:0] part_held = BilCtx;
  // Input windows straddle a bit 32 boundary and descriptor rings a bit 20
  // one. Context 2's ring starts below its input window and takes nothing,
  // and context 3's ring runs 2 KiB past the end of its window.
  localparam longint unsigned InSize = 'h20_0000;
  localparam longint unsigned QueueEntries = 64;

  // The bases sit just below bit 20 and bit 32 boundaries, so offsets carry
  // across both halves of the address add. Context 3 gets a region 4 KiB
  // short of its layout: the upper half of its RD table slot 1 lies outside.
  function automatic void set_regions();
    for (int c = 0; c < NumCtx; c++) begin
      region[c].work_base = 40'h0C_FFFF_8000 + addr_t'(c) * 40'h21_0000_0000;
      region[c].work_size = 32'((BilCtx[c] ? NeededBil : Needed) - ((c == 3) ? 'h1000 : 0));
      region[c].ring_base = 40'h05_000F_FF00 + addr_t'(c) * 40'h21_0000_0000;
      region[c].ring_size = 32'(RingSize);
      layout[c].segbuf_base = 32'(SegbufBase);
      layout[c].segbuf_slot = 32'(SegbufSlot);
      layout[c].coef_base = 32'(CoefBase);
      layout[c].coef_slot = 32'(CoefSlot);
      layout[c].coded_base = 32'(CodedBase);
      layout[c].coded_slot = 32'(CodedSlot);
      layout[c].rdtab_base = 32'(RdtabBase);
      layout[c].rdtab_slot = 32'(RdtabSlot);
      layout[c].needed = 32'(BilCtx[c] ? NeededBil : Needed);
      queue_cfg[c].in_base = 40'h12_FFF0_0000 + addr_t'(c) * 40'h21_0000_0000;
      queue_cfg[c].in_size = 32'(InSize);
      queue_cfg[c].entries = 16'(QueueEntries);
      case (c)
        2: queue_cfg[c].queue_base = queue_cfg[c].in_base - 40'h1000;
        3: queue_cfg[c].queue_base = queue_cfg[c].in_base + addr_t'(InSize) - 40'h800;
        default: queue_cfg[c].queue_base = queue_cfg[c].in_base + 40'h10_0000 - 40'h400;
      endcase
    end
  endfunction

  // room of a descriptor ring: the ring, cut at the end of the input window
  function automatic longint unsigned queue_room(int c);
    longint unsigned low, high;
    if (queue_cfg[c].queue_base < queue_cfg[c].in_base) return 0;
    low  = longint'(queue_cfg[c].queue_base - queue_cfg[c].in_base);
    high = low + QueueEntries * DescBytes;
    if (low >= InSize) return 0;
    return (high > InSize) ? InSize - low : high - low;
  endfunction

  function automatic longint unsigned slot_size(store_e store);
    case (store)
      STORE_SEGBUF: return SegbufSlot;
      STORE_COEF: return CoefSlot;
      STORE_CODED: return CodedSlot;
      STORE_RDTAB: return RdtabSlot;
      STORE_RING: return RingSize;
      STORE_STAGE: return StageSlot;
      STORE_INPUT: return InSize;
      STORE_QUEUE: return QueueEntries * DescBytes;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned store_base(store_e store);
    case (store)
      STORE_SEGBUF: return SegbufBase;
      STORE_COEF: return CoefBase;
      STORE_CODED: return CodedBase;
      STORE_STAGE: return StageBase;
      default: return RdtabBase;
    endcase
  endfunction

  // firewall decision and address, written from the interface rules
  function automatic bit expect_window(mem_req_t r, output addr_t addr);
    longint unsigned bytes, burst_end, start;
    addr = '0;
    bytes = (longint'(r.beats_m1) + 1) * BeatBytes;
    burst_end = longint'(r.offset) + bytes;
    if (int'(r.ctx) >= NumCtx) return 1'b0;
    // aligned to the burst size rounded up to a power of two
    if (longint'(r.offset) % (r.beats_m1 == 0 ? 32 : r.beats_m1 == 1 ? 64 :
                              r.beats_m1 <= 3 ? 128 : 256) != 0) begin
      return 1'b0;
    end
    if (r.store == STORE_RING) begin
      if (burst_end > longint'(region[r.ctx].ring_size)) return 1'b0;
      addr = addr_t'(longint'(region[r.ctx].ring_base) + longint'(r.offset));
      return 1'b1;
    end
    if (r.store == STORE_INPUT) begin
      if (burst_end > InSize) return 1'b0;
      addr = addr_t'(longint'(queue_cfg[r.ctx].in_base) + longint'(r.offset));
      return 1'b1;
    end
    if (r.store == STORE_QUEUE) begin
      if (burst_end > queue_room(int'(r.ctx))) return 1'b0;
      addr = addr_t'(longint'(queue_cfg[r.ctx].queue_base) + longint'(r.offset));
      return 1'b1;
    end
    if (r.store > STORE_RDTAB && r.store != STORE_STAGE) return 1'b0;
    if (r.store == STORE_STAGE && !bil_ctx[r.ctx]) return 1'b0;
    if (burst_end > slot_size(r.store)) return 1'b0;
    start = store_base(r.store) + (r.slot ? slot_size(r.store) : 0);
    if (start + burst_end > longint'(region[r.ctx].work_size)) return 1'b0;
    addr = addr_t'(longint'(region[r.ctx].work_base) + start + longint'(r.offset));
    return 1'b1;
  endfunction

  function automatic int addr_ctx(addr_t addr);
    for (int c = 0; c < NumCtx; c++) begin
      if (addr >= region[c].work_base && addr < region[c].work_base + region[c].work_size) return c;
      if (addr >= region[c].ring_base && addr < region[c].ring_base + region[c].ring_size) return c;
      if (addr >= queue_cfg[c].in_base && addr < queue_cfg[c].in_base + addr_t'(InSize)) return c;
    end
    return -1;
  endfunction

  // error ranges, mirrored in the memory model
  typedef struct {
    addr_t low;
    addr_t high;
    logic [1:0] resp;
  } err_range_t;
  err_range_t err_ranges[$];

  function automatic void add_error_range(addr_t low, addr_t high, logic [1:0] resp);
    err_range_t range;
    range.low  = low;
    range.high = high;
    range.resp = resp;
    err_ranges.push_back(range);
    u_model.add_error_range(low, high, resp, 1'b1, 1'b1);
  endfunction

  function automatic logic [1:0] expect_resp(addr_t addr);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].low && addr < err_ranges[i].high) return err_ranges[i].resp;
    end
    return AxiRespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard of memory contents and words in flight
  // ---------------------------------------------------------------------------

  logic [AxiDataW-1:0] shadow[word_t];
  bit unknown[word_t];
  int reading[word_t];
  bit writing[word_t];

  function automatic word_t word_of(addr_t addr, int beat);
    return word_t'(addr >> 5) + word_t'(beat);
  endfunction

  function automatic bit conflicts(txn_t t, bit is_read);
    for (int b = 0; b <= int'(t.req.beats_m1); b++) begin
      word_t w = word_of(t.addr, b);
      if (writing.exists(w)) return 1'b1;
      if (!is_read && reading.exists(w)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void claim(txn_t t, bit is_read);
    if (!t.allowed) return;
    for (int b = 0; b <= int'(t.req.beats_m1); b++) begin
      word_t w = word_of(t.addr, b);
      if (is_read) begin
        if (reading.exists(w)) reading[w]++;
        else reading[w] = 1;
      end else begin
        writing[w] = 1'b1;
      end
    end
  endfunction

  function automatic void release_words(txn_t t, bit is_read);
    if (!t.allowed) return;
    for (int b = 0; b <= int'(t.req.beats_m1); b++) begin
      word_t w = word_of(t.addr, b);
      if (is_read) begin
        reading[w]--;
        if (reading[w] == 0) reading.delete(w);
      end else begin
        writing.delete(w);
      end
    end
  endfunction

  function automatic void commit_write(txn_t t);
    for (int b = 0; b <= int'(t.req.beats_m1); b++) begin
      word_t w = word_of(t.addr, b);
      logic [AxiDataW-1:0] word;
      word = shadow.exists(w) ? shadow[w] : '0;
      for (int i = 0; i < AxiStrbW; i++) begin
        if (t.strb[b][i]) word[i*8+:8] = t.data[b][i*8+:8];
      end
      shadow[w] = word;
      if (t.strb[b] == '1) unknown.delete(w);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Client queues
  // ---------------------------------------------------------------------------

  txn_t rd_plan[NumRd][$];
  txn_t rd_wait[NumRd][$];
  txn_t rd_axi[NumRd][$];
  int unsigned rd_beat[NumRd];

  txn_t wr_plan[NumWr][$];
  txn_t wr_feed[NumWr][$];
  txn_t wr_wait[NumWr][$];
  txn_t wr_axi[NumWr][$];
  int unsigned wr_feed_beat[NumWr];
  bit wr_presented[NumWr];
  int unsigned wr_fed[int unsigned];

  int rd_axi_ctx[NumRd][$];
  int wr_axi_ctx[NumWr][$];

  event_t expected_events[$];
  int rd_errors_expected[NumCtx];
  int rd_errors_seen[NumCtx];
  int unsigned serial = 0;

  // knobs of the running phase
  int unsigned req_gap_pct = 0;
  int unsigned data_gap_pct = 0;
  int unsigned err_ready_pct = 100;

  // statistics
  int rd_out_ctx[NumCtx];
  int wr_out_ctx[NumCtx];
  int rd_stage_ctx[NumCtx];
  int wr_stage_ctx[NumCtx];
  int rd_out_total = 0;
  int wr_out_total = 0;
  int max_rd_ctx = 0;
  int max_wr_ctx = 0;
  int max_rd_other = 0;
  int max_wr_other = 0;
  int max_rd_stage = 0;
  int max_wr_stage = 0;
  int max_rd_total = 0;
  int max_wr_total = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  longint completed = 0;
  longint last_progress = 0;
  int unsigned refused_seen = 0;
  int unsigned axi_err_seen = 0;
  int unsigned events_seen = 0;
  int unsigned beats_checked = 0;
  int unsigned merged_events = 0;
  int unsigned throttle_cycles = 0;
  int unsigned ar_client_count[NumRd];
  int unsigned aw_client_count[NumWr];
  bit quota_isolation_seen = 1'b0;
  int unsigned rd_done_client[NumRd];
  int unsigned stage_ar = 0;
  int unsigned stage_aw = 0;
  int unsigned stage_refused = 0;
  int unsigned io_ar[2] = '{0, 0};
  int unsigned io_aw[2] = '{0, 0};
  int unsigned io_refused = 0;
  int unsigned quiet_errors = 0;
  // accept to answer of the staging client's bursts
  longint stage_accept[2][$];
  longint stage_trip_sum[2] = '{0, 0};
  int stage_trip_max[2] = '{0, 0};
  int stage_trips[2] = '{0, 0};

  function automatic string counts(int unsigned values[]);
    string text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  function automatic int rd_client_of(logic [AxiIdW-1:0] id);
    for (int k = 0; k < NumRd; k++) if (RdClientId[k] == id) return k;
    return -1;
  endfunction

  function automatic int wr_client_of(logic [AxiIdW-1:0] id);
    for (int k = 0; k < NumWr; k++) if (WrClientId[k] == id) return k;
    return -1;
  endfunction

  // build a request and its expectations; 0 when it would touch words in flight
  function automatic bit make_txn(bit is_read, logic [CtxW-1:0] ctx, store_e store, bit slot,
                                  logic [31:0] offset, int beats, int unsigned full_strb_pct,
                                  output txn_t t);
    t.serial = serial;
    t.req.ctx = ctx;
    t.req.store = store;
    t.req.slot = slot;
    t.req.offset = offset;
    t.req.beats_m1 = BeatsW'(beats - 1);
    t.allowed = expect_window(t.req, t.addr);
    t.resp = t.allowed ? expect_resp(t.addr) : AxiRespOkay;
    t.axi_err = (t.resp != AxiRespOkay);
    if (t.allowed && conflicts(t, is_read)) return 1'b0;
    for (int b = 0; b < BurstBeats; b++) begin
      word_t w = word_of(t.addr, b);
      if (is_read) begin
        t.known[b] = t.allowed && !t.axi_err && !unknown.exists(w);
        t.data[b]  = shadow.exists(w) ? shadow[w] : '0;
        t.strb[b]  = '0;
      end else begin
        t.known[b] = 1'b1;
        t.data[b]  = rand_word();
        t.strb[b]  = chance(full_strb_pct) ? '1 : AxiStrbW'(rand64());
      end
    end
    serial++;
    return 1'b1;
  endfunction

  function automatic bit plan(bit is_read, int client, logic [CtxW-1:0] ctx, store_e store,
                              bit slot, logic [31:0] offset, int beats);
    txn_t t;
    if (!make_txn(is_read, ctx, store, slot, offset, beats, 80, t)) return 1'b0;
    claim(t, is_read);
    if (is_read) rd_plan[client].push_back(t);
    else wr_plan[client].push_back(t);
    return 1'b1;
  endfunction

  // random request: aligned to its size rounded up to a power of two
  int unsigned refuse_pct = 0;
  int unsigned ring_pct = 10;
  int unsigned stage_pct = 15;
  int unsigned io_pct = 10;
  int unsigned min_beats = 1;
  int unsigned max_beats = 8;
  logic [NumCtx-1:0] ctx_mask = '1;

  function automatic bit plan_random(bit is_read, int client);
    logic [CtxW-1:0] ctx;
    store_e store;
    bit slot;
    int beats;
    longint unsigned align, size, offset;
    mem_req_t probe;
    addr_t unused_addr;
    do ctx = CtxW'(urand(NumCtx)); while (!ctx_mask[ctx]);
    store = chance(ring_pct) ? STORE_RING : chance(stage_pct) ? STORE_STAGE : store_e'(urand(4));
    if (chance(io_pct)) store = chance(50) ? STORE_INPUT : STORE_QUEUE;
    slot  = chance(50);
    beats = int'(min_beats + urand(max_beats - min_beats + 1));
    align = 32;
    while (align < longint'(beats) * 32) align *= 2;
    size   = slot_size(store);
    offset = longint'(urand(int'(size / align))) * align;
    if (refuse_pct == 0) begin
      // keep clear of the part of a slot that lies outside its region
      probe.ctx = ctx;
      probe.store = store;
      probe.slot = slot;
      probe.offset = 32'(offset);
      probe.beats_m1 = BeatsW'(beats - 1);
      if (!expect_window(probe, unused_addr)) return 1'b0;
    end else if (chance(refuse_pct)) begin
      case (urand(
          7
      ))
        0: offset = size + longint'(urand(4)) * align;
        1: begin
          offset = size - 32;
          beats  = 2 + int'(urand(7));
        end
        2: begin
          ctx   = 3;
          store = STORE_STAGE;
        end
        3: ctx = CtxW'(NumCtx + urand(MaxCtx - NumCtx));
        4: begin
          store  = STORE_RING;
          offset = RingSize + longint'(urand(16)) * 256;
        end
        5: offset = chance(50) ? 64'hFFFF_FFE0 : offset + 32;
        default: begin
          ctx = 3;
          store = STORE_RDTAB;
          slot = 1'b1;
          offset = 'h1000 + longint'(urand(int'('h1000 / align))) * align;
        end
      endcase
    end
    return plan(is_read, client, ctx, store, slot, 32'(offset), beats);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver and checkers
  // ---------------------------------------------------------------------------

  int unsigned plan_pct = 0;
  int unsigned plan_left = 0;
  bit [NumRd-1:0] rd_active = '0;
  bit [NumWr-1:0] wr_active = '0;

  function automatic void stage_answered(bit is_read);
    int trip = int'(cycle - stage_accept[is_read].pop_front());
    stage_trip_sum[is_read] += trip;
    stage_trips[is_read]++;
    if (trip > stage_trip_max[is_read]) stage_trip_max[is_read] = trip;
  endfunction

  function automatic void on_read_accept(int k);
    txn_t t = rd_plan[k].pop_front();
    if (k == RC_STAGE) stage_accept[1].push_back(cycle);
    if (t.allowed) rd_axi[k].push_back(t);
    else expected_events.push_back('{ERR_FIREWALL, t.req.ctx, t.req.offset});
    if (!t.allowed && t.req.store == STORE_STAGE) stage_refused++;
    if (!t.allowed && t.req.store inside {STORE_INPUT, STORE_QUEUE}) io_refused++;
    // a descriptor read answered with an error raises no event, so that it
    // refuses the descriptor without halting the context
    if (t.axi_err && t.req.store == STORE_QUEUE) quiet_errors++;
    else if (t.axi_err) rd_errors_expected[t.req.ctx]++;
    rd_wait[k].push_back(t);
  endfunction

  function automatic void on_write_accept(int k);
    txn_t t = wr_plan[k].pop_front();
    if (k == WC_STAGE) stage_accept[0].push_back(cycle);
    if (t.allowed) wr_axi[k].push_back(t);
    else expected_events.push_back('{ERR_FIREWALL, t.req.ctx, t.req.offset});
    if (!t.allowed && t.req.store == STORE_STAGE) stage_refused++;
    if (!t.allowed && t.req.store inside {STORE_INPUT, STORE_QUEUE}) io_refused++;
    if (t.axi_err) expected_events.push_back('{ERR_AXI_RESPONSE, t.req.ctx, 32'(t.resp) | 32'h10});
    wr_wait[k].push_back(t);
    wr_presented[k] = 1'b0;
  endfunction

  // Every error answer marks the store slot of its burst for the scheduler, in
  // the clock it reaches the client: a segment-buffer slot, a coding slot of
  // the coefficient store, coded store or RD table, or staging. A request
  // naming no context of the unit is refused and marks nothing.
  err_mark_t [NumCtx-1:0] rd_mark_expect, wr_mark_expect;
  int unsigned marks_seen = 0;

  function automatic err_mark_t expected_mark(mem_req_t req);
    err_mark_t m;
    m = '0;
    if (req.store == STORE_SEGBUF) m.segbuf[req.slot] = 1'b1;
    if (req.store inside {STORE_COEF, STORE_CODED, STORE_RDTAB}) m.code[req.slot] = 1'b1;
    if (req.store == STORE_STAGE) m.stage = 1'b1;
    return m;
  endfunction

  function automatic void check_read_beat(int k);
    txn_t t;
    int unsigned beat;
    if (rd_wait[k].size() == 0) begin
      fail($sformatf("read client %0d got a beat with no request waiting", k));
      return;
    end
    t = rd_wait[k][0];
    beat = rd_beat[k];
    if (rd_data.last != (beat == t.req.beats_m1)) begin
      fail($sformatf("read client %0d %s beat %0d: last %0b", k, describe(t), beat, rd_data.last));
    end
    if (rd_data.err != (!t.allowed || t.axi_err)) begin
      fail($sformatf("read client %0d %s beat %0d: err %0b", k, describe(t), beat, rd_data.err));
    end
    if (rd_data.err && int'(t.req.ctx) < NumCtx) begin
      rd_mark_expect[t.req.ctx] |= expected_mark(t.req);
    end
    if (t.known[beat]) beats_checked++;
    if (t.known[beat] && rd_data.data !== t.data[beat]) begin
      fail($sformatf(
           "read client %0d %s beat %0d: expected %h seen %h",
           k,
           describe(
               t
           ),
           beat,
           t.data[beat],
           rd_data.data
           ));
    end
    if (rd_data.last) begin
      if (k == RC_STAGE) stage_answered(1'b1);
      rd_wait[k].pop_front();
      rd_beat[k] = 0;
      release_words(t, 1'b1);
      completed++;
      rd_done_client[k]++;
      last_progress = cycle;
      if (!t.allowed) refused_seen++;
      if (t.axi_err) axi_err_seen++;
    end else begin
      rd_beat[k]++;
    end
  endfunction

  function automatic void check_write_done(int k);
    txn_t t;
    if (wr_wait[k].size() == 0) begin
      fail($sformatf("write client %0d got a done with no request waiting", k));
      return;
    end
    t = wr_wait[k].pop_front();
    if (k == WC_STAGE) stage_answered(1'b0);
    if (wr_err[k] != (!t.allowed || t.axi_err)) begin
      fail($sformatf("write client %0d %s: done err %0b", k, describe(t), wr_err[k]));
    end
    if (wr_err[k] && int'(t.req.ctx) < NumCtx) begin
      wr_mark_expect[t.req.ctx] |= expected_mark(t.req);
    end
    if (!wr_fed.exists(t.serial) || wr_fed[t.serial] != int'(t.req.beats_m1) + 1) begin
      fail($sformatf("write client %0d %s: done before its data was taken", k, describe(t)));
    end
    wr_fed.delete(t.serial);
    if (t.allowed && !t.axi_err) commit_write(t);
    release_words(t, 1'b0);
    completed++;
    last_progress = cycle;
    if (!t.allowed) refused_seen++;
    if (t.axi_err) axi_err_seen++;
  endfunction

  // Read errors of one context may share one event, so we count them per
  // context: at least one event, and never more events than errors.
  function automatic void check_event();
    int found = -1;
    if (mem_err.code == ERR_AXI_RESPONSE && mem_err.detail[4] == 1'b0 && int'(mem_err.ctx) < NumCtx) begin
      rd_errors_seen[mem_err.ctx]++;
      events_seen++;
      if (rd_errors_seen[mem_err.ctx] > rd_errors_expected[mem_err.ctx] || mem_err.seg_num != '0 ||
          !(mem_err.detail[1:0] inside {AxiRespSlvErr, AxiRespDecErr})) begin
        fail($sformatf("unexpected read error event ctx %0d detail %h", mem_err.ctx, mem_err.detail
             ));
      end
      return;
    end
    foreach (expected_events[i]) begin
      if (found < 0 && expected_events[i].code == mem_err.code && expected_events[i].ctx == mem_err.ctx &&
          expected_events[i].detail == mem_err.detail) begin
        found = i;
      end
    end
    if (found < 0 || mem_err.seg_num != '0) begin
      fail($sformatf(
           "unexpected error event code %0d ctx %0d detail %h",
           mem_err.code,
           mem_err.ctx,
           mem_err.detail
           ));
    end else begin
      expected_events.delete(found);
      events_seen++;
    end
  endfunction

  function automatic void check_address_channel(bit is_read);
    int k;
    txn_t t;
    logic [AxiIdW-1:0] id = is_read ? arid : awid;
    addr_t addr = is_read ? araddr : awaddr;
    logic [7:0] len = is_read ? arlen : awlen;
    k = is_read ? rd_client_of(id) : wr_client_of(id);
    if (k < 0) begin
      fail($sformatf("%s with unknown ID %0d", is_read ? "AR" : "AW", id));
      return;
    end
    if (is_read ? rd_axi[k].size() == 0 : wr_axi[k].size() == 0) begin
      fail($sformatf(
           "%s ID %0d at %h with no request of that client", is_read ? "AR" : "AW", id, addr));
      return;
    end
    t = is_read ? rd_axi[k].pop_front() : wr_axi[k].pop_front();
    if (is_read) ar_client_count[k]++;
    else aw_client_count[k]++;
    if (t.req.store == STORE_STAGE) begin
      if (is_read) stage_ar++;
      else stage_aw++;
    end
    if (t.req.store inside {STORE_INPUT, STORE_QUEUE}) begin
      if (is_read) io_ar[t.req.store == STORE_QUEUE]++;
      else io_aw[t.req.store == STORE_QUEUE]++;
    end
    if (addr !== t.addr || len !== 8'(t.req.beats_m1)) begin
      fail($sformatf(
           "%s client %0d %s: seen address %h len %0d",
           is_read ? "AR" : "AW",
           k,
           describe(
               t
           ),
           addr,
           len
           ));
    end
    if (is_read) begin
      int c = int'(t.req.ctx);
      rd_axi_ctx[k].push_back(c);
      rd_out_ctx[c]++;
      rd_out_total++;
      if (k == RC_STAGE) rd_stage_ctx[c]++;
      if (rd_out_ctx[c] > max_rd_ctx) max_rd_ctx = rd_out_ctx[c];
      if (rd_out_ctx[c] - rd_stage_ctx[c] > max_rd_other)
        max_rd_other = rd_out_ctx[c] - rd_stage_ctx[c];
      if (rd_stage_ctx[c] > max_rd_stage) max_rd_stage = rd_stage_ctx[c];
      if (rd_out_total > max_rd_total) max_rd_total = rd_out_total;
    end else begin
      int c = int'(t.req.ctx);
      wr_axi_ctx[k].push_back(c);
      wr_out_ctx[c]++;
      wr_out_total++;
      if (k == WC_STAGE) wr_stage_ctx[c]++;
      if (wr_out_ctx[c] > max_wr_ctx) max_wr_ctx = wr_out_ctx[c];
      if (wr_out_ctx[c] - wr_stage_ctx[c] > max_wr_other)
        max_wr_other = wr_out_ctx[c] - wr_stage_ctx[c];
      if (wr_stage_ctx[c] > max_wr_stage) max_wr_stage = wr_stage_ctx[c];
      if (wr_out_total > max_wr_total) max_wr_total = wr_out_total;
    end
    if (addr_ctx(addr) != int'(t.req.ctx)) fail($sformatf("burst at %h outside its context", addr));
  endfunction

  task automatic drive_idle();
    rd_req_valid  <= '0;
    wr_req_valid  <= '0;
    wr_data_valid <= '0;
    mem_err_ready <= 1'b0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);

    if (!rst_n) begin
      since_reset <= 0;
      // nothing is taken while the reset is asserted; the power-up reset has
      // no edge, so the flops settle at the first clock
      if (cycle > 1 && (rd_req_ready != '0 || wr_req_ready != '0 || wr_data_ready != '0 || awvalid || wvalid ||
          arvalid || bready || rready || mem_err_valid || rd_data_valid != '0 || wr_done != '0)) begin
        fail("a ready or valid output is high during reset");
      end
    end else begin
      // AXI monitors
      if (arvalid && arready) check_address_channel(1'b1);
      if (awvalid && awready) check_address_channel(1'b0);
      if (rvalid && rready) begin
        int k, c;
        k = rd_client_of(rid);
        r_beats++;
        if (rlast && k >= 0 && rd_axi_ctx[k].size() != 0) begin
          c = rd_axi_ctx[k].pop_front();
          rd_out_ctx[c]--;
          rd_out_total--;
          if (k == RC_STAGE) rd_stage_ctx[c]--;
        end
      end
      if (wvalid && wready) w_beats++;
      if (bvalid && bready) begin
        int k, c;
        k = wr_client_of(bid);
        if (k >= 0 && wr_axi_ctx[k].size() != 0) begin
          c = wr_axi_ctx[k].pop_front();
          wr_out_ctx[c]--;
          wr_out_total--;
          if (k == WC_STAGE) wr_stage_ctx[c]--;
        end
      end
      // ready outputs rise one cycle after the release
      if (!rready && since_reset > 0) fail("rready low out of reset");
      since_reset <= since_reset + 1;
      if (rd_out_total > int'(MaxOutstanding) || wr_out_total > int'(MaxOutstanding)) begin
        fail("more than 32 bursts outstanding");
      end
      // the other clients of a BIP context share the whole quota
      for (int c = 0; c < NumCtx; c++) begin
        int other_part;
        other_part = int'(part_held[c] ? OtherQuota : Quota);
        if (rd_out_ctx[c] > int'(Quota) || wr_out_ctx[c] > int'(Quota) ||
            rd_stage_ctx[c] > int'(StageQuota) || wr_stage_ctx[c] > int'(StageQuota) ||
            rd_out_ctx[c] - rd_stage_ctx[c] > other_part ||
            wr_out_ctx[c] - wr_stage_ctx[c] > other_part) begin
          fail($sformatf(
               "context %0d above its quota: %0d reads %0d writes, %0d and %0d of them staging",
               c,
               rd_out_ctx[c],
               wr_out_ctx[c],
               rd_stage_ctx[c],
               wr_stage_ctx[c]
               ));
        end
        if ((rd_out_ctx[c] + wr_out_ctx[c]) > 0 && ctx_mem_idle[c]) begin
          fail($sformatf("context %0d idle with bursts outstanding", c));
        end
      end
      if (rd_out_ctx[0] - rd_stage_ctx[0] == int'(OtherQuota) && rd_out_ctx[1] > 0) begin
        quota_isolation_seen = 1'b1;
      end
      if (u_mem.u_rd.throttle) throttle_cycles++;

      // read clients
      if (!$onehot0(rd_data_valid)) fail("read data to two clients at once");
      rd_mark_expect = '0;
      wr_mark_expect = '0;
      for (int k = 0; k < NumRd; k++) begin
        if (rd_data_valid[k]) check_read_beat(k);
        if (rd_req_valid[k] && rd_req_ready[k]) on_read_accept(k);
        if (!(rd_req_valid[k] && !rd_req_ready[k])) begin
          if (rd_plan[k].size() != 0 && !chance(req_gap_pct)) begin
            rd_req_valid[k] <= 1'b1;
            rd_req[k] <= rd_plan[k][0].req;
          end else begin
            rd_req_valid[k] <= 1'b0;
          end
        end
      end

      // write clients: requests, then data in request order
      for (int k = 0; k < NumWr; k++) begin
        if (wr_done[k]) check_write_done(k);
        else if (wr_err[k]) fail($sformatf("write client %0d err without done", k));
        if (wr_req_valid[k] && wr_req_ready[k]) on_write_accept(k);
        if (wr_data_valid[k] && wr_data_ready[k]) begin
          txn_t t;
          t = wr_feed[k][0];
          if (wr_fed.exists(t.serial)) wr_fed[t.serial]++;
          else wr_fed[t.serial] = 1;
          if (wr_feed_beat[k] == t.req.beats_m1) begin
            wr_feed[k].pop_front();
            wr_feed_beat[k] = 0;
          end else begin
            wr_feed_beat[k]++;
          end
        end
        if (!(wr_req_valid[k] && !wr_req_ready[k])) begin
          if (wr_plan[k].size() != 0 && !chance(req_gap_pct)) begin
            wr_req_valid[k] <= 1'b1;
            wr_req[k] <= wr_plan[k][0].req;
            // data may go along with its request
            if (!wr_presented[k]) begin
              wr_feed[k].push_back(wr_plan[k][0]);
              wr_presented[k] = 1'b1;
            end
          end else begin
            wr_req_valid[k] <= 1'b0;
          end
        end
        if (!(wr_data_valid[k] && !wr_data_ready[k])) begin
          if (wr_feed[k].size() != 0 && !chance(data_gap_pct)) begin
            txn_t t;
            t = wr_feed[k][0];
            wr_data_valid[k] <= 1'b1;
            wr_data[k].data  <= t.data[wr_feed_beat[k]];
            wr_data[k].strb  <= t.strb[wr_feed_beat[k]];
            wr_data[k].last  <= (wr_feed_beat[k] == t.req.beats_m1);
          end else begin
            wr_data_valid[k] <= 1'b0;
          end
        end
      end

      // error marks
      if (rd_mark != rd_mark_expect || wr_mark != wr_mark_expect) begin
        fail($sformatf("error marks read %h write %h, expected %h and %h", rd_mark, wr_mark,
                       rd_mark_expect, wr_mark_expect));
      end
      if (rd_mark != '0 || wr_mark != '0) marks_seen++;

      // error events
      if (mem_err_valid && mem_err_ready) check_event();
      mem_err_ready <= chance(err_ready_pct);

      // new random requests
      for (int k = 0; k < NumRd; k++) begin
        if (plan_left != 0 && rd_active[k] && rd_plan[k].size() < 2 && chance(plan_pct)) begin
          if (plan_random(1'b1, k)) plan_left--;
        end
      end
      for (int k = 0; k < NumWr; k++) begin
        if (plan_left != 0 && wr_active[k] && wr_plan[k].size() < 2 && chance(plan_pct)) begin
          if (plan_random(1'b0, k)) plan_left--;
        end
      end

      if (busy() && cycle - last_progress > StallCycles) begin
        fail("no request completed for a long time");
      end
    end
  end

  function automatic bit busy();
    for (int k = 0; k < NumRd; k++) if (rd_plan[k].size() != 0 || rd_wait[k].size() != 0) return 1;
    for (int k = 0; k < NumWr; k++) if (wr_plan[k].size() != 0 || wr_wait[k].size() != 0) return 1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic drain();
    longint start = cycle;
    plan_left = 0;
    while (busy() || expected_events.size() != 0 || mem_err_valid) begin
      @(negedge clk);
      if (cycle - start > StallCycles) begin
        foreach (expected_events[i]) begin
          $display("missing event code %0d ctx %0d detail %h", expected_events[i].code,
                   expected_events[i].ctx, expected_events[i].detail);
        end
        fail("drain did not complete");
        break;
      end
    end
    repeat (8) @(negedge clk);
    if (ctx_mem_idle != '1) fail($sformatf("contexts not idle after drain: %b", ctx_mem_idle));
    if (expected_events.size() != 0) fail("expected error events missing");
    for (int c = 0; c < NumCtx; c++) begin
      if ((rd_errors_expected[c] != 0) != (rd_errors_seen[c] != 0)) begin
        fail($sformatf(
             "context %0d: %0d read errors, %0d read error events",
             c,
             rd_errors_expected[c],
             rd_errors_seen[c]
             ));
      end
      if (rd_errors_seen[c] < rd_errors_expected[c]) merged_events++;
    end
    rd_errors_expected = '{default: 0};
    rd_errors_seen = '{default: 0};
  endtask

  task automatic run_random(int unsigned requests);
    plan_left = requests;
    last_progress = cycle;
    while (plan_left != 0) @(negedge clk);
    drain();
  endtask

  // writes, then reads of the same words, then refusals at every window edge
  task automatic phase_directed();
    int k;
    $display("phase directed");
    for (int s = 0; s < 6; s++) begin
      for (int slot = 0; slot < 2; slot++) begin
        store_e store = store_e'(s);
        longint unsigned size = slot_size(store);
        void'(plan(1'b0, s, 0, store, slot[0], 0, 8));
        void'(plan(1'b0, s, 0, store, slot[0], 32'(size - 256), 8));
        void'(plan(1'b0, s, 1, store, slot[0], 32'(size / 2), 3));
      end
    end
    drain();
    for (int s = 0; s < 6; s++) begin
      for (int slot = 0; slot < 2; slot++) begin
        store_e store = store_e'(s);
        longint unsigned size = slot_size(store);
        k = s % NumRd;
        void'(plan(1'b1, k, 0, store, slot[0], 0, 8));
        void'(plan(1'b1, k, 0, store, slot[0], 32'(size - 256), 8));
        void'(plan(1'b1, k, 1, store, slot[0], 32'(size / 2), 4));
      end
    end
    drain();
    // refusals, each followed by an allowed request of the same client
    for (int dir = 0; dir < 2; dir++) begin
      bit is_read = (dir == 0);
      k = is_read ? 2 : 5;
      void'(plan(is_read, k, 0, STORE_SEGBUF, 1'b0, 32'(SegbufSlot), 1));
      void'(plan(is_read, k, 0, STORE_SEGBUF, 1'b0, 32'(SegbufSlot - 32), 2));
      void'(plan(is_read, k, 0, STORE_SEGBUF, 1'b0, 'h20, 2));
      void'(plan(is_read, k, 0, STORE_SEGBUF, 1'b0, 'h40, 3));
      void'(plan(is_read, k, 0, STORE_SEGBUF, 1'b0, 'h80, 3));
      void'(plan(is_read, k, 2, STORE_RING, 1'b0, 'h7E0, 1));
      void'(plan(is_read, k, 3, STORE_STAGE, 1'b0, 0, 1));
      void'(plan(is_read, k, 1, STORE_STAGE, 1'b1, 32'(StageSlot), 1));
      void'(plan(is_read, k, 2, STORE_STAGE, 1'b1, 32'(StageSlot - 256), 8));
      void'(plan(is_read, k, 5, STORE_COEF, 1'b0, 0, 1));
      void'(plan(is_read, k, 2, STORE_RING, 1'b0, 32'(RingSize), 1));
      void'(plan(is_read, k, 2, STORE_RING, 1'b0, 32'(RingSize - 256), 8));
      void'(plan(is_read, k, 1, STORE_CODED, 1'b1, 32'hFFFF_FFE0, 2));
      void'(plan(is_read, k, 3, STORE_RDTAB, 1'b1, 'h0F00, 8));
      void'(plan(is_read, k, 3, STORE_RDTAB, 1'b1, 'h1000, 1));
      void'(plan(is_read, k, 3, STORE_RDTAB, 1'b0, 'h1F00, 8));
      void'(plan(is_read, k, 0, STORE_COEF, 1'b1, 0, 1));
      void'(plan(is_read, k, 7, STORE_RING, 1'b0, 0, 1));
    end
    drain();
  endtask

  // The job queue clients in their own windows: every edge of an input window
  // and of a descriptor ring, the ring cut by the window end (context 3) and a
  // ring outside its window (context 2).
  task automatic phase_job_queues();
    $display("phase job queues");
    for (int c = 0; c < NumCtx; c++) begin
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_INPUT, 1'b0, 0, 8));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_INPUT, 1'b0, 32'(InSize - 256), 8));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_INPUT, 1'b0, 32'(InSize), 1));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h3E0, 1));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h7C0, 2));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h800, 1));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'hFE0, 1));
      void'(plan(1'b0, WC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h1000, 1));
    end
    drain();
    for (int c = 0; c < NumCtx; c++) begin
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_INPUT, 1'b0, 0, 8));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_INPUT, 1'b0, 32'(InSize - 256), 8));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_INPUT, 1'b0, 32'(InSize - 32), 2));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h3C0, 2));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h240, 2));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h7C0, 2));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h800, 2));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'hFC0, 2));
      void'(plan(1'b1, RC_JOBQ, CtxW'(c), STORE_QUEUE, 1'b0, 'h1000, 1));
    end
    drain();
  endtask

  // Read errors of one context share one event while its read bursts are in
  // flight; once they have all returned, the next error is logged again.
  task automatic phase_read_errors();
    $display("phase read errors");
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 4; k++) begin
        void'(plan(1'b1, k, 1, STORE_CODED, 1'b1, 32'(k * 256), 8));
      end
      while (busy() || mem_err_valid) @(negedge clk);
      repeat (8) @(negedge clk);
      if (rd_errors_expected[1] != 4 || rd_errors_seen[1] != 1) begin
        fail($sformatf(
             "round %0d: %0d read errors in flight together gave %0d events, expected 1",
             round,
             rd_errors_expected[1],
             rd_errors_seen[1]
             ));
      end
      drain();
    end
  endtask

  task automatic phase_random(string name, int unsigned requests, int unsigned bp,
                              int unsigned log_ready_pct = 100, int unsigned refusals = 4);
    $display("phase %s", name);
    u_model.set_backpressure(bp, bp, bp, bp, bp);
    u_model.interleave = 1'b1;
    req_gap_pct = bp;
    data_gap_pct = bp;
    err_ready_pct = log_ready_pct - bp / 2;
    refuse_pct = refusals;
    ring_pct = 10;
    min_beats = 1;
    max_beats = 8;
    ctx_mask = '1;
    plan_pct = 60;
    rd_active = '1;
    wr_active = '1;
    run_random(requests);
  endtask

  // quiet memory and every client of the contexts in the mask asking at once
  function automatic void set_flood(logic [NumCtx-1:0] mask, int unsigned beats);
    u_model.set_backpressure(0, 0, 0, 0, 0);
    u_model.interleave = 1'b0;
    req_gap_pct = 0;
    data_gap_pct = 0;
    err_ready_pct = 100;
    refuse_pct = 0;
    ring_pct = 0;
    min_beats = beats;
    max_beats = beats;
    ctx_mask = mask;
    plan_pct = 100;
    rd_active = '1;
    wr_active = '1;
  endfunction

  // the same in the work stores only, with the staging clients left to the phase
  function automatic void set_flood_work(logic [NumCtx-1:0] mask, int unsigned beats);
    set_flood(mask, beats);
    stage_pct = 0;
    io_pct = 0;
    rd_active[RC_STAGE] = 1'b0;
    wr_active[WC_STAGE] = 1'b0;
  endfunction

  // context 0 floods from every client but one; that one keeps context 1 busy
  task automatic phase_quota();
    $display("phase quota");
    set_flood(4'b0001, 8);
    max_rd_ctx = 0;
    max_wr_ctx = 0;
    max_rd_other = 0;
    max_wr_other = 0;
    max_wr_stage = 0;
    rd_done_client = '{default: 0};
    plan_left = 1200;
    fork
      begin
        // client 4 reads context 1 only
        while (plan_left != 0) begin
          @(negedge clk);
          if (rd_plan[4].size() < 2) begin
            void'(plan(1'b1, 4, 1, STORE_COEF, 1'(urand(2)), 32'(urand(48) * 256), 8));
          end
        end
      end
    join_none
    rd_active[4]  = 1'b0;
    last_progress = cycle;
    while (plan_left != 0) @(negedge clk);
    drain();
    $display("quota: most bursts of one context outstanding %0d reads %0d writes (quota %0d)",
             max_rd_ctx, max_wr_ctx, Quota);
    $display("quota: of the other clients %0d reads %0d writes (%0d), of staging %0d writes (%0d)",
             max_rd_other, max_wr_other, OtherQuota, max_wr_stage, StageQuota);
    $display("quota: context 1 reads completed by client 4 meanwhile %0d", rd_done_client[4]);
    if (max_rd_other != int'(OtherQuota) || max_wr_other != int'(OtherQuota) ||
        max_wr_stage != int'(StageQuota)) begin
      fail("quota never reached");
    end
    if (!quota_isolation_seen) fail("context 1 never had a read out while context 0 was at quota");
  endtask

  task automatic phase_throughput();
    longint c0, r0, w0;
    real r_util, w_util;
    $display("phase throughput");
    set_flood('1, 8);
    plan_left = 6000;
    last_progress = cycle;
    repeat (1000) @(negedge clk);
    max_rd_total = 0;
    max_wr_total = 0;
    c0 = cycle;
    r0 = r_beats;
    w0 = w_beats;
    ar_client_count = '{default: 0};
    aw_client_count = '{default: 0};
    repeat (4000) @(negedge clk);
    $display("throughput: AR bursts per read client %s, AW bursts per write client %s", counts(
             ar_client_count), counts(aw_client_count));
    r_util = real'(r_beats - r0) / real'(cycle - c0);
    w_util = real'(w_beats - w0) / real'(cycle - c0);
    $display("throughput: R %.3f beats/clk, W %.3f beats/clk over %0d cycles", r_util, w_util,
             cycle - c0);
    $display("throughput: most bursts in flight %0d reads, %0d writes", max_rd_total, max_wr_total);
    drain();
    if (r_util < 0.9 || w_util < 0.9) fail("channel utilization below 0.9 beats per clock");
    // default weights give vdwt and treeprep four grants for one of rda
    if (ar_client_count[RC_VDWT] < 2 * ar_client_count[RC_RDA] ||
        aw_client_count[WC_HDWT] < 2 * aw_client_count[WC_RDA]) begin
      fail("arbitration shares do not follow the weights");
    end
  endtask

  // A BIL line at one sample a clock makes a single-beat staging write every
  // 16 clocks, and at NB 1 an 8-beat staging read as often. Every other client
  // floods the same context, so its part of the quota stays full, and the
  // staging requests must still be taken as they come.
  task automatic phase_stage_rate();
    localparam int unsigned Period = 16;
    localparam int unsigned Window = 16_384;
    int unsigned rd_backlog = 0, wr_backlog = 0;
    int unsigned rd_issued = 0, wr_issued = 0;
    int unsigned rd_taken, wr_taken;
    real rd_trip, wr_trip;
    $display("phase stage rate");
    set_flood_work(4'b0001, 2);
    max_rd_other = 0;
    max_wr_other = 0;
    max_rd_stage = 0;
    max_wr_stage = 0;
    plan_left = 1_000_000;
    last_progress = cycle;
    repeat (2000) @(negedge clk);

    stage_trip_sum = '{0, 0};
    stage_trip_max = '{0, 0};
    stage_trips = '{0, 0};
    for (int unsigned n = 0; n < Window / Period; n++) begin
      if (!plan(1'b0, WC_STAGE, 0, STORE_STAGE, 1'b0, 32'((n * 32) % StageSlot), 1)) begin
        fail("staging write not planned");
      end
      if (!plan(1'b1, RC_STAGE, 0, STORE_STAGE, 1'b1, 32'((n * 256) % StageSlot), 8)) begin
        fail("staging read not planned");
      end
      wr_issued++;
      rd_issued++;
      repeat (Period) begin
        @(negedge clk);
        if (rd_plan[RC_STAGE].size() > rd_backlog) rd_backlog = rd_plan[RC_STAGE].size();
        if (wr_plan[WC_STAGE].size() > wr_backlog) wr_backlog = wr_plan[WC_STAGE].size();
      end
      if (wr_backlog > 2 || rd_backlog > 2) begin
        fail($sformatf(
             "staging requests wait behind the other clients: %0d writes and %0d reads queued after %0d periods, staging has %0d writes and %0d reads in flight",
             wr_plan[WC_STAGE].size(),
             rd_plan[RC_STAGE].size(),
             n + 1,
             wr_stage_ctx[0],
             rd_stage_ctx[0]
             ));
      end
    end
    rd_taken = rd_issued - rd_plan[RC_STAGE].size();
    wr_taken = wr_issued - wr_plan[WC_STAGE].size();
    rd_trip  = real'(stage_trip_sum[1]) / real'(stage_trips[1] > 0 ? stage_trips[1] : 1);
    wr_trip  = real'(stage_trip_sum[0]) / real'(stage_trips[0] > 0 ? stage_trips[0] : 1);
    drain();

    $display("stage rate: %0d of %0d staging writes and %0d of %0d reads taken in %0d cycles",
             wr_taken, wr_issued, rd_taken, rd_issued, Window);
    $display("stage rate: most staging requests waiting %0d writes %0d reads", wr_backlog,
             rd_backlog);
    $display(
        "stage rate: most bursts of the context in flight, other clients %0d reads %0d writes, staging %0d reads %0d writes",
        max_rd_other, max_wr_other, max_rd_stage, max_wr_stage);
    $display(
        "stage rate: staging round trip %.1f cycles mean %0d most for writes, %.1f and %0d for reads",
        wr_trip, stage_trip_max[0], rd_trip, stage_trip_max[1]);
    $display(
        "stage rate: at that trip the staging part alone covers %.2f write and %.2f read bursts per 16 cycles",
        real'(StageQuota) * 16.0 / wr_trip, real'(StageQuota) * 16.0 / rd_trip);
    if (max_rd_other != int'(OtherQuota) || max_wr_other != int'(OtherQuota)) begin
      fail("the other clients never filled their part of the quota");
    end
  endtask

  // a job start that lays a context out in the other order
  task automatic set_order(int c, bit bil);
    bil_ctx[c] = bil;
    layout[c].needed = 32'(bil ? NeededBil : Needed);
    layout_change[c] = 1'b1;
    @(negedge clk);
    layout_change[c] = 1'b0;
  endtask

  // Context 0 is laid out as BIP, so its staging slots go and its other
  // clients may keep all 24 bursts of each direction in flight. They flood it
  // alone with 2-beat bursts, as the reads of a segment at W 16 and NB 2 come,
  // and we count the read bursts that return in a 2,048-clock segment period.
  // Then it is laid out as BIL again under the same load, and once the bursts
  // of before have returned its other clients must keep to their part.
  task automatic phase_bip_quota();
    localparam int unsigned Period = 2048;
    localparam int unsigned Periods = 4;
    localparam int unsigned Settle = 2000;
    int unsigned rd_bursts;
    $display("phase BIP quota");
    part_held[0] = 1'b0;
    set_order(0, 1'b0);
    repeat (5 * NumCtx + 10) @(negedge clk);
    set_flood_work(4'b0001, 2);
    plan_left = 1_000_000;
    last_progress = cycle;
    repeat (1000) @(negedge clk);

    max_rd_other = 0;
    max_wr_other = 0;
    rd_done_client = '{default: 0};
    repeat (Periods * Period) @(negedge clk);
    rd_bursts = 0;
    foreach (rd_done_client[k]) rd_bursts += rd_done_client[k];
    $display("bip quota: most bursts of the context in flight %0d reads %0d writes (quota %0d)",
             max_rd_other, max_wr_other, Quota);
    $display("bip quota: %0d read bursts of 2 beats return in a %0d-clock period, memory %0d clocks",
             rd_bursts / Periods, Period, Latency);
    if (max_rd_other != int'(Quota) || max_wr_other != int'(Quota)) begin
      fail($sformatf("the BIP context kept at most %0d reads and %0d writes in flight, its quota is %0d",
                     max_rd_other, max_wr_other, Quota));
    end

    set_order(0, 1'b1);
    repeat (Settle) @(negedge clk);
    part_held[0] = 1'b1;
    max_rd_other = 0;
    max_wr_other = 0;
    repeat (Settle) @(negedge clk);
    drain();
    $display("bip quota: laid out as BIL under load, most bursts of the other clients in flight %0d reads %0d writes (part %0d)",
             max_rd_other, max_wr_other, OtherQuota);
    if (max_rd_other != int'(OtherQuota) || max_wr_other != int'(OtherQuota)) begin
      fail("the other clients did not fill their part after the context turned BIL");
    end
  endtask

  // A context is re-enabled with its region elsewhere while the block runs.
  // The firewall table follows within one sweep of 5 * NumCtx + 5 cycles.
  task automatic phase_move_region();
    $display("phase move region");
    region[2].work_base = region[2].work_base + 40'h1_0000_3000;
    region[2].ring_base = region[2].ring_base + 40'h1_0000_0100;
    region[2].work_size = 32'(NeededBil - 'h3000);
    layout_change[2] = 1'b1;
    @(negedge clk);
    layout_change[2] = 1'b0;
    repeat (5 * NumCtx + 10) @(negedge clk);
    phase_random("after the move", 1500, 10);
  endtask

  // A job start lays out a running context anew, and its first bursts come
  // at once. We grow the region of context 3 just after the sweep has passed
  // its RD table, so the table is a whole sweep behind, and send a read and a
  // write to the part that the change brought in. Both must wait for the new
  // limits and be served, not refused.
  task automatic phase_change_running();
    $display("phase change while running");
    do @(negedge clk); while (u_mem.u_window.index_q != 5'(3 * 5 + 3 + 1));
    region[3].work_size = 32'(Needed);
    layout_change[3] = 1'b1;
    if (!plan(1'b1, 2, 3, STORE_RDTAB, 1'b1, 'h1F00, 8)) fail("read after the change not planned");
    if (!plan(1'b0, 5, 3, STORE_RDTAB, 1'b1, 'h1E00, 8)) fail("write after the change not planned");
    @(negedge clk);
    layout_change[3] = 1'b0;
    drain();
    region[3].work_size = 32'(Needed - 'h1000);
    layout_change[3] = 1'b1;
    @(negedge clk);
    layout_change[3] = 1'b0;
    repeat (5 * NumCtx + 10) @(negedge clk);
  endtask

  // forget everything in flight; words of unfinished writes become unknown
  function automatic void flush_after_reset();
    for (int k = 0; k < NumWr; k++) begin
      foreach (wr_wait[k][i]) begin
        txn_t t = wr_wait[k][i];
        if (t.allowed) begin
          for (int b = 0; b <= int'(t.req.beats_m1); b++) unknown[word_of(t.addr, b)] = 1'b1;
        end
      end
      wr_plan[k].delete();
      wr_feed[k].delete();
      wr_wait[k].delete();
      wr_axi[k].delete();
      wr_axi_ctx[k].delete();
      wr_feed_beat[k] = 0;
      wr_presented[k] = 1'b0;
    end
    for (int k = 0; k < NumRd; k++) begin
      rd_plan[k].delete();
      rd_wait[k].delete();
      rd_axi[k].delete();
      rd_axi_ctx[k].delete();
      rd_beat[k] = 0;
    end
    reading.delete();
    writing.delete();
    wr_fed.delete();
    stage_accept[0].delete();
    stage_accept[1].delete();
    expected_events.delete();
    rd_errors_expected = '{default: 0};
    rd_errors_seen = '{default: 0};
    rd_out_ctx = '{default: 0};
    wr_out_ctx = '{default: 0};
    rd_stage_ctx = '{default: 0};
    wr_stage_ctx = '{default: 0};
    rd_out_total = 0;
    wr_out_total = 0;
  endfunction

  task automatic phase_reset(int unsigned round);
    int unsigned wait_cycles = 300 + urand(2500);
    $display("phase reset %0d after %0d cycles", round, wait_cycles);
    u_model.set_backpressure(20, 20, 20, 20, 20);
    u_model.interleave = 1'b1;
    req_gap_pct = 20;
    data_gap_pct = 20;
    err_ready_pct = 90;
    refuse_pct = 4;
    ring_pct = 10;
    min_beats = 1;
    max_beats = 8;
    ctx_mask = '1;
    plan_pct = 60;
    rd_active = '1;
    wr_active = '1;
    plan_left = 100000;
    repeat (wait_cycles) @(negedge clk);
    plan_left = 0;
    rst_n = 1'b0;
    drive_idle();
    flush_after_reset();
    repeat (3) @(negedge clk);
    // an access of each direction in the first cycle after the release
    rst_n = 1'b1;
    void'(plan(1'b1, 1, 2, STORE_COEF, 1'b0, 'h100, 4));
    void'(plan(1'b0, 3, 1, STORE_RDTAB, 1'b1, 'h200, 2));
    rd_req_valid[1] = 1'b1;
    rd_req[1] = rd_plan[1][0].req;
    wr_req_valid[3] = 1'b1;
    wr_req[3] = wr_plan[3][0].req;
    wr_feed[3].push_back(wr_plan[3][0]);
    wr_presented[3] = 1'b1;
    last_progress   = cycle;
    run_random(400);
  endtask

  task automatic check_memory();
    int unsigned compared = 0;
    foreach (shadow[w]) begin
      if (!unknown.exists(w)) begin
        if (u_model.peek(addr_t'(w << 5)) !== shadow[w]) begin
          fail($sformatf(
               "memory word %h: expected %h seen %h",
               w << 5,
               shadow[w],
               u_model.peek(
                   addr_t'(w << 5)
               )
               ));
        end
        compared++;
      end
    end
    foreach (u_model.mem[w]) begin
      if (!shadow.exists(w) && !unknown.exists(w)) begin
        fail($sformatf("memory word %h written by no completed write", w << 5));
      end
    end
    if (u_model.protocol_errors != 0) fail("the memory model saw protocol errors");
    $display("memory: %0d words compared, %0d requests completed, %0d refused, %0d AXI errors",
             compared, completed, refused_seen, axi_err_seen);
  endtask

  task automatic final_checks();
    check_memory();
    $display("error marks: %0d clocks with a store slot marked", marks_seen);
    if (marks_seen == 0) fail("no error mark seen");
    $display(
        "reads: %0d beats compared with the scoreboard, grants held %0d cycles for local answers",
        beats_checked, throttle_cycles);
    $display("events: %0d error events matched, %0d drains with merged read error events",
             events_seen, merged_events);
    $display("staging: %0d AR and %0d AW bursts in staging slots, %0d staging requests refused",
             stage_ar, stage_aw, stage_refused);
    if (stage_ar == 0 || stage_aw == 0 || stage_refused == 0) begin
      fail("the staging store was not reached both ways, or never refused");
    end
    $display("job queues: %0d/%0d AR and %0d/%0d AW bursts in input windows/descriptor rings, %0d refused, %0d descriptor reads with an error and no event",
             io_ar[0], io_ar[1], io_aw[0], io_aw[1], io_refused, quiet_errors);
    if (io_ar[0] == 0 || io_ar[1] == 0 || io_aw[0] == 0 || io_aw[1] == 0 || io_refused < 8 ||
        quiet_errors == 0) begin
      fail("the input windows and descriptor rings were not reached both ways, or seldom refused");
    end
  endtask

  initial begin
    longint unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h2545_F491_4F6C_DD1D ^ (seed * 64'h9E37_79B9_7F4A_7C15);
    if (rng_state == 0) rng_state = 1;
    $display("tb_mem seed %0d", seed);

    set_regions();
    rd_req_valid = '0;
    rd_req = '0;
    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    mem_err_ready = 1'b0;
    rd_out_ctx = '{default: 0};
    wr_out_ctx = '{default: 0};
    rd_stage_ctx = '{default: 0};
    wr_stage_ctx = '{default: 0};
    rd_errors_expected = '{default: 0};
    rd_errors_seen = '{default: 0};
    rd_beat = '{default: 0};
    wr_feed_beat = '{default: 0};
    wr_presented = '{default: 0};

    // preload the coefficient stores
    for (int c = 0; c < NumCtx; c++) begin
      for (int w = 0; w < int'(2 * CoefSlot / 32); w++) begin
        addr_t addr;
        logic [AxiDataW-1:0] data;
        addr = region[c].work_base + addr_t'(CoefBase) + addr_t'(w * 32);
        data = rand_word();
        u_model.preload(addr, data);
        shadow[word_of(addr, 0)] = data;
      end
    end

    add_error_range(region[1].work_base + addr_t'(CodedBase + CodedSlot),
                    region[1].work_base + addr_t'(CodedBase + 2 * CodedSlot), AxiRespSlvErr);
    add_error_range(region[2].work_base + addr_t'(SegbufBase + SegbufSlot),
                    region[2].work_base + addr_t'(SegbufBase + SegbufSlot + 'h1000), AxiRespDecErr);
    add_error_range(queue_cfg[1].queue_base + 40'h200, queue_cfg[1].queue_base + 40'h400,
                    AxiRespSlvErr);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if ($test$plusargs("test=stage_rate")) begin
      phase_stage_rate();
      check_memory();
    end else if ($test$plusargs("test=bip_quota")) begin
      phase_bip_quota();
      check_memory();
    end else begin
      phase_directed();
      phase_job_queues();
      phase_read_errors();
      phase_random("random", 3000, 0);
      phase_random("backpressure", 3000, 35);
      phase_random("slow error log", 1500, 10, 8, 10);
      phase_quota();
      phase_throughput();
      phase_move_region();
      phase_change_running();
      for (int round = 0; round < 3; round++) phase_reset(round);
      phase_random("after reset", 1000, 15);
      final_checks();
    end
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
