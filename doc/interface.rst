.. ===========================================================================
.. interface.rst : ports, formats and registers of Mintaka-RX
.. ===========================================================================

==============================
Mintaka-RX interface datasheet
==============================

1 Overview
==========

Mintaka-RX demodulates up to 128 narrowband BPSK channels that arrive
time-multiplexed on one AXI4-Stream. Decoded frames leave on a second
AXI4-Stream with a three-word header. Configuration, status, counters and
interrupts are reached through a 32-bit APB4 slave. Everything in this
document is visible at the ports of ``mtk_rx_top`` and is what a testbench
may check.

The block has one clock, ``clk``, nominally 78.6432 MHz, and one reset,
``rst_n``, synchronous and active low. Every port is sampled and driven on
the rising edge of ``clk``.

The top-level parameter is listed below.

==================  =======  ==============================================
Parameter           Default  Meaning
==================  =======  ==============================================
``NUM_CHANNELS``    128      Channels served, a power of two from 2 to 128
==================  =======  ==============================================

2 Ports
=======

The ports of ``mtk_rx_top`` are listed below.

===================  ====  =====  ==========================================
Port                 Dir   Width  Description
===================  ====  =====  ==========================================
``clk``              in    1      Clock
``rst_n``            in    1      Synchronous reset, active low
``s_axis_tdata``     in    32     Sample word (section 4)
``s_axis_tuser``     in    7      Channel number of the sample
``s_axis_tvalid``    in    1      Sample valid
``s_axis_tready``    out   1      Sample ready
``m_axis_tdata``     out   32     Frame word (section 6)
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

3 Reset
=======

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``,
``s_apb_pready`` and ``irq`` are low, so no port accepts or offers a
transfer. Reset ends at the first rising edge of ``clk`` at which ``rst_n``
is sampled high. From the cycle that follows that edge, ``s_axis_tready`` is
high and an APB4 access completes normally. An APB4 transfer that is
presented while ``rst_n`` is low waits, with ``s_apb_pready`` low, and
completes after reset ends.

A reset loses all samples in the input FIFO, all frames in progress or
waiting for output, and all counts. Those losses are not counted. After
reset every register holds its reset value of section 8, so every channel is
disabled. The first beat of a channel after it is enabled starts from the
channel's initial state (section 9.1), so nothing written before the reset
can affect a later frame.

The block has a single clock domain, so there is no reset of one domain
alone.

4 Sample input
==============

4.1 Word format
---------------

Each beat carries one complex sample of one channel. The fields are listed
below.

===============  ==========  ================================================
Field            Bits        Format
===============  ==========  ================================================
I                [11:0]      Two's complement, full scale -2048 to 2047
(ignored)        [15:12]
Q                [27:16]     Two's complement, full scale -2048 to 2047
(ignored)        [31:28]
Channel          ``tuser``   0 to ``NUM_CHANNELS`` - 1
===============  ==========  ================================================

Each channel carries 38.4 kS/s, so 128 channels give 4.9152 MS/s, which is
one beat per 16 clocks at 78.6432 MHz. Beats of one channel must arrive in
time order. Beats of different channels may arrive in any order.

4.2 Flow and overrun
--------------------

``s_axis_tready`` is high whenever reset is over, so a beat is transferred on
every clock on which ``s_axis_tvalid`` is high. Accepted beats enter an input
FIFO of 256 beats. One beat leaves the FIFO every 16 clocks, so the sustained
rate is one beat per 16 clocks and bursts of up to 256 beats are absorbed.

The fate of a transferred beat is decided when it is transferred, in the
order below.

1. A beat whose channel is ``NUM_CHANNELS`` or higher, or whose channel is
   disabled (``STATUS.ACTIVE`` low), is discarded and not counted.
2. A beat that meets a full FIFO (256 beats) is discarded. The channel's
   ``OVR_CNT`` is incremented and its overrun interrupt is raised. The
   FIFO is still full in the phase-0 cycle in which a beat leaves it, so
   that departure makes no room for a beat transferred in the same cycle.
3. Otherwise the beat enters the FIFO.

A beat that leaves the FIFO for a channel that was disabled since it entered
is discarded without a count. The input FIFO level is readable in
``LEVELS``.

5 Air frame
===========

The frame that a meter sends is listed below, in order of transmission. Every
field is sent most significant bit first.

