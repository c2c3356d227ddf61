.. =============================================================================
.. verification.rst : formal proofs, bound checkers and LDPC cover points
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
models the unit's neighbours (prep, the engines, the drain, the sender) from
the ports, and tracks one job or record chosen freely during the run, so a property over every job needs only a few counters. Values that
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

The five scheduler harnesses (``sched``, ``sched_retire``, ``sched_stream``,
``sched_slots`` and ``sched_links``) take the neighbour models they have in
common from ``dv/formal/common/``. The reset assumption is made in
``formal_live.sv``, which the ingress harness reads as well. Every other
assumption, property, cover and invariant stays in its harness, as does a
model that only one harness needs. The shared modules are listed below.

=============================  ==========================================  =====================
Module                         Model                                       Harnesses
=============================  ==========================================  =====================
``formal_live.sv``             reset in the first cycle only, then live    all five, ingress
``formal_engine_model.sv``     reads, jobs and context streams open per    sched, retire, links
                               engine, until the engine ends them
``formal_prep_model.sv``       slots reserved by prep and tiles finished   sched, slots
                               per cell
``formal_stream_queue.sv``     context streams due per engine and the      sched, stream
                               word expected next
``formal_tracked_job.sv``      the tracked job of one cell and the jobs    sched, retire
                               of its cell and engine ahead of it
=============================  ==========================================  =====================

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
``dv/formal/llr/mzd_llr_drain_sva.sv``       ``mzd_llr_drain``
``dv/formal/progress/mzd_progress_sva.sv``   ``mzd_sched``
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
         reports a tile's count after its take and before the next take of
         the cell, and writes the tracked word before it finishes the tile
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
ingress  cell states follow section 2.1 of the scheduling document, a flush
         completes only while ``init_pending_o`` of the cell is low, rings are
         6 to 12 beats, disjoint and fixed, a release frees stored beats of
         an enabled cell only, header and engine reads are idle
llr      rings of 3 to 8 beats at beats 0 and 8, fixed, a job of one or two
         records is committed only when it fits, a flush only on an idle
         cell and no commit of that cell in the flush cycle or the next,
         ``DCREDIT`` loaded only between a reset or flush and the cell's next
         commit, no credit message that would saturate the sink's count
dwrr     weights of 1 to 4 and output rings of 3 to 1,024 beats stay fixed,
         a cell is reset only while it is not ACTIVE, the vector count of an
         ACTIVE cell grows by at most one a cycle and at most 1,024 vectors
         are present, the current tile's count is above the cell's next
         vector index, prep takes and finishes the tile of a waiting turn
         within the bounds of section 3.3, the drain frees only reserved
         output beats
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
(abc pdr). The unbounded ingress proof uses k-induction with the lemmas of
section 3.4. The scheduler part proofs use k-induction in smtbmc with the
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
   * - Commits in dispatch order over all cells: a job is committed exactly
       when no job dispatched before it, of any cell, is left uncommitted
     - mzd_sched_retire
     - 2 cells, 2 engines
     - k-induction (smtbmc)
     - unbounded
   * - Context words reach each engine in word order, each word carrying the
       cell, slot, tile and word position of the engine's own stream, all
       256 bits of it as written for that tile, also when the word waits in
       the engine's buffer after the slot has received a new tile, and a
       stream ends on the read of its own last word, before that word
       reaches the engine, and only for a queued stream
     - mzd_sched_stream
     - 2 cells, 2 engines
     - k-induction (smtbmc)
     - unbounded
   * - Prep fills tile n of a cell into slot n mod 4, never into a slot with a
       dispatched job whose stream has not ended or a tile with jobs left,
       dispatch sees the oldest finished tile, with its own tag, in slot
       n mod 4, and the ready count is the number of finished tiles with jobs
       left, the current tile is ready exactly when that count is not zero,
       and the ready vectors cover the current tile. The reserved count is the
       number of tiles in prep, the reserved vectors are the sum of the counts
       prep reported for them, and a count is pending exactly when one of them
       has none yet (``a_reserved_count``)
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
   * - The ingress lemmas of section 3.4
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
   * - A selected record lies in its cell's head entry, and that entry is
       older than the head entry of every other cell that is eligible or
       waits for its head length, under the merge rule of the datapath
       document (section 7.6). An eligible head older than all others is
       selected as soon as no record is under way and the queue has room.
       The harness counts the age of an entry in commits up to 7, and two
       ages of 7 leave the order open.
     - mzd_llr (drain)
     - 2 cells, rings of 3 to 8 beats
     - k-induction (smtbmc, bitwuzla)
     - unbounded
   * - A cell that stays eligible receives a job within B counted cycles,
       where every cycle is counted except those in which an engine holds
       the selected job or a job or read handshake, and those of jobs of
       other cells ahead of the round (section 3.3)
     - mzd_sched_dwrr
     - 2 and 3 cells, 1 and 2 engines, weights 1 to 4
     - k-induction (smtbmc bitwuzla)
     - unbounded (induction length 2)
   * - A check that finds the context of its job still in prep keeps the
       deficit, which stays at most 32 x weight + 31, and the turn waits for
       the tile unless a job ahead of the round is due, which cuts the turn.
       A cell has at most one such job per idle spell, after StartWait
       backlogged cycles without a turn (section 3.3)
     - mzd_sched_dwrr
     - 2 and 3 cells, 1 and 2 engines, weights 1 to 4
     - k-induction (smtbmc bitwuzla)
     - unbounded (induction length 2)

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
is beyond the scheduler proof, which does not reach the length of one DWRR
turn of another cell, so it is proved on ``mzd_sched_dwrr`` alone by
k-induction (section 3.3). An unbounded proof with abc pdr was run on the
whole-unit scheduler harness and had not closed after 10 to 20 minutes, so it
is not part of the target. abc pdr on the retire, stream and
slots harnesses without their invariants had not closed after one to five
minutes either.

