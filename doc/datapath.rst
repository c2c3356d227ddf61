..
   ============================================================================
   datapath.rst : detection algorithm, formats and tolerances
   ============================================================================

================================
Manzini-MIMO Detector: Datapath
================================

1. Algorithm
============

The block implements the iterative reconfigurable tree search of "Iterative
Reconfigurable Tree Search Detection of MIMO Systems" (Sections 3 and 4). Each
receive vector is ordered by MMSE reliabilities, the permuted real-valued
Gram matrix is factored, a K-best (M-algorithm) search with a-priori LLRs
runs over the reordered tree, and max-log extrinsic LLRs are formed from the
final list. The subsections fix every convention that the reference document
leaves open.

1.1 Constellation
-----------------

Symbols are square QAM with unit average energy and ``b`` bits per axis
(``b`` = 1 to 4, ``P = 2^b`` levels per axis). Level ``i = 0 .. P-1`` runs
from the most negative to the most positive value,

.. math::

   x_i = (2i - P + 1)\,a, \qquad a = \sqrt{\frac{3}{2(P^2 - 1)}} ,

so ``a`` is 1/sqrt(2) for QPSK, 1/sqrt(10) for 16-QAM, 1/sqrt(42) for 64-QAM and
1/sqrt(170) for 256-QAM. Level ``i`` carries the ``b``-bit label
``gray(P-1-i)`` with ``gray(x) = x XOR (x >> 1)``, written MSB first. The first
bit of every axis is therefore 0 on the positive half. A symbol carries its
first ``b`` bits on I and its last ``b`` bits on Q. Bit ``k = t*2b + j`` of a
vector is bit ``j`` of layer ``t``, which gives ``nbits = Nt*2b`` bits.

The table lists the 16-QAM levels and labels of one axis as an example.

=========  ===================  ===========
Level i    16-QAM value / a     Label
=========  ===================  ===========
0          -3                   10
1          -1                   11
2          +1                   01
3          +3                   00
=========  ===================  ===========

For QPSK the level -a carries bit 1 and +a carries bit 0.

1.2 Real-Valued Model
---------------------

The complex model ``y = Hs + w`` with noise variance sigma^2 per real
dimension is written in real form,

.. math::

   y_r = \begin{bmatrix} \Re y \\ \Im y \end{bmatrix}, \quad
   H_r = \begin{bmatrix} \Re H & -\Im H \\ \Im H & \Re H \end{bmatrix}, \quad
   s_r = [\Re s_1 \ldots \Re s_{N_t}, \Im s_1 \ldots \Im s_{N_t}]^T .

Real dimension ``d < Nt`` is the real part of layer ``d`` and ``d >= Nt`` the
imaginary part of layer ``d - Nt``. The block forms

.. math::

   G = H_r^T H_r, \qquad m = H_r^T y_r, \qquad
   A = (G + 2\sigma^2 I)^{-1}, \qquad r = A\,m .

1.3 Ordering
------------

Every ``r_d`` is sliced to its nearest level ``x_n`` (clipped to the
constellation), and ``x_s`` is the second-nearest level. The max-log
reliability of dimension ``d`` is

.. math::

   \rho_d = (r_d - x_s)^2 - (r_d - x_n)^2 .

In real mode the ``2Nt`` dimensions are ranked by ``rho`` in descending order.
In complex mode layer ``t`` has reliability ``min(rho_t, rho_{Nt+t})``, the
layers are ranked in descending order, and each layer contributes its I
dimension and then its Q dimension, ``perm = [t0, Nt+t0, t1, Nt+t1, ...]``. Both
sorts are stable, so equal values keep the lower index first. Entry ``i`` of
the permutation is the real dimension at tree level ``i``, and entries
``i >= 2Nt`` hold ``i``.

With REUSE_ORDER the saved permutation from the prior record is used instead.
It is valid only if its first ``2Nt`` entries are a permutation of
``0 .. 2Nt-1`` and the rest are the identity. An invalid permutation flags the
vector PERM.

1.4 Factorization and Unconstrained Solution
--------------------------------------------

The permuted Gram matrix and matched filter are
``G_p[i][j] = G[perm[i]][perm[j]]`` and ``m_p[i] = m[perm[i]]`` for
``i, j < 2Nt``. ``G_p`` is factored as

.. math::

   G_p = L^T L, \qquad L \text{ lower triangular},

which is the ordinary Cholesky factor of the index-reversed matrix, so tree
level 0 depends on its own symbol only. The pivots are computed from the
last index down,

.. math::

   l_{qq}^2 = G_p[q][q] - \sum_{k>q} l_{kq}^2, \qquad
   l_{qp} = \frac{G_p[q][p] - \sum_{k>q} l_{kq}\,l_{kp}}{l_{qq}} \quad (p < q).

A pivot ``l_qq^2`` below the pivot floor flags the vector PIVOT. The
unconstrained solution ``s^ = G_p^-1 m_p`` is found by back substitution
``L^T z = m_p`` followed by forward substitution ``L s^ = z``.

1.5 K-Best Search
-----------------

The path cost at tree level ``q`` (``q = 0 .. 2Nt-1``) is

.. math::

   c_q = c_{q-1} + \left(\frac{l_{qq}(s_q - \hat s_q)
         + \sum_{p<q} l_{qp}(s_p - \hat s_p)}{\sigma}\right)^2
         + 2 \sum_{j} |L_A(j)|\,[\,\text{bit } j \text{ disagrees with } L_A(j)\,],

with ``c_{-1} = 0``. The last sum runs over the ``b`` bits carried by the axis
of dimension ``perm[q]``. A bit disagrees with a positive prior when it is 1
and with a negative prior when it is 0, and a zero prior never disagrees. The
cost is the reference document's metric with its sign reversed and its
constant removed, in LLR units, so smaller is better.

At each level every surviving path is extended by all ``P`` levels and the
``min(K, count)`` children of lowest cost are kept. Children are enumerated
by parent rank ascending, then level index ascending, and among equal costs
the earlier child ranks first. The final list holds exactly
``min(K, P^(2Nt))`` distinct candidates in ascending cost.

1.6 LLRs
--------

For every bit ``k`` the best candidate is ``cand[0]`` and the
counter-hypothesis is the first candidate ``j`` in list order whose bit ``k``
differs. With ``sgn = +1`` when the best candidate's bit is 0 and ``-1``
otherwise,

.. math::

   L_E(k) = \mathrm{sgn}\,\frac{c_j - c_0}{2} - L_A(k) .

A bit without a counter-hypothesis gets ``L_E(k) = sgn * clip``, and no prior
is subtracted from it. In the 8-bit output the half cost difference is
rounded to 2 fractional bits (half away from zero), the prior is subtracted
and the result saturates to -128 .. 127 LSB. A positive cost difference that
would round to 0 is output as one LSB (0.25) instead, and only an exact tie
``c_j = c_0`` gives 0. A vector flagged PIVOT or PERM has every LLR byte 0.


2. Tolerances
=============

The testbench compares every record with a floating-point model of section 1
in NumPy. The model runs on exactly the quantized inputs that the block
receives (H and y on the 16-bit grid, sigma^2 and priors in their codes), so
only the precision of the block's internal arithmetic is being measured.

2.1 Exact Fields
----------------

The permutation, status, vector index, byte 5, tile tag and padding bytes of
every record must equal the model, except for the permutation of the
MMSE-ordered 256-QAM vectors of section 2.3. Every LLR byte of a flagged
vector must be 0. The order, count and TDEST of records must be exact.

2.2 LLR Values
--------------

An output LLR ``L`` (in LLR units, code / 4) passes when

.. math::

   |L - \mathrm{sat}(L_{model})| \le 0.5 + 0.02\,|\mathrm{sat}(L_{model})| ,

