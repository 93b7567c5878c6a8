Interface specification
=======================

Tupiza-IMD has one clock, ``clk``, and one active-low synchronous reset,
``rst_n``. Every port is sampled on the rising edge of ``clk``. Firmware writes
a picture's settings through APB and pushes the picture into a queue. The
block reads the source over AXI4, encodes the picture CTU by CTU and sends one
packet per CTU on each of two AXI4-Streams, one with syntax and one with the
reconstruction. The packet formats are defined in the algorithm specification
(sections Syntax stream and Reconstruction stream).

Ports
-----

=================  =====  =====  ==============================================
Port               Dir    Width  Description
=================  =====  =====  ==============================================
``clk``            in     1      clock
``rst_n``          in     1      synchronous reset, active low
``psel``           in     1      APB select
``penable``        in     1      APB enable
``pwrite``         in     1      APB write
``paddr``          in     12     APB byte address
``pwdata``         in     32     APB write data
``pstrb``          in     4      APB write strobes
``prdata``         out    32     APB read data
``pready``         out    1      APB ready
``pslverr``        out    1      APB error
``irq``            out    1      interrupt, level, active high
``arid``           out    4      always 0
``araddr``         out    40     byte address
``arlen``          out    8      beats minus one
``arsize``         out    3      always 4 (16 bytes)
``arburst``        out    2      always 1 (INCR)
``arcache``        out    4      always 4'b0011
``arprot``         out    3      always 0
``arvalid``        out    1
``arready``        in     1
``rid``            in     4      ignored
``rdata``          in     128
``rresp``          in     2
``rlast``          in     1
``rvalid``         in     1
``rready``         out    1
``syn_tdata``      out    64     syntax stream
``syn_tvalid``     out    1
``syn_tready``     in     1
``syn_tlast``      out    1      last beat of a CTU packet
``syn_tuser``      out    2      bit 0 first CTU of a picture, bit 1 abort
``rec_tdata``      out    64     reconstruction stream
``rec_tvalid``     out    1
``rec_tready``     in     1
``rec_tlast``      out    1      last beat of a CTU packet
``rec_tuser``      out    2      bit 0 first CTU of a picture, bit 1 abort
=================  =====  =====  ==============================================

Reset
-----

``rst_n`` low for one or more cycles resets every control register, empties
the queue and the ring, and drops every transfer in progress. While ``rst_n``
is low ``pready``, ``arvalid``, ``rready``, ``syn_tvalid`` and ``rec_tvalid``
are low, so no port accepts or offers a transfer. The AXI interconnect must be
reset with the block, because read data of a burst issued before the reset is
not expected afterwards. An APB access in the first cycle after ``rst_n``
rises is served normally, whether the setup phase or the access phase of the
transfer falls in that cycle.

APB
---

The subordinate follows APB4 with no wait states: ``pready`` is high in every
access phase outside reset. Reads return the register value and ignore
``pstrb``. Writes update only the byte lanes whose strobe is set. A write to
``ID``, ``VERSION``, ``STATUS``, ``PUSH_ERROR`` or ``DONE_ID`` is ignored and
completes without ``pslverr``. Address bits 1:0 are ignored, so an unaligned
address reaches the register of its word. An access to an address with no
register returns ``pslverr`` and zero read data, writes nothing, and sets
``IRQ_STATUS.UNMAPPED``.

Registers
~~~~~~~~~

=======  ==============  ======  ==========  ======================================
Offset   Name            Access  Reset       Fields
=======  ==============  ======  ==========  ======================================
0x000    ID              RO      0x54505A31  block identifier
0x004    VERSION         RO      0x00010000  version 1.0
0x008    CTRL            WO      0           bit 0 PUSH, reads as zero
0x00C    STATUS          RO      0x00000001  bit 0 IDLE, bits 6:4 QUEUED,
                                             bits 11:8 LIVE, the number of
                                             ring entries in use (queued and
                                             in flight), 0 to 10
0x010    IRQ_STATUS      W1C     0           bit 0 PIC_DONE, bit 1 PUSH_REFUSED,
                                             bit 2 UNMAPPED
0x014    IRQ_ENABLE      RW      0           same bits as IRQ_STATUS
0x018    PUSH_ERROR      RO      0           bits 2:0 reason of the last refusal
0x01C    DONE_ID         RO      0           bits 15:0 ID of the last finished
                                             picture
