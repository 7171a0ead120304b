Interface specification
=======================

This document describes everything that can be seen at the ports of the payload
top level, ``ith_payload_top``: the sensor streams, the memory master, the
register port, the interrupt, the packets in memory, and what happens on errors
and resets. The archive variant, ``ith_archive_top``, differs only where its
own section says. The algorithm that produces the packet contents is specified in
``algorithm.rst``. A verification engineer should be able to build the reference
model and every top-level test from these two documents alone.

The block runs in one clock domain, ``clk_i``, at 575 MHz. Every port is
synchronous to it.

Ports
-----

================== ====== ============ ==============================================
port               dir    width        description
================== ====== ============ ==============================================
clk_i              in     1            clock
rst_ni             in     1            asynchronous reset, active low, released
                                       synchronously inside the block
s_sensor_tvalid_i  in     4            AXI4-Stream, one bit per sensor port
s_sensor_tready_o  out    4
s_sensor_tdata_i   in     4 x 32       two samples per beat
s_sensor_tuser_i   in     4 x 2        bit 0 start of line, bit 1 start of segment
m_axi_*            \-     \-           AXI4 master, 256-bit data, 40-bit address,
                                       6-bit ID (AW, W, B, AR, R channels, full set
                                       of signals below)
s_axil_*           \-     \-           AXI4-Lite slave, 32-bit data, 16-bit address
irq_o              out    1            level interrupt, OR of enabled pending bits
================== ====== ============ ==============================================

AXI4 master signals: ``awid awaddr awlen awsize awburst awcache awprot awvalid
awready``, ``wdata wstrb wlast wvalid wready``, ``bid bresp bvalid bready``,
``arid araddr arlen arsize arburst arcache arprot arvalid arready``, ``rid rdata
rresp rlast rvalid rready``, each prefixed ``m_axi_`` and suffixed ``_o`` or
``_i``. AXI4-Lite signals: ``awaddr awprot awvalid awready wdata wstrb wvalid
wready bresp bvalid bready araddr arprot arvalid arready rdata rresp rvalid
rready`` with the prefix ``s_axil_``.

Sensor streams
--------------

Each port carries one stream (context ``i`` on port ``i``). A beat holds two
16-bit samples, the earlier one in bits 15:0. Each context has its own input
order (GEOMETRY[24], latched at enable). In BIP order a line is ``W`` pixels,
each pixel all ``NB`` bands in band order. In BIL order a line is ``NB`` band
rows in band order, each row the ``W`` pixels of one band, so beat ``k`` of a
line carries pixels ``2m`` and ``2m + 1`` of band ``b``, with ``b = floor(k /
(W / 2))`` and ``m = k mod (W / 2)``. In both orders a line is ``W * NB / 2``
beats (always whole, because W is a multiple of 8). The order changes nothing
downstream: the same samples give the same packet in BIP and in BIL.

``tuser[0]`` marks the first beat of a line and ``tuser[1]`` the first beat of
a segment; a beat with ``tuser[1]`` set must also have ``tuser[0]`` set, and one
without is taken as if it had. In BIL the first beat of a line is the one with
pixels 0 and 1 of band 0; no beat marks the start of a band row. ``tlast`` is
not used.

Readiness. ``tready`` comes straight from a register. It is high from the
cycle after the context's input logic leaves reset, whatever the context's
state. A beat that cannot be buffered is taken and dropped, never
back-pressured, so a faulty stream cannot stall its sensor. While ``rst_ni`` is
asserted and during the three cycles after its release, every ``tready`` is
low, and from the fourth cycle it is high. While a context is disabled its beats
are taken and dropped without counting.

Segment framing
~~~~~~~~~~~~~~~

A segment is 64 lines. It opens at a beat with start of segment, or at a start
of line when no segment is open. It closes complete at the end of its 64th line.

============================================= ==============================================
event                                         action
============================================= ==============================================
start of segment, no free segment slot        the whole segment is dropped, its beats are
                                              counted as overrun, an error entry is logged
beat that does not fit the input FIFO         dropped and counted; the segment is closed as
                                              partial at its last complete line (overrun);
                                              beats are then dropped until the next start of
                                              segment
start of line before the line is complete     the rest of the line is filled with 0x8000,
(short line)                                  counted and flagged; the segment continues
beats past the end of a line (long line)      dropped, counted and flagged as a short line
no beat for LINE_TIMEOUT cycles inside an     closed as partial at the last complete line
open segment (dropout)                        (dropout)
start of segment while a segment is open      the open one is closed as partial at its last
(early SOS)                                   complete line (dropout), a new one opens
============================================= ==============================================

A free segment slot is a slot of the context's segment buffer (it has two)
that no segment holds, together with a free record of the scheduler, which
keeps four a context. A segment takes its buffer slot at its first beat and
gives it back once vdwt's last read of the segment has returned, which is before
vdwt's coefficient writes are answered. It holds its record from its first beat
until its packet is written, so a context has at most four segments between
its input and its ring. For example, a segment whose transform waits for a
coding slot keeps its buffer slot all that time, and two such segments leave
no free slot for the next one.

Every segment that opens takes the next segment number of its context, also
one that is dropped whole for want of a free slot. A lost segment thus leaves a
gap in the numbers of the context's packets, and its OVERRUN entry carries the
missing number and sets DATA1[31], which tells it from a segment closed by an
overrun inside its first line (H = 0, with its header-only packet). A closed segment keeps its true line count H (0 to 64). A segment closed with
H = 0 gives a header-only packet. A line left incomplete by an early close is
completed with 0x8000 before the segment ends, so the transform always receives
whole lines and ignores the lines at H and beyond. Disabling a context with a
segment open closes it as partial with H = 0 and the reset flag, and the segment
number starts again from 0 at the next enable.

Counters. OVERRUN_BEATS counts every beat dropped while the context is running
(no slot, FIFO overflow, long lines, beats outside a segment); beats dropped
while the context is disabled, draining or halted are not counted. SHORT_LINES
counts each filled or cut line once. A line left incomplete by an early close
(early start of segment, line timeout, overrun, drain or halt) is filled but
not counted in SHORT_LINES, and it does not set the short line flag, because it
lies past the segment's H complete lines. A segment whose first beat cannot be
buffered is handled like a segment with no free slot. The line timeout closes the
segment in the LINE_TIMEOUT-th cycle without a beat.

Saturation and stuck columns. Samples at or above the context's ``SAT_LEVEL``
are counted per segment. A column whose sample in band ``STUCK_BAND`` keeps the
same value over every line of a segment (two lines at least) is stuck; the
header carries the count of stuck columns. Both counts cover the received
samples of the H complete lines only: fill samples are never saturated, and a
filled sample in the monitored band makes its column not stuck. A segment with
H = 0 reports zero for both.

BIL lines. The rules above apply to a BIL line as they stand, with positions
counted in BIL order. The line is complete at its ``W * NB / 2``-th beat, and H
counts complete lines as in BIP. A line that stops in the middle of a band row
(short line, or an early close by timeout, early SOS or overrun) keeps the
samples it received, and every later position of the line is filled with
0x8000: the rest of that band row and all later band rows. For example, with
W = 16 and NB = 4, a start of line arriving after 20 beats of a line ends it
in band 2 after pixel 7, so pixels 8 to 15 of band 2 and all of band 3 are
fill. In the stuck column count, column ``c`` of such a line has a received
sample in the monitored band only when the line got past column ``c`` of band
``STUCK_BAND``.

A BIL line is written to the context's staging store in the work region and
read back in column blocks before the spectral transform (see Work region).
While every line position of a context is taken, its beats wait in the input
FIFO, and when that is full the overrun rule above applies.

BIL rate. A BIL port takes one sample a clock on average when W is a multiple
of 16, half of what a BIP port takes. The staging store sets this rate. Every
16 samples of a band row are written as a burst of their own, and a tile is
read back with ``NBB`` 8-beat bursts, so at one sample a clock a port makes a
staging write every 16 clocks and a staging read at most as often (at NB 1).
At 115 clocks of memory latency a staging burst is in flight for about 130
clocks, so the port keeps about 8 bursts of each direction in flight. These
counts depend neither on W nor on how long the context's other units keep
writing the previous segment, which grows with W times NB. The staging has a
part of the context's memory quota that no other unit can take, 12 bursts per
direction (see Memory master). With it the staging alone drains a port at about
1.65 samples a clock (W 16 and NB 4 as W 32 and NB 8), because the line
positions of the staging store (see Work region) cover the two memory round
trips of even the shortest line. When W is an odd multiple of 8 the 8-pixel
tile costs a whole burst, so the rate is ``W / (W + 8)`` samples a clock (W 24
and NB 8 drain about 1.25 in the same conditions). A port sent faster fills its
input FIFO (2,108 beats) by the difference and then overruns. For example, a W
32, NB 8 stream sent at two samples a clock gains about 0.33 samples a clock
and fills the FIFO in about 12,700 clocks, near its 100th line, so a single
64-line segment still goes through whole.

The rate holds for every BIL port whatever the other units of its context do,
as long as the block's 32 outstanding bursts per direction are not all taken.
Four BIL ports at one sample a clock need about 32 staging write bursts in
flight between them at 115 clocks, so for them the rate is not assured.

Memory master
-------------

Every transaction is an INCR burst of 32-byte beats (``awsize = arsize = 5``)
of 1 to 8 beats, aligned to its length in bytes rounded up to a power of two, so
no burst crosses a 4 KiB boundary. ``awcache`` and ``arcache`` are 0b0011 and
``awprot`` and ``arprot`` are 0. At most 32 bursts per direction are
outstanding. The ID names the client (table below); responses of one ID come back
in order, different IDs in any order.

