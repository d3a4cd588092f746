.. ===========================================================================
.. ds_interface.rst : ports, formats and registers of Mintaka-DS
.. ===========================================================================

==============================
Mintaka-DS interface datasheet
==============================

1 Overview
==========

Mintaka-DS acquires and despreads up to 128 direct-sequence spread BPSK
channels that arrive time-multiplexed on one AXI4-Stream. Each channel is
searched over every code phase and carrier bin of its range, and a burst that
is found is despread, tracked and decoded into CRC-checked frames. The frames
leave on a second AXI4-Stream with a three-word header, and configuration,
status, counters, interrupts and the code table are reached through a 32-bit
APB4 slave. The top is ``mtk_ds_top``. It is usable alone, and in a
concentrator it takes the same channelizer stream as Mintaka-RX beside it.

Everything in this document is visible at the ports of ``mtk_ds_top`` and is
what a testbench may check. Where a rule is the same as in Mintaka-RX, this
document names the section of the Mintaka-RX interface datasheet that states
it, and that section applies with the ports and registers of this block.

The block has one clock, ``clk``, nominally 78.6432 MHz, and one reset,
``rst_n``, synchronous and active low. Every port is sampled and driven on
the rising edge of ``clk``.

The top-level parameter is listed below.

==================  =======  ==============================================
Parameter           Default  Meaning
==================  =======  ==============================================
``NUM_CHANNELS``    128      Channels served, a power of two from 2 to 128
==================  =======  ==============================================

2 Targets
=========

The block meets the requirements below. They are measured at the top level
by the tests and model runs named in the test plan.

===================  ==========================================================
Target               Requirement
===================  ==========================================================
Throughput           All 128 channels searched and tracked at once, one beat
                     per 16 clocks at 78.6432 MHz, no input overrun
Acquisition          At least 99 % of frames acquired (sync word found) from
                     the 64-symbol preamble at 10 dB Eb/N0, over carrier
                     offsets up to 2.4 kHz and clock offsets up to 100 ppm in
                     either direction, at any burst start time and code phase,
                     whatever the channel carried before the burst (noise, a
                     false detection, an earlier burst)
Bit error rate       Within 1.0 dB of coherent BPSK, Q(sqrt(2 Eb/N0))
                     computed with SciPy, at 1e-3, also at the offset extremes
False frame starts   At most one per channel in 100,000 noise-only symbol times
                     (1.0e5 x 256 beats)
Invariants           Channel isolation (section 13), every beat serviced in
                     its slot, no frame lost or duplicated between the
                     synchronizer and the output
Conditions           Impulses blanked and clipping flagged as in Mintaka-RX.
                     A narrowband burst or a strong neighbour on the channel
                     gives no false frame
===================  ==========================================================

3 Ports
=======

The ports of ``mtk_ds_top`` are those of ``mtk_rx_top``, listed below.

===================  ====  =====  ==========================================
Port                 Dir   Width  Description
===================  ====  =====  ==========================================
``clk``              in    1      Clock
``rst_n``            in    1      Synchronous reset, active low
``s_axis_tdata``     in    32     Sample word (section 5)
``s_axis_tuser``     in    7      Channel number of the sample
``s_axis_tvalid``    in    1      Sample valid
``s_axis_tready``    out   1      Sample ready
``m_axis_tdata``     out   32     Frame word (section 8)
``m_axis_tkeep``     out   4      Valid bytes of ``m_axis_tdata``
``m_axis_tlast``     out   1      Last word of a frame
``m_axis_tvalid``    out   1      Frame word valid
``m_axis_tready``    in    1      Frame word ready
``s_apb_psel``       in    1      APB4 select
``s_apb_penable``    in    1      APB4 enable
``s_apb_pwrite``     in    1      APB4 write
``s_apb_paddr``      in    16     APB4 byte address
``s_apb_pwdata``     in    32     APB4 write data
``s_apb_pstrb``      in    4      APB4 write strobes
``s_apb_pprot``      in    3      APB4 protection, ignored
``s_apb_prdata``     out   32     APB4 read data
``s_apb_pready``     out   1      APB4 ready
``s_apb_pslverr``    out   1      APB4 error
``irq``              out   1      Interrupt, level, active high
===================  ====  =====  ==========================================

