.. =============================================================================
.. verification.rst : formal proofs and their bound checkers
.. =============================================================================

==================
Formal Proofs
==================

1. Method
=========

1.1 Harnesses
-------------

Each proved unit has a harness in ``dv/formal/<unit>/`` that instantiates the
unit at a small size, drives every input freely within the assumptions listed
in section 2 and checks the properties as immediate assertions. The harness
keeps its own model of the unit's neighbours (prep, the engines, the drain,
the sender) from the ports, and tracks one job or record chosen freely during
the run, so a property over every job needs only a few counters. Values that
must stay fixed for a run (ring bases and sizes, the tracked cell, the tile
count of a cell) are held in registers without reset, which the solver starts
at any value.

Yosys reads the sources with ``read_slang``. The RTL assertions are not read
by the proofs, because sby accepts only immediate assertions or a clocked
assertion of one expression.

The context RAM and the input SRAM are replaced in the proofs by
``dv/formal/common/mzd_ram_sp.sv``. It keeps the data of one address, chosen
freely at reset, and returns an unconstrained word for every other address.
A property that checks data only at that address therefore holds for every
address. The LLR proof drives ``mzd_llr_drain`` directly and models the output
buffer in the harness. The harness registers the flush as mzd_llr does, so
the drain applies it one cycle after the scheduler's pulse, and it writes each
committed job of one or two records of equal length whole into its copy of the
cell's ring. Every beat carries a tag of the cell's flush epoch, record
number, beat index and record length, and the output checks compare it with
the beat expected next for the cell.

1.2 Bound checkers
------------------

Every proved property is also written as a concurrent assertion in a checker
module that is bound into the unit and compiled into its unit testbench
(``dv/unit/<unit>/unit.mk``). The checkers keep full reference queues in place
of the tracked job, so they check every job of every cell at the default build
for the whole of each unit test. The FIFO checker is bound into every
``mzd_fifo`` of the sched and ingress unit tests. The checkers are listed
below.

===========================================  ====================================
Checker                                      Bound into
===========================================  ====================================
``dv/formal/fifo/mzd_fifo_sva.sv``           ``mzd_fifo`` (sched, ingress tests)
``dv/formal/sched/mzd_sched_sva.sv``         ``mzd_sched``
``dv/formal/ingress/mzd_ingress_sva.sv``     ``mzd_ingress``
``dv/formal/llr/mzd_llr_sva.sv``             ``mzd_llr``
===========================================  ====================================

2. Assumptions
==============

The assumptions are those that the interface and scheduling documents place
on the neighbours of each unit. They are listed below.

=======  ======================================================================
Unit     Assumption
=======  ======================================================================
all      reset is asserted in the first cycle only
fifo     none
sched    ``ctl_enable_i`` only for a DISABLED cell
sched    prep takes only a free slot, writes and finishes only a reserved one,
         and writes the tracked word before it finishes the tile
sched    an engine ends reads in request order, and ends a job only after its
         read, its job handshake and its context stream
sched    the drain frees only committed output beats, ring sizes and weights
         stay fixed, the vector count clears with ``cell_init_o`` and
         ``cell_clear_o``
ingress  cell states follow section 2.1 of the scheduling document, rings are
         6 to 12 beats, disjoint and fixed, a release frees stored beats of
         an enabled cell only, header and engine reads are idle
llr      rings of 3 to 8 beats at beats 0 and 8, fixed, a job of one or two
         records is committed only when it fits, a flush only on an idle
         cell and no commit of that cell in the flush cycle or the next,
         ``DCREDIT`` loaded only between a reset or flush and the cell's next
         commit, no credit message that would saturate the sink's count
=======  ======================================================================

3. Properties
=============

3.1 Table
---------

The table lists each property, the size at which it is proved, the method and
the depth. A bounded check (bmc) covers every run of the stated number of
cycles from reset. The unbounded FIFO proofs use property-directed reachability
(abc pdr).