=== ========================================= ====
ID  client                                    dir
=== ========================================= ====
0   hdwt, segment buffer                      W
1   vdwt, segment buffer                      R
2   vdwt, coefficient store                   W
3   treeprep, coefficient store               R
4   lanes, coded store                        W
5   rda, RD table                             R, W
6   pack, coded store                         R
7   pack, ring                                W
8   ingest, BIL staging                       R, W
9   archive job queues: descriptors and cube  R, W
    (R), completion records (W)
=== ========================================= ====

Every context has a quota of 24 outstanding bursts per direction. In a BIL
context half of it, 12 bursts, can be taken only by the context's staging (ID
8), and the other units of the context share the other 12. The staging writes
come one burst every 16 samples and wait for their B responses before the line
is read, so without their own part they fall behind while the context's other
units keep the quota full (see BIL rate). A BIP context has no staging, and its
units share all 24. The split follows the context's layout. If a job start
lays a context out as BIL while its other units hold more than 12 bursts, they
get no new burst until they hold fewer than 12.

A read or write response of SLVERR or DECERR puts the context of the burst in
error (below). The block never issues an access outside a context's work
region or output window; such a request, or one not aligned to its length
rounded up to a power of two, is stopped inside the block, logged, and puts the
context in error (firewall). The refused burst is still answered to its unit
(read beats and a write completion marked as errors), so no unit waits for it.

