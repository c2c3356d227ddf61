..
   ============================================================================
   ldpc_interface.rst : LDPC decoder ports, packets, registers and errors
   ============================================================================

=======================================
Manzini-MIMO LDPC Decoder: Interface
=======================================

1. Overview
===========

``mzd_ldpc_top`` decodes 5G NR LDPC code blocks. One input packet carries
one code block: a descriptor beat, the stored soft buffer with HARQ_IN, and
the channel LLRs. For every packet the decoder returns, in input order, a
status packet with the hard bits, then a soft packet with SOFT_OUT and a
HARQ packet with HARQ_OUT. The code facts and decoding rules are given in
"Manzini-MIMO LDPC Decoder: Datapath". The decoder has one clock and one
active-low asynchronous reset, released inside the block through a
two-stage synchronizer.

2. Ports
========

The table lists the ports of ``mzd_ldpc_top``. The stream and register ports
are structs given as type parameters, with the defaults of ``mzd_ldpc_pkg``.

==================  =========  ====================================================
Port                Direction  Contents
==================  =========  ====================================================
clk_i               in         clock
rst_ni              in         asynchronous reset, active low
axis_in_req_i       in         input stream: tvalid, tdata (256 bits), tlast
axis_in_rsp_o       out        tready
axis_out_req_o      out        output stream: tvalid, tdata (256 bits), tdest (2 bits), tlast
axis_out_rsp_i      in         tready
axil_req_i          in         AXI4-Lite requests, 12-bit addresses, 32-bit data
axil_rsp_o          out        AXI4-Lite responses
irq_o               out        level interrupt, any enabled sticky status bit
==================  =========  ====================================================

The build has one parameter, ``Cfg.zmax`` (384 by default), the largest
lifting size.

LLRs are 8-bit two's complement with 2 fractional bits, positive for bit 0.
A beat carries 32 LLRs, LLR i of a section in byte i mod 32 of beat i / 32.
Every section starts on a new beat. Input padding is ignored and output
padding is zero.

3. Input Packet
===============

3.1 Descriptor
--------------

The first beat of a packet is the descriptor. Bits not listed are ignored.

=========  =====  ====================================================================
Bits       Field  Rule
=========  =====  ====================================================================
15:0       TAG    returned in the status beat
16         BG     0 for base graph 1, 1 for base graph 2
17         HARQ   HARQ_IN: the stored buffer follows the descriptor
18         HOUT   HARQ_OUT: a HARQ packet is returned
19         SOFT   SOFT_OUT: a soft packet is returned
20         ET     early termination after a clean iteration
22:21      CRC    0 none, 1 CRC24A, 2 CRC24B, 3 CRC16
28:24      ITER   iteration count, 1 to 31, reduced to the ITER_CAP register
40:32      Z      a lifting size of the standard, at most ZMAX
53:48      M      layers decoded, 4 to 46 for BG1 and 4 to 42 for BG2
77:64      F      filler bits, below (kb - 2) Z (kb 22 for BG1, 10 for BG2)
94:80      NCB    circular buffer size, (kb - 2) Z to N (66 Z or 50 Z)
97:96      RV     redundancy version
144:128    E      channel LLRs, 1 to 131,071
=========  =====  ====================================================================

A descriptor is taken only while CTRL.ENABLE is set. The OFFSET register and
the capped iteration count are latched with it, so a register change takes
effect at the next descriptor.

3.2 Sections
------------

With HARQ_IN, the stored buffer follows: Ncb - F LLRs, the buffer positions
0 to Ncb - 1 without the fillers, in ceil((Ncb - F) / 32) beats. The E
channel LLRs follow in ceil(E / 32) beats, in the order of e_k. TLAST is set
on the last beat and on no other. A stored value of -128 is taken as -127.

4. Output Packets
=================

The packets of one block leave in the order status, soft, HARQ, and blocks
leave in the order of their descriptors. TDEST names the packet and holds
its value on every beat of it. TLAST is set on the last beat of every
packet and on no other.

=====  ======  ==================================================================
TDEST  Packet  Contents
=====  ======  ==================================================================
0      status  the status beat, then K' = K - F hard bits from bit 0 of the next beat
1      soft    E LLRs sat8(APP - CH) in the order of e_k, repeated positions repeated
2      HARQ    the combined buffer CH, Ncb - F LLRs in the stored-buffer order
=====  ======  ==================================================================

