.. ===========================================================================
.. ds_architecture.rst : microarchitecture of Mintaka-DS
.. ===========================================================================

===============================
Mintaka-DS microarchitecture
===============================

1 Structure
===========

Mintaka-DS is built like Mintaka-RX. One core is time-shared by all channels,
every input beat gets a slot of 16 clocks, and every unit keeps the state of
every channel in its own context banks, reads the row of a beat's channel
when the beat arrives and writes it back within 16 clocks. The slot, the tag,
the bank rules, the event store and the clears of the Mintaka-RX
microarchitecture, sections 2 to 6, hold here unless this document says
otherwise. The modules of Mintaka-RX are instantiated in ``mtk_ds_top``
with parameters where they differ (section 2), and the new modules take the
prefix ``mtk_ds_``.

The units are listed below in slot order, with the fixed latency of each from
its ``s_valid`` to its ``m_valid`` and the cycle after issue at which its
result appears. A beat is issued at phase 4 of its slot.

===  ========================  =========================  ========  ===========
No.  Unit                      Module                     Latency   Output at
===  ========================  =========================  ========  ===========
1    Input FIFO                ``mtk_input_sched``        n/a       n/a
2    Slot issue                ``mtk_ctx_engine``         n/a       0
3    AGC and impulse blanker   ``mtk_agc``                8         8
4    Derotator                 ``mtk_derotator``          6         14
5    Scaling to 10 bits        ``mtk_decimator``          4         18
6    Chip matched filter       ``mtk_filter_array``       18        36
7    Burst detector (RSSI)     ``mtk_burst_det``          18        36
8    Code search               ``mtk_ds_search``          at most   at most 148
                                                          112
9    Despreading, tracking     ``mtk_ds_track``           16        52
10   Decision PLL              ``mtk_dd_pll``             16        68
11   Frame synchronizer        ``mtk_frame_sync``         at most   at most 84
                                                          16
12   Frame output              ``mtk_frame_out``          n/a       n/a
13   Registers, code table     ``mtk_regs``               n/a       n/a
===  ========================  =========================  ========  ===========

The search and the tracking unit both take the filter array's output at
cycle 36. The search ends in the handoff store (section 5), and its other
outputs are not used downstream. The tracking unit produces a result on
every symbol of a channel that is out of SEARCH, on an idle strobe every 256
beats in SEARCH, and on every beat whose tag carries CLR or REACQ (section
6.4), so the PLL and the synchronizer see every clear, reacquire and
pending disable. Because the tracking unit has the latency of the FLL and
timing unit of Mintaka-RX, the PLL, the synchronizer, the frame output and
the register unit run on the slot phases of Mintaka-RX, and every phase
stated in the Mintaka-RX microarchitecture for them holds here.

2 Reused modules
================

The modules of Mintaka-RX that Mintaka-DS instantiates, and the parameters
that it sets, are listed below. Every parameter defaults to the Mintaka-RX
value, so ``mtk_rx_top`` sets none of them and its build and tests are
unchanged. ``TAG_W`` is the width of ``s_tag`` and ``m_tag`` and of the tag
registers. The fields of ``MTK_TAG_*`` keep their bits, and the bits above
85 are handed on unchanged.

======================  ===================  ==========================  ====================================
Module                  Parameter            Mintaka-DS value            What it changes
======================  ===================  ==========================  ====================================
``mtk_input_sched``     none                 n/a                         n/a
``mtk_ctx_engine``      none                 n/a                         Issues the 86-bit tag, which the top
                                                                         widens (section 3)
``mtk_agc``             ``TAG_W``            ``MTK_DS_TAG_W``            Tag width
``mtk_derotator``       ``TAG_W``,           ``MTK_DS_TAG_W``, 1         Tag width. Its FLL history is
                        ``HISTORY_COUNT``                                written by the tracking unit.
                                                                         With ``HISTORY_COUNT`` it counts
                                                                         samples since the last clear or
                                                                         REACQ (section 7.1)
``mtk_decimator``       ``TAG_W``,           ``MTK_DS_TAG_W``, 0         Without the CIC the unit has no
                        ``USE_CIC``                                      bank and forms the D = 1 result
                                                                         directly, y = sat((x + 2) >> 2)
                                                                         to -511 to 511, with the same
                                                                         latency, CLIP and side band. This
                                                                         is bit-identical to the CIC at
                                                                         D = 1, whose output is x(b)
``mtk_filter_array``    ``TAG_W``,           ``MTK_DS_TAG_W``, 0, 0      Without the band-edge filters the
                        ``BAND_EDGE``,                                   narrow and wide outputs are zero
                        ``BURST_BAND``                                   and their products are not
                                                                         scheduled, and without the burst
                                                                         band limit ``m_burst`` is zero.
                                                                         The RRC, its line bank, the lag
                                                                         outputs and the latency of 18 stay
