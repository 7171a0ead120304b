// Memory master monitor: burst rules, outstanding counts, reset behaviour

module tb_top_axi_monitor #(
    parameter bit Archive = 1'b0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  5:0] awid_i,
    input logic [ 39:0] awaddr_i,
    input logic [  7:0] awlen_i,
    input logic [  2:0] awsize_i,
    input logic [  1:0] awburst_i,
    input logic [  3:0] awcache_i,
    input logic [  2:0] awprot_i,
    input logic         awvalid_i,
    input logic         awready_i,
    input logic         wlast_i,
    input logic         wvalid_i,
    input logic         wready_i,
    input logic [  5:0] bid_i,
    input logic         bvalid_i,
    input logic         bready_i,
    input logic [  5:0] arid_i,
    input logic [ 39:0] araddr_i,
    input logic [  7:0] arlen_i,
    input logic [  2:0] arsize_i,
    input logic [  1:0] arburst_i,
    input logic [  3:0] arcache_i,
    input logic [  2:0] arprot_i,
    input logic         arvalid_i,
    input logic         arready_i,
    input logic [  5:0] rid_i,
    input logic         rlast_i,
    input logic         rvalid_i,
    input logic         rready_i
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned Owners = 8;

  typedef struct {
    int          owner;
    logic [39:0] low;
    logic [39:0] high;
  } region_t;

  longint cycle = 0;
  longint since_release = 0;
  longint since_assert = 0;
  int unsigned errors = 0;
  int reads_open = 0;
  int writes_open = 0;
  int max_reads = 0;
  int max_writes = 0;
  longint unsigned aw_bursts = 0;
  longint unsigned ar_bursts = 0;
  longint unsigned w_beats = 0;
  longint unsigned r_beats = 0;
  longint unsigned aw_by_id[64];
  longint unsigned ar_by_id[64];
  longint last_aw = -1;
  longint last_ar = -1;
  longint last_w = -1;
  longint last_r = -1;
  longint last_b = -1;
  logic [39:0] last_aw_addr = '0;
  logic [39:0] last_ar_addr = '0;
  logic [5:0] last_aw_id = '0;
  logic [5:0] last_ar_id = '0;

  // Bursts in flight of each context, found by address in the regions the bench
  // gives it. Responses of one ID come in order, so each ID keeps the owners of
  // its open bursts in a queue.
  region_t regions[$];
  int ar_owner[64][$];
  int aw_owner[64][$];
  int reads_of[Owners] = '{default: 0};
  int writes_of[Owners] = '{default: 0};
  int max_reads_of[Owners] = '{default: 0};
  int max_writes_of[Owners] = '{default: 0};

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("TEST FAILED: memory master at cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit id_allowed(logic [5:0] id, bit is_write);
    if (Archive && id == 9) return 1'b1;
    if (is_write) return id inside {0, 2, 4, 5, 7, 8};
    return id inside {1, 3, 5, 6, 8};
  endfunction

  function automatic void check_burst(string channel, logic [5:0] id, logic [39:0] addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                      logic [3:0] cache, logic [2:0] prot, bit is_write);
    longint unsigned bytes, align;
    if (!id_allowed(id, is_write)) fail($sformatf("%s ID %0d is no client of this direction",
                                                  channel, id));
    if (size != 3'd5) fail($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", channel, burst));
    if (len > 8'd7) fail($sformatf("%s of %0d beats", channel, len + 1));
    if (cache != 4'b0011) fail($sformatf("%s cache %b", channel, cache));
    if (prot != 3'd0) fail($sformatf("%s prot %0d", channel, prot));
    bytes = 32 * (longint'(len) + 1);
    align = 32;
    while (align < bytes) align = align * 2;
    if ((addr & (align - 1)) != 0)
      fail($sformatf("%s at %h of %0d bytes not aligned to %0d", channel, addr, bytes, align));
  endfunction

  function automatic void add_region(int owner, logic [39:0] low, logic [39:0] high);
    regions.push_back(region_t'{owner: owner, low: low, high: high});
  endfunction

  function automatic void clear_regions(int owner);
    regions = regions.find(r) with (r.owner != owner);
    max_reads_of[owner] = reads_of[owner];
    max_writes_of[owner] = writes_of[owner];
  endfunction

  function automatic int owner_of(logic [39:0] addr);
    foreach (regions[i])
      if (addr >= regions[i].low && addr < regions[i].high) return regions[i].owner;
    return -1;
  endfunction

  function automatic void opened(int owner, bit is_write);
    if (owner < 0) return;
    if (is_write) begin
      writes_of[owner]++;
      if (writes_of[owner] > max_writes_of[owner]) max_writes_of[owner] = writes_of[owner];
    end else begin
      reads_of[owner]++;
      if (reads_of[owner] > max_reads_of[owner]) max_reads_of[owner] = reads_of[owner];
    end
  endfunction

  function automatic void closed(int owner, bit is_write);
    if (owner < 0) return;
    if (is_write) writes_of[owner]--;
    else reads_of[owner]--;
  endfunction

  function automatic void forget_owners();
    foreach (ar_owner[i]) ar_owner[i].delete();
    foreach (aw_owner[i]) aw_owner[i].delete();
    reads_of = '{default: 0};
    writes_of = '{default: 0};
  endfunction

  initial begin
    foreach (aw_by_id[i]) aw_by_id[i] = 0;
    foreach (ar_by_id[i]) ar_by_id[i] = 0;
  end

  always @(posedge clk_i) cycle++;

  // Sampled at the falling edge: valid and ready there are the values the next
  // rising edge sees.
  always @(negedge clk_i) begin
    // after the bench's own falling-edge updates, rst_ni among them
    #20ps;
    if (!rst_ni) begin
      since_release = 0;
      since_assert++;
      reads_open = 0;
      writes_open = 0;
      forget_owners();
      if (awvalid_i || arvalid_i || wvalid_i)
        fail($sformatf("request valid in cycle %0d of rst_ni asserted", since_assert));
      if (rready_i || bready_i)
        fail($sformatf("RREADY or BREADY in cycle %0d of rst_ni asserted", since_assert));
    end else begin
      since_assert = 0;
      since_release++;
      if (since_release <= 2 && (rready_i || bready_i))
        fail($sformatf("RREADY or BREADY in cycle %0d after reset", since_release));
      if (awvalid_i && awready_i) begin
        check_burst("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i,
                    1'b1);
        aw_bursts++;
        aw_by_id[awid_i]++;
        writes_open++;
        aw_owner[awid_i].push_back(owner_of(awaddr_i));
        opened(aw_owner[awid_i][$], 1'b1);
        last_aw = cycle;
        last_aw_addr = awaddr_i;
        last_aw_id = awid_i;
      end
      if (arvalid_i && arready_i) begin
        check_burst("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i,
                    1'b0);
        ar_bursts++;
        ar_by_id[arid_i]++;
        reads_open++;
        ar_owner[arid_i].push_back(owner_of(araddr_i));
        opened(ar_owner[arid_i][$], 1'b0);
        last_ar = cycle;
        last_ar_addr = araddr_i;
        last_ar_id = arid_i;
      end
      if (wvalid_i && wready_i) begin
        w_beats++;
        last_w = cycle;
      end
      if (rvalid_i && rready_i) begin
        r_beats++;
        last_r = cycle;
        if (rlast_i) begin
          reads_open--;
          if (ar_owner[rid_i].size() != 0) closed(ar_owner[rid_i].pop_front(), 1'b0);
        end
      end
      if (bvalid_i && bready_i) begin
        writes_open--;
        if (aw_owner[bid_i].size() != 0) closed(aw_owner[bid_i].pop_front(), 1'b1);
        last_b = cycle;
      end
      if (reads_open > max_reads) max_reads = reads_open;
      if (writes_open > max_writes) max_writes = writes_open;
      if (reads_open > MaxOutstanding) fail($sformatf("%0d reads outstanding", reads_open));
      if (writes_open > MaxOutstanding) fail($sformatf("%0d writes outstanding", writes_open));
    end
  end

  function automatic string summary();
    return $sformatf({"AW %0d bursts (last at cycle %0d, id %0d, %h), W %0d beats (last %0d), ",
                      "B last %0d, AR %0d bursts (last at cycle %0d, id %0d, %h), ",
                      "R %0d beats (last %0d), open %0d reads %0d writes"},
                     aw_bursts, last_aw, last_aw_id, last_aw_addr, w_beats, last_w, last_b,
                     ar_bursts, last_ar, last_ar_id, last_ar_addr, r_beats, last_r, reads_open,
                     writes_open);
  endfunction

  function automatic string by_id();
    string text = "";
    for (int id = 0; id < 10; id++)
      if (aw_by_id[id] != 0 || ar_by_id[id] != 0)
        text = {text, $sformatf(" id%0d %0d/%0d", id, aw_by_id[id], ar_by_id[id])};
    return text;
  endfunction

endmodule