The stream harness writes the cell, slot, tile and word position of each
context word into its low 12 bits, and the proof compares them for every word.
It also compares all 256 bits of every word at the tracked address with the
data written for the word's tile. The last words of a stream can wait in the
engine's word buffer after the slot has received a new tile and the tracked
address has been written again. The harness therefore copies the tracked
word of the RAM model, per engine, in the cycle in which the engine's stream
ends, and compares a word of an ended stream with that copy. No write can
reach the slot in that cycle, because the slot takes a new tile only once
the stream has ended. No abstraction of the word is needed, and the
induction still closes at a length of one cycle. The stream checker compares
all 256 bits of every word with a copy of the slot taken when the stream is
queued.

The drain proof is a one-step induction on the bitwuzla solver, which must
therefore be installed beside yices. With yices or boolector the same
induction step had not finished after 200 to 300 s. It closes because the
harness asserts, besides the properties, the lemmas in the table below, which
tie the drain's registers to the harness's model of the rings. Each lemma is
proved with the rest and is assumed only in the step before the one checked.
The lemmas of one cell are replaced by ``a_lemma_flush`` in the cycle in which
the drain applies a flush of that cell. The harness lets the scheduler pulse
a flush while the drain is busy if it was idle in the cycle before, which is
the scheduler's own timing, and ``a_lemma_fresh`` states what can be under
way in such a cycle. The lemmas name harness state, so they
have no counterpart in the bound checker. The properties do, as
``a_record_order``, ``a_record_whole``, ``a_record_credit``, ``a_free_record``
and ``a_flush_between_records`` of ``mzd_llr_sva.sv``, and as
``a_sel_head_job``, ``a_sel_oldest`` and ``a_sel_when_oldest`` of
``mzd_llr_drain_sva.sv``, which numbers the commits without a limit, so its
order is exact. The proof shows that no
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
   * - ``a_lemma_fresh``
     - In the cycle after the drain was idle for the cell, the cell has no
       beat queued and no beats to free, and only a record selected in that
       cycle can be under way, with its first beat in the stream stage.
   * - ``a_lemma_flush``
     - In the cycle in which the drain applies the flush, ``a_lemma_fresh``
       holds for the cell, only the record started in the pulse cycle can be
       under way, and the harness holds the cell's ring as empty.
   * - ``a_lemma_entries``
     - The drain's committed beats and head entry equal the harness's, the
       head entry is empty only when the cell has no committed beats.
   * - ``a_lemma_head_end``
     - When the cell holds beats beyond its head entry, the beat that follows
       the head entry starts a record.
   * - ``a_lemma_ages`` (all cells)
     - Two open entries whose ages are not both 7 differ in age, and the
       drain's order bit of the pair names the one with the greater age.
   * - ``a_lemma_queue``, ``a_lemma_cells``, ``a_lemma_current`` (all cells)
     - FIFO pointers agree with its count, every stored cell number is below
       two, and the current record's registers agree with its ring and with
       the stream stage.

3.2 Covers
----------