``mtk_burst_det``       ``TAG_W``,           ``MTK_DS_TAG_W``, 19526,    Tag width. Only RSSI is used. The
                        ``OFFSET_9K6``,      10, 8, 0, 0, 0, 8           offset C of RATE 0 takes out the
                        ``LEAK_SHIFT``,                                  band limit's gain halfway between
                        ``GAIN_SHIFT``,                                  noise (+1.44 dB against 12 kHz)
                        ``GAIN_JUMP``,                                   and the spread signal (+0.61 dB).
                        ``LAG``, ``BAND``,                               B averages over 1,024 beats and
                        ``GAIN_LEAK_SHIFT``                              the gain over 256 with the
                                                                         truncated step and no restart on
                                                                         a step of the gain, and neither
                                                                         the lag-one term nor the second
                                                                         average B2 is built (the
                                                                         algorithm document's section on
                                                                         RSSI)
``mtk_dd_pll``          ``TAG_W``,           ``MTK_DS_TAG_W``,           The shift that turns the frequency
                        ``FREQ_SHIFT``       ``MTK_DS_PLL_FREQ_SHIFT``   integrator into header units at
                                             (16)                        RATE 0, 10 for 9.6 kbaud and 16
                                                                         for 150 baud
``mtk_frame_sync``      ``TAG_W``,           ``MTK_DS_TAG_W``,           ``fr_rate`` carries tag bits
                        ``HDR_SEL_LSB``,     ``MTK_DS_HDR_SEL_LSB``      [HDR_SEL_LSB +: HDR_SEL_W], which
                        ``HDR_SEL_W``,       (86), ``MTK_DS_HDR_SEL_W``  are RATE in Mintaka-RX and CODE
                        ``SEARCH_TIMEOUT``,  (4),                        here. The search timeout in
                        ``REACQ_IDLE``       ``MTK_DS_SYNC_TIMEOUT``     symbols. With ``REACQ_IDLE`` a
                                             (24), 1                     REACQ outside a frame returns the
                                                                         synchronizer to IDLE with no event,
                                                                         and ``SETTLED_BOUNDS``, which
                                                                         follows it, turns the settled
                                                                         search bounds off
``mtk_frame_out``       ``HDR_SEL_W``        4                           Width of ``fr_rate``, placed at
                                                                         header word 0 bits [20 +: W]
``mtk_regs``,           ``DS_MAP``           1                           The map of the Mintaka-DS
``mtk_regs_store``                                                       interface datasheet (section 10)
======================  ===================  ==========================  ====================================

Without the band-edge filters the filter line also drops its difference
pre-adders, which only the b filters use.

Defaults: ``TAG_W`` = ``MTK_TAG_W``, ``USE_CIC`` = 1, ``BAND_EDGE`` = 1,
``FREQ_SHIFT`` = 10, ``HISTORY_COUNT`` = 0, ``HDR_SEL_LSB`` = 59, ``HDR_SEL_W`` = 2,
``BURST_BAND`` = 1, ``OFFSET_9K6`` = 19444, ``LEAK_SHIFT`` = 6,
``GAIN_SHIFT`` = 5, ``GAIN_LEAK_SHIFT`` = 6, ``GAIN_JUMP`` = 3072, ``LAG`` = 1,
``BAND`` = 1, ``OFFSET_BAND`` = 19102, ``OFFSET_BAND_4K8`` = 19049,
``OFFSET_BAND_2K4`` = 19036,
``SEARCH_TIMEOUT`` = 127, ``REACQ_IDLE`` = 0, ``SETTLED_BOUNDS`` = 1 without
``REACQ_IDLE`` and 0 with it, ``DS_MAP`` = 0.

``REACQ_IDLE`` is needed because the squelch of Mintaka-DS follows the
channel state. A detection abandoned in PULL_IN or TRACK would otherwise
leave the synchronizer in its search with the squelch closed. It would then
stay busy for 24 idle strobes, hold off a pending disable, and send a
second REACQ that empties a candidate list already filling with a new
burst. Mintaka-RX leaves it at 0, where a REACQ outside a frame only
restarts the search history, and keeps the settled search bounds. A pending
disable's CONFIG event may still leave on the REACQ beat itself, as it would
on an idle strobe.

The register unit with ``DS_MAP`` = 1 has the ports of section 10.3, which
``mtk_rx_top`` ties to zero or leaves open. The carrier estimator
``mtk_freq_est`` and the FLL and timing unit ``mtk_fll_timing`` are not
instantiated. ``mtk_farrow``, ``mtk_freq_cordic``, ``mtk_sine_table``,
``mtk_ctx_bank`` and the RAM wrappers are used inside the new units.

3 Slot tag and side band
========================

The tag is the Mintaka-RX tag with two fields appended, defined in
``rtl/mtk_ds_defs.vh``. It is 98 bits wide.

=========  ========  ==========================================================
Field      Bits      Meaning
=========  ========  ==========================================================
(RX tag)   [85:0]    As in the Mintaka-RX microarchitecture, section 3. RATE
                     is 0, DPHASE 0 and DSTROBE 1 on every beat, and
                     SQ_LEVEL carries THRESH
CODE       [89:86]   ``CFG.CODE`` of the slot configuration
THRESH     [97:90]   ``CFG.THRESH`` of the slot configuration
=========  ========  ==========================================================

