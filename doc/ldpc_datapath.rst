..
   ============================================================================
   ldpc_datapath.rst : LDPC decoder code facts, formats and decoding rules
   ============================================================================

======================================
Manzini-MIMO LDPC Decoder: Datapath
======================================

1. Code
=======

The decoder decodes the LDPC codes of 3GPP TS 38.212, section 5.3.2. Base
graph 1 (BG1) and base graph 2 (BG2) are the tables 5.3.2-2 and 5.3.2-3 of
the standard. Their figures used by the block are listed below.

==============================  ==================  ==================
Item                            BG1                 BG2
==============================  ==================  ==================
Rows x columns                  46 x 68             42 x 52
Nonzero entries (edges)         316                 197
Row degree                      3 to 19             3 to 10
Systematic columns kb           22                  10
K and codeword length N         22Z and 66Z         10Z and 50Z
Layers decoded, m               4 to 46             4 to 42
==============================  ==================  ==================

1.1 Lifting Sizes
-----------------

A lifting size Z belongs to set iLS when ``Z = a * 2^j`` with a = 2, 3, 5, 7,
9, 11, 13 and 15 for sets 0 to 7. Sizes up to 384 give 51 values. A build
decodes every size up to its ZMAX, so the ZMAX 32 build decodes 23 sizes
that cover all eight sets.

1.2 Edges and Shifts
--------------------

The entry (i, j) of a base graph holds a shift value V for each set. The
block uses ``s = V mod Z`` for the set of Z. Row r of row block i is connected
to column ``(r + s) mod Z`` of column block j. A block with m layers decodes
row blocks 0 to m - 1, which touch only columns 0 to kb + m - 1.

The value ``V mod Z`` is formed by restoring subtraction of ``Z * 2^k`` for
k = 8 down to 0, because V is below 2^9 and no divider is used.

1.3 Punctured Columns and Fillers
---------------------------------

Columns 0 and 1 are punctured and start decoding at APP 0. The F filler bits
are codeword bits K - F to K - 1, with ``K - F > 2Z``. The encoder sets them
to 0, so they start at the largest APP value (+511, that is +127.75) and are
never sent or returned.

1.4 Circular Buffer and Bit Selection
-------------------------------------

Circular buffer position p holds codeword bit ``p + 2Z`` for p = 0 to
Ncb - 1. The starting position of redundancy version rv is
``k0 = floor(n * Ncb / (d * Z)) * Z`` with the fractions below (Table
5.4.2.1-2 of the standard).

====  ==============  ==============
rv    BG1 n / d       BG2 n / d
====  ==============  ==============
0     0               0
1     17 / 66         13 / 50
2     33 / 66         25 / 50
3     56 / 66         43 / 50
====  ==============  ==============

Channel LLR k (k = 0 to E - 1) belongs to the k-th position met when the
buffer is walked from k0, wrapping at Ncb and skipping the filler positions
K - F - 2Z to K - 2Z - 1. E larger than Ncb - F repeats positions.

1.5 Soft Combining
------------------

The combined buffer CH holds one 8-bit LLR per non-filler position. It starts
from the stored buffer of the packet (HARQ_IN) or from zero. Channel LLRs are
added in order of k, with symmetric saturation to +-127 after every addition,
so that repeated positions and earlier transmissions combine in a fixed
order. APP then starts from CH, with the punctured columns at 0 and the
fillers at +511. With Ncb below N, the codeword bits from Ncb + 2Z on are
not held in the buffer and also start at 0.

1.6 CRC
-------

The CRC of the descriptor's type is computed over the K' = K - F hard bits,
first bit as the highest power, from a zero state. A block whose last bits
are a correct CRC leaves a zero remainder.

==========  ============================  ======
Type        Polynomial (top bit implied)  Bits
==========  ============================  ======
CRC24A      0x864CFB                      24
CRC24B      0x800063                      24
CRC16       0x1021                        16
==========  ============================  ======

2. Number Formats
=================

Every LLR has 2 fractional bits, and a positive value means bit 0, as the
detector's output and prior LLRs. The widths below hold for the model and
the RTL alike.

===========================  =======  ==================  =======================================
Quantity                     Bits     Range               Saturation
===========================  =======  ==================  =======================================
Channel LLR, CH, soft LLR    8        -128 to +127        CH and soft LLRs symmetric to +-127
APP                          10       -511 to +511        symmetric after every addition
Q                            10       -511 to +511        symmetric
C2V magnitude                6        0 to 63             ``min(|Q|, 63)``
Offset                       3        0 to 7              register, 0 to 1.75 in steps of 0.25
===========================  =======  ==================  =======================================

The APP range of +-127.75 is four times the channel range, which leaves room
for the combined evidence of a column of degree up to 30 at the magnitudes
that decide a block. A check-to-variable magnitude of 15.75 is above the
point where min-sum messages stop changing a decision at the code rates of
the standard, and 6 bits keep each record at 36 bits per row. The accuracy
target (block errors at most 1.1 times those of floating point) is the check
of both choices, and section 5 gives its results.

3. Decoding
===========

