.. ===========================================================================
.. architecture.rst : microarchitecture of Mintaka-RX
.. ===========================================================================

===============================
Mintaka-RX microarchitecture
===============================

1 Structure
===========

One demodulator core is time-shared by all channels. Every input beat gets a
slot of 16 clocks, and the core runs at exactly the aggregate input rate.
A channel's state is never held in the datapath between its samples. Each
unit keeps the state of every channel in its own context bank, reads the row
of the channel when the sample arrives and writes it back before the next
sample of any channel can arrive at the unit.

The units form one chain. Every sample travels with its slot tag (section 3),
and each unit hands the tag on together with its result after a fixed number
of clocks. The chain is listed below with the fixed latency of each unit,
from its ``s_valid`` to its ``m_valid``, and the cycle after issue at which
its result appears.

===  ======================  =========================  ========  ===========
No.  Unit                    Module                     Latency   Output at
===  ======================  =========================  ========  ===========
1    Input FIFO              ``mtk_input_sched``        n/a       n/a
2    Slot issue              ``mtk_ctx_engine``         n/a       0
3    AGC, burst detector     ``mtk_agc``                8         8
4    Derotator               ``mtk_derotator``          6         14
5    Decimator               ``mtk_decimator``          4         18
6    Filter array            ``mtk_filter_array``       18        36
7    FLL, timing, Farrow     ``mtk_fll_timing``         16        52
8    Decision PLL            ``mtk_dd_pll``             16        68
9    Frame synchronizer      ``mtk_frame_sync``         at most   at most 84
                                                        16
10   Frame output            ``mtk_frame_out``          n/a       n/a
11   Registers               ``mtk_regs``               n/a       n/a
===  ======================  =========================  ========  ===========

A latency in the table is exact: every unit produces its result, when it
produces one, exactly that many clocks after its input. The decimator
produces a result only on the last beat of each 4-sps sample, and the FLL and
timing unit only on a symbol strobe. The frame synchronizer writes its events
and frame records at most 16 clocks after its input.

2 Stream contract between units
===============================

Every unit of the chain has the ports below, plus its data ports.

