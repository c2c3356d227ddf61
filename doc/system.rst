..
   ============================================================================
   system.rst : detector and LDPC decoder in a closed loop
   ============================================================================

==============================================
Manzini-MIMO System: Detection-Decoding Loop
==============================================

1. Loop
=======

The detector ``mzd_top`` and the decoder ``mzd_ldpc_top`` share no port. A
receiver joins them through glue that maps the bits of a code block onto the
detector's vectors and carries LLRs between the two blocks. In the loop test
(``dv/system``) this glue is part of the testbench and is specified here.
The stimulus writer maps the code blocks onto vectors, and the LLRs are
carried back by SystemVerilog for the simulated blocks and by Python for
the models.

A code block is detected and decoded twice:

#. Pass 1 detects every vector of the block without priors, de-interleaves
   the detector's LLRs into channel LLRs and decodes them.
#. Pass 2 sends the same vectors again, with the decoder's soft LLRs of pass
   1 as priors and the permutation of pass 1 as the saved order (PRIORS and
   REUSE_ORDER), and decodes the new LLRs.

Both blocks use LLRs of 8 bits with 2 fractional bits, positive for bit 0,
so the glue only reorders them. The decoder's soft LLRs are
``sat8(APP - CH)``, the evidence that decoding added to the channel LLRs,
and are sent as priors without scaling.

2. Code Block to Vectors
========================

2.1 Bit Selection and Interleaving
----------------------------------

The E coded bits ``e_k`` are those that the decoder's rate recovery expects
("Manzini-MIMO LDPC Decoder: Datapath", section 1.4): bit ``e_k`` is
codeword bit ``p + 2Z`` of the k-th buffer position ``p`` walked from k0,
with the filler positions skipped. They are interleaved as in 3GPP TS 38.212,
section 5.4.2.2, with Qm = 6 for 64-QAM:

.. math::

   f_{i + j Q_m} = e_{i E / Q_m + j}, \qquad i = 0 \ldots Q_m - 1,\;
   j = 0 \ldots E / Q_m - 1 .

The stimulus writer checks this selection and interleaving against the
rate matching of py3gpp (``nrRateMatchLDPC``) before it writes a case.

2.2 Mapping onto Vectors
------------------------

The interleaved bits fill the detector's vectors in order. Bit ``f_n`` is
bit ``n mod 24`` of vector ``n / 24`` in the detector's output bit order
("Manzini-MIMO Detector: External Interface", section 8.2), so 64-QAM
symbol ``n / 6`` goes to layer ``(n / 6) mod 4``, as in the four-layer
mapping of 3GPP TS 38.211, table 6.3.1.3-1. E must be a multiple of 24. The
table gives the bits of one vector.

==============  =========  ==========================================
Vector bits     Layer      Axis
==============  =========  ==========================================
0-2, 3-5        0          I, then Q
6-8, 9-11       1          I, then Q
12-14, 15-17    2          I, then Q
18-20, 21-23    3          I, then Q
==============  =========  ==========================================

The symbols carry the detector's Gray labels ("Manzini-MIMO Detector:
Datapath", section 1.1), not those of 3GPP TS 38.211, section 5.1.5, which
put bits 0, 2 and 4 of a symbol on I. The loop only needs the transmitter
and the glue to agree. Scrambling (3GPP TS 38.211, section 6.3.1.1) is left
out, because it would flip bits in the transmitter and the signs of the same
LLRs in the glue and change nothing else.

3. LLRs Between the Blocks
==========================

3.1 Detector to Decoder
-----------------------

When the last record of a block has arrived, channel LLR ``k`` of the
decoder is the detector's LLR of bit ``f_n`` with

.. math::

   n = \left\lfloor \frac{k}{E/Q_m} \right\rfloor + Q_m\,(k \bmod E/Q_m) .

The decoder packet is the descriptor and the E channel LLRs in the order of
``e_k``, without a stored buffer. The pass is carried in bit 15 of the tag
and the block number in bits 14:0.

3.2 Decoder to Detector
-----------------------

The soft packet of pass 1 holds one LLR per ``e_k``. The prior of bit
``f_n`` is soft LLR ``k`` with

.. math::

   k = (n \bmod Q_m)\,\frac{E}{Q_m} + \left\lfloor \frac{n}{Q_m} \right\rfloor .

Each vector of pass 2 is sent with a prior record of one beat, whose fields
are listed below. The tile header of pass 2 is that of pass 1 with flags
PRIORS and REUSE_ORDER and a prior record length of 1.

=======  ======================================================================
Bytes    Field
=======  ======================================================================
0-2      permutation of the vector's pass 1 record
3-26     priors of vector bits 0 to 23
27-31    zero
=======  ======================================================================

4. Loop Test
============

4.1 Set-up
----------

``make test-system-loop`` builds the default detector (8 cells, NR_MAX 16,
K_MAX 16, 2 engines) and the default decoder (ZMAX 384) in one testbench,
``dv/system/tb_loop.sv``. Pass 1 runs on cell 0 and pass 2 on cell 1, each
with 512 beats of both rings. A block enters pass 2 as soon as its pass 1
result has left the decoder, so the detector and the decoder work on both
passes at the same time. The table gives the set-up.