4 Reset
=======

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``,
``s_apb_pready`` and ``irq`` are low, so no port accepts or offers a
transfer. Reset ends at the first rising edge of ``clk`` at which ``rst_n``
is sampled high. From the cycle that follows that edge, ``s_axis_tready`` is
high and an APB4 access completes normally. An APB4 transfer that is
presented while ``rst_n`` is low waits, with ``s_apb_pready`` low, and
completes after reset ends, at phase 7 (section 10.1).

A reset loses all samples in the input FIFO, all searches, handoffs and
frames in progress, all frames waiting for output, and all counts. Those
losses are not counted. After reset every register holds its reset value
of section 10, every code table entry is zero and every channel is
disabled. The first beat of a channel after it is enabled starts from the
channel's initial state (section 11.1), so nothing written to a channel
before the reset can affect a later frame.

The block has a single clock domain, so there is no reset of one domain
alone.

5 Sample input
==============

The sample word, the channel on ``tuser``, the input FIFO of 256 beats and
the fate of a transferred beat (discarded when the channel is disabled or
out of range, dropped and counted in ``OVR_CNT`` when the FIFO is full) are
those of the Mintaka-RX interface datasheet, sections 4.1 and 4.2. Each
channel carries 38.4 kS/s, four beats per chip. Beats of one channel must
arrive in time order, and beats of different channels may arrive in any
order. The input FIFO level is readable in ``LEVELS``.

6 Air frame
===========

6.1 Fields
----------

The frame that a meter sends is listed below, in order of transmission.
Every field is sent most significant bit first.

=================  ==========  ==============================================
Field              Symbols     Content
=================  ==========  ==============================================
Preamble           64          Alternating bits, 1 0 1 0 ..., starting with 1
Sync word          16          0x2DD4
Length             8           Payload bytes, 0 to 64
Payload            8 x length  Data
CRC                16          CRC-16 of length and payload
=================  ==========  ==============================================

The CRC uses the polynomial 0x1021 with the initial value 0xFFFF, no final
inversion and no reflection, over the length byte and the payload. A frame
whose length byte is above 64 is aborted at the length byte. A frame of L
payload bytes is 104 + 8 L symbols long, so the longest frame is 616
symbols (157,696 beats, 4.1 s).

6.2 Spreading
-------------

Bit 1 is sent as the symbol +1 and bit 0 as -1. Each symbol is spread by one
period of the channel's 64-chip code, starting with chip 0: symbol a is sent
as the chips a c(0), ..., a c(63), where c(n) is +1 when bit n of the code
entry is 0 and -1 when it is 1. The chips are sent on the I axis at
9.6 kchip/s with root-raised-cosine shaping of roll-off 0.25, so a symbol
lasts 256 beats and the symbol rate is 150 baud. The burst may arrive with
a carrier offset of up to 2.4 kHz and a chip clock offset of up to 100 ppm
in either direction, and at any code phase. The receiver resolves the
180 degree ambiguity from the sync word, so a frame received with inverted
polarity is decoded like any other and flagged in the header.

7 Code table
============

The code table holds 16 entries of 64 chips each, written by software over
APB (section 10.4). Bit n of an entry is chip n. Every channel selects one
entry with ``CFG.CODE``, and several channels may select the same entry.
Every entry is zero after reset. Section 11.2 states what a write to an
entry that a channel uses does to that channel.

The tests use the sixteen balanced codes of the test-code list in
``dv/tests/cases/ds_codes.txt``, in the bit order of this section, with
their periodic and aperiodic sidelobes listed there. The block works with
any code, but the targets of section 2 are stated for those codes.