Each bounded task has a cover task that shows its scenario is reachable, and
so has each scheduler part proof. An unreached cover fails ``make formal``.
The two stream cover tasks run yices with ``--stbv``, which took 12 s in
place of 58 s for ``sched_stream/cover`` in one run on a loaded machine.
The llr cover tasks fix both rings at 3 beats and leave out urgent writers
and ``DCREDIT`` loads, and ``cover_wrap`` also holds TREADY high and issues no
flush. This keeps the search short, and a scenario reached under these
limits is reachable under the assumptions of section 2 as well. The covers of
each unit are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 70 18

   * - Unit
     - Scenario
     - Depth (cycles)
   * - sched
     - the tracked job released (step 15), a second job of one tile (step 17),
       four context words streamed (step 19)
     - 20
   * - sched_retire
     - the tracked job committed (step 5), the tracked job committed after a
       later job of the other cell waited for it with its records done and
       its input released (step 6), the tracked job committed from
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
   * - sched_stream (``cover_ended``)
     - engine 1 takes the last word of a stream of the tracked slot after the
       slot has received a new tile and that word has been written again
       with other data (step 44), under a schedule fixed in the same way
     - 46
   * - sched_slots
     - a count reported for a newer tile while an older one in prep has its
       count (step 4), tile 4 of a cell finished into slot 0 after a stream
       of that slot ended (step 11), a job of tile 5 dispatched from a slot
       used before (step 14)
     - 24
   * - sched_links
     - a stream queued on engine 1 for a slot other than slot 0, and a
       second job of one tile accepted (both at step 15)
     - 16
   * - ingress
     - for each cell: the ring full (step 11), the ring wrapped once and a
       beat stored at its offset 0 (step 11), a packet of two or more beats
       dropped whole while the cell is disabled and while it is FAULTED or
       FLUSHING (step 4), an overrun whose later beats are refused by the
       stopped parser (step 4), a bad header whose later beats are refused
       by the stopped parser (step 6), TLAST early and TLAST missing (step
       6). Also a packet to a TDEST of 2 or more dropped (step 4), an
       overrun (step 5) and a format fault (step 6) of one cell next to a
       store of the other, and a store on the last credit (step 11)
     - 16
   * - llr (``cover``)
     - a record stalled by TREADY between its beats and then finished (step
       7), three records alternating between the cells (step 8), a flush with
       committed records unsent, then a record of the new epoch (step 8), a
       record started in the pulse cycle cancelled, then a record of the new
       epoch (step 9), a record selected in the cycle before the pulse
       cancelled, then a record of the new epoch, a flush after a record was
       sent, then two records (step 13), the cell with the older head selected
       twice running while the other cell is eligible (step 5), an eligible
       cell held back while an older head waits for its length (step 6)
     - 24
   * - llr (``cover_wrap``)
     - in each cell, a record that crosses the end of its ring sent whole
       (step 12)
     - 24
   * - progress
     - cell 0 of three waits 40 counted cycles while both other cells receive
       jobs, then its job is accepted (step 45, one engine). Cell 0 waits
       20 counted cycles while another cell issues a job after its turn
       waited for a tile that prep had not taken (step 24). A job
       ahead of the round is issued (step 11), a job ahead of the round
       cuts a turn that waits for prep (step 6), the cut turn resumes
       and issues a job (step 12), and cell 0 is served after waiting
       10 counted cycles through a job ahead of the round of another cell
       (step 14).
     - 50

3.3 Progress
------------

The progress harness (``dv/formal/progress/progress_formal.sv``) drives
``mzd_sched_dwrr`` alone with two or three cells and one or two engines, and
sets StartWait to 4 cycles so that the proofs and covers reach jobs ahead of
the round. Cell states, tile meta, job FIFO room and state, every engine
handshake and the vectors of the ready and reserved tiles are free within the
assumptions of section 2. A cell is eligible in a cycle when all of the
following hold:

* it is ACTIVE, its current tile is ready and its job FIFO has room,
* at least 32 of its vectors are present and not issued (``vec_count_i``
  minus the vectors dispatched), so it is backlogged,
* the free part of its output ring holds a whole job, taken as the smaller
  of the ring size and 96 beats.

The slot counts follow a prep model. Tiles in prep and the count still owed
come from its takes, counts and finishes, and the current tile is ready while
finished tiles are left. The model finishes the oldest tile of a cell within
6 cycles (PrepLatency) of its take or of the finish of the tile before it.
The harness also assumes that prep takes a tile of a cell within 3 cycles
(TakeLatency) while the cell has neither a ready tile nor a tile in prep, has
input and deficit left, and either has its ordinary or resumed turn in
progress or had its last turn cut by a job ahead of the round. ``mzd_prep``
takes such a tile when that cell is the only one that asks for vectors, or
the first in its visit order, but later than the model does. A waiting turn
therefore finds its tile ready within 9 cycles (ReadyMax). The vectors that
``mzd_sched_dwrr`` asks of prep (``prep_want_o``) are not read by the model,
and the harness leaves them unconnected.

A cycle is held when an engine holds the issue, that is when the turn's
selected job finds no engine with ``job_ready_i`` and a free job slot, when
the idle state finds no such engine, or when a job or read handshake is
pending. For each cell c, the cycles of jobs of other cells ahead of the
round are not counted either: the idle cycle that chooses such a job, its
turn, a check whose wait for prep it cuts, and the restart of the cut turn up
to its next check. Every other cycle is counted, including the cycles of a
turn that waits for prep. Each cell has a wait counter that counts these
cycles while the cell stays eligible, and that clears when a job of the cell
is accepted or the cell is no longer eligible. The property is that the
counter of cell c never exceeds

  B = 64 x (5 + PrepWait) x (sum over the other cells j of (w_j + 1)) + 11

with PrepWait = 9, the three-cycle loops of load, size and check that a wait
of 9 cycles can take. A job takes five counted cycles and at most one wait,
and every vector can be a job of its own. While c waits, a cell j can finish
the turn it is in, or resume a turn that a job ahead of the round cut, and
then take its next turn if the round reaches it before c, each of at most
32 w_j + 31 vectors, so j costs at most 2 x (5 + PrepWait) x (32 w_j + 32)
counted cycles. The eleven cycles are those of c itself: a turn of its own
that does not issue, or that waits once for prep, and its own issue.

The jobs ahead of the round are left out because they have no bound in
counted cycles. Such a job comes before the round, and a cell that goes idle
and starts again has one after every StartWait cycles of backlog. While the
engines hold the issue, StartWait cycles pass without a counted cycle, so
other cells can repeat such jobs and the turns they cut as often as they go
idle. The harness proves instead that a cell has at most one job ahead of the
round per idle spell, only after StartWait backlogged cycles without a turn
(``a_early_once`` and ``a_early_waited``), and that it is a single job
(``a_early_spent``). It also proves the rule of the waits: a check that finds
the context not ready, with input present, keeps the deficit
(``a_prep_keeps_deficit``), and a turn with deficit left goes back to its
load (``a_prep_waits``) unless a job ahead of the round is due, which ends the
turn and marks it cut (``a_prep_cut``).

