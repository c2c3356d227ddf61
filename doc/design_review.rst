.. =============================================================================
.. design_review.rst : faults found in the plan and their tests
.. =============================================================================

==================
Design Review
==================

1. Findings
===========

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. A second reading of the plan added R13
to R17, a reading of the scheduler as built added R18, and defects found in
the built design added R19 to R24. Each row gives the
failing case, its severity, the fix that the design carries, the test or run
that covers it and its state for release 1.0.

Each test is named as it is typed. ``make test-unit-<unit>`` runs a unit
testbench, ``unit:<unit>/<target>`` is a target of that unit's makefile in the
list of ``make test``, ``make test-top-<test>`` and
``make test-corner-<build>-<test>`` run a top-level test, and a task of
``make formal`` is given by its name. A name in parentheses is a case inside
that test. The sentences after the names say what the cases drive and what
makes them fail.

The table lists every finding.

.. list-table::
   :header-rows: 1
   :widths: 5 24 7 22 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - State
   * - R1
     - Weights 4:2:1:1, all backlogged. The weight-4 cell is blocked by its own
       reserved output ring, is counted ineligible and loses its deficit, so the
       shares come out near 33/33/17/17%.
     - Serious
     - A cell with undispatched input keeps its deficit while blocked by its
       own rings or job FIFO, and gets no new grant while it holds 32 or
       more. A turn starts only when the cell's contexts cover it. A turn
       whose next context is still in prep ends and keeps its deficit, which
       its next turn completes with no new grant, and prep fills contexts in
       visits of the tiles each cell's grant still needs, in cell order. A cell short only of input loses
       its deficit. The turn waits while no engine slot is free. Rings are
       sized by weight.
     - ``make test-unit-sched`` (``sched_deficit_keep``),
       ``unit:sched/run-fairness`` (``sched_dwrr_fairness``,
       ``sched_dwrr_fairness_tile32``, ``sched_dwrr_fairness_tile32_lead``,
       ``sched_dwrr_fairness_arrival``), ``make test-unit-prep``
       (``prep_visits``), ``make test-top-fairness``,
       ``make test-top-fairness_paced_tile32``.
       In ``sched_deficit_keep`` a weight-2 cell whose 96-beat output ring
       stays full after one job must hold a deficit of 32 for 6,000 cycles
       while the other cell runs. The fairness cases fail when a cell leaves
       its share by more than 2 % in any window of 8,192 vectors or records.
     - Fixed, tested.
   * - R2
     - A 64-beat output ring works at 64-QAM, then the cell switches to 256-QAM
       and a 32-vector job needs 96 beats, so the cell never becomes eligible.
       Likewise a tiny input ring or a sender of whole packets only.
     - Serious
     - Job size is min(32, left in tile, floor(output ring / record beats),
       remaining deficit). The vectors present form a shorter job when the
       input is full and no job of the cell awaits its release. "Input full"
       means less room than one vector packet. Enable refuses rings below the
       minimum sizes.
     - ``make test-unit-sched`` (``sched_mod_change``, ``sched_job_size``),
       ``make test-unit-ingress`` (``ingress_small_tiles``),
       ``make test-unit-csr`` (``enable_checks``),
       ``make test-top-multi_cell``. After the switch to 256-QAM on the
       64-beat ring, at least eight jobs of at most 21 vectors must follow.
       A sender of whole vector packets into a 20-beat input ring must get a
       first job of 7 vectors and all 64 vectors issued. The ingress must
       raise its stall flag with a full ring. Enable is refused at 12 input
       or 2 output beats and accepted at 13 and 3.
       ``make test-top-multi_cell`` runs one cell on the smallest input ring
       and another on the smallest output ring against the model. The
       scheduler test takes its stall flag from its own sender model, and
       the sources of the ingress and top-level testbenches send single
       beats on credit. The stall flag of the ingress RTL is therefore
       checked only with no room left, never with a sender that waits on a
       partly free ring.
     - Fixed, partly answered. No test runs a sender of whole packets
       against the ingress RTL.
   * - R3
     - FLUSH arrives while prep works on the cell's tile. The flush completes,
       the cell is re-enabled, and prep then writes the old tile into the new
       slot and releases beats of the new ring.
     - Serious
     - A flush completes only when neither prep nor any engine holds work of
       the cell, and prep results for a flushing cell are discarded.
     - ``make test-unit-sched`` (``sched_flush``),
       ``make test-top-flush_reenable``. In ``sched_flush`` prep holds a
       tile of the cell for 300 cycles after the flush, which must not
       complete earlier. After the re-enable every job, release and context
       word is checked against the new tiles, so a stale prep result fails.
       The top-level test flushes the cell right after a tile header,
       enables it again and checks the next tile against the model. It does
       not check that prep was busy at the flush.
     - Fixed, tested.
   * - R4
     - The sink granted 64 downstream credits, the block is reset alone, the
       count returns to zero and the sink never grants again.
     - Serious
     - The per-cell downstream credit count reads and loads through DCREDIT
       while the cell is disabled.
     - ``make test-unit-csr`` (``enable_checks``), ``make test-unit-llr``
       (``llr_dcredit_sat``), ``make test-top-reset_midtraffic``. DCREDIT
       writes are refused while the cell is ACTIVE, and a load reads back
       once the cell is DISABLED. The top-level test resets the block with
       both streams busy, reads the count of a credit message taken across
       the reset, reloads every count and checks the records of all four
       cells against the model.
     - Fixed, tested.
   * - R5
     - Nt = 2 with saved permutation [4,1,2,3,0,5,6,7]. Dimension 4 does not
       exist and Re s1 is never searched.
     - Serious
     - A saved permutation is valid only if its first 2Nt entries permute 0 to
       2Nt-1 and the rest are the identity. Otherwise the vector is flagged
       with zero LLRs.
     - ``make test-unit-order`` (``saved_perm``),
       ``make test-top-corner_cases``. ``saved_perm`` holds this case
       beside valid orders and orders with a repeated entry, an entry above
       2Nt-1 or a tail that is not the identity, at Nt = 1 to 4, and the
       flag and permutation of each vector are compared. ``corner_cases``
       replays an Nt = 4 order on an Nt = 2 tile and requires status PERM
       and zero LLRs in the records.
     - Fixed, tested.
   * - R6
     - A cell is re-enabled while its sender still has beats in flight from
       before a reset or flush. They are counted against the new credits and
       parsed as a header, so the cell faults again.
     - Serious
     - The sender stops a cell before flush or reset and resumes only after the
       init credit message. Violating beats fault that cell alone.
     - ``make test-unit-ingress`` (``ingress_overrun``, ``ingress_overrun_burst``,
       ``ingress_disabled_drop``, ``ingress_init_held_flush``),
       ``make test-top-isolation_overrun``, ``make test-top-flush_reenable``,
       ``make test-top-reset_midtraffic``,
       ``make test-top-flush_credit_hold``. A source that ignores credits
       must fault its own cell alone, and that cell must work again after a
       flush and its init message. Four beats without credit in a row must
       give exactly one overrun event. A sender that ignores a flush must leave
       the cell DISABLED or FAULTED with DROP set, while the other cells keep
       a clear STATUS. The compliant source waits for the init message after
       every flush and reset.
     - Fixed, tested.
   * - R7
     - The Cholesky needs about 244 products per vector. With 25 multipliers
       the interval is 10 cycles, not 8.
     - Serious
     - mzd_chol is budgeted at about 40 multipliers and accepts one vector
       every 8 cycles.
     - ``make test-unit-chol`` (``interval``, ``switch``),
       ``make test-top-throughput_64qam``. Every accept and output gap must
       be exactly 8 cycles, also with a job switch at every vector. No test
       counts multipliers.
     - Fixed, tested. The unit holds 45 multipliers, which README lists
       under known issues.
   * - R8
     - A 16-word context slot cannot hold Hr', G, A and the reciprocals.
     - Serious
     - 32 words of 256 bits per slot. The per-job stream is 25 words and is
       hidden behind the running job.
     - ``make test-unit-order`` (``interval_64qam``), ``make test-unit-chol``
       (``switch``), ``make test-top-throughput_64qam``
       (``throughput_64qam_k16_tile256_2cells``,
       ``throughput_64qam_k16_tile32_4cells``). The order case runs jobs of
       8 to 32 vectors back to back and requires a gap of exactly 8 cycles
       across every job boundary. In the two top-level cases every cell has
       weight 1, so the cell changes at every 32-vector job, and the rate
       must reach 0.25 vectors per cycle.
     - Fixed, tested.
   * - R9
     - Prep at 256 cycles per tile halves throughput with 32-vector tiles.
     - Serious
     - Prep overlaps the Gram matrix of one tile with the LDL solve of the
       previous one and takes a tile every 128 cycles at Nr = 16, serving cells
       in visits sized by their DWRR grants.
     - ``make test-unit-prep`` (``prep_rate``, ``prep_order``,
       ``prep_visits``), ``make test-top-throughput_64qam``. ``prep_rate``
       fails above 128 cycles per tile at Nr = 16 and Nt = 4, and every take
       of prep is checked against the visit rule. The top-level test runs
       tiles of 256 and of 32 vectors on one and on several cells and
       requires 0.25 vectors per cycle at 64-QAM and 0.125 at 256-QAM.
     - Fixed, tested.
   * - R10
     - All weights at 4 give turns of 159 vectors and a start latency near
       4,700 cycles.
     - Minor
     - The start-latency target applies at reset register values (weight 1)
       at 64-QAM. The scheduler section gives the bound for other weights.
     - ``make test-unit-sched`` (``sched_start_latency``),
       ``make test-top-start_latency``. Both fail above 4,096 cycles, with
       seven backlogged cells at weight 1 and 64-QAM, over 40 and 6 starts.
       The bound for other weights (``doc/scheduling.rst``, section 2.9) is
       computed and not measured.
     - Fixed, tested.
   * - R11
     - One cell sends 4-vector tiles into a 1,024-beat ring and overflows a
       small tile descriptor queue.
     - Serious
     - No tile queue. The ingress counts complete headers and vectors, and
       each next header is found at the end of the previous tile.
     - ``make test-unit-ingress`` (``ingress_small_tiles``). One-vector
       tiles of 3 beats fill the 61-beat ring of one cell, so 20 headers
       wait, and every header beat, vector offset and vector beat is
       checked against the testbench's ring model. The count of waiting
       headers is as wide as the ring address. A 1,024-beat ring of small
       tiles is not run.
     - Fixed, tested.
   * - R12
     - K = 32 with 256-QAM gives II = 32, a quarter of the target rate.
     - Minor
     - None needed. Both allowances of the requirements apply.
     - ``make test-unit-tree`` (``rate_k32_256qam`` in the K_MAX 32 build),
       ``make test-corner-8_16_32_4-throughput_k32``. The tree case fails
       above 32 cycles per vector at K = 32 and 256-QAM, a limit that it
       takes from ``mzd_interval`` of the RTL package. The corner test
       measures 64-QAM at K = 32 (at least 0.125 vectors per cycle and one
       vector per 16 busy cycles of each engine). No run measures the rate
       of the block at K = 32 with 256-QAM.
     - Accepted, because both allowances apply. Partly answered, because
       the block's rate in this case is not measured.
   * - R13
     - Weights 4:2:1:1 with 32-vector tiles. Two context slots per cell run
       dry during a weight-4 turn because the next tile needs about 256 cycles
       of prep, so the cell gets 33% instead of 50%.
     - Serious
     - Four context slots per cell (CtxSlots), so a full weight-4 turn of
       32-vector tiles is prepared ahead. The context RAM grows to 1,024 words.
     - ``make test-top-fairness`` (32-vector tiles),
       ``unit:sched/run-fairness`` (``sched_dwrr_fairness_tile32``, with a
       prep model of about 112 cycles per tile). The weight-4 cell must
       receive 4,096 +-81 records or vectors in every window of 8,192.
     - Fixed, tested.
   * - R14
     - FLUSH waits only for prep and the engines. A record already half sent,
       or a vector still in the LLR pipeline, is cut or written into a ring
       that has been given to another cell.
     - Serious
     - A flush also waits until the cell has no dispatched job that is not
       retired (retirement follows the last record write) and no record is
       partly sent on the output.
       The scheduler checks the drain one cycle before its flush pulse, and
       the drain cancels a record that it selected in the check cycle or in
       the pulse cycle before the record's first beat is queued.
     - ``make test-unit-sched`` (``sched_flush``), ``make test-unit-llr``
       (``llr_flush``), ``make test-top-flush_drain``, ``make formal`` task
       ``llr/prove`` (``a_flush_between_records``). In ``sched_flush``
       unretired jobs alone, and a busy drain alone, each hold the flush for
       300 cycles. ``llr_flush`` pulses the flush in the cycle of a
       selection and in the cycle after it, for records of 1, 2 and 3 beats,
       and requires that no record is cut and no record of the cell follows
       the flush. ``flush_drain`` writes CTRL while a cell's 2- and 3-beat
       records stream at full rate, 48 times, and checks every record on the
       port whole. The proof takes the flush in the cycle after the drain was
       idle, as the scheduler issues it, and shows that no record is cut.
     - Fixed, tested. The first fix cancelled only a record started in the
       pulse cycle, and ``flush_drain`` and ``llr_flush`` failed on it.
   * - R15
     - Clearing ENABLE on an active cell was undefined. The cell could be
       re-enabled over unread input, or its rings given to another cell while
       a job still writes them.
     - Serious
     - Clearing ENABLE starts a flush. Partition, overlap, credit-load and
       enable checks treat the cell as enabled until it is DISABLED.
     - ``make test-unit-csr`` (``enable_checks``, ``ctrl_states``),
       ``make test-unit-sched`` (``sched_state``),
       ``make test-top-flush_reenable``. Clearing ENABLE must leave the cell
       FLUSHING, and while it flushes its own enable, the enable of another
       cell over its rings and writes of its rings and DCREDIT must be
       refused. In ``sched_state`` a disable takes an idle ACTIVE cell
       through FLUSHING to DISABLED. The top-level test clears ENABLE under
       traffic and checks the records after the next enable.
     - Fixed, tested.
   * - R16
     - Tiles of 33 vectors at weight 1 give jobs of 32 and 1. Deficit carry
       lets the cell take 33 vectors per turn for 31 turns, 3% above its
       share in an 8,192-vector window.
     - Serious
     - The next job is also limited to the remaining deficit, so a backlogged
       cell gets exactly 32 x weight vectors per turn.
     - ``make test-unit-sched`` (``sched_job_size``),
       ``unit:sched/run-fairness`` (``sched_dwrr_fairness``). At weight 4
       with tiles of 70 vectors the jobs must be 32, 32, 6, 32, 26 and 12,
       where the job of 26 is cut to the deficit left.
       ``sched_dwrr_fairness_tile33`` and ``make test-top-fairness_paced_tile33``
       run a weight-1 cell on tiles of 33 vectors beside cells on tiles of 256.
     - Fixed at dispatch and at the output, tested. The jobs are issued with
       exact shares, jobs are committed in issue order and the drain sends
       records in commit order, so ``top:fairness_paced_tile33`` gives cell 3
       exactly 1,024 records in every window on seeds 1 to 3.
   * - R17
     - A modulation change applies at a dispatch that the receiver cannot see,
       and 16-QAM and 64-QAM records at 4 layers have the same length.
     - Serious
     - Byte 5 of every record header carries the bits per axis and Nt of the
       job that produced it.
     - ``make test-unit-llr`` (``llr_records``), ``make test-top-reconfig``.
       Every record is compared in full, byte 5 included. In the top-level
       test MOD, K, ORDER and CLIP of a cell change under traffic. Every
       record must match one configuration in full, no vector sent after the
       last write may use an older one, and both configurations must occur.
     - Fixed, tested.
   * - R18
     - A weight-4 cell sends tiles of 1 to 4 vectors. Each job of its turn
       waits for prep, and the turn is held meanwhile although three other
       cells are backlogged with ready contexts, so both engines run nearly
       dry for thousands of cycles per turn.
     - Serious
     - Answered by the requirements, which ask for the weighted shares of
       backlogged cells and set their 2 % cost limit only for a cell with a
       stalled output or a faulting job. A turn waits for prep, so the
       prep-bound cell receives its share and the engines wait with it. Prep
       takes the tiles of the turn's grant first and the next grants in the
       order of the turns.
     - ``make test-top-prep_bound_cell``, ``make test-top-fairness``,
       ``make test-top-fairness_paced_mixed_prep``, ``make formal`` tasks
       ``progress/prove_c2``, ``progress/prove_c3``, ``progress/prove_c2_e2``
       and ``progress/prove_c3_e2``. The top-level test fails on a share of
       any of the four cells outside 2 % in a window of 8,192 records and
       prints the engine cycles lost to prep waits and the cost to the other
       cells without a target.
     - Accepted, tested. Cells 0 to 2 run at 0.0201 vectors per cycle
       beside the prep-bound cell, against 0.2500 without it.
   * - R19
     - Every cell sends tiles of 16 vectors and prep, at about 112 cycles a
       tile, is the bottleneck. A reserved slot counts as 32 vectors, so a
       cell whose only tile is in prep starts a turn and ends it at once, and
       prep asks for half the tiles of a grant. The order in which prep
       finishes tiles sets the shares, 3,072, 2,048, 1,536 and 1,536 records
       against 4,096, 2,048, 1,024 and 1,024.
     - Serious
     - Prep reports each tile's vector count from its header, so the turns
       and prep requests count reserved tiles by their real vectors. A turn
       waits for its tiles in prep, the rest of a started grant is asked of
       prep first and next grants in the order of the turns.
     - ``unit:sched/run-fairness`` (``sched_dwrr_fairness_tile16``),
       ``unit:sched/run-fairness-mixed``,
       ``make test-top-fairness_paced_tile16``,
       ``make test-top-fairness_paced_mixed``. The windows at the output must
       hold every cell's share within 2 %.
     - Fixed, tested.
   * - R20
     - Cell 0 at weight 4 sends tiles of 8 vectors and needs seven eighths of
       prep's time, while cells 1 to 3 send tiles of 40, 57 and 200 vectors.
       The shares can be met only by leaving the engines idle while cells 1
       to 3 could be served.
     - Moderate
     - A turn waits for prep (R18), so the engines stand idle while cell 0's
       turns wait.
     - ``make test-top-fairness_paced_mixed_prep``. Every window at the
       output must hold every cell's share within 2 %.
     - Fixed, tested.
   * - R21
     - The register readies of mzd_csr follow BREADY and RREADY, and those of
       mzd_ldpc_csr follow the valids, within one cycle. The AMBA AXI
       specification, section A3.1.1, allows no combinational path from an
       input to an output of an interface.
     - Serious
     - The readies are formed from registers only. A write address or data
       beat that arrives alone at the LDPC port is held in a register.
     - ``make test-unit-csr``, ``unit:ldpc_top`` (``bus_timing``),
       ``make test-top-regs_no_comb_path``, ``unit:ldpc_top/run-regs``. The
       inputs change between clock edges, and any output that moves before
       the next edge fails the test.
     - Fixed, tested.
   * - R22
     - Cell 0 alone sends tiles of 32 vectors at Nr 16. A turn whose tile is
       still in prep starts only while every engine has input, so prep works
       only one tile ahead and the rate falls to 0.2354 vectors per cycle.
     - Serious
     - Every backlogged cell takes its turn and waits for prep (R18), so its
       next grant is asked of prep while the current one is issued.
     - ``make test-top-throughput_one_cell_tile32``, rate over records 128
       to 896 at least 0.25 less one vector per engine.
     - Fixed, tested.
   * - R23
     - Seven cells send tiles of 1 to 4 vectors and cell 7 one tile of 32.
       Cell 7 holds no deficit, so prep takes its tile only after the grants
       of the other cells, and its first record leaves 7,340 cycles after
       its input.
     - Serious
     - A cell that starts after an idle spell has its first tile taken by
       prep first, and after 2,560 cycles without a turn it is served one
       job ahead of the round.
     - ``make test-top-start_latency_small_tiles``. The first record of
       cell 7 must leave at most 4,096 cycles later than alone.
     - Fixed, tested.
   * - R24
     - Cells at 4:2:1:1 start on tiles of 32 while the sender runs. On 14
       of 200 arrival orders cells are passed over after cell 0's first turn
       while prep has not taken their tiles, and the first 12 windows hold
       1,056 records of cell 3.
     - Serious
     - No backlogged cell is passed over (R18).
     - ``make test-top-fairness_paced_startup``. Every window at the output
       must hold every cell's share within 2 %.
     - Fixed, tested.