where ``sat`` clamps to -32.0 .. 31.75. The 0.5 term is two LSB. It covers
the output rounding (half an LSB) and the fixed-point cost quantization
(6 fractional bits per level over eight levels). The 2 % term covers the relative error of the factor and the
reciprocal square roots, which scale every cost of a vector together, at
costs up to about 100 where LLRs are not yet saturated. Clip values and
saturated values fall inside the same bound.

The bound holds over the range of section 2.3 and for receive values inside
the 16-bit range. Where receive values are clipped to that range, the costs
of the block and of the model move apart near saturation, and an LLR of 7.50
against a model value of 6.13 has been seen.

2.3 Stimulus Margins
--------------------

The tolerance of 2.2 holds only when the block and the model make the same
discrete decisions. The stimulus writer therefore redraws a vector (new bits
and noise, same tile) when the model finds it close to a decision. The table
gives the margins.

=====================================  ===========================================  =====================================
Decision                               Vector is redrawn when                       Reason
=====================================  ===========================================  =====================================
MMSE ranking                           neighbouring reliabilities differ by < 1e-3  r carries about 1e-4 absolute error
K-best pruning at any level            cost gap at rank K < 0.1 + 0.002 * cost      cost quantization and relative error
Pivot check                            a pivot within 50 % of the floor             reciprocal square root precision
=====================================  ===========================================  =====================================

Priors of a later pass are redrawn the same way, which keeps the vector and
its saved permutation. The accuracy measurements in section 2.4 use no
margins, because they measure exactly these effects.

The error of r, and with it the ranking margin and the ordering tolerance
below, depends on the channel. A is kept with 20 fractional bits, and its
error has an absolute term and a term that grows with the condition number
kappa of G + 2 sigma^2 I (section 3.4, at most about 6e-6 kappa relative to
max|A|). The absolute term enters r through the matched filter, which grows
with the channel power while r does not. The figure of about 1e-4 therefore
holds for channels of unit power (variance 0.5 per real dimension, as the
testbench draws them, so entries rarely exceed 4 in magnitude) and kappa
below 100, where the error of A stayed below 1.2e-5 of max|A|. Outside that
range the keys of the block move away from the model's, as the following
cases show.

==========================================================  ===========================================
Channel                                                     Error seen
==========================================================  ===========================================
Rayleigh scaled by 6, sigma^2 by 36, 16 ports, 256-QAM      keys off by 5e-4 to 1e-3, about one record
                                                            in ten with another order
Entries near full scale, 16-QAM                             orders differ at key gaps of 1e-3
Ill-conditioned 4x4 tiles                                   r errors near 2e-3
==========================================================  ===========================================

Such channels are outside the tolerances of this section and of section 2.2,
because the permutation, and with it every LLR of the record, can differ from
the model's.

Almost no 256-QAM vector clears the ranking margin, because the reliability of
every dimension off the outer levels lies between 0 and 4a^2 (0.0235). The
MMSE-ordered 256-QAM vectors of ``top:order_256qam`` are therefore not redrawn
for their ranking. The model lists every order that the tolerance of section
4.8 allows, which is every ranking in which no key follows a key larger by
more than 4a x 2^-12 (7.5e-5 at 256-QAM). The permutation of the record must
be one of these orders, and the rest of the record is compared with the
model's run under that permutation. The pruning and pivot margins hold for
every allowed order. The tolerance covers an r error of 2^-12, well above the
1e-4 of unit-power channels.

2.4 Accuracy Figures
--------------------

The accuracy figures are measured on i.i.d. Rayleigh channels (variance 0.5
per real dimension) with fixed seeds, 4 layers, 4 receive ports and tiles of
32 vectors. SNR is ``Es/N0`` per receive antenna with ``Es = 1``, so
``SNR = 1/(2 sigma^2)``. A tile in which the model flags any vector PIVOT at the
reset pivot floor is redrawn, because the figures describe channels that the
block detects. A hard decision is bit 1 for a negative LLR and bit 0
otherwise. Without priors the decision therefore equals the bit of the best
candidate, except at an exact cost tie, where the LLR is 0 and counts as bit
0. The table gives the pass rules.

============================================  ========================  ===========================================
Figure                                        Set                       Passes when
============================================  ========================  ===========================================
Hard-decision bit errors against the model    16-QAM at 8, 11, 14 dB;   errors of the block <= 1.1 x errors of the
                                              64-QAM at 14, 17, 20 dB;  model at each SNR
                                              K = 16, 256 vectors each
LLR sign agreement                            same vectors              >= 99.5 % of bits where model magnitude > 1
Agreement with exhaustive max-log MAP         QPSK at 4 dB, K = 16,     >= 99 % of hard decisions
                                              256 vectors
============================================  ========================  ===========================================

3. Tile Preparation (mzd_prep)
==============================


3.1 Operation
-------------

Prep takes one tile at a time from the cells that hold both a checked tile header and a free context slot. It reserves the slot, reads the header packet and writes the 25 context words of the slot. The work is split over two stages that overlap on consecutive tiles. The front stage reads the header packet, forms the complex Gram matrix and computes 1/sigma^2 and 1/sigma. The back stage factors the regularized matrix, inverts it and writes the slot.

The figures at Nr = 16 and Nt = 4 are listed in the following table. The first two were printed by ``make test-unit-prep`` (``prep_rate``). The stage lengths are not printed by a test.

=================================================  ===========
Figure                                             Value
=================================================  ===========
Tiles back to back, cycles per tile                111
Header request to ctx_done, back to back           198 to 220
Front stage (9 beats, Gram matrix, handoff)        about 82
Back stage (scaling, 98-cycle program, 8 words)    about 111
=================================================  ===========

Cells are chosen in visits sized by the DWRR grants. The scheduler gives for every cell the number of vectors it wants (``want_i``), which is the rest of the cell's current grant that its slots do not yet hold or, once they do, its next grant. While a cell that starts after an idle spell holds no tile, only such cells have a count above zero ("Input and Scheduling", section 2.4). A visit starts at the next cell after the last one visited, in cell order, that has a header, a free slot and a count above zero. It takes tiles until their vectors cover that count, subtracting the count of each tile when its first header beat arrives. It ends early when the cell's count drops to zero, or when its cell has no header or free slot while prep is idle. A cell whose slots are all reserved or ready is skipped, so it never blocks another cell's header. This fills the contexts grant by grant in the order in which the DWRR turns use them, which keeps the turns whole while prep is the bottleneck. The choice is registered, so a take follows the header, slot and want flags of the cycle before and is dropped if the cell has lost its header or slot since. A taken cell is not chosen again until two cycles after its last header beat, when its header count has dropped. The ports of the choice are listed in the following table.

=========================  =====  ===========================================================
Port                       Dir    Meaning
=========================  =====  ===========================================================
``hdr_avail_i[c]``         in     the cell holds a parsed header not yet taken (ingress)
``slot_free_i[c]``         in     the cell is ACTIVE and its next slot is free (scheduler)
``want_i[c]``              in     vectors wanted for the cell, 0 to 287 (scheduler)
``slot_take_valid_o``      out    one-cycle pulse, reserves the slot of ``slot_take_cell_o``
``slot_take_cell_o``       out    the chosen cell
``slot_count_valid_o``     out    one-cycle pulse with the first header beat of a taken tile
``slot_count_cell_o``      out    the cell of that tile
``slot_count_o``           out    the tile's vector count from its header
=========================  =====  ===========================================================

3.2 Gram matrix
---------------