================  ======  ===============================================
Port              Width   Meaning
================  ======  ===============================================
``s_valid``       1       One-cycle strobe, a sample for this unit
``s_tag``         69      Slot tag of the sample
``s_side``        26      Side band (absent on the AGC's input)
``m_valid``       1       One-cycle strobe, the unit's result
``m_tag``         69      Tag handed on unchanged
``m_side``        26      Side band handed on, with this unit's fields
================  ======  ===============================================

``s_valid`` is high for one cycle and at most once in any 16 consecutive
cycles. A unit never stalls. The side band is listed below.

==========  ========  =========================================================
Field       Bits      Written by, meaning
==========  ========  =========================================================
RSSI        [7:0]     AGC, channel power in dBFS, signed, 1 dB units
SQ          [8]       AGC, squelch open
CLIP        [9]       AGC, this sample or, after the decimator, any beat of
                      the 4-sps sample reached full scale
FREQ        [25:10]   Derotator, carrier frequency word, the header's FREQ
                      units
==========  ========  =========================================================

3 Slot tag
==========

The context engine issues one tag per slot that carries a beat. The fields
are defined in ``rtl/mtk_defs.vh`` and listed below.

=========  ========  ==========================================================
Field      Bits      Meaning
=========  ========  ==========================================================
CH         [6:0]     Channel
IDX        [38:7]    Beat count of the channel since it was enabled
SIDX       [54:39]   4-sps sample count since the channel's last clear; the
                      4-sps sample that this beat belongs to
GEN        [58:55]   Clear generation of the channel, advanced by every clear
RATE       [60:59]   Symbol rate in effect
DPHASE     [62:61]   Position of the beat inside its 4-sps sample, 0 to D - 1
CLR        [63]      Clear: every unit uses its reset values instead of the
                      bank row for this sample, then writes back as usual
DISCARD    [64]      The clear is a discard clear (section 6)
TRACK      [65]      Channel in tracking mode, after the events of this beat
REACQ      [66]      A reacquire event applies at this beat
CFGPEND    [67]      A written ENABLE or RATE waits to take effect
DSTROBE    [68]      Last beat of a 4-sps sample (DPHASE = D - 1)
=========  ========  ==========================================================

D is 1, 2 or 4 for 9.6, 4.8 and 2.4 kbaud. A beat with CLR set is issued with
DPHASE = D - 1 and DSTROBE set, so it forms a 4-sps sample of its own and the
clear reaches every unit at once. The channel's next beat has DPHASE 0 and
SIDX advanced by one. Events apply only at beats with DSTROBE set, so the
decimator's output tag, which is the tag of the last beat of the 4-sps
sample, carries every flag.

4 Context banks
===============

Each unit instantiates its banks through ``mtk_ctx_bank``. A bank has one
read and one write port on a single-port array. A write is posted into a
one-entry buffer and drains into the array in the next cycle without a read.
A read of the buffered row returns the buffered data, which is the only
bypass. A unit reads the row of its sample no earlier than its ``s_valid``
and writes it back at most 15 cycles after the read, so a channel that
recurs in the next slot reads the updated row. Two rows per channel are
allowed, on consecutive cycles. An assertion checks that a bank is never
read at a row of an uncleared channel.

Arrays over 4,096 bits map to the SRAM macros of IHP SG13G2 through
``mtk_sram_1p`` and ``mtk_sram_2p``. Smaller arrays are flip-flops. The
banks are listed below.

==========  ============================  ================================
Bank        Owner                         Contents
==========  ============================  ================================
entry       ``mtk_ctx_engine``            IDX, SIDX, DPHASE, GEN, mode,
                                          pending clear, active ENABLE
                                          and RATE
event       ``mtk_ctx_engine``            Pending event and target
agc         ``mtk_agc``                   Gain, power, impulse reference,
                                          squelch, blanking count
nco         ``mtk_derotator``             Carrier phase, frequency word,
                                          FLL hold count
decim       ``mtk_decimator``             CIC integrators and combs, clip
line        ``mtk_filter_array``          32 samples of 10 + 10 bits
timing      ``mtk_fll_timing``            Timing phase and integrator,
                                          Farrow history
fll         ``mtk_fll_timing``            FLL error history (section 7)
pll         ``mtk_dd_pll``                Phase, frequency integrator,
                                          lock, EVM, slip tracker
sync        ``mtk_frame_sync``            State, bit history, counters,
                                          length, CRC, partial byte
==========  ============================  ================================

5 Channel events
================

The frame synchronizer changes the mode of earlier units through the event
store in the context engine. The write port carries ``ev_channel``,
``ev_code``, ``ev_index`` (the IDX of the sample that raised the event) and
``ev_gen`` (its GEN). An event whose GEN differs from the channel's current
GEN was raised before a clear and is discarded. Otherwise its target is
``ev_index`` + 8 (``MTK_EVENT_DELAY``), and it merges with the pending event
of the channel by priority: CONFIG over REACQ over TRACK. A new event of the
same code as the pending one is ignored, so the earlier target stands.

At issue, the pending event applies at the first beat of the channel with
DSTROBE set whose IDX has reached the target, compared modulo 2^32. TRACK
sets the tracking mode. REACQ clears it and sets REACQ in the tag. CONFIG
loads the written ENABLE and RATE and acts as a discard clear. The
decision of the synchronizer on a sample is at most 84 clocks after issue,
so with beats of one channel in consecutive slots its event is in the store
before the beat at the target is issued.

6 Clears
========

A clear writes nothing to the banks. The tag carries CLR and every unit uses
its reset values for that sample. An init clear (DISCARD low) is issued on
the first beat after the channel is enabled, when the bank rows hold unknown
data. A discard clear (DISCARD high) is issued for a clear command and a
CONFIG event. On a discard clear the frame synchronizer reads its old row
first, and if the channel was inside a frame it sends an ABORT record, which
frees the page and is counted. Every clear advances GEN, drops the pending
event, loads the written ENABLE and RATE and returns the channel to
acquisition mode. After ``rst_n`` every channel is disabled.

A clear that disables the channel is still issued as a beat, so the abort
reaches the output.

7 FLL error history
===================

The FLL closes a loop across units. The FLL and timing unit writes the
correction
of 4-sps sample n at most 52 clocks after the issue of its last beat. The
derotator applies that error at the first beat of 4-sps sample n + 3, which
is issued at least 48 clocks after sample n's last beat and read by the
derotator 8 clocks after its issue, at 56 clocks or later.

The FLL and timing unit applies the loop gain itself, so the history holds
frequency corrections, signed, in units of 1/16 of a frequency-word LSB. The
history row of a channel holds the corrections of the newest three 4-sps
samples, the SIDX of the newest and the GEN at which it was written
(``MTK_FLLH_*`` in ``rtl/mtk_defs.vh``). The derotator reads the row through
``fll_rd_en`` and ``fll_rd_channel`` and gets ``fll_rd_data`` in the next
cycle. At the first beat of 4-sps sample n it adds the entry with SIDX n - 3 to its
frequency word, which keeps four fraction bits. An entry of another
GEN, and every entry for n below 3, reads as zero. An assertion checks that
the entry for n - 3 is present whenever GEN matches and n is 3 or more. After
a REACQ the derotator zeroes its frequency word and skips the errors of the
next three 4-sps samples, which were computed before the reacquire.

8 Frame records
===============

The synchronizer sends at most one record per symbol to the output, on the
ports ``fr_*``. The records are listed below.

=========  ==================================================================
Record     Fields used
=========  ==================================================================
START      ``fr_timestamp``, ``fr_rate``, ``fr_rssi``, ``fr_freq``,
           ``fr_flags`` (INV)
BYTE       ``fr_byte``, ``fr_index`` (payload byte number from 0)
END        ``fr_length``, ``fr_snr``, ``fr_flags`` (CRCERR, INV, CLIP)
ABORT      ``fr_abort`` (reason)
=========  ==================================================================

Every START is followed by exactly one END or ABORT of the same channel. The
output allocates a page at START and drops the frame when both pages of the
channel are occupied. It writes bytes on one fixed phase of the slot,
queues the page descriptor at END, reads the frame straight from its page
for the stream and frees the page after ``tlast``.

9 Registers and units
=====================

``mtk_regs`` drives the written configuration of every channel as flat
vectors (field of channel c at ``[c*W +: W]``). The context engine returns
the ENABLE and RATE in effect (``act_enable``, ``act_rate``), and CFG_PEND is
their difference from the written values. A write of ``CMD.CLEAR`` is a
one-cycle ``clear_req_valid`` with the channel. The synchronizer reports
channel status at every symbol on ``st_*``. Counter increments and interrupt
events arrive as one-cycle strobes with a channel number.

10 Budgets
==========

The budgets are listed below.

===================================  =====================================
Item                                 Budget
===================================  =====================================
Clock                                78.6432 MHz at the slow corner
Slot                                 16 clocks per beat
Filter multipliers                   12, two pipeline stages, at most 14
                                     issue cycles per slot
Issue to synchronizer decision       at most 96 clocks (84 as built)
Last CRC symbol to ``tlast``         at most 256 clocks
===================================  =====================================