If the engines never hold the issue for more than N - 1 cycles in a row and
no job ahead of the round of another cell comes in the wait, a cell waits at
most N x (B + 1) cycles. A cell whose own context is in prep is not eligible,
so the wait for its own first tile is outside the property. The table lists
B for equal weights.

=========  ================  ================
Cells      All weights 1     All weights 4
=========  ================  ================
2          1,803 cycles      4,491 cycles
3          3,595 cycles      8,971 cycles
8          4,491 cycles      11,211 cycles
=========  ================  ================

The figures for two cells are proved within the time limit of
``run_formal.sh``. The three-cell proofs do not finish within it (section 4),
and without it ``progress/prove_c3`` and ``progress/prove_c3_e2`` were proved
by k-induction of length 2 in 3,931 s and 4,551 s, run side by side. The
row for eight cells is the bound that the checker applies in ``unit:sched``,
where the property is checked in simulation only. The unit's prep model has
no latency bound, so the checker counts the loads of a turn after a wait for
prep as held, with the bound 320 x (sum of w_j + 1) + 11, which is B with
PrepWait = 0. It leaves out the same cycles of jobs ahead of the round. The
bound is for one-vector jobs, which tiles of one vector or output rings of
three beats produce. It has not been shown to be reached.

The proof is a k-induction of length 2. It proves, along with the
properties, invariants that the harness asserts: for each eligible cell the
wait counter plus a remaining count stays within B, where the remaining count
gives each other cell a budget for the rest of its turn or the deficit of a
cut turn, with the loops until prep's tile is ready, and for the grant of its
next turn if the round reaches it first; the harness's counts of dispatched
vectors and reserved output beats equal those of ``mzd_sched_dwrr``; every
deficit is at most 32 w + 31; the round arbiter's mask follows the round
pointer, which jobs ahead of the round and resumed turns do not move; and the
prep model, the take age, the loaded state and the backlog age of jobs ahead
of the round agree with the DUT. Without the take assumption, or with half
the bound, ``progress/prove_c2`` fails its induction step.

Weights are fixed for a run, so a weight change during a wait is not covered.
More than two engines, cells with fewer than 32 vectors present (short jobs
of a stalled cell) and the rest of ``mzd_sched`` (prep, slots, retirement,
context streams) are outside the proof, and ``sched_slots/prove`` states what
the slots part guarantees about the counts.

3.4 Ingress Lemmas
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
the task is listed in ``dv/known_failures.txt``. A task whose options say
``expect fail`` passes only on FAIL. A cover task passes only when every cover
is reached. Each result is printed with the task's mode and, for a bounded
check, its depth.

The table gives the ``make formal`` stage of the last whole ``.ci/run`` on
the RTL of this release, on six cores. Of the 25 tasks of the detector, 23 passed and
the two three-cell progress proofs reached the limit of 900 s of
``run_formal.sh`` undecided, so they fail. They are listed in
``dv/known_failures.txt``. Times are in wall-clock seconds.

============================  ==========  ========
Task                          Result      Time (s)
============================  ==========  ========
``fifo/prove_d3``             PASS        1
``fifo/prove_d4``             PASS        2
``ingress/prove``             PASS        17
``ingress/cover``             PASS        7
``ingress/sender``            PASS        15
``llr/prove``                 PASS        42
``llr/cover``                 PASS        48
``llr/cover_wrap``            PASS        61
``sched/bmc_e1``              PASS        15
``sched/bmc_reenable``        PASS        47
``sched/cover_e1``            PASS        28
``sched_retire/prove``        PASS        41
``sched_retire/cover``        PASS        10
``sched_stream/prove``        PASS        10
``sched_stream/cover``        PASS        9
``sched_stream/cover_ended``  PASS        6
``sched_slots/prove``         PASS        2
``sched_slots/cover``         PASS        1
``sched_links/prove``         PASS        16
``sched_links/cover``         PASS        8
``progress/prove_c2``         PASS        21
``progress/prove_c3``         time-out    900
``progress/prove_c2_e2``      PASS        19
``progress/prove_c3_e2``      time-out    900
``progress/cover_c3``         PASS        139
============================  ==========  ========

The three-cell proofs hold the same properties as the two-cell ones, and
``progress/cover_c3`` reaches every cover at three cells. Without the time
limit both were proved on this RTL (section 3.3).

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

