// AXI4 slave memory model for testbenches
//
// Each burst is answered a fixed latency after its address (or one drawn per
// burst from a range set by set_latency), responses of different IDs in random
// order and those of one ID in order. A low rst_ni
// forgets every transaction in flight but keeps the memory contents, as a
// controller port reset together with the master would. Error responses come
// from address ranges or from counted bursts of one ID, both off by default.
// A write answered with an error writes nothing. Memory never written reads as
// zero, or with set_stale as data of its own, fixed per address. An ID given
// windows with add_window must keep every burst inside one of them.

module ith_axi_mem_model #(
    parameter int unsigned IdW            = 6,
    parameter int unsigned AddrW          = 40,
    parameter int unsigned DataW          = 256,
    parameter int unsigned Latency        = 115,
    parameter int unsigned MaxOutstanding = 32,
    parameter int unsigned MaxBeats       = 256,
    // expected AxCACHE and AxPROT, or -1 for no check
    parameter int          ExpectCache    = -1,
    parameter int          ExpectProt     = -1,
    parameter string       Name           = "axi_mem"
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [    IdW-1:0] s_axi_awid_i,
    input  logic [  AddrW-1:0] s_axi_awaddr_i,
    input  logic [        7:0] s_axi_awlen_i,
    input  logic [        2:0] s_axi_awsize_i,
    input  logic [        1:0] s_axi_awburst_i,
    input  logic [        3:0] s_axi_awcache_i,
    input  logic [        2:0] s_axi_awprot_i,
    input  logic               s_axi_awvalid_i,
    output logic               s_axi_awready_o,
    input  logic [  DataW-1:0] s_axi_wdata_i,
    input  logic [DataW/8-1:0] s_axi_wstrb_i,
    input  logic               s_axi_wlast_i,
    input  logic               s_axi_wvalid_i,
    output logic               s_axi_wready_o,
    output logic [    IdW-1:0] s_axi_bid_o,
    output logic [        1:0] s_axi_bresp_o,
    output logic               s_axi_bvalid_o,
    input  logic               s_axi_bready_i,
    input  logic [    IdW-1:0] s_axi_arid_i,
    input  logic [  AddrW-1:0] s_axi_araddr_i,
    input  logic [        7:0] s_axi_arlen_i,
    input  logic [        2:0] s_axi_arsize_i,
    input  logic [        1:0] s_axi_arburst_i,
    input  logic [        3:0] s_axi_arcache_i,
    input  logic [        2:0] s_axi_arprot_i,
    input  logic               s_axi_arvalid_i,
    output logic               s_axi_arready_o,
    output logic [    IdW-1:0] s_axi_rid_o,
    output logic [  DataW-1:0] s_axi_rdata_o,
    output logic [        1:0] s_axi_rresp_o,
    output logic               s_axi_rlast_o,
    output logic               s_axi_rvalid_o,
    input  logic               s_axi_rready_i
);

  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned BeatSize = $clog2(StrbW);
  localparam logic [1:0] RespOkay = 2'b00;

  typedef logic [AddrW-1:0] addr_t;
  typedef longint unsigned word_t;

  typedef struct {
    logic [IdW-1:0] id;
    addr_t          addr;
    int unsigned    beats;
    int unsigned    sent;
    longint         due;
    logic [1:0]     resp;
  } rd_txn_t;

  typedef struct {
    logic [IdW-1:0] id;
    addr_t          addr;
    int unsigned    beats;
  } aw_txn_t;

  typedef struct {
    logic [IdW-1:0] id;
    longint         due;
    logic [1:0]     resp;
  } b_txn_t;

  typedef struct {
    addr_t      low;
    addr_t      high;
    logic [1:0] resp;
    bit         reads;
    bit         writes;
  } err_range_t;

  // bursts first to first + count - 1 of one ID and direction, counted from 1
  typedef struct {
    logic [IdW-1:0] id;
    bit             write;
    int unsigned    first;
    int unsigned    count;
    logic [1:0]     resp;
    int unsigned    seen;
  } err_burst_t;

  typedef struct {
    int             owner;
    logic [IdW-1:0] id;
    addr_t          low;
    addr_t          high;
  } window_t;

  // memory, one entry per word index
  logic [DataW-1:0] mem[word_t];

  // knobs, in percent
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned ar_stall_pct = 0;
  int unsigned r_gap_pct = 0;
  int unsigned b_gap_pct = 0;
  bit reorder = 1'b1;
  bit interleave = 1'b0;

  // statistics and checks
  int unsigned protocol_errors = 0;
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned ar_bursts = 0;
  longint unsigned aw_bursts = 0;
  int unsigned max_reads = 0;
  int unsigned max_writes = 0;

  err_range_t err_ranges[$];
  err_burst_t err_bursts[$];
  int unsigned burst_errors = 0;

  // unwritten words read as a hash of their index and this salt
  bit stale = 1'b0;
  longint unsigned stale_salt = 0;

  // address windows by ID, and the bursts found outside them
  window_t windows[$];
  int unsigned window_misses = 0;
  string first_window_miss = "";

  // latency range drawn per burst, 0 keeps the Latency parameter
  int unsigned latency_low = 0;
  int unsigned latency_high = 0;
  rd_txn_t rd_q[$];
  aw_txn_t aw_q[$];
  b_txn_t b_q[$];
  logic [DataW-1:0] w_data_q[$];
  logic [StrbW-1:0] w_strb_q[$];
  int unsigned w_burst_q[$];
  int unsigned w_open;
  int unsigned writes_open;
  int r_cur;
  int b_cur;
  longint cycle;

  // payloads held by a stalled master
  logic aw_hold_q, w_hold_q, ar_hold_q;
  logic [IdW+AddrW+8+3+2+4+3-1:0] aw_held_q, ar_held_q;
  logic [DataW+StrbW:0] w_held_q;

  // random numbers, seeded by +seed and the instance name
  longint unsigned rng_state;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (next_random() % 100) < pct;
  endfunction

  initial begin
    longint unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
    for (int i = 0; i < Name.len(); i++) rng_state = rng_state * 31 + longint'(Name[i]);
    if (rng_state == 0) rng_state = 1;
  end

  // testbench access

  function automatic word_t word_index(addr_t addr);
    return word_t'(addr >> BeatSize);
  endfunction

  function automatic void preload(addr_t addr, logic [DataW-1:0] data);
    mem[word_index(addr)] = data;
  endfunction

  // A class method, because Verilator inlines module functions into every
  // caller, and peek has thousands of callers in the top bench.
  class stale_words;
    static function logic [DataW-1:0] word(longint unsigned index, longint unsigned salt);
      logic [DataW-1:0] result;
      longint unsigned value;
      result = '0;
      for (int part = 0; part < (DataW + 63) / 64; part++) begin
        value = (index * 64'd8 + longint'(part)) ^ salt;
        value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
        value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
        value ^= value >> 31;
        result |= DataW'(value) << (part * 64);
      end
      return result;
    endfunction
  endclass

  function automatic logic [DataW-1:0] stale_word(word_t index);
    return stale_words::word(longint'(index), stale_salt);
  endfunction

  function automatic logic [DataW-1:0] peek(addr_t addr);
    if (mem.exists(word_index(addr))) return mem[word_index(addr)];
    if (stale) return stale_word(word_index(addr));
    return '0;
  endfunction

  // Unwritten words then read as data a real memory would hold from earlier
  // use, so that nothing relies on a zeroed work region.
  function automatic void set_stale(bit on);
    stale = on;
    stale_salt = rng_state;
  endfunction

  function automatic bit written(addr_t addr);
    return mem.exists(word_index(addr)) != 0;
  endfunction

  function automatic void add_error_range(addr_t low, addr_t high, logic [1:0] resp, bit reads,
                                          bit writes);
    err_range_t range;
    range.low = low;
    range.high = high;
    range.resp = resp;
    range.reads = reads;
    range.writes = writes;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    err_ranges.delete();
  endfunction

  function automatic void set_latency(int unsigned low, int unsigned high);
    latency_low  = low;
    latency_high = high < low ? low : high;
  endfunction

  function automatic longint burst_latency();
    if (latency_low == 0) return longint'(Latency);
    return longint'(latency_low + int'(next_random() % (latency_high - latency_low + 1)));
  endfunction

  function automatic void clear_burst_errors();
    err_bursts.delete();
  endfunction

  function automatic void add_burst_error(logic [IdW-1:0] id, bit write, int unsigned first,
                                          int unsigned count, logic [1:0] resp);
    err_burst_t rule;
    rule.id = id;
    rule.write = write;
    rule.first = first;
    rule.count = count;
    rule.resp = resp;
    rule.seen = 0;
    err_bursts.push_back(rule);
  endfunction

  // counts the burst against every rule of its ID and direction
  function automatic logic [1:0] burst_response(logic [IdW-1:0] id, bit write,
                                                logic [1:0] resp);
    foreach (err_bursts[i]) begin
      if (err_bursts[i].id != id || err_bursts[i].write != write) continue;
      err_bursts[i].seen++;
      if (err_bursts[i].seen >= err_bursts[i].first &&
          err_bursts[i].seen < err_bursts[i].first + err_bursts[i].count) begin
        burst_errors++;
        resp = err_bursts[i].resp;
      end
    end
    return resp;
  endfunction

  function automatic void set_backpressure(int unsigned aw, int unsigned w, int unsigned ar,
                                           int unsigned r, int unsigned b);
    aw_stall_pct = aw;
    w_stall_pct = w;
    ar_stall_pct = ar;
    r_gap_pct = r;
    b_gap_pct = b;
  endfunction

  function automatic int unsigned reads_open();
    return rd_q.size();
  endfunction

  function automatic int unsigned writes_in_flight();
    return writes_open;
  endfunction

  // the response of a burst follows the range holding its first byte
  function automatic logic [1:0] response(addr_t addr, bit is_read);
    foreach (err_ranges[i]) begin
      if (addr >= err_ranges[i].low && addr < err_ranges[i].high &&
          (is_read ? err_ranges[i].reads : err_ranges[i].writes)) begin
        return err_ranges[i].resp;
      end
    end
    return RespOkay;
  endfunction

  // windows of one owner, a context of the bench, for one ID, each [low, high)
  function automatic void add_window(int owner, logic [IdW-1:0] id, addr_t low, addr_t high);
    windows.push_back(window_t'{owner: owner, id: id, low: low, high: high});
  endfunction

  function automatic void clear_windows(int owner);
    windows = windows.find(w) with (w.owner != owner);
  endfunction

  // A miss is counted and printed, not raised as an error, so that the run goes
  // on to its own checks and reports every miss.
  function automatic void check_window(string channel, logic [IdW-1:0] id, addr_t addr,
                                       logic [7:0] len);
    addr_t last = addr + addr_t'((int'(len) + 1) * StrbW);
    int nearest = -1;
    string text;
    foreach (windows[i]) begin
      if (windows[i].id != id) continue;
      if (addr >= windows[i].low && last <= windows[i].high) return;
      if (windows[i].low <= addr && (nearest < 0 || windows[i].low > windows[nearest].low))
        nearest = i;
    end
    if (nearest < 0) begin
      foreach (windows[i]) if (windows[i].id == id) nearest = i;
      if (nearest < 0) return;
    end
    text = $sformatf("%s ID %0d at %h of %0d beats, outside the slot of context %0d at %h to %h",
                     channel, id, addr, int'(len) + 1, windows[nearest].owner,
                     windows[nearest].low, windows[nearest].high);
    window_misses++;
    if (window_misses == 1) first_window_miss = text;
    if (window_misses <= 10) $display("%s: slot miss: %s", Name, text);
  endfunction

  function automatic void fail(string what);
    protocol_errors++;
    $error("%s: %s", Name, what);
  endfunction

  function automatic void check_address(string channel, addr_t addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot);
    longint unsigned first, last;
    if (size != 3'(BeatSize)) fail($sformatf("%s size %0d, expected %0d", channel, size, BeatSize));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d, only INCR is served", channel, burst));
    if (int'(len) + 1 > MaxBeats) fail($sformatf("%s length %0d beats", channel, len + 1));
    if ((addr & addr_t'(StrbW - 1)) != 0)
      fail($sformatf("%s address %h not aligned", channel, addr));
    first = longint'(addr);
    last  = first + (longint'(len) + 1) * StrbW - 1;
    if ((first >> 12) != (last >> 12))
      fail($sformatf("%s burst at %h crosses 4 KiB", channel, addr));
    if (ExpectCache >= 0 && int'(cache) != ExpectCache)
      fail($sformatf("%s cache %b, expected %b", channel, cache, 4'(ExpectCache)));
    if (ExpectProt >= 0 && int'(prot) != ExpectProt)
      fail($sformatf("%s prot %0d, expected %0d", channel, prot, ExpectProt));
  endfunction

  // oldest entry of each ID that is due, picked at random when reordering
  function automatic int pick_read();
    int candidates[$];
    bit seen[logic [IdW-1:0]];
    if (!interleave && r_cur >= 0 && rd_q[r_cur].sent != 0) return r_cur;
    foreach (rd_q[i]) begin
      if (!seen.exists(rd_q[i].id)) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[next_random()%candidates.size()];
  endfunction

  function automatic int pick_b();
    int candidates[$];
    bit seen[logic [IdW-1:0]];
    foreach (b_q[i]) begin
      if (!seen.exists(b_q[i].id)) begin
        seen[b_q[i].id] = 1'b1;
        if (b_q[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[next_random()%candidates.size()];
  endfunction

  function automatic void commit_writes();
    while (aw_q.size() != 0 && w_burst_q.size() != 0) begin
      aw_txn_t aw;
      b_txn_t b;
      int unsigned beats;
      aw = aw_q.pop_front();
      beats = w_burst_q.pop_front();
      if (beats != aw.beats) begin
        fail(
            $sformatf(
            "W burst of %0d beats for AW id %0d at %h of %0d beats", beats, aw.id, aw.addr, aw.beats
            ));
      end
      b.id   = aw.id;
      b.resp = burst_response(aw.id, 1'b1, response(aw.addr, 1'b0));
      b.due  = cycle + burst_latency() - 1;
      for (int unsigned k = 0; k < beats; k++) begin
        logic [DataW-1:0] data;
        logic [StrbW-1:0] strb;
        data = w_data_q.pop_front();
        strb = w_strb_q.pop_front();
        if (b.resp == RespOkay) begin
          word_t index;
          logic [DataW-1:0] word;
          index = word_index(aw.addr) + k;
          word  = mem.exists(index) ? mem[index] : (stale ? stale_word(index) : '0);
          for (int unsigned byte_index = 0; byte_index < StrbW; byte_index++) begin
            if (strb[byte_index]) word[byte_index*8+:8] = data[byte_index*8+:8];
          end
          mem[index] = word;
        end
      end
      b_q.push_back(b);
    end
  endfunction

  function automatic void forget_all();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_burst_q.delete();
    w_open = 0;
    writes_open = 0;
    r_cur = -1;
    b_cur = -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forget_all();
      s_axi_awready_o <= 1'b0;
      s_axi_wready_o  <= 1'b0;
      s_axi_arready_o <= 1'b0;
      s_axi_rvalid_o  <= 1'b0;
      s_axi_bvalid_o  <= 1'b0;
      s_axi_rid_o     <= '0;
      s_axi_rdata_o   <= '0;
      s_axi_rresp_o   <= '0;
      s_axi_rlast_o   <= 1'b0;
      s_axi_bid_o     <= '0;
      s_axi_bresp_o   <= '0;
      aw_hold_q       <= 1'b0;
      w_hold_q        <= 1'b0;
      ar_hold_q       <= 1'b0;
    end else begin
      logic [IdW+AddrW+8+3+2+4+3-1:0] aw_now, ar_now;
      logic [DataW+StrbW:0] w_now;
      logic r_stall, b_stall;
      cycle++;

      // stability of stalled master payloads
      aw_now = {
        s_axi_awid_i,
        s_axi_awaddr_i,
        s_axi_awlen_i,
        s_axi_awsize_i,
        s_axi_awburst_i,
        s_axi_awcache_i,
        s_axi_awprot_i
      };
      ar_now = {
        s_axi_arid_i,
        s_axi_araddr_i,
        s_axi_arlen_i,
        s_axi_arsize_i,
        s_axi_arburst_i,
        s_axi_arcache_i,
        s_axi_arprot_i
      };
      w_now = {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i};
      if (aw_hold_q && (!s_axi_awvalid_i || aw_now != aw_held_q)) fail("AW changed while stalled");
      if (ar_hold_q && (!s_axi_arvalid_i || ar_now != ar_held_q)) fail("AR changed while stalled");
      if (w_hold_q && (!s_axi_wvalid_i || w_now != w_held_q)) fail("W changed while stalled");
      if ($isunknown(
              {s_axi_awvalid_i, s_axi_wvalid_i, s_axi_arvalid_i, s_axi_rready_i, s_axi_bready_i}
          )) begin
        fail("unknown valid or ready");
      end
      aw_hold_q <= s_axi_awvalid_i && !s_axi_awready_o;
      ar_hold_q <= s_axi_arvalid_i && !s_axi_arready_o;
      w_hold_q  <= s_axi_wvalid_i && !s_axi_wready_o;
      aw_held_q <= aw_now;
      ar_held_q <= ar_now;
      w_held_q  <= w_now;

      // write address and data
      if (s_axi_awvalid_i && s_axi_awready_o) begin
        aw_txn_t aw;
        check_address("AW", s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i,
                      s_axi_awcache_i, s_axi_awprot_i);
        check_window("AW", s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i);
        aw.id = s_axi_awid_i;
        aw.addr = s_axi_awaddr_i;
        aw.beats = int'(s_axi_awlen_i) + 1;
        aw_q.push_back(aw);
        writes_open++;
        aw_bursts++;
        if (writes_open > max_writes) max_writes = writes_open;
      end
      if (s_axi_wvalid_i && s_axi_wready_o) begin
        w_data_q.push_back(s_axi_wdata_i);
        w_strb_q.push_back(s_axi_wstrb_i);
        w_open++;
        w_beats++;
        if (w_open > MaxBeats) fail("W burst longer than the longest burst");
        if (s_axi_wlast_i) begin
          w_burst_q.push_back(w_open);
          w_open = 0;
        end
      end
      commit_writes();

      // write responses
      if (s_axi_bvalid_o && s_axi_bready_i) begin
        b_q.delete(b_cur);
        b_cur = -1;
        writes_open--;
      end

      // read address and data
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        rd_txn_t rd;
        check_address("AR", s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i,
                      s_axi_arcache_i, s_axi_arprot_i);
        check_window("AR", s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i);
        rd.id = s_axi_arid_i;
        rd.addr = s_axi_araddr_i;
        rd.beats = int'(s_axi_arlen_i) + 1;
        rd.sent = 0;
        rd.due = cycle + burst_latency() - 1;
        rd.resp = burst_response(s_axi_arid_i, 1'b0, response(s_axi_araddr_i, 1'b1));
        rd_q.push_back(rd);
        ar_bursts++;
        if (rd_q.size() > max_reads) max_reads = rd_q.size();
      end
      if (s_axi_rvalid_o && s_axi_rready_i) begin
        rd_q[r_cur].sent++;
        r_beats++;
        if (rd_q[r_cur].sent == rd_q[r_cur].beats) begin
          rd_q.delete(r_cur);
          r_cur = -1;
        end
      end

      // ready outputs
      s_axi_awready_o <= (writes_open < MaxOutstanding) && !chance(aw_stall_pct);
      s_axi_wready_o  <= !chance(w_stall_pct);
      s_axi_arready_o <= (rd_q.size() < MaxOutstanding) && !chance(ar_stall_pct);

      // next R beat, held while stalled
      r_stall = s_axi_rvalid_o && !s_axi_rready_i;
      if (!r_stall) begin
        int pick;
        pick = chance(r_gap_pct) ? -1 : pick_read();
        if (pick >= 0) begin
          rd_txn_t rd;
          r_cur = pick;
          rd = rd_q[pick];
          s_axi_rvalid_o <= 1'b1;
          s_axi_rid_o <= rd.id;
          s_axi_rresp_o <= rd.resp;
          s_axi_rlast_o <= (rd.sent + 1 == rd.beats);
          s_axi_rdata_o <= (rd.resp == RespOkay) ? peek(rd.addr + addr_t'(rd.sent * StrbW)) : '0;
        end else begin
          s_axi_rvalid_o <= 1'b0;
        end
      end

      // next B, held while stalled
      b_stall = s_axi_bvalid_o && !s_axi_bready_i;
      if (!b_stall) begin
        int pick;
        pick = chance(b_gap_pct) ? -1 : pick_b();
        if (pick >= 0) begin
          b_cur = pick;
          s_axi_bvalid_o <= 1'b1;
          s_axi_bid_o <= b_q[pick].id;
          s_axi_bresp_o <= b_q[pick].resp;
        end else begin
          s_axi_bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