The register store returns THRESH on ``cfg_rd_sq_level`` and CODE on
``cfg_rd_code`` in the commit cycle (phase 3). ``mtk_ds_top`` registers
CODE one cycle after ``cfg_rd_valid``, which is that cycle, and appends it and the tag's SQ_LEVEL field to the
context engine's ``m_tag`` at phase 4, so both fields are the values of the
same configuration read as the rest of the tag. The burst detector's
squelch, which reads SQ_LEVEL, is not used.

The side band is that of Mintaka-RX. The tracking unit writes it as the FLL
and timing unit does, with the DS meaning below.

==========  ========  =========================================================
Field       Bits      Written by the tracking unit
==========  ========  =========================================================
RSSI        [7:0]     The burst detector's RSSI of the beat
SQ          [8]       1 when the state after the beat is PULL_IN, TRACK or
                      FRAME and the symbol does not abandon the detection
CLIP        [9]       Any beat since the unit's previous output for the
                      channel reached full scale
FREQ        [25:10]   The derotator's word of the beat, handed on
SETTLE      [26]      1 on every symbol in PULL_IN and on the first symbol in
                      TRACK, so the PLL restarts on each and starts its phase
                      from the next
==========  ========  =========================================================

4 Code search
=============

``mtk_ds_search`` follows its fixed interface, which is the port list of
the unit testbench: ``u_line`` (``mtk_ds_line``, quantizer and search line),
``u_fft`` (``mtk_ds_fft``, despreading, odd twiddles, FFT and bin powers) and
``u_cand`` (``mtk_ds_cand``, floor, looks, tests, detection and replacement),
with the algorithm document's section on the code search, which is exact.
Its latency ``SEARCH_LAT`` = ``LINE_LAT`` + ``FFT_LAT`` + ``CAND_LAT`` is
fixed and at most 112 clocks, and the value of each part is stated with
its module. The unit holds several beats at once and uses every resource once per
16 phases.

The search reads the chips of the tag's CODE through ``code_rd_sel`` and
``code_rd_chips``, a combinational read of the flip-flop code table in the
register unit (section 10.2). Its outputs are valid with ``m_valid``. Only
``m_det`` with the handoff fields and ``m_tag`` is used in the top. The
search bank (``u_cand.u_bank``) holds SEARCHING, the fill count, the floor,
the even half's best bin and eight candidates in 445 bits per channel
(``MTK_DS_ROW_W``).

The search keeps running on every beat in every state. It evaluates halves
only while its SEARCHING bit is set. That bit is cleared at its own
detection and set again by every beat that carries CLR or REACQ, which also
empties the candidate list. The floor is updated on every complete window,
so it is current when the channel returns to SEARCH.

5 Handoff
=========

The search's decision for beat j arrives at cycle 36 + ``SEARCH_LAT`` after
the issue of j, when later beats of the channel may have passed the tracking
unit. The handoff is therefore applied at a fixed delay of
``MTK_DS_HANDOFF_DELAY`` = 8 samples, at the channel's beat with SIDX = j + 8,
through a per-channel handoff store that the tracking unit owns.

The store is a ``mtk_sram_2p`` of ``NUM_CHANNELS`` rows of 34 bits. Its row
is listed below.

=======  ========  ==========================================================
Field    Bits      Content
=======  ========  ==========================================================
SIDX     [15:0]    SIDX of the detecting beat j
GEN      [19:16]   GEN of that beat
PHASE    [26:20]   ``m_det_phase``, code phase of the candidate handed off
BIN      [33:27]   ``m_det_bin``, its bin, signed
=======  ========  ==========================================================

Beside the store, a pending flag per channel is kept in flip-flops, cleared
by reset. A search result with ``m_det`` writes the row of its channel and
sets the flag in the cycle after ``m_valid``, at most 149 clocks after the
issue of j. The tracking unit reads the row and the flag at its
``s_valid``, 164 clocks or more after the issue of j for the beat j + 8, so
the row is always present in time. Eight is the smallest delay that holds
with ``SEARCH_LAT`` = 112, because 16 x 7 + 36 = 148 clocks would meet the
write.

At each beat in SEARCH the tracking unit takes the handoff when the flag is
set, GEN equals the tag's GEN and the tag's SIDX equals SIDX + 8 modulo
2^16, and the beat carries neither CLR nor REACQ. It clears the flag when it
takes the handoff, at every beat that carries CLR or REACQ, and at every
beat whose GEN differs from the row's. A set and a clear of one flag in the
same cycle leave it set. The flag catches a row that was never written
after reset and a row whose SIDX recurs after 2^16 samples, which the GEN
and SIDX check alone would take again. The tracking unit's checker asserts
that a set flag with the tag's GEN never has a tag SIDX past SIDX + 8.

The search stops after its detection, so a second detection cannot come
before the handoff is taken, and a CLR or REACQ between them discards it.
The handoff gives the code phase to half a chip and the carrier to one bin
(75 Hz, 2,048 units of the FLL history). The carrier is the FLL history
entry of the beat j + 8 that takes the handoff, so the derotator applies it
from sample j + 11, and the code NCO places chip 0 at least 39 beats after
the take, at j + 47 or later. How the tracking unit places its code NCO and
loads the carrier from them is stated in the algorithm document's section
on tracking.