8 Frame output
==============

8.1 Frame format
----------------

Every frame leaves as three header words followed by the payload. The payload
words, ``m_axis_tkeep`` and ``m_axis_tlast`` are those of the Mintaka-RX
interface datasheet, section 6.1. The header words are listed below.

=======  ========  ==========  ==============================================
Word     Bits      Field       Meaning
=======  ========  ==========  ==============================================
0        [6:0]     CHANNEL     Channel number
0        [14:8]    LENGTH      Payload bytes, 0 to 64
0        [16]      CRC_ERR     1 when the received CRC did not match
0        [17]      INVERTED    1 when the frame was received inverted
0        [18]      CLIP        1 when an input component of the channel
                               reached full scale (-2048 or 2047) at a beat
                               after TIMESTAMP, up to the beat at which the
                               last CRC symbol is decided
0        [23:20]   CODE        Code table entry of the channel (``CFG.CODE``)
                               in effect for the frame
0        others    0
1        [15:0]    FREQ        Carrier offset removed from the burst,
                               signed, in units of 38400 / 65536 Hz
                               (0.5859 Hz), taken at sync found
1        [23:16]   RSSI        Power of the channel in dBFS, signed, 1 dB
                               units, taken at sync found
1        [31:24]   SNR         Es/N0 estimate of the despread symbols,
                               unsigned, 0.25 dB units, taken at the last
                               CRC symbol, saturating at 63.75 dB
2        [31:0]    TIMESTAMP   The channel's input beat count at the beat at
                               which the last symbol of the sync word is
                               decided (sync found)
=======  ========  ==========  ==============================================

The beat count of a channel is that of the Mintaka-RX interface datasheet,
section 6.3: it counts the beats that enter the input FIFO from 0 after the
channel is enabled, and a clear does not restart it. 0 dBFS is the power of a
sample whose I and Q are both 2047.

8.2 Flow
--------

The stream, the two frame pages of each channel, the drop of a frame that
finds both pages occupied at sync found, and the order of frames are those
of the Mintaka-RX interface datasheet, section 6.2. The last word of a
frame leaves within 256 clocks of the beat at which its last CRC symbol is
decided when the sink is ready and no other frame waits.

8.3 Header accuracy
-------------------

The measured fields describe the burst as it arrives at ``s_axis_tdata``.
What each field measures is listed below.

==========  ================================================================
Field       Measures
==========  ================================================================
FREQ        The whole carrier offset removed from the burst, which is the
            derotator's frequency word plus the phase loop's frequency
            integrator. It is positive when the carrier lies above the
            channel centre.
RSSI        The power of the channel within 12 kHz (1.25 times the chip
            rate) centred on the channel, signal and noise alike, averaged
            with a time constant of 256 chips
SNR         Es/N0 of the burst, with Es the energy of one symbol of 64
            chips and N0 the density of the input noise
TIMESTAMP   The beat count of section 8.1
INVERTED    1 when the sync word was matched in inverted polarity. The
            pull-in starts the phase loop from the alternating preamble,
            whose first symbol it cannot tell from the second, so the loop
            locks in either polarity whatever the carrier phase sent.
CRC_ERR     1 when the length, payload and CRC as received do not check
CLIP        As in section 8.1
CODE        ``CFG.CODE`` of the beat at which the sync word is decided
==========  ================================================================

The accuracy of each field is listed below. The error is the header value
less the value at the input, rounding of the field included. A bound holds
for every delivered frame that meets the conditions of its row, with
carrier offsets up to 2.4 kHz and clock offsets up to 100 ppm in either
direction and white Gaussian noise at the input. They also hold with
impulses that the receiver blanks. Ps is the burst power at the input over
random data and Pband the input noise power within 12 kHz. Unless the row
says otherwise, Ps is from -50 to -10 dBFS. A field with no row for the
conditions of a frame is not specified for that frame. INVERTED has no row,
because either polarity is a correct lock, and the frame's payload is
decoded the same in both.