The Gram matrix is formed in complex form, C = H^H H, and expanded on output to G = [[Re C, -Im C], [Im C, Re C]]. Two complex multiply-accumulate units of four 16x16 multipliers each process one receive row in four cycles. The first cycle of a row forms the four squared column norms, and the other three form the six products conj(h_i) h_j with i < j. A tile therefore takes 4 Nr cycles plus four cycles of pipeline, independent of Nt. Columns at and above Nt are forced to zero.

The sums are exact. Every product has 22 fractional bits and the 37-bit accumulators cannot overflow for 16 rows of full-scale entries. G is rounded to 16 fractional bits, half away from zero, on each component of C before the expansion, so G is exactly symmetric and its entries are an exact integer function of H. The largest entry is 2^13, well inside the 32-bit format.

3.3 MMSE matrix
---------------

3.3.1 Method
~~~~~~~~~~~~

The MMSE matrix is computed from the exact Gram sums, not from the rounded G. The back stage forms the Hermitian matrix M = C + 2 sigma^2 I (4x4), factors it as M = L D L^H and inverts it as W = X^H D^-1 X with X = L^-1. A is the real form of W, which is the inverse of the real form of M, and it is exactly symmetric with the same block structure as G. Layers at and above Nt are padded with an identity block, so one fixed program serves every Nt and the padded entries are written as zero.

The program runs on one complex multiply-accumulate pipeline (four 32x32 multipliers, each split into two stages) and one reciprocal unit. It is a static list schedule of 98 cycles produced by ``mzd_prep_gen.py``, which also writes the seed table. The generator must be run again whenever a pipeline latency in ``mzd_prep_solve.sv`` or ``mzd_prep_recip.sv`` changes.

3.3.2 Formats
~~~~~~~~~~~~~

M is first scaled by a power of two so that its largest diagonal entry lies in [0.5, 1). The scale is undone on the final products. The internal formats are listed in the following table.

==================  =====  ==========  ==================================================
Quantity            Width  Fraction    Reason
==================  =====  ==========  ==================================================
C accumulators      37     22          exact sum of 32 products
M (unscaled)        42     22          adds 2 sigma^2 up to 2^17 to the diagonal
M, U = L D, D       32     30          bounded by the largest diagonal after scaling
L, X = L^-1         32     18          dimensionless, saturate beyond 2^13
1/D                 33+6   30 + exp.   mantissa in (1, 2] and a shift
Y = D^-1 X, W = A   32     20          A format, bounded by 1/(2 sigma^2)
Accumulator         68     36 to 48    up to 4 products of 64 bits plus the initial value
==================  =====  ==========  ==================================================

3.3.3 Reciprocals
~~~~~~~~~~~~~~~~~

Every reciprocal normalizes its input to [0.5, 1), reads a 12-bit seed from a 64-entry table and refines it by Newton steps on a 36x36 multiplier. The pivot reciprocal 1/D uses two steps of x(2 - n x) and takes 10 cycles. The noise reciprocals run on a second unit in the front stage. 1/sigma^2 uses the same two steps. 1/sigma uses three steps of x(3 - q x^2)/2, where q is the normalized input halved when its exponent is odd. Both noise reciprocals are rounded half up to 16 fractional bits and saturate at 0xFFFF_FFFF, which also covers sigma^2 = 0.

3.3.4 Range
~~~~~~~~~~~

A fits its format for sigma^2 >= 2^-12, because every entry of A is bounded by 1/(2 sigma^2). Below that, or when a pivot is zero (sigma^2 = 0 with a rank-deficient H), the results saturate and never wrap. L and X saturate when the condition number of the scaled matrix exceeds about 2^26.

3.4 Tolerances
--------------

The unit testbench compares prep with NumPy on the quantized channel. The rules and the results of ``make test-unit-prep`` (``prep_random``) are listed in the following table.

==========================  =====================================================  ==========================
Output                      Rule                                                   Measured
==========================  =====================================================  ==========================
H words                     exact, zero beyond the header packet                   exact
G                           exact (rounding of section 3.2)                        exact
A                           max|A| (2^-16 + kappa 2^-18) + 2^-20                   0.31 of the bound
1/sigma^2, 1/sigma          max(1 LSB, 2^-20 relative), or saturated               0.5 of the bound
==========================  =====================================================  ==========================

Here kappa is the condition number of G + 2 sigma^2 I. On tiles with kappa below 100 the largest error of A was 1.2e-5 of max|A|, and over all tiles the error never exceeded 6.3e-6 max|A| kappa. The tiles cover Nt 1 to 4, Nr 1 to 16, sigma^2 from 0.001 to 4, nearly collinear columns with kappa up to 1.9e5, entries near full scale and rank-deficient tiles with Nr < Nt.

4. Ordering (mzd_order)
=======================


4.1 Overview
------------

mzd_order turns each received vector of a job into the matched-filter output
m, the MMSE estimate r = A m, the per-dimension reliabilities and the tree
permutation. It holds two job slots. Each slot keeps the job descriptor, the
H words (context words 1 to 8) and the A rows (words 17 to 24). The Gram rows
(words 9 to 16) and 1/sigma (word 0) pass through one buffer to mzd_chol as
the job's Cholesky job, which is accepted before the first vector of the job
is issued. The ordering follows "Iterative Reconfigurable Tree Search
Detection of MIMO Systems", Section 4.

A vector is issued when its packet is assembled, its slot holds the whole
context, its Cholesky job has been accepted, the output ring has a free
entry and the previous vector was issued at least II cycles earlier, with
II = max(8, ceil(K * P / 16)) taken from the job. Every stage after issue
runs on a fixed schedule, so the pipeline never stalls. Backpressure on
vec_ready_i fills the output ring and stops issue instead.

The following table gives the schedule of one vector, counted from the
issue cycle.

======================  ==========  ==========================================
Step                    Cycles      Unit
======================  ==========  ==========================================
Matched filter steps    0 to 7      mzd_order_mf, layer s/2, receive half s%2
Layer t of m ready      8 + 2t      mzd_order_mf
MMSE columns            8 to 15     mzd_order_mmse, Re m_t then Im m_t
r ready                 20          mzd_order_mmse
Reliabilities           21 to 32    mzd_order_slice, one dimension per cycle
Permutation ready       36          mzd_order_rank, vec_valid_o one cycle later
======================  ==========  ==========================================

The output ring has 6 entries. An entry is allocated at issue, so at II = 8
five entries are in flight and one is spare. A slot is released when the
job's last vector has read its A columns (cycle 20), after which the next
job and its 25 context words are accepted.

4.2 Matched filter
------------------

The filter computes m_t = sum over r of conj(H[r][t]) y_r for the four
layers. Re m_t goes to real dimension t and Im m_t to dimension Nt + t, which
equals m = Hr' yr. Each cycle handles one layer and eight receive ports with
32 multipliers (four per complex product), an adder tree of three levels and
one accumulation over the two halves. The eight H entries of a step are
entries t*Nr + 8h to t*Nr + 8h + 7 of the layer-major context words. They
straddle at most two words and are read with a word pair and a lane shift.
Entries with r >= Nr or t >= Nt are forced to zero, so junk in unused y
lanes has no effect.

Products are exact (Q4.11 times Q4.11 gives 22 fraction bits). The sum of
16 complex terms has 37 bits and is rounded half up to MfW/MfFrac (Q15.16),
which holds any input without saturation because ``|m| < 2^13``. Dimensions at
and above 2Nt are zero.

4.3 MMSE output
---------------

r = A m uses one 32 x 32 multiplier per row of A. Column j of A is read while
m_j is broadcast, in the order Re m_0, Im m_0, Re m_1 and so on, as the
layers leave the matched filter. Each product is built from four 16-bit
partial products in one stage and summed in the next, because a full
32 x 32 multiply does not fit one cycle. The 64-bit product keeps 20
fraction bits (MmseProdW = 48), eight products accumulate in 51 bits and
the sum is rounded to r in Q7.16 (RW = 24), saturating at +-128. The
largest constellation point is 1.15, so the clamp only acts on
meaningless inputs, and the slicer treats such values as outermost points.