=================  ==========  ==============================================
Field              Symbols     Content
=================  ==========  ==============================================
Preamble           32          Alternating bits, 1 0 1 0 ..., starting with 1
Sync word          16          0x2DD4
Length             8           Payload bytes, 0 to 64
Payload            8 x length  Data
CRC                16          CRC-16 of length and payload
=================  ==========  ==============================================

Bit 1 is sent as the symbol +1 and bit 0 as -1 on the I axis, after
root-raised-cosine shaping with a roll-off of 0.25. The receiver resolves the
180 degree ambiguity from the sync word, so a frame received with inverted
polarity is decoded like any other and flagged in the header.

The CRC uses the polynomial 0x1021 with the initial value 0xFFFF, no final
inversion and no reflection, over the length byte and the payload. A frame
whose length byte is above 64 is aborted at the length byte.

The symbol rate of a channel is 9.6, 4.8 or 2.4 kbaud (``CFG.RATE``). The
receiver holds carrier offsets up to 2.4 kHz and symbol clock offsets up to
100 ppm in either direction.

6 Frame output
==============

6.1 Frame format
----------------

Every frame leaves as three header words followed by the payload. The header
words are listed below.

=======  ========  ==========  ==============================================
Word     Bits      Field       Meaning
=======  ========  ==========  ==============================================
0        [6:0]     CHANNEL     Channel number
0        [14:8]    LENGTH      Payload bytes, 0 to 64
0        [16]      CRC_ERR     1 when the received CRC did not match
0        [17]      INVERTED    1 when the frame was received inverted
0        [18]      CLIP        1 when an input component of the channel
                               reached full scale (-2048 or 2047) at a
                               beat after TIMESTAMP, up to the beat at
                               which the last CRC symbol is decided
0        [21:20]   RATE        Symbol rate, coded as ``CFG.RATE``
0        others    0
1        [15:0]    FREQ        Carrier offset removed from the burst,
                               signed, in units of 38400 / 65536 Hz
                               (0.5859 Hz), taken at sync found
1        [23:16]   RSSI        Burst power in dBFS, signed, 1 dB units,
                               taken at sync found
1        [31:24]   SNR         Es/N0 estimate, unsigned, 0.25 dB units,
                               taken at the last CRC symbol, saturating at
                               63.75 dB
2        [31:0]    TIMESTAMP   The channel's input beat count at the last
                               symbol of the sync word (section 6.3)
=======  ========  ==========  ==============================================

The payload follows in words 3 and up. Payload byte k is in word 3 + k / 4
(integer division), in bits [8(k mod 4) + 7 : 8(k mod 4)], so the first byte
is in bits [7:0] of word 3. ``m_axis_tkeep`` is 0xF on every word except the
last word of a frame whose length is not a multiple of 4, where it marks the
valid low bytes (0x1, 0x3 or 0x7). Invalid bytes are zero. ``m_axis_tlast``
is high on the last word, which is word 2 for a frame of length 0. A frame of
length L is 3 + ceil(L / 4) words long.

0 dBFS is the power of a sample whose I and Q are both 2047, so a full-scale
complex tone has a power of -3 dBFS and a full-scale real tone -6 dBFS.

6.2 Flow
--------

The stream follows AXI4-Stream rules. Once ``m_axis_tvalid`` is high, it and
the other outputs hold until ``m_axis_tready`` is high. Frames are never
interleaved. With ``m_axis_tready`` held high, a frame leaves at one word per
clock. The last word of a frame leaves within 256 clocks of the departure
from the input FIFO of the beat at which the channel's last CRC symbol is
decided, when the sink is ready and no other frame waits.

Frames leave in the order in which they end (their CRC is received). Each
channel has two frame pages. A frame takes a page at sync found and releases
it when its last word has been transferred. A frame that is dropped for a
bad CRC or aborted releases its page, without output, in the slot in which
its CRC failure or abort is counted (section 8.3), so the page is free for
the next sync found of the channel. A frame that finds both pages of its
channel occupied at sync found is dropped and counted in ``OVR_CNT``, with
the overrun interrupt. A channel therefore loses a frame only when the sink
stalls for longer than one whole frame of that channel.

6.3 Timestamp
-------------

