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

The scheduler is also proved in parts. ``mzd_sched_retire``,
``mzd_sched_stream`` and ``mzd_sched_slots`` each have a harness of their own
(``dv/formal/sched_<part>/``) that drives the part's ports freely under the
assumptions its neighbours guarantee, and ``dv/formal/sched_links/`` proves
on the whole of ``mzd_sched`` the guarantees that the parts assume of the
dispatch logic. These proofs are unbounded. They use k-induction, and each
harness carries the invariants that make its properties inductive, written
as further assertions that are proved along with them (section 3.1).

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

The scheduler parts have checkers of their own, which the sched unit test
compiles as well. Besides the proved properties, each of them asserts the
assumptions of its part, so the unit test also checks what the neighbours
guarantee. The links proved on ``mzd_sched`` are asserted in
``mzd_sched_sva.sv``. The part checkers are listed below.

====================================================  ======================
Checker                                               Bound into
====================================================  ======================
``dv/formal/sched_retire/mzd_sched_retire_sva.sv``    ``mzd_sched_retire``
``dv/formal/sched_stream/mzd_sched_stream_sva.sv``    ``mzd_sched_stream``
``dv/formal/sched_slots/mzd_sched_slots_sva.sv``      ``mzd_sched_slots``
====================================================  ======================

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
sched    retire part: a dispatch has room in its cell's job FIFO and its
         engine's references and never names a cell that restarts, a cell
         restarts only with an empty job FIFO, engines end reads in order and
         a job only after its read
sched    stream part: a new tile enters a slot only when no stream of the
         slot is due, prep writes a slot only from then until the slot's next
         stream is queued, a stream is queued only with room and only for a
         slot whose tile is written
sched    slots part: prep takes free slots and finishes reserved ones, a
         dispatch takes the ready current tile of an ACTIVE cell, a stream
         ends only for a job dispatched from its slot, a cell restarts out of
         DISABLED or FLUSHING with no reservation and no stream due
sched    links: cell numbers from prep and the drain below the cell count,
         tiles of at most 256 vectors, an engine ends a job only after taking
         its context stream, and the last word of a stream reaches its engine
         only after the stream was read in full
ingress  cell states follow section 2.1 of the scheduling document, rings are
         6 to 12 beats, disjoint and fixed, a release frees stored beats of
         an enabled cell only, header and engine reads are idle
llr      rings of 3 to 8 beats at beats 0 and 8, a record is committed only
         when it fits, a flush only on an idle cell and never with a commit
         of that cell
=======  ======================================================================

2.1 Scheduler Parts
-------------------

An assumption of a scheduler part that another part or the dispatch logic
must guarantee is proved there. The table below names the proof of each.
The parts assume each other's guarantees, in a circle from the stream part
through the slots part and the links back to the stream part. That
composition is argued here and was not checked by a tool.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption of a part
     - Guaranteed by
   * - retire: room for a dispatch, no dispatch to a restarting cell
     - ``a_dispatch_room`` (``sched_links/prove``)
   * - retire: a restart only with an empty job FIFO
     - ``a_reset_jobs_empty`` (``sched_links/prove``)
   * - retire: engines end reads and jobs in order
     - the engines (the assumption on engines above)
   * - stream: no new tile in a slot with a stream due, writes only until
       the slot's next stream
     - ``a_fill_slot``, ``a_fill_idle`` and ``a_fill_not_waiting``
       (``sched_slots/prove``): prep writes only its reserved slot, which
       holds no tile with jobs left to dispatch and no dispatched job whose
       stream has not ended, and a tile's jobs are dispatched only once it is
       finished, when its slot is no longer reserved. Every stream due
       belongs to a dispatched job, because ``a_accept_dispatched``
       (``sched_links/prove``) queues exactly one stream for each dispatch,
       with the dispatched slot.
   * - stream: a stream queued only with room
     - ``a_accept_dispatched`` (``sched_links/prove``)
   * - stream: a stream only for a slot whose tile is written
     - ``a_cur_finished`` and ``a_cur_slot`` (``sched_slots/prove``): a
       dispatch takes a finished tile n from slot n mod 4, which
       ``a_accept_dispatched`` carries to the stream, and prep writes a tile
       before it finishes it
   * - slots: a dispatch only from the ready tile of an ACTIVE cell
     - ``a_dispatch_room`` (``sched_links/prove``)
   * - slots: a stream ends only for a job dispatched from its slot
     - ``a_stream_end_due`` and ``a_stream_end_own``
       (``sched_stream/prove``) with ``a_accept_dispatched``
       (``sched_links/prove``)
   * - slots: a restart out of DISABLED or FLUSHING with no reservation
     - the cell state machine of ``mzd_sched``, which restarts a cell on an
       enable of a DISABLED cell or on a completed flush, and waits for
       ``prep_busy_i`` to fall
   * - slots: a restart with no stream due
     - ``a_reset_no_stream`` (``sched_links/prove``)
   * - links: the last word of a stream reaches its engine only after the
       stream was read in full
     - ``a_done_after_end`` (``sched_stream/prove``)
   * - links: an engine ends a job only after taking its context stream
     - the engines (the assumption on engines above)

