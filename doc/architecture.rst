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
produces a result only on the last beat of each 4-sps sample. The FLL and
timing unit produces one on a symbol strobe and on every sample whose tag
carries CLR or REACQ, so that clears and reacquires reach the PLL and the
synchronizer; without a strobe its symbol is zero. The frame synchronizer writes its events
and frame records at most 16 clocks after its input.

The carrier estimator (``mtk_freq_est``) sits beside the filter array on
the decimator output, with the same latency of 18 clocks, and hands its
estimate to the FLL and timing unit with the filter outputs of the same tag.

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
allowed, on consecutive cycles. A row is used only after the channel's init
clear (section 6), so no unit depends on a row that was never written. No
assertion checks this at the banks; the context engine's reference test
checks that every enable is followed by an init clear.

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

The row widths as built are listed below, per channel, for
``NUM_CHANNELS`` = 128. They were read from the elaborated design.

==========================  ============  ==================================
Bank                        Bits          Storage at 128 channels
==========================  ============  ==================================
entry (context engine)      51            SRAM macro
event targets               32            Flip-flops (4,096 bits)
agc                         62            SRAM macro
nco                         40            SRAM macro
decim                       129           SRAM macros
line                        640           Five 256 x 64 macros (two rows)
timing                      205           SRAM macros
fll history                 74            Two-port SRAM macros
freq_est                    416           SRAM macros
pll                         160           SRAM macros
sync                        95            SRAM macros
Total                       1,904
==========================  ============  ==================================

The total is above the requirement's figure of about 1.2 kbit per channel.
The carrier estimator's row (416 bits) and the wider timing and PLL rows
account for the difference.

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

The carrier estimate of a burst reaches the derotator through the same
history, as the entry of the sample that carries it, and the FLL writes zero
entries while the estimate is formed.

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

11 Context engine and input scheduler
=====================================

11.1 Slot phases
----------------

The context engine counts the slot phase from 0 to 15, starting with the
first cycle after reset, and pops the input FIFO once per slot. The first
pop comes 16 cycles after reset. The phases of one slot are listed below.

=====  ======================================================================
Phase  Action
=====  ======================================================================
0      ``slot_pop`` high, the FIFO row is read
1      FIFO data back, ENABLE and enable epoch of the beat checked again
2      ``beat_valid`` high when the slot carries a beat, entry and target
       rows read
3      Commit: clear, event and sequence decided, per-channel flags updated,
       entry row written
4      ``m_valid`` high with the tag, ``m_i`` and ``m_q``
5      Entry write drains from the bank buffer into the array
=====  ======================================================================

A beat that answers a pop is issued at phase 4 of the same slot when its
channel is enabled, so ``m_valid`` comes exactly 4 cycles after
``slot_pop``. A ``beat_valid`` in any cycle other than 2 cycles after a pop
is ignored, and so is a beat of a channel of ``NUM_CHANNELS`` or higher.

11.2 Input scheduler
--------------------

The input FIFO is a 256 x 32 two-port array. A beat enters it in the cycle
in which it is transferred, so the fate of a beat (section 4.2 of the
interface datasheet) is decided in that cycle from ``act_enable`` and the
FIFO level of that cycle. A pop of the same cycle does not make room for it.
The FIFO row is listed below.

=========  ========  ========================================================
Field      Bits      Content
=========  ========  ========================================================
Q          [11:0]    ``s_axis_tdata[27:16]``
I          [23:12]   ``s_axis_tdata[11:0]``
CH         [30:24]   ``s_axis_tuser``
EPOCH      [31]      Enable epoch of the channel at the transfer
=========  ========  ========================================================

The ports of the pop side are listed below.

=================  ==========================================================
Port               Timing and content
=================  ==========================================================
``slot_pop``       One cycle, from the context engine, pops at most one row
``beat_valid``     Exactly 2 cycles after ``slot_pop``, for one cycle, low
                   when the FIFO was empty or the beat was discarded at pop
``beat_channel``   Channel of the beat, with ``beat_valid``
``beat_data``      I in [23:12] and Q in [11:0], with ``beat_valid``
``ovr_valid``      One cycle, the cycle after a beat was dropped for a full
                   FIFO, with ``ovr_channel``
``fifo_level``     Rows in the FIFO, 0 to 256, registered
=================  ==========================================================

