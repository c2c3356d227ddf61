..
   ============================================================================
   interface.rst : external behaviour of mzd_top
   ============================================================================

=========================================
Manzini-MIMO Detector: External Interface
=========================================

1. Overview
===========

``mzd_top`` is a soft-output K-best MIMO detector shared by up to eight cells.
Each cell sends tiles on a 256-bit AXI4-Stream input. A tile carries one
channel matrix and the noise variance, followed by up to 256 receive vectors
that share them. For every vector the block returns one output record on a
128-bit AXI4-Stream output. The record holds 8-bit extrinsic LLRs, the tree
permutation that was used and the vector's place in its tile. The algorithm
and its number formats are given in ``datapath.rst``.

Flow control is by credits in both directions. The block grants input credits
(in 256-bit beats of its input ring) to the sender, and the sink grants
downstream credits (in 128-bit beats) to the block. Software configures the
cells through AXI4-Lite registers.

The block has one clock (``clk_i``, 320 MHz target) and one active-low reset.

2. Build Parameters
===================

Every build parameter is carried in one ``mzd_cfg_t`` struct, passed as the
``Cfg`` parameter. The table lists its fields and the default build.

=================  ===========  =========  ===============================
Field              Name         Default    Range
=================  ===========  =========  ===============================
``num_cells``      NUM_CELLS    8          1 to 8
``nr_max``         NR_MAX       16         4 to 16
``k_max``          K_MAX        16         4 to 32
``num_engines``    NUM_ENGINES  2          1 to 4
=================  ===========  =========  ===============================

The input memory holds 1,024 beats of 256 bits and the output memory 1,024
beats of 128 bits in every build. Both are partitioned into per-cell rings by
register.

3. Ports
========

The bus ports are packed structs whose types are parameters of ``mzd_top``
(defaults in ``mzd_pkg``). The table lists the ports.

==================  =====  ========================  ==========================================
Port                Dir    Type                      Function
==================  =====  ========================  ==========================================
``clk_i``           in     logic                     Clock
``rst_ni``          in     logic                     Reset, active low, asynchronous assert
``in_req_i``        in     ``mzd_axis_in_req_t``     Input stream: TVALID, TDATA[255:0], TDEST[3:0], TLAST
``in_rsp_o``        out    ``mzd_axis_in_rsp_t``     Input stream TREADY
``credit_req_o``    out    ``mzd_credit_req_t``      Input credit message: valid, cell_id[3:0], beats[10:0], init
``credit_rsp_i``    in     ``mzd_credit_rsp_t``      Input credit message ready
``out_req_o``       out    ``mzd_axis_out_req_t``    Output stream: TVALID, TDATA[127:0], TDEST[3:0], TLAST
``out_rsp_i``       in     ``mzd_axis_out_rsp_t``    Output stream TREADY
``dcredit_req_i``   in     ``mzd_dcredit_req_t``     Downstream credit message: valid, cell_id[3:0], beats[10:0]
``dcredit_rsp_o``   out    ``mzd_dcredit_rsp_t``     Downstream credit message ready
``axil_req_i``      in     ``mzd_axil_req_t``        AXI4-Lite request channels (AW, W, B ready, AR, R ready)
``axil_rsp_o``      out    ``mzd_axil_rsp_t``        AXI4-Lite response channels (AW/W/AR ready, B, R)
``irq_o``           out    logic                     Interrupt, level, active high
==================  =====  ========================  ==========================================

Every channel transfers in a cycle in which both its valid and its ready are
high at the rising edge of ``clk_i``. A source holds valid and its payload
stable until the transfer. A field wider than its value is zero on output and
ignored on input unless a section below says otherwise. Byte ``n`` of a data
bus is ``tdata[8n+7:8n]``, and multi-byte fields are little-endian.

4. Reset
========