=========  ===================================  ==============================
Field      Conditions                           Bound
=========  ===================================  ==============================
RSSI       Every delivered frame                10 log10(Ps + Pband) in dBFS,
                                                +-2 dB
FREQ       Eb/N0 10 dB or more                  +-6 Hz (+-0.04 of the symbol
                                                rate, +-10 units)
SNR        Es/N0 from 4 to 20 dB, payload of    +-2 dB
           16 bytes or more
SNR        Es/N0 from 4 to 20 dB, payload of    +-3 dB
           0 to 15 bytes
SNR        Es/N0 above 20 dB, noise-free input  18 dB or more
           included
TIMESTAMP  Every delivered frame                12 to 36 beats after the last
                                                beat of the last sync symbol
                                                at the input
CHANNEL,   Every frame                          Exact
LENGTH,
CODE,
CRC_ERR,
CLIP
=========  ===================================  ==============================

The last beat of a symbol at the input is the beat that carries the end of
its chip 63, in the burst's own chip timing.

9 Frame outcomes
================

Every frame whose sync word is found ends in exactly one of the outcomes
below. A detection that is abandoned before a sync word is found is not a
frame. It is counted in ``NOSYNC_CNT`` (section 11.3).

==================  ==============================================  ================
Outcome             When                                            Counted in
==================  ==============================================  ================
Delivered           CRC good                                        ``FRAMES_OUT``
Delivered, CRC_ERR  CRC bad and ``CFG.CRC_DROP`` = 0                ``CRC_CNT``,
                                                                    ``FRAMES_OUT``
Dropped, CRC        CRC bad and ``CFG.CRC_DROP`` = 1                ``CRC_CNT``,
                                                                    ``FRAMES_LOST``
Dropped, overrun    Both pages of the channel occupied at sync      ``OVR_CNT``,
                                                                    ``FRAMES_LOST``
Aborted             Length over 64, lock lost in the frame for 16   ``ABT_CNT``,
                    symbols, cycle slip, or clear (section 11)      ``FRAMES_LOST``
==================  ==============================================  ================

A dropped or aborted frame produces no output words.

10 Registers
============

10.1 Access rules
-----------------

The slot phase, the op cycles at phases 5 and 13, the completion two cycles
later with 2 to 9 wait states, the error rules for unlisted and read-only
addresses, the byte strobes and the handling of an access that meets a reset
are those of the Mintaka-RX interface datasheet, section 8.1. They apply to
every register of this block, the code table included.

10.2 Global registers
---------------------

The global registers are listed below. Offsets 0x00C to 0x04C hold the
registers of the Mintaka-RX interface datasheet, section 8.2, with the same
content and rules.

=========  ===============  ======  ===========  =============================
Offset     Name             Access  Reset        Content
=========  ===============  ======  ===========  =============================
0x000      ID               RO      0x4D544B44   Block identifier
0x004      VERSION          RO      0x00000001   Version 0.1
0x008      PARAM            RO      see below    [7:0] ``NUM_CHANNELS``,
                                                 [15:8] code entries (16),
                                                 [23:16] chips per code (64)
0x00C      IRQ_ENABLE       RW      0            [0] frame, [1] CRC,
                                                 [2] overrun
0x010      IRQ_STATUS       RO      0            [2:0] summaries
0x014      LEVELS           RO      0            [8:0] input FIFO level,
                                                 [24:16] frame queue level
0x018      FRAMES_OUT       RO      0            Frames delivered, wraps
0x01C      FRAMES_LOST      RO      0            Frames dropped or aborted,
                                                 wraps
0x020      FRAME_PEND0..3   W1C     0            Frame pending
0x030      CRC_PEND0..3     W1C     0            CRC failure pending
0x040      OVR_PEND0..3     W1C     0            Overrun pending
0x800 +    CODE_LO(e)       RW      0            Chips 31 to 0 of entry e,
8e                                               bit n = chip n
0x804 +    CODE_HI(e)       RW      0            Chips 63 to 32 of entry e,
8e                                               bit n = chip 32 + n
=========  ===============  ======  ===========  =============================