Each channel counts its own input beats from 0, starting with the first beat
after the channel is enabled. A clear (section 9) does not restart the
count. Only beats that enter the input FIFO are counted. A beat that is
dropped for overrun or discarded (section 4.2) is not, so after an input
overrun the count of the channel trails the beats transferred for it by the
beats dropped. Dropped beats are not counted because the count also times
the channel's internal events, which take effect 8 beats after the symbol
that raises them and are compared with the count modulo 16. The count must
therefore advance by exactly one per beat that the receiver processes, and
a jump by the beats dropped could delay such an event. TIMESTAMP is the count of the last beat of the 4-sps sample
at which the receiver decides the last symbol of the sync word (sync found).
That beat follows the beat that carries the centre of that symbol by the
receiver's delay of 4.5 symbols (matched filter and interpolator), within
the bound of section 6.4. The count does not depend on any other channel.

6.4 Header accuracy
-------------------

The measured fields of the header describe the burst as it arrives at
``s_axis_tdata``. FREQ, RSSI and TIMESTAMP are taken at sync found, and SNR
when the last CRC symbol is decided. What each field measures is listed
below, with Rs the symbol rate of the channel.

==========  ================================================================
Field       Measures
==========  ================================================================
FREQ        The whole carrier offset removed from the burst, which is the
            derotator's frequency word (carrier estimate and FLL
            corrections) plus the phase loop's frequency integrator. It is
            positive when the carrier lies above the channel centre.
RSSI        The power of the channel within the occupied band of the burst,
            1.25 Rs wide and centred on its carrier, signal and noise
            alike. The signal's share is the burst power Ps, its mean power
            at the input over random data (Es times Rs), so the lower power
            of the alternating preamble does not lower the reading.
SNR         Es/N0 of the burst, with N0 the density of the input noise
TIMESTAMP   The channel beat count of section 6.3
INVERTED    1 when the sync word was matched in inverted polarity, so that
            every decision of the frame was inverted. A burst sent with zero
            carrier phase and zero offset is received in the polarity sent.
CRC_ERR     1 when the length, payload and CRC as received do not check
CLIP        As in section 6.1
==========  ================================================================

The accuracy of each field is listed below. The error is the header value
less the value at the input, rounding of the field included. A bound holds
for every delivered frame that meets the conditions of its row, at every
rate, with carrier offsets up to 2.4 kHz and clock offsets up to 100 ppm in
either direction and white Gaussian noise at the input. They also hold with
impulses that the receiver blanks and with neighbours up to 10 dB above the
burst in the adjacent channels whose carrier lies 11 kHz or more from the
burst's carrier. An impulse is blanked when its power exceeds 16 times the
receiver's power estimate of the channel, whole if it lasts up to 8 beats
(0.21 ms) while the channel searches for a burst, and whatever its length
from sync found to the end of the frame. Unless the row says otherwise, Ps
is from -50 to -10 dBFS. Pband is the input noise power within the occupied
band, and Eb/N0 equals Es/N0 for BPSK. A field with no row for the
conditions of a frame is not specified for that frame.

=========  ===================================  ==============================
Field      Conditions                           Bound
=========  ===================================  ==============================
RSSI       Es/N0 10 dB or more                  10 log10(Ps + Pband) in dBFS,
                                                +-2 dB
RSSI       Es/N0 from 4 to 10 dB                10 log10(Ps + Pband) in dBFS,
                                                +-3 dB
RSSI       Ps above -10 dBFS, clipped input     -12 dBFS or more
           included
FREQ       Eb/N0 10 dB or more                  +-0.02 Rs (192, 96 and 48 Hz
                                                at 9.6, 4.8 and 2.4 kbaud)
FREQ       Eb/N0 from 4 to 10 dB                +-0.04 Rs
SNR        Es/N0 from 4 to 20 dB, LENGTH as     +-2 dB
           delivered 16 or more
SNR        Es/N0 from 4 to 20 dB, LENGTH as     -5 to +3 dB
           delivered 0 to 15
SNR        Es/N0 above 20 dB, noise-free input  18 dB or more
           included
TIMESTAMP  Every frame                          4.5 symbols +-1 symbol after
                                                the beat that carries the
                                                centre of the last sync symbol
CHANNEL,   Every frame                          Exact
LENGTH,
RATE,
CRC_ERR,
CLIP
INVERTED   Zero carrier phase and zero offset   Exact, as sent
           sent