Reset of the memory side. ``rst_ni`` resets the whole block and forgets every
outstanding transaction. The integration must reset the AXI path to memory (the
interconnect port and the controller's port state) together with ``rst_ni``, so
that no response of a transaction issued before the reset is delivered after
it, and no partly written burst is continued. The testbench memory model does
exactly this. A context reset, abort or halt never forgets a transaction: it
waits for every response (below).

Register map
------------

All registers are 32 bits. Reserved bits read as zero and ignore writes. Writes
honour WSTRB: a byte whose strobe is low keeps its value. An access to an
unmapped address returns OKAY and reads zero. The AXI4-Lite port
accepts one read and one write at a time; a read and a write that arrive in the
same cycle are both accepted, and the read returns the value before the write.

Global registers
~~~~~~~~~~~~~~~~

====== ============== ==== ======================================================
offset name           type fields
====== ============== ==== ======================================================
0x000  ID             RO   0x4948_5343
0x004  VERSION        RO   0x0001_0000
0x008  CONFIG         RO   [3:0] contexts, [7:4] lanes, [8] archive variant
0x00C  CTRL           RW   [0] share mode (0 strict share, 1 lending), [15:8]
                           lanes enabled, one bit per lane; reset 0x0000_FF00
0x010  LINE_TIMEOUT   RW   cycles without a beat before dropout closure, reset
                           0x0010_0000; 0 disables the timeout
0x014  IRQ_PENDING    W1C  [3:0] packet written by context i, [11:8] context i
                           logged an error entry or halted, [16] error log not
                           empty (read only, follows the log), [17] error log
                           overflow
0x018  IRQ_ENABLE     RW   same bit positions as IRQ_PENDING
0x01C  ERRLOG_STATUS  RO   [5:0] entries held (0 to 32), [8] overflow seen
0x020  ERRLOG_DATA0   RO   head entry word 0, see below
0x024  ERRLOG_DATA1   RO   head entry word 1; reading it pops the entry
====== ============== ==== ======================================================

Context registers
~~~~~~~~~~~~~~~~~

Context ``i`` (0 to 3, 0 to 7 in the archive variant) has its registers at
``0x100 * (i + 1)``. Offsets 0x1000 and above hold the archive job queues
(see Archive variant) and read as zero in the payload variant.

====== =============== ==== =====================================================
offset name            type fields
====== =============== ==== =====================================================
0x00   CTRL            RW   [0] ENABLE, [1] RESET (write 1 to drain the context;
                            reads 1 until the drain completes), [2] RESUME (write
                            1 to leave the halted state, no effect while the
                            configuration is invalid; one written while the
                            halt's drain is running takes effect when the drain
                            completes; reads 0)
0x04   STATUS          RO   [1:0] state (0 disabled, 1 running, 2 draining,
                            3 halted), [2] configuration invalid, [3] waiting for
                            ring space, [7:4] epoch, [8] committed set not yet
                            latched (clears at the first beat of the next
                            segment)
0x08   GEOMETRY        RW   [7:0] W/8 - 1, [15:8] NB - 1, [18:16] Ls, [21:20]
                            Lxy, [24] input order (0 BIP, 1 BIL), [25]
                            progression (0 resolution, 1 quality); latched at
                            enable
0x0C   WEIGHT          RW   [7:0] scheduling weight (1 to 255), latched at enable
0x10   WORK_BASE_LO    RW   [31:12] work region base, 4 KiB aligned
0x14   WORK_BASE_HI    RW   [7:0] address bits 39:32
0x18   WORK_SIZE       RW   [31:12] work region size in bytes
0x1C   RING_BASE_LO    RW   [31:8] ring base, 256-byte aligned
0x20   RING_BASE_HI    RW   [7:0] address bits 39:32
0x24   RING_SIZE       RW   [31:8] ring size in bytes
0x28   RING_WRITE      RO   byte offset of the next packet, a multiple of 32
0x2C   RING_READ       RW   byte offset up to which software has consumed
0x30   SEG_MODE        RW   shadow: [0] filter (0 5/3, 1 9/7), [1] lossless,
                            [3:2] layers - 1, [4] ROI enable
0x34   BUDGET          RW   shadow: segment budget in bytes; a write below 8 is
                            refused with SLVERR and leaves the register unchanged
0x38   BIN_CAP         RW   shadow: [11:0] rate cap in bits per coefficient, 8.4
                            fixed point (the bin cap is twice it)
0x3C   ROI_COLS        RW   shadow: [7:0] first group column, [15:8] last
0x40   ROI_ROWS        RW   shadow: [2:0] first group row, [10:8] last
0x44   SAT_LEVEL       RW   shadow: [15:0] saturation level
0x48   STUCK_BAND      RW   shadow: [7:0] monitored band
0x4C   COMMIT          WO   write 1: the shadow set becomes the committed set
0x50   SEGMENTS        RO   segments opened, dropped ones included
0x54   PACKETS         RO   packets written to the ring
0x58   OVERRUN_BEATS   RO   beats dropped
0x5C   SHORT_LINES     RO   lines filled or cut
0x60   DROPOUTS        RO   segments closed early by timeout or early SOS
0x64   ERRORS          RO   error entries raised by the context
0x68   LAST_BYTES      RO   length of the last packet in bytes
0x6C   WORK_NEEDED     RO   work region size needed by the latched geometry
====== =============== ==== =====================================================

Latching. GEOMETRY, WEIGHT, WORK_* and RING_BASE/SIZE are latched when ENABLE
goes from 0 to 1, and writes to them while the context is enabled or draining
have no effect until the next enable. The per-segment fields (SEG_MODE to
STUCK_BAND) are written to a shadow set. A write of 1 to COMMIT copies the whole
shadow set to the committed set in one cycle, and every segment latches the
committed set, as a whole, at its first beat. A segment therefore never sees half
of an update. Enabling a context also commits the shadow set.

Enable latency. An enable lays out the work region first, so the context
reads disabled after the ENABLE write, and its port drops beats without
counting them, until the layout is done. Counting the clock of the write's
handshake (the later of its AW and W handshakes) as clock 0, a context enabled
alone reads running, or halted when its check fails, from clock 26 on, and
its port counts the beats it takes from that clock. The layout calculator is
shared by the contexts, and in the archive variant by the job starts, and runs
one layout at a time in 20 clocks, the lowest context index first. Each layout
that runs ahead of the context's own adds 20 clocks, so a payload context
reads running by clock 86 at the latest (four contexts enabled together), and
an archive context by clock 186 (eight contexts and a job start). Software
that sends beats only after a STATUS read has returned running loses none of
them.

Configuration check at enable. The context enters the halted state with
"configuration invalid" set and an error entry when ``Ls > min(5, floor(log2
NB))``, WEIGHT is 0, WORK_SIZE is below WORK_NEEDED, or RING_SIZE is below
512 bytes. The W and NB fields cannot hold an out-of-range
value in the payload variant. An ENABLE written while the context is still
draining takes effect once it is disabled.

Bin cap and weights for one sample a clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In lossy mode BIN_CAP sets both caps of a group (``algorithm.rst``, Caps). The
rate cap of ``C`` coded bits a coefficient normally ends a group, and the bin cap
of ``2 C`` bins a coefficient bounds its lane time. We set BIN_CAP from the
budget with the table below, so that the rate cap equals the budget in bits a
sample. A group that is not coded to bitplane 0 first then codes at least its
share of the budget, the allocation always has steps to cut, and the lanes do
little more work than the budget needs. A budget between two rows takes the row
above it, and one above 4.0 bpppb takes 32.0 (0x200).

The table was checked with the model (``python3 -m ith_model caps`` in
``dv/model``) on one 64-line segment of 9/7, Lxy 3 and Ls up to 3, for each of
the shapes W x NB of 64 x 1, 32 x 4, 16 x 32 and 32 x 16 and each of nine cubes:
the test cube generator with seeds 1 to 3, the sine mixture with its reference
constants and seeds 1 to 3, and the sine mixture with the constants of variants
1 to 3 and seed 1 (``cube.sine_mixture``). The knee is the smallest cap at which
every one of these 36 segments fills 98% of its budget. The table's caps sit 7%
to 14% above it, which keeps target 3 on cubes outside this set.

============== ========= ====== ==================== ====================
budget (bpppb) BIN_CAP   knee   fill at BIN_CAP      bins a coefficient
============== ========= ====== ==================== ====================
0.5            0x008     0x007  98.6% to 100.0%      0.49 to 0.62
1.0            0x010     0x00E  99.2% to 100.0%      0.99 to 1.21
2.0            0x020     0x01D  99.4% to 100.0%      2.01 to 2.33
4.0            0x040     0x03C  99.4% to 100.0%      3.98 to 4.42
============== ========= ====== ==================== ====================

Note that segments of width 8 have only eight groups, and the allocation's
steps are then too coarse for 97% on some cubes (README, Known issues).

A lane spends about one cycle a bin and about 64 cycles at the end of every
group (flush, lengths and the store drain). At one sample a clock the eight
lanes have eight lane cycles a sample between them. At 2.0 bpppb and BIN_CAP
0x020 a stream takes 2.0 to 2.5 bins a coefficient, and never more than 4.0,
plus ``1 / NB`` for the end of its groups, so the lanes keep up with room to
spare. A larger cap only adds lane work whose bits the allocation cuts again.

Weights. In strict-share mode a stream gets only its weight's share of the
lanes, so a mix of streams must be weighted by the lane work each one brings.
WEIGHT is set in proportion to the stream's lane cycles a second at its rate,
that is its samples a second times its lane cycles a sample. A stream costs its
bins a sample (in lossy mode at the table's cap, 1.0 to 1.25 times the budget in
bits a sample, and in lossless mode the coded bins of the data) plus ``1 / NB``
for the end of its groups. The weights are scaled so that the largest is about
64, which keeps the smallest share exact to a few percent. For example, four
streams of W x NB 32 x 1, 16 x 4, 8 x 16 and 8 x 32 at 2.0 bpppb and BIN_CAP
0x020, each sending a segment in the same period, take 0.19, 0.30, 0.56 and
1.13 lane cycles a clock when they send one sample a clock together, and get
the weights 11, 17, 32 and 64.

Error log
~~~~~~~~~

The log is a 32-entry FIFO. When it is full, new entries are dropped and the
overflow bit is set until IRQ_PENDING[17] is written with 1.

========== ==================================================================
word       fields
========== ==================================================================
DATA0      [31:28] code, [26:24] context, [23:0] segment number (low bits, 0
           for memory errors, whose segments carry the error flag instead,
           see Errors and drains, and the entry index for BAD_DESCRIPTOR).
           For RESET_DRAIN it is the segment being received when the drain
           starts, or the last segment opened when none is.
DATA1      code specific detail, below
========== ==================================================================

================== =============================================================
code               DATA1
================== =============================================================
OVERRUN            [6:0] line count of the segment, [31] set for a segment
                   dropped whole (it has no packet, and its line count is 0)
DROPOUT            line count of the segment
FIREWALL           byte offset of the refused burst
AXI_RESPONSE       [1:0] response, [4] set for a write; after a read error,
                   the read errors of the same context share its entry until
                   none of the context's read bursts is in flight
CONFIG_INVALID     failed checks: [2] Ls, [4] input order, [5] weight, [6] work
                   size, [7] ring size, [8] Q_ENTRIES below 2, [9] Q_HEAD or
                   Q_TAIL not below Q_ENTRIES ([8] and [9] archive variant only;
                   [0], [1] and [3] are not used)
BUDGET_STUB        the budget in bytes
PACKET_TOO_LARGE   the packet length in bytes
PACKET_DROPPED     the length of the dropped packet in bytes, padded to a
                   multiple of 32 (32 for a header-only packet or a stub)
CODED_AREA_FULL    the number of groups of the segment whose codeword stopped
                   at its coded-store area
RESET_DRAIN        the new epoch
BAD_DESCRIPTOR     failed checks, as word 13 of the completion record
================== =============================================================

==== =================== ==============================================
code name                action
==== =================== ==============================================
1    OVERRUN             segment dropped or closed as partial
2    DROPOUT             segment closed as partial
3    FIREWALL            context halted
4    AXI_RESPONSE        context halted
5    CONFIG_INVALID      context halted
6    BUDGET_STUB         stub packet written
7    PACKET_TOO_LARGE    stub packet written (packet can never fit the ring)
8    CODED_AREA_FULL     group coded only to where its area ended
9    RESET_DRAIN         context drained on software request
10   BAD_DESCRIPTOR      descriptor refused, completion record written
11   PACKET_DROPPED      packet of a draining context dropped for want
                         of ring room
==== =================== ==============================================

A codeword that reaches its coded-store area (``algorithm.rst``, Caps)
sets the truncated flag in the header of its segment's packet, also when the
packet is a stub, and the segment raises exactly one CODED_AREA_FULL entry,
however many of its groups stopped. The scheduler raises the entry once every
group of the segment has been coded, and the segment's pack job starts only
after the log has taken it. The entry is therefore in the log before the
packet is written, and before a PACKET_TOO_LARGE entry of that packet. The
allocation does not wait for the entry. A stub that a drain drops logs its
PACKET_TOO_LARGE entry first and its PACKET_DROPPED entry next, and both are in
the log before the scheduler frees the segment. rda raises the BUDGET_STUB
entry of a segment during its allocation, which can start before the last lane
result of the segment has reached the scheduler, so these two entries of one
segment come in either order. A segment whose groups all fit their areas raises no
entry, and a header-only packet never has the flag for this reason.

Interrupt
~~~~~~~~~

``irq_o`` is the OR of ``IRQ_PENDING & IRQ_ENABLE``, registered. Bit ``i`` of
IRQ_PENDING is set once per packet written to context ``i``'s ring, after its
RING_WRITE update is visible.

Work region
-----------

Each context's work region holds its stores, each with two slots, at offsets
fixed at enable from the geometry. Sizes below use ``W8 = W / 8``,
``NBB = ceil(NB / 8)``, ``G = 8 * W8`` groups, ``R`` classes,
``K = 26 R`` chunks and ``NL`` staged lines a slot (see Staging store);
every slot starts on a 4 KiB boundary.

============== ===================================================== ===========
store          slot size (bytes)                                     order
============== ===================================================== ===========
segment buffer ``64 * NBB * W8 * 32 PB``                             1
coefficient    ``G * 256 * NB``                                      2
coded          ``G * (256 * NB + 64 R + LT)``,                       3
               ``LT = ceil(4 (K + 1) / 256) * 256``
RD table       ``G * RT``, ``RT = ceil(8 (K + 1) / 256) * 256``       4
staging        ``NL * W16 * NBB * 256``, ``W16 = ceil(W / 16)``,      5
               BIL only
============== ===================================================== ===========

Store ``s`` slot ``j`` begins at ``sum of both slots of stores before s`` plus
``j`` times its slot size, each slot rounded up to 4 KiB. WORK_NEEDED is the
total. A BIP context has no staging store, so its layout and WORK_NEEDED are
those of the first four stores whatever the order of other contexts.

Segment buffer. Holds the level-1 horizontal output of a segment, one strip
after another, so that vdwt reads each strip as one run of memory. A row of
group column ``g`` (image columns ``8 g`` to ``8 g + 7``) in band block ``bb``
takes ``32 PB`` bytes, where ``PB`` is the number of bands a row keeps: NB
rounded up to a power of two when NB is below 8 (1, 2 or 4), else 8. Line
``y`` of that strip is at ``((bb * W8 + g) * 64 + y) * 32 PB``, so a strip is
``2048 PB`` bytes in one piece. Inside a row the word for position ``c`` (0 to
7) and band ``j`` (0 to ``PB - 1``) is at ``(c * PB + j) * 4``. Positions 0 to
3 hold the H1 low outputs ``4 g`` to ``4 g + 3`` and positions 4 to 7 the high
outputs of the same indices. At Lxy 0 they are the eight columns in order.
Bands past NB in a row are written as zero. For example, at W 16 and NB 2 a
row is 64 bytes, and a strip of 64 rows is 16 bursts of 8 beats.

Coefficient store. Group ``g`` occupies ``256 * NB`` bytes at ``g * 256 * NB``,
in group address order (``algorithm.rst``): spectral index ``k`` is one 256-byte
unit.

Coded store. Group ``g`` has a codeword area of ``256 NB + 64 R`` bytes followed
by its length table of ``LT`` bytes. In resolution order the area is split by
class, class ``r`` getting ``4 n_r + 64`` bytes in class order; in quality order
the group's codeword starts at the area's first byte. The length table holds one
32-bit word per chunk ``k``: [19:0] terminated length in bytes of the chunk's
codeword at that cutoff, [31] last cutoff of the group. Word ``K = 26 R`` holds the
group's top bitplane in [4:0].

RD table. Group ``g`` holds 8-byte entries at ``g * RT``. Entry 0 holds the
group's hull point count in [9:0] and its top bitplane in [14:10], and entry
``k`` (1 to the count) holds hull point ``k``: [9:0] chunk index, [18:10] slope
bin, [63:32] rate in bits.

Staging store. A BIL context stages whole lines, ``NL`` of them in each slot.
``NL`` is ``512 / P`` limited to 1 to 16, where ``P`` is W times NB with both
rounded down to a power of two. For example, W 16 and NB 4 give ``NL = 8``,
W 24 and NB 8 give 4, and lines of 512 samples or more give 1. Pixels are
grouped in tiles of 16 (tile ``t`` holds pixels ``16 t`` to ``16 t + 15``; when
W is an odd multiple of 8 the last tile holds 8 pixels). The tiles of a slot's
lines are interleaved, so band ``b`` of tile ``t`` of line ``k`` is the 32-byte
unit at ``((t * NL + k) * 8 * NBB + b) * 32`` in the slot, and inside it the
sample of pixel ``16 t + i`` is at byte ``2 i``. A tile thus fills ``NBB`` whole
256-byte units with its bands in order. Bands ``NB`` to ``8 NBB - 1`` are never
written, nor is the upper half of each unit of an 8-pixel tile.

Ingest writes every 16 pixels of a band row as they arrive, as a single-beat
burst (strobes on the low 16 bytes only for an 8-pixel tile), because a line
arrives one band row at a time. It reads a tile back with ``NBB`` 8-beat bursts
of 256 bytes, which hold two complete column blocks of 8 pixels by all bands
(one for an 8-pixel tile), and sends them on in BIP order, dropping the bands
past NB. A line that stopped early is written up to its last received beat, its
last unit with strobes on the received samples only, and is filled on the way
out. For W a multiple of 16 the staging adds 2 bytes written and ``16 NBB / NB``
bytes read per sample, so 4 bytes per sample when NB is a multiple of 8.

The ``2 NL`` line positions of a context form a ring in which position
``2 k + s`` is line ``k`` of slot ``s``. Lines take the positions in turn, and a
line that starts while no line of its context is staged takes position 0. A
line is read only after the B responses of all its writes, and a position takes
its next line only after the last read beat of the line it held. The ring holds
at least 512 clocks of input at the port's rate, which covers the two memory
round trips of a line (its writes' B responses, then its reads), so short lines
drain as fast as long ones. A staging burst that is refused or answered with an
error puts the context in error like any other burst.

Packets
-------

A packet is a header, a group table, then the portions. Fields are little-endian.

Header (32 bytes)
~~~~~~~~~~~~~~~~~

====== ====== ===================================================================
offset size   field
====== ====== ===================================================================
0      2      sync 0x4849
2      1      flags: [0] partial, [1] overrun, [2] dropout, [3] reset, [4] stub,
              [5] error, [6] short line, [7] truncated (a codeword reached its
              coded-store area, or the packet could never fit the ring)
3      1      line count H (0 to 64)
4      4      segment number, counted per context from 0 at enable
8      1      context
9      1      W/8 - 1
10     1      NB - 1
11     1      [2:0] Ls, [4:3] Lxy, [5] filter, [6] lossless, [7] progression
12     1      [1:0] layers - 1 (as committed, also in resolution order), [2] ROI
              enable
13     1      ROI first group column (bytes 13 to 15 are 0 when ROI is off)
14     1      ROI last group column
15     1      [2:0] ROI first group row, [6:4] last group row
16     4      packet length in bytes, header included
20     4      group table length in bytes
24     4      saturated sample count
28     2      stuck column count
30     2      BIN_CAP (rate cap, 8.4)
====== ====== ===================================================================

The first 8 bytes alone form the stub.

Group table
~~~~~~~~~~~

Bit-packed, most significant bit of each field first, starting at the MSB of the
first byte, groups in index order, zero-padded to a whole byte at the end.

* 5 bits: top bitplane ``T``, or 31 for an all-zero group, which has no more
  fields.
* Cut fields: the number of chunks the group keeps (its cut chunk plus one, 0 for
  none) in ``c = clog2(R (T + 1) + 1)`` bits, once in resolution order and once
  per layer in quality order, all of them right after ``T`` and before any
  presence bit. The decoder decodes exactly these chunks.
* Resolution order: for each class ``r`` in order, one presence bit, then, if
  set, ``L_r`` in ``w_r = clog2(n_r) + 8`` bits, where ``n_r`` is the number of
  coefficients of class ``r`` in a full group.
* Quality order: one presence bit, then, if set, the ``NL`` cumulative layer
  lengths, each in ``w = clog2(64 NB) + 8`` bits.

A presence bit is 1 when the length is not zero. The fixed bits of a group (top,
cut fields, presence bits) do not depend on the allocation, so rda subtracts them
from the budget before it allocates.

Portions
~~~~~~~~

Groups whose group row and column lie inside the ROI rectangle (when ROI is
enabled) form the first tier, the others the second. Within each tier:

* Resolution order: for ``r`` from 0 to ``R - 1``, for every group of the tier in
  index order, the first ``L_r`` bytes of codeword ``r``.
* Quality order: for each layer ``l``, for every group of the tier in index
  order, bytes ``[L_(l-1), L_l)`` of the group's codeword.

Special packets
~~~~~~~~~~~~~~~

* H = 0: the 32-byte header with partial set, group table length 0.
* Budget below the header, the fixed table bits and the padding (rda's
  available rate is negative): the 8-byte stub with the stub flag, and a
  BUDGET_STUB entry.
* A packet whose length rounded up to 32 bytes exceeds ``RING_SIZE - 32``: the
  stub with the stub and truncated flags, and a PACKET_TOO_LARGE entry. Its slots
  are freed.

Ring
----

Packets are written one after another starting at byte offset RING_WRITE, each
padded with zero bytes to a multiple of 32, wrapping from the end of the ring to
its start. The ring holds at most ``RING_SIZE - 32`` bytes, so
``RING_WRITE == RING_READ`` means empty. A packet is written only when it fits
whole in the free space; until then it waits in the coded store and the context
draws no new work. The allocation of a segment starts only when its ring has room
for a packet of the whole budget plus 32 bytes, or is empty, so a context whose
software is late never holds another context's packets. A draining context is
the exception: it never waits for room, and a packet of it that does not fit is
dropped (see Errors and drains). RING_WRITE moves past the packet only after the
B response of its last burst, and only forward (modulo the ring). Software
consumes packets and then writes RING_READ. A disable and the next enable of a
payload context keep RING_WRITE, RING_READ and the counters of the context,
which only rst_ni clears, so the packets of the next enable follow the last ones
in the ring.

The scheduler compares the room of each ring with its budget sums four clocks
after RING_WRITE and RING_READ move. The core registers both pointers and takes
two more clocks to form the free bytes, and the scheduler registers them again
before its compares. The empty-ring and archive rules above are applied to the
registered pointers. A late RING_READ only understates the room. A late
RING_WRITE would overstate it, so for five clocks after pack reports a packet
the scheduler keeps the packet's whole budget in its sums and issues no pack job
of that context. RING_WRITE moves a clock before the report, so by then the room
already excludes the packet, and no allocation counts on room that the current
pointers do not have. The allocation room leaves the scheduler from a flop, so
rda sees it a clock after it is decided. After each allocation rda waits four
clocks before it takes another segment, by which time that flop shows the room
of the next segment. A draining context does not use these sums, because pack
checks each of its packets against its own RING_WRITE and a RING_READ a few
clocks old. The wait after each report still applies to it, and its sums are
next needed only for a segment opened after the drain, when the context holds no
other segment.

Errors and drains
-----------------

A segment's packet depends only on its samples and its committed set. A fault in
one context never changes another context's packets.

================================ ====================================================
event                            action
================================ ====================================================
firewall violation, AXI error    entry logged, the segments of the burst flagged
response, invalid configuration  (error, below), the context halted through a
                                 drain until RESUME
ring lacks room for a packet     the packet waits, the context draws no new work;
                                 upstream overrun then closes its segments as partial
ring lacks room for a packet of  packet dropped, entry logged, slots freed
a draining context
packet can never fit the ring    stub, entry logged, slots freed
context RESET                    drain (below), entry logged
================================ ====================================================

A burst that the firewall refuses or that memory answers with SLVERR or DECERR
flags the segment holding the store slot it addressed, and that segment's
packet carries the error flag, whatever else happens to it (a stub, or the
header-only packet of a drain, keeps the flag too). A segment holds its
segment-buffer slot (IDs 0 and 1) from its first beat until vdwt has read it,
and its coding slot in the coefficient store, coded store and RD table (IDs 2
to 6) from the start of its transform until its packet is written. Staging
lines are not tied to a segment, so an error on a staging burst (ID 8) flags
every segment of the context that has opened and is not yet completely in the
segment buffer when the response arrives, and every segment the context opens
after it until its drain starts. A cube read of the archive variant (ID 9)
answered with an error stops the feed of its job at that word, so its samples
reach no segment. The segment of that word then never completes, and it
becomes the header-only packet of the halt (it has no packet when it had not
opened). A failed ring or job-buffer write (ID 7) cannot change the
packet it carries and flags nothing.

An RD table write answered with an error can leave the group's table holding
anything, such as the points of an earlier segment or random bits. The walk
still reads only that group's own area and ends the group at the first point
whose bin does not fall or whose chunk does not rise or lies outside the group
(a header with a top bitplane above 25 makes the group empty). Its allocation
records therefore name only chunks of their own groups. The packet's content
is then free, but it carries the error flag, and no other segment changes.

A drain (context reset, or halt) is not a clear. The context stops drawing new
work and its port drops beats. Segments that were received completely before the
drain started are transformed, coded and written normally. The segment being
received is discarded and written as a header-only packet with H = 0 and the
partial and reset flags (for a reset) or the partial and error flags (for a
halt). Bursts and lane jobs already issued retire, and their results are
discarded when they belong to the discarded segment (each carries the context's
epoch, which increments at the start of every drain). Counters stay consistent
and ring pointers are kept. A halted context waits for RESUME or a RESET. A
RESET of a halted context drains it exactly as it drains a running one (the
epoch increments and a RESET_DRAIN entry is logged). A reset context returns to
the running state when its drain completes (to the halted state if its
configuration check fails), and CTRL[1] reads 0 from then on. A
register access in the first cycle after the drain completes is served
normally.

A drain never waits for ring room. From the start of a drain until it
completes, the allocation of each segment of the context starts without the
budget-room rule of the Ring section, and each of its packets, when its pack
job comes up in order, is written if it fits whole in the ring's free room (the
ring holds at most ``RING_SIZE - 32`` bytes). Otherwise the packet is dropped:

* no byte of it is written and RING_WRITE stays where it is,
* its slots are freed as for a written packet,
* it counts in neither PACKETS nor LAST_BYTES and sets no packet interrupt,
* one PACKET_DROPPED entry is logged with the segment number and the padded
  length of the packet.

The header-only packet of the drain needs only its own 32 bytes. A packet that
can never fit the ring becomes its stub with a PACKET_TOO_LARGE entry, as
outside a drain, and the stub is dropped in the same way when even its 32 bytes
find no room. The packets that are written are exactly those the segments would
give without the drain. The archive variant is unchanged, because its job
buffers never wait for room. For example, take a context with a budget of 4 MB
and a ring of 24 KB whose software polls CTRL after a RESET without reading the
ring. Each packet of its earlier segments is written if it fits the free room
and dropped if not, and so is the header-only packet of the drain, which needs
32 bytes. CTRL[1] then clears without a single ring read.

The time a drain takes has no term that depends on the software of the draining
context. After a RESET, CTRL[1] clears once the work already in flight has
retired:

=============================================== ================================
term                                            bound
=============================================== ================================
opens still on their way                        ``2 K_max + 4`` clocks
transform and coding of the segments received   as for any segment, under the
before the drain (at most four)                 share rules of Shared engines
allocation of those segments in rda             one walk each, behind the
                                                segments rda already holds
pack jobs of the context (at most four), in     sizing pass, then the write of
order behind the jobs already issued            the packet or a drop decided
                                                within a few clocks
bursts of the context in flight                 their B and R responses
=============================================== ================================

Jobs of other contexts ahead in pack do not wait for room either, because they
are issued only with room for their whole budget. This holds while the software
of those contexts moves RING_READ only forward over packets it has read, as the
Ring section requires. A RING_READ written backward can make such a job wait
inside pack, and the drain then waits with it.

The configuration check is the one made at enable, on the fields latched
then, and a RESET latches nothing, so it cannot clear a failed check. A
context halted by its check therefore goes back to the halted state when the
drain of a RESET completes, with STATUS[2] still set and no second
CONFIG_INVALID entry, and RESUME leaves it halted as well. Running would mean
running on the very fields that failed. Software disables the context,
corrects the registers and enables it again, which repeats the check.

Ingest decides each open from the context state of the clock before, and the
open then waits in the event channel behind at most two opens of every context.
An open can therefore reach the scheduler up to ``2 K_max + 4`` clocks after the
context left the running state (``K_max`` is 4 or 8, the contexts of the
variant). The scheduler takes it, and ingest closes that segment at once with
H = 0, so it becomes the header-only packet of the drain. A context leaves the
draining or halted state no earlier than ``2 K_max + 4`` clocks after it left
the running state, so such a segment always has its record and its packet, and
the packet numbers of the context keep no gap.

rst_ni resets every register, counter and pointer. No port accepts a transfer
while it is asserted, nor in the two cycles after its release (three for the
sensor ports and the register port), and the first transfer after that is
accepted normally. rst_ni also resets the AXI4-Lite slave, which drops a
response in flight, so the host's master and its interconnect port must be
reset with it or have no access in flight when it is asserted.

Shared engines
--------------

The coder lanes and the vertical transform are shared by the contexts. Each
enabled context ``c`` has its weight ``w_c`` (WEIGHT), and ``S`` is the sum of
the weights of the enabled contexts. In strict-share mode (CTRL[0] = 0, the
reset value) a context draws only its weight's share of an engine and idle
capacity is not lent, so its latency does not depend on when other contexts'
work arrives. In lending mode (CTRL[0] = 1) an idle engine serves any context
with work, in the same weighted order. Neither mode ever changes a packet.

Isolation under a faulty stream is measured in strict-share mode on segment
latency. A segment's latency runs from the clock its last beat is taken at the
sensor port to the first clock at which ``irq_o`` is seen high for the
RING_WRITE update that covers its packet. Every segment a stream sends counts.
Under a fault in one stream, the latency of every segment of each other stream
must stay within 10% of the same segment's latency in a run of the same streams
without the fault. Because strict share makes a context's latency independent
of when other contexts' work arrives, this holds segment by segment, not only on
average. The worst and the mean segment latency of each of those streams must
also stay within 10% of the same figures without the fault, and every one of its
packets must be byte-identical to that run's.

A lane whose bit in CTRL[15:8] is cleared finishes the group it holds and takes
no new one. With every bit cleared no group is dispatched and coding waits.

Lanes
~~~~~

Groups go to the lanes through treeprep, the one loader shared by every lane.
It writes the nodes of one group after another into the lanes' idle banks at
two coefficients a clock (``32 NB`` clocks for a full group), and holds up to
eight groups in flight, so the band reads of the next groups are made while
the current group drains and the memory latency is paid once per run of
groups, not once per group. A group claims its lane from the clock treeprep
takes it until the lane takes its ready record, and the scheduler sees a lane
as free only while its idle bank is free and no group is claimed for it. Every
group in treeprep therefore has a bank to drain into, and a lane whose bank is
busy never holds up a group for another lane. The scheduler picks the context,
and then the lane by the estimated work ahead of each lane (below). Work is
counted in lane cycles, the clocks a lane holds a group's bank, which the lane
reports in the ``cycles`` field of its result.

A group's nodes reach its lane's bank two clocks after treeprep selects them,
through a register in treeprep and one in every lane. The ready record of a
group follows its last node pair, and a lane takes it only once that pair has
been written.

A lane holds two banks, so a group can wait behind the group being coded in its
lane. A lane frees a bank once its walker has read the group's last word. The
flush of the arithmetic coder, the last lengths and the write of the partial
beats finish in the lane's close stage while the next group is walked, so they
are not counted in the group's lane cycles.

Per lane the scheduler keeps the work ahead, which gains the estimate ``e_c``
charged at each dispatch to the lane, loses one every clock down to 0, and
returns to 0 once the lane has reported every group it was given. Lanes are
ordered by work ahead, then by groups given and not reported, then by index,
from values at most one clock old. The best open lane is the first enabled lane
in this order that is free.

A group of context ``c`` goes only to a lane that fits it. Let ``A`` be the
least work ahead of the enabled lanes. A lane fits when it is enabled and its
work ahead is at most ``A + e_c``, or at most ``A + e_c / 8`` (rounded down)
for the last group of a segment, because the segment is coded only once that
group is. The group at the pointer goes to the best open lane as soon as a lane
that fits is free, and is held until then. While a group is held the pointer
stays on its context, so no other context dispatches. For example, take
``e_c = 5,000``, seven lanes without a free bank and with 4,600 to 10,100 clocks
of work ahead, and an eighth lane with a free bank and 17,000 ahead. ``A`` is
4,600 and the limit 9,600, so the group waits for a bank of one of the lanes at
or below 9,600 and does not queue behind the 17,000. Were it the last group of
its segment, the limit would be 5,225 and only the lane at 4,600 would fit.

The figures are pipelined. ``A`` comes from a tree of registered compares over
the enabled lanes, so it is three clocks old. The limit ``A + e_c`` is formed in
the next clock for every context, and each lane's work ahead is compared with
it in the clock after, so a fit uses ``A`` five clocks old, ``e_c`` and the
last-group flag two, and the lane's own work ahead one. No lane fits a context
in the two clocks after its segment starts coding, because the flags of those
clocks were formed for the previous segment.

The lane choice changes only which lane takes a group, and when. It changes no
packet, no charge and no share, and the wait bound below holds as stated. A
hold ends at the latest once every enabled lane is free, because the lane with
the least work ahead then fits whatever the limit. No charge is added while
the pointer holds, so the work ahead of every lane only falls, and the figures
show the fit at most eight clocks after the last lane became free or the
previous dispatch was made, whichever is later. That happens within the ``D``
of the bound after the previous dispatch, as it did without the hold, and ``D``
is above the seven clocks that the figures need to show the previous
dispatch's charge.

The terms below are kept per context.

=========== ================================================================
term        value
=========== ================================================================
``Q``       quantum, 256 lane cycles per unit of weight
``W_c``     worst case, set when a segment starts coding from the latched NB
            and the segment's bin cap register ``C`` (8.4 fixed point):
            ``4096 NB`` in lossless mode, ``min(4096 NB, 8 C NB)`` in lossy
            mode (the bin cap of a full group row), never below ``Q``
``e_c``     estimate of a group's cost: ``W_c`` until the context's first
            report after reset, an enable or (in the archive variant) a job
            start, then that report's cost, then an eighth of the way
            towards each further reported cost, always kept between ``Q``
            and ``W_c``
``d_c``     deficit, in lane cycles
``b_c``     token bucket (strict-share mode), in lane cycles times ``S``
``N``       number of lanes enabled in CTRL[15:8]
``K``       number of enabled contexts, those not in the disabled state
=========== ================================================================

Dispatch order
^^^^^^^^^^^^^^

A pointer visits the contexts in index order. The context at the pointer
dispatches a group when it has one ready, ``d_c >= 0``, ``b_c >= 0`` in
strict-share mode, treeprep has a free job slot and an enabled lane is free, and
the lane choice above does not hold it. The
dispatch charges ``e_c`` to the deficit. The pointer stays while the context
may dispatch or waits only for treeprep or a lane, and otherwise moves to the
next context after one clock. A context reached by the pointer with a group
ready receives its quantum ``w_c Q``, and a context with no group ready gives up
a positive deficit.

A context that has had no report yet has one group on the lanes at a time.
Its first group is charged ``W_c`` and its report returns the difference in
full, and the next group waits ``4 K_max + 8`` clocks more (``K_max`` is the
number of contexts of the variant, 4 or 8) so that its charge is taken at the
reported cost. We start high because a low first estimate would let every
context dispatch about once a round while the lanes fill, whatever its weight,
and the reports would correct that only after the groups were coded.

In lending mode the quantum is added to the deficit, and a lane's report
corrects the deficit by ``e_c - cycles``, taken with the estimate current at the
report. There is no bucket, so an idle lane goes to the next context with work.

In strict-share mode a context reached with ``d_c >= 0`` starts its visit with
``d_c = w_c Q``, and one reached with ``d_c < 0`` adds ``w_c Q`` and is raised to
0 if it is still negative. A visit therefore dispatches at least one group and,
because every charge is at least ``Q``, at most ``w_c + 1``. The deficit only
orders the contexts here, and is not corrected. The share itself is kept by the
buckets:

* every clock ``b_c`` gains ``N w_c`` while it is below its cap ``1024 w_c S``
  (4 quanta in lane cycles). It can pass the cap by two clocks' gain.
* a dispatch takes ``max(e_c, 32 NB N) S`` from ``b_c``, and a report adds
  ``(e_c - cycles) S``. ``32 NB`` is the treeprep time of a full group of the
  context, so ``32 NB N`` lane cycles are its share of treeprep, and a context
  of cheap groups (a saturated stream, for example) cannot take more than its
  weight's share of treeprep either. A group of fewer rows is charged the same,
  which only slows the context that sends partial group rows.
* a context with ``b_c < 0`` is passed over even when lanes are idle. Idle
  lanes are not lent.

With every context backlogged, each context's lane cycles approach ``w_c / S`` of
the ``N`` lanes, and a context without work leaves its share unused. Because
``N w_c`` is gained per clock and ``cost S`` is charged, no division is needed.
The products with ``S`` are pipelined: a charge uses the product as computed
within the last 18 clocks, and a report reaches the bucket 8 clocks after it is
accepted.

Wait bound
^^^^^^^^^^

In strict-share mode a context that has a group ready and ``b_c >= 0`` is
dispatched within

.. code-block:: none

   B_c = (S - w_c + K) * D + 8  clocks,   D = max(T, J) + 4

as long as its bucket stays non-negative (a report of its own group that cost
more than its estimate can make it negative). A context waiting for its first
report counts as having no group ready. ``T`` is the longest time a treeprep
job slot stays taken, from taking a job to the lane taking its ready record
(at least ``32 NB`` clocks of reads, plus memory latency and the hand-over to
the lane), and ``J`` is the
longest lane job, from taking the bank to the free bank being seen by the
scheduler. Before it, at most ``S - w_c + K - 1`` groups of other contexts are
dispatched, at most ``w_j + 1`` per context ``j``. The bound needs at least one
enabled lane.

After a dispatch the bucket needs at most ``ceil(max(e_c, 32 NB N) S / (N w_c))``
clocks to be non-negative again, ``ceil(W_c S / (N w_c))`` at the worst case,
plus the refill for any report that found the group dearer than its estimate.

For example, at NB = 8 and W = 32 with four contexts of weights 4, 2, 1 and 1
(``S = 8``, ``K = 4``) and eight lanes, a full group loads in 256 clocks of
reads, and the bounds are ``8 D + 8``, ``10 D + 8`` and ``11 D + 8`` clocks for
the contexts of weight 4, 2 and 1. With ``T = 400`` and ``J = 2400`` that is
``D = 2404`` and 26,452 clocks for a weight-1 context, with at most 10 other
groups dispatched before it. A weight-1 context charged 2,000 lane cycles
refills in 2,000 clocks. W sets only the number of groups per segment (32) and
does not enter the bound.

No bound is given for lending mode, where a context's deficit can be left
several quanta negative by its reports, so it may need more than one visit.

Changes
^^^^^^^

Weights are latched at enable, so ``S`` changes only when a context is enabled
or becomes disabled. Every bucket then restarts at 0 and refills from the clock
its new products with ``S`` are ready, within 16 clocks. A change of CTRL[15:8]
changes ``N`` within two clocks and keeps the buckets, and a lane whose bit is
cleared finishes its group and reports it normally. In lending mode the buckets
are held at 0, so a switch to strict-share mode starts them at 0, and the switch
also clears every deficit so that no visit starts above its quantum. Otherwise
deficits and estimates are kept across every change.

Vertical transform
~~~~~~~~~~~~~~~~~~

vdwt holds one band block job per context and works on one strip at a time. A
strip is one group column of the job over all of its coded rows, which is one
run of the segment buffer. The V1 column state lives inside its strip, and V2
and V3 finish earlier strips in their own group buffer slots, so vdwt changes
context only between strips and never in the middle of one.

vdwt reads the true rows of a strip in bursts of 8 beats from the start of its
run, so a burst holds ``8 / PB`` rows and the last one can be shorter. Each
coded row past the true line count is read from the row it mirrors, as a burst
of its own. At W 16 and NB 2, for example, a strip of 64 true rows is 16 bursts
of 4 rows, and a strip of 13 true rows is 3 bursts of 4 rows, one of 2 beats
for row 12 and 3 bursts of 2 beats for rows 13 to 15.

Each context has four group buffer slots of one group column each, and group
column ``g`` uses slot ``g mod 4``. A group row leaves for the coefficient
store as soon as all of its words are in, and the slot's next column writes
only the group rows that have left. This matters at Lxy 3, where V3 of a group
column needs the V1 output of the strip three columns later, because the 9/7
lifting of H2 and H3 reaches past the strip's right edge. Its last group rows
are done only after that strip, and the next column of the slot starts on its
first rows meanwhile, so V1 keeps its rate of two coefficients a clock. The
coefficient store holds the same words whatever the order of the group rows,
and a job is done only after the B response of its last burst.

The work of a strip is counted in vdwt cycles, the clocks for which it holds
the V1 lanes. V1 takes one band pair of one column per clock, so a strip costs

``C = 8 * Hc * P``

cycles, where ``Hc`` is the number of coded rows (the line count rounded up to
a multiple of 8, folded rows included) and ``P`` is the number of band pairs in
the block (1 to 4). A full strip (64 rows, 8 bands) costs 2,048 cycles. A
segment of one line still costs ``Hc = 8`` rows a strip, so a stream that closes
a partial segment after every line (review finding B1) pays for the mirrored
rows it makes vdwt transform and cannot take more than its share that way.

Each context has a token bucket ``T_c`` in vdwt cycles scaled by ``S``, so that
no divider is needed. The buckets work as follows:

=================================== ========================================
event                               effect on ``T_c``
=================================== ========================================
a clock in which ``c`` holds a job  gains ``w_c`` if it is below ``4096 * S``,
                                    except in the hold after it took the job
a clock in which ``c`` holds no job gains ``w_c`` if it is below 0, and in
                                    strict-share mode is set to 0 if it is
                                    above 0
a strip of ``c`` starts             loses ``C * S`` if it is above
                                    ``-4096 * S``
reset                               set to 0
=================================== ========================================

A context without a job pays off its debt but saves nothing, so it cannot save
up idle time and then hold vdwt for a long burst. It also does not carry the
debt of its last strip into its next job, nor, in strict-share mode, the
tokens it earned while it waited behind other contexts in that job. Lending mode
keeps those tokens, because there a context also waits behind borrowed strips
and would lose part of its share with them. In strict-share mode a context
that uses less than its share therefore finds ``T_c`` at exactly zero when a
job of one strip arrives, as long as the job comes at least ``C * S / w_c``
clocks after its previous strip started. More generally, the clocks at which it
becomes eligible depend only on when its own jobs arrived and what its own
strips cost, and not on how long other contexts held vdwt, as long as ``T_c``
stays below the cap.

``S`` here counts every context that is enabled or still holds a vdwt job, so a
draining context keeps its weight until its last job is done. A context is
eligible when it has a strip ready to start and ``T_c`` is zero or more.
Eligible contexts are served in the order in which they began to wait. A
context that takes a job begins to wait at the next strip start, behind every
context that was waiting already, and contexts that take jobs between the same
two starts are served by index, lowest first. We do not order them by the
clock of their jobs, because segments that close together reach vdwt one a
clock, in an order that the other streams' history sets. The context whose
strip has just started goes behind every other, including the contexts that
take jobs while its strip is being read. Unlike a round robin, the order of two
contexts therefore does not depend on which context was served before them. For
example, when contexts 2 and 0 take jobs in that order while a strip of context
1 is being read, the next strips go to 0 and then 2, and they start in the same
clocks if the strip being read is context 3's instead.

Because those jobs arrive one a clock, no strip starts within two clocks a
context after any context takes a job (8 clocks in the payload and 16 in the
archive variant), so that a burst of jobs that reaches an idle vdwt is also
served by index. A
context that takes a job earns nothing until this hold ends, so the contexts of
a burst also come due for their next strips in the same clock. The hold applies
only while more than one context is enabled or holds a job. For example, when
contexts 3, 2 and 0 take jobs in consecutive clocks on an idle vdwt, their
strips start in the same clocks as when they take them in the order 0, 2, 3,
and context 0 goes first.

An eligible context waits for at most one strip of each other context, the one
being read included, which is at most ``N - 1`` strips with ``N`` contexts.
With every context backlogged the order goes round all of them in turn, and
each one draws ``w_c / S`` of the vdwt cycles, because the buckets fill at
``S`` in total, which is exactly what one busy engine spends.

In strict-share mode vdwt starts a strip only for an eligible context and
otherwise stays idle, so a lone context gets ``w_c / S`` of the cycles and no
more. In lending mode, when no context is eligible, vdwt starts a strip of the
context with one ready that has waited longest, in the same order, and charges
it the same way. Because a strip is charged only above ``-4096 * S``, the debt a
context can run up by borrowing stays below three full strips.

For example, with weights 4, 2, 1 and 1 (``S = 8``) and full strips, context 0
pays 16,384 tokens a strip and earns them back in 4,096 clocks, during which the
other three contexts run the remaining 2,048 of every 4,096 cycles.

As a second example, a backlogged context of weight 64 with full strips shares
vdwt with a context of weight 13 (``S = 77``) that sends one segment of W 8 and
NB 1 every 4,096 clocks. Each such segment is one strip of 512 cycles, which
costs 39,424 tokens and is earned back in 3,033 clocks, mostly while the
context waits for its next segment. Each strip therefore starts once the wide
context's strip being read is done, at most 2,048 cycles after its job arrives.

Archive variant
---------------

``ith_archive_top`` recompresses cubes from memory to memory. It has the ports
of the payload top without the sensor ports, and eight contexts, each fed by a
job queue instead of a sensor port. CONFIG reads 8 contexts, 8 lanes and the
archive bit. Everything after the input (transforms, coding, allocation, the
packet format, the shared engines, errors and drains) is the payload's, so a
job's packets are exactly those of a payload context that received the job's
lines with the job's settings. The differences are listed here.

Job queues
~~~~~~~~~~

Software writes 64-byte descriptors into a ring of ``Q_ENTRIES`` entries at
``Q_BASE`` (entry ``n`` at ``Q_BASE + 64 n``) and then writes the index after
the last new entry to ``Q_TAIL``. The block works through the entries from
``Q_HEAD`` in order, one job at a time per queue, and moves ``Q_HEAD`` past an
entry once the entry's completion record is in memory. ``Q_HEAD == Q_TAIL``
means the queue is empty, so at most ``Q_ENTRIES - 1`` entries are pending. A
queue runs while its context is enabled (CTRL[0]). Its next descriptor is
read as soon as the one before it has been checked, but the job starts only
when the previous job of the queue is complete, because a job sets its
context's geometry and layout (below).

Descriptor (little-endian 32-bit words):

==== ==========================================================================
word fields
==== ==========================================================================
0    source address bits 31:0; bits 4:0 must be 0 (the cube starts on 32 bytes)
1    [7:0] source address bits 39:32, [31:16] line count L (1 to 65,535)
2    geometry, as the GEOMETRY register ([7:0] W/8 - 1, [15:8] NB - 1, [18:16]
     Ls, [21:20] Lxy, [24] input order, [25] progression)
3    [4:0] as SEG_MODE, [27:16] bin cap as BIN_CAP
4    budget in bytes per segment
5    [7:0] ROI first group column, [15:8] last, [18:16] first group row, [22:20]
     last
6    [15:0] saturation level, [23:16] monitored band
7    tag, copied to the completion record
8    job buffer address bits 31:0; bits 7:0 must be 0 (256-byte aligned)
9    [7:0] job buffer address bits 39:32
10   job buffer size in bytes, a multiple of 32
11   reserved, 0
12   reserved, 0
13   reserved, 0
14   reserved, 0
15   reserved, 0
==== ==========================================================================

The cube is ``L`` lines of ``W * NB`` samples of 16 bits, back to back from the
source address in the descriptor's input order (the line layout of "Sensor
streams"). The job is cut into ``ceil(L / 64)`` segments numbered from 0; every
segment has 64 lines except the last, which has ``L mod 64`` lines when that is
not 0 and is then flagged partial (only partial). The committed set of every
segment of the job is taken from words 3 to 6.

Completion record. When the job's last packet is written (its last B response
in), the entries that its packets call for are in the log, and no unit holds
an error entry of the context that the log has not yet taken, the block writes
one 32-byte beat over bytes 32 to 63 of the entry, then moves ``Q_HEAD`` and
sets the queue's IRQ_PENDING bit. The queue counts the entries it waits for
from the reports of the job's packets: a stub that pack made for want of room
calls for one PACKET_TOO_LARGE entry, and a budget stub for one BUDGET_STUB
entry, also when it did not fit the job buffer (see Output). It counts the entries of
both codes that the log takes for the context during the job, and the record
waits until each count has reached its due. The record therefore does not
depend on the order in which a unit raises an entry and reports its packet,
and word 8 names the job's first entry however long the log takes. A
CODED_AREA_FULL entry is not counted, because it is in the log before its
segment's pack job starts (see Error log), and so before the packet is
reported. The truncated flag it sets shows in word 11 and leaves the status
DONE. When the job's first entries are the CODED_AREA_FULL and BUDGET_STUB
entries of one segment, word 8 names whichever the log took first.