4.4 Slicing and reliabilities
-----------------------------

For adjacent levels x1 (nearest) and x2 (second nearest),
``rel = (r - x2)^2 - (r - x1)^2 = 8 a^2 |u - j|``, where ``u = |r| / (2a)`` and j is
the decision boundary between x1 and x2 in units of the level spacing.
The boundaries are the integers 0 to P/2 - 1, so j is u rounded to the
nearest integer and clamped to P/2 - 1. The factor 8 a^2 is common to the
vector and is dropped, so the unit ranks ``|u - j|`` and needs no squares.

Taking ``|r|`` first makes the reliabilities of r and -r bit-equal, as they are
in section 1.3. The scale 1/(2a) is a Q3.13 constant per modulation. The
table gives the constants.

==========  ======  ================  ========
Modulation  1/(2a)  Constant (Q3.13)  P/2 - 1
==========  ======  ================  ========
QPSK        0.7071  5793              0
16-QAM      1.5811  12953             1
64-QAM      3.2404  26545             3
256-QAM     6.5192  53405             7
==========  ======  ================  ========

u is kept with 16 fraction bits in 27 bits. The eight dimensions share one
24 x 16 multiplier and are sliced one per cycle, which the interval of
eight cycles allows.

4.5 Sort
--------

In real mode the keys are the 2Nt reliabilities. In complex mode the key of
layer t is min(rel_t, rel_Nt+t). Every pair of keys is compared in one
stage, where key e ranks ahead of key d if it is greater, or equal with
e < d. The rank of each key is the count of keys ahead of it, so equal keys
keep their index order. In real mode dimension d goes to tree level
rank_d. In complex mode layer t fills levels 2 rank_t (dimension t) and
2 rank_t + 1 (dimension Nt + t). Levels at and above 2Nt hold the identity.

4.6 Saved permutation
---------------------

With reuse_order set, prior record bytes 0 to 2 replace the computed
permutation and are passed on as received. The permutation is valid only if
each value 0 to 2Nt - 1 appears among entries 0 to 2Nt - 1 and every entry
i >= 2Nt equals i. Otherwise flags.perm is set. The check covers a
permutation saved for four layers and replayed on a two-layer tile, which
is a bijection on 0 to 7 but not on 0 to 3.

4.7 Priors and vector information
---------------------------------

Prior k is byte 3 + k of the record when priors is set and k < nbits, and
zero otherwise. Prior beats that the job does not declare read as zero.
The record offset of vector v is job.out_offset + v * record beats, kept as
a running offset that subtracts out_size when it passes the end of the
ring.

4.8 Tolerances
--------------

The unit test compares against a NumPy model that uses the quantized H and
y, the context's own A and the rounded m. The tolerances below apply.

=====================  ===================================================
Quantity               Tolerance
=====================  ===================================================
mf                     1 LSB of Q15.16 (the rounding is exact in the model)
r (internal)           2 LSB of Q7.16 (2^-15)
Permutation            exact, except keys within 4a * 2^-12 of each other
Priors, info, flags    exact
=====================  ===================================================

The truncation of eight products to 20 fraction bits and the final rounding
bound the r error by 1 LSB. The reliability tolerance covers that error,
the rounding of 1/(2a) and the truncation of u for ``|r| < 4``.

4.9 Worked example
------------------

Example 1 of "Iterative Reconfigurable Tree Search Detection of MIMO
Systems", Section 4, does not reproduce its own MMSE outputs from the H and
y as printed (the error reaches 0.95 and the complex-mode order comes out
3, 2, 1, 4). Inverting the sign of Re H[3][1] and of Re y_4 (1-based)
reproduces all four outputs within 7e-5 in floating point and the order
3, 1, 2, 4. The fixture holds the figures as printed together with these
two corrections. With the corrections the unit's r matches the printed
figures within 11 LSB of Q7.16 (1.7e-4, from the 11-bit inputs), and the
permutation is [2, 6, 0, 4, 1, 5, 3, 7] (``worked_example`` of
``make test-unit-order``).

5. Cholesky Factorization (mzd_chol)
====================================


5.1 Function
------------

