Algorithm
=========

Ithaca-HSIC codes each 64-line segment of a stream on its own. The segment is
transformed by a fixed anisotropic 3D wavelet decomposition (all spectral levels
first, then the same dyadic spatial decomposition of every spectral subband), cut
into groups of 8 by 8 pixels in all bands, and every group is coded by a list-free
set-partitioning coder feeding a binary arithmetic coder. A rate allocator then
picks one cutoff per group so that the segment fits its budget. The algorithm
follows "Compression des images hyperspectrales et son impact sur la qualité des
données" (E. Christophe, 2006), chapters 3 and 4. This document is normative: the
reference model and the RTL must agree on every bit it defines.

Notation
--------

``>>`` is an arithmetic shift right (floor division by a power of two), ``NB`` is
the band count, ``W`` the width in pixels, ``H`` the true line count of a segment,
``Ls`` and ``Lxy`` the spectral and spatial level counts.

Transform
---------

Level shift and word format
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every 16-bit unsigned sample ``s`` becomes ``x = s - 32768``. Coefficients travel
as 32-bit two's complement transport words. With the 5/3 filter a word is an
integer. With the 9/7 filter a word carries 5 fraction bits, so the shifted sample
enters as ``x << 5``.

Step order
~~~~~~~~~~

The steps always run in this order: Ls spectral levels (per pixel), then H1, V1,
H2, V2, H3, V3 for the spatial levels that are enabled. Level ``l+1`` works on the
low band (LL band in space) of level ``l`` only (Mallat). The model follows the
same order, so 5/3 mode is bit-exact lossless.

One-dimensional lifting
~~~~~~~~~~~~~~~~~~~~~~~

A signal ``x[0..N-1]`` with ``N >= 2`` is split into ``ceil(N/2)`` low and
``floor(N/2)`` high coefficients. Even positions become low, odd positions high.
Indices outside ``[0, N-1]`` reflect without repeating the edge sample:
``x[-i] = x[i]`` and ``x[N-1+i] = x[N-1-i]``. A level is only applied to a signal
of two or more samples; the level limits below guarantee it.

Reversible 5/3:

.. code-block:: none

   d[n] = x[2n+1] - ((x[2n] + x[2n+2]) >> 1)
   s[n] = x[2n]   + ((d[n-1] + d[n] + 2) >> 2)

with ``d[-1] = d[0]`` and, when N is odd, ``d[N/2] = d[N/2 - 1]`` by the same
reflection.

Irreversible 9/7 in fixed point. Each lifting step multiplies a sum of two
neighbours by an 18-bit signed constant with 16 fraction bits and rounds:

.. code-block:: none

   step(c, a, b) = (c * (a + b) + 32768) >> 16

   y[2n+1] += step(ALPHA, y[2n],   y[2n+2])      all odd  n
   y[2n]   += step(BETA,  y[2n-1], y[2n+1])      all even n
   y[2n+1] += step(GAMMA, y[2n],   y[2n+2])
   y[2n]   += step(DELTA, y[2n-1], y[2n+1])
   low[n]  = (ZETA_L * y[2n]   + 32768) >> 16
   high[n] = (ZETA_H * y[2n+1] + 32768) >> 16

Each step reads the reflected neighbours of the previous step's output. The
constants are the usual 9/7 lifting factors rounded to 16 fraction bits:

======== =========== ================
name     value       real value
======== =========== ================
ALPHA    -103949     -1.586134342
BETA     -3472       -0.052980118
GAMMA    57862       0.882911075
DELTA    29066       0.443506852
ZETA_L   75340       sqrt(2) / K
ZETA_H   57007       K / sqrt(2)
======== =========== ================

With 12 fraction bits the rounded constants pass about 3e-4 of the DC level
into the high bands, which is enough to move the allocation away from the
float64 filter; with 16 bits the leak is below 2e-5.

with K = 1.230174105. The final scaling makes the low band's DC gain and the high
band's Nyquist gain both sqrt(2), so the transform is close to orthonormal and
bitplanes carry comparable distortion across subbands.

Word growth
~~~~~~~~~~~

The largest L1 norm of the equivalent analysis filter of any subband bounds the
coefficient magnitude. Computed over the cascade for 5 spectral and 3 spatial
levels (``python3 -m ith_model bounds`` in ``dv/model`` prints them):