PARAM reads 0x00401000 + ``NUM_CHANNELS``. The code table window holds
entries e = 0 to 15 at 0x800 to 0x87C.

10.3 Per-channel registers
--------------------------

The block of channel c starts at 0x1000 + 32c. Its registers are listed
below.

=======  ==========  ======  ===========  ====================================
Offset   Name        Access  Reset        Content
=======  ==========  ======  ===========  ====================================
+0x00    CFG         RW      0x00812F00   Configuration (section 10.5)
+0x04    CMD         WO      0            [0] CLEAR
+0x08    STATUS      RO      0            Status (section 10.5)
+0x0C    PHASE       RO      0            [15:0] code phase (section 10.5)
+0x10    CRC_CNT     RW1C    0            [15:0] CRC failures, saturating
+0x14    OVR_CNT     RW1C    0            [15:0] overruns, saturating
+0x18    ABT_CNT     RW1C    0            Aborted frames by reason, four
                                          saturating fields
+0x1C    NOSYNC_CNT  RW1C    0            [15:0] detections that found no
                                          sync word, saturating
=======  ==========  ======  ===========  ====================================

CRC_CNT, OVR_CNT, ABT_CNT and their clears are those of the Mintaka-RX
interface datasheet, sections 8.3 and 8.4. NOSYNC_CNT holds at 0xFFFF and
is cleared by a write with bit 0 set under strobe 0, like CRC_CNT.

10.4 Code table access
----------------------

A read of a code table word returns the entry as it is in the op cycle. A
write takes effect from the cycle after the op cycle. Every write to a word
of entry e with at least one strobe set advances the write generation of
entry e by one, modulo 256, whether or not the chips change. A write with
all strobes low changes nothing. The generation is not readable, and its
effect on the channels is stated in section 11.2.

10.5 Configuration and status fields
------------------------------------

The fields of ``CFG`` are listed below.

=========  ========  =======  =================================================
Field      Bits      Reset    Meaning
=========  ========  =======  =================================================
ENABLE     [0]       0        Channel enabled
CRC_DROP   [3]       0        Drop frames with a bad CRC instead of
                              delivering them flagged
CODE       [7:4]     0        Code table entry of the channel
THRESH     [15:8]    47       Search threshold T in units of 1/8, so the
                              reset value is 5.875
SYNC_ERR   [19:16]   1        Sync-word bit errors accepted, 0 to 3; larger
                              values act as 3
DOT_RUN    [23:20]   8        Alternating decisions required before the sync
                              word, 4 to 15; smaller values act as 4
=========  ========  =======  =================================================

Other bits read 0 and ignore writes, and no value of ``CFG`` is refused.
The search compares a candidate's sum of M looks with T x M times its noise
floor, as the algorithm document states in its section on the code search.

The fields of ``STATUS`` are listed below. Every field but ``CFG_PEND`` and
``ACTIVE`` is refreshed at every output of the channel's tracking unit
(section 11.3): once per symbol while the channel is out of SEARCH, once
per 256 beats in SEARCH, and at every clear and REACQ.

=========  ========  ==========================================================
Field      Bits      Meaning
=========  ========  ==========================================================
BUSY       [0]       Detection being followed or frame in progress
                     (section 11.3)
LOCK       [1]       Phase loop locked
CFG_PEND   [3]       A written ENABLE = 0 waits to take effect (section 11.1)
ACTIVE     [4]       ENABLE in effect
STATE      [6:5]     Channel state: 0 SEARCH, 1 PULL_IN, 2 TRACK, 3 FRAME
RSSI       [15:8]    Power of the channel in dBFS, signed, as header RSSI
FREQ       [31:16]   Current carrier offset estimate, as header FREQ
=========  ========  ==========================================================