mzd_chol takes the permuted Gram matrix of each vector and returns the
tree-level factor and the unconstrained solution. For a vector with
n = 2 Nt real dimensions and permutation perm, the unit forms
G_p[i][j] = G[perm[i]][perm[j]] and m_p[i] = m[perm[i]] for i, j < n and pads
levels n to 7 with the identity. It factors G_p = L'L with L lower
triangular, which is the Cholesky factor of the index-reversed matrix, so that
level 0 depends on its own symbol only ("Iterative Reconfigurable Tree Search
Detection of MIMO Systems", section 3, equations 9 and 10). The first pivot is
G_p[n-1][n-1] and the factorization proceeds towards level 0.

The right-hand side m_p is carried as an extra column of the factorization, so
the back substitution L'z = m_p comes out of the same level steps. The forward
substitution L s^ = z follows level 0. Every division is a multiplication by
r_q = 1/sqrt(pivot_q).

The outputs are factor[q][p] = l_qp / sigma (q >= p) and sol[q] = s^_q in
tree-level order. Rows, columns and entries of levels n and above are zero.
info, perm, prior and flags.perm pass through unchanged.

5.2 Pipeline
------------

A vector is accepted every 8 cycles, only at phase 0 of a free-running 3-bit
phase counter. Its data travels in a record of registers that moves one slot
further at the end of every 8-cycle interval. The record holds the trailing
matrix a and the right-hand side b, which the column stages update in place,
then r, l, z, the substitution sums, s^ and the output factor. Each stage reads
its operands from the record slot that holds the vector in that cycle and
writes its results back into it, so no value needs its own delay chain.

Each entry of the record is held only in the slots from its first write to its
last read. The function ``record_live`` of ``mzd_chol_pkg.sv`` finds these
ranges at elaboration by walking the same schedule functions that place the
operations. An entry outside its range reads as zero, so synthesis removes the
registers behind it. The ranges are listed in the following table, in slots of
8 cycles counted from acceptance.

=============  =========================================  =============================================
Record field   Held from                                  Held until
=============  =========================================  =============================================
side           slot 0                                     slot 12, the output register
sigma          slot 0                                     slot 8, the last output scaling product
a[q][p], b[q]  slot 0                                     the scale of l[q][p] or z_q in column q
r[q]           the column q stage                         slot 12, where the pivot flag is read
l[q][p]        the scale of l[q][p] in column q           its last row sum or output scaling product
z[q]           the scale of z_q in column q               its read by the forward substitution
acc[i]         the first row sum of row i (slot 8)        the scale of s^_i (slot 12 at most)
s[j]           the scale of s^_j (slot 8 to 12)           slot 12
f[q][p]        its output scaling product (slot 8 or 9)   slot 12
=============  =========================================  =============================================

Entries above the diagonal of a, l and f are never held, and neither is
acc[0], because row 0 has no sum.

The schedule functions and ``record_live`` are written by hand, and the stages
are checked against the ranges at elaboration. Every read of the record by a
column stage, the forward substitution and the output scaling is checked with
``live_at`` at the cycle of the read, next to the read. The reads of the output
register are checked the same way at the end of ``mzd_chol``, and so is every
write-back, with ``kept_at`` at the cycle of the write. A read must come after
the first write of its entry and no later than its last read. A write must
come no earlier than the first write and before the last read. A read or write
outside its range stops elaboration with ``$error`` in slang, ``make lint`` and
``make elab``. Verilator reports it as a USERERROR warning, which the
simulation builds pass over because they run with -Wno-fatal. The checks
produce no logic.

The checks cover less than the schedule. Each check names its record entry
again instead of taking it from the read beside it, so a read whose index is
changed alone is not caught. A read that ``record_live`` leaves out is not
caught while another read keeps the range of the same entry open long enough.
A change of a schedule function moves the operations and the ranges together
and is not caught either. Whether a read finds the write that the schedule
intends is left to the other assertions and to the unit test, which compares
values. The input writes at acceptance are not checked.

``make test-unit-chol`` ends with the live range check. It elaborates the unit
with slang and Verilator, then shortens one range by one stage in each of four
copies of rtl/: the output read of f, the substitution read of z, the first
write of r and the first write of z. The check passes only when both tools stop
on the message of the stage that reads the dropped entry
(``make -f dv/unit/chol/unit.mk run-live`` runs it alone).

The pipeline has one stage per pivot column, from level 7 down to level 0,
followed by the forward substitution and the output scaling. Column q reads its
pivot at cycle 1 + 8 (7 - q) after acceptance, which is 8 cycles after column
q + 1 because the next pivot needs r, then l[q][q-1], then one update. The
stages are listed in the following table, with cycles counted from acceptance.

=====================  ==================================================  ===========  ===============
Stage                  Operations per vector                               Multipliers  Cycles
=====================  ==================================================  ===========  ===============
Input                  permutation, identity padding, 1/sigma normalized   0            0
Column q (q = 7 .. 0)  pivot check and r_q, l[q][0..q] and z_q by scale,   see below    1 + 8(7-q)
                       q(q+3)/2 updates of a and b                                      to 18 + 8(7-q)
Forward substitution   8 scales (s^ = acc r), 28 updates of the row sums   5            63 to 100
Output scaling         36 products factor = l * 1/sigma                    5            64 to 73
Output register        flags, zeroing of flagged vectors                   0            101
=====================  ==================================================  ===========  ===============

The multipliers of the column stages are listed in the following table. Every
column stage has its own reciprocal square root unit.

======  ===========  =========  ============  ==========
Column  Scale lanes  Scale ops  Update lanes  Update ops
======  ===========  =========  ============  ==========
7       2            9          5             35
6       1            8          4             27
5       1            7          3             20
4       1            6          2             14
3       1            5          2             9
2       1            4          1             5
1       1            3          1             2
0       1            2          0             0
======  ===========  =========  ============  ==========

The 244 products of a vector run on 45 multipliers, whose widths are given in
the following table.

======================  =====  ============  ==============================  ======
Multiplier              Count  Operation     Width                           Stages
======================  =====  ============  ==============================  ======
Update lane             22     c - a*b       26 x 26, as 26 x 13 + 26 x 14   2
Scale lane              15     a * r, shift  36 x 20, as 18 x 21 + 19 x 21   3
Reciprocal square root  8      c1 - M c3     20 x 20 after the seed table    3
======================  =====  ============  ==============================  ======

A wide product is split into two partial products that are summed in the next
stage, so no stage holds more than one multiply and one add. The update lane
takes a and b in the cycle of issue and c one cycle later, and its result can be
read two cycles after issue. Scale and reciprocal square root results can be
read three cycles after issue. Every lane issues at most one operation per phase
for a vector, so a lane serves one vector per phase.

Within a column stage, the scale lane computes l[q][q-1] first, then z_q, the
rest of the row and l[q][q] last. Update lane 0 updates the next pivot, then
b[q-1] and row q-1 of a, one per cycle as the factor entries arrive, because
the next column reads them first. The other updates start 9 cycles after the
pivot, grouped by the later of their two factor entries, on the remaining lanes.
Columns 4 and 2 put their last one or two updates back on lane 0 after its row.
The forward substitution scales s^_j every 5 cycles, five being the scale and
update latency and prime to 8, so its single scale lane never meets itself.
Rows 1 and 7, 2 and 6, 3 and 5 share an update lane each, and row 4 has its
own. The longer row of a pair waits one or two cycles in a few steps to keep
clear of the phases of the shorter row.

The latency from acceptance to the output register is 102 cycles.

Downstream backpressure freezes the whole datapath. The stall is raised only
when a finished vector meets a full output register, and it is computed from
registers alone, so ``vec_ready_i`` has no combinational path into the
datapath. Two job slots hold the lower triangle of G and the normalized 1/sigma.
The oldest slot is freed when the vector with ``info.last`` is accepted,
because G is read only on acceptance.

The seed table ``mzd_chol_rsqrt_rom.sv`` is the only generated file of the
unit. It is written by ``rtl/engine/mzd_chol_rsqrt_rom_gen.py``.

5.3 Formats
-----------

The internal formats are listed in the following table.

===================  ============  ==================================================
Quantity             Format        Reason
===================  ============  ==================================================
Trailing G, m, sums  Q15.20, 36 b  G range with 4 guard bits against update rounding
l, z, s^             Q9.16, 26 b   abs(l_qp) <= sqrt(G_pp) < 182, G resolution kept
Normalized pivot     Q2.18, 20 b   M in [1, 4), even exponent
r mantissa           Q1.19, 20 b   r = mant * 2^-k, k from -10 to 7
1/sigma              Q1.19, 20 b   normalized once per job, exponent -15 to 16
Seed table           384 x 40 b    index = floor(128 M), c1 = 1.5 y0, c3 = 0.5 y0^3
===================  ============  ==================================================

The Newton step from the seed y0 is r = c1 - M c3, one multiply and one
subtract. The seed is centred so that the step error is symmetric, and the
relative error of r is below 6.9e-6 (2^-17.1) over [1, 4). Scale results are
rounded to nearest and saturated to their format. factor saturates at
FactorW (Q11.12) and sol at SolW (Q7.16).

The multiplier widths follow from these formats. An update lane multiplies two
Q9.16 values in full (26 x 26 bits) and rounds once to Q15.20, and a scale lane
multiplies the full Q15.20 word by the 20-bit mantissa of r or 1/sigma and
rounds once to the output format. The reciprocal square root (2^-17.1) and the
16 fractional bits of L are the terms behind rho = 2^-14 in Section 5.5. With
these widths the worst error of every test of ``make test-unit-chol`` is at
most 0.333 of its tolerance.

5.4 Pivot Check
---------------

Each pivot (Q15.20, in G units) is compared with ``pivot_floor_i`` (unsigned
Q16.16) extended by 4 fractional bits. A pivot that is zero, negative or below
the floor sets flags.pivot when its level is below n. The padded levels are
never checked. A non-positive pivot is replaced by one LSB inside the
datapath. A vector with flags.pivot or flags.perm set leaves with factor and
sol all zero. A vector that arrives with flags.perm set leaves with
flags.pivot clear, because its pivots come from an invalid order.

5.5 Verification
----------------

The testbench ``dv/unit/chol/tb_chol.sv`` compares the unit with numpy.linalg.
Expected L comes from ``numpy.linalg.cholesky`` of the index-reversed G_p and
expected s^ from ``numpy.linalg.solve``, both on the quantized G and m that the
unit receives. The tolerances assume a relative backward error
rho = 2^-14 for the fixed-point factorization and use the 2-norm condition
number kappa of G_p. They are listed in the following table.

================  =================================================================
Output            Tolerance (output LSBs)
================  =================================================================
factor[q][p]      2 + 2^12 * (1/sigma) * rho * kappa * sqrt(norm(G_p))
sol[q]            2 + 2^16 * rho * kappa * norm(s^) / (1 - rho * kappa)
flags.pivot       exact when every pivot is farther than 2^-11 norm(G_p) + 2^-8 floor
                  from the floor, otherwise either value (then zeros are required
                  if the flag is set)
================  =================================================================

Numeric checks are made for kappa up to 2000. Rank-deficient matrices must be
flagged. The tests and their results as run are listed in the following table.

The worst errors are given in factor and sol LSBs. ``make test-unit-chol``
prints the mean interval of ``interval`` and ``switch`` at the input and the
output as FIGURE lines (8.0000 cycles per vector for both), and the number of
cycles that ``stalls`` held a vector at the output (241).

============  =====================================================  =======  =======  ==========  ==================
Test          Stimulus                                               Vectors  Flagged  Worst f/s   Result
============  =====================================================  =======  =======  ==========  ==================
rayleigh      Nt 1 to 4, every Nr from Nt to 16, reset floor         105      0        7 / 46      pass
illcond       nearly collinear columns, kappa 100 to 2000            74       0        25 / 1351   pass
rankdef       equal columns or Nr < Nt, floor 0.25                   81       81       0 / 0       pass
floor_low     random channels, floor 0.5                             145      8        5 / 10      pass
floor_mid     random channels, floor 2.0                             146      27       2 / 2       pass
floor_high    random channels, floor 6.0                             168      84       1 / 2       pass
backpressure  ready 45 %, input gaps, flags.perm every fifth job     126      0        2 / 4       pass, order kept
interval      back-to-back vectors over 35 jobs                      96       0        2 / 19      pass, II 8 in, out
switch        back to back, one vector per job, Nt 1 to 4 in turn    64       0        2 / 6       pass, II 8 in, out
stalls        back-to-back inputs, output ready 35 %                 141      0        2 / 647     pass, order kept
============  =====================================================  =======  =======  ==========  ==================

6. K-Best Search (mzd_tree)
===========================


6.1 Search structure
--------------------

mzd_tree runs the M-algorithm of "Iterative Reconfigurable Tree Search Detection of
MIMO Systems" (section on the K-best search) over the eight real dimensions of the
permuted tree. A coefficient front (mzd_tree_coef) turns the scaled factor L/sigma and
the unconstrained solution s^ of each vector into per-level residual coefficients. Eight
level stages (mzd_tree_stage, level q = 0 to 7) follow in a chain. Every stage holds the
parent list of one vector, 16 metric lanes (mzd_tree_lanes), a batch sorter (mzd_tree_sort) and a merge
loop (mzd_tree_merge). A level at or above 2Nt runs with one child per parent and a zero
increment, so the list passes through it unchanged and in order.

The coefficients travel with the list token. Stage q copies row q and C_q into its
parent list when it loads a vector and keeps only the rows of the later levels with the
vector, so the token leaving stage q carries rows q+1 to 7 and the last stage keeps none.
A parent path at stage q holds the levels 0 to q-1 only, and the parent list and the path
buffer store those levels and no others.

A stage starts G parents per cycle and evaluates all P children of each started parent
in the same batch, on lanes 0 to G*P-1. The number of parents per cycle is

   G = min(16 / P, ceil(K_MAX / 8))

so a batch holds 16 children at 64-QAM and 256-QAM, and fewer at QPSK and 16-QAM, where
the parent interference sums rather than the lanes set the rate. The batches of a vector
go through the pipeline below. The merge loop is the only feedback path.

The stage pipeline is given in the following table.

===========  ==============================================================
Position     Operation
===========  ==============================================================
issue        select G parents from the parent list, per-vector constants
b2           2 l'_qp i_p of every earlier level p, as four gated shifts
b3           two partial sums of the interference per parent
b4           residual e per lane: partial sums plus the lane's own term
b5           magnitude of e rounded to 8 fractional bits, saturation flag
b6           square of the magnitude (the 16 squarers of the level)
b7           child cost: parent cost, squared residual and prior term
b8, b9       odd-even merge sort of the batch, five compare layers per cycle
merge        running K_MAX list merged with the sorted batch
===========  ==============================================================

After the last batch the merged list goes to the survivor register. The survivor paths
are rebuilt from the child index when the list moves to the next stage. The parent paths
of every vector in flight are kept in a three-entry buffer of the stage for that purpose.

6.2 Cost arithmetic
-------------------

All values are integers, and every right shift floors. The inputs are F_qp =
factor[q][p] (2^-12 units), Y_p = sol[p] (2^-16 units) and the PAM step A of the
vector's modulation (2^-16 units). The four steps are 46341, 20724, 10112 and 5026 for
QPSK, 16-QAM, 64-QAM and 256-QAM. The front computes, for every level q < 2Nt and
p <= q:

   l'_qp = (F_qp * A + 2^13) >> 14

   B_q   = clamp( sum_p ((F_qp * Y_p + 2^13) >> 14), -2^32, 2^32 )

   C_q   = -(P - 1) * sum_p l'_qp - B_q

Levels at and above 2Nt get l' = 0 and C = 0. The factor entries above the diagonal and
the rows of those levels are never read.

For a child whose path holds level indices i_0 .. i_q, the residual in 2^-14 units, its
rounded magnitude and the new cost are::

   e = sum_{p <= q} 2 l'_qp i_p + C_q

   m = (|e| + 2^5) >> 6

   c = min( c_parent + ((m * m) >> 10) + pi, 2^24 - 1 )

and the cost is 2^24 - 1 whenever m >= 2^17. The identity
e = sum_p l'_qp (2 i_p - P + 1) - B_q shows that e is l (s - s^) in 2^-14 units, with
s = (2i - P + 1) a. The prior term pi is the sum, over the b bits of the axis, of
``|L_A| * 32`` for every bit that disagrees with the sign of its prior L_A. Bit j of the
axis is bit b-1-j of gray(P-1-i), and the axis of level q is found from perm[q] as given
in the interface description. The cost has 6 fractional bits, so ``32 |L_A|`` is ``2 |L_A|`` in
LLR units.

6.3 Widths
----------

The internal widths are listed in the following table.

=================  ==========================  =============================================
Quantity           Format                      Reason
=================  ==========================  =============================================
l'                 signed 26 bits, 2^-14       abs(F) < 2^23 and A < 2^15.5 give abs(l') < 2^24.5
B                  signed 34 bits, 2^-14       clamp at 2^18 in real units, see below
C                  signed 34 bits, 2^-14       15 * 8 * 2^10.5 + 2^18 < 2^19 in real units
e                  signed 36 bits, 2^-14       abs(e) < 2^19 in real units, two spare bits
m                  unsigned 17 bits, 2^-8      abs(e) >= 2^9 saturates the cost anyway
m * m              unsigned 34 bits, 2^-16     one 17 x 17 squarer per lane and cycle
cost               unsigned 24 bits, 2^-6      package format, saturating
prior term         unsigned 15 bits, 2^-6      4 bits * 128 * 32 at most
=================  ==========================  =============================================

