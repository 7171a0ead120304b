Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan, and again later against a second reading of
the plan. Each row below is a fault that a reviewer could show with a concrete
case, the fix the design took, and the runs that cover it. A run is named as in
``dv/tests.list`` (bench, seed and ``+test=`` name, all part of ``make test``)
or by its make target. Where the cover is partial, the row says so.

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
     - ``mqc 1`` and ``mqc 2`` (about 4,900 terminated lengths a seed, of
       which about 2,600 are decoded by an independent decoder);
       ``make test-model`` (``test_mq.py``); ``lane 1`` and ``lane 2`` (every
       cutoff's prefix checked at the coder, a spread of cutoffs rebuilt by
       the model's decoder)
   * - O2
     - With 24 classes, a cutoff after chunk (9, 6) needs codewords 0 to 9 at
       their t = 6 ends and the rest at t = 7, but only summed rates were kept.
     - medium
     - Each lane writes a per-chunk length table into the coded store, and pack
       reads it with the chosen cutoff.
     - ``pack 1`` and ``pack 2`` (lengths read back from the length table at
       each cut); ``top 1 +test=lossy_97_1bpppb``, ``lossy_97_2bpppb`` and
       ``resolution_prefix`` (packets byte for byte against the model)
   * - O3
     - NB = 200 with Ls = 5 leaves H3[24] without a parent, and NB = 242 leaves
       H1[120], so those coefficients were never coded.
     - high
     - Every spectral index has exactly one parent: the last parent of a level
       adopts the extra child and the coarsest pairing is clamped.
     - ``make test-model`` (``test_tree.py``, every NB and Ls); ``treeprep``,
       ``bpc`` and ``lane``, seeds 1 and 2, with cases at NB 200 and 242;
       ``top 1 +test=nb200_lossless`` and the eight ``top 1 +test=nb242_*``
       runs
   * - O4
     - Charging a job's cost after it completes lets a weight-1 stream win about
       eight freed lanes in a row.
     - high
     - A job is charged an estimate at dispatch and corrected at completion.
     - ``sched 1`` and ``sched 2`` (modelled lanes, weights 4:2:1:1, one
       lossless stream); ``top 1 +test=streams_fair_share`` (real lanes)
   * - O5
     - Quality order in group order gave half the groups at full quality in half
       the packet.
     - medium
     - Up to four quality layers from the slope histogram, packed layer by layer.
     - ``make test-model`` (``test_quality_prefix_every_layer``); ``rda 1``
       and ``rda 2`` (layer cuts); ``pack 1`` and ``pack 2`` (layer order);
       ``top 1 +test=quality_layers``
   * - L1
     - A geometry change between segments moved the slot layout under a segment
       still in flight.
     - high
     - Geometry is latched at enable and fixes the layout; only non-layout fields
       change per segment.
     - ``csr 1`` and ``csr 2`` (a geometry write while enabled has no effect
       until the next enable)
   * - L2
     - Clearing a context with bursts and lane jobs in flight underflowed counters
       and misrouted late read data.
     - high
     - Reset, abort and halt are drains with per-context epochs; in-flight work
       retires and is discarded; ring pointers are kept.
     - ``sched 1`` and ``sched 2`` (reset drain and halt in mid-traffic);
       ``top 1 +test=context_reset_mid_traffic`` and the ``top N +test=random``
       seeds (resets under traffic, every packet and entry against the model);
       ``top 1 +test=streams_fault_reset`` fails on latency only (known issue)
   * - L3
     - Work-conserving shared engines let a faulty stream's early partial segment
       raise a healthy stream's latency by 15% to 36%.
     - high
     - Strict-share mode with token buckets on lanes and vdwt, and each group
       given to the open lane with the least estimated work ahead.
     - Partial. ``top 1 +test=streams_fault_dropout`` (largest segment ratio
       1.008), ``streams_fault_reset`` (1.029), ``streams_fault_line_segments``
       (1.002), ``streams_fault_noise`` (1.052), ``streams_fault_unread_ring``
       (1.013), ``streams_fault_saturated`` and
       ``streams_isolation_three_line_segments`` (1.087) pass.
       ``streams_isolation_reset`` fails the 1.10 limit at 1.126, with every
       packet of the other streams equal to the model's (known issue)
   * - L4
     - A segment with no complete line had no groups and never freed its slot; at
       H = 3 a single reflection read row -1.
     - high
     - H = 0 gives a header-only packet; rows fold with period 2(H - 1), and
       H = 1 replicates.
     - ``make test-model`` (``test_partial_segments``, H = 0 to 8 and 63);
       ``sched 1`` and ``sched 2`` (empty segments skip vdwt, lanes and rda);
       ``top 1 +test=partial_h0``, ``partial_h1``, ``partial_h5``,
       ``partial_h8`` and ``partial_h63``
   * - L5
     - At NB = 1 the group table swamped the budget, and a header-only packet
       exceeded a small budget.
     - medium
     - Table fields sized from the geometry, no length for empty codewords, an
       8-byte stub, and a budget register that refuses values below the stub.
     - ``make test-model`` (``test_budget_below_headers_gives_stub``, and
       ``test_rate_fill`` at NB 1 and 3); ``csr 1`` and ``csr 2`` (budget
       refusal); ``top 1 +test=budget_stub`` and ``nb1_lossless``
   * - B1
     - A stream closing a segment after every line coded eight mirrored rows per
       real row, enough to take all lanes.
     - high
     - Strict share caps it; the bin cap of a partial group row scales with its
       real line count.
     - Partial. ``lane 1`` and ``lane 2`` (bin cap at 1, 3 and 5 rows);
       ``vdwt 1`` and ``vdwt 2`` (a context sending H = 1 segments leaves the
       others within 0.7% of their share);
       ``top 1 +test=streams_fault_line_segments`` runs to the end with every
       drop numbered and logged and the other streams within the latency limit
       (1.002)
   * - B2
     - A two-stage interval loop in the arithmetic coder halves lane throughput.
     - medium
     - Renormalization shifts from the state table; carry and byte output after
       the loop.
     - ``mqc 1`` and ``mqc 2`` (1.0 bin per clock back to back);
       ``make synth-ith_mqc`` (+453 ps at the slow corner, outside CI)
   * - B3
     - With a lossless weight-1 stream, whole-group counting misses the 5% fair
       share either way.
     - medium
     - Share measured in lane cycles within each 256-dispatch interval, charged
       at dispatch.
     - ``sched 1`` and ``sched 2`` (worst 3.5% and 3.7%);
       ``top 1 +test=streams_fair_share`` (worst 2.4%)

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
     - Partial, at reduced widths. ``vdwt 1`` and ``vdwt 2`` (a W = 256 job
       beside small contexts that finish first);
       ``top 1 +test=streams_97_2bpppb`` (NB 1 to 32 at one sample a clock,
       no beat dropped). No run has a 2,048 by 256 stream
   * - S2
     - A packet larger than its whole ring waits for room that never comes, and
       the stream reports only overruns.
     - high
     - A packet that can never fit is replaced by a flagged stub, logged, and
       its slots are freed.
     - ``pack 1`` and ``pack 2`` (packets that can never fit a 512-byte ring);
       ``archive 1 +test=truncated`` (job buffers too small for their packets)
   * - S3
     - A context reset discarded complete earlier segments while only the current
       one was closed as partial.
     - high
     - Segments received before the reset finish normally; the current one is
       discarded and written as a header-only packet with the reset flag.
     - ``sched 1`` and ``sched 2`` (segments in flight finish during a drain);
       ``ingest 1`` and ``ingest 2`` (the open segment closes with H = 0);
       ``top 1 +test=context_reset_mid_traffic``, ``open_race_reset``;
       ``top 1 +test=streams_fault_reset`` fails on latency only (known issue)
   * - S4
     - After rst_ni, the memory controller delivered responses of transactions
       the block had forgotten, and continued a half-written burst.
     - high
     - The specification requires the AXI path to memory to be reset with rst_ni;
       the testbench memory model does so.
     - ``mem 1`` and ``mem 2`` (three resets in mid-traffic with the memory
       model reset); ``top 1 +test=reset_mid_traffic``
   * - S5
     - The group table's size depends on the cutoffs that rda has yet to choose,
       so the allocation missed 97% or the budget at small band counts.
     - medium
     - Length-field bits are part of each cutoff's rate; only fixed table bits
       are subtracted from the budget.
     - ``make test-model`` (``test_rate_fill`` at NB 1 and 3); ``rda 1`` and
       ``rda 2`` (cut bits in the fixed table bits)
   * - S6
     - A segment could latch a new budget with the old bin cap, or half of an ROI
       rectangle, when its first beat fell between two register writes.
     - medium
     - Per-segment fields go to a shadow set; COMMIT copies it whole, and a
       segment latches the committed set.
     - ``csr 1`` and ``csr 2`` (commit atomicity); the ``top N +test=random``
       seeds commit new sets between segments