6 Tracking unit
===============

6.1 Ports
---------

``mtk_ds_track #(NUM_CHANNELS)`` despreads and tracks every channel that is
out of SEARCH and holds the channel state. Its ports are listed below.

======================  ===  =========================  ===========================================
Port                    Dir  Width                      Timing and content
======================  ===  =========================  ===========================================
``clk``, ``rst_n``      in   1                          Clock and reset
``s_valid``             in   1                          Filter array ``m_valid``, cycle 36
``s_tag``               in   ``MTK_DS_TAG_W``           Tag of the beat
``s_side``              in   ``MTK_SIDE_W``             Side band, CLIP and FREQ used
``s_mf_i``, ``s_mf_q``  in   ``MTK_FILT_W``             Matched-filter output
``s_rssi``              in   ``MTK_RSSI_W``             Burst detector RSSI, with ``s_valid``
``code_rd_sel``         out  ``MTK_DS_CODE_SEL_W``      Code table entry, the tag's CODE
``code_rd_chips``       in   ``MTK_DS_CHIPS``           Chips of that entry, same cycle
``ho_valid``            in   1                          Search ``m_valid`` and ``m_det``
``ho_tag``              in   ``MTK_DS_TAG_W``           Search ``m_tag``
``ho_phase``            in   ``MTK_DS_PHASE_W``         Search ``m_det_phase``
``ho_bin``              in   ``MTK_DS_BIN_W``           Search ``m_det_bin``
``lock_valid``          in   1                          PLL ``m_valid``, cycle 68
``lock_channel``        in   ``MTK_CH_W``               Channel of the PLL result
``lock_value``          in   1                          PLL ``m_lock``
``fll_rd_en``           in   1                          Derotator history read, as in Mintaka-RX
``fll_rd_channel``      in   ``MTK_CH_W``               Channel of the read
``fll_rd_data``         out  ``MTK_FLLH_W``             History row, the cycle after the read
``m_valid``             out  1                          Result strobe, cycle 52 (phase 8)
``m_tag``               out  ``MTK_DS_TAG_W``           Tag handed on
``m_side``              out  ``MTK_SIDE_W``             Side band (section 3)
``m_i``, ``m_q``        out  ``MTK_SYM_W``              Prompt, or zero on an idle, CLR or REACQ
                                                        result
``ev_valid``            out  1                          REACQ event, cycle 52 (phase 8) only
``ev_channel``          out  ``MTK_CH_W``               Channel
``ev_code``             out  ``MTK_EV_W``               Always ``MTK_EV_REACQ``
``ev_index``            out  ``MTK_EVENT_TGT_W``        IDX[3:0] of the beat
``ev_gen``              out  ``MTK_GEN_W``              GEN of the beat
``ts_valid``            out  1                          Status strobe with every ``m_valid``
``ts_channel``          out  ``MTK_CH_W``               Channel
``ts_state``            out  ``MTK_DS_STATE_W``         State after the beat
``ts_phase``            out  ``MTK_DS_CODE_PHASE_W``    Code phase for ``PHASE``
``ts_nosync``           out  1                          The beat carries REACQ and the channel
                                                        was in PULL_IN or TRACK
======================  ===  =========================  ===========================================

6.2 Work per beat
-----------------

For every beat the unit reads its rows at ``s_valid``, and then, as the
algorithm document's section on tracking states exactly:

1. takes a due handoff (section 5) and places the code NCO;
2. advances the code NCO by one beat and forms at most one interpolated
   sample with the cubic Farrow interpolator (``mtk_farrow``) from the
   matched-filter history, on-time or half-time;
3. multiplies the sample by the chip of the code NCO's position and adds it
   to the prompt or to the early and late sums, and keeps the half prompt
   and the energy that the FLL and the abandon rule use;
4. at the loop beat of a symbol, the channel's beat after the one that
   formed its sample k = 127, updates the DLL from the early-minus-late
   power, the floor, the abandon count and the arm averages, runs the
   first 6 FLL iterations, rotates the prompt by the phase of the pull-in,
   decides the state and restarts the sums;
5. at the beat after a loop beat in TRACK or FRAME, runs the last 6 FLL
   iterations from the track row, and on the seven beats after the loop
   beat that ends PULL_IN, runs one step of the pull-in estimate;
6. writes the FLL history row of the beat (section 7.1);
7. writes its rows back and hands on its result.

The interpolator's sample comes out at cycle 13 of its beat, too late for
the symbol work to follow in the same slot, so every symbol's work is
done at its loop beat. A loop beat, a beat that resumes the FLL and a beat
of the estimate never coincide for one channel, because the loop beats of
a channel are at least 255 beats apart.

The prompt is rotated by the pull-in phase in this unit because the FLL
history carries frequency corrections only. A constant phase commutes with
the matched filter and the correlators, so this is the derotator phase load
of the floating-point model, and the DLL, FLL and abandon rule, which use
powers and cross products, do not see it.

6.3 Slot window
---------------