At the top level, ``top:flush_credit_hold`` holds credit ready low across two
flushes of cell 1 while cell 0 keeps its traffic. The first flush comes in the
middle of a tile, long after the cell's init message was taken, and completes
while ready is still low. Cell 1 is then enabled with a ring of 200 beats and
flushed again, and ``STATE`` is read as FLUSHING for 3,000 cycles. Once ready
rises, the init message of 200 beats is taken and the cell reads DISABLED. After
the next enable, the init message carries the new ring of 120 beats, a tile of
128 vectors matches the model, the sender's credit count never exceeds the
ring and returns to it when the tile is done, and neither cell has a STATUS or
ERRORS bit set. On seed 1 ready rose at cycle 4,986, the init message was
taken at 4,987 and the next ``STATE`` read returned DISABLED at 4,996
(``make test-top-flush_credit_hold``). On a copy of the RTL in which the flush
no longer waits for the init message (the scheduler's flush hold driven by prep
alone), the test stops on the ingress assertion ``a_init_not_cancelled``.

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
   * - ``mzd_sched_dwrr`` clears the deficit of a turn whose check finds
       the context in prep
     - each ``progress/prove_*`` task (``a_prep_keeps_deficit`` in the
       induction step), ``progress/prove_c2`` as a bounded check of 14
       cycles (``a_prep_keeps_deficit``, step 7), and ``unit:sched`` (the
       RTL assertion ``a_prep_keeps_deficit`` stops ``sched_job_size``, and
       with that assertion removed from the copy, ``a_prep_keeps_deficit``
       of the progress checker stops it in the same cycle)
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
   * - ``mzd_sched_stream`` inverts bit 255 of the last word of every
       stream on its way into the word buffer
     - ``sched_stream/prove`` (induction step fails), and the same harness
       as a bounded check under the schedule of ``cover_ended``
       (``a_word_data_whole`` of engine 1, step 44). The harness that
       compared only the low 12 bits of such a word passed
       ``sched_stream/prove`` with this fault.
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
invariants in smtbmc with yices, 16 cycles deep (12 for the stream, and 46
for the fault of the last word, which needs a whole stream), so that the
first failure names a property rather than an invariant.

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
   * - ``turn_state_q`` (and the order of ``turn_state_e``), ``turn_cell_q``,
       ``turn_early_q``, ``deficit_q``, ``start_deficit``, ``cut_q``,
       ``fresh_q``, ``age_q``, ``present``, ``backlogged``, ``vec_count_q``,
       ``dispatched_q``, ``next_index_q``, ``out_used_q``, ``early_valid``,
       ``early_pick``, ``resume_valid``, ``resume_pick``, ``round_cell_q``,
       ``eligible``, ``job_pend_q``, ``rd_pend_q``, ``issue_engine_q``,
       ``size_q``, ``present_zero_q``, ``load_ready_q``, ``load_deficit_q``,
       ``load_present_q``, ``load_index_q``, ``load_meta_q``, ``load_cfg_q``,
       ``commit`` and ``u_turn_rr.mask_q`` of ``u_dut``
     - progress harness
   * - ``state_q``, ``cell_reset``, ``cur_ready``, ``jobs_full``,
       ``ref_space``, ``queue_space``, ``dispatch_valid``, ``dispatch_cell``
       and ``dispatch_rec`` of ``mzd_sched``, and ``turn_state_q`` (and the
       order of ``turn_state_e``), ``turn_cell_q``, ``turn_early_q``,
       ``deficit_q``, ``backlogged``, ``load_ready_q``, ``load_present_q``,
       ``prep_wait``, ``early_valid``, ``early_pick``, ``resume_valid`` and
       ``resume_pick`` of ``u_dwrr``
     - progress checker
   * - ``head_q``, ``tail_q``, ``count_q``, ``unreleased_q``, ``read_done_q``,
       ``rec_done_q``, ``released_q``, ``release_beats_q`` and ``rec_beats_q``
       of ``mzd_sched_retire``, and ``storage_q``, ``read_ptr_q``,
       ``write_ptr_q`` and ``count_q`` of its ``g_engine[e].u_read_ref``,
       ``g_engine[e].u_rec_ref`` and ``u_order``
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
   * - ``rd_off_q``, ``committed_q``, ``credit_q``, ``known_q``, ``len_q``,
       ``busy_q``, ``head_left_q``, ``head_slot_q``, ``older_q``,
       ``peek_valid_q``, ``peek_cell_q``, ``peek_beats``, the ``cur_*_q`` and
       ``st_*_q`` registers, ``sel_valid``, ``sel_cell``, ``sel_off``,
       ``sel_len``, ``eligible``, ``waiting``, ``space`` and ``refund`` of
       ``u_dut``, and ``storage_q``, ``read_ptr_q``, ``write_ptr_q`` and
       ``count_q`` of ``u_dut.u_out_fifo``
     - llr harness
   * - ``sel_valid``, ``sel_cell``, ``sel_len``, ``eligible``, ``waiting``,
       ``cur_active_q`` and ``space`` of ``mzd_llr_drain``
     - drain checker

6. LDPC Decoder
===============

6.1 Harnesses
-------------

The decoder is proved in four harnesses at ZMAX 4, each under
``dv/formal/ldpc_<unit>/``. The lane count sets only the width of the data
words, which the proofs leave free, and the edge table and the column count
are fixed by the package, so no harness reduces them. The harnesses are
listed below.

=================  ====================  ==========================================
Harness            Device                Replaced by a proof model
=================  ====================  ==========================================
``ldpc_banks``     ``mzd_ldpc_banks``    the APP and CH RAMs
``ldpc_core``      ``mzd_ldpc_core``     the sequencer, the lanes (``mzd_ldpc_cnu``),
                                         the record RAM and the Q word RAM