====== ======================= ====================== =========================
filter spectral (worst band)   spatial, per direction worst 3D gain, magnitude
====== ======================= ====================== =========================
5/3    2.82 (H5)               2.75 (H3)              21.3, below 2^20
9/7    7.35 (L5)               3.70 (L3)              100.5, below 2^22
====== ======================= ====================== =========================

A 9/7 coefficient therefore fits in 22 integer bits plus 5 fraction bits plus
sign, 28 bits, and a 5/3 coefficient in 21 bits. Intermediate lifting values stay
within twice the final bound. The 32-bit transport word holds both with margin,
and a lane magnitude of 26 bits holds every rounded coefficient.

Fixed-point error of the 9/7 path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lifting or scaling step adds a rounding error of at most half an LSB
(2^-6) and a constant error of at most 2^-17 times the magnitude of its input
sum. Propagating these through the filter gains above bounds the absolute
difference between the fixed-point and float64 transforms of one coefficient by
``E = 2^-6 * G_r + 2^-17 * G_c * |x|max``, where ``G_r`` and ``G_c`` are sums of
subband gains over the 11 one-dimensional passes. The rounding part alone stays
below half an integer step. The constant part grows with the signal, so the model
measures the whole difference on generated cubes (``python3 -m ith_model error``
in ``dv/model``), and the README records the figures and their effect on target 4.

Spectral decomposition
~~~~~~~~~~~~~~~~~~~~~~

Each pixel's spectrum is decomposed ``Ls`` times, with ``Ls <= floor(log2 NB)``
and ``Ls <= 5``. Spectral indices are in Mallat order: ``L_Ls`` first, then
``H_Ls``, ``H_Ls-1`` down to ``H_1``. Band ``b`` of this list (``b = 0`` for
``L_Ls``, ``b = j`` for ``H_Ls+1-j``) has size ``n_b`` and starts at offset
``o_b``. For NB = 200 and Ls = 5 the sizes are 7, 6, 12, 25, 50 and 100.

Spatial decomposition and partial segments
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A segment with ``H`` true lines (1 to 64) is coded over ``Hc = 8 * ceil(H/8)``
rows. Row ``r`` at or past ``H`` reads row ``fold(r)``:

.. code-block:: none

   fold(r) = 0                          if H = 1
   m = r mod (2(H-1)),  fold(r) = m     if m < H
                        fold(r) = 2(H-1) - m  otherwise

For H = 3 rows 3 to 7 read rows 1, 0, 1, 2, 1. The Hc by W array is then
transformed with ordinary reflection at its edges. W is a multiple of 8 and Hc a
multiple of 8, so every spatial level halves exactly. A segment with H = 0 has no
groups and gives a header-only packet.

Groups
------

A group is the 8 by 8 pixel block at group row ``gr`` and group column ``gc`` in
every band: in the transformed segment, the coefficients whose spatial tree is
rooted in the LL positions of that block. Groups are numbered
``g = gr * (W/8) + gc``.

Inside a group each spectral index ``k`` holds an 8 by 8 local Mallat image: LL at
rows and columns ``[0, 8 >> Lxy)``, and at level ``l`` the detail bands HL (rows
``[0, m)``, columns ``[m, 2m)``), LH (rows ``[m, 2m)``, columns ``[0, m)``) and HH
(both ``[m, 2m)``), with ``m = 8 >> l``. A coefficient at local row ``y`` and
column ``x`` of index ``k`` has group address ``a = 64 k + 8 y + x``. This is the
word order of a group in the coefficient store and in a lane bank.

Rounding for the coder
~~~~~~~~~~~~~~~~~~~~~~

A transport word ``w`` becomes sign and magnitude: ``sign = w < 0`` and
``mag = (|w| + 16) >> 5`` for the 9/7 filter, ``mag = |w|`` for 5/3. A zero
magnitude codes no sign. The group's top bitplane ``T`` is the position of the
highest one bit over all magnitudes of the group; an all-zero group has no
bitplane and is marked empty (31) in the group table.

Tree
~~~~

Each node is one coefficient. Its children:

* Spatial. A node in a detail band at level ``l >= 2``, local position
  ``(y, x)``, has the four children ``(2y, 2x)``, ``(2y, 2x+1)``, ``(2y+1, 2x)``,
  ``(2y+1, 2x+1)`` at the same ``k``. A node in LL at ``(y, x)`` has the three
  children ``(y, x+m)``, ``(y+m, x)``, ``(y+m, x+m)`` with ``m = 8 >> Lxy``, at
  the same ``k``. Level-1 details have no spatial children. With Lxy = 0 there are
  no spatial children at all.
* Spectral, at LL positions only. Index ``i`` of band ``b = 0`` has the child
  ``i`` of band 1 when ``i < n_1`` (the coarsest pairing is clamped to the detail
  band's size). Index ``i`` of band ``b`` with ``1 <= b < Ls`` has the children
  ``2i`` and ``2i+1`` of band ``b+1`` that exist. When ``n_b+1 = 2 n_b + 1`` the
  last index ``i = n_b - 1`` also adopts ``2i + 2``. With Ls = 0 there are no
  spectral children.

Every node except the roots (band 0 at LL positions) then has exactly one parent.
For NB = 242 and Ls = 5 the bands are 8, 8, 15, 30, 60, 121, and H1 index 120 is
adopted by H2 index 59. ``D(n)`` is the set of all descendants of ``n`` and
``L(n)`` is ``D(n)`` without the children of ``n``.

Resolution classes
~~~~~~~~~~~~~~~~~~

Each node belongs to the spectral class ``s = b`` of its band and the spatial
class ``q`` of its position (0 for LL, ``Lxy + 1 - l`` for a detail band at level
``l``). Class ``r = q * (Ls + 1) + s``, for ``R = (Ls + 1)(Lxy + 1)`` classes.
Every parent has a smaller class number than its children. A prefix of classes
``0..r`` decodes the segment at reduced spatial resolution (all spectral classes
of the coarser spatial classes) or reduced spectral resolution.

Set-partitioning coder
----------------------

The coder keeps no lists and no state bits. Everything it needs at bitplane ``t``
follows from three magnitudes per node: ``|c(n)|``, ``dmax(n)`` (largest
magnitude in ``D(n)``, 0 if empty) and ``gmax(n)`` (largest in ``L(n)``, 0 if
empty). A decoder rebuilds the same knowledge from the bins it has read.

Chunks and order
~~~~~~~~~~~~~~~~

A group is coded bitplane by bitplane from ``T`` down to 0 (or until a cap
stops it), and inside a bitplane class by class from 0 to ``R - 1``. The bins of
class ``r`` at bitplane ``t`` form chunk ``(r, t)``, with chunk number
``k = (T - t) R + r`` counted from 0. The end of every chunk is a cutoff.

Within chunk ``(r, t)`` the nodes of class ``r`` are visited in increasing group
address. With ``P = parent(n)`` and ``2^t`` written ``B``, node ``n`` is

* visible when it is a root or ``dmax(P) >= B``,
* set-active when it is a root or ``gmax(P) >= B``.

For each visible node, in this order:

1. If ``|c| >= 2B``: a refinement bin, bit ``t`` of ``|c|``. Otherwise a
   significance bin ``|c| >= B``, followed when it is 1 by a sign bin (1 for
   negative).
2. If ``D(n)`` is not empty, ``n`` is set-active and ``dmax(n) < 2B``: a
   descendant bin ``dmax(n) >= B``.
3. If ``L(n)`` is not empty, ``dmax(n) >= B`` and ``gmax(n) < 2B``: a
   grand-descendant bin ``gmax(n) >= B``.

Nodes that are not visible send nothing. Because ``dmax(P) >= dmax(n)``, a
descendant set that is found insignificant hides its whole subtree, and the
coder skips it without visiting it. The lane must cost about one cycle per bin
plus a bounded overhead per chunk.

Contexts
~~~~~~~~

Each bin has one of 19 adaptive contexts. ``q`` is clamped to 3.

======= ===================================================
context bins
======= ===================================================
0-7     significance, ``2 q + (s != 0)``
8       sign
9       refinement, first one of the node (``|c| < 4B``)
10      refinement, later
11-14   descendant bin, ``11 + q``
15-18   grand-descendant bin, ``15 + q``
======= ===================================================

Codewords
~~~~~~~~~

In resolution order every class has its own codeword (its own coder registers
and its own 19 contexts); in quality order the group has one codeword. Contexts
start at state 0 with MPS 0 at the start of every group and are carried across
bitplanes.

Caps
~~~~

In lossy mode the context's cap ``C`` (BIN_CAP, 8 integer and 4 fraction bits)
limits a group to a rate cap of ``cap = (C * 8 * h * NB) >> 4`` coded bits and to
``2 * cap`` bins, where ``h`` is the number of real lines in its group row (8, or
``H - 8 gr`` in the last row of a partial segment). In lossless mode a group is
coded to bitplane 0.

The coded bits of a group are the renormalization shifts of all its codewords
(each left shift of ``A`` in the arithmetic coder counts one bit). At the end of
every chunk but the last, the coded bits are compared with the rate cap, and
coding stops after the first chunk at whose end they reach it. That chunk is
the group's last cutoff. The rate cap is what normally ends a lossy group. It
follows the cost of the data, so every group codes about as many bits as the
cap allows whether its bins are cheap or dear.

The bin cap bounds the lane time of a group and only stops groups whose bins
cost less than half a bit on average. Coding stops right after the bin that
reaches it, and the group's last cutoff is the end of the chunk before the one
that holds that bin, also when that bin is the last of its chunk. The bins coded
in the chunk that holds it are not part of any portion. For example, with a cap
of 50 (100 bins) and chunks of 40, 0, 50 and 30 bins, bin 100 is the tenth bin of
chunk 3, so coding stops there and chunks 0 to 2 are the group's cutoffs. If the
coded bits had reached 50 at the end of chunk 2, chunk 2 would have been the
last and chunk 3 would not have been started.

Either way every kept chunk is whole, and a decoder decodes exactly the chunks
that the cut field gives, of all classes or of the coarser classes of a
resolution prefix, without counting bins.

Each codeword has an area in the coded store (``4 n_r + 64`` bytes for class
``r`` with ``n_r`` coefficients, and the whole group area of ``256 NB + 64 R``
bytes for the one codeword of quality order). When the bytes a codeword has
emitted plus 3 exceed its area, coding stops after that bin, and the group's
last cutoff is the end of the last whole chunk. That is the chunk of the bin
when the bin is its last and has not reached the bin cap, and otherwise the
chunk before it. The bins coded after that cutoff are not part of any portion.
The header flags the segment as truncated. Neither cap sets a flag.

A stop on the bin cap or a full area that comes before the end of chunk 0 leaves
the group one cutoff, chunk 0, with nothing in it: its length, rate and
distortion are 0 although bins were coded, so the hull drops it and the group
keeps no chunk. A cap of 0 codes no bin and gives the same cutoff.

Distortion decrement
~~~~~~~~~~~~~~~~~~~~

The decoder reconstructs a magnitude known down to bitplane ``t`` at the middle of
its interval, and exactly at ``t = 0``. Each bin changes the squared error of its
coefficient by an amount computed with shifts and adds. With ``B = 2^t`` and
``u = |c| mod B`` (the bits below ``t``):

================================= ====================================
bin (t >= 1)                      decrement
================================= ====================================
significance 1                    ``3 * 2^(2t-2) + 3 * 2^t * u``
refinement 1                      ``2^t * u - 2^(2t-2)``
refinement 0                      ``3 * 2^(2t-2) - 2^t * u``
================================= ====================================

At ``t = 0`` a significance 1 gives 1 and a refinement gives ``1 - bit``.
Significance 0, sign and set bins give 0. The decrement of a chunk is the sum over
its bins; ``D_k`` is the running sum at cutoff ``k``, kept in 64 bits and
saturated (the bounds above keep it below 2^56 for any legal group).

Arithmetic coder
----------------

The coder is the classic 16-bit binary arithmetic coder with a 47-state
probability table, conditional exchange, and byte stuffing after 0xFF.

Registers: ``A`` (16 bits), ``C`` (28 bits), ``CT`` (shift counter), ``B`` (the
byte in waiting) and a byte count. Start of a codeword: ``A = 0x8000``, ``C = 0``,
``CT = 12``, no byte in waiting.

Coding a bin ``d`` with context state ``(i, mps)``, ``q = Qe[i]``:

.. code-block:: none

   A = A - q
   if d == mps:
       if A & 0x8000 == 0:
           if A < q: A = q else: C = C + q
           i = NMPS[i]; renormalize
       else: C = C + q
   else:
       if A < q: C = C + q else: A = q
       if SWITCH[i]: mps = 1 - mps
       i = NLPS[i]; renormalize

   renormalize: repeat { A <<= 1; C <<= 1; CT -= 1; if CT == 0: byteout }
                until A & 0x8000

   byteout:
       if B == 0xFF:             emit B; B = C >> 20; C &= 0xFFFFF; CT = 7
       elif C >= 0x8000000:      B = B + 1; C &= 0x7FFFFFF
                                 if B == 0xFF: emit B;
                                               B = C >> 20; C &= 0xFFFFF; CT = 7
                                 else: emit B; B = C >> 19; C &= 0x7FFFF; CT = 8
       else:                     emit B; B = C >> 19; C &= 0x7FFFF; CT = 8

The first ``emit`` of a codeword emits no byte (there is no byte in waiting yet).
The flush at the end of coding sets ``C`` to the largest value below ``C + A``
whose 16 low bits are ones (``C | 0xFFFF``, minus 0x8000 if that reaches
``C + A``), then twice shifts ``C`` left by ``CT`` and does a byteout, and emits ``B``.

The state table (``Qe`` in hex, next state after an MPS and after an LPS, and the
switch flag) is the customary one with 47 states:

.. code-block:: none

   i  Qe    NMPS NLPS SW    i  Qe    NMPS NLPS SW    i  Qe    NMPS NLPS SW
   0  5601  1    1    1     16 5101  17   15   0     32 08A1  33   30   0
   1  3401  2    6    0     17 4801  18   16   0     33 0521  34   31   0
   2  1801  3    9    0     18 3801  19   17   0     34 0441  35   32   0
   3  0AC1  4    12   0     19 3401  20   18   0     35 02A1  36   33   0
   4  0521  5    29   0     20 3001  21   19   0     36 0221  37   34   0
   5  0221  38   33   0     21 2801  22   19   0     37 0141  38   35   0
   6  5601  7    6    1     22 2401  23   20   0     38 0111  39   36   0
   7  5401  8    14   0     23 2201  24   21   0     39 0085  40   37   0
   8  4801  9    14   0     24 1C01  25   22   0     40 0049  41   38   0
   9  3801  10   14   0     25 1801  26   23   0     41 0025  42   39   0
   10 3001  11   17   0     26 1601  27   24   0     42 0015  43   40   0
   11 2401  12   18   0     27 1401  28   25   0     43 0009  44   41   0
   12 1C01  13   20   0     28 1201  29   26   0     44 0005  45   42   0
   13 1601  29   21   0     29 1101  30   27   0     45 0001  45   43   0
   14 5601  15   14   1     30 0AC1  31   28   0     46 5601  46   46   0
   15 5401  16   14   0     31 09C1  32   29   0

Reading a codeword
~~~~~~~~~~~~~~~~~~

The bytes of a codeword are read as a binary fraction ``V`` in ``[0, 1)``: the
first byte's MSB has weight 1/2, a byte that follows 0xFF contributes only its 7
low bits (its MSB is the stuffed carry position, weight equal to the previous
byte's LSB), and every other byte 8 bits. Past the last byte the decoder reads
one bits for ever. So a prefix of ``n`` bytes decodes as its value plus
``2^-p(n)``, where ``p(n)`` is the number of bits that the ``n`` bytes carry.

Terminated length of a cutoff
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Codewords are never terminated at a cutoff. At cutoff ``k`` of codeword ``c`` the
interval is ``[lo_k, hi_k)`` with ``hi_k = lo_k + A_k`` in the same fraction
scale as ``V``. Let ``G_n`` be the value that the decoder sees from the first
``n`` bytes of the final codeword, that is their value plus ``2^-p(n)`` for the
ones that follow. The terminated length is

    ``L_k`` = the smallest ``n`` with ``lo_k < G_n <= hi_k``.

This prefix decodes every bin before the cutoff, and no shorter prefix does.
``G_n`` can fall to ``lo_k`` or below only when a later carry has run through
the stuffed bit into the bytes of the prefix. Without a carry into the stuffed bit after
an 0xFF byte, ``L_k`` is also the number of bytes up to and including the byte
that holds the first bit at which the final codeword, extended with ones, falls
below ``hi_k``; the hardware resolves it that way and handles the carry case
apart. ``L_k = 0`` when ``hi_k = 1``, that is when no bin has moved the top of
the interval. The length of a whole codeword is the terminated length of its last
cutoff; flush bytes past it are not stored. The mqc keeps the top and the byte
count of every open cutoff and resolves each length as soon as the emitted bytes
decide it, or at the flush.

Rate at a cutoff
~~~~~~~~~~~~~~~~

``R_k`` counts the bits that the group's portions and its variable table fields
take when the group is cut at ``k``:

* Resolution order: ``R_k = 8 * sum_c L_c(k) + sum over c with L_c(k) > 0 of w_c``,
  where ``L_c(k)`` is codeword ``c``'s terminated length at its latest cutoff not
  after ``k`` and ``w_c`` the width of its length field.
* Quality order: ``R_k = 8 L_k + (L_k > 0 ? NL * w : 0)``.

The table's fixed fields (top bitplane, cut fields and presence bits) are charged
to the segment, not to the cutoffs.

Rate allocation
---------------

Hull
~~~~

Each group's cutoffs ``(R_k, D_k)``, preceded by ``(0, 0)``, are reduced to their
upper convex hull. Slopes are compared in the log domain. For ``x >= 1`` let
``lq(x) = 8 e + m`` where ``e`` is the position of the leading one and ``m`` the
three bits below it (``lq(1) = 0``, ``lq(12) = 8*3 + 4 = 28``). The slope bin of a
step ``(dR, dD)`` with ``dR > 0``, ``dD > 0`` is
``clamp(lq(dD) - lq(dR) + 64, 0, 511)``, and a step with ``dR = 0`` has bin 511.

The hull is built in cutoff order on a stack that starts with ``(0, 0)``. A cutoff
with ``D_k`` not above the top's ``D`` is dropped. Otherwise, while the stack
holds more than the origin and either ``R_k`` equals the top's ``R`` or the
new step's bin is not below the top's bin, the top is popped. Then the cutoff is
pushed with its step's bin. The resulting bins fall strictly along the hull.

Threshold and fill
~~~~~~~~~~~~~~~~~~

Per context and segment, a 512-bin histogram adds each hull step's ``dR`` to its
bin. The available rate is

    ``A = 8 * budget - 8 * header_bytes - fixed_table_bits - 7``

where the fixed table bits of a group are 5 for an empty group, and otherwise 5
plus the cut fields plus the presence bits (interface specification, group table).

(7 bits for the table's byte padding). After the segment's last group the scan
finds the threshold ``b*``, the lowest bin for which the rate of all bins at or
above it is at most ``A``. Every group is cut after its last hull step with a bin
at or above ``b*``. The rate left over is then filled by walking the groups in
index order once. Each group takes its following hull steps one by one while
each has a bin of ``b* - 1``, ``b* - 2`` or ``b* - 3`` and fits in the rate still
left. A step that does not fit ends that group's fill, and the walk goes on with
the next group. If no bin fits, ``b*`` is 512 and only the fill runs. Since the
bins of a hull fall strictly, a group gains at most three steps. For example,
with 900 bits left, a group whose following steps are (bin ``b* - 1``, 300
bits), (``b* - 2``, 400 bits) and (``b* - 4``, 50 bits) takes the first two and
leaves 200 bits. The next group, with (``b* - 2``, 250 bits), takes nothing, and
the one after it, with (``b* - 3``, 150 bits), takes its step and leaves 50 bits.
The result is independent of completion order.

Quality layers
~~~~~~~~~~~~~~

With ``NL`` layers (1 to 4, quality order only) the same scan runs against
``A >> (NL - 1 - l)`` for layer ``l``, without fill except for the last layer,
which is the full allocation above. Layer cutoffs are nested.

ROI
~~~

The region of interest is a rectangle of groups ``[gc0, gc1] x [gr0, gr1]``. It
changes the order of the portions in the packet (interface specification) and
nothing in the allocation.

Quality criteria
----------------

The model reports MAD, MAE, RRMSE, F-lambda and Q(x,y) as defined in the thesis
cited above, section 2.1, between the original cube and the decoded one.