The cycles of the unit, counted from its ``s_valid`` (cycle 36 after issue),
are listed below. A beat is a loop beat, an FLL resume beat or an estimate
beat at most, so the four 16 x 16 multipliers and the CORDIC of the symbol
work are used by one of them per slot, and the estimate borrows them.

=====  ======================================================================
Cycle  Action
=====  ======================================================================
0      Reads of the track and corr rows, the handoff row and flag, and the
       lock flag. ``code_rd_sel`` driven
1      Rows back, handoff decision
2      Code NCO step and placement
2-13   Farrow (``mtk_farrow`` stages), chip product and correlator sums at
       13. Energy squares at 13, added at 15
2-12   Loop beat: half-prompt cross product (2), early and prompt powers
       (3), late power (4), prompt rotation (5), floor (2), arm averages
       and low test (6, 7), discriminator (7 to 11), DLL, counts and state
       decision (12). FLL CORDIC normalised at 5 and 6, iterations 0 to 5
       at 8 to 13
2-8    FLL resume beat: CORDIC state from the track row at 2, iterations 6
       to 11 at 3 to 8, entry rounded for cycle 14
2-13   Estimate beat: products or CORDIC iterations of the step listed in
       the algorithm document's section on the pull-in estimate
13     DLL phase step added to the fraction
14     FLL history write (cycle 50 after issue)
15     Bank writes, at most 15 cycles after the reads
16     ``m_valid``, ``ev_valid``, ``ts_valid`` (cycle 52, phase 8)
=====  ======================================================================

6.4 Results
-----------

The unit hands on a result in the cases below and in no other.

==========================  ===================================================
Beat                        Result
==========================  ===================================================
Carries CLR or REACQ        Zero symbol, SETTLE 0, SQ 0
State after the beat        Idle strobe when SIDX[7:0] is 0xFF: zero symbol,
SEARCH                      SETTLE 0, SQ 0
State after the beat        At the loop beat of a symbol: the rotated
PULL_IN, TRACK or FRAME     prompt, SETTLE and SQ of section 3
==========================  ===================================================

The idle strobes refresh ``STATUS`` in SEARCH and let the synchronizer raise
the CONFIG event of a pending disable while the channel is not busy. A
zero symbol gives the PLL no phase error and the synchronizer constant
decisions, so it can neither start a dotting run nor find a sync word.

6.5 Banks
---------

The unit's banks are listed below. The fields of the track and corr rows
are listed in the algorithm document's section on word lengths, and their
widths were read from the elaborated design.

==========  ============================  =========================================
Bank        Macro at 128 channels         Contents
==========  ============================  =========================================
track       ``mtk_ctx_bank``, SRAM,       State and flags, code NCO count,
            128 x 698                     fraction and rate, pull-in count,
                                          prompt ring, estimate and CORDIC
                                          state, prompt rotation, floor, arm
                                          averages, low count, CLIP since the
                                          last result, and the FLL corrections
                                          of the two samples before the newest
                                          (2 x 18 bits)
corr        ``mtk_ctx_bank``, SRAM,       Matched-filter history for the Farrow
            128 x 329                     interpolator, prompt, early and late
                                          sums, half prompt, previous
                                          half-time sample, energy
fll         ``mtk_sram_2p``, 128 x 74     FLL history, RX format (section 7.1)
handoff     ``mtk_sram_2p``, 128 x 34     Handoff store (section 5)
pending     Flip-flops, 128 x 1           Handoff pending flags
lock        Flip-flops, 128 x 1           PLL lock of the channel's last
                                          result
==========  ============================  =========================================

7 Channel state and loops
=========================

7.1 Carrier loop through the derotator
--------------------------------------

The tracking unit writes one FLL history row per beat in the format of the
Mintaka-RX microarchitecture, section 7 (``MTK_FLLH_*``): the corrections of
the newest three samples in 1/16 of a frequency-word LSB, the SIDX of the
newest and the GEN. Every beat of Mintaka-DS is a sample, so the derotator
adds the entry of sample n - 3 at sample n. Because the derotator reads
only the newest row, and the channel's beats can be far apart, every row
carries the corrections of the two samples before the newest, which the
tracking unit keeps in its track row.

Mintaka-RX drops every entry for a sample n below 3, with n the 16-bit
SIDX, which also drops the entries written just before SIDX wraps. A
handoff's carrier is a single entry, so a handoff at SIDX 65533 to 65535
would be lost. With ``HISTORY_COUNT`` = 1 the derotator decides by the
2-bit count of samples since the last clear or REACQ that its nco row
already holds, and the rule on SIDX below 3 is not applied. As in
Mintaka-RX, a restart at sample R drops the entries of samples R - 2,
R - 1 and R, which the tracking unit writes as zero. The entries are listed
below. Every other entry is zero.

===========================  ===================================  ============
Entry                        Beat                                 Derotator
                                                                  from
===========================  ===================================  ============
Handoff carrier, 2,048       Handoff beat j + 8                   j + 11
units per bin
Pull-in estimate             Fourth beat after the loop beat      Loop beat
                             that ends PULL_IN                    + 7
FLL correction               Beat after the loop beat of every    Loop beat
                             symbol in TRACK and FRAME            + 4