The BUDGET_STUB entry and the stub flag of a budget stub come from one
decision. rda decides that the available rate is negative, raises the entry
and marks every allocation record of the segment, and pack makes the stub
from that mark instead of from its own sizing, so the two cannot disagree and
no record waits for an entry that is never raised. An assertion checks in
simulation that pack's own sizing gives the same answer.

==== ==========================================================================
word fields
==== ==========================================================================
8    [7:0] status (below), [11:8] error code of the job's first error entry, 0
     if none, [31] 1 (record written)
9    bytes written to the job buffer, each packet with its padding to 32 bytes,
     up to the first packet with a refused write
10   packets written, up to the first packet with a refused write
11   [7:0] OR of the flags bytes of the job's packets, also of those not written
     for want of space
12   tag (word 7)
13   [15:0] failed checks of a refused descriptor (below), 0 otherwise
14   0
15   0
==== ==========================================================================

====== =========== ===========================================================
status name        meaning
====== =========== ===========================================================
0      DONE        every segment was coded and written
1      REFUSED     the descriptor failed a check; nothing was read or written
2      ABORTED     the queue was aborted, or its context disabled or reset,
                   during the job
3      TRUNCATED   at least one packet did not fit the job buffer (stub or
                   missing, below)
4      ERROR       a firewall or AXI error halted the context during the job
====== =========== ===========================================================