=========  ===================================  ==============================

7 Frame outcomes
================

Every frame whose sync word is found ends in exactly one of the outcomes
below.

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
Aborted             Length over 64, lock or squelch lost in the     ``ABT_CNT``,
                    frame for 16 symbols, cycle slip, or clear      ``FRAMES_LOST``
                    command
==================  ==============================================  ================

A dropped or aborted frame produces no output words.

8 Registers
===========

8.1 Access rules
----------------

The block counts a slot phase from 0 to 15. Phase 0 is the first cycle after
reset ends, and the phase advances by one in every cycle. Every access is
carried out in an op cycle, the first cycle at phase 5 or 13 in its access
phase (``s_apb_psel`` and ``s_apb_penable`` high), and completes two cycles
later with ``s_apb_pready`` high. An access therefore takes 2 to 9 wait
states, 9 when its access phase begins in the cycle after an op cycle. The
bound holds for every register and under any other traffic once reset is
over. The completion phase for each start of the access phase is listed
below.

==========================  ========  =================  ===========
Access phase begins at      Op cycle  Completes at       Wait states
==========================  ========  =================  ===========
Phase 6 to 13               Phase 13  Phase 15           9 to 2
Phase 14 to 5               Phase 5   Phase 7            9 to 2
==========================  ========  =================  ===========

A read returns the register as it is in the op cycle. A write takes effect
from the cycle after the op cycle, which is the cycle before completion. The
one exception is a write of ENABLE = 1 to a disabled channel, which takes
effect for input beats from the completion cycle (section 9.1).
Addresses are byte addresses and every register is 32 bits wide. The rules
below apply to every register.

* An address that is not listed, or is not a multiple of 4, completes with
  ``s_apb_pslverr`` high. A write there changes nothing and a read returns 0.
* A write to a read-only register completes with ``s_apb_pslverr`` high and
  changes nothing.
* A read of a write-only register returns 0 without an error.
* ``s_apb_pstrb`` selects the bytes that a write changes. A write with all
  strobes low changes nothing.
* The per-channel block of a channel number of ``NUM_CHANNELS`` or higher is
  unmapped.
* ``s_apb_pprot`` is ignored.

An access that has not completed when ``rst_n`` goes low has no effect. It
is carried out after reset ends as if its access phase began in the first
cycle after reset, so it completes at phase 7, and it takes effect once.

8.2 Global registers
--------------------

The global registers are listed below.

=======  ===============  ======  ===========  ===============================
Offset   Name             Access  Reset        Content
=======  ===============  ======  ===========  ===============================
0x000    ID               RO      0x4D544B52   Block identifier
0x004    VERSION          RO      0x00010000   Version 1.0
0x008    PARAM            RO      N            [7:0] ``NUM_CHANNELS``
0x00C    IRQ_ENABLE       RW      0            [0] frame, [1] CRC, [2] overrun;
                                               [31:3] read 0 and ignore
                                               writes
0x010    IRQ_STATUS       RO      0            [2:0] summaries (section 8.5)
0x014    LEVELS           RO      0            [8:0] input FIFO level,
                                               [24:16] frame queue level
0x018    FRAMES_OUT       RO      0            Frames delivered, wraps
0x01C    FRAMES_LOST      RO      0            Frames dropped or aborted,
                                               wraps
0x020    FRAME_PEND0..3   W1C     0            Frame pending, channels 0-31,
                                               32-63, 64-95, 96-127
0x030    CRC_PEND0..3     W1C     0            CRC failure pending
0x040    OVR_PEND0..3     W1C     0            Overrun pending
=======  ===============  ======  ===========  ===============================

In the pending words at offset B + 4w, bit k belongs to channel 32w + k. Bits
of absent channels read 0. The frame queue level in ``LEVELS`` counts the
frames queued for output whose last word has not yet been transferred, 0 to
256. A read that completes in cycle C shows the input FIFO level after the
transfers and departures up to cycle C - 3, and counts a frame in the frame
queue level until its last word has been transferred in cycle C - 4 or
earlier.

``FRAMES_OUT`` counts a frame when its last word is transferred, not when it
is queued, so a read that completes in cycle C includes the frames whose
last word was transferred up to cycle C - 4. ``FRAMES_LOST`` counts a
dropped or aborted frame at phase 2 of the slot in which its drop or abort
is counted in ``OVR_CNT``, ``CRC_CNT`` or ``ABT_CNT`` (section 8.3).