3. Properties
=============

3.1 Table
---------

The table lists each property, the size at which it is proved, the method and
the depth. A bounded check (bmc) covers every run of the stated number of
cycles from reset. The unbounded FIFO proofs use property-directed reachability
(abc pdr). The scheduler part proofs use k-induction in smtbmc with the
bitwuzla solver and an induction length of one cycle, so every property holds
in every reachable state. The invariants that make them inductive are
assertions of the same harness and are proved with them. With yices, the
induction step of the retire harness had not finished after two minutes.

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
   * - Per cell, release and commit in dispatch order, each job once, with the
       beat counts of its own dispatch, a release only after the job's read,
       a commit only after its release and records, none without a
       dispatched job, and an empty job FIFO only when every dispatched job
       is committed
     - mzd_sched_retire
     - 2 cells, 2 engines
     - k-induction (smtbmc)
     - unbounded
   * - Context words reach each engine in word order, each word carrying the
       cell, slot, tile and word position of the engine's own stream, every
       bit of it as written for that tile while the stream is still read, and
       a stream ends on the read of its own last word, before that word
       reaches the engine, and only for a queued stream
     - mzd_sched_stream
     - 2 cells, 2 engines
     - k-induction (smtbmc)
     - unbounded
   * - Prep fills tile n of a cell into slot n mod 4, never into a slot with a
       dispatched job whose stream has not ended or a tile with jobs left,
       and dispatch sees the oldest finished tile, with its own tag, in slot
       n mod 4
     - mzd_sched_slots
     - 2 cells
     - k-induction (smtbmc)
     - unbounded
   * - A dispatch takes the ready current tile of an ACTIVE cell into room in
       its job FIFO, references and stream queue, queues exactly one stream,
       for its own engine, cell and slot, as the job with that tile's tag is
       accepted, each job starts at the vector after the previous job of its
       tile and stays inside the tile, the tile's last job is the one that
       reaches its end, and a cell restarts only with an empty job FIFO and
       no context stream of its jobs due
     - mzd_sched (links)
     - 2 cells, 2 engines
     - k-induction (smtbmc)
     - unbounded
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
       none repeated or skipped, a flush never inside a record, the freed
       beats match the record sent
     - mzd_llr (drain)
     - 2 cells
     - bmc (smtbmc)
     - 10

The depths were chosen as the deepest that finish in about two minutes each.
At 17 cycles the whole-unit scheduler proof reaches a second job of one tile
and the release of a tracked job (section 3.2), but the first context word
reaches an engine only at step 18 and no job is committed, because a context
stream is 25 words long. The commit, context-data and slot properties are
proved without a bound by the scheduler part proofs, whose covers reach
commits, whole context streams and a slot written again after its jobs
(section 3.2). A context stream of 25 words reaches the engine in about 40
cycles, because the word buffer of an engine takes a new read only while it
holds fewer than two words, counting the one on its way from the RAM. The
progress property (a backlogged eligible cell receives a job within a bound)
is not proved, because the scheduler proof does not reach the length of one
DWRR turn of another cell. Unbounded proofs with abc pdr were run on the
scheduler, ingress and drain harnesses and had not closed after 10 to 20
minutes each, so they are not part of the target. abc pdr on the retire,
stream and slots harnesses without their invariants had not closed after one
to five minutes either.

The stream harness writes the cell, slot, tile and word position of each
context word into its low 12 bits, and the proof compares them for every word.
It compares the whole word while the word's stream is still being read. The
last words of a stream can wait in the engine's word buffer after the slot
has received a new tile, and for those only the low 12 bits are compared.
The stream checker compares all 256 bits of every word.

3.2 Covers
----------

Each bounded task has a cover task that shows its scenario is reachable, and
so has each scheduler part proof. An unreached cover fails ``make formal``.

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
   * - sched_retire
     - the tracked job committed (step 5), the tracked job committed from
       engine 1 after an earlier commit of its cell (step 7), the tracked job
       committed after eight commits of its cell, so its job FIFO has wrapped
       (step 21)
     - 24
   * - sched_stream
     - engine 1 takes the last word of a stream of the tracked slot (step 42),
       then engine 0 takes the tracked word of that slot after the slot
       received a new tile once the first stream had ended (step 46). The
       task fixes the inputs to one such schedule, because without it the
       solver needed minutes for each step past step 26.
     - 56
   * - sched_slots
     - tile 4 of a cell finished into slot 0 after a stream of that slot ended
       (step 7), a job of tile 5 dispatched from a slot used before (step 9)
     - 24
   * - sched_links
     - a stream queued on engine 1 for a slot other than slot 0, and a
       second job of one tile accepted (both at step 13)
     - 16
   * - ingress
     - the smallest ring full, a store for one cell next to an overrun of the
       other, a store on the last credit
     - 16
   * - llr
     - three 3-beat records of one cell, a record after a flush, records of
       both cells in turn
     - 12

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
``llr/bmc``                 PASS        75
``llr/cover``               PASS        17
``sched/bmc_e1``            PASS        17
``sched/bmc_reenable``      PASS        53
``sched/cover_e1``          PASS        30
``sched_retire/prove``      PASS        41
``sched_retire/cover``      PASS        8
``sched_stream/prove``      PASS        11
``sched_stream/cover``      PASS        49
``sched_slots/prove``       PASS        2
``sched_slots/cover``       PASS        2
``sched_links/prove``       PASS        26
``sched_links/cover``       PASS        8
==========================  ==========  ========