Checks. A descriptor is refused, with an error entry BAD_DESCRIPTOR and its
completion record, when any of these holds (bit of word 13 and of DATA1):
[0] L is 0; [1] Ls is above ``min(5, floor(log2 NB))``; [2] the budget is below
8; [3] a reserved word is not 0; [4] the source address is not aligned or the
source range (``L W NB 2`` bytes) is not inside the input window; [5] the job buffer is not aligned, is smaller than
32 bytes, or is not inside the output window; [6] WORK_SIZE is below the work
region the geometry needs; [7] the descriptor's read was answered with an
error. A refused descriptor never halts the queue or its context, and the next
descriptor is taken.

Checks 0 to 5 and 7 are made when the descriptor has been read, and word 13
holds every one of them that fails. Check 6 comes last: it is made only for a
descriptor that passes all the others, when its job starts, because the work
region a geometry needs comes from the layout calculation in csr that the
enable of a context also uses, and csr lays out a job only at its start. Word
13 therefore never holds bit 6 together with another bit, and a descriptor
that fails check 6 alone is refused when its turn comes, once the previous job
of the queue is complete.

Output. The packets of a job are written to its job buffer back to back from
offset 0, each padded to 32 bytes, with no wrap and no waiting for space.
A packet whose padded length does not fit the space left becomes the stub with
the stub and truncated flags and a PACKET_TOO_LARGE entry, written if 32 bytes
are left, and otherwise not written at all (the status is then TRUNCATED and
the packet counts as not written). A budget stub that does not fit is handled
the same way and keeps its BUDGET_STUB entry, so it raises BUDGET_STUB (from
rda) and then PACKET_TOO_LARGE (from pack), and its flags are stub and
truncated. RING_WRITE reads the bytes written to the current job's buffer, and
RING_READ has no effect.