8.3 Per-channel registers
-------------------------

The block of channel c starts at 0x1000 + 32c. Its registers are listed below.

=======  ==========  ======  ===========  ====================================
Offset   Name        Access  Reset        Content
=======  ==========  ======  ===========  ====================================
+0x00    CFG         RW      0x00813C00   Configuration (section 8.4)
+0x04    CMD         WO      0            [0] CLEAR
+0x08    STATUS      RO      0            Status (section 8.4)
+0x10    CRC_CNT     RW1C    0            [15:0] CRC failures, saturating
+0x14    OVR_CNT     RW1C    0            [15:0] overruns, saturating
+0x18    ABT_CNT     RW1C    0            Aborted frames by reason, four
                                          saturating fields (section 8.4)
=======  ==========  ======  ===========  ====================================

CRC_CNT and OVR_CNT hold at 0xFFFF, and each field of ABT_CNT holds at
0xFF. A write with bit 0 set, under strobe 0, clears CRC_CNT or OVR_CNT. A
write to ABT_CNT clears field k when bit 8k is set under strobe k, so
0x01010101 with all strobes clears all four. Other write data is ignored,
and no error is returned.

A count includes every increment made before the op cycle of the access,
and a clear clears exactly those. An increment made in the op cycle or
later is counted after the access. A read never misses an increment that
the block has made but not yet written to its storage. The increments are
made as listed below, where C is the completion cycle of the access.

=====================  =====================================================
Increment              Made
=====================  =====================================================
Input overrun          In the cycle after the beat's transfer. A read or
                       clear of ``OVR_CNT`` counts or clears the overruns
                       of beats transferred up to cycle C - 4, and an
                       overrun of a beat transferred in C - 3 or later
                       counts after it. The pending bit is set as stated
                       in section 8.5
Page overrun, CRC      At phase 3 of a slot, with the overrun or CRC pending
failure, abort         bit set at phase 2, so before a read or clear whose
                       op cycle is at phase 5 or 13 of the same slot. The
                       slot is k + 5, k + 6 or k + 7, where the beat that
                       completes the sync word (page overrun), the CRC
                       (CRC failure) or the symbol that aborts the frame
                       leaves the input FIFO at phase 0 of slot k
=====================  =====================================================

The frame pending bit of a delivered frame is set at phase 2 of the same slot
as a CRC failure of that frame would be counted. Because the slot of a
frame event is not fixed, the order of its increment or pending bit and a
read or clear whose op cycle lies in slots k + 5 to k + 7 is free.

8.4 Configuration and status fields
-----------------------------------

The fields of ``CFG`` are listed below.

=========  ========  =======  =================================================
Field      Bits      Reset    Meaning
=========  ========  =======  =================================================
ENABLE     [0]       0        Channel enabled
RATE       [2:1]     0        0: 9.6 kbaud, 1: 4.8 kbaud, 2: 2.4 kbaud
CRC_DROP   [3]       0        Drop frames with a bad CRC instead of
                              delivering them flagged
SQ_LEVEL   [15:8]    60       Squelch opens at an RSSI of -SQ_LEVEL dBFS or
                              more and closes at -SQ_LEVEL - 3 dBFS or less
                              (section 9.3)
SYNC_ERR   [19:16]   1        Sync-word bit errors accepted, 0 to 3; larger
                              values act as 3
DOT_RUN    [23:20]   8        Alternating decisions required before the sync
                              word, 4 to 15; smaller values act as 4
=========  ========  =======  =================================================

Other bits read 0 and ignore writes. A write whose RATE is 3, with strobe 0
set, completes with ``s_apb_pslverr`` high and changes no field of ``CFG``.

The fields of ``STATUS`` are listed below. ``BUSY``, ``LOCK``, ``SQ_OPEN``,
``RSSI`` and ``FREQ`` are refreshed at every symbol of the channel. Until
the channel's first symbol after an enable, they keep the values of its
last symbol before it (0 after reset).

=========  ========  ==========================================================
Field      Bits      Meaning
=========  ========  ==========================================================
BUSY       [0]       Burst detected or frame in progress (section 9.3)
LOCK       [1]       Phase loop locked
SQ_OPEN    [2]       Squelch open (section 9.3)
CFG_PEND   [3]       A written ENABLE or RATE waits to take effect: the
                     written ENABLE differs from ACTIVE, or both are 1 and
                     the written RATE differs from the RATE in effect