3.1 Layered Offset Min-Sum
--------------------------

Layers are decoded in the order 0 to m - 1 in every iteration. For every edge
(l, c) of layer l and every row r, with R_old = 0 in the first iteration:

#. ``Q = sat(APP_c - R_old)``.
#. The row keeps the two smallest magnitudes ``min(|Q|, 63)`` of its edges,
   the edge of the smallest and the sign of every Q (negative Q has sign 1,
   zero is positive).
#. ``R_new`` of an edge has the smallest magnitude among the other edges,
   less the offset and floored at 0, and the product of the other edges'
   signs.
#. ``APP_c = sat(Q + R_new)``.

R_new of an iteration is the R_old of the next. A hard bit is 1 when its APP
is negative. Within a layer every column appears once, so the result does
not depend on the order of the layer's edges. Where two edges share the
smallest magnitude, both get that magnitude, so ties need no rule.

3.2 Early Termination
---------------------

An iteration is clean when every row of every decoded layer had even parity
over the hard bits of the APP values it read, and no hard bit of an APP value
changed between its read and its write. With early termination enabled,
decoding ends after the first clean iteration. Otherwise it ends after the
descriptor's iteration count. The status reports the iterations run and
whether the last one was clean (PARITY).

Reads of iteration i + 1 may start before iteration i is decided, but no
write of iteration i + 1 is issued before the decision. When decoding stops,
the reads already issued are abandoned. Their pending bits are cleared, the Q
FIFO is emptied and their records are dropped, and only then does the core
report the block done.

4. Core Pipeline
================

The core of one bank processes one edge per cycle with Z lanes in parallel.
The table lists the stages of an edge.

=======  ==========================================================
Stage    Work
=======  ==========================================================
F1       edge table read (column, V of the set, last edge of a layer)
F2       ``V mod Z``
S0       scoreboard check, APP read issued, pending bit set
S1       forward rotation by s
S2       R_old from the old record, Q, minima, parity, Q word pushed
W0       Q word read once the layer's record is final
W1       R_new, APP, change of hard bit
W2       inverse rotation by Z - s
W3       APP write, pending bit cleared
=======  ==========================================================

The latency L from the read of a layer's last edge (S0) to the write of its
first edge (W3) is 6 cycles. A read of a column whose write is pending stalls
at S0 until the cycle after the write. Three layers can be open at once: the
one being accumulated and two finalized records. The last edge of a layer
also stalls at S0 until the record slot it will take is released, which
happens once the record in that slot has been stored and read for the last
write-back edge of its layer. The record of a layer is read from the record
RAM at its first edge and stored after its last edge in a cycle that no layer
start uses.

The edges of each layer are placed in the edge table in an order chosen by
the table's generator with a cycle model of this pipeline. The order reads
first the columns that the previous layer does not write, and the shared
columns in the order the previous layer writes them. It affects throughput
only.

5. Lane Shifters
================

Every lane shift of the decoder uses one zero-fill shifter,
``mzd_ldpc_shift``. Shifted down by s, output lane i takes input lane i + s.
Shifted up by s, it takes input lane i - s. A lane whose source lies outside
the input is 0. The shifter holds one level of 2:1 multiplexers per bit of s
and no register, so it adds no cycle to the stage that contains it.

The rotation modulo Z of the core (``mzd_ldpc_rotate``) is built from two
shifters on the ZMAX lanes. Lanes below Z - s take the shift down by s, and
lanes Z - s to Z - 1 take the shift up by Z - s. Lanes from Z upward are 0.
S1 rotates by s and W2 by Z - s, which returns the lanes to column order.

The table lists the shifters. Lane shifts have ``ceil(log2(ZMAX + 1))`` bits
(9 at ZMAX 384), and offsets within a beat have 5 bits.

============================  ========  =========  =================  ===================================
Instance                      Lanes in  Lanes out  Shift              Use
============================  ========  =========  =================  ===================================
core ``u_forward``            ZMAX      ZMAX       rotation by s      S1, APP word to row order
core ``u_inverse``            ZMAX      ZMAX       rotation by Z - s  W2, back to column order
rate recovery ``u_from_src``  32        32         down by offset     LLRs of a segment to position 0
rate recovery ``u_to_lane``   32        ZMAX       up by lane         segment to its lanes of the CH word
output ``u_from_lane``        ZMAX      32         down by lane       lanes of a segment to position 0
output ``u_to_offset``        32        32         up by offset       segment to its offset in the beat
============================  ========  =========  =================  ===================================

6. Accuracy
===========

6.1 Method
----------

The bit-true model is measured against a floating-point layered offset
min-sum decoder (``dv/model/ldpc_float.py``). It has the layer order, offset,
iteration count and early termination rule of section 3, and computes in
double precision without saturation or quantization. Both decoders run 8
iterations with early termination, on blocks without CRC or fillers, sent
from rv 0 with Ncb = N. Every block carries random information bits and is
encoded with the parity-check submatrices of the py3gpp encoder, and every
codeword is checked against every check of its graph. A block error is a
block whose K hard bits differ from the information bits.