``ldpc_egress``    ``mzd_ldpc_egress``   none
``ldpc_progress``  ``mzd_ldpc_core``     the lanes, the record RAM and the Q word RAM
=================  ====================  ==========================================

The RAM models (``dv/formal/common/mzd_ram_sp.sv`` and
``mzd_ram_1r1w.sv``) keep the data of one freely chosen address and return a
free word for every other one. The lane model has no logic, so its Q words,
parity bits, APP words, change flags and records are free in every cycle. The
core's decisions to stop early, which read the parity and change flags, are
therefore free too. The APP words read by the core and every input of the
output unit are free. The decoder scripts turn undriven signals into free
inputs (``setundef -undriven -anyseq``) before ``prep``, because ``prep`` can
otherwise fold an undriven signal to a constant first. In a bounded check of
four cycles, an assumption on an undriven signal did not constrain the same signal
in a register when ``setundef`` ran after ``prep``.

The sequencer model (``dv/formal/ldpc_core/mzd_ldpc_seq.sv``) replaces the
edge table. It walks layers and iterations as ``mzd_ldpc_seq`` does and
offers one edge per cycle, held until the core takes it. Each layer has 3 to
19 edges on distinct columns chosen freely below 68, with free shifts below
Z, and a block has 4 to 46 layers and 1 to 31 iterations. With the define
``LDPC_FORMAL_SHORT_LAYERS`` every layer has 3 edges on columns 0 to 7 and a
block has 4 layers, so a run of 27 cycles reaches the write-back of the
second iteration. The progress harness keeps ``mzd_ldpc_seq`` and the edge
table and reads no signal inside them.

The core harness reads the internal signals below. The other harnesses read
only ports, apart from the output queue of the egress (``out_push``,
``out_room`` and ``count_q``, ``read_ptr_q`` and ``write_ptr_q`` of
``u_out``).

* ``seq_edge``, ``stop_q``, ``continue_q``, ``wb_pop``, ``meta_head``,
  ``meta_valid``, ``meta_ready``, ``rec_read``, ``store``, ``store_layer``
* ``s1_valid_q``, ``s2_valid_q``, ``s2_q``, ``w1_valid_q``, ``w1_q``,
  ``w2_valid_q``, ``w3_valid_q``
* ``pending_q``, ``reserved_q``, ``open_q``, ``final_q``, ``q_wr_ptr_q``,
  ``q_rd_ptr_q``
* ``alloc_q``, ``w1_slot_q``, ``wb_slot_q``, ``store_slot_q``,
  ``release_slot_q``, ``slot_held_q``, ``slot_dirty_q``, ``slot_done_q``

6.2 Assumptions
---------------

The assumptions are the guarantees of ``mzd_ldpc_decode`` and of the
descriptor checks of the ingress. They are listed below.

============  ==================================================================
Harness       Assumption
============  ==================================================================
all           reset is asserted in the first cycle only
banks         a stage starts only on its ready output and ends only a stage it
              started
core          a block starts only while the core is idle, with Z of 2 to 4,
              4 to 46 layers and 1 to 31 iterations
core          the edges of the sequencer model, as in section 6.1
egress        a block starts only while the unit is idle
progress      a block starts only while the core is idle, on base graph 2 with
              4 layers, 1 iteration and Z of 2 to 4, any set
============  ==================================================================

6.3 Properties
--------------

Every property below is proved as an immediate assertion in its harness.
Apart from the progress bound, each is written again as a concurrent
assertion in a bound checker, which keeps full references in place of the
harness's tracked column. The table names the unit tests that compile the
checkers.

.. list-table::
   :header-rows: 1
   :widths: 52 14 34

   * - Property
     - Task
     - Bound checker (unit tests)
   * - Each stage is ready exactly when a block waits for it, a bank is filled
       again only after its block has drained, blocks are decoded and drained
       in fill order, each stage keeps its bank from start to end, no two
       stages share a bank and at most two are busy, and the drain sees the
       written mask of its own block
     - ``ldpc_banks/prove``
     - ``mzd_ldpc_banks_sva.sv`` (``unit:ldpc_decode``)
   * - A column is read only with no write of it pending and written only
       with a read of it pending, never read and written in one cycle, and
       the Q FIFO has room for every word
     - ``ldpc_core/bmc``, ``ldpc_core/bmc_short``
     - ``mzd_ldpc_core_sva.sv`` (``unit:ldpc_core``, ``unit:ldpc_decode``)
   * - An edge of iteration i + 1 enters the write-back only after the
       decision on iteration i, and after a stop none does. Every APP write
       is of an iteration already decided or the one being decided, and
       after a stop only of an iteration decided before it
     - ``ldpc_core/bmc``, ``ldpc_core/bmc_short``
     - ``mzd_ldpc_core_sva.sv``, which also checks that writes follow reads
       in order
   * - A stop issues no further read and ends the block within 5 cycles. An
       idle core reads and writes nothing and holds no pending column, Q
       word, reservation, open layer, finalized record or pipeline stage, and
       its slot pointers are back at slot 0
     - ``ldpc_core/bmc``, ``ldpc_core/bmc_short``
     - ``mzd_ldpc_core_sva.sv``
   * - A record is stored once, from the slot of its own layer, the write-back
       of a layer reads the record of that layer and iteration, and a layer
       start never reads the RAM for a layer whose record is still in a slot
     - ``ldpc_core/bmc``, ``ldpc_core/bmc_short``
     - ``mzd_ldpc_core_sva.sv``
   * - A layer is finalized only into a slot whose record has been stored and
       read by the last edge of its write-back
     - ``ldpc_core/bmc``, ``ldpc_core/bmc_short``, ``ldpc_core/bmc_slots``
     - ``mzd_ldpc_core_sva.sv`` (``a_final_slot_free``)
   * - TVALID stays asserted, and TDATA, TDEST and TLAST stay stable, until
       TREADY, and the output queue is never written while full
     - ``ldpc_egress/prove``
     - ``mzd_ldpc_egress_sva.sv`` (``unit:ldpc_egress``,
       ``unit:ldpc_decode``)
   * - A block at the smallest graph ends, with its done pulse, within 72
       cycles of its start
     - ``ldpc_progress/bmc``
     - none
   * - The same block takes more than 63 cycles
     - ``ldpc_progress/reach``
     - none