.. list-table::
   :header-rows: 1
   :widths: 38 10 22 16 14

   * - Property
     - Unit
     - Size
     - Method
     - Depth (cycles)
   * - No overflow, no underflow, order kept through flush
     - mzd_fifo
     - depth 3 and 4, 8-bit data
     - abc pdr
     - unbounded
   * - Each job carries the tag of its own cell's current tile, starts at the
       vector after the previous job of its cell and stays inside the tile
     - mzd_sched
     - 2 cells, 1 engine
     - bmc (abc bmc3)
     - 17
   * - Per cell, release and commit of the tracked job in issue order, after
       its read and its records, with its own beat counts, and no release or
       commit without an issued job
     - mzd_sched
     - 2 cells, 1 engine
     - bmc (abc bmc3)
     - 17
   * - A flush completes only when every issued job of the cell is committed
     - mzd_sched
     - 2 cells, 1 engine
     - bmc (abc bmc3)
     - 17
   * - Context words reach the engine in word order, with the data written for
       the cell and tile of the engine's own job, and the slot of a tile with
       unissued jobs is never written
     - mzd_sched
     - 2 cells, 1 engine
     - bmc (abc bmc3)
     - 17
   * - Credit count at most the ring size, in the ingress and as the sender
       counts it from the init message
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - bmc (smtbmc)
     - 14
   * - A beat is stored only against a credit and written inside its ring
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - bmc (smtbmc)
     - 14
   * - A cycle with no beat, release, credit or init for a cell leaves that
       cell's counters, parser, pointers and events unchanged
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - bmc (smtbmc)
     - 14
   * - Per cell, records leave in commit order, whole, TLAST on the last beat,
       none repeated or skipped, none of an epoch ended by a flush, a flush
       never inside a record, the freed beats match the record sent
     - mzd_llr (drain)
     - 2 cells, rings of 3 to 8 beats
     - k-induction (smtbmc, bitwuzla)
     - unbounded
   * - A record's first beat leaves only while the sink's count for the cell
       covers the record, and the drain's count equals the sink's count less
       the beats of records selected and not yet started, so a record
       cancelled by a flush returns its credits
     - mzd_llr (drain)
     - 2 cells, rings of 3 to 8 beats
     - k-induction (smtbmc, bitwuzla)
     - unbounded

The depths were chosen as the deepest that finish in about two minutes each.
At 17 cycles the scheduler proof reaches a second job of one tile and the
release of a tracked job (section 3.2), but the first context word reaches an
engine only at step 18 and no job is committed, because a context stream is 25
words long. The commit and context-data properties of the scheduler are
therefore exercised in full only by the bound checker in ``unit:sched``. The
progress property (a backlogged eligible cell receives a job within a bound)
is not proved, because the scheduler proof does not reach the length of one
DWRR turn of another cell. Unbounded proofs with abc pdr were run on the
scheduler, ingress and drain harnesses and had not closed after 10 to 20
minutes each, so they are not part of the target.