``rst_ni`` is asserted asynchronously and released synchronously inside the
block. While ``rst_ni`` is low and at the first three rising edges of ``clk_i``
after it rises, every ready and valid output is low (``in_rsp_o.tready``,
``credit_req_o.valid``, ``out_req_o.tvalid``, ``dcredit_rsp_o.ready`` and the
AXI4-Lite ``aw_ready``, ``w_ready``, ``ar_ready``, ``b_valid``, ``r_valid``),
so no port accepts or offers a transfer. The first transfer on any port can
take place at the fourth rising edge, because the release passes through a
two-stage synchronizer and the readies are held low by registers. The AXI4-Lite
readies ``aw_ready``, ``w_ready`` and ``ar_ready`` rise after the third edge,
as the stream and credit readies do, so an access that the master holds valid
across the release of reset transfers at the fourth rising edge and completes
normally.

After reset every cell is DISABLED, every register holds its reset value,
every downstream credit count is 0, both memories are logically empty and no
credit message is pending. Input credits are not granted again until a cell
is enabled.

A reset of the block alone ends every transfer in flight without completing
it. A record being sent is cut, with TVALID falling and no TLAST, and a
credit message that was offered is withdrawn. An AXI4-Lite access whose
address was accepted before the reset gets no response, and input beats
taken before it are lost. The neighbours must therefore be reset with the
block or be idle when reset is asserted. The sender must have stopped all
traffic (section 6.2). Software must have flushed every enabled cell and
waited for its output to drain, and it must have no access outstanding. The
sink must discard a record that it holds without TLAST. After the reset the
sink must grant downstream credits again (section 7.3) or software must load
them through ``DCREDIT`` (section 10).

5. Input Stream
===============

5.1 Beats and Packets
---------------------

TDEST selects the cell. ``in_rsp_o.tready`` is high in every cycle outside
reset, so the stream is never back-pressured and the input credits are the
only flow control. Every cell receives a sequence of tiles. A tile is one
header packet followed by the number of vector packets that its header
declares. Every packet ends with TLAST on its last beat.

5.2 Tile Header Packet
----------------------

The header packet is one header beat followed by ``ceil(Nr*Nt/8)`` beats of
H. The table gives the header beat.

=======  ========================  ==============================================
Bytes    Field                     Rule
=======  ========================  ==============================================
0        Nt                        1 to 4
1        Nr                        1 to NR_MAX
2-3      vector count              1 to 256
4        flags                     bit 0 PRIORS, bit 1 REUSE_ORDER, bits 7:2 zero
5        prior record length       0 to 2 beats, at least 1 if PRIORS or REUSE_ORDER
6-7      tile tag                  any, returned in every record of the tile
8-11     sigma^2                   unsigned, 16 fractional bits, per real dimension
12-31    reserved                  ignored
=======  ========================  ==============================================

A header that breaks a rule of the table faults the cell (section 9). Entry
``e = t*Nr + r`` of H (row ``r``, column ``t``, so layer-major) is placed in
32-bit lane ``e % 8`` of H beat ``e / 8``. Lanes beyond the last entry are
ignored. Each entry holds I in bits [15:0] and Q in bits [31:16], both signed
16-bit with 11 fractional bits.

sigma^2 of zero is accepted. Results are specified only for sigma^2 of at least
2^-8 (``0x0000_0100``).

5.3 Vector Packet
-----------------

A vector packet is ``ceil(Nr/8)`` beats of y, entry ``r`` in lane ``r % 8`` of
beat ``r / 8`` in the H entry format, followed by the prior record of the
declared length. The packet is ``ceil(Nr/8) + length`` beats long.

The table gives the prior record.

=======  ======================================================================
Bytes    Field
=======  ======================================================================
0-2      saved permutation (section 8.1), used when REUSE_ORDER is set
3 ..     one prior LLR per bit in output bit order (section 8.2)
=======  ======================================================================

Prior bytes beyond the record read as 0. When PRIORS is clear every prior is 0
whatever the record holds, and when REUSE_ORDER is clear the permutation is
computed and bytes 0-2 are ignored.

6. Input Credits
================

6.1 Credit Messages
-------------------

The block is the source of the credit port. A message carries the cell, a
beat count and the init flag. It transfers on ``credit_req_o.valid`` and
``credit_rsp_i.ready``. While ready is low the message waits, and beats
freed meanwhile are held by the block and sent in later messages, never lost.

