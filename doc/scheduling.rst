.. =============================================================================
.. scheduling.rst : input rings, scheduler and their rules
.. =============================================================================

=====================
Input and Scheduling
=====================

1. Input (mzd_ingress)
======================


1.1 Design
----------

The ingress takes the 256-bit input stream, stores each cell's beats in that
cell's ring of the input SRAM, checks every packet against its tile header and
serves the stored beats to prep and to the engines. Freed ring space returns to
the sender as credits.

The input SRAM holds 1,024 beats in four single-port banks of 256 x 256 bits.
The bank is bit 1:0 of the absolute beat address, and a cell's absolute address
is ``in_base`` plus the ring offset, wrapping inside the ring. A write always
wins its bank. Read ports (the prep header reader and one port per engine)
share the remaining banks round robin, one arbiter per bank.

1.2 Input stream
----------------

TREADY is low in reset and high in every later cycle, so one beat is accepted
per cycle. A beat is registered on arrival, classified in the next cycle and
written to its bank in the cycle after. TDEST selects the cell, and beats of
different cells may interleave at any beat.

The following table gives the handling of a beat, checked in the order listed.

=====  ==================================================  ===============================================
Order  Condition                                           Action
=====  ==================================================  ===============================================
1      TDEST >= NUM_CELLS                                  dropped, ``ev_global_drop_o``
2      ``cell_enabled_i`` low                              dropped, ``ev_drop_o[c]``
3      ``cell_accept_i`` low (FAULTED, FLUSHING)            dropped silently
4      parser stopped after an overrun or a format fault   dropped silently
5      no credit left                                      dropped, ``ev_overrun_o[c]``, parser stops
6      otherwise                                           stored, one credit consumed
=====  ==================================================  ===============================================

A beat stored under rule 6 is also checked by the parser, and the beat that
breaks the format is stored before the parser stops. ``hdr_avail_o``,
``vec_count_o`` and the event pulses of a beat change two cycles after the cycle
in which the beat is accepted, and ``in_stalled_o`` one cycle later. Every event
output is a one-cycle pulse per dropped or faulting beat.

A beat dropped under rule 5 also stops the parser. The scheduler lowers
``cell_accept_i`` only after the event pulse, and the cell's beats in between
are dropped under rule 4, so a burst of beats without credit gives one
``ev_overrun_o[c]`` pulse. The parser restarts on ``cell_init_i`` or
``cell_clear_i``, unless a beat without credit arrives in that same cycle, in
which case it stays stopped.

1.3 Credits
-----------

Each cell counts credits granted minus beats received. The count is cleared by
``cell_init_i`` and ``cell_clear_i`` and is loaded with the ring size when the
init message is accepted on the credit port. Later messages add their beats
when they are accepted, so a beat sent before the init message arrives is an
overrun.

The credit port carries one message per cycle at most, valid and ready. A
pending total is kept per cell and cells take turns round robin. Beats freed
while the port is busy or stalled are added to the cell's pending total, so
one message can carry several releases. The message fields are listed below.

===========  =====  ==============================================
Field        Bits   Value
===========  =====  ==============================================
``cell_id``  4      cell
``beats``    11     freed beats, or the ring size when ``init`` is set
``init``     1      set on the single message after ``cell_init_i``
===========  =====  ==============================================

Both ``cell_init_i`` and ``cell_clear_i`` empty the ring and reset the parser.
``cell_init_i`` then queues the init message, while ``cell_clear_i`` drops the
cell's pending total.

``init_pending_o[c]`` is asserted from the cycle after ``cell_init_i`` until
the cell's init message is taken on the port. The top ORs it with the busy
flag of prep into the ``prep_busy_i`` input of the scheduler, so a flush of
the cell completes only after its init message has been sent (section 2.7). An
init message is therefore never pending or on the port when its cell is
cleared or initialized, which the assertion ``a_init_not_cancelled`` checks,
also in ``top:flush_credit_hold`` with credit ready held low. The rule that
the sender and software rely on is given in "Manzini-MIMO Detector: External
Interface", section 6.2.

A message of freed beats that is already on the port when its cell is
initialized or cleared is still sent, because a valid message must not
change. It is marked stale and no longer adds to the cell's count, and the
sender ignores it because it counts no credit of the cell from the end of the
flush to the next init message.

1.4 Parser
----------

Each cell has its own parser. It expects a header packet, then the number of
vector packets given by the header, then the next header packet. It keeps no
list of tiles. It counts complete header packets not yet taken by prep
(``hdr_avail_o`` is set while the count is non-zero) and complete vector
packets since init (``vec_count_o``, 16 bits, wrapping).

The header beat is checked against the rules in the following table. A broken
rule, or TLAST on any beat but the last of a packet, or a last beat without
TLAST, pulses ``ev_format_o[c]`` once and stops the parser. The parser then
ignores the cell's beats until ``cell_init_i`` or ``cell_clear_i``.

==========  =====  ===============================================
Field       Byte   Legal values
==========  =====  ===============================================
Nt          0      1 to 4
Nr          1      1 to NR_MAX
count       2-3    1 to 256
flags       4      bits 7:2 zero
prior len   5      0 to 2, and at least 1 when flags bit 0 or 1 is set
==========  =====  ===============================================

The header packet is 1 + ceil(Nr*Nt/8) beats and each vector packet is
ceil(Nr/8) + prior length beats. ``in_stalled_o[c]`` is set when the free part
of the ring is smaller than the beats still missing from the packet in
progress. Between packets this is the current tile's vector packet, and between
tiles it is the largest header packet of the build (9 beats at NR_MAX 16).