The sum sum_p l'_qp (2 i_p - P + 1) stays below 15 * 8 * 1449 < 2^17.5 in real units for
any path. A bias B beyond 2^18 therefore makes abs(e) exceed 2^9 for every child, and
clamping it there changes no cost. Rounding l' adds at most 64 units of 2^-14 (2^-8) to
e, the magnitude rounding at most 2^-9 and the final floor at most 2^-6 LLR, which keeps
the error of one level near 0.02 LLR for a residual of 3, well below the 0.25 step of the
output LLR.

6.4 Tie rule
------------

Children are enumerated parent rank ascending, then level index ascending. The child
index n = rank * P + index follows that order, and lane l of a batch holds child
base * P + l, where base is the rank of the batch's first parent. The batch sorter is a
network of 63 compare-exchange cells keyed on the valid flag, the cost and the child
index. The child index rises with the lane, so the network orders by cost and then by
lane. The merge loop keeps a list entry ahead of a batch entry of equal cost because the
list holds earlier batches only. The result is the stable order of
cost over n, which is the rule of the interface. Saturated costs are ordered the same way.

6.5 Interval and flow control
-----------------------------

A stage issues the ceil(count / G) batches of a vector back to back. It starts the next
vector after the last batch and no earlier than 3 cycles after the previous start,
because the per-vector lane constants are copied down the pipeline at most three
positions apart. A vector therefore takes at most max(8, ceil(K * P / 16)) cycles in
every stage, and the front takes exactly 8. A level may run ahead of the interval
whenever a vector needs fewer batches, which absorbs the latency differences between
vectors of different K or modulation. A stage holds at most three vectors (parent list,
pipeline and survivor register). A full survivor register stalls the whole stage, which
is how output backpressure reaches the input.