The banks proof (abc pdr) and the egress proof (k-induction of length 4)
hold without a bound. The egress induction needs two lemmas on its output
queue, that the count is at most 4 and that the write pointer equals the read
pointer plus the count, which the harness proves with the properties. The
core and progress proofs are bounded (abc bmc3) and cover every run of the
stated depth from reset.

``ldpc_progress/reach`` runs the progress harness with a bound of 63 cycles
and is expected to fail, which shows that a block starts and lasts 64 busy
cycles, so the bound of 72 is not met vacuously. A block that starts in the
first cycle after reset is followed to its end within the depth of 76 cycles.

6.4 Results
-----------

The table gives each task with its kind, depth and time, from
``make formal FORMAL_TASKS="<the ten tasks>" MZD_JOBS=2``. Times are in
wall-clock seconds on one core each.

=============================  =====================  ==============  ========
Task                           Kind                   Result          Time (s)
=============================  =====================  ==============  ========
``ldpc_banks/prove``           abc pdr, unbounded     PASS            5
``ldpc_banks/cover``           cover, depth 24        PASS            0
``ldpc_core/bmc``              abc bmc3, depth 23     PASS            148
``ldpc_core/bmc_short``        abc bmc3, depth 27     PASS            79
``ldpc_core/bmc_slots``        abc bmc3, depth 20     PASS            31
``ldpc_core/cover``            cover, depth 28        PASS            34
``ldpc_egress/prove``          k-induction, length 4  PASS            3
``ldpc_egress/cover``          cover, depth 20        PASS            4
``ldpc_progress/bmc``          abc bmc3, depth 76     PASS            13
``ldpc_progress/reach``        abc bmc3, depth 76     FAIL, expected  30
=============================  =====================  ==============  ========

The ten tasks took 183 s with two at a time. The depths of ``ldpc_core/bmc``
and ``ldpc_core/bmc_short`` were chosen as the deepest that finish in about
three minutes, since each further cycle roughly doubles the time.

The covers of ``ldpc_banks/cover`` reach three drained blocks (step 13), a
bank filled while the other drains, and a fill of bank 1 while bank 0 is
decoded. Those of ``ldpc_core/cover`` reach a layer finalized into slot 0
for the second time (step 14), an APP write of the second iteration (step
25) and a block of one iteration ending with its done pulse (step 25). Those
of ``ldpc_egress/cover`` reach a held beat with TLAST (step 5) and a held
soft LLR beat (step 8).

Each proof was also run once against a copy of the RTL with one planted
fault, with the results listed below.

==========================  ===========================================  ================================
Task                        Fault in the copy                            Result
==========================  ===========================================  ================================
``ldpc_core/bmc``           issue no longer checks ``pending_q``         FAIL at step 6, read of a
                                                                         column with a write pending
``ldpc_core/bmc_short``     write-back no longer waits for               FAIL at step 22, pop of the
                            ``continue_q``                               next iteration before its decision
``ldpc_core/bmc_slots``     issue no longer waits on ``slot_wait``       FAIL at step 16, finalize into
                                                                         a slot still held
``ldpc_banks/prove``        drain pointer turns at the drain start       FAIL at step 6
``ldpc_egress/prove``       a segment issues without room for the beat   induction step fails on the
                            it may close                                 queue room property
==========================  ===========================================  ================================

6.5 Finding: a record slot taken before its write-back ends
-----------------------------------------------------------

Before the core checked for a free record slot, ``ldpc_core/bmc_slots``
failed at step 16 on the case listed below.

* Stimulus: a block started one cycle after reset. Its layer 0 had 6 edges
  and its layers 1 and 2 had 3 edges each, 12 distinct columns in all, read
  one per cycle from step 3. Layer 0 was finalized into slot 0 at step 10
  and layer 1 into slot 1 at step 13, and each record was stored in the
  next cycle.
* Expected: layer 2 is finalized only after the write-back of layer 0 has
  read the record of slot 0 for its last edge.
* Seen: layer 2 was finalized into slot 0 at step 16, while the write-back
  of layer 0 was at its fifth edge. The last edge of layer 0 would then take
  its R_new from the record of layer 2. ``final_q`` was 2 at that finalize,
  and the RTL assertion ``a_slot_free_at_final`` failed in the same cycle.

