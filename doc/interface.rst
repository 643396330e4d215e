..
   ==========================================================================
   interface.rst
   Ports, timing and registers of zf_top
   ==========================================================================

###################################
Zapalerin-FEC interface
###################################

1. Ports
========

zf_top has one clock and one synchronous active-low reset. Every input is
sampled on the rising edge of ``i_clk`` and every output changes after it. The
data buses have a valid strobe and no backpressure. On every 320-bit bus, bit
319 carries the first line bit. The ports are listed in the next table.

.. table:: Ports of zf_top

   ====================  =====  =====  ===================================================
   Port                  Dir    Width  Description
   ====================  =====  =====  ===================================================
   i_clk                 in     1      Clock, 425 MHz
   i_rst_n               in     1      Synchronous reset, active low
   i_line_rx_valid       in     1      Line receive word valid
   i_line_rx_data        in     320    Scrambled OTU4 stream at any bit offset
   o_rx_valid            out    1      Client receive word valid
   o_rx_data             out    320    Corrected, descrambled row word, FEC columns zero
   o_rx_sof              out    1      Word 0 of frame row 0
   o_rx_in_frame         out    1      The word was received in frame with the multiframe locked
   i_tx_valid            in     1      Client transmit word valid
   i_tx_data             in     320    Aligned row word, FEC columns ignored
   i_tx_sof              in     1      Word 0 of frame row 0
   o_line_tx_valid       out    1      Line transmit word valid
   o_line_tx_data        out    320    Framed, encoded and scrambled OTU4 stream
   i_psel                in     1      APB select
   i_penable             in     1      APB enable
   i_pwrite              in     1      APB write
   i_paddr               in     12     APB byte address
   i_pwdata              in     32     APB write data
   o_prdata              out    32     APB read data
   o_pready              out    1      APB ready, always high
   o_pslverr             out    1      APB error response
   o_irq                 out    1      Interrupt, level, active high
   ====================  =====  =====  ===================================================

2. Timing
=========

2.1 Receive
-----------

The line receive bus accepts a word in every cycle with ``i_line_rx_valid``
high. Output word ``k`` (the aligned word ``k`` of the specification, after
every correction) is presented with ``o_rx_valid`` exactly ``RX_LATENCY``
cycles after the cycle in which line word ``k + 2652`` was accepted. The
client valid pattern is therefore the line valid pattern delayed by a fixed
number of cycles, once 2,652 words have been accepted after reset. The value
of ``RX_LATENCY`` is given in section 5.

2.2 Transmit
------------

The client transmit bus accepts a word in every cycle with ``i_tx_valid``
high. Words before the first ``i_tx_sof`` after reset are dropped. Client
word ``k``, counted from the first start of frame, leaves the line transmit bus
``TX_LATENCY`` cycles after client word ``k + 816`` was accepted.

2.3 APB
-------

The APB port is an APB3 slave with no wait states. Read data is taken in the
setup phase and held until the next read. A write takes effect at the end
of its access phase. A snapshot write copies the counters in time for a read
in the very next transfer. An access to an address
that is not mapped, a write to a read-only register and a read of a write-only
register end with ``o_pslverr`` high and change nothing.

3. Registers
============

The registers are 32 bits wide at byte addresses. The next table lists them.
Bits that are not listed read as zero and ignore writes.

.. table:: Register map

   =======  ==========  ======  ===========  ================================================
   Address  Name        Access  Reset        Fields
   =======  ==========  ======  ===========  ================================================
   0x000    ID          RO      0x5A460100   See table ID fields
   0x004    CTRL        RW      0x0000007D   See table CTRL fields
   0x008    LOF_TIME    RW      0x00000A09   [15:0] OOF time to LOF, in frame periods.
                                             A value of 0 acts as 1.
   0x00C    STATUS      RO      0x00000002   See table STATUS fields
   0x010    IRQ_STATUS  W1C     0x00000000   Interrupt causes, see table IRQ fields
   0x014    IRQ_ENABLE  RW      0x00000000   Enable per cause, same bits
   0x018    SNAPSHOT    WO      n/a          [0] write 1 to take a counter snapshot
   0x01C    INT_ERROR   W1C     0x00000000   Internal error causes, see table INT_ERROR fields
   0x100    COUNTER     RO      0x00000000   16 counter snapshots, at 0x100 + 4i
   =======  ==========  ======  ===========  ================================================