===========================  ===================================  ============

The derotator zeroes its
word at every CLR and REACQ and skips the three entries written before it,
so a channel returns to SEARCH with the derotator at zero frequency. The
model of the algorithm document includes the 3-sample delay.

7.2 Phase lock feedback
-----------------------

The PLL's lock reaches the tracking unit for the lost-lock rule in TRACK.
Every PLL result (``lock_valid``, cycle 68) writes the channel's lock flag,
and the tracking unit reads the flag at cycle 36 of every beat and uses it
at loop beats. The result of a loop beat reaches the PLL after that read,
and the channel's next loop beat is at least 255 beats later, so the flag
used is always the lock of the channel's previous result, whatever the
other channels do. LOCK falling is therefore acted on one symbol after
the PLL drops it. Reset clears the flags.

7.3 States and events
---------------------

The channel state is held in the track row and computed for every beat. The
transitions and their paths are listed below. A REACQ event goes through the
event store of the context engine, which applies it at the channel's beat
with IDX + 8, where it sets REACQ in the tag. Every unit then acts on that
beat: the search empties its list, restarts its fill count and sets
SEARCHING, the tracking unit enters SEARCH and drops a pending handoff, the
derotator zeroes its word, the PLL restarts, and the synchronizer restarts
its history and, with ``REACQ_IDLE``, goes idle.

===========  ===========  ============================  ========================
From         To           Decided by                    Path
===========  ===========  ============================  ========================
SEARCH       PULL_IN      Search detection at beat j    Handoff store, at j + 8
PULL_IN      TRACK        Tracking unit, pull-in done   Track row, same beat
PULL_IN      SEARCH       Tracking unit, abandon or     REACQ event, phase 8
                          pull-in timeout
TRACK        FRAME        Synchronizer, sync found      TRACK event, phase 12,
                                                        tag TRACK set at IDX + 8
TRACK        SEARCH       Tracking unit, abandon or     REACQ event, phase 8
                          lost lock
TRACK        SEARCH       Synchronizer, search timeout  REACQ event, phase 12
                          (24 symbols) or slip
FRAME        SEARCH       Synchronizer, frame end or    REACQ event, phase 12
                          abort
any          SEARCH       Clear                         CLR in the tag
===========  ===========  ============================  ========================

The state after a beat is FRAME whenever the tag's TRACK bit is set, so the
tracking unit applies none of its own rules in a frame, and the
synchronizer alone ends it. The checker asserts that TRACK is never set in
the tag while the row's state is SEARCH or PULL_IN. A REACQ raised by the
tracking unit is raised once, and the unit raises no further event and
keeps its state until the REACQ beat.

The tracking unit's REACQ and the synchronizer's TRACK event cannot meet.
At the beat of a symbol, the tag's TRACK bit already reflects a sync found
at any earlier symbol, because the synchronizer's event of cycle 72 is
merged before the commit of the beat 8 beats later. The symbol that
abandons is handed on with SQ low, so the synchronizer cannot find the
sync word at that symbol, and no symbol follows before the REACQ beat.
Without this rule, REACQ would win over TRACK in the event store and leave
a frame open in the synchronizer with the channel in SEARCH.

The two event sources have fixed phases, 8 for the tracking unit and 12 for
the synchronizer, so ``mtk_ds_top`` merges them onto the context engine's
event port with a multiplexer, and its checker asserts that both are never
valid in one cycle. Both are made at most 84 clocks after issue, so the
narrow target of the Mintaka-RX microarchitecture, section 5.1, holds.

8 Context banks
===============

The banks of a channel are listed below with their width and storage at 128
channels. The widths come from the defines and the elaborated modules.

===============================  ===========  ================================
Bank                             Bits         Storage at 128 channels
===============================  ===========  ================================
entry (context engine)           51           SRAM macro
event targets                    4            Flip-flops
agc                              61           SRAM macro
burst                            50           One 256 x 64 macro
nco (derotator)                  40           SRAM macro
decim                            0            None, ``USE_CIC`` = 0
line (matched filter)            640          Five 256 x 64 macros
search line                      1,024        One 2048 x 64 one-port macro
search bank                      445          SRAM macros
handoff store                    34           Two-port SRAM macro
handoff pending                  1            Flip-flops
fll history                      74           Two-port SRAM macros
track, corr                      698, 329     SRAM macros
lock flag                        1            Flip-flops
pll                              219          SRAM macros
sync                             96           SRAM macros
Total                            3,767
registers (``mtk_regs``)         157          Five 256 x 32 two-port macros
===============================  ===========  ================================

The code table (1,024 bits) and its 16 write generations (128 bits) are
global, in flip-flops in the register unit.

9 Slot schedule and rules
=========================

The two rules of the Mintaka-RX microarchitecture hold for every bank and
every loop. A field is written back within 16 clocks of its read, and a loop
across units has a fixed delay in samples, so no result depends on the
spacing of a channel's beats. The loops are checked below for one channel
whose beats come in consecutive slots, which is the tightest case.