Bit 2 reads 0. ``PHASE`` holds, out of SEARCH, the position of chip 0 of the
channel's last despread symbol in the channel's matched-filter output,
modulo 256 beats, in units of 1/256 beat. It reads 0 in SEARCH. It is given
for monitoring, and its accuracy is not specified.

10.6 Counters and interrupts
----------------------------

The counters and the interrupt pending bits follow the Mintaka-RX interface
datasheet, sections 8.3 and 8.5, with the same sources (frame queued, CRC
failure, input or page overrun), the same slots for frame events and the
same rule for a write of 1 that meets an event. NOSYNC_CNT is incremented
at phase 9 of slot k + 3, where the beat that carries the REACQ of the
abandoned detection (section 11.3) leaves the input FIFO at phase 0 of
slot k. A read or clear whose op cycle is at phase 13 of slot k + 3 or
later therefore includes the increment, and one whose op cycle is at
phase 5 of slot k + 3 or earlier does not. STATE and PHASE are written in
the same op.

11 Channel control
==================

11.1 Enable, clear and disable
------------------------------

Enable, clear and the timing of a write against the beats around it are
those of the Mintaka-RX interface datasheet, section 9.1, with the initial
state of a channel being: SEARCH with an empty candidate list and no line
samples, gain and loops at their reset values, no handoff pending, no frame
in progress, beat count 0 after an enable. A clear keeps the beat count,
aborts a frame in progress (``ABT_CNT.CLEAR``) and delivers a frame already
queued.

A write of ENABLE = 0 on an enabled channel does not take effect at once.
It takes effect 8 beats after the first output of the tracking unit at
which the channel is not busy (section 11.3), or at the next clear, and it
then acts as a clear that stops the channel. In SEARCH this is at most 264
beats after the write. While it is pending, ``STATUS.CFG_PEND`` is high and
the channel starts no new frame, so a frame in progress completes. Writing
ENABLE = 1 again cancels it, as in the Mintaka-RX interface datasheet,
section 9.2.

THRESH, SYNC_ERR, DOT_RUN and CRC_DROP take effect with no clear, from the
first beat of the channel that leaves the input FIFO after the write
completes.

11.2 Code entry and code table
------------------------------

A ``CFG`` write that changes CODE on an enabled channel acts as a clear
command in the same write. The first beat of the channel that leaves the
input FIFO after the write completes is a clear and uses the new entry. A
write that leaves CODE unchanged does not clear.

A write to a code table entry clears every enabled channel whose CODE is
that entry, without a search over the channels: each channel keeps the
write generation of its entry as seen at its last configuration read, and
the generation is compared at every beat. For a channel that uses entry e,
let b be its first beat that leaves the input FIFO after a write to e
completes. The beat b sees the new generation and is processed without a
clear, and the channel's next beat after b is a clear. The beats of the
channel from the write to that clear may use the old or the new chips of
the entry, so a frame that ends on one of them may be delivered, with the
decisions that those chips gave, or aborted by the clear. A frame still in
progress at the clear is aborted and counted in ``ABT_CNT.CLEAR``.

The comparison is exact when fewer than 256 writes to the entry fall
between two beats of a channel that uses it. Software must not write one
entry 256 times or more between two such beats, because the clear can then
be missed. A ``CFG`` write with strobe 0 set loads the channel's
generation from its written entry only when the write clears the channel
itself (CODE changed on an enabled channel, or ENABLE set), so an enable
never clears a second time for a table write made before it, and a write
that changes neither leaves a pending table-write clear in place.

11.3 Channel states
-------------------

A channel is in one of four states, shown in ``STATUS.STATE``. The
transitions are listed below. Beat b is the beat at which the transition's
cause is decided, and a transition "at b + 8" takes effect at the channel's
beat whose count is that of b plus 8.

===========  ===========  ====================================================
From         To           When
===========  ===========  ====================================================
SEARCH       PULL_IN      At b + 8, where b is the beat at which the search
                          detects (the odd half of a hypothesis)
