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
and the result saturates to -128 .. 127 LSB. A vector flagged PIVOT or PERM
has every LLR byte 0.

Implementation sections follow.

2. Tolerances
=============

The testbench compares every record with a floating-point model of section 1
in NumPy. The model runs on exactly the quantized inputs that the block
receives (H and y on the 16-bit grid, sigma^2 and priors in their codes), so
only the precision of the block's internal arithmetic is being measured.

2.1 Exact Fields
----------------

The permutation, status, vector index, byte 5, tile tag and padding bytes of
every record must equal the model. Every LLR byte of a flagged vector must be
0. The order, count and TDEST of records must be exact.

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

2.4 Accuracy Figures
--------------------

The accuracy figures are measured on i.i.d. Rayleigh channels (variance 0.5
per real dimension) with fixed seeds, 4 layers, 4 receive ports and tiles of
32 vectors. SNR is ``Es/N0`` per receive antenna with ``Es = 1``, so
``SNR = 1/(2 sigma^2)``. A tile in which the model flags any vector PIVOT at the
reset pivot floor is redrawn, because the figures describe channels that the
block detects. A hard decision is bit 1 for a negative LLR and bit 0
otherwise, so an LLR rounded to 0 counts as bit 0. The table gives the pass
rules.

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
