Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan, and again later against a second reading of
the plan. Each row below is a fault that a reviewer could show with a concrete
case, the fix the design took, and the test or run that covers it. A row whose
test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - O1
     - A cutoff's terminated length was fixed at the cutoff, but the safe prefix
       depends on bytes emitted later, so the length was either unsafe or not
       the model's.
     - high
     - The mqc checkpoints the interval top and byte count per cutoff and
       resolves each length from later bytes or at the flush, by the
       first-differing-bit rule of the algorithm specification.
     - ``mqc`` bench (about 4,900 terminated lengths a seed, of which about
       2,600 are decoded by an independent coder); model tests ``test_mq.py``;
       ``lane`` bench decodes every cutoff
   * - O2
     - With 24 classes, a cutoff after chunk (9, 6) needs codewords 0 to 9 at
       their t = 6 ends and the rest at t = 7, but only summed rates were kept.
     - medium
     - Each lane writes a per-chunk length table into the coded store, and pack
       reads it with the chosen cutoff.
     - ``pack`` bench (lengths read back from the length table at each cut);
       ``top`` bench, packets byte for byte against the model in resolution
       order at 1.0 and 2.0 bpppb and lossless (``lossy_97_1bpppb``,
       ``lossy_97_2bpppb``, ``resolution_prefix``)
   * - O3
     - NB = 200 with Ls = 5 leaves H3[24] without a parent, and NB = 242 leaves
       H1[120], so those coefficients were never coded.
     - high
     - Every spectral index has exactly one parent: the last parent of a level
       adopts the extra child and the coarsest pairing is clamped.
     - model ``test_tree.py`` over every NB and Ls; ``treeprep``, ``bpc`` and
       ``lane`` benches at NB = 200 and 242; ``top`` bench at NB = 200
   * - O4
     - Charging a job's cost after it completes lets a weight-1 stream win about
       eight freed lanes in a row.
     - high
     - A job is charged an estimate at dispatch and corrected at completion.
     - ``sched`` bench (fair share with modelled lanes, weights 4:2:1:1, one
       lossless stream)
   * - O5
     - Quality order in group order gave half the groups at full quality in half
       the packet.
     - medium
     - Up to four quality layers from the slope histogram, packed layer by layer.
     - model ``test_packet.py`` (quality prefixes); ``rda`` and ``pack``
       benches (layer cuts and layer order)
   * - L1
     - A geometry change between segments moved the slot layout under a segment
       still in flight.
     - high
     - Geometry is latched at enable and fixes the layout; only non-layout fields
       change per segment.
     - ``csr`` bench (geometry write while enabled has no effect)
   * - L2
     - Clearing a context with bursts and lane jobs in flight underflowed counters
       and misrouted late read data.
     - high
     - Reset, abort and halt are drains with per-context epochs; in-flight work
       retires and is discarded; ring pointers are kept.
     - ``sched`` bench (reset drain and halt in mid-traffic); ``top`` bench
       ``streams_fault_reset`` (a reset in mid-segment under four streams):
       every packet equals the model's, but the test fails, known issue:
       another stream's segment latency rises by up to 19.7% in single
       segments
   * - L3
     - Work-conserving shared engines let a faulty stream's early partial segment
       raise a healthy stream's latency by 15% to 36%.
     - high
     - Strict-share mode with token buckets on lanes and vdwt, and each group
       given to the lane with the least estimated work ahead, so that it does
       not wait behind another context's long group while other lanes are free.
     - ``top`` bench, every segment of the three other streams against the
       fault-free run over eight segments: ``streams_fault_unread_ring``
       (worst 1.035), ``streams_fault_noise`` (1.003) and
       ``streams_fault_saturated`` (1.055) pass; ``streams_fault_dropout``
       (1.304), ``streams_fault_reset`` (1.197) and
       ``streams_fault_line_segments`` (1.203) fail, known issue: every packet
       of the other streams equals the model's and the mean ratios stay
       between 0.967 and 1.015, but single segments rise above 10%
   * - L4
     - A segment with no complete line had no groups and never freed its slot; at
       H = 3 a single reflection read row -1.
     - high
     - H = 0 gives a header-only packet; rows fold with period 2(H - 1), and
       H = 1 replicates.
     - model ``test_packet.py`` (``test_partial_segments``, H = 0 to 8 and
       63); ``sched`` bench (empty segments skip vdwt, lanes and rda)
   * - L5
     - At NB = 1 the group table swamped the budget, and a header-only packet
       exceeded a small budget.
     - medium
     - Table fields sized from the geometry, no length for empty codewords, an
       8-byte stub, and a budget register that refuses values below the stub.
     - model ``test_packet.py`` (``test_budget_below_headers_gives_stub``) and
       ``test_targets.py`` (``test_rate_fill`` at NB 1 and 3); ``csr`` bench
       (budget refusal)
   * - B1
     - A stream closing a segment after every line coded eight mirrored rows per
       real row, enough to take all lanes.
     - high
     - Strict share caps it; the bin cap of a partial group row scales with its
       real line count.
     - bin cap scaling in the ``lane`` bench (rows 1, 3, 5); ``vdwt`` bench
       (one context sending H = 1 segments leaves the others within 0.7% of
       their weight share); ``top`` bench ``streams_fault_line_segments``
       runs to the end, and each one-line segment dropped for want of a slot
       has its own number and OVERRUN entry, but the test fails, known issue:
       another stream's segment latency rises by up to 20.3% in single
       segments
   * - B2
     - A two-stage interval loop in the arithmetic coder halves lane throughput.
     - medium
     - Renormalization shifts from the state table; carry and byte output after
       the loop.
     - ``mqc`` bench (1.0 bin per clock on back-to-back bins); ``make synth``
       of ith_mqc (+453 ps at the slow corner)
   * - B3
     - With a lossless weight-1 stream, whole-group counting misses the 5% fair
       share either way.
     - medium
     - Share measured in lane cycles within each 256-dispatch interval, charged
       at dispatch.
     - ``sched`` bench (lossless weight-1 stream, share measured in lane cycles
       per 256-dispatch window); ``top`` bench ``streams_fair_share`` (weights
       4:2:1:1 with real lanes, every context within 2.4% of its share in every
       window of 256 dispatches)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A 2,048 by 256 stream holds vdwt for 524,288 clocks per band block, while a
       512 by 1 stream fills both of its segment slots in that time and then
       overruns at a legal aggregate rate.
     - high
     - The strip engine keeps its carry state per context, and vdwt switches
       context at strip boundaries (about 2,048 clocks).
     - ``vdwt`` bench (up to four contexts interleaved; a W = 256 job finishes
       at about 82,000 clocks while two small contexts finish at 6,000 to
       15,000); ``top`` bench ``streams_97_2bpppb`` (four streams of NB 1 to
       32 at one sample a clock over four segments, no beat dropped)
   * - S2
     - A packet larger than its whole ring waits for room that never comes, and
       the stream reports only overruns.
     - high
     - A packet that can never fit is replaced by a flagged stub, logged, and
       its slots are freed.
     - ``pack`` bench (packets that can never fit a 512-byte ring);
       ``archive`` bench ``truncated`` (job buffers too small for their
       packets: a stub while 32 bytes are left, nothing once fewer are, records
       and buffers equal to the model, the other queues byte-identical to the
       run without the fault)
   * - S3
     - A context reset discarded complete earlier segments while only the current
       one was closed as partial.
     - high
     - Segments received before the reset finish normally; the current one is
       discarded and written as a header-only packet with the reset flag.
     - ``sched`` bench (segments in flight finish during a drain); ``ingest``
       bench (the open segment closes with H = 0); ``top`` bench
       ``streams_fault_reset``: the earlier segments and the H = 0 packet equal
       the model's, but the test fails, known issue: another stream's segment
       latency rises by up to 19.7% in single segments
   * - S4
     - After rst_ni, the memory controller delivered responses of transactions
       the block had forgotten, and continued a half-written burst.
     - high
     - The specification requires the AXI path to memory to be reset with rst_ni;
       the testbench memory model does so.
     - ``mem`` bench (three resets in mid-traffic with the memory model reset)
   * - S5
     - The group table's size depends on the cutoffs that rda has yet to choose,
       so the allocation missed 97% or the budget at small band counts.
     - medium
     - Length-field bits are part of each cutoff's rate; only fixed table bits
       are subtracted from the budget.
     - model ``test_targets.py`` (``test_rate_fill`` at NB 1 and 3); ``rda``
       bench (cut and presence bits in the fixed table bits)
   * - S6
     - A segment could latch a new budget with the old bin cap, or half of an ROI
       rectangle, when its first beat fell between two register writes.
     - medium
     - Per-segment fields go to a shadow set; COMMIT copies it whole, and a
       segment latches the committed set.
     - ``csr`` bench (commit atomicity)