Every rise of a channel's ``act_enable`` flips its epoch bit. At pop the
beat is discarded when its channel is disabled or its EPOCH differs from
the current one, which catches a beat that waited through a disable and a
new enable. One bit is enough because a channel is disabled only by the
commit of one of its own beats, and that beat entered after every beat of
the channel that was in the FIFO at the previous enable.

11.3 Ordering of requests
-------------------------

The requests that can meet a beat in flight are ordered as listed below.
P is the cycle of the beat's ``slot_pop`` and P + 3 its commit.

=======================================  ===================================
Request                                  Seen by the beat popped at P
=======================================  ===================================
``clear_req_valid`` in cycle P or        Yes, the beat is a discard clear
earlier
``clear_req_valid`` after cycle P        No, it applies at the next beat
Event in cycle P + 2 or earlier          Yes, merged before the commit
Event in cycle P + 3                     No, merged after the commit, with
                                         the GEN and pending code that the
                                         commit leaves
``cfg_enable``, ``cfg_rate``             Values of cycle P + 3, loaded by a
                                         clear and compared for CFGPEND
=======================================  ===================================

A channel whose ``act_enable`` is low and whose ``cfg_enable`` is high in a
cycle has ``act_enable`` high and ``act_rate`` loaded from ``cfg_rate`` from
the next cycle, with an init clear pending. A clear command of a channel
whose ``act_enable`` is low is ignored. When an init clear and a discard
clear are both pending, the beat is an init clear.

11.4 Entry store
----------------

The per-channel state is split between a context bank and flip-flops. The
bank holds what only the commit reads and writes, and the flip-flops hold
what the other ports need in any cycle. The entry bank row is listed below.

=========  ========  ========================================================
Field      Bits      Content
=========  ========  ========================================================
IDX        [31:0]    IDX of the last issued beat
SIDX       [47:32]   SIDX of the last issued beat
DPHASE     [49:48]   DPHASE of the last issued beat
TRACK      [50]      Tracking mode after the last issued beat
=========  ========  ========================================================

The flip-flop fields of each channel are listed below.

==============  =====  ======================================================
Field           Bits   Content
==============  =====  ======================================================
ACT_ENABLE      1      ENABLE in effect, drives ``act_enable``
ACT_RATE        2      RATE in effect, drives ``act_rate``
GEN             4      Clear generation, compared with ``ev_gen``
INIT_PEND       1      Init clear pending, set by an enable
CLEAR_PEND      1      Discard clear pending, set by a clear command
EV_CODE         2      Pending event, ``MTK_EV_*`` code
==============  =====  ======================================================

The rows of a disabled channel hold stale data. The first beat after an
enable is an init clear, which issues IDX 0 and SIDX 0 without reading the
row and then writes it.

11.5 Event store
----------------

The pending code of every channel is kept in flip-flops and its target,
``ev_index`` + 8, in a two-port array of 32 bits per channel. An accepted
event writes the target in its own cycle. The target row of the slot's
channel is read at phase 2. An event accepted in the same cycle for the
same channel skips that read, and the commit takes the target from a
one-entry bypass register instead. The event port therefore accepts an
event in every cycle.

11.6 Assertions and proofs
--------------------------

The bound checkers of the context bank, the two-port RAM wrapper, the input
scheduler and the context engine hold the concurrent assertions. The
formal proofs run on the context engine with ``NUM_CHANNELS`` = 4. They are
listed below.

===========  ==========  ====================================================
Proof        Depth       Property
===========  ==========  ====================================================
progress     Unbounded   ``slot_pop`` exactly once in 16 cycles, at most one
                         issue in 16 cycles, 4 cycles after its pop, and every
                         beat of an enabled channel that answers a pop issued
frame        Unbounded   The flip-flop fields of channel 0 change only
                         through a beat, clear command, event or enable of
                         channel 0, and its entry row is written only by its
                         own commit
isolation    60 cycles   Two engines with equal channel 0 inputs and free
                         inputs of the other channels issue equal channel 0
                         tags and hold equal channel 0 fields
===========  ==========  ====================================================

The isolation proof is bounded. Its 60 cycles hold the reset and three
slots, which issue at cycles 20, 36 and 52. The unbounded frame proof and
the per-channel reference model of the context engine testbench cover
longer runs.