Hard bit n (codeword bit n, n below K') is bit n mod 256 of hard-bit beat
n / 256. The status beat holds the fields below, the other bits zero.

=======  ===========  =============================================================
Bits     Field        Meaning
=======  ===========  =============================================================
15:0     TAG          the descriptor's tag
20:16    ITERATIONS   iterations run
21       PARITY       the last iteration was clean
22       CRC_OK       a CRC type was given and the hard bits leave a zero remainder
24       DESC         the descriptor broke a rule
25       LENGTH       the packet's TLAST was not on its declared last beat
45:32    K            K', the number of hard bits that follow
=======  ===========  =============================================================

A packet with DESC or LENGTH returns its status beat alone. TLAST is set
on it, and ITERATIONS, PARITY, CRC_OK and K are zero.

5. Errors
=========

A bad packet never stalls the decoder or changes another block's result.

==========================  ====================================================================
Error                       Outcome
==========================  ====================================================================
Descriptor outside a rule   the packet is discarded through its TLAST; status with DESC
TLAST before the last beat  the block is discarded; status with LENGTH; the next beat is a descriptor
No TLAST on the last beat   the block is discarded, then beats up to the next TLAST; status with LENGTH
==========================  ====================================================================

A missing TLAST makes the decoder drop the beats up to the next TLAST,
which usually ends the next packet. That packet is lost without a status,
because no framing rule can recover it. A block whose parity or CRC fails is
no error and is returned with its status.

6. Registers
============

6.1 Map
-------

Registers are 32 bits wide at word addresses. Address bits 1:0 and the
protection bits are ignored. An access to an unmapped address or a write to
a read-only one returns SLVERR and changes nothing. Reads of unmapped
addresses return zero. The table lists the registers.

=======  ===========  ======  ========  ===================================================
Offset   Name         Access  Reset     Fields
=======  ===========  ======  ========  ===================================================
0x000    ID           RO      see text  31:16 mark 0x4C44, 15:8 major 0, 7:0 minor 1
0x004    BUILD        RO      ZMAX      8:0 ZMAX
0x008    CTRL         RW      0         0 ENABLE
0x00C    OFFSET       RW      2         2:0 min-sum offset in steps of 0.25
0x010    ITER_CAP     RW      31        4:0 largest iteration count, 1 to 31
0x014    STATUS       RW1C    0         0 DESC, 1 LENGTH, 2 BLOCK (a status beat was sent)
0x018    IRQ_ENABLE   RW      0         2:0 as STATUS
0x020    BLOCKS       RO      0         blocks returned without an error
0x024    FAILED       RO      0         of those, blocks without PARITY, or with CRC_OK clear
                                        under a CRC type
0x028    ITERATIONS   RO      0         iterations run by those blocks, summed
0x02C    DISCARDED    RO      0         packets returned with DESC or LENGTH
=======  ===========  ======  ========  ===================================================

A write of 0 to ITER_CAP returns SLVERR and changes nothing. A STATUS bit
that is set in the cycle of its clear stays set. The counters wrap at 2^32.
``irq_o`` is high while any STATUS bit is set whose IRQ_ENABLE bit is set.

6.2 Write Strobes
-----------------

Write strobes are honoured per byte. A write merges the bytes whose strobe
is set into the current value, and the refusal of an ITER_CAP of 0 is
decided on the merged value. The table gives the effect of a write on one
byte of a register.

======  ===============================  ==============================
Access  Byte with its strobe set         Byte with its strobe clear
======  ===============================  ==============================
RW      takes the written byte           keeps its value
RW1C    bits written 1 are cleared       no effect
RO      none, the write returns SLVERR   none, the write returns SLVERR
======  ===============================  ==============================

Every field lies in byte 0. A write with WSTRB[0] clear to a writable
register therefore changes no register and returns OKAY, and this includes
a write of 0 to ITER_CAP.

6.3 Access Order
----------------

AW and W can arrive in either order or together. An address or data beat
that arrives alone is held, and the write is made at the clock edge that
accepts the second of the two. Its response is valid from the next cycle, as
is the response of a read. The readies and the responses are driven from
registers, so no input of the port reaches an output within a cycle (the
AMBA AXI specification, section A3.1.1). A channel accepts no new access
while the response of its previous access is valid, which includes the cycle
in which that response transfers, and accepts again from the next cycle.
With every response taken in its first cycle, each channel takes one access
every two cycles. A read accepted at the edge that completes a write returns
the value from before the write.

7. Flow Control and Reset
=========================

The input stream holds TREADY low for a descriptor while CTRL.ENABLE is
clear. It takes the descriptor beat otherwise, and then holds TREADY low
until a bank is free for the block and while the decoder makes up the
missing beats of a short packet. Output back-pressure stalls the output
unit only; decoding finishes its block and waits. Results never depend on
either.

The reset clears every control state and loses any block in flight. While
the internal reset is asserted and for one cycle after its release, TREADY,
TVALID and every AXI4-Lite ready and valid are low, and the first transfer
after that is served.

A reset of the block alone ends every transfer in flight without completing
it. An output packet being sent is cut, with TVALID falling and no TLAST. An
AXI4-Lite access whose address or write data was accepted before the reset
gets no response. The input stream starts again at a packet boundary, so the
first beat taken after the reset is parsed as a descriptor, even when the
sender was in the middle of a packet. The neighbours must therefore be reset with
the block or be idle when reset is asserted. The sender must be at a packet
boundary with nothing offered, the register master must have no access
outstanding, and the sink must discard an output packet that it holds
without TLAST.