The drain proof is a one-step induction on the bitwuzla solver, which must
therefore be installed beside yices. With yices or boolector the same
induction step had not finished after 200 to 300 s. It closes because the
harness asserts, besides the properties, the lemmas in the table below, which
tie the drain's registers to the harness's model of the rings. Each lemma is
proved with the rest and is assumed only in the step before the one checked.
The lemmas of one cell are replaced by ``a_lemma_flush`` in the cycle in which
the drain applies a flush of that cell. The lemmas name harness state, so they
have no counterpart in the bound checker. The properties do, as
``a_record_order``, ``a_record_whole``, ``a_record_credit``, ``a_free_record``
and ``a_flush_between_records`` of ``mzd_llr_sva.sv``. The proof shows that no
record is skipped, repeated or cut. That every committed record is eventually
sent is a progress property and is not proved.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lemma
     - Statement, per cell unless noted
   * - ``a_lemma_queue_order``, ``a_lemma_record_open``, ``a_lemma_ring_order``
     - The beats in the output FIFO, the stream stage, the rest of the
       current record and the committed beats from the read offset carry
       consecutive tags in that order, from the beat the output check expects
       next to the last record committed, which ends at the write offset. A
       record partly streamed is the current record.
   * - ``a_lemma_offsets``
     - Read and write offsets lie in the ring, committed and held beats do
       not exceed it, and the read offset is the current record's next beat
       plus its beats left.
   * - ``a_lemma_held``
     - Beats held in the ring equal the committed beats plus the beats of
       records selected and not yet freed.
   * - ``a_lemma_busy``
     - ``busy_q`` counts the records selected whose last beat has not left.
   * - ``a_lemma_head_length``
     - A known or peeked head length is the length of the record at the read
       offset.
   * - ``a_lemma_credit``
     - The sink's count equals the drain's count plus the beats of records
       selected and not yet started on the output.
   * - ``a_lemma_disabled``
     - A cell that may be loaded through ``DCREDIT`` holds no committed,
       selected or held beats.
   * - ``a_lemma_flush``
     - In the cycle in which the drain applies the flush, the cell has no
       beat queued and no beats to free, only the record started in the
       pulse cycle can be under way, and the harness holds the cell's ring
       as empty.
   * - ``a_lemma_queue``, ``a_lemma_cells``, ``a_lemma_current`` (all cells)
     - FIFO pointers agree with its count, every stored cell number is below
       two, and the current record's registers agree with its ring and with
       the stream stage.

3.2 Covers
----------

Each bounded task has a cover task that shows its scenario is reachable. An
unreached cover fails ``make formal``.
The llr cover tasks fix both rings at 3 beats and leave out urgent writers
and ``DCREDIT`` loads, and ``cover_wrap`` also holds TREADY high and issues no
flush. This keeps the search short, and a scenario reached under these
limits is reachable under the assumptions of section 2 as well.

.. list-table::
   :header-rows: 1
   :widths: 12 70 18

   * - Unit
     - Scenario
     - Depth (cycles)
   * - sched
     - the tracked job released (step 14), a second job of one tile (step 16),
       four context words streamed (step 18)
     - 20
   * - ingress
     - the smallest ring full, a store for one cell next to an overrun of the
       other, a store on the last credit
     - 16
   * - llr (``cover``)
     - a record stalled by TREADY between its beats and then finished (step
       7), three records alternating between the cells (step 8), a flush with
       committed records unsent, then a record of the new epoch (step 8), a
       record started in the pulse cycle cancelled, then a record of the new
       epoch (step 9), a flush after a record was sent, then two records
       (step 13)
     - 24
   * - llr (``cover_wrap``)
     - in each cell, a record that crosses the end of its ring sent whole
       (step 12)
     - 24

4. Results
==========

``make formal`` runs every task through ``dv/formal/run_formal.sh``, in
parallel up to ``MZD_JOBS``, and fails on any result other than PASS unless
the task is listed in ``dv/known_failures.txt``. A cover task passes only when
every cover is reached. The table gives the results of ``make formal`` with
``MZD_JOBS=2``, which took 132 s in total on a machine shared with other
jobs.

==========================  ==========  ========
Task                        Result      Time (s)
==========================  ==========  ========
``fifo/prove_d3``           PASS        1
``fifo/prove_d4``           PASS        2
``ingress/bmc``             PASS        55
``ingress/cover``           PASS        2
``llr/prove``               PASS        33
``llr/cover``               PASS        26
``llr/cover_wrap``          PASS        55
``sched/bmc_e1``            PASS        17
``sched/bmc_reenable``      PASS        53
``sched/cover_e1``          PASS        30
==========================  ==========  ========

The three llr rows were measured on their own, by
``make formal FORMAL_TASKS="llr/prove llr/cover llr/cover_wrap"`` with
``MZD_JOBS=2``, which took 81 s.

``sched/bmc_reenable`` is the scheduler proof at a depth of 20 cycles. No
scheduler task limits how soon a cell is enabled after ``cell_clear_o``. The
task failed ``a_job_tile`` at step 11 before a turn was dropped on a cycle in
which its cell is not ACTIVE (scheduling document, section 2.7). The case it
found is listed below.