Enabling a cell sends exactly one init message for it, with ``beats`` equal
to the cell's input ring size. The sender sets the cell's count to that value.
Every later message for the cell has init clear and adds ``beats`` to the
count. Beats are freed in ring order once the logic has read them. The beats
of a tile header are freed together with the first job of the tile, so a
sender can hold back a whole header packet's worth of credit for a while.

6.2 Sender Rule
---------------

The sender sends one beat per credit and decrements the cell's count with
every beat. A beat sent without a credit is an overrun (section 9). The
sender must stop a cell's traffic before it flushes or disables the cell or
resets the block. It keeps taking credit messages during the flush, because
the flush does not complete before the cell's init message has been taken,
even when the cell was enabled only just before. A sender that holds ready
low therefore keeps the cell FLUSHING, and software sees the flush complete
later.

Once the flush has completed (``STATE`` reads DISABLED), no init message of
the cell is waiting, so the cell's next init message is the one sent by its
next enable, with the ring size of that enable. The sender then sets the
cell's count to zero, ignores the cell's messages until that init message
and may resume after it. Messages of the cell taken between the start of
the flush and its completion, init messages included, count for nothing.
Beats that break this rule are dropped or fault that cell alone, and a flush
recovers the cell.

A sender that keeps the rule can always send a whole tile, because the
smallest accepted input ring holds the largest header packet plus the largest
vector packet and beats are returned as tiles are processed.

7. Output Stream
================

7.1 Output Record
-----------------

Every vector of every tile produces exactly one record of
``ceil((8 + nbits)/16)`` beats with TLAST on the last beat, where ``nbits =
Nt * 2b`` and ``b`` is the number of bits per axis used. TDEST carries the
cell. At Nt = 4 a record is 1 beat at QPSK, 2 beats at 16- and 64-QAM and 3 at
256-QAM. The table gives the record.

=======  ======================================================================
Bytes    Field
=======  ======================================================================
0-2      permutation used (24-bit, section 8.1)
3        status: bit 0 PIVOT, bit 1 PERM, bits 7:2 zero
4        vector index in the tile (0 to 255)
5        bits 1:0 bits per axis - 1, bits 3:2 Nt - 1, bits 7:4 zero
6-7      tile tag
8 ..     nbits LLRs in output bit order, then zero bytes to the end of the record
=======  ======================================================================

A vector flagged PIVOT or PERM has every LLR byte 0. A PERM vector carries
the saved permutation as received and has PIVOT clear, because no
factorization is defined for it. A PIVOT vector carries the permutation that
was used.

7.2 Order and Arbitration
-------------------------

