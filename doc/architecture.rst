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

The carrier estimator (``mtk_freq_est``) and the burst detector
(``mtk_burst_det``, part of the AGC and burst detector unit) sit beside the
filter array on the decimator output, with the same latency of 18 clocks.
The estimator takes its band-limited samples from the filter array's line
row (``s_lag0`` with ``s_lag_valid`` two clocks after ``s_valid``, and
``s_lag1``, ``s_lag4`` and ``s_lag16`` a clock later) and keeps no sample
history of its own. The burst detector takes ``s_lag0``, ``s_lag1`` as its
previous sample at 4.8 and 2.4 kbaud, and ``s_burst``, the sample of the
band limit of its RSSI at every rate, which the filter array forms from
the same line row 4 clocks after ``s_valid``. Both hand their results
to the FLL and timing unit with the filter outputs of the same tag. The FLL
and timing unit writes the burst detector's RSSI and SQ into the side band
that it hands on.

2 Stream contract between units
===============================

Every unit of the chain has the ports below, plus its data ports.

================  ======  ===============================================
Port              Width   Meaning
================  ======  ===============================================
``s_valid``       1       One-cycle strobe, a sample for this unit
``s_tag``         86      Slot tag of the sample
``s_side``        27      Side band (absent on the AGC's input)
``m_valid``       1       One-cycle strobe, the unit's result
``m_tag``         86      Tag handed on unchanged
``m_side``        27      Side band handed on, with this unit's fields
================  ======  ===============================================

``s_valid`` is high for one cycle and at most once in any 16 consecutive
cycles. A unit never stalls. The side band is listed below.

==========  ========  =========================================================
Field       Bits      Written by, meaning
==========  ========  =========================================================
RSSI        [7:0]     Up to the filter array, the AGC's gain code G of the
                      beat (the decimator hands on that of the last beat).
                      After the FLL and timing unit, the burst detector's
                      RSSI in dBFS, signed, 1 dB units
SQ          [8]       Zero up to the filter array. After the FLL and timing
                      unit, the burst detector's squelch state
CLIP        [9]       AGC, this sample or, after the decimator, any beat of
                      the 4-sps sample reached full scale. After the FLL and
                      timing unit, any beat since the unit's previous
                      output for the channel
FREQ        [25:10]   Derotator, carrier frequency word, the header's FREQ
                      units
SETTLE      [26]      FLL and timing unit, the symbol was formed while the
                      carrier estimate settled and is forced to zero
==========  ========  =========================================================

3 Slot tag
==========

The context engine issues one tag per slot that carries a beat. The fields
are defined in ``rtl/mtk_defs.vh`` and listed below. The tag is 86 bits wide.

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
SQ_LEVEL   [76:69]   ``CFG.SQ_LEVEL``, used by the burst detector
SYNC_ERR   [80:77]   ``CFG.SYNC_ERR``, used by the frame synchronizer
DOT_RUN    [84:81]   ``CFG.DOT_RUN``, used by the frame synchronizer
CRC_DROP   [85]      ``CFG.CRC_DROP``, handed to the output on the END record
=========  ========  ==========================================================

D is 1, 2 or 4 for 9.6, 4.8 and 2.4 kbaud. A beat with CLR set is issued with
DPHASE = D - 1 and DSTROBE set, so it forms a 4-sps sample of its own and the
clear reaches every unit at once. The channel's next beat has DPHASE 0 and
SIDX advanced by one. Events apply only at beats with DSTROBE set, so the
decimator's output tag, which is the tag of the last beat of the 4-sps
sample, carries every flag.

The four configuration fields are the written values that the register RAM
holds when the beat's configuration is read (section 9.4). They are raw
register fields, and each unit applies the limits of its field itself
(SYNC_ERR above 3 acts as 3, DOT_RUN below 4 acts as 4). No unit receives
the configuration of a channel any other way.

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
``mtk_sram_1p`` and ``mtk_sram_2p``. Smaller arrays are flip-flops. A bank
can lower this limit through the ``FLOP_LIMIT`` parameter of
``mtk_ctx_bank`` and ``mtk_sram_1p``. The burst bank sets it to 1,024 bits,
because its 63-bit row would otherwise be up to 4,096 flip-flops with a read
multiplexer as wide as the channel count. It is then placed in one macro
from 17 channels up, a 256 x 64 macro at 128 channels. Every other bank
keeps the default. The banks are listed below.

==========  ============================  ================================
Bank        Owner                         Contents
==========  ============================  ================================
entry       ``mtk_ctx_engine``            IDX, SIDX, DPHASE, tracking
                                          mode (section 11.4)
event       ``mtk_ctx_engine``            Pending event and 4-bit target,
                                          in flip-flops (section 11.5)
agc         ``mtk_agc``                   Power estimate, low-beat or
                                          stretch count and sum, blanking
                                          hold, stretch flag
burst       ``mtk_burst_det``             In-band power average, squelch,
                                          gain average, in-band power
                                          average of the RSSI
nco         ``mtk_derotator``             Carrier phase, frequency word,
                                          FLL hold count
decim       ``mtk_decimator``             Sum and carry of the 4-sps
                                          sample, clip
line        ``mtk_filter_array``          32 samples of 10 + 10 bits
timing      ``mtk_fll_timing``            Timing phase and integrator,
                                          Farrow history, CLIP since the
                                          last output
fll         ``mtk_fll_timing``            FLL error history (section 7)
freq_est    ``mtk_freq_est``              Leaky sums, power and its slow
                                          reference, count, state, step
pll         ``mtk_dd_pll``                Phase, frequency integrator,
                                          amplitude and magnitude
                                          averages, lock, EVM average, its
                                          reference and outlier hold, slip
                                          reference, turn averages
sync        ``mtk_frame_sync``            State, bit history, counters,
                                          length, CRC, partial byte,
                                          polarity or owed REACQ,
                                          estimate flag of the search
==========  ============================  ================================

The row widths are listed below, per channel, for ``NUM_CHANNELS`` = 128.
The context banks were read from the elaborated design. The event target and
the register RAM are the widths of sections 11.5 and 9.1.

==========================  ============  ==================================
Bank                        Bits          Storage at 128 channels
==========================  ============  ==================================
entry (context engine)      51            SRAM macro
event targets               4             Flip-flops (512 bits)
agc                         61            SRAM macro
nco                         40            SRAM macro
decim                       63            One 256 x 64 macro
line                        640           Five 256 x 64 macros (two rows)
timing                      206           SRAM macros
fll history                 74            Two-port SRAM macros
burst                       63            One 256 x 64 macro
freq_est                    251           SRAM macros
pll                         219           SRAM macros
sync                        96            SRAM macros
Total of the context        1,768
registers (``mtk_regs``)    111           Four 256 x 32 two-port macros
==========================  ============  ==================================

The context total is above the requirement's figure of about 1.2 kbit per
channel. The line row (640 bits), which the filters and the carrier
estimator share, and the timing and PLL rows account for the difference.
The widths of the agc, burst, freq_est, pll and sync rows are those of the
algorithm document, section 9.1.

5 Channel events
================

The frame synchronizer changes the mode of earlier units through the event
store in the context engine. The write port carries ``ev_channel``,
``ev_code``, ``ev_index`` (bits [3:0] of the IDX of the sample that raised
the event) and ``ev_gen`` (its GEN). An event whose GEN differs from the
channel's current GEN was raised before a clear and is discarded. Otherwise
its target is IDX + 8 (``MTK_EVENT_DELAY``), and it merges with the pending
event of the channel by priority: CONFIG over REACQ over TRACK. A new event
of the same code as the pending one is ignored, so the earlier target stands.

At issue, the pending event applies at the first beat of the channel with
DSTROBE set whose IDX has reached the target. TRACK sets the tracking mode.
REACQ clears it and sets REACQ in the tag. CONFIG applies only when the
slot configuration (section 9.4) still differs from ACT_ENABLE and ACT_RATE,
in the sense of ``STATUS.CFG_PEND``. It then loads the written ENABLE and
RATE and acts as a discard clear. Otherwise it is dropped at that beat, so a
change that a later write cancelled never restarts the channel. A REACQ that
merged with such a CONFIG is dropped with it, so the frame synchronizer
keeps a REACQ raised while CFGPEND is set and sends it again once CFGPEND is
low (algorithm document, section 8.3). The decision
of the synchronizer on a sample is at most 84 clocks after issue, so with
beats of one channel in consecutive slots its event is in the store before
the beat at the target is issued.

5.1 Narrow target
-----------------

The target is kept as 4 bits (``MTK_EVENT_TGT_W``, the width of
2 x ``MTK_EVENT_DELAY``), not as a full IDX, and compared modulo 16. The
comparison is exact because the distance between the IDX of a beat and the
target of a pending event of its channel always lies between -7 and +3, as
shown below.

* When the event merges, its sample's beat has committed and at most 5
  further beats of the channel have committed (84 clocks hold at most 5
  slots after the commit of that beat). The next commit therefore has IDX at
  least ``ev_index`` + 1, which is target - 7.
* The event applies at the first beat with DSTROBE set at or past the
  target, and DSTROBE recurs every D beats (D at most 4), so no pending event
  sees a beat beyond target + 3.
* Every clear drops the pending event, and only a clear changes D or
  restarts the beat sequence.

The store keeps the bound (``ev_index`` + 7) mod 16. At the commit, the
4-bit difference of the last IDX of the entry row (bits [3:0]) and the bound
is taken, and the event is due when its bit 3 is 0, which is the range 0 to
7, so IDX + 1 has reached the target. Only the 4 low bits of IDX take part
in the due test, so the 32-bit subtraction of the earlier design leaves the
commit path. The full IDX remains in the entry row and the tag for
TIMESTAMP.

An assertion in the context engine checker keeps a 32-bit shadow of every
pending target in simulation and checks that the distance stays between -7
and +3 and that the narrow test agrees with the full one at every commit.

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
END        ``fr_length``, ``fr_snr``, ``fr_flags`` (CRCERR, INV, CLIP,
           DROP)
ABORT      ``fr_abort`` (reason)
=========  ==================================================================

Every START is followed by exactly one END or ABORT of the same channel.

The output takes one record per slot, at phase 0, from a record buffer of
two entries. The synchronizer's input is at phase 8 and its record follows
by 1 to 16 clocks, so at most one record arrives in the 16 cycles from
phase 9 to the next phase 8. A record that arrives in phases 1 to 8 waits
for the next phase 0, and the record of the next slot can arrive before
then, so two entries are needed. The oldest entry is taken at every
phase 0, so after that take the buffer holds at most the record of the
slot before, and no third record can arrive. The frame output checker
asserts that a record never finds the buffer full.

The output allocates a page at START and drops the frame when both pages of
the channel are occupied. It writes bytes on one fixed phase of the slot,
queues the page descriptor at END, reads the frame straight from its page
for the stream and frees the page after ``tlast``.

9 Registers and units
=====================

``mtk_regs`` decodes the APB4 transfers and holds the global registers and
the interrupt pending bits. ``mtk_regs_store`` holds the configuration,
status and counters of every channel in one two-port RAM, with the pipeline
that serves every access to it, the overrun pending store and the row valid
flags. A unit receives the configuration of a channel only with a beat of
that channel, through the tag (section 3). No register bus of
``NUM_CHANNELS`` fields leaves the register unit.

9.1 Register RAM
----------------

The RAM has one row per channel. The row is listed below.

=============  ==========  =====================================================
Field          Bits        Content
=============  ==========  =====================================================
ENABLE         [0]         ``CFG.ENABLE`` as written
RATE           [2:1]       ``CFG.RATE`` as written
CRC_DROP       [3]         ``CFG.CRC_DROP``
SQ_LEVEL       [11:4]      ``CFG.SQ_LEVEL``
SYNC_ERR       [15:12]     ``CFG.SYNC_ERR``
DOT_RUN        [19:16]     ``CFG.DOT_RUN``
BUSY           [20]        ``STATUS.BUSY``
LOCK           [21]        ``STATUS.LOCK``
SQ_OPEN        [22]        ``STATUS.SQ_OPEN``
RSSI           [30:23]     ``STATUS.RSSI``
FREQ           [46:31]     ``STATUS.FREQ``
CRC_CNT        [62:47]     CRC failures
OVR_CNT        [78:63]     Overruns, without the pending input overruns
ABT_LENGTH     [86:79]     Aborts for a length byte above 64
ABT_TIMEOUT    [94:87]     Aborts for lost lock or squelch
ABT_SLIP       [102:95]    Aborts for a cycle slip
ABT_CLEAR      [110:103]   Aborts by a discard clear
=============  ==========  =====================================================

The row is 111 bits wide. The RAM is built through ``mtk_sram_2p`` and maps
to four ``RM_IHPSG13_2P_256x32_c2_bm_bist`` macros at 128 channels, of which
rows 128 to 255 are unused. At 32 channels or fewer the wrapper builds it
from flip-flops.

Reset does not write the RAM. Each channel has a row valid flag in
flip-flops, cleared by ``rst_n``. A row whose flag is low reads as its reset
value (``CFG`` of ``MTK_CFG_RESET``, status and counts zero), and the first
write of the row sets the flag. Every register therefore holds its reset
value from the first cycle after reset.

9.2 Slot phases of the register RAM
-----------------------------------

``mtk_regs_store`` counts the slot phase as the context engine does, from
0 in the first cycle after reset, and its checker asserts that the two
counts are equal. Every access to the RAM is an op. An op reads its row on
the read port in its op cycle R, merges its change into the row in R + 1
and writes the row on the write port in R + 2 when the row changed. In
R + 1 the row is taken from the op of R - 1 when that op had the same row,
else from the op of R - 2, else from the RAM. These two forwarding registers
are the only bypass, and they also cover a read and a write of one row in
the same cycle, whose RAM result is not used. At most one op starts in a
cycle, at the phases listed below.

=====  ==================================  ===================================
Phase  Op                                  Source
=====  ==================================  ===================================
0      Sweep                               Overrun pending store
1      Sweep                               Overrun pending store
2      Slot configuration read             ``cfg_rd_valid`` of the context
                                           engine
3      Frame output event                  Event holding register
4      Sweep                               Overrun pending store
5      APB access                          Access phase in progress
6      Sweep                               Overrun pending store
7      Status write                        Status holding store
8      Sweep                               Overrun pending store
9      None
10     Sweep                               Overrun pending store
11     None
12     Sweep                               Overrun pending store
13     APB access                          Access phase in progress
14     Sweep                               Overrun pending store
15     Status write                        Status holding store
=====  ==================================  ===================================

The ops are as follows.

* APB access. The op serves the transfer whose access phase is in progress
  in the op cycle. A CFG write merges the written bytes, a counter clear
  zeroes the selected fields, and a read takes the register from the merged
  row. A CFG write whose RATE is 3 under strobe 0 is decoded as an error in
  R, so the op writes no row and raises no ``cfg_wr_valid``. The read data
  is registered at the end of R + 1, and
  ``s_apb_pready`` is high in R + 2. Accesses to global registers take the
  same cycles without touching the RAM, so every access has the same timing
  (section 9.6).
* Slot configuration read. The context engine presents the channel of its
  beat in phase 2 and receives the six CFG fields in phase 3 (section 9.4).
  The op writes nothing.
* Frame output event. ``page_ovr_valid``, ``crc_fail_valid`` and
  ``abort_valid`` (with ``abort_reason``) load a one-entry holding register.
  The op adds 1, saturating, to OVR_CNT, CRC_CNT or the abort field of the
  reason. The frame output takes at most one record per slot, at phase 0,
  and strobes these in phase 1 only, which its checker asserts.
* Status write. ``st_valid`` loads a two-entry holding store with the
  channel and the five status fields, and the ops of phases 7 and 15 write
  the oldest entry. The synchronizer's output follows its input at phase 8
  by 1 to 16 clocks, so at most one strobe falls in the 16 cycles from
  phase 9 to the next phase 8. Two strobes can therefore meet in one slot
  (at phases 8 and 9), but both are written by phase 7 of the next slot,
  before a third can arrive. The register store checker asserts that a
  strobe never finds the store full.

The frame output event op and the status ops clear the valid bit of the
entry that they take. An op whose holding register is empty writes nothing.
* Sweep. See section 9.3.

The phases of the APB ops and of the configuration read are chosen so that
no CFG write changes a row between its configuration read in phase 2 and
the commit of the context engine in phase 3.

9.3 Counter increments
----------------------

Input overruns come from ``in_ovr_valid`` with ``in_ovr_channel``, at most
one per cycle and for any channel, which is faster than the RAM takes
them. They are merged in a pending store of 8 bits per channel in
flip-flops (OVR_DEFER). A strobe adds 1 to the channel's pending count. A
sweep op serves the channel of a sweep pointer, which advances by one per
sweep op modulo ``NUM_CHANNELS``. It takes the whole pending count in its
op cycle, leaving there only a strobe of the same cycle, and adds the taken
count to OVR_CNT of the row in R + 1, saturating at 0xFFFF. A sweep that
takes zero writes nothing.

The pending count never exceeds 240. A slot has 8 sweep ops, so a channel
is taken exactly every 256 cycles at 128 channels, and more often at fewer.
The input FIFO is popped in phase 0 whenever it holds a beat, so its level
in phase 1 is at most 255 and no beat transferred in phase 1 is dropped for
overrun. ``in_ovr_valid`` follows the transfer by one cycle, so it is low in
phase 2 of every slot, and any 256 cycles hold at most 240 strobes. The
input scheduler checker asserts that ``ovr_valid`` is low two cycles after
``slot_pop``, and the register store checker that no pending count exceeds
240.

OVR_CNT reads as the row's count plus the channel's pending count in the
op cycle, saturated at 0xFFFF. Each part saturates only where the sum would,
so the result is the exact saturating count of all increments. A read
therefore includes every strobe before its op cycle: those up to R - 2 are
in the RAM or a forwarding register, and those of R - 1 are in the pending
count. A strobe in the op cycle itself is counted after the read.

A clear of OVR_CNT sets the channel's pending count to the strobe of the op
cycle and zeroes the field in R + 1. A sweep op of the same channel in
R - 1 or R - 2 is part of the forwarded row and is cleared with it. A page
overrun goes through the frame output event op, so an input and a page
overrun of one channel in one cycle add 2.

CRC_CNT and the four abort fields change only by the frame output event op
in phase 3 and by APB ops in phases 5 and 13. An event strobed in phase 1 is
therefore counted before a clear in the same slot and cleared by it.

9.4 Configuration with the slot
-------------------------------

In phase 2 the context engine presents ``cfg_rd_valid`` and
``cfg_rd_channel`` for the beat that it has taken from the input scheduler.
The register store returns ENABLE, RATE, CRC_DROP, SQ_LEVEL, SYNC_ERR and
DOT_RUN of that channel in phase 3 from its merge stage, as a context bank
returns its row. The commit uses ENABLE and RATE as the written values of
section 11.3 (loaded by a clear, compared for CFGPEND), and the issue
places the other four fields in the tag. The values are those of every CFG
write whose op was in phase 13 of the previous slot or earlier.

The enable of a disabled channel cannot wait for the channel's slot,
because a disabled channel has no beats. Every CFG write op with strobe 0
set and a RATE other than 3 raises ``cfg_wr_valid`` for one cycle in R + 1
(phase 6 or 14), with the channel and the written ENABLE and RATE. A write
of RATE 3 is refused in R and raises nothing (section 9.2). When the
channel's ``act_enable`` is low and ENABLE is 1, the context engine sets
``act_enable``, loads ``act_rate`` and sets INIT_PEND at the end of that
cycle. Otherwise it ignores the strobe, and the commit of the channel's
next beat finds a pending change in the slot configuration.

``STATUS`` takes ACTIVE and RATE from the context engine. In the op cycle
of a read the register store drives ``act_rd_channel``, and the context
engine returns ``act_rd_enable`` and ``act_rd_rate`` of that cycle from
its flip-flops. CFG_PEND is computed from these and the written values of
the merged row.

The frame synchronizer copies CRC_DROP of the tag into the END record as
flag DROP (``fr_flags[3]``), and the output drops a frame with a bad CRC
when that flag is set. The CRC_DROP of a frame is therefore the value
carried by the beat that completes its CRC.

9.5 Ports between the registers and the units
---------------------------------------------

The ports of ``mtk_regs`` towards the units are listed below. The flat
buses ``cfg_enable``, ``cfg_rate``, ``cfg_crc_drop``, ``cfg_sq_level``,
``cfg_sync_err``, ``cfg_dot_run`` and ``act_rate`` are removed.
``act_enable`` stays a flat bus from the context engine to the input
scheduler (section 12).

======================  ===  =====  ============================================
Port                    Dir  Width  Timing and content
======================  ===  =====  ============================================
``cfg_rd_valid``        in   1      Phase 2, the context engine took a beat
``cfg_rd_channel``      in   7      Channel of the beat, with ``cfg_rd_valid``
``cfg_rd_enable``       out  1      Phase 3, written ENABLE
``cfg_rd_rate``         out  2      Phase 3, written RATE
``cfg_rd_crc_drop``     out  1      Phase 3, CRC_DROP
``cfg_rd_sq_level``     out  8      Phase 3, SQ_LEVEL
``cfg_rd_sync_err``     out  4      Phase 3, SYNC_ERR
``cfg_rd_dot_run``      out  4      Phase 3, DOT_RUN
``cfg_wr_valid``        out  1      Phase 6 or 14, a CFG write with strobe 0
``cfg_wr_channel``      out  7      Channel, with ``cfg_wr_valid``
``cfg_wr_enable``       out  1      Written ENABLE, with ``cfg_wr_valid``
``cfg_wr_rate``         out  2      Written RATE, with ``cfg_wr_valid``
``clear_req_valid``     out  1      Phase 6 or 14, a write of ``CMD.CLEAR``
``clear_req_channel``   out  7      Channel, with ``clear_req_valid``
``act_rd_channel``      out  7      Phase 5 or 13, channel of the APB op
``act_rd_enable``       in   1      Same cycle, ``act_enable`` of the channel
``act_rd_rate``         in   2      Same cycle, ``act_rate`` of the channel
``st_valid``            in   1      At most once from phase 9 to the next
                                    phase 8, with ``st_channel`` and the
                                    status fields
``in_ovr_valid``        in   1      Any cycle but phase 2, with
                                    ``in_ovr_channel``
``page_ovr_valid``      in   1      Phase 1 only, with ``page_ovr_channel``
``crc_fail_valid``      in   1      Phase 1 only, with ``crc_fail_channel``
``abort_valid``         in   1      Phase 1 only, with ``abort_channel`` and
                                    ``abort_reason`` (``MTK_ABORT_*``)
``frame_queued_valid``  in   1      Any cycle, with ``frame_queued_channel``
======================  ===  =====  ============================================

At most one of ``page_ovr_valid``, ``crc_fail_valid`` and ``abort_valid``
is high in a cycle. ``frame_sent_valid``, ``frame_lost_valid`` and the two
levels are unchanged.

9.6 APB timing
--------------

An access is served by the first APB op (phase 5 or 13) that falls in its
access phase and completes two cycles later. An access phase that begins in
an op cycle takes 2 wait states, and one that begins in the cycle after an
op cycle takes 9, which is the longest. The APB checker asserts that
``s_apb_pready`` rises within 9 cycles of the first cycle of every access
phase once reset is over. Full-rate traffic (a setup phase in the cycle
after each completion) completes one access every 8 cycles, and no other
traffic delays it.

While ``rst_n`` is low the ops in flight are dropped, the row valid flags,
pending counts and holding registers are cleared and ``s_apb_pready`` is
low. A transfer that has not completed is served again after reset, at
phase 5, and completes at phase 7. Every effect that its earlier op may
have had was undone by the reset, so the transfer takes effect once.

9.7 Worked cases
----------------

The cases below were worked through the phases of section 9.2.

==========================================  ===================================
Case                                        Outcome
==========================================  ===================================
CFG write whose access phase begins in      Op at phase 5, completes at 7,
phase 2, the cycle of the channel's         after the read. The beat of this
configuration read                          slot keeps the old values, the
                                            channel's next beat gets the new
Clear of CRC_CNT (op at phase 5) and a      The increment is applied at
CRC failure strobed in phase 1 of the       phase 3 and cleared at phase 5,
same slot                                   the counter reads 0
Clear of OVR_CNT and an input overrun       The pending count becomes 1 and
strobed in the op cycle                     the field 0, the counter reads 1
Overrun on every beat of a long burst,      At most 15 strobes per slot, no
channels 0 to 127 in turn                   pending count above 240, every
                                            count exact
CFG write of RATE 3 under strobe 0 to a     Completes with ``s_apb_pslverr``,
disabled channel (0x00813C07 to channel     no row write and no
5's CFG at 0x10A0)                          ``cfg_wr_valid``. CFG and STATUS
                                            are unchanged and the channel's
                                            beats are still discarded
Status strobes at phases 8 and 9 of one     Both are held, written at
slot                                        phase 15 and phase 7 of the next
                                            slot
Reset in the cycle after an APB write op    The write and its ``cfg_wr_valid``
of CFG, before completion                   are undone, the row reads its reset
                                            value, the transfer completes at
                                            phase 7 after reset and writes once
==========================================  ===================================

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
Register RAM ops                     14 of 16 phases per slot
APB wait states                      at most 9
Overrun pending count                at most 240 of 255
Event target distance                -7 to +3 of -8 to +7
===================================  =====================================

11 Context engine and input scheduler
=====================================

11.1 Slot phases
----------------

The context engine counts the slot phase from 0 to 15, starting with the
first cycle after reset (section 8.1 of the interface datasheet), and pops
the input FIFO once per slot. The first pop is in that first cycle, when
the FIFO is still empty. The phases of one slot are listed below.

=====  ======================================================================
Phase  Action
=====  ======================================================================
0      ``slot_pop`` high, the FIFO row is read
1      FIFO data back, ENABLE and enable epoch of the beat checked again
2      ``beat_valid`` high when the slot carries a beat, entry row read,
       ``cfg_rd_valid`` to the register store
3      Commit: slot configuration back, clear, event and sequence decided,
       per-channel flags updated, entry row written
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
Slot configuration                       Read in P + 2 and returned in
                                         P + 3, loaded by a clear and
                                         compared for CFGPEND
``cfg_wr_valid`` of a disabled channel   Sets ``act_enable`` at the end of
                                         its cycle (phase 6 or 14)
=======================================  ===================================

A pending CONFIG event whose beat is due is dropped without a clear when
the slot configuration read for that beat no longer differs from
ACT_ENABLE and ACT_RATE (section 5).

``clear_req_valid`` and ``cfg_wr_valid`` come only in phases 6 and 14, so
neither meets a commit, and each is seen by the first beat of its channel
popped after it. When ENABLE of ``cfg_wr_valid`` is 1 and the channel's
``act_enable`` is low, ``act_enable`` is high and ``act_rate`` is loaded
from the strobe's RATE from the next cycle, with an init clear pending. A
clear command of a channel whose ``act_enable`` is low is ignored. When an
init clear and a discard clear are both pending, the beat is an init clear.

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
EV_TARGET       4      Bound of the pending event's target (section 5.1)
==============  =====  ======================================================

The rows of a disabled channel hold stale data. The first beat after an
enable is an init clear, which issues IDX 0 and SIDX 0 without reading the
row and then writes it.

11.5 Event store
----------------

The pending code and the 4-bit target bound of every channel are kept in
flip-flops (section 5.1). An accepted event writes both in its own cycle,
and the commit reads them through a multiplexer of the slot's channel. An
event of cycle P + 2 or earlier is therefore seen by the commit in P + 3
without a bypass, and the event port accepts an event in every cycle. The
two-port target array and its bypass register of the earlier design are
removed.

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

The isolation proof is bounded. Its 60 cycles hold the reset and four
slots, which issue at cycles 5, 21, 37 and 53. The unbounded frame proof and
the per-channel reference model of the context engine testbench cover
longer runs.

12 Per-channel flip-flop arrays
===============================

Per-channel state is kept in RAM unless a port needs it for an arbitrary
channel in any cycle, or several channels at once. The arrays that remain
in flip-flops are listed below with their size at 128 channels.

====================  ================  ======  ================================
Unit                  Array             Bits    Reason
====================  ================  ======  ================================
``mtk_regs_store``    Row valid         128     Reset must give every register
                                                its reset value in one cycle
``mtk_regs_store``    OVR_DEFER         1,024   Input overruns come in every
                                                cycle for any channel, faster
                                                than the RAM takes them
``mtk_regs``          Frame, CRC and    384     ``IRQ_STATUS`` and ``irq`` are
                      overrun pending           the OR of all channels in every
                                                cycle, and a pending word is
                                                read and cleared 32 channels
                                                at once
``mtk_ctx_engine``    ACT_ENABLE        128     The input scheduler decides the
                                                fate of every transferred beat
                                                in its cycle, for any channel
``mtk_ctx_engine``    ACT_RATE          256     Loaded by an enable outside the
                                                channel's slot and read by any
                                                APB op
``mtk_ctx_engine``    GEN               512     Compared with ``ev_gen`` by an
                                                event in any cycle
``mtk_ctx_engine``    INIT_PEND,        256     Set by an enable or a clear
                      CLEAR_PEND                command in any cycle
``mtk_ctx_engine``    EV_CODE           256     Merged with an event in any
                                                cycle
``mtk_ctx_engine``    Event target      512     Written by an event in any
                                                cycle (section 11.5)
``mtk_input_sched``   Enable epoch,     256     Follow ``act_enable`` in every
                      previous enable           cycle, checked at pop for any
                                                channel
``mtk_frame_out``     Page owner and    256     A record and a page free of
                      page number               different channels meet in one
                                                cycle
``mtk_frame_out``     Page busy         256     Same, two pages per channel
Total                                   4,224
====================  ================  ======  ================================

The register unit keeps no copy of a configuration, status or counter
field in flip-flops besides the holding and forwarding registers of
section 9.2, which hold at most two rows each.