2. State for Release 1.0
========================

A row is fixed and tested when a reading of its covering tests shows that
they drive the failing case and fail on the fault. R7 meets its interval
with more multipliers than budgeted. R12 is accepted under the allowances of
the requirements, and its block rate is not measured. R18 is accepted under
the requirements. R2 and R15 are fixed, but their tests leave out a part of
the fix, as the rows state.

No row rests on ``unit:order/run-printed``, the known failure of
``dv/known_failures.txt``. ``make test-unit-order`` runs the main stimulus
only, which holds the worked example with its two sign corrections.

For release 1.0 the unit testbenches that the table names were run again on
the default build, and every case named passed, apart from
``make test-unit-ingress``. Its build ended on a termination signal three
times while other jobs held most of the memory, so it has no new result, and
the rows R2, R6 and R11 rest for it on the last continuous integration run.
The top-level, corner and formal results are those of that run as README
gives them, because those runs were not repeated.

3. LDPC Decoder
===============

The plan of the LDPC decoder was reviewed in the same way. The table lists
its findings, L1 to L8, with the tests of the decoder's unit testbenches. L9 was
found later by a proof of the core.

.. list-table::
   :header-rows: 1
   :widths: 5 24 7 22 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - State
   * - L1
     - BG1, Z 384, m 46, early termination, a clean first iteration. When
       the decision exists, the next iteration has read 11 columns of layer
       0. Writing them back runs part of an iteration that the model never
       runs, and dropping them leaves pending bits set for the next block.
     - Serious
     - No write of iteration i + 1 before the decision of iteration i
       (``wb_pop`` waits on ``continue_q``). A stopped block waits for its
       pipeline to drain, then clears every pending bit, the Q FIFO and the
       records before the core reports done.
     - ``make test-unit-ldpc_core``: ``bg1_z384_clean_it1`` and
       ``bg2_z384_clean_it1`` stop in iteration 1 and are followed back to
       back on the other bank by a block of the same graph;
       ``bg1_z384_late_stop`` stops later and is followed the same way.
       Every APP word, the iteration count and PARITY are compared with the
       model. ``a_no_write_after_stop`` and ``a_idle_empty`` check the rule.
     - Fixed and tested.
   * - L2
     - Write-back of layer l needs its finalized record while later layers
       finish their reads. With one finalized record BG1 falls to 4.8
       input LLRs per cycle.
     - Serious
     - Two finalized records beside the accumulating one, three layers
       open at most, and the per-edge signs carried with Q.
     - ``make test-unit-ldpc_core`` prints 434.6 and 305.8 cycles per
       iteration; ``make test-unit-ldpc_decode`` measures 7.23 and 7.89
       input LLRs per cycle without options and fails below 6.
     - Fixed and tested.
   * - L3
     - Z 320 in the ZMAX 384 build with shift 73: a plain 384-lane rotator
       returns lane 373 for lane 300.
     - Minor
     - Both rotators work modulo Z, as a shift down by s and a shift up by
       Z - s merged at lane Z - s.
     - ``make test-unit-ldpc_core`` (``run-shift``) checks both rotators at
       every lifting size up to 384 and every shift, 4,479 cases, and the
       core cases decode at a Z of every set.
     - Fixed and tested.
   * - L4
     - L = 9 drops BG1 to about 5.8 input LLRs per cycle.
     - Minor
     - L is 6 cycles, and the edge table's column order comes from a cycle
       model of the pipeline.
     - ``make test-unit-ldpc_core`` prints L for the Z 384 blocks; the
       throughput of L2 covers its effect.
     - Fixed and tested.
   * - L5
     - BG2, Z 7, F 30, Ncb 56, E 32, with HARQ_IN: positions 0 to 25 and
       then 0 to 5 in one beat. Summing per word is wrong, and at Z 2 with
       one non-filler position a read-modify-write meets its own write.
     - Minor
     - An assembly closes at every wrap of the buffer, and the
       read-modify-writes of CH are serial, so a read follows the previous
       write of the same word.
     - ``make test-unit-ldpc_ratedm``: ``bg2_z7_f30_ncb56_e32_harq`` and
       ``bg2_z2_single_position``, with saturating stored values, against
       the model's CH and APP words. ``a_lane_once`` checks that no lane is
       written twice in one assembly.
     - Fixed and tested.
   * - L6
     - Fillers start at +31.75 or at +127.75 depending on the reading, and a
       filler flips on a noisy block under one reading only.
     - Minor
     - Fillers start at the largest APP value, +511 (+127.75).
     - ``make test-unit-ldpc_ratedm`` checks the APP words of blocks with
       fillers; ``make test-unit-ldpc_core`` (``bg1_z64_fillers``,
       ``bg2_z15_fillers``) and ``make test-unit-ldpc_decode`` decode blocks
       with fillers at low SNR bit for bit.
     - Fixed and tested.
   * - L7
     - A packet without TLAST on its declared last beat is discarded
       through the next TLAST, which ends the next packet.
     - Minor
     - The interface document states the loss, and a LENGTH block returns
       its status packet only.
     - ``make test-unit-ldpc_top``: ``no_tlast`` is followed by ``lost``,
       which returns nothing, and ``short`` and ``desc_only`` between good
       blocks; every status beat, tag and counter is checked, and as each
       error's status leaves, its STATUS bit, DISCARDED and the interrupt
       with its enable cleared and set.
     - Fixed and tested.
   * - L8
     - The macro list left out the Q FIFO and the macro counts.
     - Minor
     - Every array over 4,096 bits sits behind ``mzd_ram_sp`` or
       ``mzd_ram_1r1w``, which map to the platform's macros.
     - ``make synth SYNTH_TOP=mzd_ldpc_top`` counts 362 macros at ZMAX 384
       (APP 120, CH 96, records 54, Q words 92), and
       ``make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"`` counts
       31 at ZMAX 32. ``make test-unit-ldpc_top`` (``run-macros``) decodes on
       the macro models at ZMAX 32. No layout of the decoder has run.
     - Counted and simulated. Layout open.
   * - L9
     - Found later by the core proof. Layer 0 has 6 edges and layers 1 and 2
       have 3, on distinct columns. Layer 2 is finalized into the record slot
       of layer 0 while the write-back of layer 0 still reads it, because the
       issue rule counts open layers but not free slots.
     - Serious
     - The last edge of a layer waits at issue while the slot it will take is
       held. The real edge tables never reached the case in simulation, so
       the cycles per iteration are unchanged.
     - ``make formal``: ``ldpc_core/bmc_slots``, ``ldpc_core/bmc`` and
       ``ldpc_core/bmc_short`` assert ``a_slot_free_at_final`` on any edge
       table. ``make test-unit-ldpc_core`` prints 434.6 and 305.8 cycles per
       iteration.
     - Fixed and proved to depth 23 and 27.