The channel is BPSK over AWGN, with the SNR given as Es/N0 = 1 / (2 sigma^2).
Both decoders receive the channel LLRs ``2 L``, where ``L = 2 y / sigma^2``.
The bit-true model and the RTL receive ``round(4 * 2 L)``, saturated to +-127,
which is the 8-bit format of section 2 with a step of 1/8 of a channel LLR.
The OFFSET register is 4, an offset of 1.0 in the units of both decoders and
0.5 in channel LLRs. With a gain of 1 and OFFSET 2 the floating-point
decoder makes exactly the same decisions, because the offset scales with the
LLRs.

The table lists the codes, which the ZMAX 32 build supports. The blocks of
point i (0 to 2) of a code are drawn from ``numpy.random.default_rng(10 c +
i)`` in chunks of 200 blocks, the information bits of a chunk before its
noise.

========  ==  ==  ==  =====  ======  =====================  ===================  =====
Code      BG  Z   m   E      Rate    Es/N0 (dB)             Blocks               c
========  ==  ==  ==  =====  ======  =====================  ===================  =====
bg1_low   1   32  46  2,112  1/3     -3.8, -3.6, -3.4       600, 1,200, 4,000    1
bg1_high  1   32  4   768    11/12   3.8, 4.1, 4.4          600, 1,200, 3,000    2
bg2_low   2   32  42  1,600  1/5     -6.3, -6.0, -5.7       600, 1,200, 4,000    3
bg2_high  2   32  4   384    5/6     2.5, 2.9, 3.3          600, 1,200, 5,000    4
========  ==  ==  ==  =====  ======  =====================  ===================  =====

At every point the floating-point decoder must make at least 100 block
errors, and the bit-true model at most 1.1 times as many.

The statistics use a bit-true decoder that runs many blocks at once
(``dv/model/ldpc_batch.py``). Its APP values, iteration count and PARITY
must equal those of ``ldpc_model.decode`` on every 50th block of every point
and on every block that the RTL runs. The floating-point decoder is checked
on one block of every chunk against ``ldpc_model.decode`` with its
saturation limits lifted, fed with the quantized LLRs. The two must agree
exactly there, because every value stays a multiple of 0.25.

The ZMAX 32 build of ``mzd_ldpc_top`` decodes the first 300 blocks of the
middle point of each code, back to back and without back-pressure. Every
status beat and hard-bit beat must equal the bit-true model, the RTL block
errors are counted from its hard bits against the information bits, and the
BLOCKS, FAILED and ITERATIONS registers must match at the end.

6.2 Results
-----------

The table gives the block errors of ``make test-unit-ldpc_accuracy``. The
last two columns come from ``make ldpc-accuracy-gain1``, which decodes the
same blocks with a gain of 1 and OFFSET 2 and checks nothing. Its
floating-point counts equal those of the first run.

========  ==========  ======  =====  ========  =====  ================  =============
Code      Es/N0 (dB)  Blocks  Float  Bit-true  Ratio  Bit-true, gain 1  Ratio, gain 1
========  ==========  ======  =====  ========  =====  ================  =============
bg1_low   -3.8        600     208    215       1.034  214               1.029
bg1_low   -3.6        1,200   181    178       0.983  211               1.166
bg1_low   -3.4        4,000   165    155       0.939  185               1.121
bg1_high  3.8         600     266    263       0.989  265               0.996
bg1_high  4.1         1,200   230    224       0.974  235               1.022
bg1_high  4.4         3,000   158    168       1.063  157               0.994
bg2_low   -6.3        600     241    253       1.050  272               1.129
bg2_low   -6.0        1,200   210    206       0.981  228               1.086
bg2_low   -5.7        4,000   200    217       1.085  234               1.170
bg2_high  2.5         600     230    228       0.991  234               1.017
bg2_high  2.9         1,200   161    165       1.025  164               1.019
bg2_high  3.3         5,000   161    167       1.037  170               1.056
========  ==========  ======  =====  ========  =====  ================  =============

The RTL equalled the bit-true model on all 1,200 blocks. The table gives
the block errors of the first 300 blocks of each middle point, as printed by
``make test-unit-ldpc_accuracy``.

========  ==========  =====  ========  ===
Code      Es/N0 (dB)  Float  Bit-true  RTL
========  ==========  =====  ========  ===
bg1_low   -3.6        40     37        37
bg1_high  4.1         53     52        52
bg2_low   -6.0        46     45        45
bg2_high  2.9         34     34        34
========  ==========  =====  ========  ===

With a gain of 1 the bit-true model misses the 1.1 rule at four of the six
low-rate points. ``make ldpc-accuracy-gain1`` also decodes the quantized
LLRs in floating point, and that decoder makes the same number of block
errors as the bit-true model at 11 of the 12 points (170 and 171 at the
last). The loss therefore comes from the channel LLR step of 1/4, which is
coarse against channel LLRs of about 1 at these SNRs, and not from the widths
of APP, Q or the C2V magnitudes. At the low code rates, LLRs of natural
scale therefore meet the rule only after a gain of 2.
