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
buffer in the harness.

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
ingress  cell states follow section 2.1 of the scheduling document, a flush
         completes only while ``init_pending_o`` of the cell is low, rings are
         6 to 12 beats, disjoint and fixed, a release frees stored beats of
         an enabled cell only, header and engine reads are idle
llr      rings of 3 to 8 beats at beats 0 and 8, a record is committed only
         when it fits, a flush only on an idle cell and never with a commit
         of that cell
=======  ======================================================================

3. Properties
=============

3.1 Table
---------

The table lists each property, the size at which it is proved, the method and
the depth. A bounded check (bmc) covers every run of the stated number of
cycles from reset. The unbounded FIFO proofs use property-directed reachability
(abc pdr). The unbounded ingress proof uses k-induction with the lemmas of
section 3.3.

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
     - k-induction (smtbmc)
     - unbounded
   * - A beat is stored only against a credit and written inside its ring, and
       the input SRAM is written only for a stored beat
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - k-induction (smtbmc)
     - unbounded
   * - A cycle with no beat, release, credit or init for a cell leaves that
       cell's credits, pointers, write address, parser, packet counts and
       events unchanged
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - k-induction (smtbmc)
     - unbounded
   * - The ingress lemmas of section 3.3
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - k-induction (smtbmc)
     - unbounded
   * - A beat that the sender sends against a credit it counts from an init
       message is never an overrun, unless its cell is initialized or cleared
       when the beat arrives
     - mzd_ingress
     - 2 cells, 1 engine, NR_MAX 4
     - k-induction (smtbmc)
     - unbounded
   * - Per cell, records leave in commit order, whole, TLAST on the last beat,
       none repeated or skipped, a flush never inside a record, the freed
       beats match the record sent
     - mzd_llr (drain)
     - 2 cells
     - bmc (smtbmc)
     - 10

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

3.2 Covers
----------

Each bounded task has a cover task that shows its scenario is reachable. An
unreached cover fails ``make formal``.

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
     - for each cell: the ring full (step 11), the ring wrapped once and a
       beat stored at its offset 0 (step 11), a packet of two or more beats
       dropped whole while the cell is disabled, while it is FAULTED or
       FLUSHING, and while it has no credit (step 4), a bad header whose
       later beats are refused by the stopped parser (step 6), TLAST early
       and TLAST missing (step 6). Also a packet to a TDEST of 2 or more
       dropped (step 4), an overrun (step 5) and a format fault (step 6) of
       one cell next to a store of the other, and a store on the last credit
       (step 11)
     - 16
   * - llr
     - three 3-beat records of one cell, a record after a flush, records of
       both cells in turn
     - 12

3.3 Ingress Lemmas
------------------

The ingress properties alone are not inductive, because the induction step
may start in a state that reset never reaches, such as a release pointer
outside its ring or a credit message for a cell that holds no credit. The
harness therefore proves the lemmas below as well, and with them the
induction closes at a depth of 2 cycles. ``ingress/prove`` runs at a depth of
12 cycles, so a fault that shows within 12 cycles of reset is reported with a
trace from reset, and a later one as a failed induction step, which also
fails the task.

In the table, a message of a cell is the credit message register
(``msg_*_q`` of ``mzd_ingress_credit``) holding that cell, and it is current
while it is not marked stale. A cell is empty when its credit count, stored
beats and pending total are zero and no current message of it returns
freed beats. The lemmas hold for each cell.

=========================  ====================================================
Lemma                      Statement
=========================  ====================================================
``a_balance``              credit count, pending total, stored beats and the
                           beats of a current message add up to the ring size
                           at most
``a_release_ptr_in_ring``  the release pointer lies inside the ring (any
                           pointer is allowed for a ring of size 0)
``a_write_ptr_in_ring``    the write pointer of an enabled cell lies inside
                           the ring, except in the cell's init cycle
``a_write_addr_tracks``    the write address of an enabled cell is the ring
                           base plus the write pointer, except in the cell's
                           init cycle
``a_init_pending_alone``   while an init message is pending, the cell is empty
                           and has no current message
``a_init_msg_size``        every init message on the port, current or stale,
                           carries the ring size
``a_init_sent_alone``      while a current init message is on the port, the
                           cell is empty and no other init is pending
``a_disabled_empty``       a disabled cell outside its clear cycle, and every
                           cell in its init cycle, is empty, with no init
                           pending and no current message
``a_sender_idle``          until the sender counts a cell's credits, it holds
                           none and the cell is empty
``a_sender_match``         while the sender counts, its count equals the
                           cell's credit count
``a_stale_ignored``        the sender does not count the credits of a cell
                           whose stale message is on the port
``a_stale_freed``          a stale message returns freed beats and is never
                           an init message
=========================  ====================================================

``ingress/sender`` proves the overrun property by k-induction with the same
lemmas, at the same depth as ``ingress/prove``. Every lemma is also an
assertion of the bound checker, which checks it at eight cells in
``unit:ingress``. The unit test gives its unused cells a ring size of 0, hence
the exception in ``a_release_ptr_in_ring``.

4. Results
==========