The intervals measured by ``make test-unit-tree`` over back-to-back vectors without
backpressure are listed in the following table, from the K_MAX 16 build except the
K = 32 case, which runs in the K_MAX 32 build. The mixed stream of that build gives 8.14
cycles per vector, and every case of the K_MAX 4 build gives 8.00. The mixed stream
changes K and modulation at random on every vector, among the modes with an interval of
8 cycles. Its excess over 8 cycles per vector is a fixed latency difference at the ends
of the stream (20 to 26 cycles for 128 to 1000 vectors), so no cycle is lost at a change
of mode.

==========================  ===========  ===========  =========
Case                        Vectors      Target       Measured
==========================  ===========  ===========  =========
K = 16, 64-QAM              64           8            8.00
K = 16, 256-QAM             64           16           16.00
K = 16, QPSK                64           8            8.00
Mixed K and modulation      256          8            8.11
K = 32, 256-QAM             64           32           32.00
==========================  ===========  ===========  =========

6.6 Area
--------

The cells of one level stage were taken from ``make synth SYNTH_TOP=mzd_tree_stage``,
which synthesizes the stage alone with the default parameters (level 0, K_MAX 16) and
keeps its submodules apart in the cell report. Every part is one module, except that the
stage module itself holds the parent list, the issue logic, the per-vector lane constants,
the survivor register and the token assembly. The following table gives the cells and
area of each part before and after the area changes, at the slow corner of ASAP7 before
placement.

===============================  ================  ============  ===========  =================  ================
Part                             Module            Cells before  Cells after  Area before (um2)  Area after (um2)
===============================  ================  ============  ===========  =================  ================
Metric lanes                     mzd_tree_lanes    39,535        31,203       5,111              4,138
Batch sort                       mzd_tree_sort     23,066        24,480       2,872              2,821
Merge loop                       mzd_tree_merge    24,474        24,558       2,745              2,752
Parent list and token registers  mzd_tree_stage    33,548        17,207       3,767              2,039
Parent path buffer               u_hold_fifo       7,786         none         1,127              none
Pass-through buffer              u_pass_fifo       5,474         5,474        791                791
Coefficient rows                 u_coef_fifo,      18,301        17,395       2,647              2,471
                                 then u_rest_fifo
Stage total                                        152,184       120,317      19,060             15,013
===============================  ================  ============  ===========  =================  ================

The changes behind the difference are listed below.

- The squarers add the partial products m_i m_j with i <= j only, which halves the
  array of a plain multiply. The gated terms of the interference and prior sums are
  added unconditionally, so each sum maps to one adder tree.
- The own terms are formed from 15 shared multiples of the diagonal coefficient, and the
  stage registers the coefficient and C_q instead of 16 own terms.
- Stage q stores the parent path levels 0 to q-1 and the coefficient rows of levels
  q+1 to 7 only. The first stage needs no path buffer, and the last stage stores no rows.
- The batch sorter is an odd-even merge sort network of 63 compare-exchange cells in
  place of 120 pairwise compares, a rank count and a 16-way scatter. Its area is about
  the same, because every cell compares the 34-bit key and moves the whole entry.

The merge loop is unchanged. It compares list entry a with batch entry c where
a + c < K_MAX (136 compares at K_MAX 16) in a single layer with one select. A bitonic
merge needs only 48 compare-exchange cells, but in five layers, and the loop must close
in one cycle with one compare-and-select layer.

7. Soft Output and Drain (mzd_llr)
==================================


7.1 Operation
-------------

mzd_llr turns each final candidate list of an engine into an output record,
writes the record into the cell's ring of the output buffer and drains the
rings on the 128-bit AXI4-Stream port. Each engine has its own LLR pipeline
(mzd_llr_calc). The four banks of the output buffer and their arbitration
sit in mzd_llr_buffer, and mzd_llr_drain holds the per-cell read state, the
downstream credits and the output queue. The LLR rule is the max-log
extrinsic value of "Iterative Reconfigurable Tree Search Detection of MIMO
Systems", Section 3, equation (13), with the clip value of the same section
for bits without a counter-hypothesis.

An LLR pipeline accepts one vector every 8 cycles and never stalls inside.
It takes a vector only when its record queue (3 records) has room for every
vector already inside the pipeline, so backpressure from the buffer stops
intake instead of the datapath. The record of a vector is queued 11 cycles
after the vector is accepted.

7.2 LLR computation
-------------------

The candidate list is read in 8 groups of Lanes = ceil(K_MAX/8) candidates,
one group per cycle (4 lanes at K_MAX 32, 2 at the default K_MAX 16).
Candidates at or above the list count are ignored. The bits are handled in
tree order (tree level q, label bit j), so a candidate's bits are only the
Gray labels of its levels. The label of level i is gray(P-1-i), MSB first.

For every tree bit the first candidate, in list order, whose bit differs
from candidate 0 is the counter-hypothesis. The groups arrive in order and
the lanes of a group are resolved by priority, so the first match is kept
and no search over time is needed. For each candidate the pipeline forms the
rounded half cost difference

  h = (cost_j - cost_0 + 16) >> 5,

which is (cost_j - cost_0)/2 rounded to 2 fractional bits, half away from
zero, from the cost format with 6 fractional bits. h is clamped to 511,
which still saturates for either sign after any prior is subtracted. A
difference of 1 to 15 gives h = 1 in place of 0, so that the sign of the LLR
still follows candidate 0. Only a difference of 0 gives h = 0.

The extrinsic value of a bit is sgn * h - L_A, with sgn = +1 when the bit of
candidate 0 is 0 and -1 otherwise. A bit without a counter-hypothesis gets
sgn * clip, and no prior is subtracted. The result saturates to
[-128, 127]. A vector with the PIVOT or PERM flag gets all LLR bytes 0.

7.3 De-permutation
------------------

Output position u (0 to 2Nt-1) holds the I axis of layer u/2 when u is even
and the Q axis of layer u/2 otherwise, so its real dimension is u/2 or
Nt + u/2. The tree level of that dimension comes from the inverted
permutation. Output bit k sits at position k/b, label bit k%b, where b is
the number of bits per axis. The division is by a constant for each of the
four modulations, and the modulation selects one of four fixed wirings.
Bytes from nbits = 2 * Nt * b up to the end of the record are zero.

7.4 Output record
-----------------

A record is ceil((8 + nbits)/16) beats. Beat i is written to address
out_base + ((out_offset + i) wrapped in out_size), where the wrap is a
compare and subtract. The following table gives the record bytes.

=========  =================================================================
Bytes      Field
=========  =================================================================
0 to 2     permutation as used, 24-bit little-endian
3          status: bit 0 PIVOT, bit 1 PERM
4          vector index in the tile
5          bits [1:0] bits per axis - 1, bits [3:2] Nt - 1
6 to 7     tile tag, little-endian
8 onward   nbits LLR bytes in output bit order, then zero padding
=========  =================================================================

job_done_o[e] pulses one cycle after the last beat of a record with the
job's last flag is written. ev_pivot_o and ev_perm_o pulse for each flagged
record once it is written. Events of one cell from several engines in the
same cycle are counted and released one per cycle.