The issue rule limited the open layers to three but did not check that a
slot was free when a layer's last edge was read. It held only while the
write-back of a layer ended before the layer two places later was finalized,
and a short layer after a long one broke it. The unit tests on the edge
tables never fired the assertion, but the core proof replaces the table, and
the edge order must not decide correctness.

The core now holds the last edge of a layer at S0 (``slot_wait``) until the
slot that the layer will take is released, or will be released within the
two cycles before the finalize. The cycles per iteration printed by
``make test-unit-ldpc_core`` are unchanged. ``bmc_slots`` passes, and it runs
the same harness as ``bmc`` at the depth of the case. ``bmc`` and
``bmc_short`` no longer assume that a finalized slot is free, so they prove
the slot property together with the others.

6.6 Not Proved
--------------

* The edge table, the sequencer (apart from the progress harness), the lane
  arithmetic, rate recovery and the CRC are outside the proofs. Data words
  are free, so no property checks an APP, Q or LLR value.
* The core properties are bounded at 23 cycles on any graph and 27 cycles
  on graphs of 3-edge layers, which reach the write-back of the second
  iteration but not of the third. The write order is checked only by the
  bound checker.
* The progress bound holds for base graph 2 with 4 layers and 1 iteration
  only, and for blocks that start early enough to end within 76 cycles.
* The banks are proved alone. That ``mzd_ldpc_decode`` starts and ends each
  stage as the harness assumes is asserted in simulation only
  (``a_fill_takes_free``, ``a_decode_takes_ready``, ``a_drain_takes_done``
  and the owner assertions of ``mzd_ldpc_banks``).
* The input stream of ``mzd_ldpc_top`` and the handshakes inside the
  ingress are not proved.

7. LDPC Decoder Cover Points
============================

The cover points of the LDPC decoder are sampled by
``dv/unit/ldpc_top/tb_ldpc_cover.sv``, which reads the ports of
``mzd_ldpc_top`` and no internal signal. It frames the input stream as
"Manzini-MIMO LDPC Decoder: Interface", sections 3 and 5, specifies, decodes
and checks each descriptor, and latches the ITER_CAP value that the last
accepted register write left. Status beats are matched to the packets in
input order. A status beat whose tag, DESC bit or LENGTH bit disagrees with
this model prints a FAIL line, which fails the test. The module is
instantiated by ``unit:ldpc_top`` and ``unit:ldpc_accuracy``, and
``make coverage`` fails when one of its points is not hit.

A block counts when its status beat leaves without DESC or LENGTH. The
points are named as ``make coverage`` prints them, and the single events are
bins of ``cg_ldpc_event.cp_kind``. The coverpoints under each cross are
counted as well. The table lists the points and the packets of
``unit:ldpc_top`` (ZMAX 32 build) that hit them.

======================================  ==========================================  ===============================================
Point                                   Condition                                   Hit by
======================================  ==========================================  ===============================================
``cg_ldpc_code.x_graph_set``, 16 bins   a block of BG1 and of BG2 in every set iLS  ``size_bg1_z2`` to ``size_bg2_z32``, also
                                                                                    ``unit:ldpc_accuracy`` for set 0
``cg_ldpc_short_buffer.cp_rv``, 4 bins  a block with Ncb below N, per rv            ``rv0_short``, ``size_bg2_*`` (rv 1 and 3),
                                                                                    ``mixed1`` to ``mixed3`` (rv 2)
``cg_ldpc_crc.x_type_result``, 6 bins   CRC24A, CRC24B and CRC16, each with         passed: ``first``, ``large``, ``clean_first``,
                                        CRC_OK set and clear                        failed: ``crc24a_fail``, ``crc24b_fail``,
                                                                                    ``crc16_fail``
``repetition``                          E above Ncb - F                             ``mixed1`` and most ``size_*`` packets
``harq_in``                             a block with HARQ_IN                        ``after_bad_z``, ``stall_head``, ``size_bg2_*``
``early_first``                         ET set, ITERATIONS 1 and PARITY set         ``clean_first``
``iteration_cap``                       ITER above the latched ITER_CAP, and        ``cap3``, ``mixed3``, ``mixed4``
                                        ITERATIONS equal to ITER_CAP
``desc_error``                          status beat with DESC                       ``bad_z``, ``bad_m``, ``bad_rule0`` to
                                                                                    ``bad_rule5``, the partial writes
``length_early``                        status beat with LENGTH, TLAST before       ``short``, ``desc_only``
                                        the last beat
``length_missing``                      status beat with LENGTH, no TLAST on the    ``no_tlast``
                                        last beat
``output_stall``                        output TVALID high and TREADY low for       ``stall_head``
                                        1,000 cycles in a row
``reset_fill``                          reset while some input beats of a block     ``reset_fill``
                                        are taken and not its last
``reset_decode``                        reset after the last input beat of a        ``reset_decode``
                                        block and before its first output beat
``reset_drain``                         reset after the first output beat of a      ``reset_drain``
                                        block and before its last
======================================  ==========================================  ===============================================

The first iteration of a block can be clean only when its punctured
columns hold zeros, because they start at APP 0 and are read as hard bit 0.
``clean_first`` therefore carries an all-zero information block.