A cell's records leave in the order of its input vectors, with no record lost
or duplicated, whichever engines served them, and the beats of one record are
never interleaved with another record. Records of different cells leave in
the order in which their jobs were issued. A cell without the downstream
credits of its next record, or whose next record waits for a buffer write, is
passed over and keeps its place. A cell with more than two jobs waiting sends
the jobs after its second together with the second ("Manzini-MIMO Detector:
Datapath", section 7.6).

7.3 Downstream Credits
----------------------

The sink is the source of the downstream credit port. A message carries the
cell and a beat count and is added to that cell's 16-bit count. The count
saturates at 65,535, and a message that would pass it sets ``DCREDIT_OVF``.
``dcredit_rsp_o.ready`` is high in every cycle outside reset. Messages for a
cell at or above NUM_CELLS are accepted and ignored. Messages for a DISABLED
cell are added as usual, and every count survives a flush.

A record is started only while its cell holds at least the record's beats,
and those beats are deducted from the count when the drain selects the
record. That is one cycle or more before the record's first beat is offered,
and more while earlier beats wait in the output queue under TREADY low, so a
``DCREDIT`` read can show the deduction before the first beat appears. A
credit message accepted in the same cycle as a deduction is added
to the result, then the sum saturates, so neither is lost. Records are then
sent under ordinary TREADY backpressure. Software can read each count in
``DCREDIT`` and load it while the cell is DISABLED, for example after a
reset of the block alone. A load and a credit message for the same cell in
the same cycle give the loaded value plus the message.

8. Data Conventions
===================

8.1 Permutation
---------------

A permutation is 8 entries of 3 bits in a 24-bit field, entry ``i`` in bits
``[3i+2:3i]``. Entry ``i`` is the real dimension searched at tree level ``i``
(level 0 first, most reliable). Dimension ``d < Nt`` is the real part of layer
``d`` and ``d >= Nt`` is the imaginary part of layer ``d - Nt``. Entries
``i >= 2*Nt`` hold ``i``. In complex ordering mode each layer's I dimension
comes directly before its Q dimension.

A saved permutation is valid only if its entries ``0 .. 2*Nt-1`` are a
permutation of ``0 .. 2*Nt-1`` and the entries above are the identity.

8.2 Bits and LLRs
-----------------

Constellations are Gray-coded square QAM with ``b`` bits per axis (1 to 4).
A symbol carries its first ``b`` bits on I and the last ``b`` on Q. Bit ``k``
of a vector is bit ``j`` of layer ``t`` with ``k = t*2b + j``. This output bit
order is used for prior LLRs and output LLRs alike, whatever the permutation.

An LLR is a signed 8-bit value with 2 fractional bits (-32.0 to +31.75).
Positive means that bit 0 is more likely. Output LLRs are extrinsic, so the
prior of the bit has been subtracted, except for a bit that has no
counter-hypothesis in the final list, which gets the cell's clip value with
the sign of the best candidate's bit.

9. Errors
=========

Errors are handled per cell, and no error in one cell changes another cell's
records or stalls its traffic. The table lists each error and the block's
action.

======================================  ========================  ===================  ======================
Error                                   Action                    Status bit           Cell state after
======================================  ========================  ===================  ======================
Beat for an ACTIVE cell without credit  beat dropped              cell OVERRUN         FAULTED
Beat for a DISABLED cell                beat dropped              cell DROP            DISABLED
Beat for a FAULTED or FLUSHING cell     beat dropped              none                 unchanged
Beat with TDEST >= NUM_CELLS            beat dropped              global DROP          not applicable
Header field out of range               parsing stops             cell FORMAT          FAULTED
TLAST early or missing                  parsing stops             cell FORMAT          FAULTED
Pivot below the floor                   vector flagged            cell PIVOT           ACTIVE
Saved permutation invalid               vector flagged            cell PERM            ACTIVE
Downstream credit count overflow        count saturates           cell DCREDIT_OVF     ACTIVE
Refused register write                  SLVERR, nothing changes   none                 unchanged
======================================  ========================  ===================  ======================

A FAULTED cell drops all its input and starts no new jobs. Jobs already
dispatched finish and their records are sent as downstream credits allow.
Records of complete vectors received before the fault may also be produced,
in order, up to the end of the last job that was dispatched. Vectors that
were not dispatched produce no record. The cell is recovered by a flush
(section 10.4).

The ``ERRORS`` counter of a cell counts one for every flagged vector, every
beat dropped with OVERRUN or DROP status and every entry into FAULTED. A beat
that causes an overrun therefore counts two. The cell's beats after that beat
are dropped without status or count, as for a FAULTED cell, even in the cycles
before ``STATE`` reads FAULTED. Beats dropped silently while the cell is
FAULTED or FLUSHING are not counted.

10. Registers
=============

10.1 Map
--------

The registers are 32 bits wide on a 12-bit byte address. Global registers are
placed at 0x000 and the registers of cell ``c`` at ``0x100 + 0x40*c``. Address
bits [1:0] are ignored. The table lists the global registers.

=======  ===============  ======  ===============  ============================================================
Offset   Name             Access  Reset            Fields
=======  ===============  ======  ===============  ============================================================
0x000    ID               RO      0x4D5A_0100      [7:0] MINOR, [15:8] MAJOR, [31:16] 0x4D5A
0x004    BUILD            RO      build            [7:0] NUM_CELLS, [15:8] NR_MAX, [23:16] K_MAX, [31:24] NUM_ENGINES
0x008    PIVOT_FLOOR      RW      0x0000_0100      [31:0] floor, 16 fractional bits, in Gram matrix units
0x00C    IRQ_ENABLE       RW      00                [7:0] cell ``c``, [8] global DROP
0x010    IRQ_STATUS       RO      00                [7:0] cell ``c`` has a STATUS bit set, [8] GLOBAL_STATUS.DROP
0x014    GLOBAL_STATUS    W1C     00                [0] DROP
=======  ===============  ======  ===============  ============================================================

This release is version 1.0, so ``ID`` reads ``MAJOR = 1`` and ``MINOR = 0``.
The default build reads ``BUILD = 0x0210_1008``. ``irq_o`` is the OR of the bits of
``IRQ_STATUS & IRQ_ENABLE``.

The table lists the registers of one cell, at offsets from the cell's base.

=======  ========  ======  ==========  ============================================================
Offset   Name      Access  Reset       Fields
=======  ========  ======  ==========  ============================================================
0x00     CTRL      RW      0           [0] ENABLE, [1] FLUSH
0x04     STATE     RO      0           [1:0] 0 DISABLED, 1 ACTIVE, 2 FAULTED, 3 FLUSHING
0x08     MOD       RW      0           [1:0] bits per axis - 1 (0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM)
0x0C     K         RW      K_MAX       [5:0] list size, 1 to K_MAX
0x10     ORDER     RW      0           [0] 1 complex ordering mode, 0 real
0x14     CLIP      RW      12          [6:0] clip magnitude, LLR format (12 is 3.0)
0x18     WEIGHT    RW      1           [2:0] scheduling weight, 1 to 4
0x1C     IN_RING   RW      0           [9:0] base beat, [26:16] size in beats
0x20     OUT_RING  RW      0           [9:0] base beat, [26:16] size in beats
0x24     DCREDIT   RW      0           [15:0] downstream credit count
0x28     STATUS    W1C     0           [0] OVERRUN, [1] DROP, [2] FORMAT, [3] PIVOT, [4] PERM, [5] DCREDIT_OVF
0x2C     SERVED    RO      0           [31:0] vectors whose records were sent, wrapping
0x30     ERRORS    RO      0           [31:0] error count (section 9), saturating
=======  ========  ======  ==========  ============================================================

Bits outside the listed fields read 0 and are ignored on write. ``CTRL.ENABLE``
reads 1 while the cell is ACTIVE or FAULTED and ``CTRL.FLUSH`` reads 1 while it
is FLUSHING. ``DCREDIT`` reads the live count. ``SERVED`` counts a vector when
the last beat of its record is sent.

10.2 Access Rules
-----------------

Write strobes are honoured. A write merges its enabled bytes into the current
value, and every check below is made on the merged value. A write with no
strobe bit set changes nothing and returns OKAY, unless the table below
refuses the access by its register or by the cell state.
A W1C register clears the bits that are written 1 in enabled bytes. Only the
bits of a field are checked, so bits outside the fields never cause a refusal.

The table lists the accesses that get SLVERR. Each leaves every register and
the cell unchanged.

===========================================================  ==========================
Access                                                       Read data
===========================================================  ==========================
Read or write of an unmapped address                         0
Read or write of a cell register for ``c >= NUM_CELLS``      0
Write to ID, BUILD, IRQ_STATUS, STATE, SERVED or ERRORS      not applicable
K written 0 or above K_MAX                                   not applicable
WEIGHT written 0 or above 4                                  not applicable
IN_RING or OUT_RING written while the cell is not DISABLED   not applicable
IN_RING or OUT_RING written with base + size above 1024      not applicable
DCREDIT written while the cell is not DISABLED               not applicable
ENABLE 1 on a DISABLED cell whose rings fail a check         not applicable
ENABLE 1 on a FLUSHING cell                                  not applicable
===========================================================  ==========================

The enable checks refuse rings that leave the memory (base + size > 1024),
overlap a ring of the same kind of any cell that is not DISABLED, or are
smaller than the minimum. The input minimum is the largest header packet plus
the largest vector packet, ``1 + ceil(NR_MAX*4/8) + ceil(NR_MAX/8) + 2`` beats
(13 at NR_MAX = 16). The output minimum is 3 beats.

AW and W can arrive in either order. One write and one read can be
outstanding. The readies and the responses are driven from registers, so no
input of the port reaches an output within a cycle (the AMBA AXI
specification, section A3.1.1). A channel accepts no new address or write
data while the response of its previous access is valid, which includes the
cycle in which that response transfers, and accepts them again from the next
cycle. A write is applied in the cycle after its address and data have both
been accepted, and its response is valid from the cycle after that. A read
response is valid two cycles after its address is accepted. When a read and a
write are both accepted in one cycle the write is applied first, so the read
returns the written value one cycle later. With every response taken in its
first cycle, each channel takes one access every three cycles.

10.3 Enable and Configuration
-----------------------------

The table gives the effect of a ``CTRL`` write with enabled byte 0 in each
state.

==============  ===========================  =======================================
State           ENABLE 1, FLUSH 0            ENABLE 0 or FLUSH 1
==============  ===========================  =======================================
DISABLED        checks rings, then ACTIVE     no change
ACTIVE          no change                    flush starts (FLUSHING)
FAULTED         no change                    flush starts (FLUSHING)
FLUSHING        no change                    no change
==============  ===========================  =======================================

A write of ENABLE 1 with FLUSH 1 to a DISABLED cell enables it. An enable
empties the cell's input ring and parser, sends the init credit message and
makes the cell ACTIVE. The other cells are not affected.

MOD, K, ORDER and CLIP are read by the block when it dispatches a job (a run
of up to 32 vectors of one tile) and stay fixed for that job. Every vector
therefore uses one consistent set, and a write reaches every job dispatched
after its write response. Whether a job dispatched while the write is in
progress sees the old or the new value is free, so software that needs a
clean change should change these registers between tiles while the cell has
no vector outstanding. Byte 5 of each record shows the modulation used.
WEIGHT applies from the cell's next scheduling turn. The input ring must hold
the work that the weight lets a cell have in flight (about 32 x weight vector
packets plus one header packet) for the cell to receive its full share.

10.4 Flush
----------

A flush starts from ``CTRL`` (section 10.3). The cell is FLUSHING until no
unit holds work of the cell and no record of it is partly sent. Jobs already
dispatched finish, and a record already started is completed on the output
stream. All unsent records, stored input, parser state and pending input
credits of the cell are then discarded, the cell becomes DISABLED and its
downstream credit count is kept. Status bits and counters are kept. Beats
that arrive during the flush are dropped (section 9), which is why the sender
must stop first. The flush also waits until the cell's init message has been
taken on the credit port (section 6.2). Software polls ``STATE`` for DISABLED
before it changes the rings or enables the cell again, and then tells the
sender that the flush has completed.

11. Collisions
==============

The table gives the outcome wherever two requests meet on one register,
count or resource in the same cycle.

=====================================================  ====================================================================
Requests                                               Outcome
=====================================================  ====================================================================
AXI4-Lite read and write in one cycle                  write first, the read returns the new value
Write of MOD, K, ORDER or CLIP and a job dispatch      old or new value for that job, free; always one value per job
Write of WEIGHT and a scheduling turn                  old or new value for that turn, free
Flush start and a beat for the cell                    beat dropped; if accepted earlier it is discarded by the flush
Flush start and a job dispatch for the cell            the job completes and its records are sent or discarded whole
Downstream credit message and a record deduction       both applied, then saturation
DCREDIT load and a credit message for the cell         loaded value plus the message
DCREDIT write while the cell is not DISABLED           SLVERR, count unchanged
STATUS W1C and a new event on the same bit             bit stays set
GLOBAL_STATUS W1C and a new DROP                       bit stays set
Two cells with a sendable record                       the record of the job issued first
Freed input beats while a credit message waits         held and sent in a later message
Init message of a cell taken and a beat of the cell    the beat is counted against the init message's count, no overrun
Write of PIVOT_FLOOR and vectors in flight             each pivot check reads the floor of its own cycle, so the pivots of
                                                       one vector can be checked against the old and the new value
=====================================================  ====================================================================

A clean change of ``PIVOT_FLOOR`` is made while no cell has a vector
outstanding, for example with every cell DISABLED or between tiles with
every cell's output drained.