1.5 Header reads
----------------

Prep requests a cell's next header with ``hdr_req_valid_i``. The request is
accepted only while the reader is idle, and it takes the header from
``hdr_avail_o`` at once. The reader fetches the header beat, derives the
packet length and the tile length from it, and streams the whole header
packet with ``hdr_beat_last_o`` on its last beat. ``hdr_vec_offset_o`` (the
ring offset of the tile's first vector beat) is valid with every beat.

After the stream, the cell's header pointer moves past the whole tile
(header beats plus count times vector beats). A tile can be several times
the ring, so the new offset is reduced modulo the ring size by twelve
shift-and-subtract steps, two per cycle. The reader accepts the next request
once the pointer is written, which overlaps with the header stream.

1.6 Engine reads
----------------

Each engine has a request queue of two ``mzd_rd_req_t`` entries and one
active request, served in order. A request gives the cell, the ring offset of
its first beat and the number of beats (1 to 255). Beats are fetched into an
8-beat prefetch FIFO, and a read is issued only when the FIFO has room for it,
so the FIFO never overflows. ``rd_done_o[e]`` pulses with the handshake of
each request's last beat.

A request spends one cycle in the request queue and one loading the address
walk, so the first read of an idle port is issued two cycles after the
request is accepted. The bank request register, the macro and the return
register add three cycles from issue to a valid beat. After that the port
issues one read per cycle and loads its next request in the cycle the last
read of the current one is issued. A read is refused its bank in a cycle in
which the input stream writes that bank, because a write always wins, or in
which the bank's round robin grants another read port. Every refused cycle
delays that read and all later reads of the port by one cycle.

The port timing is listed below. Cycle counts start at the cycle in which
the request is accepted, and W is the number of cycles in which the first
read is refused its bank.

==========================================  ==================================
Figure                                      Value
==========================================  ==================================
First beat valid, idle port                 5 + W cycles after acceptance
Read issued to beat valid                   3 cycles
Sustained rate                              1 beat per cycle
Gap between two requests of one port        none, if the second is accepted
                                            4 or more cycles before the last
                                            beat of the first
==========================================  ==================================

The gap rule holds while the engine takes every beat at once. A slower engine
leaves beats in the prefetch FIFO, which then hides refused cycles.
``make test-unit-ingress`` (``ingress_concurrent_reads``) checks the cycle of
every beat against these figures with both engines ready in every cycle,
while prep and the input stream load the banks.

1.7 Release
-----------

``release_valid_i`` frees ``release_beats_i`` beats at the cell's release
pointer, in ring order. The beats leave the ring occupancy at once and are
added to the cell's pending credit total. The scheduler must release only
beats that prep and the engines have read.

1.8 Errors
----------

The following table lists what the ingress does on each error. The scheduler
faults the cell on an overrun or format event.

========================================  ==========================  =====================
Error                                     Beat                        Event
========================================  ==========================  =====================
TDEST of NUM_CELLS or more                dropped                     ``ev_global_drop_o``
cell disabled                             dropped                     ``ev_drop_o[c]``
cell FAULTED or FLUSHING                  dropped                     none
no credit                                 dropped, parser stops       ``ev_overrun_o[c]``
header field out of range                 stored, parser stops        ``ev_format_o[c]``
TLAST early or missing                    stored, parser stops        ``ev_format_o[c]``
beats after an overrun or a format fault  dropped                     none
========================================  ==========================  =====================

1.9 Internal widths
-------------------

The counters are sized for a 1,024-beat ring, as listed below.

======================  =====  ================================================
Counter                 Bits   Reason
======================  =====  ================================================
credit count            11     0 to ring size (1,024)
ring occupancy          11     0 to ring size
pending credit total    11     never above the ring size
pending headers         10     a header packet is at least 2 beats (512 max)
header pointer sum      12     offset + header + 256 x 4 vector beats < 2,057
======================  =====  ================================================

2. Scheduler (mzd_sched)
========================


2.1 Cell States
---------------

Every cell has one state, which the scheduler reports on ``cell_state_o`` and
which the CSR shows in the cell's STATE register. The table lists the states.

========== ===== ====================================================================
State      Value Behaviour
========== ===== ====================================================================
DISABLED   0     No traffic is accepted, no slot is offered to prep, no job is issued.
ACTIVE     1     Input is accepted, prep may take slots and jobs are issued.
FAULTED    2     Input is dropped and no new job is issued. Jobs in flight finish and
                 their records drain.
FLUSHING   3     No new job is issued. The cell waits until it holds no work anywhere.
========== ===== ====================================================================

The transitions are driven by one-cycle pulses from the CSR and the ingress.
The table lists them.

=========== ======================================= ==========================================
From        Event                                   Result
=========== ======================================= ==========================================
DISABLED    ``ctl_enable_i``                        ACTIVE, ``cell_init_o`` pulses
ACTIVE      ``ctl_disable_i`` or ``ctl_flush_i``    FLUSHING
ACTIVE      ``ev_fault_i``                          FAULTED
FAULTED     ``ctl_disable_i`` or ``ctl_flush_i``    FLUSHING
FLUSHING    flush complete                          DISABLED, ``cell_clear_o`` and
                                                    ``out_flush_o`` pulse
=========== ======================================= ==========================================

A flush or disable wins over a fault raised in the same cycle. Events that the
table does not list leave the state unchanged. ``cell_accept_o`` is asserted
in ACTIVE only, and ``cell_enabled_o`` in every state except DISABLED.

2.2 Context Slots
-----------------

The context RAM holds four slots of 32 words of 256 bits per cell. It is built
from 256 x 256 single-port macros, one for every two cells (four at eight
cells). Slots of a cell are used in ring order. A slot is free, reserved or
ready.

* ``slot_free_o[c]`` is asserted while the cell is ACTIVE and its next slot in
  ring order is free. ``slot_take_valid_i`` reserves that slot. Prep chooses
  among the cells with a free slot and a parsed header in visits sized by the
  vectors on ``prep_want_o`` (section 2.4 and "Manzini-MIMO Detector:
  Datapath", section 3.1).
* ``slot_count_valid_i`` gives the vector count of the tile prep has just
  taken, in the cycle in which prep takes the first beat of its header. It
  belongs to the cell's newest reserved slot, because prep takes no other tile
  of the cell before that beat.
* Prep writes (``ctx_wr_*``) go to the cell's oldest reserved slot, and
  ``ctx_done_valid_i`` marks it ready and records its tile meta in flops.
* A slot is freed once the tile's last job has been issued and every context
  stream that reads the slot has issued its last read.

The fields of the tile meta that dispatch needs (Nt, Nr, count, prior flags
and length, tag, vector offset, header and vector beats) are kept in flops for
every slot. The reciprocals and sigma^2 reach the engine only through word 0
of the stream.

The slots give the DWRR turns and the prep requests of section 2.4 the
counts per cell listed in the following table. Prep finishes the slots of a
cell in ring order, so the ready tiles with jobs left start at the current
slot and are followed by the reserved ones.

====================  ============================================================
Count                 Value
====================  ============================================================
``tiles_ready``       slots that are ready with jobs left to issue
``vectors_ready``     sum of the tile counts of those ready slots, 0 to 1,024
``tiles_reserved``    slots that are reserved
``vectors_reserved``  sum of the tile counts of the reserved slots whose count
                      has arrived, 0 to 1,024
====================  ============================================================

2.3 Job Sizing
--------------

A job holds vectors of one tile and never spans tiles. Its size is the
smallest of the terms in the table.

=============================== =========================================================
Term                            Value
=============================== =========================================================
Quantum                         32 vectors
Vectors left in the tile        tile count minus the index of the next vector
Output ring limit               floor(out ring size / record beats), computed without a
                                divider (record beats of 3 use a multiply by 171 and a
                                shift by 9, exact below 96)
Remaining deficit               see section 2.4
Vectors present                 only while ``in_stalled_i[c]`` is asserted and no job of
                                the cell waits for its release
=============================== =========================================================

Record beats follow from the cell's MOD register at issue and the tile's Nt,
as ceil((8 + nbits) / 16). A cell is eligible when all of the following hold:

* it is ACTIVE and the slot of its current tile is ready,
* the job's vectors are present (``vec_count_i`` minus vectors issued),
* the job's records fit in the free part of its output ring, which is the
  ring size minus the beats reserved and not yet freed by ``out_free_*``,
* its job FIFO (eight entries) has room.

When fewer vectors are present than the size above, the cell normally waits
for more input. The vectors present (at least one) form a shorter job only
while ``in_stalled_i[c]`` is asserted and no job of the cell waits for its
release, so no legal ring size can deadlock the cell. A job waits from its
dispatch until four cycles after its release is issued, which is when the
stall flag first reflects the freed beats. While an earlier job still waits,
its release will let more input in, and a short job issued then would cost
the engine a context load. Note that a 64-beat output ring at 256-QAM with
four layers gives jobs of 21 vectors.

2.4 DWRR and Deficit Rules
--------------------------

Deficit weighted round robin over cells picks whose jobs are issued. Every
backlogged cell (ACTIVE, with input that has not been issued) takes an
ordinary turn in cell order, starting after the cell of the last ordinary
turn. No backlogged cell is passed over, also when prep has not yet made the
contexts of its turn, because a turn waits for them (see below). The
weighted shares therefore hold for a cell that prep bounds as for any other,
and while its turn waits the engines can stand idle.

A cell is starting when it becomes backlogged after an idle spell, that is
while it was not ACTIVE, or had no unissued input and no job in flight. A
starting cell whose first turn has not begun 2,560 cycles (``StartWait``)
after it became backlogged is served ahead of the round once the context of
its first tile is ready. Such an early turn issues one job of at most 32
vectors, outside the cell's deficit, and leaves the order of the ordinary
turns as it was. It bounds the start latency (section 2.9) while other turns
wait for prep.

The deficit follows the rules below.

* At the start of its turn a cell whose deficit is below 32 adds 32 x weight
  to it, and a cell that still holds 32 or more gets no new grant. A cell
  whose last turn was cut short gets no grant either. The deficit is then
  capped at 32 x weight + 31, which only a weight change can exceed. The
  weight is read from ``cell_cfg_i`` at that moment.
* The cell is served while it is eligible and its deficit is not zero. Each
  job subtracts its vectors. Because the job size is limited to the deficit,
  a backlogged cell receives exactly 32 x weight vectors per grant.
* When the context of the cell's current tile is not ready, the turn waits
  for it and loads the job again every three cycles, whether or not prep has
  taken the tile yet. Prep is asked for the rest of a started grant ahead of
  every next grant, so the wait lasts at most the prep time of the tiles of
  that grant and of the first tiles of starting cells.
* A turn that waits for prep while a starting cell is due for its early turn
  ends at its next check, keeps its deficit and counts as cut short. It
  resumes ahead of the ordinary turns as soon as the early turn ends, and
  such a turn leaves the order of the ordinary turns as it was.
* The turn ends when the cell is not eligible for any other reason or its
  deficit is zero. A cell blocked by its own rings, its job FIFO or a partial
  job that waits for a release keeps its deficit. Because it gets no new
  grant while it holds a whole quantum, its deficit stays a multiple of 32
  when its jobs were, and its later jobs are not split.
* A cell that is short only of input has its deficit cleared. This is the
  case when fewer vectors are present than the job size, ``in_stalled_i[c]``
  is low, and the whole job would otherwise be issued (context ready, room in
  the job FIFO and in the output ring). A cell with no unissued input also
  has its deficit cleared, and so does any state other than ACTIVE.
* While no engine has a free job slot the turn waits, so engine occupancy
  never costs a cell its turn.

For every cell the scheduler reports on ``prep_want_o[c]`` how many vectors
prep should take for it. With d the cell's deficit, r the vectors of its
ready tiles not yet issued and s the vectors of its reserved slots, the owed
count is d - r - s. The count follows from it as listed in the following
table.

==============================  ==========================================
Owed count                      ``prep_want_o[c]``
==============================  ==========================================
above zero                      the owed count, the rest of the current
                                grant
zero or below                   the owed count plus 32 x weight, the next
                                grant, or zero when that is not above zero
==============================  ==========================================

A cell can be served by prep when it has a free slot and vectors present
beyond its ready and reserved vectors. A starting cell that can be served
and holds no ready or reserved tile comes first: while one exists, the count
of every other cell reads zero, so prep takes its first tile at the end of
the tile in progress. The rest of a current grant comes next: while a cell
that can be served owes vectors of its current grant, every next grant reads
zero. Next grants follow the order of the ordinary
turns that will use them. A cell's next grant reads zero while a cell that
comes before it in the round, counted from the cell after the last ordinary
turn, can be served and wants vectors. A cell without input beyond its
contexts holds no other cell back, because its next header may not have
arrived yet. The count is registered.

Prep visits the cells in cell order. A visit starts at the next cell after
the last one visited that has a header, a free slot and a count above zero,
and it takes tiles until their vectors cover the count the cell had at the
start. It ends early when the count of its cell drops to zero, or when its
cell has no header or free slot while prep is idle, so a visit interrupted by
a pause in the input never resumes on the tiles of a later grant. While prep
is the bottleneck it therefore takes the tiles grant by grant in the order of
the turns, and the issue follows that order (section 2.8). The rules fix only
the order of prep's work and cannot make up for a prep that is slower than
the engines for long.

2.5 Dispatch
------------

The job issue takes five cycles: load, size, check, engine choice and
handshake. The job goes to the lowest-numbered engine whose ``job_ready_i``
is asserted and whose context stream queue and job reference FIFOs have room.
The descriptor snapshots MOD, K, ORDER and CLIP from ``cell_cfg_i`` at the
load cycle. ``out_offset`` is the cell's output reservation pointer, which
advances by vectors x record beats and wraps at the ring size. The read
request carries the ring offset of the job's first vector and vectors x
vector beats. ``job_valid_o`` and ``rd_req_valid_o`` of the chosen engine are
raised together and each drops after its own handshake. The next job is
loaded after both.

After the job handshake, words 0 to 24 of the slot are streamed to that
engine in order. Each engine has its own queue of two streams and a two-word
output buffer, so one engine's back-pressure never stalls another's stream.
Reads of different engines share the single RAM port in round robin. While
prep and a stream both want the port they alternate, so neither starves.
Context writes of a FLUSHING cell are accepted and discarded.

2.6 Retirement
--------------

Each cell has a FIFO of its outstanding jobs in issue order, and each engine
has two FIFOs of job references. ``rd_done_i[e]`` marks the oldest
read-pending job of engine e, and ``job_done_i[e]`` marks its oldest
records-pending job. An order FIFO holds the cell of every uncommitted job in
issue order over all cells. It has NUM_CELLS x 8 entries, one for each slot
of the job FIFOs, so it never fills. From the head of each cell's FIFO:

1. once the job's input is read, ``release_valid_o`` frees its vector beats,
   plus the tile's header beats when the job is the first of its tile,
2. once its records are done, its input is released and its cell is at the
   front of the order FIFO, ``commit_valid_o`` passes its record beats to the
   drain and the entry is retired.

Releases stay in each cell's issue order even when two engines serve one
cell, and one release per cycle is chosen round robin over cells. Commits
follow the issue order of all cells, one per cycle, so the drain receives the
jobs in the order in which they were issued ("Manzini-MIMO Detector:
Datapath", section 7.6). A job finished ahead of an older job waits for that
job's commit. The oldest job waits only for its own engine and its release,
never for the drain, so the order adds no deadlock.

2.7 Flush
---------

A FLUSHING cell completes its flush in the first cycle in which
``prep_busy_i[c]`` is low (the top drives it from prep and from
``init_pending_o`` of the ingress, section 1.3), the cell has no issued and
unretired job (which covers the engines and the LLR pipelines),
``drain_busy_i[c]`` is low, and no prep request for the cell is on the ports. The scheduler then pulses
``cell_clear_o`` and ``out_flush_o``, frees all slots of the cell, clears its
vector, tile, deficit and output ring accounting, and enters DISABLED.
Retirement continues during the flush.

A DWRR turn is dropped in the first cycle of its start, load, size, check or
select step in which its cell is not ACTIVE. Every flush passes through
FLUSHING, so a job loaded before the flush is never issued, even when the
flush completes and ``ctl_enable_i`` enables the cell again (in the cycle of
``cell_clear_o``) before that job reaches its check. The first job of the new
epoch is loaded in a later turn, from a tile of the new epoch.

``out_flush_o`` pulses in the cycle after the completion check, and mzd_llr
registers it once more before the output drain applies it. A record of the
cell that the drain selects in the check cycle or in the pulse cycle is
cancelled before its first beat is queued ("Manzini-MIMO Detector: Datapath",
section 7.6). A record of a flushed cell is therefore sent whole or not at
all, the flush is not delayed, and no record of the cell is sent after the
flush.

2.8 Fairness, Fault Cost and Ring Sizing
----------------------------------------

While every cell is backlogged, each cell must receive its weighted share
within 2 % of that share in every window of 8,192 consecutive records on the
output stream. The limit is relative to the cell's own share, not to the
whole stream. Windows are counted from the record that completes the set of
first records of all cells, because the output stream does not show when a
job is issued. The following table gives the counts at weights 4:2:1:1, with
the limit rounded down to whole records.

======  =====  ==================  =======
Weight  Share  Records per window  Limit
======  =====  ==================  =======
4       1/2    4,096               +-81
2       1/4    2,048               +-40
1       1/8    1,024               +-20
======  =====  ==================  =======

A cell sustains its weighted share only when its rings hold the work it has
in flight. In one turn a backlogged cell issues 32 x weight vectors, and its
input and output rings must hold those vectors and their records until they
are released, besides the vectors that arrive for its next turn. Otherwise
the cell is blocked by its own rings, keeps its deficit but loses turns.
Partitions must therefore be sized in proportion to weight. With four cells
at weights 4:2:1:1 this gives rings of 512, 256, 128 and 128 beats for both
input and output, which fill both buffers.

The unit tests of the following table apply the same limit to dispatched
vectors, on these rings. They count every window of 8,192 consecutive vectors
that starts at or after the first vector of the job that completes the set of
first jobs of all four cells. Their prep models choose cells as mzd_prep
does, and they run under ``make -f dv/unit/sched/unit.mk run-fairness``
(``unit:sched/run-fairness``).

===================================  ==========================================
Test                                 Traffic
===================================  ==========================================
``sched_dwrr_fairness``              256-vector tiles, a fast prep model
``sched_dwrr_fairness_tile32``       32-vector tiles of one beat per vector,
                                     as in ``top:fairness``, and a prep model
                                     of about 112 cycles per tile, so prep is
                                     almost as busy as the engines
``sched_dwrr_fairness_tile32_lead``  as the previous test after cell 0 alone
                                     has sent and drained one tile, so the
                                     turn, the deficits and prep's pointer
                                     start the measured part away from cell 0
``sched_dwrr_fairness_arrival/s``    32-vector tiles, one input beat per cycle
                                     given at random to the cells in
                                     proportion to their weights from the
                                     enable on (seed s of 1 to 4), and prep in
                                     two overlapping stages of 50 and about
                                     112 cycles, as mzd_prep at Nr 8
``sched_dwrr_fairness_tile33/s``     as the previous test with 256-vector
                                     tiles on cells 0 to 2 and 33-vector tiles
                                     on cell 3
``sched_dwrr_fairness_tile16/s``     as ``sched_dwrr_fairness_arrival/s`` with
                                     16-vector tiles on every cell, so prep is
                                     the bottleneck
``sched_dwrr_fairness_mixed/s``      the same with tiles of 48, 20, 100 and 24
                                     vectors on cells 0 to 3, under
                                     ``unit:sched/run-fairness-mixed``
===================================  ==========================================

Every run of ``unit:sched/run-fairness`` and
``unit:sched/run-fairness-mixed`` gives the same worst window, exactly the
share of each cell, as listed below.

====  ======  ============  ===========
Cell  Weight  Worst window  Limit
====  ======  ============  ===========
0     4       4,096         4,096 +-81
1     2       2,048         2,048 +-40
2     1       1,024         1,024 +-20
3     1       1,024         1,024 +-20
====  ======  ============  ===========

``make test-top-fairness`` counts records at the output port. The table gives
the worst window of each cell.

====  ======  ==============  ==============  ===========
Cell  Weight  Tiles of 256    Tiles of 32     Limit
====  ======  ==============  ==============  ===========
0     4       4,096           4,096           4,096 +-81
1     2       2,048           2,048           2,048 +-40
2     1       1,024           1,024           1,024 +-20
3     1       1,024           1,024           1,024 +-20
====  ======  ==============  ==============  ===========

Every window holds exactly the share in both parts.

The paced tests enable the four cells while the sender is already running
and interleave their input beats 4:2:1:1 from the enables on. Each uses the
rings above, 64-QAM, K 16, Nt 4 and Nr 8 with one beat per vector packet, and
its own tile sizes, listed in the following table.

=============================================  ===============================  =====
Test                                           Tiles of cells 0, 1, 2 and 3     Seeds
=============================================  ===============================  =====
``make test-top-fairness_paced_tile32``        32, 32, 32, 32                   4
``make test-top-fairness_paced_tile33``        256, 256, 256, 33                3
``make test-top-fairness_paced_tile16``        16, 16, 16, 16                   3
``make test-top-fairness_paced_mixed``         48, 20, 100, 24                  2
``make test-top-fairness_paced_mixed_prep``    8, 40, 57, 200                   2
``make test-top-fairness_paced_startup``       32, 32, 32, 32                   4
=============================================  ===============================  =====

``fairness_paced_startup`` runs tiles of 32 on the sender seeds 36, 39, 57
and 113, whose arrival orders give cell 3 its first vectors while cell 0's
first grant is still in prep. With tiles of 33, cell 3's turns are issued as jobs of 1 and 31, 2 and 30
and so on. With tiles of 16, prep takes about 112 cycles per tile and
supplies about 0.14 vectors per cycle, so it sets the pace of the whole run.
With the mixed tiles, prep-bound and engine-bound turns alternate. With
tiles of 8, 40, 57 and 200, cell 0 needs seven eighths of prep's time, its
turns wait for prep and the engines stand idle for about half the run. The
records leave in the order in which their jobs were issued (section 2.6), so
the windows at the output follow the issue order. The table gives the worst
windows, which are the same on every seed.

====  ======  ========  =============  ========  ========  ==========  ===========
Cell  Weight  Tiles 32  Tiles 256, 33  Tiles 16  Mixed     Mixed prep  Limit
====  ======  ========  =============  ========  ========  ==========  ===========
0     4       4,096     4,096          4,096     4,096     4,096       4,096 +-81
1     2       2,048     2,048          2,048     2,048     2,048       2,048 +-40
2     1       1,024     1,024          1,024     1,024     1,024       1,024 +-20
3     1       1,024     1,024          1,024     1,024     1,024       1,024 +-20
====  ======  ========  =============  ========  ========  ==========  ===========

Because a turn waits for prep, the limit holds also when prep bounds one cell
and not the others, and the other cells then wait with it.
``top:prep_bound_cell`` (section 2.10) checks the shares of such a cell
beside three cells of large tiles. An early turn of a starting cell (section
2.4) moves that cell's first job ahead of the round, so windows that contain
it can hold one job more or less of that cell. It is taken only after
2,560 cycles without a first turn.

The limit holds in builds of one or two engines with rings sized as above.
With four engines (the 8/16/32/4 corner) the shares are set elsewhere. At
K = 16 and 64-QAM four engines make 2-beat records at one beat per cycle,
which is the whole output port, so the records of backlogged cells wait in
their rings and the drain's order sets the shares. At K = 32 a cell of
weight 3 or 4 fills its eight-entry job FIFO and its output ring and loses
turns. Before records left in commit order, weights 4:2:1:1 gave windows
from 800 to 4,352 records in that build, and weights 3:1 a share of 0.61 to
0.63 for the weight-3 cell. They were not measured again, and no test of
``make test`` measures shares in that build.

A cell that stalls its output, breaks the packet format or sends tiles that
are flagged PIVOT must not lower the throughput of the other cells by more
than 2 %. The cost is 1 - R_fault / R_base, where R_fault is the record rate
of the other cells with the fault present and R_base the same rate with the
faulting cell idle or running a healthy tile of the same shape.
``top:fairness`` checks the share limit and the cost of a stalled fifth cell,
and ``top:isolation_stall``, ``top:isolation_format`` and
``top:isolation_pivot`` check the cost of the three faults.

In the stall-cost part of ``top:fairness`` the rings are shared with the
fifth cell (448, 224, 112, 112 and 112 beats), and cells 0 to 3 receive 16, 8,
4 and 4 tiles of 256 vectors in each of two runs, one with the fifth cell idle
and one with its output stalled. The rate of a run is taken over records 512
to 5,973 of the four cells (two thirds of 8,192 records, after 512 records of
start-up). Every cell must send a record after the rate window ends, so that
both rates are measured while all four cells are backlogged, and
``top:fairness_rate_window`` checks this. In ``make test-top-fairness`` both
runs reach 0.2505 vectors per cycle, so the cost is 0.0000 %. In
``make test-top-fairness_rate_window`` the earliest last record (cell 1 in the
idle-cell run) leaves 8,083 cycles after its window ends.

The 112-beat output rings of cells 2 and 3 hold 56 records, fewer than two
32-vector jobs. A cell that finds the records of its previous job still
reserved keeps its deficit and loses the turn, so the ring sizing of this
section (one turn's records) does not keep every turn whole.

2.9 Start Latency
-----------------

A cell that becomes eligible after an idle spell is starting (section 2.4).
Prep takes its first tile at the end of the tile in progress, after the first
tiles of any other starting cells that come before it in cell order, so the
context is ready within N + 1 tiles of prep, which is well under 2,560
cycles at 128 cycles per tile. If the round has not given the cell its turn
2,560 cycles after it became eligible, it is served one job ahead of the
round. Before that job come the rest of the turn in progress, which ends at
its next check if it waits for prep and otherwise issues at most
32 x w + 31 vectors, one job of at most 32 vectors for each other starting
cell that is due first, and one engine job slot. With E engines at II
cycles per vector the start is therefore bounded by

  L <= 2,560 + ((32 w + 31) + 32 (N - 2) + 32 E) x II / E

cycles, where w is the largest weight and N the number of cells. With eight
cells at weight 1, two engines and II = 8 (64-QAM, K = 16), this gives
3,836 cycles, within the 4,096-cycle target, plus five cycles of turn steps
for each of those turns. With all weights at 4 the bound becomes 4,220
cycles, so the target holds only at the reset weights. A cell that the round
reaches before then waits for its context, which is ready by then.

``make test-unit-sched`` (``sched_start_latency``) measured a worst start of
997 cycles over 40 starts with seven backlogged cells. At the top level,
``make test-top-start_latency`` measured a worst start of 955 cycles at the
reset register values, 64-QAM and seven backlogged cells of large tiles,
and ``make test-top-start_latency_small_tiles`` measured a worst start of
2,361 cycles beyond the 737 cycles of the same 32-vector tile alone, in
three trials with seven cells on tiles of 1 to 4 vectors, whose turns wait
for prep.

2.10 Engine Occupancy
---------------------

An engine takes one vector every 8 cycles (16 at 256-QAM or K = 32) and
holds a running and a queued job. The queued job's 25-word context stream
is hidden only when the running job lasts longer than the stream, which
takes about 50 cycles with the RAM port shared. Whole 32-vector jobs
therefore keep both engines busy as long as some eligible cell has
undispatched vectors, and every job shorter than about six vectors leaves a
bubble. The grant rule of section 2.4 and the short-job rule of section 2.3
are there so that a backlogged cell whose tiles are a multiple of 32 vectors,
and whose rings hold more than its jobs in flight, issues only whole jobs.

A turn whose context is still in prep waits for it (section 2.4), so the
engines stand idle while prep is slower than the engines for the cell whose
turn it is. ``sched_ctx_isolation`` of ``make test-unit-sched`` (eight cells
at weights 1 to 4, one tile size per cell from 1 to 41 vectors, engines at 2
cycles per vector, a prep model of about 31 cycles per tile, so prep is the
bottleneck) counts the cycles in which an engine of the model holds no job.
The count is 11,178 of 2 x 30,000 engine cycles.

The top-level throughput test counts, per engine and over its measurement
window, every cycle in which the engine could take a vector and did not.
Each such cycle is given one of the causes in the table below, which the
test prints with its rates.

==============================  ==============================================
Cause                           Condition
==============================  ==============================================
output_or_retire_backpressure   the engine's order ring is full, or no
                                backlogged cell can be served and one is held
                                by its job FIFO or output ring
input_not_read                  the engine's job is loaded but its next vector
                                packet has not arrived, or no backlogged cell
                                can be served for lack of vectors present
job_shorter_than_quantum        the queued job's context is still streaming
                                and the job before it was shorter than 32
context_stream_not_loaded       the queued job's context is still streaming
                                after a whole job
dispatch_in_progress            the engine has no job while some backlogged
                                cell could be served, within the dispatch
                                allowance
no_eligible_cell                no ACTIVE cell has undispatched vectors
tile_context_not_ready          one backlogged cell waits for prep, and either
                                no other can be served or the dispatch
                                allowance has run out
==============================  ==============================================

A cell can be served when it is backlogged, the context of its current tile
is ready, 32 of its vectors are present (or its input is stalled), and its
output ring and job FIFO have room. A cycle in which the engine takes no
vector while some cell can be served is a lost cycle. The dispatch allowance
is 5 x (ACTIVE cells + 1) cycles, counted from the last job handshake while
some cell can be served and some engine has ``job_ready_i`` and room for a
job. A turn that ends without a job takes at most five cycles and a job
takes five (section 3.3 of ``doc/verification.rst``), so the allowance
covers one empty turn of every cell and the job itself. A lost cycle after
the allowance has run out, while a backlogged cell waits for its context, is
charged to tile_context_not_ready, because only a turn that waits for prep
holds the dispatcher that long.

``make test-top-prep_bound_cell`` checks the weighted shares while one cell is
bound by prep. Cells 0, 1 and 2 run at weights 1, 2 and 1 with tiles of 256
vectors, and cell 3 at weight 4 with tiles of 1 to 4 vectors, which the
sender queues as fast as the cell's credits allow. Every tile has 4 layers,
Nr 16, 64-QAM and K 16, without priors. Input and output rings are 128, 256,
128 and 512 beats (section 2.8). Prep finishes a tile about every 111
cycles, while an engine takes the vectors of a short tile in at most 32
cycles, so cell 3 nearly always has vectors present and its next context in
prep. Cells 0 to 2 run 8, 16 and 8 tiles first with cell 3 idle and then
with cell 3 sending. Each rate is taken over records 1/8 to 7/8 of cells 0
to 2, and the idle monitor counts over the same records.

The test fails on a record of any cell that differs from the model, on a
SERVED count that differs from the records sent, and on a share outside its
limit in the second run. The shares are counted over records 1/8 to 7/8 of
cells 0 to 2 and the records of cell 3 that leave between them, which is
12,288 records, in every window of 8,192 consecutive records at weights
1:2:1:4 and with the limit of section 2.8. A span shorter than 8,192 records
is checked whole as one window, and the printed figures then say so.

The other figures are printed without a target. They are the rates of both
runs, the rate of cell 3, its share S of the engine cycles, the lost cycles
by cause and the cost of cell 3 beyond its own engine cycles. S counts the
cycles of the vectors of cell 3 and every idle cycle of an engine next to a
job of cell 3, except cycles charged to tile_context_not_ready, over all
engine cycles of the window. With R_idle and R_busy the rates of cells 0 to
2 in the two runs, the cost is 1 - R_busy / (R_idle x (1 - S)).

The worst windows of the second run are listed below, from 4,097 windows.

====  ======  ============  ===========
Cell  Weight  Worst window  Limit
====  ======  ============  ===========
0     1       1,024         1,024 +-20
1     2       2,048         2,048 +-40
2     1       1,024         1,024 +-20
3     4       4,096         4,096 +-81
====  ======  ============  ===========

The table gives the other figures of ``make test-top-prep_bound_cell``. Lost
cycles are summed over both engines, and causes that are not listed have
none.

=============================================  ============  ============
Figure                                         Cell 3 idle   Cell 3 busy
=============================================  ============  ============
Rate of cells 0 to 2 (vectors/cycle)           0.2500        0.0201
Rate of cell 3 (vectors/cycle)                 none          0.0201
Share S of cell 3                              none          42.35 %
Lost cycles, job_shorter_than_quantum          0             124,152
Lost cycles, dispatch_in_progress              0             85,639
Lost cycles, tile_context_not_ready            0             303,212
Cost beyond the cycles of cell 3                             86.05 %
=============================================  ============  ============

Cell 3 receives exactly its share, and the engines stand idle while its
turns wait for prep (section 2.4). Cells 0 to 2 therefore run at the rate of
cell 3, because their weights add up to its weight. The waits are charged to
tile_context_not_ready and lie outside S, so they account for nearly all of
the cost. Under the earlier rule, by which a turn did not hold the engines
for prep while another cell could be served, cells 0 to 2 ran at 0.2058
vectors per cycle with S at 17.16 %, a cost of 0.60 %.

``corner:8_16_32_4/throughput_k32`` (``make
test-corner-8_16_32_4-throughput_k32``) runs the same four cases at 64-QAM
and K = 32 in the 8/16/32/4 build and prints the idle cycles of each cause,
summed over the four engines. It checks the aggregate rate against 0.125
vectors per cycle and the vectors per busy engine cycle against 1/16. The busy
cycles of an engine are the cycles of the window less its idle cycles. An
engine can enter the window inside a vector interval, so the check allows one
vector per engine.

2.11 Verification
-----------------

The unit testbench models the ingress counters, prep (with the cell order and
the count report of mzd_prep, driven by ``prep_want_o``), the engines and the
drain, and checks every job, read request, context word, release and commit
against its own model of each cell. The assertions
``a_turn_waits_for_prep_only`` and ``a_prep_keeps_deficit`` of
mzd_sched_dwrr check the turn end of section 2.4 in every test,
``a_cut_turn_no_grant`` and ``a_covered_turn_whole`` check that a cut turn
gets no new grant and that a turn started on ready contexts alone is never
cut by a context in prep, and ``a_early_after_wait``, ``a_early_single_job``
and ``a_early_no_deficit_left`` check that an early turn goes only to a
starting cell after its wait and issues one job outside the deficit. ``a_count_for_reserved`` of
mzd_sched_slots checks that every count report finds its slot reserved and
without a count. The table lists the results of ``make test-unit-sched`` and,
for the fairness tests, which run on their own, of
``make -f dv/unit/sched/unit.mk run-fairness``.

=============================== ===================================================================
Test                            Result
=============================== ===================================================================
sched_state                     all transitions, pulses and outputs as in section 2.1
sched_job_size                  jobs 32 32 6 32 26 12 at tile ends with weight 4, 22 22 20 with a
                                45-beat output ring, 7 10 10 10 10 10 7 with a 20-beat input ring
sched_mod_change                64-beat output ring: 32-vector jobs at 64-QAM, 21-vector jobs
                                after the switch to 256-QAM
sched_deficit_keep              cell of weight 2 blocked by its output ring after one 32-vector
                                job holds deficit 32 for 6,000 cycles while the other cell runs
                                47 jobs
sched_order_two_engines         72 jobs of one cell, 51 finished ahead of an older job, releases
                                and commits in issue order
sched_flush                     held 300 cycles by each of prep, jobs and drain alone
sched_fault_quarantine          no job of the faulted cell after the fault, the others keep running
sched_flush_reenable_turn       flush in the turn start, cleared in the load cycle, enabled again
                                with ``cell_clear_o``: no job issued in the next 200 cycles, and
                                the next tile is dispatched
sched_start_latency             worst 997 cycles over 40 starts with seven backlogged cells
sched_ctx_isolation             14,533 context words of 584 jobs matched the cell and tile of
                                their job, 11,178 engine cycles without a job in 2 x 30,000
sched_dwrr_fairness             worst windows 4,096, 2,048, 1,024 and 1,024 vectors with 256-vector
                                tiles (section 2.8), 3.99 cycles per vector
sched_dwrr_fairness_tile32      worst windows 4,096, 2,048, 1,024 and 1,024 vectors with 32-vector
                                tiles and a slow prep model, 4.01 cycles per vector
sched_dwrr_fairness_tile32_lead the same after a lead phase of cell 0 alone, 4.00 cycles per vector
sched_dwrr_fairness_arrival/s   worst windows 4,096, 2,048, 1,024 and 1,024 vectors on seeds 1 to 4
sched_dwrr_fairness_tile33/s    worst windows 4,096, 2,048, 1,024 and 1,024 vectors on seeds 1 to 4
sched_dwrr_fairness_tile16/s    worst windows 4,096, 2,048, 1,024 and 1,024 vectors on seeds 1 to 4,
                                7.07 cycles per vector
sched_dwrr_fairness_mixed/s     worst windows 4,096, 2,048, 1,024 and 1,024 vectors on seeds 1 to 4
=============================== ===================================================================