The identifier fields are listed in the next table.

.. table:: ID fields

   ======  =======  ======  =========================================
   Bits    Name     Value   Description
   ======  =======  ======  =========================================
   31:16   BLOCK    0x5A46  Block identifier
   15:8    MAJOR    1       Major version
   7:0     MINOR    0       Minor version
   ======  =======  ======  =========================================

The control fields are listed in the next table.

.. table:: CTRL fields

   ======  =============  =====  ====================================================
   Bits    Name           Reset  Description
   ======  =============  =====  ====================================================
   0       DECODE_EN      1      Decode admitted blocks
   3:1     ITERATIONS     6      Iterations per block, 1 to 6. A write of 0 is stored
                                 as 1 and a write of 7 as 6.
   4       DESCRAMBLE_EN  1      Descramble the receive stream
   5       SCRAMBLE_EN    1      Scramble the transmit stream
   6       TX_FEC_EN      1      Insert the FEC area. When low it is sent as zeros.
   ======  =============  =====  ====================================================

The status fields are listed in the next table.

.. table:: STATUS fields

   ====  =========  ===========================================================
   Bit   Name       Description
   ====  =========  ===========================================================
   0     IN_FRAME   Receive frame alignment in frame
   1     OOF        Receive out of frame
   2     LOF        Receive loss of frame
   3     MFAS_LOCK  Receive multiframe count locked
   4     TX_LOCKED  Transmit frame counter locked to the client start of frame
   ====  =========  ===========================================================

STATUS shows the receive state after a line word to a read set up 7 or more
cycles after the word is accepted. TX_LOCKED shows to a read set up in the
cycle after the first start of frame is accepted.

The interrupt causes are listed in the next table. A cause is set by its event
and cleared by writing one to its bit. ``o_irq`` is high in every cycle in
which an enabled cause is set. A write of IRQ_ENABLE reaches ``o_irq`` one
cycle after it takes effect. The causes OOF, LOF and RELOCK are set for a
read set up 8 or more cycles after the line word that raised them is
accepted, and TX_SOF_ERR for a read set up 2 cycles after a start of frame
that disagrees. A block's counts and its UNCORRECTABLE cause are in place
before its first word is output.

.. table:: IRQ fields

   ====  ===============  ==========================================================
   Bit   Name             Event
   ====  ===============  ==========================================================
   0     OOF              The receive path entered OOF
   1     LOF              The receive path entered LOF
   2     RELOCK           The aligner relocked at a new offset or block phase
   3     TX_SOF_ERR       A client start of frame disagreed with the frame counter
   4     UNCORRECTABLE    A block stopped with uncorrectable codewords
   5     SATURATED        A live counter reached its maximum
   6     INTERNAL_ERROR   A cause of INT_ERROR was set
   ====  ===============  ==========================================================

INT_ERROR reports events inside the decoder that the design is built never
to meet in any input stream (specification, section on internal errors). A
cause is set by its event and cleared by writing one to its bit, and an event
in the cycle of a clear leaves the bit set. Any event also sets the interrupt
cause INTERNAL_ERROR. After an event the output data of the block concerned
may differ from the model, the corrected-bit counters may not equal the
Hamming distance for that block, and decoding goes on with the next block.
Nothing stops or stalls. The causes are listed in the next table.

.. table:: INT_ERROR fields

   ====  ===========  =================================================================
   Bit   Name         Event
   ====  ===========  =================================================================
   0     STORE_FULL   A flip was written into a full bank of a flip store of zf_xupd
   1     GROUP_FULL   A crossing was pushed into a full group FIFO of zf_xupd
   2     QUEUE_FULL   A flip was pushed into a full flip engine queue of zf_bufctl
   3     FLIP_LATE    The first word of a block was read for output while a flip of
                      that block was still pending
   ====  ===========  =================================================================