7.5 Output buffer
-----------------

The buffer holds 1,024 beats in four single-port banks of 256 x 128 bits,
and bank = address[1:0]. Every cycle the drain may use two banks, one for the
stream read and one for a head peek (section 7.6), and these always differ.
The writers share the remaining banks. Each engine offers the next beat of
its oldest queued record, and each bank grants one writer round robin.

The drain has priority, so a writer waits only while the drain reads its
bank. A writer that has waited 6 cycles marks its bank urgent. The drain
then starts no record and issues no peek on that bank, so the writer is
granted within the remaining beats of the record in progress.

The ring base and size of each cell come from the CSR on ring_base_i and
ring_size_i and are registered once in mzd_llr. They may change only while
cell_enabled_i[c] is low, which the assertion a_ring_stable checks.

7.6 Drain
---------

The drain keeps, per cell, a read offset in the ring, the count of committed
beats and the length of the record at the head. commit_valid_i adds
commit_beats_i to the cell's count. The head length is decoded from byte 5
of the record's first beat, which is read by a peek. A cell is eligible when
it has committed beats, a known head length, downstream credits of at least
that length, and its head is not on an urgent bank.

Records leave in the order of their commits. The committed beats of a cell
form at most two entries, which are listed in the following table.

=============  ==============================================================
Entry          Contents
=============  ==============================================================
Head           the beats not yet selected of the cell's oldest committed job
Second         every job of the cell committed after it, merged
=============  ==============================================================

A commit to a cell without committed beats opens its head entry, a commit to
a cell with only a head entry opens its second entry, and every further
commit is added to the second entry. When the last record of the head entry
is selected, the second entry becomes the head entry. An opened entry is
younger than every entry already open, and its age does not change until it
is empty. The ages are held as an order bit for every pair of entries, so two
entries are never equal in age.

The drain selects the head record of the cell whose head entry is the oldest
among the eligible cells. A cell that is not eligible (no downstream credits
for the record, its head on an urgent bank, a flush) is passed over and keeps
its entries and their ages. A cell waits for its head length when it has
committed beats, its head is not on an urgent bank, it is not being flushed,
and its head length is neither known nor arriving in this cycle, whatever its
credits. While the oldest head of the eligible and waiting cells
belongs to a waiting cell, no record is selected. Head peeks are issued to
the waiting cell with the oldest head first, so such a hold lasts one cycle,
or longer only while the record in progress reads the bank of that head.
Once the length is known, the cell is eligible or is passed over, and the
same head never holds the drain again.

While every cell with committed beats holds the credits of its head record
and no head is on an urgent bank, records therefore leave exactly in commit
order. When a cell holds more than two committed jobs, the jobs after its
second are sent together with the second, ahead of jobs of other cells
committed between them.

Selecting a record takes its beats from the committed count, from the head
entry and from the credit count, moves the read offset past the record and
clears the head length. The beats of a record are read on consecutive cycles
into a 4-beat output queue, which drives TVALID, TDATA, TDEST and TLAST.
After TLAST is accepted, out_free_valid_o reports the cell and beats of the
record and ev_served_o pulses, both one cycle later. drain_busy_o[c] is high
from the selection of a record of c until its last beat is accepted.

A head length that returns from a peek is used in the same cycle, and the
record after a one-beat record is peeked in the cycle the one-beat record is
selected. A single cell therefore sends one-beat records back to back. A
peek waiting for another cell wins every other cycle, so no cell waits for
its head length behind a busy neighbour.

out_flush_i[c] must come in a cycle in which drain_busy_o[c] is low or in
the cycle after such a cycle, and never together with a commit of the same
cell. The scheduler pulses it one cycle after its check. It is registered in
mzd_llr, and the drain applies it one cycle later. It then clears the read
offset, the committed count, both entries and the head length of the cell.
Downstream credits survive a flush.

Because drain_busy_o[c] rises only in the cycle after a selection, the drain
can still select a record of the cell in the check cycle or in the pulse
cycle. Such a record is cancelled one cycle after its selection, by the
unregistered pulse or by the registered flush. Its first beat is still in the
read stage and is not queued, the rest of its reads are not issued, its
credits are returned and drain_busy_o[c] falls again. When the flush is
applied, no beat of the cell is queued or on the port, so no record is ever
cut. The output is the same as with a flush that takes effect at once.

7.7 Downstream credits
----------------------

dcredit_req_i adds beats to the cell's 16-bit count and saturates at 65535.
Every grant that would carry the count past 65535 pulses ev_dcredit_ovf_o.
Grants to a cell id of NUM_CELLS or more are ignored. dcredit_rsp_o.ready is
high outside reset. dcredit_load_valid_i loads a count, and a grant in the
same cycle is added to the loaded value. dcredit_count_o shows the counts, which
are 0 after reset. While rst_ni is low and for one cycle after, tree_ready_o,
TVALID and the credit ready are low.

7.8 Widths
----------

The following table gives the internal widths.

=====================  ======  ================================================
Quantity               Bits    Reason
=====================  ======  ================================================
cost_j - cost_0 + 16   26      signed, -2^24 + 17 to 2^24 + 15
h                      9       clamp at 511 saturates after any 8-bit prior
Signed value sgn * h   10      +-511 and +-clip
Value minus prior      11      +-511 - (-128 .. 127)
Read offset            10      ring offset below 1,024
Committed beats        11      up to a full 1,024-beat ring
Head entry             11      up to the committed beats
Entry order            120     one bit per pair of the 16 entries of 8 cells
Credit count           16      saturating, as section 7.3 of the interface specification states
Output queue           4       beats, covers the RAM read in flight
Record queue           3       records, two in the pipeline and one in writing
=====================  ======  ================================================

7.9 Verification
----------------

The unit testbench (dv/unit/llr) feeds candidate lists from a NumPy
generator to two engines and checks every output beat against records that
the generator computes with exact fractions. The stimulus covers every
modulation, Nt 1 to 4, K 1 to K_MAX, random permutations, full-scale priors,
clipped bits and flagged vectors. Directed lists add counter-hypotheses at or
near the saturated cost 2^24 - 1 with best costs of 0 to 15, and cost
differences of 0 to 32 LSB with candidate 0's bit at both values. The testbench acts as the scheduler: it
reserves ring space, retires jobs on job_done_o and commits them in each
cell's order, in directed tests one job per cycle in a planned order of
cells. It runs at K_MAX 32 and K_MAX 16. The following table lists
the checks.

====================  =========================================================
Test                  Check
====================  =========================================================
llr_records           every beat equals the model record
llr_order_tlast       per-cell order, TLAST on the last beat, no interleaving
llr_credits           no record without credits, counts equal the model
llr_events            job_done, served, pivot, perm and out_free reports
llr_rate_in           one vector every 8 cycles per engine, both engines
llr_rate_out          one beat per cycle from a backlog with TREADY high
llr_commit_order      records in commit order: six jobs of three cells
                      with credits, committed one per cycle, a cell without
                      credits passed over and, once granted, sent whole
                      ahead of a younger job already under way, a cell
                      flushed with two committed jobs, then three commits
                      after the flush
llr_flush             unsent records dropped, a record started in the flush
                      cycle cancelled with its credits returned, later records
                      sent to a ring moved while the cell was disabled, and
                      1-, 2- and 3-beat records selected in or one cycle
                      before the pulse cancelled whole with their credits
llr_ring_guard        a ring change on an enabled cell stops the run at
                      a_ring_stable (K_MAX 16 build)
llr_dcredit_sat       load, saturation at 65535 and overflow events
llr_reset             nothing valid or ready in reset
====================  =========================================================