ACTIVE     [4]       ENABLE in effect
RATE       [6:5]     RATE in effect; while ACTIVE is low, the RATE last in
                     effect (0 after reset)
RSSI       [15:8]    RSSI of the channel in dBFS, signed (section 9.3)
FREQ       [31:16]   Current carrier offset estimate, as header FREQ
=========  ========  ==========================================================

The fields of ``ABT_CNT`` are listed below. Each counts the frames aborted
for its reason (section 7).

=========  ========  ==========================================================
Field      Bits      Abort reason
=========  ========  ==========================================================
LENGTH     [7:0]     Length byte above 64
TIMEOUT    [15:8]    Lock or squelch lost in the frame for 16 symbols
SLIP       [23:16]   Cycle slip (section 9.3)
CLEAR      [31:24]   Clear command (section 9.1)
=========  ========  ==========================================================

8.5 Interrupts
--------------

Each channel has three pending bits. The events that set them are listed
below.

==========  ===============================================================
Source      Set when
==========  ===============================================================
Frame       A frame of the channel is queued for output (delivered outcomes
            of section 7)
CRC         A frame of the channel ends with a bad CRC
Overrun     An input beat or a frame of the channel is dropped for overrun
==========  ===============================================================

``IRQ_STATUS`` bit s is the OR of all pending bits of source s, whatever
``IRQ_ENABLE``. ``irq`` is high while any pending bit of a source enabled in
``IRQ_ENABLE`` is set. It is registered, so it follows a change of the
pending bits or of ``IRQ_ENABLE`` one cycle after the change can be read. A
pending bit is cleared by writing 1 to it, in the op cycle of the write.
When a new event for the bit comes in the op cycle, the bit stays set.

An input overrun comes in the cycle after its beat's transfer, and the
overrun pending bit reads 1 from the cycle after that. A write of 1 to the
bit that completes in cycle C therefore clears the input overruns of beats
transferred up to cycle C - 4, and an input overrun of a beat transferred
in C - 3 or later leaves the bit set after the write. The other events set
their bits at phase 2 of a slot (section 8.3), which is never an op cycle.

9 Channel control
=================

9.1 Enable, clear and reconfiguration
-------------------------------------

Beats leave the input FIFO in the order in which they entered, at most one
per slot, at phase 0. A beat that enters an empty FIFO leaves at the first
phase 0 after its transfer cycle, which is 16 cycles later when it was
transferred at phase 0 itself. A register write applies to a beat when the
write completes before the beat leaves the FIFO.

Writing ENABLE = 1 to a disabled channel takes effect when the write
completes. Beats of the channel transferred in the completion cycle or later
are accepted, and ``STATUS.ACTIVE`` reads 1. The channel's next beat starts
from its initial state: squelch closed, gain and loops at their reset
values, acquisition mode, no frame in progress, beat count 0. A burst whose
preamble starts 4 symbols or more after the enable completes is acquired
like any other.

A clear, by a write of 1 to ``CMD.CLEAR``, returns an enabled channel to its
initial state at its first beat that leaves the input FIFO after the write
completes, except that the beat count continues. A frame in progress is
aborted and counted in ``ABT_CNT.CLEAR``, and a frame already queued for
output is still delivered. A clear of a disabled channel has no effect. A
clear also applies a pending ENABLE or RATE (section 9.2).

The other fields of ``CFG`` (CRC_DROP, SQ_LEVEL, SYNC_ERR, DOT_RUN) take
effect with no clear, from the first beat of the channel that leaves the
input FIFO after the write completes. A frame is dropped for a bad CRC by
the CRC_DROP in effect at the beat that completes its CRC.

The outcome of a write for the beats around it follows from section 8.1 and
is listed below for a beat that leaves the FIFO at phase 0 of slot k.

===========================================  ================================
Access phase of the write begins at          The beat of slot k
===========================================  ================================
Phase 6 to 13 of slot k - 1                  Uses the write (completes at
                                             phase 15, the cycle before)
Phase 14 or 15 of slot k - 1 (15 is the      Does not (completes at phase 7
cycle before the beat leaves), phase 0 of    of slot k), the next beat of the
slot k (the same cycle) or later             channel does
===========================================  ================================