========================  ======================================================================
Item                      Value
========================  ======================================================================
Channel                   i.i.d. Rayleigh, variance 0.5 per real dimension, one H per tile
Antennas                  4 layers, 4 receive ports
SNR                       14 dB (Es/N0 per receive antenna, as in the detector's accuracy figures)
Tiles                     5 vectors, 4 tiles per block
Detector registers        MOD 64-QAM, K 16, ORDER real, CLIP 12 (reset value)
Code                      BG2, Z 32, 8 layers, F 16, K' 304 with CRC16, Ncb 1,600, rv 0
Rate matching             E 480 (20 vectors), code rate 0.633
Decoder                   8 iterations with early termination, OFFSET 2 (reset value)
Blocks                    80, seed 4242
========================  ======================================================================

The stimulus writer (``dv/system/loop_cases.py``) draws the bits with their
CRC, encodes them with the decoder model's encoder, maps them as in section
2 and sends them over the channel. A tile that the detector model flags
PIVOT at the reset pivot floor is redrawn, as for the detector's accuracy
figures. The same writer runs the composed models: the detector model, the
glue in Python and the bit-true decoder model, both passes.

A block error is a block whose hard bits differ from the transmitted bits
in any place. At 14 dB the models show about half the block errors in pass
2 that they show in pass 1, over a difference of 21 blocks. Fewer blocks or
a higher SNR leave too few errors in pass 2 to compare the RTL with the
models, and a lower SNR runs more iterations per block.

4.2 Checks
----------

The simulation checks the record headers, the decoder's status beats and
packet framing, the order of both, and the counters at the end. The script
``dv/system/loop_score.py`` then makes the checks of the table from the
testbench's dumps.

====================  =============================================================================
Check                 Passes when
====================  =============================================================================
Glue                  every decoder input beat and prior record equals the Python glue applied to
                      the RTL's own records and soft LLRs
Decoder               every output beat of every block of both passes equals the decoder model run
                      on the RTL detector's LLRs (status, hard bits, soft LLRs)
Detector              in each pass, against the detector model on the same inputs (in pass 2 the
                      priors and saved permutation that the RTL received): hard-decision bit errors
                      at most 1.1 times the model, sign agreement at least 99.5 % where the model's
                      magnitude exceeds 1
Gain                  pass 2 has fewer block errors than pass 1, in the models and in the RTL
Pass 2 of the RTL     block errors at most ``floor(1.1 x model) + 1``, bit errors at most
                      ``floor(1.1 x model) + K'``, against pass 2 of the models
====================  =============================================================================

The decoder is checked bit for bit, so every difference between the RTL
and the composed models after decoding comes from the detector. Its own
targets ("Manzini-MIMO Detector: Datapath", section 2.4) allow 1.1 times the
model's hard-decision errors and 0.5 % of the confident signs to differ. The
pass 2 rule carries the factor 1.1 over to the decoded errors and adds one
block, because errors after decoding come in whole blocks. A difference
within the sign target (0.5 % of the 480 LLRs of a block, about two) can
move a block that sits near the decoding threshold to the other side. The
RTL's pass 2 also starts from its own pass 1, so its priors differ from
those of the models by the same effects.

5. Results
==========

The table gives the figures that ``make test-system-loop`` printed. The
models are the composed models on the stimulus, and the RTL is the loop of
``mzd_top`` and ``mzd_ldpc_top``.

=====================================  ==================  ==================
Figure                                 Models              RTL
=====================================  ==================  ==================
Pass 1 block errors of 80              43                  43
Pass 1 bit errors of 24,320            1,406               1,403
Pass 2 block errors of 80              21                  22
Pass 2 bit errors of 24,320            1,061               1,076
=====================================  ==================  ==================

The limits of pass 2 are 24 blocks and 1,471 bits. All 160 decoder outputs
equal the decoder model, and no glue mismatch was found. The table gives the
detector's accuracy on the loop's own inputs, with 38,400 bits per pass.

=========  ==================================  ==================================
Pass       Hard-decision bit errors, RTL       Sign agreement where the model's
           / model                             magnitude exceeds 1
=========  ==================================  ==================================
1          3,519 / 3,524                       100 % of 33,409 bits
2          2,050 / 2,036                       100 % of 35,981 bits
=========  ==================================  ==================================

6. Run Time
===========

The test builds, writes the stimulus while it builds, simulates 92,517
cycles and scores the dumps. The table gives the run time on two cores
(``taskset``, ``JOBS=2``), measured on a machine that other jobs shared,
so the wall time depends on their load.

=====================================  =============  ===============================
Run                                    Wall time      Processor time
=====================================  =============  ===============================
Whole test, ZMAX 384, 1.6 cores used   5 min 13 s     503 s
Whole test, ZMAX 384, 1.1 cores used   7 min 53 s     515 s
Whole test, ZMAX 32, 1.3 cores used    3 min 48 s     303 s
Whole test, COVERAGE=1, 1.1 cores      9 min 21 s     642 s
Build alone, ZMAX 384 at -O2           12 min 53 s    724 s
Stimulus and models (one process)      17 s           17 s
Simulation, ZMAX 384                   38 s           37 s
Scoring (two processes)                9 s            9 s
=====================================  =============  ===============================

The build compiles the design at -O1, which takes about 60 % of the
processor time of -O2. ``make test-system-loop ZMAX=32`` builds the ZMAX 32
decoder instead, in less time and with the same figures, because the code
has Z 32. With ``COVERAGE=1`` only the detector is instrumented
(``dv/system/loop_coverage.vlt``), because the decoder's coverage comes from
its ZMAX 32 unit builds. The peak memory is 1.2 GB.
