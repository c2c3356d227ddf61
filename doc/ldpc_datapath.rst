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
of both choices.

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
one being accumulated and two finalized records. The record of a layer is
read from the record RAM at its first edge and stored after its last edge in
a cycle that no layer start uses.

The edges of each layer are placed in the edge table in an order chosen by
the table's generator with a cycle model of this pipeline. The order reads
first the columns that the previous layer does not write, and the shared
columns in the order the previous layer writes them. It affects throughput
only.