9.2 Pending configuration
-------------------------

A write that changes RATE, or that writes ENABLE = 0, on an enabled channel
does not take effect at once. ``CFG`` reads back the written value and
``STATUS.CFG_PEND`` is high until the change takes effect. The change takes
effect at the first symbol at which the channel is not busy (section 9.3),
plus a fixed delay of 8 input beats, or at the next clear, whichever comes
first. It then acts as a clear: the channel restarts from its initial state
at the new rate, or stops. While a change is pending the channel starts no
new frame. A frame that is in progress when the change is written therefore
completes at the old rate, and a change that takes effect without a clear
command never aborts a frame.

A later write replaces a pending change, and writing back the values in
effect cancels it. A cancelled change never restarts the channel, even when
the fixed delay has already begun. A pending change of a channel that
receives no more beats stays pending.

9.3 Squelch, busy and frame start
---------------------------------

RSSI is the mean power of the channel within the occupied band of section
6.4 (1.25 Rs), signal and noise alike, referred to the input in dBFS. The
power is averaged with a time constant of 16 symbols behind a band limit
that delays it by 4 symbols, and the gain of the AGC is averaged with the
same time constant. The gain average starts again at a gain more than 6 dB
below it. The averages start again when the channel is cleared or enabled,
so on noise RSSI reads about 6 dB below its final value 11 symbols after the
enable, 2.5 dB below after 22 and within 0.1 dB after 64 (Mintaka-RX
demodulation algorithm, section 3.4). RSSI is given in 1 dB units and
saturates at -128 and 127. ``STATUS.RSSI`` shows RSSI at the last symbol,
and the header RSSI is the RSSI at sync found.

The squelch follows a second reading of the same power through the same gain
average, which no register shows. It is taken behind the shorter band limit
of the carrier estimator at 9.6 kbaud and with a lag-one term at 4.8 and 2.4
kbaud. On a constant input it reads about 10 log10(1 - (63/64)^n) dB below
its final value n samples (at 4 sps) after the first sample that the AGC
passes, which is 4 dB below after 8 symbols and 2 dB below after 16. The
squelch opens at a 4-sps sample whose reading is -SQ_LEVEL or more and
closes at one whose reading is -SQ_LEVEL - 3 or less, and ``STATUS.SQ_OPEN``
shows it at the last symbol. The reading lies close to RSSI on noise and on
a burst alone. At 9.6 kbaud it lies about 2 dB above RSSI on a preamble 1.2
kHz off the carrier before the carrier estimate, and above RSSI beside a
strong neighbour in the adjacent channel: about 4 dB on the noise ahead of a
burst with a neighbour 10 dB above the burst, and about 8 dB on an idle
channel with a neighbour 30 dB above its noise (worked cases of the design
review, section 7). At 4.8 kbaud it lies 1.2 to 1.6 dB below RSSI beside a
9.6 kbaud neighbour 10 dB above the burst. SQ_LEVEL is therefore set from
the RSSI of the idle channel with its neighbours silent, and at 9.6 kbaud a
neighbour's leakage can hold the squelch open.

A channel is busy from the first symbol at which its squelch is open, a run
of alternating decisions is seen or a carrier estimate is taken, until its
frame ends or is aborted, or its search times out. Without a carrier
estimate, the search times out when no sync word has been found within 128
symbols of its start or of the last run of alternating decisions, so it
cannot expire inside a preamble. After a carrier estimate, it times out at
the first symbol that is at least 2 x DOT_RUN symbols after the estimate has
settled (DOT_RUN taken as 4 below 4) and at least 18 symbols after the last
symbol that ends a run of DOT_RUN alternating decisions, unless a frame
starts or such a run ends at that symbol. Such a timeout discards the
estimate, so the next burst on the channel is acquired with an estimate of
its own. The acquisition figures are measured with DOT_RUN at its reset
value. The run must form after the estimate has settled, so with DOT_RUN
above 12 a burst whose estimate lands late in its 32-symbol preamble can be
lost. When the timeout, or
the end of a frame, meets a pending change (section 9.2) that is then
cancelled, the estimate is still discarded, within two symbols and 8 input
beats of the cancellation, unless a frame starts first.