====================  =========================  ==========================  =========
Loop                  Written                    Read                        Delay
====================  =========================  ==========================  =========
FLL history           Sample n at cycle 50       Sample n + 3 at cycle 48 +  3 samples
(tracking to          after its issue            8 = 56 or later
derotator)
Handoff (search to    Beat j at cycle 149 or     Beat j + 8 at cycle 128 +   8 samples
tracking)             earlier                    36 = 164 or later
Events (tracking and  Cycle 52 or 72 of the      Commit of beat + 8, cycle   8 beats
synchronizer to       beat                       127
context engine)
Lock (PLL to          Cycle 68 of a result       Cycle 36 of the next        1 result
tracking)                                        symbol, 255 beats later
Table generation      Op at phase 2, written at  Next configuration read,    1 beat
(register store)      phase 4                    phase 2 of a later slot
Search bank           Within 16 clocks of its    Next beat, 16 clocks later  1 beat
                      read
Track and corr rows   Cycle 15 of the unit       Cycle 0 of the next beat    1 beat
====================  =========================  ==========================  =========

The budgets that change from Mintaka-RX are listed below.

===================================  =====================================
Item                                 Budget
===================================  =====================================
Search latency                       at most 112 clocks
Tracking latency                     16 clocks, FLL history write at 14
Issue to synchronizer decision       at most 84 clocks, as Mintaka-RX
Handoff delay                        8 samples
Filter multipliers                   RRC only, at most 14 issue cycles
Search multipliers                   about 12 complex and 8 real, narrow
Event phases                         8 (tracking), 12 (synchronizer)
===================================  =====================================

10 Registers and code table
===========================

10.1 Register RAM
-----------------

With ``DS_MAP`` = 1 the register RAM row is the Mintaka-RX row with the DS
fields above it (``MTK_DS_RAM_*``). It is 157 bits wide and maps to five
256 x 32 two-port macros at 128 channels. The row is listed below where it
differs.

=============  ==========  =====================================================
Field          Bits        Content
=============  ==========  =====================================================
RATE           [2:1]       Always 0. CFG bits [2:1] are not stored
SQ_LEVEL       [11:4]      ``CFG.THRESH``
SQ             [22]        Squelch reported by the synchronizer, not readable
CODE           [114:111]   ``CFG.CODE``
TGEN           [122:115]   Write generation of the entry CODE at the last
                           configuration read or clearing CFG write
STATE          [124:123]   ``STATUS.STATE``
PHASE          [140:125]   ``PHASE``
NOSYNC_CNT     [156:141]   Detections that found no sync word
=============  ==========  =====================================================

``cfg_rd_rate`` and ``cfg_wr_rate`` are 0, so the context engine keeps
every channel at D = 1, and no CFG write is refused.

10.2 Code table
---------------

``mtk_regs`` holds the 16 entries of 64 bits and one 8-bit write generation
per entry in flip-flops, reset to zero. An APB op that writes a table word
merges the strobed bytes into the entry and advances its generation in
R + 1. Two combinational read ports serve the search and the tracking unit.
Reads by the units and writes by APB are not ordered, which is why a table
write clears the channels that use the entry.

10.3 Ports added with the DS map
--------------------------------

The ports of ``mtk_regs`` that ``DS_MAP`` = 1 uses are listed below.

======================  ===  =====  ============================================
Port                    Dir  Width  Timing and content
======================  ===  =====  ============================================
``cfg_rd_code``         out  4      Phase 3, written CODE
``code_search_sel``     in   4      Any cycle, entry read by the search
``code_search_chips``   out  64     Same cycle, its chips
``code_track_sel``      in   4      Any cycle, entry read by the tracking unit
``code_track_chips``    out  64     Same cycle, its chips
``ts_valid``            in   1      Phase 8 only, status of the tracking unit
``ts_channel``          in   7      With ``ts_valid``
``ts_state``            in   2      With ``ts_valid``
``ts_phase``            in   16     With ``ts_valid``
``ts_nosync``           in   1      With ``ts_valid``
======================  ===  =====  ============================================

10.4 Ops
--------

The ops of the register RAM are those of the Mintaka-RX microarchitecture,
section 9.2, with the changes below.

* Configuration read, phase 2. The op compares TGEN of the row with the
  generation of the row's CODE in R + 1. When they differ it writes the new
  generation in R + 2 and raises ``clear_req_valid`` for the channel in
  R + 1 (phase 3). The request meets the context engine's commit of the
  same channel in that cycle. When that commit issues a clear, the request
  is dropped, because the beat already restarts the channel with the new
  chips. Otherwise it is kept and the clear applies at the channel's next
  beat. The context engine's checker asserts both outcomes.
* APB CFG write with strobe 0 set, phase 5 or 13. The op sets TGEN to the
  generation of the written CODE only when the write clears the channel
  (CODE changed on an enabled channel, or ENABLE set), so a write that
  changes neither leaves a pending table-write clear in place. When CODE
  changes on an enabled channel it
  raises ``clear_req_valid`` in R + 1 (phase 6 or 14), as a CMD.CLEAR does,
  so the first beat that leaves the input FIFO after completion is a clear
  and reads the new CODE.