``make formal`` runs every task through ``dv/formal/run_formal.sh``, in
parallel up to ``MZD_JOBS``, and fails on any result other than PASS unless
the task is listed in ``dv/known_failures.txt``. A cover task passes only when
every cover is reached. The table gives the results of ``make formal`` with
``MZD_JOBS=2``, which took 132 s in total on a machine shared with other
jobs. The ingress rows are from
``make formal FORMAL_TASKS="ingress/prove ingress/cover ingress/sender"``
with ``MZD_JOBS=2``, which took 59 s while two simulator builds shared the
machine.

==========================  ==========  ========
Task                        Result      Time (s)
==========================  ==========  ========
``fifo/prove_d3``           PASS        1
``fifo/prove_d4``           PASS        2
``ingress/prove``           PASS        59
``ingress/cover``           PASS        11
``ingress/sender``          PASS        43
``llr/bmc``                 PASS        75
``llr/cover``               PASS        17
``sched/bmc_e1``            PASS        17
``sched/bmc_reenable``      PASS        53
``sched/cover_e1``          PASS        30
==========================  ==========  ========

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

``ingress/sender``, then a bounded run of 12 cycles, failed
``a_credited_no_overrun`` at step 8 before a flush was made to wait for the
cell's init message (scheduling document, section 1.3). The case it found is
listed below.

* Stimulus: cell 1 is enabled, and its init message waits on the credit port
  while the sender holds ready low. The cell is flushed, cleared and enabled
  again, which queues a second init message. The sender then takes the
  waiting message and sends a beat to the cell in the next cycle.
* Expected: a beat sent against the credits of an init message is stored.
* Seen before the change: the waiting message was still sent. It was marked
  stale, so the ingress did not add it, but it carried the init flag and the
  ring size, so the sender counted a whole ring. The current init message
  was still held behind ready when the beat arrived, the cell had no credit,
  and the beat was an overrun (``ev_overrun_o``), on which the scheduler
  faults the cell.

The flush now completes only after the init message has been taken, so no
init message is ever marked stale. A sender that holds ready low holds the
flush instead. ``unit:ingress`` (``ingress_init_held_flush``) drives the same
stimulus in simulation, with the ring resized between the flush and the
second enable. Run against the RTL from before the change, with
``init_pending_o`` read as low, the case fails. The flush completes at once
with the init message still on the port, and the bound checker stops the run
(``a_init_msg_size``) when the stale init message of 50 beats meets the
resized ring of 40.

4.1 Fault checks
----------------

Each proof was run once against a copy of the RTL with one deliberate fault,
to show that it can fail. The table lists the faults and what found them.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Found by
   * - release beats of ``mzd_sched_retire`` one too many
     - ``sched/bmc_e1`` (``a_release_beats``, step 14) and ``unit:sched``
       (``a_release_in_order``)
   * - drain TLAST one beat early inside a record
     - ``llr/bmc`` (``a_out_last``, step 6)
   * - ingress stores a beat without a credit
     - ``ingress/prove`` (``a_store_has_credit``, step 3)
   * - the credit port adds a message held over its cell's clear (stale flag
       ignored)
     - ``ingress/prove`` (``a_disabled_empty``, step 6). With the lemmas
       turned into covers, a bounded run fails ``a_sender_in_ring`` at step 7,
       because the cell stores a beat in its init cycle on the stale credit.
   * - the pending total of a cell is kept when the credit port takes it
     - ``ingress/prove`` (``a_balance``, step 8). With the lemmas turned into
       covers, a bounded run fails ``a_credit_in_ring`` and
       ``a_sender_in_ring`` at step 10.
   * - ``init_pending_o`` of the ingress tied low, so a flush can complete
       while the cell's init message waits on the credit port
     - ``ingress/prove`` and ``ingress/sender`` (``a_stale_freed``, step 5)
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
   * - ``store_o`` and ``format_fault`` of ``u_dut.g_cell[c].u_cell``
     - ingress harness
   * - ``overrun``, ``used_q``, ``credit_q``, ``pend_beats_q``, ``pend_init_q``,
       ``write_ptr_q``, ``write_addr_q``, ``release_ptr_q``, ``state_q``,
       ``remain_q``, ``vec_left_q``, ``vec_beats_q`` and ``hdr_pending_q`` of
       ``g_cell[c].u_cell`` in the ingress
     - ingress harness and checker
   * - ``vec_count_q`` of ``g_cell[c].u_cell`` in the ingress
     - ingress checker
   * - ``msg_valid_q``, ``msg_stale_q``, ``msg_cell_q``, ``msg_beats_q`` and
       ``msg_init_q`` of ``u_credit`` in the ingress
     - ingress harness and checker
   * - ``beat_hit``, ``in_valid_q``, ``in_last_q`` and ``dest_legal`` of
       ``u_dut``
     - ingress harness
   * - ``wr_valid_i`` and ``wr_addr_i`` of ``u_dut.u_banks``
     - ingress harness
   * - ``push``, ``pop`` and ``count_q`` of ``mzd_fifo``
     - FIFO checker
   * - ``beat_hit``, ``store``, ``hdr_take``, ``wr_valid_q`` and ``wr_addr_q``
       of ``mzd_ingress``
     - ingress checker