A frame starts (sync found) at a symbol at which the sync word is found
(``CFG.SYNC_ERR`` and ``CFG.DOT_RUN``), the squelch is open and no change of
ENABLE or RATE is pending. Lock is not needed, so a frame can start before
``STATUS.LOCK`` is set.

A frame in progress is aborted when lock or squelch is lost for 16
consecutive symbols (TIMEOUT) or at a cycle slip (SLIP). When both come at
one symbol, the abort is counted as a slip. A cycle slip is a move of the
receiver's carrier phase by half a turn against the carrier, after which
the decisions are inverted. It is caused by a change of the carrier
frequency inside the frame that the receiver does not follow. From 8 beats
after sync found, the receiver flags a slip at a symbol at which its
averaged phase error passes a quarter turn (90 degrees), or at which its
tracked phase lies more than a quarter turn from the phase that it predicts
from its frequency. The outcomes of disturbances inside a frame, as
measured on the reference model at 10 dB Eb/N0, are listed below (Rs is the
symbol rate).

===================================  =========================================
Disturbance                          Outcome
===================================  =========================================
Frequency step of 0.03 Rs or more,   SLIP, within 4 symbols of the slip at
held to the end of the frame         0.03 Rs and within 32 symbols at 0.05
                                     and 0.08 Rs
Frequency pulse of two turns over    SLIP
48 symbols (400 Hz at 9.6 kbaud)
Frequency step of 0.02 Rs            Slips in about one frame in five, then
                                     SLIP or TIMEOUT, whichever comes first
Frequency step of 0.015 Rs or less   No slip. The frame is delivered, or
                                     aborted as TIMEOUT when the lock is lost
                                     while the loop catches up
Carrier phase step                   Never a slip. A step of up to a quarter
                                     turn is followed. A larger step is taken
                                     as a smaller step the other way with the
                                     rest of the frame inverted, and a step
                                     of exactly 180 degrees is not seen. The
                                     frame ends with a bad CRC
===================================  =========================================

10 Concurrent requests
======================

Where two requests meet on one register or resource, the outcome is listed
below. C is the completion cycle of an APB access (section 8.1).

=================================================  ===========================
Requests                                           Outcome
=================================================  ===========================
Input overrun of a beat transferred in C - 3 and   Counter reads 1 after the
a clear of that ``OVR_CNT``                        clear
Input overrun of a beat transferred in C - 4 or    The overrun is cleared
earlier and a clear of that ``OVR_CNT``
Page overrun, CRC failure or abort and a clear of  The increment comes first
the counter or field in the same slot              and is cleared
Input overrun and a read of that ``OVR_CNT``       Counted when the beat was
                                                   transferred in C - 4 or
                                                   earlier, also when the
                                                   increment is not yet stored
Interrupt event and write of 1 to its bit, in the  Bit stays set
op cycle of the write
Input and page overrun of one channel in one       Counter advances by 2,
cycle                                              saturating
Overruns on every beat, of one channel or many     Every overrun is counted
CFG write while a change is pending                Latest write pending
CFG write and the commit of the pending change     The commit applies the
                                                   values of the writes that
                                                   completed before its beat
                                                   left the FIFO; a differing
                                                   later write stays pending
CFG write and a beat of the channel leaving the    The beat uses the write
FIFO                                               when the write completed
                                                   before it (section 9.1)
Clear command and a beat of the channel in         Beats that left the FIFO
flight                                             before the clear completed
                                                   are processed before it;
                                                   the clear applies at the
                                                   next beat that leaves the
                                                   FIFO
Two clear commands before the next beat            One clear
Status refresh of a channel and a read of its      Order is free within one
``STATUS``                                         slot
APB access and ``rst_n`` low before it completes   No effect, carried out
                                                   after reset (section 8.1)
Page free (last word sent) and page allocation     The freed page is
of the same channel in the same cycle              available to the
                                                   allocation
FIFO full and a new beat                           The new beat is dropped and
                                                   counted, the FIFO content
                                                   is kept
Beat for a channel whose disable is committed      Discarded, not counted
=================================================  ===========================

11 Channel isolation
====================

The output of a channel, every header field included, depends only on that
channel's beats, its register writes and the order of its beats. It is
bit-identical whatever the other channels carry and however their beats are
interleaved with its own, provided no beat of the channel is dropped for
overrun and the sink does not stall long enough to drop its frames.