A job-buffer write answered with an error halts the context like any AXI
error. Words 9 and 10 of the record then count only the packets ahead of the
first packet that had a burst refused, so the first word 9 bytes of the buffer
always hold whole packets that memory accepted. The packets after it are still
written (the drain finishes the segments already read), and they count in
word 11, but not in words 9 and 10. RING_WRITE moves past every packet pack
writes, so it can be ahead of word 9. For example, with packets of 2,624 and
2,688 bytes and writes refused from offset 2,816, word 9 is 2,624 and word 10
is 1.

Input. The context reads the cube through the memory master (ID 9) in bursts
that follow the rules of "Memory master", and feeds its ingest in line order.
It starts a segment only when the context has a free segment slot and sends a
beat only when the input FIFO has room, so an archive job never drops a beat:
OVERRUN_BEATS stays 0, and LINE_TIMEOUT has no effect in the archive variant.
A read answered with an error halts the context like any other AXI error.

Job start. A job starts when its descriptor has passed the checks, the previous
job of the queue is complete and the context is running. Its start has the
effect that enabling a payload context has on the latched fields: the geometry
and layout (WORK_NEEDED) come from the descriptor, the output window of pack is
the job buffer, the segment number and RING_WRITE restart from 0. The weight,
the work region and the windows are those latched at enable. A job start never
changes the weight sum ``S`` of "Shared engines", so one queue's jobs do not
disturb another queue's share.