The rows of the scheduler part tasks come from a later run of ``make formal``
with ``MZD_JOBS=2`` and all 17 tasks, which took 203 s in total while the
machine carried a load average of about 12.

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
     - ``ingress/bmc`` (``a_store_has_credit``, step 3)
   * - FIFO read pointer without wrap at depth 3
     - ``fifo/prove_d3`` (abc pdr found the failure at frame 8, then sby
       stopped with ERROR while it converted the trace)
   * - ``mzd_sched_retire`` releases the head job of a cell before its read
       is done
     - ``sched_retire/prove`` (induction step fails), the same harness as a
       bounded check (``a_release_in_order``, step 3), and ``unit:sched``
       (``a_release_in_order`` of the retire checker)
   * - ``mzd_sched_stream`` reads the context RAM with the word counter of
       engine 0 for both engines
     - ``sched_stream/prove`` (induction step fails), the same harness as a
       bounded check (``a_word_data_whole`` of engine 1, step 6), and
       ``unit:sched`` (``a_word_data`` of the stream checker)
   * - ``mzd_sched_slots`` frees a slot after its last job is dispatched
       without waiting for the job's stream to end
     - ``sched_slots/prove`` (induction step fails), the same harness as a
       bounded check (``a_fill_idle``, step 6), and ``unit:sched`` (the RTL
       assertion ``a_stream_own_cell`` stops the test first)
   * - ``mzd_sched_dwrr`` names the cell's current slot at the job handshake
       in place of the slot loaded for the job
     - ``sched_links/prove`` (``a_accept_dispatched`` in the induction step),
       the same harness as a bounded check (``a_accept_dispatched``, step 8),
       and ``unit:sched`` (``a_accept_dispatched`` of the sched checker)

The bounded checks of the scheduler part faults ran each harness without its
invariants in smtbmc with yices, 16 cycles deep (12 for the stream), so that
the first failure names a property rather than an invariant.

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
   * - ``head_q``, ``tail_q``, ``count_q``, ``unreleased_q``, ``read_done_q``,
       ``rec_done_q``, ``released_q``, ``release_beats_q`` and ``rec_beats_q``
       of ``mzd_sched_retire``, and ``storage_q``, ``read_ptr_q``,
       ``write_ptr_q`` and ``count_q`` of its ``g_engine[e].u_read_ref`` and
       ``g_engine[e].u_rec_ref``
     - sched_retire harness
   * - ``read_pick``, ``ram_valid_q``, ``ram_engine_q``, ``ram_word_q`` and
       ``word_q`` of ``mzd_sched_stream``, ``storage_q``, ``read_ptr_q``,
       ``write_ptr_q`` and ``count_q`` of its ``g_engine[e].u_queue`` and
       ``g_engine[e].u_words``, and ``tracked_addr_q``, ``tracked_data_q``,
       ``rdata_q`` and ``free_word`` of the RAM model
     - sched_stream harness (``read_pick`` also the stream checker)
   * - ``state_q``, ``streams_q``, ``last_q``, ``meta_q``, ``take_ptr_q``,
       ``fill_ptr_q`` and ``cur_ptr_q`` of ``mzd_sched_slots``
     - sched_slots harness
   * - ``dispatch_valid``, ``dispatch_cell``, ``dispatch_engine``,
       ``dispatch_last``, ``accept_valid``, ``accept_engine``,
       ``accept_cell``, ``accept_slot``, ``cell_reset``, ``jobs_empty``,
       ``jobs_full``, ``cur_ready``, ``cur_slot``, ``cur_meta``, ``ref_space``
       and ``queue_space`` of ``mzd_sched``, and ``u_slots.streams_q``
     - sched_links harness, sched checker
   * - ``stream_end_valid`` of ``mzd_sched``; ``turn_state_q``,
       ``turn_cell_q``, ``load_slot_q``, ``load_ready_q``, ``load_meta_q``,
       ``load_index_q``, ``size_q``, ``last_q``, ``next_index_q``, ``job_q``,
       ``job_pend_q``, ``rd_pend_q`` and ``issue_engine_q`` of ``u_dwrr``;
       ``head_q``, ``tail_q``, ``count_q`` and ``rec_done_q`` of
       ``u_retire`` and ``storage_q``, ``read_ptr_q``, ``write_ptr_q`` and
       ``count_q`` of its ``g_engine[e].u_rec_ref``; ``read_pick`` of
       ``u_stream`` and ``storage_q``, ``read_ptr_q``, ``write_ptr_q`` and
       ``count_q`` of its ``g_engine[e].u_queue``; ``state_q`` and ``meta_q``
       of ``u_slots``
     - sched_links harness