0x040    PIC_ID          RW      0           bits 15:0 picture ID
0x044    PIC_SIZE        RW      0           bits 12:0 width, bits 27:16 height
0x048    PIC_FORMAT      RW      0           bit 0 format (0 P010, 1 8-bit
                                             planar), bit 1 ``BD`` is 10, bit 4
                                             table bank
0x04C    PIC_QP          RW      0           bits 5:0 QP, bits 12:8 Cb offset,
                                             bits 20:16 Cr offset (signed)
0x050    BASE_Y_LO       RW      0           luma base, bits 31:0
0x054    BASE_Y_HI       RW      0           luma base, bits 39:32 in 7:0
0x058    BASE_CB_LO      RW      0           Cb or CbCr base, bits 31:0
0x05C    BASE_CB_HI      RW      0           bits 39:32 in 7:0
0x060    BASE_CR_LO      RW      0           Cr base, bits 31:0
0x064    BASE_CR_HI      RW      0           bits 39:32 in 7:0
0x068    STRIDE          RW      0           bits 15:0 luma stride, bits 31:16
                                             chroma stride, in bytes
0x06C    PIC_SEARCH      RW      0x00003540  bits 2:0 ``DEPTH_MIN``, bits 6:4
                                             ``DEPTH_MAX``, bit 8 ``TU_SPLIT``,
                                             bit 9 ``STRONG_SMOOTH``, bit 10
                                             ``ROUGH_SPLIT``, bits 15:12
                                             ``SPLIT_MARGIN``
0x070    PIC_RMD_CAP     RW      0x000AAAAA  bits ``4d + 3 .. 4d`` ``RMD_CAP[d]``
                                             for depth ``d`` in 0 to 4
0x074    PIC_RDO_COUNT   RW      0x000002FE  bits ``2d + 1 .. 2d``
                                             ``RDO_COUNT[d]``
0x078    PIC_GUARD       RW      0x0A280A28  bits 15:0 ``GUARD_SPLIT``, bits
                                             31:16 ``GUARD_FALLBACK``
=======  ==============  ======  ==========  ======================================

Bits not listed read as zero and ignore writes. Registers 0x040 to 0x078 form
the shadow set, which PUSH copies into the configuration ring, so firmware can
rewrite it at once for the next picture. The search settings in
``PIC_SEARCH`` to ``PIC_GUARD`` are defined in the algorithm specification
(Search). Their reset values search every depth with the largest lists and
RDO counts, try transform splits, narrow split decisions by rough cost with a
margin of 3/16, and place both guard limits at 2,600 nominal cycles. The
other shadow registers reset to zero, so a PUSH
straight after reset is refused for its picture size.

Rate tables
~~~~~~~~~~~

Two banks of rate tables start at 0x400 (bank 0) and 0x800 (bank 1). Each
picture names one bank in ``PIC_FORMAT``. Every entry is RW and is reset to
the default given below.

==============  ======================================================
Bank offset     Contents
==============  ======================================================
0x000 + 4q      ``LAMBDA_RDO[q]``, bits 23:0, for QP ``q`` in 0 to 51
0x100 + 4q      ``LAMBDA_RMD[q]``, bits 15:0
0x200 + 4k      bit costs ``4k`` to ``4k + 3``, cost ``4k + j`` in bits
                ``8j + 7 .. 8j``, for ``k`` in 0 to 8
==============  ======================================================

The default lambdas are ``LAMBDA_RDO[q] = round(256 * 0.57 * 2^((q - 12) / 3))``
and ``LAMBDA_RMD[q] = round(256 * sqrt(0.57 * 2^((q - 12) / 3)))``, the
intra lambda of the HEVC test model at 8 bits, which the block scales for
10-bit pictures.

======  ==================  =======  ======  ==================  =======
Index   Name                Default  Index   Name                Default
======  ==================  =======  ======  ==================  =======
0       SPLIT_CU0           16       18      LEVEL0 (``a=0``)    4
1       SPLIT_CU1           16       19      ``a=1``             40
2       PART_2NX2N          16       20      ``a=2``             64
3       PART_NXN            16       21-31   ``a=3..13``         ``80 + 16 * (a - 3)``
4       PREV_FLAG1          8        32      ``a=14``            255
5       PREV_FLAG0          24       33      ``a=15``            255
6       MPM_IDX0            16       34      LEVEL_ESC           32
7       MPM_IDX1            32       35      reserved            0
8       MPM_IDX2            32
9       REM_MODE            80
10      CHROMA_DM           8
11      CHROMA_OTHER        40
12      SPLIT_TU0           16
13      SPLIT_TU1           16
14      CBF_LUMA0           8
15      CBF_LUMA1           24
16      CBF_CHROMA0         8
17      CBF_CHROMA1         24
======  ==================  =======  ======  ==================  =======