Queue registers
~~~~~~~~~~~~~~~

Queue ``i`` (0 to 7) has its registers at ``0x1000 + 0x40 * i``, next to the
context registers of context ``i`` at ``0x100 * (i + 1)``. Q_BASE, Q_ENTRIES
and the windows are latched with the other fields when ENABLE goes from 0 to 1.

====== ============== ==== ====================================================
offset name           type fields
====== ============== ==== ====================================================
0x00   Q_BASE_LO      RW   [31:6] descriptor ring base, 64-byte aligned
0x04   Q_BASE_HI      RW   [7:0] address bits 39:32
0x08   Q_ENTRIES      RW   [15:0] entries in the ring (2 to 65,535)
0x0C   Q_TAIL         RW   [15:0] index after the last entry written; a value
                           not below Q_ENTRIES is refused with SLVERR
0x10   Q_HEAD         RO   [15:0] index of the next entry to complete
0x14   Q_CTRL         RW   [0] ABORT (write 1; reads 1 until the abort is done)
0x18   Q_STATUS       RO   [0] job in progress, [1] descriptor fetched and
                           waiting, [15:8] status of the last completion
0x1C   Q_JOBS         RO   completion records written
0x20   Q_SKIPPED      RO   entries skipped by aborts
0x24   IN_BASE_LO     RW   [31:12] input window base, 4 KiB aligned
0x28   IN_BASE_HI     RW   [7:0] address bits 39:32
0x2C   IN_SIZE        RW   [31:12] input window size in bytes
====== ============== ==== ====================================================