PULL_IN      TRACK        At the symbol at which the pull-in ends, as the
                          algorithm document states in its section on
                          tracking
PULL_IN      SEARCH       At b + 8, where b carries the symbol at which the
                          pull-in is abandoned or times out
TRACK        FRAME        At b + 8, where b carries the symbol at which the
                          sync word is found
TRACK        SEARCH       At b + 8, where b carries a symbol at which the
                          detection is abandoned, the phase lock is lost,
                          a cycle slip is seen, or 23 symbols have passed
                          without a sync word since the last symbol with
                          SETTLE or with a dotting run (the synchronizer's
                          search timeout of 24 symbols)
FRAME        SEARCH       At b + 8, where b carries the symbol at which the
                          frame ends or is aborted (section 9)
any          SEARCH       At a clear
===========  ===========  ====================================================

Every return to SEARCH empties the channel's candidate list. A return from
PULL_IN or TRACK is counted in ``NOSYNC_CNT``. A clear is not.

The channel is busy (``STATUS.BUSY``) from its first symbol in PULL_IN
until its frame ends or is aborted, or until its return to SEARCH, as seen
by the synchronizer. The synchronizer's squelch is open in PULL_IN, TRACK
and FRAME and closed in SEARCH, whatever the input power, and a frame
starts (sync found) at a symbol at which the sync word is found
(``CFG.SYNC_ERR``, ``CFG.DOT_RUN``), the squelch is open and no disable is
pending. The aborts in a frame and the cycle slip are those of the
Mintaka-RX interface datasheet, section 9.3, with lock lost for 16
consecutive symbols counted as TIMEOUT.

12 Concurrent requests
======================

The requests of the Mintaka-RX interface datasheet, section 10, meet with
the same outcomes in this block. The requests that are new in this block
are listed below with their outcomes. C is the completion cycle of an APB
access.

=================================================  ===========================
Requests                                           Outcome
=================================================  ===========================
Code table write and the configuration read of a   The read sees the new
channel that uses the entry, op of the write at    generation, and the clear
phase 13 of the slot before the beat               applies at the channel's
                                                   next beat
Code table write and the configuration read, op    The beat keeps the old
of the write at phase 5 of the beat's own slot     generation, the next beat
                                                   sees it (section 11.2)
Code table write and a beat of a channel that      The beat may use the old or
uses the entry already in flight                   the new chips, order free
Two writes to one entry before the channel's next  One clear
beat
Code table write and a CODE change of one channel  One clear, at the first
before its next beat                               beat after the CODE write
Code table write seen at the configuration read    One clear
of a beat that is itself a clear (clear command,
CODE change or enable)
CFG write that changes neither CODE nor ENABLE     The table-write clear
and a pending table-write clear                    still applies
CFG write that changes CODE and a clear command    One clear
before the next beat
CFG write that changes CODE and ENABLE 0 to 1      One init clear with the new
                                                   entry
NOSYNC_CNT increment (op at phase 9) and a         An op at phase 5 of that
write that clears the counter in the same slot     slot comes first, so the
                                                   counter reads 1. An op at
                                                   phase 13 comes after and
                                                   clears it
Search detection and a clear of the channel        The handoff is discarded,
before the detection's beat b + 8                  the channel stays in SEARCH
Abandon of a detection and sync found at the same  No sync found: the symbol
symbol                                             that abandons is handed on
                                                   with the squelch closed
Write of ENABLE = 0 and a channel out of SEARCH    Pending until the channel
                                                   is not busy
=================================================  ===========================

13 Channel isolation
====================

The output of a channel, every header field and every status and counter
field included, depends only on that channel's beats, its register writes,
the writes to the code table entry that it uses and the order of its beats.
It is bit-identical whatever the other channels carry and however their
beats are interleaved with its own, provided no beat of the channel is
dropped for overrun and the sink does not stall long enough to drop its
frames.