* Stimulus: cell 1 is ACTIVE with a ready tile and a DWRR turn of cell 1
  starts. The cell is flushed in the cycle of the turn start, the flush
  completes in the next cycle (JobLoad), and ``ctl_enable_i`` enables the
  cell again in the cycle after (JobSize, the cycle of ``cell_clear_o``).
* Expected: no job of the flushed epoch is issued.
* Seen before the change: JobCheck and JobSelect found the cell ACTIVE and
  issued the job loaded before the flush, with the tag, slot and vector
  offset of the old tile.

Software can reach the case by writing ``CTRL.ENABLE`` repeatedly during a
flush, which the register rules allow. ``unit:sched``
(``sched_flush_reenable_turn``) drives the same stimulus in simulation.

4.1 Fault checks
----------------

Each proof was run once against a copy of the RTL with one deliberate fault,
to show that it can fail. The table lists the faults and what found them.
A fault makes the drain induction fail at a lemma, which alone does not show
a reachable failure, so each drain fault was also run as a 12-cycle bmc
(smtbmc, yices) of the harness with its lemmas left out, which gives a trace
from reset.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Found by
   * - release beats of ``mzd_sched_retire`` one too many
     - ``sched/bmc_e1`` (``a_release_beats``, step 14) and ``unit:sched``
       (``a_release_in_order``)
   * - drain TLAST one beat early inside a record
     - ``llr/prove`` (``a_lemma_current`` and others), bmc without lemmas
       (``a_out_last``, step 6)
   * - drain goes on with a record under way when the flush of its cell
       cancels it
     - ``llr/prove`` (``a_lemma_busy``), bmc without lemmas (``a_out_beat``,
       step 7)
   * - drain returns the credits of a cancelled record twice
     - ``llr/prove`` (``a_lemma_credit``), bmc without lemmas
       (``a_out_credit``, step 9)
   * - drain frees one beat fewer than the record sent
     - ``llr/prove`` (``a_free_beats``), bmc without lemmas (``a_free_beats``,
       step 6), and the K_MAX 16 build of ``unit:llr`` (``a_free_record``)
   * - ingress stores a beat without a credit
     - ``ingress/bmc`` (``a_store_has_credit``, step 3)
   * - FIFO read pointer without wrap at depth 3
     - ``fifo/prove_d3`` (abc pdr found the failure at frame 8, then sby
       stopped with ERROR while it converted the trace)

5. Internal Signals
===================

The harnesses read the following internal signals. They are the only names
that a change of the RTL inside a unit can break.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Signal
     - Read by
   * - ``u_dut.u_stream.u_ctx_ram.g_macro[0].u_ram.tracked_addr_q`` (the RAM model)
     - sched harness
   * - ``store_o``, ``used_q``, ``credit_q``, ``write_ptr_q``, ``release_ptr_q``,
       ``state_q``, ``remain_q`` and ``vec_left_q`` of ``u_dut.g_cell[c].u_cell``
     - ingress harness
   * - ``wr_valid_i`` and ``wr_addr_i`` of ``u_dut.u_banks``
     - ingress harness
   * - ``push``, ``pop`` and ``count_q`` of ``mzd_fifo``
     - FIFO checker
   * - ``beat_hit``, ``store``, ``hdr_take``, ``used``, ``wr_valid_q`` and
       ``wr_addr_q`` of ``mzd_ingress``
     - ingress checker
   * - ``rd_off_q``, ``committed_q``, ``credit_q``, ``known_q``, ``len_q``,
       ``busy_q``, ``rr_q``, ``bg_rr_q``, ``peek_valid_q``, ``peek_cell_q``,
       ``peek_beats``, the ``cur_*_q`` and ``st_*_q`` registers, ``sel_valid``,
       ``sel_cell``, ``sel_off``, ``sel_len`` and ``refund`` of ``u_dut``, and
       ``storage_q``, ``read_ptr_q``, ``write_ptr_q`` and ``count_q`` of
       ``u_dut.u_out_fifo``
     - llr harness