In the archive variant, RING_BASE and RING_SIZE of a context give its output
window, inside which every job buffer must lie; the descriptor ring must lie
inside the input window. GEOMETRY, COMMIT and the shadow registers are not
used and read as written. The configuration check at enable leaves out the
geometry (checked per descriptor) and requires Q_ENTRIES of 2 or more, and
Q_HEAD and Q_TAIL below Q_ENTRIES.
IRQ_PENDING[7:0] is set per completion record of queue ``i`` and [15:8] when
context ``i`` logs an error entry or halts; bits 16 and 17 are as in the
payload variant.

Q_HEAD is kept across a disable, so that pending entries run after the next
enable, and Q_TAIL is checked only against the Q_ENTRIES of its write. A
Q_ENTRIES rewritten smaller while the context is disabled can therefore leave
Q_HEAD or Q_TAIL outside the ring, and the enable is then refused with
CONFIG_INVALID bit 9 (the context halts with STATUS[2] set). To use the smaller
ring, software disables the context, writes a Q_TAIL inside it, writes ABORT
and enables the context once Q_CTRL[0] reads 0: the abort moves Q_HEAD to
Q_TAIL (see Abort). An ENABLE written while the disabled queue is still
skipping for an abort or writing a record takes effect when it is done, so the
check sees the Q_HEAD the queue starts from.

Abort
~~~~~

Writing 1 to Q_CTRL[0] drains the context exactly like a context reset (same
epoch rule, the segment being read is written as a header-only packet with
the reset flag, segments read completely before the abort are coded and
written). When the drain is complete, the job in progress, if any, gets its
completion record with status ABORTED and what it wrote so far, and the queue
skips every later entry up to the Q_TAIL value of the cycle in which ABORT was
written: Q_HEAD moves to that value, Q_SKIPPED counts them, and those entries
are neither read nor written. Q_CTRL[0] then reads 0 and the queue takes the
entries that software adds from there on. An abort of one queue never changes
another queue's packets or completion records.

A firewall or AXI error of a context halts it through the same drain; the job
in progress is completed with status ERROR, and the queue waits for RESUME or a
context RESET before it takes its next entry. A RESET that comes while the
halted context is still draining ends the job with status ABORTED instead, as
below.

Disabling a context (CTRL[0] written with 0) during a job drains it as well,
with the reset flag on the header-only packet but without a RESET_DRAIN entry.
When the context is disabled, the job gets its completion record with status
ABORTED and what it wrote so far, and ``Q_HEAD`` moves past it. Later entries
are not skipped: they stay pending and run once the context is enabled again.
A descriptor read ahead is dropped with the disable and read again after the
enable, so software may rewrite pending entries while the context is disabled.
A record that was due or being written when the context was disabled is
written all the same.

A disable never cancels an abort. When an abort is in progress at the disable,
or reaches the queue in the same cycle, the job gets its record with status
ABORTED once the context is disabled, and the abort then skips the pending
entries up to its Q_TAIL as above. An ABORT written while the context is
disabled skips at once. Its skip is counted in the ring that the next enable
will latch, so Q_SKIPPED grows by ``(Q_TAIL - Q_HEAD) mod Q_ENTRIES`` with the
Q_ENTRIES value of the cycle in which ABORT was written. For example, with
Q_HEAD 15, Q_ENTRIES rewritten from 16 to 20 after the disable and Q_TAIL 1,
the abort skips entries 15 to 19 and 0, Q_SKIPPED grows by 6 and Q_HEAD
becomes 1. When that Q_ENTRIES is not above Q_HEAD, the entries from Q_HEAD on
are outside the ring and only entries 0 to ``Q_TAIL - 1`` count, so Q_SKIPPED
grows by Q_TAIL. For example, with Q_HEAD 6, Q_ENTRIES rewritten from 8 to 4
and Q_TAIL 2, Q_SKIPPED grows by 2 and Q_HEAD becomes 2.

A context RESET (CTRL[1]) during a job ends the job with status ABORTED and
what it wrote so far, moves ``Q_HEAD`` past it, and the queue goes on with the
next entry once the drain is complete, skipping none of the pending entries.
A job whose last packet was written before the RESET took effect ends DONE,
and its word 8 may then name the RESET_DRAIN entry. For this rule a job runs
from the cycle in which its queue hands the job start to csr. A RESET between that cycle and csr's answer thus ends the job as
ABORTED with nothing read or written, even when the drain is over before the
answer comes. A queue hands a start to csr only while its context is running,
so a RESET before that point only delays the job.

Meeting requests of the queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================ ===================================================
requests that meet                           outcome
============================================ ===================================================
Q_TAIL write and Q_HEAD move in the same     both take effect; the queue is empty only when the
cycle                                        two are equal after the cycle
Q_TAIL write while the queue is working      the new entries are taken after the ones before
                                             them; an entry already fetched is never read again
                                             while the context stays enabled
Q_TAIL write next to the ABORT write         the register port takes one write a cycle, so the
                                             two are ordered: the abort skips up to the Q_TAIL
                                             written before it, and entries added by a Q_TAIL
                                             written after it run after the abort
ABORT while no job is in progress            the drain finds nothing; pending entries up to
                                             Q_TAIL are skipped
ABORT while an abort is in progress          no further effect
ABORT and the disable of its context, in     the abort is kept: the job ends ABORTED and the
either order or in one cycle at the queue    skip follows once the context is disabled
RESET between the job start handed to csr    the job ends ABORTED with nothing written, and the
and csr's answer                             next entry runs without a skip
two queues at the memory master or an engine as two payload contexts: weighted, and no packet
                                             depends on the order
============================================ ===================================================

Meeting requests
----------------

A register write reaches the sensor ports after a fixed number of clocks.
Counting the clock of the write's handshake (the later of its AW and W
handshakes) as clock 0, a COMMIT applies to a first beat that the port takes
in clock 3 or later, a context RESET to beats taken in clock 4 or later, and
a disable (CTRL[0] written with 0) to beats taken in clock 5 or later. A beat
taken earlier is framed as if the write had not come. "The same cycle" in the
table below means clock 2 for a COMMIT and clock 3 for a RESET.

============================================ ===================================================
requests that meet                           outcome
============================================ ===================================================
software writes RING_READ while pack checks  pack uses the value before the write; the new value
free space                                   counts from the next check
RING_WRITE update and a read of RING_WRITE   the read returns the old or the new value, each a
in the same cycle                            consistent offset; the packet's IRQ bit is set after
                                             the new value is visible
COMMIT and a segment's first beat in the     the segment latches the set committed before that
same cycle                                   cycle; the new set applies from the next segment
write to a shadow field during a segment     no effect on the segment until COMMIT and a later
                                             segment start
GEOMETRY write while enabled                 no effect until the next enable
RESET and a segment close in the same cycle  the close wins: the segment is complete or partial
                                             as framed, and the drain applies to the next one
two contexts at a shared engine (vdwt, a     served in deficit-weighted order; in strict-share
lane)                                        mode each draws only its own share; the order
                                             between contexts is free and never changes a packet
two units or contexts at the memory          weighted round robin over units, and a quota of
channels                                     outstanding bursts per context; the order is free
a store written by one unit, read by another the consumer starts only after the producer's last
                                             B response for that slot
a slot freed and reused                      the producer reuses a slot only after the
                                             consumer's last read data has returned
error log push and pop in the same cycle     both take effect; a pop of an empty log reads zero
IRQ_PENDING write-1-to-clear and a new event the event wins: the bit stays set
in the same cycle
============================================ ===================================================