The counters are listed in the next table. Each is 32 bits wide, counts up and
saturates. A write of one to SNAPSHOT bit 0 copies every live counter into its
snapshot register and clears the live counter in the same cycle, so a set of
reads is consistent and covers the interval since the previous snapshot.

.. table:: Counters

   =====  =======  ===================  ===================================================
   Index  Address  Name                 Counts
   =====  =======  ===================  ===================================================
   0      0x100    CORR_ONES            Flipped payload bits that were one before the flip
   1      0x104    CORR_ZEROS           Flipped payload bits that were zero before the flip
   2      0x108    UNCORR_INNER         Inner codewords not clean when their block stopped,
                                        as specification section 8.5 takes them
   3      0x10C    UNCORR_OUTER         Outer codewords not clean when their block stopped,
                                        as specification section 8.5 takes them
   4..9   0x110    CORR_ITER1..6        Accepted corrections in iterations 1 to 6
   10     0x128    CHIEN_DEFER          Outer decodes deferred by the Chien budget
   11     0x12C    FLIP_DEFER           Decodes deferred by the flip budget or the correction cap
   12     0x130    BLK_DECODED          Blocks admitted and decoded
   13     0x134    BLK_UNDECODED        Blocks that ended without admission
   14     0x138    BLK_CUT              Blocks stopped or dropped by a relock
   15     0x13C    BLK_CLEAN            Admitted blocks that were clean on arrival
   =====  =======  ===================  ===================================================

4. Requests that meet
=====================

The next table gives the outcome wherever two requests can meet on one
register, syndrome or memory.

.. table:: Outcomes of simultaneous requests

   ==================================================================  =========================================================
   Case                                                                Outcome
   ==================================================================  =========================================================
   Two corrections add to one syndrome in one cycle                    Both increments are merged and land together
   A flip and a stream access on one macro                             The stream access is taken and the flip waits. It still
                                                                       lands before its word is read for output.
   Two flips to one macro word                                         Both land, and they may be merged into one write
   A write of DECODE_EN or ITERATIONS while a block is admitted        The block uses the value in force in the cycle its last
                                                                       word is accepted. A write applies from the cycle after
                                                                       its access phase.
   A write of DESCRAMBLE_EN or SCRAMBLE_EN                             Applies from the next frame boundary of its own path
   A counter increment in the cycle of a snapshot                      The increment counts in the new interval
   An interrupt event in the cycle its bit is cleared                  The bit stays set
   An internal error event in the cycle its INT_ERROR bit is cleared   The bit stays set
   An APB access while reset is asserted                               Error response, no effect
   An APB access in the first cycle after reset                        Taken normally
   An APB transfer set up in the last cycle of reset                   Taken normally
   A write of LOF_TIME near a frame start                              The frame start compares with the value in force 3 cycles
                                                                       after its first word is accepted
   A relock while blocks are in flight                                 Each block in a lane finishes the half of the current
                                                                       slot and stops, and a waiting block is dropped. Both are
                                                                       counted in BLK_CUT.
   ==================================================================  =========================================================

5. Reset and latency
====================

While ``i_rst_n`` is low no input word is accepted, ``o_rx_valid`` and
``o_line_tx_valid`` are low from the first rising edge in reset, and APB
accesses end with an error response. After reset the receive path is out of
frame with the multiframe unlocked, every counter is zero and every register
has its reset value. The first input word
and the first APB access after reset are taken normally. There is a single
reset for the whole block, so no part of it is ever reset alone.

The fixed latencies are listed in the next table.

.. table:: Latencies

   ============  ======  ==================================================
   Name          Cycles  From and to
   ============  ======  ==================================================
   RX_LATENCY    13      Line word k + 2652 accepted to output word k
   TX_LATENCY    4       Client word k + 816 accepted to line word k
   ============  ======  ==================================================