The cost defaults are the block's own starting estimates. The entry for
``a = 14`` is 255, because ``80 + 16 * 11`` does not fit in 8 bits.

Pictures
--------

Writing 1 to ``CTRL.PUSH`` checks the shadow set and either copies it into a
free entry of the ten-entry configuration ring or refuses it. A refused PUSH
answers with ``pslverr``, sets ``IRQ_STATUS.PUSH_REFUSED`` and records its
reason in ``PUSH_ERROR``.

======  ========================================================================
Reason  Refused when
======  ========================================================================
1       four pictures are already queued, or all ten ring entries are live
2       the picture ID equals that of a queued or in-flight picture
3       width or height outside 64 to 4096 and 64 to 2160, not a multiple of
        8, QP above 51, a chroma offset outside -12 to 12, ``DEPTH_MIN`` above
        ``DEPTH_MAX``, ``DEPTH_MAX`` above 4, an ``RMD_CAP`` outside 1 to 10,
        an ``RDO_COUNT`` of 0 or above 2 at depths 0 and 4 or above 3
        elsewhere, ``GUARD_SPLIT`` above ``GUARD_FALLBACK``, or
        ``GUARD_FALLBACK`` below 2,184 (3,080 when ``DEPTH_MIN`` is 4), the
        largest reserve of a CTU plus the exit cost
4       a base or stride not a multiple of 64 bytes, or a stride shorter than a
        row (P010: ``2 * W`` for both planes, planar: ``W`` and ``W / 2``); all
        three bases are checked, ``BASE_CR`` also for P010
======  ========================================================================

When several reasons apply, ``PUSH_ERROR`` records the lowest.

An accepted PUSH takes the lowest-numbered free ring entry, whose number is
the picture's configuration tag, carried in every CTU header of the picture.
A picture is queued from its PUSH until tpz_fetch starts its first CTU, when
its entry is committed, and in flight until its last CTU has left both
streams. The entry is released, ``IRQ_STATUS.PIC_DONE`` set and ``DONE_ID``
written with the picture's ID at the clock edge one cycle after the edge at
which the later of the picture's two last beats, one on each stream, is
taken. A PUSH or W1C write at that edge sees the state before the release.
Pictures are encoded in PUSH order. At most six pictures are in flight:
the oldest queued picture is committed only while fewer than six are, so the
ring always has an entry for each of four queued pictures.
``STATUS.IDLE`` is set when nothing is queued or in flight. ``irq`` is
high while any bit of ``IRQ_STATUS`` is set together with its enable.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A PUSH is checked against the queue and ring as they were before its cycle,
  so a release in the same cycle does not make room for it, and its picture ID
  is still compared with the released one.
* A W1C write to an ``IRQ_STATUS`` bit in the cycle the block sets it leaves
  the bit set.
* A write to a shadow register in the cycle of a PUSH does not reach that
  PUSH, because the PUSH is itself a write and APB carries one write at a
  time.
* A write to a rate table entry takes effect at once and is seen by every CTU
  that reads the entry afterwards, whichever picture it belongs to.

AXI4 reads
----------

All reads are INCR bursts of 16-byte beats with ``arid`` 0, never crossing a
4 KB boundary. At most eight bursts are outstanding.
Data is expected in order, because a single ID is used. ``rready`` is high
whenever the block is out of reset and has room for the beat. The block reads
only bytes inside the picture's planes and rows, rounded out to 16-byte beats.
An error response is ignored in the current build.

Streams
-------

Both streams follow AXI4-Stream with ``tvalid``, ``tready``, ``tlast`` and
``tuser``. Once ``tvalid`` is high, ``tdata``, ``tlast`` and ``tuser`` hold
until the beat is taken. Each CTU is one packet on each stream, and packets
leave in CTU raster order, picture after picture. The two streams are
independent, and one may run ahead of the other by any number of CTUs that
the block holds.