* Tracking status, phase 9. ``ts_valid`` loads a one-entry holding register
  at phase 8, and the op at phase 9 writes STATE and PHASE and adds
  ``ts_nosync`` to NOSYNC_CNT, saturating. Only one strobe comes per slot,
  so the register is never full when a strobe arrives, which the checker
  asserts.

``clear_req_valid`` therefore comes at phases 3, 6 and 14, from one op each.
Only the request of phase 3 meets a commit, with the rule above. A
CMD.CLEAR and a CODE change in the same write raise one request. The 8-bit
generation is exact while fewer than 256 writes to one entry fall between
two beats of a channel that uses it, which the datasheet makes a software
rule.

11 Clears and reset
===================

A clear is issued by the context engine as in Mintaka-RX (init clear at the
first beat after an enable, discard clear for a clear command, a CODE change,
a table write in use and the CONFIG event of a disable). Every unit uses its
reset values for that beat. The search restarts its fill count, floor and
list. The tracking unit enters SEARCH, discards a pending handoff and writes
zero history entries with the new GEN. The synchronizer aborts a frame in
progress on a discard clear. A REACQ is not a clear: the search keeps its
line and floor and restarts its fill count, and the derotator, PLL and
synchronizer restart.

After ``rst_n`` every channel is disabled, the pending and lock flags and the
code table are zero, and the register RAM reads its reset values through the
row valid flags of Mintaka-RX. No bank is written by reset. A row is used
only after the channel's init clear, and the handoff store and FLL history
are used only through the pending flag and the GEN check.

12 Per-channel flip-flop arrays
===============================

Mintaka-DS adds the flip-flop arrays below to those of the Mintaka-RX
microarchitecture, section 12, less the decimator, carrier estimator and FLL
and timing unit, which keep none.

====================  ================  ======  ================================
Unit                  Array             Bits    Reason
====================  ================  ======  ================================
``mtk_ds_track``      Handoff pending   128     Set by a search result and
                                                cleared by the tracking unit,
                                                for any channel in any cycle,
                                                and cleared by reset
``mtk_ds_track``      Lock              128     Written by a PLL result and
                                                read by the tracking unit in
                                                different cycles for any
                                                channel
``mtk_regs``          Code table and    1,152   Read by two units in every
                      generations               cycle, not per channel
====================  ================  ======  ================================

13 Formal proofs
================

The code search is proved with SymbiYosys on the RTL of ``mtk_ds_search``
and its units, with the RAM wrappers as flip-flop arrays. The formal tops
and the script are in ``formal/ds_search``. The beats of every proof are
free, with ``s_valid`` at most once in 16 cycles and none during reset. The
first beat of a channel after reset carries CLR, a CLR beat may carry any
SIDX, and every other beat carries its channel's previous SIDX plus one.
The matched-filter input, the code chips and the bin stream of the
candidate proof are free. Values that the RTL leaves undefined, such as an
out-of-range select, are taken as free inputs.

The proofs are listed below. Each task ran on two cores with
``sby -j 2 -f ds_search.sby`` in ``formal/ds_search``, which took 7 min
21 s in all on a loaded machine. The times listed are those of each task
in that run.

===========  ========  =============  ======  ==================================
Task         Channels  Engine         Time    Property
===========  ========  =============  ======  ==================================
progress2    2         PDR,           100 s   ``m_valid`` exactly once per
                       unbounded              beat, ``SEARCH_LAT`` after it, at
                                              most 112; the line, FFT and row
                                              write of each beat at their fixed
                                              offsets
progress4    4         PDR,           111 s   As progress2
                       unbounded
pairing2     2         PDR,           233 s   A half is evaluated only on a
                       unbounded              beat of its own parity, never
                                              both; an evaluated odd half
                                              follows the evaluated even half
                                              of the same channel with no
                                              other beat of that channel
                                              between, and carries neither CLR
                                              nor REACQ; one row write per beat,
                                              to its own channel
pairing4     4         PDR,           439 s   As pairing2
                       unbounded
line2        2         PDR,           105 s   One write per even-j beat at its
                       unbounded              phase, to the row and byte of
                                              sample j / 2; eight reads per
                                              beat at their phases, all rows of
                                              the hypothesis's sub-line of the
                                              beat's own channel
line4        4         PDR,           107 s   As line2
                       unbounded
fft          n/a       k-induction,   329 s   Every stream stage holds one beat
                       48 steps               for exactly 16 cycles in tau
                                              order; ``m_start`` at ``FFT_LAT``
                                              with the beat's tag; lanes valid
                                              only in the 16 cycles after
                                              ``m_start``, each kept bin of the
                                              beat's half exactly once
===========  ========  =============  ======  ==================================

The pairing proofs check the candidate unit alone, with its bank, and
together with the legal SIDX sequence they give that no hypothesis is
evaluated twice within one SIDX period. A separate proof of that property
on one watched hypothesis did not close within ten minutes and is not part
of the script. Channel isolation of the search by a miter of two copies is
not yet proved. The bound checkers of the units hold these properties in
simulation, as concurrent assertions except the count of kept bins, which
is a procedural check, and the stage order, which is asserted at the last
butterfly only.
