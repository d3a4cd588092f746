.. ===========================================================================
.. design_review.rst : faults found in the plan and their coverage
.. ===========================================================================

==========================
Mintaka-RX design review
==========================

1 Findings
==========

The plan was reviewed by engineers who had no part in it, with only the
requirements and the plan in hand. Each finding below is a failing case that
was worked through the plan step by step. The last column names the test or
run in this repository that covers it, as ``folder/test`` of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An FLL error delay of two 4-sps samples is too short. With one
       channel in consecutive slots, the loops unit writes the error of
       sample n about 52 clocks after issue, but the derotator of sample
       n + 2 reads it at 40 to 46 clocks, so the output depends on the
       other channels' traffic.
     - high
     - Three-sample delay, three-entry history with the 4-sps index and
       the clear generation, assertion that the entry is present, same
       delay in the reference model.
     - ``top/isolation_spacing`` (channel 5 bit for bit with its beats in
       consecutive slots and spaced), ``fll_timing/fll_pullin_back_to_back``,
       ``derotator/back_to_back_history``, the derotator checker's
       history-index assertion
   * - 2
     - Stale FLL history across a clear: the first samples after a clear
       read errors written before it, or never-written RAM after reset.
     - medium
     - History entries carry the clear generation and read as zero when
       older. The derotator also skips three samples after a reacquire.
     - ``derotator/stale_generations``, ``fll_timing/fll_history_acq_track``,
       ``top/clear_midframe``
   * - 3
     - Entry fields and CIC state in one bank. With decimation by 2 and
       beats in consecutive slots, the next slot needs the sample index
       before the decimator has written it back.
     - medium
     - Separate entry store in the context engine, read before issue and
       written right after. CIC state in the decimator's own bank.
     - ``decimator/back_to_back_d1``, ``_d2``, ``_d4``,
       ``ctx_engine/random_4ch``
   * - 4
     - Input FIFO in a single-port RAM: a 128-beat channelizer burst blocks
       slot reads and the FIFO overruns after about 17 frames.
     - high
     - 256 x 32 dual-port FIFO, reads never blocked.
     - ``top/burst_all128_40``, ``input_sched/burst_128ch``
   * - 5
     - A frame FIFO of 2,048 words cannot hold 128 maximum frames that end
       together, and which frames are lost depends on other channels.
     - high
     - Two 64-byte pages per channel, header records per page, a 256-entry
       queue of page descriptors read straight by the stream master.
     - ``top/sync_all128``, ``frame_out/frame_out_burst_128_stalled``
   * - 6
     - One event slot per channel: a committed configuration is
       overwritten by a later reacquire, and the channel stops decoding.
     - high
     - One write port with priority merging, configuration and clear
       events stay until applied, stale events discarded by clear
       generation, assertion that an event applies at its target.
     - ``ctx_engine/event_storm_8ch``, ``ctx_engine/config_churn_4ch``,
       the context-engine checker's event assertion, ``top/rate_change``
   * - 7
     - A configuration committed between burst start and sync found clears
       the loops under the sync word and loses the frame.
     - medium
     - Busy from burst detection to frame end. Only rate changes and
       disables wait and clear.
     - ``top/rate_change``, ``frame_sync/config_when_idle``
   * - 8
     - A clear in mid-frame discards the frame with no abort, count or
       interrupt.
     - medium
     - Init and discard clears. A discard clear inside a frame sends a
       counted abort that frees the page.
     - ``top/clear_midframe``, ``frame_sync/slip_and_clear_abort``
   * - 9
     - Context of about 1.4 kbit per channel against the requirement of
       about 1.2 kbit.
     - medium
     - Delay line at 10 + 10 bits, payload in the output pages.
     - Bits per channel in the architecture document; BER points
       ``top/awgn_ebn0_4`` to ``_8``. The carrier estimator added later
       brings the context above the requirement's figure (known issue).
   * - 10
     - An exact 16-bit sync match against both polarities gives 3.05 false
       starts per 100,000 noise symbols.
     - medium
     - Dotting run before the sync word, squelch and lock gates.
     - ``top/noise_only``, ``frame_sync/noise_reset_values``

2 Second review
===============

A second reading of the plan against the requirements gave the cases below.
Nothing was run for them before the design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Outcome
     - Covered by
   * - 11
     - At 2.4 kbaud a 2.4 kHz offset is 1.0 Rs. With the loop delay of the
       filters, a stable band-edge FLL pulls in too slowly for the
       32-symbol preamble.
     - high
     - A feed-forward carrier estimate from the start of the burst is loaded
       into the derotator once, and the FLL tracks the residual.
     - ``top/acq_rate_0``, ``_1``, ``_2``, ``freq_est`` unit tests
   * - 12
     - At 9.6 kbaud the wide band-edge pair reaches into the adjacent
       channel and pulls the carrier the wrong way.
     - high
     - Fixed: at 9.6 kbaud the narrow pair is used in acquisition too. The
       narrow pair was then moved to the band edge (0.625 Rs), because at
       0.5 Rs its error was zero on the preamble.
     - ``top/adjacent`` (fails on 1 of 12 frames, known issue),
       ``fll_timing/fll_pullin_preamble_4ch``
   * - 13
     - A rate change or disable written after a clear command is lost when
       the clear discards the commit event.
     - high
     - Fixed: the configuration stays pending in the registers until a
       clear or a commit applies it, and every clear loads it.
     - ``ctx_engine/config_churn_4ch``, ``top/cfg_pending``
   * - 14
     - Reacquisition keeps the previous burst's carrier frequency, which
       doubles the pull-in range for the next burst.
     - medium
     - Fixed: a reacquire zeroes the frequency word and the PLL integrator
       and skips older FLL errors. A slip in a frame aborts it.
     - ``top/b2b_opposite``, ``derotator/stale_generations``

3 Register RAM review
=====================

The move of the per-channel registers into a two-port RAM, with the
configuration read in the slot, was reviewed in the same way. The claims
that held were the pending count bound of 240, the forwarding of the op
pipeline, the bound of 9 wait states, the handling of reset, the order of
requests in one slot, the enable strobe and the 4-bit event target. The
faults found are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A CFG write of RATE 3 under strobe 0 (0x00813C07 to channel 5 at
       0x10A0, channel disabled) is merged into the row and raises
       ``cfg_wr_valid``, which enables the channel at RATE 3 although the
       write completes with an error.
     - high
     - The error is decoded in the op cycle, and the op writes no row and
       raises no ``cfg_wr_valid``.
     - ``regs/regs_decode_full`` (CFG, STATUS, slot configuration and
       enable after the write)
   * - 16
     - The synchronizer's output follows its input by 1 to 16 clocks, so
       two status strobes can fall at phases 8 and 9 of one slot, and the
       one-entry status holding register loses a refresh.
     - medium
     - Two-entry status holding store, written by ops at phases 7 and 15.
       The register store checker asserts that a strobe never finds it
       full. The frame output's record buffer sees the same spacing and is
       also two entries deep.
     - ``regs/regs_decode_full`` (strobes at phases 8 and 9), register
       store checker, ``frame_out/frame_out_record_windows`` (records
       anywhere from phase 9 to phase 8)
   * - 17
     - Writing RATE 1 and then RATE 0 back before the due beat of an
       already pending CONFIG event still restarts the channel, although
       the change was cancelled.
     - medium
     - CONFIG applies at its due beat only when the slot configuration
       still differs from the ENABLE and RATE in effect.
     - ``ctx_engine/config_cancel_4ch``, ``ctx_engine/config_cancel_8ch``
   * - 18
     - A write of ENABLE = 1 to a disabled channel accepts beats only from
       the completion cycle, one cycle later than the general rule for a
       write.
     - low
     - The datasheet names the exception.
     - ``top/cfg_slot`` (beats transferred around the completion of an
       enable)
   * - 19
     - The datasheet gave no port-level timing for the overrun pending bit
       against a clear, nor a window for the increments of frame events.
     - low
     - The input overrun rule (beats up to C - 4) is stated for the
       pending bit too, and frame events get a window of three slots in
       which their order against an access is free.
     - ``regs/regs_decode_full`` (overrun in and one cycle before the op
       cycle of a clear, event in the op cycle of a W1C),
       ``top/cnt_input_overrun``
   * - 20
     - It was not stated that the frame output event op and the status
       ops empty their holding register, nor what an op with an empty
       register does.
     - low
     - Stated in the slot phases of the register RAM.
     - None, editorial
   * - 21
     - The name OVR_PEND stood both for the deferred overrun store and for
       the W1C registers. The slot tag width, the entry bank list and the
       END record's fields also disagreed between sections.
     - low
     - The store is renamed OVR_DEFER. The other sections are corrected
       with the context engine.
     - None, editorial

4 Acquisition review
====================

The redesigned acquisition path (in-band burst detector, sliding carrier and
timing estimate, level-independent PLL, sync found without LOCK) was
reviewed in the same way before its RTL, with the requirements and the
changed sections of the algorithm and architecture documents in hand. Some
cases were run in the floating-point model. The claims that held were the
back-to-back bursts with opposite offsets and a gap of two symbols, the
estimate at 2.4 kHz and 100 ppm at 2.4 kbaud, the false-start rate, the word
lengths of the new sums and rows, the FLL history timing and the multiplier
count.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - At 9.6 kbaud the decimator passes the whole 38.4 kS/s band, so a
       neighbour 10 dB stronger at 12.5 kHz holds the squelch open and
       keeps the estimator from ever landing (0 of 100 bursts in the
       model).
     - high
     - A nine-tap band limit on the samples that the estimator and the
       burst detector take at 9.6 kbaud. The model then delivers 41 % with
       a data neighbour 10 dB stronger, still short of the target (known
       issue).
     - ``filter_array`` unit tests, ``burst_det/exact_model``,
       ``top/adjacent``, ``top/adjacent_strong`` (known issue),
       ``make demod-model`` (adjacent channels)
   * - 23
     - The RSSI constant read 6 dB low against 0 dBFS at I = Q = 2047.
     - medium
     - The constant is round(2560 log10(4 x 2 x 2047^2)) and full scale is
       defined in the burst detector's section.
     - ``burst_det/rssi_two_levels``, ``burst_det/rssi_levels``
   * - 24
     - SETTLE of 20 samples ended before the filters held only corrected
       samples.
     - medium
     - SETTLE lasts until the first symbol strobe whose four filter outputs
       have a corrected centre tap (21 samples at 9.6 kbaud, 22 below).
       Holding until every tap is corrected also delivers every burst in
       the model but costs four symbols of lock time.
     - ``fll_timing`` unit tests, ``make demod-model`` (settle lengths)
   * - 25
     - The estimator's row could not hold the four CORDIC states between
       the SOLVE samples.
     - medium
     - The CORDIC x is stored in 17 bits, because it never turns negative,
       and the states use the sum, power and count fields. The row stays
       227 bits.
     - ``freq_est`` unit tests and the checker's ``a_cordic_x_positive``
   * - 26
     - The row widths of the timing bank and the context totals differed
       between the two documents.
     - low
     - Both documents give the widths of the elaborated design.
     - None, editorial
   * - 27
     - A search timeout strobed just before or after an estimate sends a
       REACQ that lands in SOLVE or SETTLE, zeroes the fresh frequency word
       and restarts the estimator.
     - high
     - A search timeout raises REACQ only when SETTLE fell in that search,
       and a REACQ or clear in SOLVE gives no estimate and no timing
       preset.
     - ``frame_sync/timeout_race``, ``frame_sync/settle_search``,
       ``freq_est/reacquire_race``, ``make demod-model`` (search timeouts)
   * - 28
     - The estimator's port table gave the old tag width.
     - low
     - Corrected to 86 bits.
     - None, editorial
   * - 29
     - The burst bank (26 bits x 128) fell under the RAM wrapper's limit of
       4,096 bits and was built as 3,328 flip-flops with a 128-way read
       multiplexer, 18,113 cells in all, more than the AGC and the
       derotator together.
     - medium
     - The bank lowers the wrapper's limit to 1,024 bits and is placed in
       one 256-word macro (256 x 64 with the row of section 3.5 of the
       algorithm document). Every other bank keeps its mapping, and no
       other context bank is in flip-flops at 128 channels.
     - ``make synth`` (per-unit figures in the README),
       ``burst_det/exact_model_full_bank``, ``top/squelch_0`` to ``_2``
   * - 30
     - After a REACQ that restarts the estimator, its lag terms still take
       line samples from before the REACQ, such as the tail of an aborted
       burst at another carrier offset, and the early estimate is wrong.
     - high
     - Each lag term, and at 9.6 kbaud P and T, is taken as zero while it
       reaches a line sample from before the REACQ, as with the zero line
       after a clear.
     - ``top/reacq_abort_9k6_10``, ``_9k6_20``, ``_2k4_10``, ``_2k4_20``,
       ``freq_est`` unit tests
   * - 31
     - After an input overrun the channel's beat count, and so TIMESTAMP,
       trails the beats transferred for the channel by the beats dropped.
     - low
     - None. The count also times the channel's events modulo 16, so it
       must advance by one per processed beat. The interface datasheet,
       section 6.3, states this.
     - None, the behaviour is specified
   * - 32
     - No input at the top level raises SLIP. A real slip moves the loop
       phase more slowly than the carrier, so the slip reference never
       lies a quarter turn from it, and a frequency step or ramp that slips
       ends in TIMEOUT or a bad CRC.
     - high
     - A second test flags the slip where the quarter-weight average of
       the folded square of the symbol crosses the negative real axis,
       1 to 3 symbols after the true slip in the model.
     - ``top/slip_freq_step``, ``top/slip_ramp``, ``top/slip_noise_4``,
       ``top/cnt_abort_slip``, ``dd_pll/freq_step_slip``, ``make slip-model``

5 Mintaka-DS review
===================

The plan of Mintaka-DS was reviewed in the same way, by reading and with
small numerical models of the search. The budgets that held were the
64-point FFT at four points per clock in the 16-clock slot, eight 64-bit
reads and one write per slot of the search line in a one-port macro, the
search's multipliers, the context of about 2.8 kbit per channel and the
matched filter's 12 of 14 issue cycles on three multipliers. Findings D1 to
D6 come from that review. D7 to D13 were found while the architecture was
written, by working the cases through the reused modules. D14 to D21 come
from a second review, of the written architecture, made from the
requirements and the DS documents alone. Model runs are
those of ``make ds-model``, and tests are named ``top_ds/name`` (top level) and
``ds_search/name`` or ``ds_track/name`` (units).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Candidates kept by their sum and replaced only by a stronger single
       look. After two looks a noise candidate's sum is about 7.6 floor
       units, a new hypothesis beats it 3.4 % of the time, the list freezes
       and the frozen sums pass T. With M = 4 and T = 35 every noise-only
       run false-detects (median 8 symbols).
     - high
     - Candidates ranked by average power per look, tested at exactly M
       looks against T x M x floor and dropped when they fail (algorithm
       document, code search).
     - ``make ds-model`` (false detections per noise symbol, acquisition
       after 0 to 200 noise symbols), ``ds_search/noise_only``,
       ``top_ds/burst_after_noise``
   * - D2
     - A 32-symbol preamble is too short at the worst corner (+2362 Hz, a
       quarter chip off grid): detection takes up to 16 symbols, the
       handoff leaves 52 Hz against the PLL's hold of about 6 Hz, and the
       dotting check needs 8.
     - high
     - Preamble of 64 symbols. PULL_IN estimates the carrier from 8 prompts
       with the alternation removed and loads it through the FLL history.
     - ``make ds-model`` (detection, handoff error and pull-in time at the
       corners), ``top_ds/acq_corners``
   * - D3
     - A strong burst is handed off at a code sidelobe: at 30 dB Es/N0, 55
       of 60 detections were at a wrong phase, because sidelobe cells enter
       the list first and reach M looks first.
     - high
     - The strongest eligible candidate by average power is handed off, not
       the one that passed.
     - ``ds_search/detect_20db``, ``_30db``, ``_40db``, ``top_ds/acq_high_snr`` (20, 30 and
       40 dB Es/N0, handoff phase checked)
   * - D4
     - The reused synchronizer needs its energy squelch open, but a burst at
       10 dB Eb/N0 raises the in-band power by 0.5 dB, so no frame starts.
     - high
     - The synchronizer's squelch is driven from the channel state (open in
       PULL_IN, TRACK and FRAME). The burst detector serves RSSI only.
     - ``top_ds/acq_10db`` with ``CFG`` at reset
   * - D5
     - T sized for false frame starts alone gives about 0.05 false
       detections per symbol, each blinding the channel for a 48-symbol
       timeout.
     - medium
     - M and T from the miss budget with blind time included, abandon after
       4 symbols of prompt power below the floor, TRACK timeout of 24
       symbols in the synchronizer.
     - ``make ds-model`` (miss budget split), ``top_ds/burst_during_false_detection``
   * - D6
     - A return to SEARCH that keeps the candidate list can detect a stale
       candidate at once.
     - low
     - Every REACQ and clear empties the list at the search.
     - ``ds_search/reacq_after_det``, ``top_ds/back_to_back_bursts``
   * - D7
     - A disable (ENABLE = 0) written while the channel searches never
       takes effect: the synchronizer raises the CONFIG event only on a
       symbol, and a searching channel hands it none.
     - high
     - In SEARCH the tracking unit hands on an idle zero symbol every 256
       beats, which also refreshes ``STATUS``.
     - ``top_ds/disable_in_search``
   * - D8
     - The tracking unit abandons in TRACK at the symbol at which the
       synchronizer finds the sync word. REACQ wins over TRACK in the event
       store, the channel returns to SEARCH and stops handing on symbols,
       and the synchronizer keeps a frame open with its page held until the
       next detection's symbols run into it.
     - high
     - The abandoning symbol is handed on with SQ low, so no frame starts
       on it, and TRACK in the tag already shows a sync found at any earlier
       symbol, so the unit does not abandon in a frame.
     - None at the top level: the abandoning symbol cannot be aimed from the ports (known issues)
   * - D9
     - After an abandon the reused synchronizer stays in its search with
       the squelch closed. It reports busy for 24 idle strobes, holds off a
       pending disable, and then sends a second REACQ that empties a list
       already filling with a new burst, which is then detected about 24
       symbols late.
     - medium
     - Synchronizer parameter ``REACQ_IDLE``: a REACQ outside a frame
       returns it to IDLE without an event.
     - ``top_ds/burst_after_abandon``, ``frame_sync`` unit tests with the
       parameter set
   * - D10
     - A handoff row checked only by SIDX and GEN is taken again when its
       SIDX recurs 65,536 samples later with no clear in between, or when a
       never-written row after reset happens to match, and the channel
       leaves SEARCH with a stale or random code phase.
     - medium
     - A pending flag per channel, cleared by reset, set by the search's
       write and cleared when the handoff is taken or dropped.
     - ``top_ds/handoff_wrap`` (a channel searching for over 65,536 beats
       after a frame), ``top_ds/reset_mid_search``
   * - D11
     - The PLL turns its frequency integrator into header units at the
       tag's RATE, which is 0, so a 150-baud burst's FREQ carries 64 times
       the loop's share.
     - medium
     - PLL parameter ``FREQ_SHIFT`` of 16 for Mintaka-DS.
     - FREQ bound checked on every frame of the ``top_ds`` tests with frames
   * - D12
     - The lost-lock rule in TRACK and the phase loaded at the end of the
       pull-in have no path in the plan: the lock is formed after the
       tracking unit, and the FLL history carries frequency only.
     - medium
     - A lock flag per channel written by the PLL and read at the next
       symbol, a fixed delay of one result. The pull-in phase rotates the
       prompts in the tracking unit.
     - ``top_ds/lost_lock_track``, ``make ds-model`` with the integer
       tracking form
   * - D13
     - An enable written after a write to the channel's code entry meets an
       old generation at its first beat, so the init clear is followed by a
       spurious discard clear.
     - low
     - A CFG write that clears the channel (CODE changed, or ENABLE set)
       loads the channel's generation from its entry (amended by D14).
     - ``top_ds/mid_burst_writes``, ``ds_regs`` unit tests (generation rules against the register model), ``regs/ds_map_small``
   * - D14
     - A table write to entry 3 (op at phase 5) followed by a CFG write of a
       channel using entry 3 that changes only THRESH (op at phase 13) set
       the channel's generation to the new one, so the table-write clear
       never came and the old search and tracking state ran on with the new
       chips.
     - medium
     - A CFG write loads the generation only when it clears the channel
       itself (datasheet section 11.2).
     - ``ds_regs`` unit tests (generation rules against the register model)
   * - D15
     - A CODE change (op at phase 5) and a write to the new entry (op at
       phase 13) before the channel's beat b: b is a clear, and its
       configuration read then saw an old generation and raised a second
       clear at b + 1, against the datasheet's one clear.
     - medium
     - A table-write request of phase 3 is dropped when the context
       engine's commit of the same channel in that cycle issues a clear,
       and kept otherwise, with both outcomes asserted.
     - ``ctx_engine/clear_at_commit_4ch``, ``_8ch``, ``_128ch``, with the
       request in the commit cycle
   * - D16
     - 256 writes to one entry between two beats of a channel that uses it
       wrap the 8-bit generation, and the clear is missed. The plan claimed
       exactness for any APB traffic.
     - medium
     - Software rule of at most 255 writes to one entry between two beats
       of a channel using it (datasheet section 11.2).
     - None, a software rule
   * - D17
     - A NOSYNC_CNT increment (op at phase 9) and a clear of the counter
       whose op is at phase 5 of the same slot: the datasheet said the
       increment came first, the ops give the clear first.
     - medium
     - Datasheet section 12 gives the order of the ops.
     - ``ds_regs`` unit tests (status op and APB clears against the register model)
   * - D18
     - The handoff's carrier is one FLL history entry, but the tracking
       row kept no earlier corrections. With the channel's beats far apart
       the derotator reads only the newest row, two samples later, which
       held zero for the handoff sample, so the carrier was never loaded.
     - high
     - The track row keeps the corrections of the two samples before the
       newest and writes all three in every history row.
     - ``ds_track/handoff_history`` (beats 2,048 clocks apart), ``ds_track``
       unit
       tests with spaced beats
   * - D19
     - The derotator drops history entries for SIDX below 3, so a handoff
       whose entry falls at SIDX 65533 to 65535 is lost at the wrap.
     - high
     - Derotator parameter ``HISTORY_COUNT``: a 2-bit count of samples
       since the last clear or REACQ decides which entries predate them.
     - ``derotator/wrap_counted_history``, ``wrap_counted_d1``
   * - D20
     - The TRACK timeout was stated as 24 symbols without an alternating
       decision, which never expires on random data, while the reused
       synchronizer restarts its timer only at SETTLE or a dotting run.
     - medium
     - Datasheet section 11.3 states the synchronizer's rule.
     - ``frame_sync/search_timeout_24``
   * - D21
     - A clear request now arrives in the commit cycle (phase 3), which the
       context engine had never been given, and its outcome was not
       stated.
     - low
     - Stated with D15 and asserted in the context engine's checker.
     - ``ctx_engine/clear_at_commit_4ch``, ``command_in_commit_4ch``

6 Estimate, blanking and header review
======================================

Five rules of Mintaka-RX were changed together: the frame synchronizer's
search timeout after a carrier estimate, the estimator's rise test, the AGC's
blanking of impulses longer than the hold, the burst detector's in-band power
and RSSI, and the PLL's EVM reference. The blanking and timeout rules, and
then the rise test and the RSSI, were reviewed in the same way as the plan,
from the requirements and the changed documents alone, by working cases
through them beat by beat and symbol by symbol. The claims that held were
the blanking of impulses of exactly 8 and 9 beats, a clear or TRACK inside a
blanked stretch, the false-start budget with the new bounds, the search
timeout at DOT_RUN 4 and SYNC_ERR 3 and in inverted polarity, the word
lengths of the estimator's reference R, the noise reading of the lag-one
term within 1.25 Rs, and the squelch's 3 dB hysteresis. Models are those of
``dv/model/pairs_model.py`` and ``dv/model/run_rssi.py``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - A search timeout R + 4 symbols after SETTLE: at 9.6 kbaud with
       R = 8, one decision error 6 symbols after SETTLE delays the dotting
       run to symbol 29, the search times out at 27 and its REACQ clears
       the carrier of a frame whose sync word would end at 47.
     - medium
     - The bound after SETTLE is 2R symbols, so an error anywhere among
       the first R symbols after SETTLE still leaves room for the run, and
       a symbol with D(n) set never times out.
     - ``frame_sync/settled_edges`` (error at S + R for R = 4, 8, 15),
       ``pairs_model.py``
   * - 34
     - The bound of 18 symbols after the last dotting symbol falls on the
       symbol at which a frame with its last two preamble bits wrong finds
       its sync word, and the text did not say which wins.
     - medium
     - Sync found wins at that symbol and raises TRACK only. The timer's
       description gives both bounds exactly.
     - ``frame_sync/settled_edges`` (sync found and REACQ at the end of
       the slack)
   * - 35
     - A REACQ from a search timeout or a frame end meets a pending rate
       change, so CONFIG is sent in its place. Software cancels the change,
       no clear follows, and the stale estimate stays until the next frame
       ends.
     - medium
     - A REACQ raised while CFGPEND is set is kept in the synchronizer's
       row (in the INV bit, unused outside a frame) and sent again at every
       symbol with CFGPEND low until the tag carries it.
     - ``frame_sync/owed_reacq``
   * - 36
     - Eight beats clipped at I = Q = -2048 give x = 2^23 each, and the
       stretch sum of x / 8 wraps its 23 bits to zero, so the step loads
       P = 0.
     - medium
     - A beat of 2^23 enters the stretch sum as 2^23 - 1. The algorithm
       document states the fields that the stretch shares with the low-beat
       run.
     - ``agc/step_clipped``, ``agc/step_clipped_tracking``,
       ``agc/exact_model``
   * - 37
     - The cost of a step was stated as 9 to 11 beats, but a 2.4 kbaud
       preamble whose envelope dips for 3 beats ends a stretch and starts
       another (19 beats blanked), and an impulse inside a step costs 17.
     - low
     - None to the rule. The algorithm document, section 3.2, states the
       worst cases from the model.
     - None, a stated figure
   * - 38
     - The blanking floor was said to keep an empty channel from blanking
       its first beats, but the threshold on the floor is -51 dBFS, so
       noise at -40 dBFS after a clear is taken as a step.
     - low
     - None to the rule. Section 3.2 states what happens.
     - None, a stated behaviour
   * - 39
     - A lone noise-free burst at 9.6 kbaud was delivered in 92 % of cases
       in the model, because its estimate could land too late for a
       dotting run.
     - medium
     - None of its own. With the other changes of this section in the
       model, the case is delivered at 100 % of 200 bursts.
     - ``pairs_model.py`` (case without a first burst),
       ``top/est_stale_clean_0``
   * - 40
     - With DOT_RUN of 13 to 15 the run must form within the few preamble
       symbols left after a late estimate, so about one burst in ten is
       lost at 15.
     - low
     - None. The interface datasheet, section 9.3, states it.
     - None, a stated limit
   * - 41
     - The datasheet's header bounds held "with impulses that the receiver
       blanks" without saying which those are.
     - low
     - The datasheet, section 6.4, states them: up to 8 beats while the
       channel searches, any length in a frame.
     - ``top/impulse_long``, ``top/impulse_long_one``,
       ``top/impulse_long_preamble``
   * - 42
     - The rise test zeroed the estimator's reference R at every restart,
       so P <= 2R first held 15 symbols (17 at 9.6 kbaud) after the REACQ
       that follows a frame's END. The second of two bursts 0 to 4 symbols
       apart at 10 dB Eb/N0 landed at symbol 18 to 22 and lost its dotting
       run: 93 % delivered at 9.6 kbaud and 97 % at 4.8 kbaud in the model.
     - high
     - R runs across a REACQ and only a clear zeroes it: 100 % at every
       rate. A burst less than 4 symbols after a clear is still delivered
       in 95 to 97 % of the model's runs (listed in the known issues).
     - ``freq_est`` unit tail set (back-to-back pairs with the REACQ 0 to
       4 symbols into the second preamble), ``top/b2b_opposite``
   * - 43
     - The row widths and parameter tables of the algorithm and
       microarchitecture documents still gave the old burst, estimator and
       PLL rows, and section 10.3 the squelch figures of the detector
       without the lag-one term.
     - low
     - The tables give the rows as built, and section 10.3 was measured
       again.
     - ``make demod-model``
   * - 44
     - Header RSSI beside a neighbour 10 dB above, and at 4 dB Es/N0 on a
       few frames in several hundred, lies outside the datasheet's 2 dB
       bound in the algorithm document's own measurements.
     - medium
     - The datasheet, section 6.4, bounds RSSI to +-2 dB from 10 dB Es/N0
       and to +-3 dB from 4 to 10 dB. The model's figures and every frame
       that the tests below deliver lie within these bounds.
     - ``top/adjacent_strong``, ``top/awgn_ebn0_4``, ``top/awgn_ebn0_6``,
       ``top/hdr_rssi_4k8_4db``
   * - 45
     - With the Mintaka-DS averages (leak 2^-8 and 2^-10) the gain
       average A and the power B need 19 and 30 bits, more than the widths
       the document gave.
     - medium
     - The RTL already sized them from its parameters. The algorithm
       documents now give the widths of each build.
     - ``burst_det/extremes_ds``, ``burst_det/exact_model_ds``,
       ``top_ds/ds_hdr_rssi_low``
   * - 46
     - After a clear the AGC blanks the first beats of noise above
       -51 dBFS at the gain of its empty state, and the gain average
       started from that gain, so RSSI read 34 dB low at first and 3 dB
       low after 22 symbols.
     - low
     - The gain average restarts from each sample's own gain while the
       power average is zero.
     - ``burst_det/clear_step``, ``burst_det/clear_step_ds``
   * - 47
     - An impulse longer than 8 beats in acquisition mode loads P, and the
       low beats after it pass at a gain about 40 dB low, which lifts the
       32-sample gain average and so RSSI by several dB.
     - low
     - None. The AGC hands on no mark of blanked or low beats. Section 3.4
       states the limit.
     - None, a stated limit
   * - 48
     - The datasheet, section 9.3, gave the RSSI band as the channel's
       4-sps band and one time constant.
     - low
     - Section 9.3 gives the 1.25 Rs band, both averages and the rise after
       an enable.
     - ``burst_det/clear_step``

7 Context and header review
===========================

Mintaka-RX's context was brought back to 1,768 bits per channel and
Mintaka-DS's to 3,767, and four header rules were changed: the decimator
keeps a sum and a carry per 4-sps sample in place of the CIC's integrators
and combs, the burst detector takes its previous sample from the filter
array's line and reads RSSI at 9.6 kbaud from a second average behind a
sharper band limit, the DS search and tracking rows hold their fields at
their reach, the PLL holds the symbol after an EVM outlier and stops its
count before sync found, and the FLL's band-edge pair ends at 0.725 Rs.
Each change was reviewed as the plan was, from the requirements and the
changed documents alone, by working cases through it sample by sample and
symbol by symbol, in three rounds. The claims that held were the sum and
carry against the CIC over every rate, clear and rate change (2,000 random
runs), the write-back of the burst row within the slot, the width of B2,
the bounds of the narrowed DS fields, the PLL's holds over restarts, runs of
outliers and the count's limits, the lock thresholds in their new units,
and the FLL slope of the new pair on random data and on the preamble.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 49
     - At 4.8 kbaud a clear while the input lies below the blanking floor:
       on the next sample the line's z(n - 1) is the clear's own output,
       where the burst detector's own copy had read zero, so that sample's
       RSSI reads up to 5.6 dB higher and the difference decays over about
       10 samples.
     - medium
     - The algorithm document, section 3.4, states that z(n - 1) after a
       clear is the clear's own output, which is zero unless the input lies
       below the blanking floor. The model takes the previous sample the
       same way. The squelch sees the difference only on input too weak to
       pass -SQ_LEVEL.
     - ``burst_det/clear_step``, ``burst_det/exact_model``
   * - 50
     - With z(n - 1) arriving a clock after z(n), the stages of section 3.4
       write the burst row back 11 clocks after ``s_valid``, where the text
       gave 10.
     - low
     - Section 3.4 gives the stages that take the late operands (z(n - 1)
       and, for B2, b at 4 clocks) and the write-back at 12 clocks, within
       the 15 of the bank rule.
     - ``burst_det/exact_model_full_bank``, ``top/isolation_spacing``
   * - 51
     - The burst bank's storage text (a 64-bit row, a macro from 17
       channels up) and the context totals were those of the rows before.
     - low
     - The microarchitecture documents give the rows and totals as
       elaborated. ``top/context_total`` reads them from the elaborated
       design and fails above 1,768 and 3,783 bits.
     - ``top/context_total``
   * - 52
     - A 9.6 kbaud burst at +600 Hz beside a neighbour 10 dB above at
       -600 Hz: after the derotator the neighbour's edge lies at 5.3 kHz,
       inside the FLL's upper lobe of either pair, and the FLL's word
       drifts towards it (about 88 Hz after 100 symbols, 425 Hz after 300),
       so a long frame's SNR reads several dB low. At offsets of 1 kHz
       each way the word runs off within 100 symbols.
     - high
     - The FLL holds in tracking (algorithm document, section 4.2), so
       from sync found the neighbour no longer moves the word and the PLL's
       integrator takes the residual. Between the estimate and sync found
       the FLL still runs. At 1 kHz each way the neighbour's carrier lies
       10.5 kHz from the burst's, where the datasheet, section 6.4, gives no
       header bound.
     - ``top/hdr_neighbour_offsets``
   * - 53
     - The adjacent-channel figures of section 10.4 and the short-frame SNR
       figures of section 7.1 were each measured without the other change.
     - medium
     - Both were measured again on the model with both changes.
     - ``make demod-model``, ``python3 dv/model/run_snr.py``
   * - 54
     - Section 6.1 shifted the FLL correction by log2(D) more while
       section 9 listed the gain as 2^-3 / D, so at 2.4 kbaud the two read
       a gain 4 times apart.
     - medium
     - The rule is stated once, as built.
     - ``fll_timing/chain_filter_2k4``
   * - 55
     - The timing error's amplitude on the preamble was given as about
       2900 at any level, but the power-of-two normalisation holds it only
       within a factor of two (2336 to 3716).
     - low
     - Section 6.2 gives the range over the level, 2100 to 4110, as
       ``python3 dv/model/timing_amplitude.py`` measures it.
     - ``fll_timing/exact_clean_signal``
   * - 56
     - Around a blanked stretch the symbol before the first outlier is
       disturbed as often as the one after the last, but only the later one
       is held. m_snr had no precedence for floor(A) = 0 with V = 0, the
       state table omitted the count's limit before sync found, and the
       share of symbols held on noise counted one symbol per outlier.
     - low
     - Section 7.1 states each. The earlier symbol's share of V is left,
       because holding it needs the EVM of a symbol before the next one is
       known.
     - ``dd_pll/short_impulse_15db``, ``dd_pll/settle_restart``
   * - 57
     - The datasheet let the squelch be predicted from ``STATUS.RSSI`` at
       every rate, but at 9.6 kbaud the squelch follows the nine-tap
       power and RSSI the sharper one: a noise-free burst 0.35 dB below
       -SQ_LEVEL at +1.2 kHz shows RSSI at -SQ_LEVEL with the squelch shut,
       and an idle channel beside a neighbour 30 dB above its noise reads
       about 8 dB more in the squelch than in RSSI.
     - medium
     - The datasheet, section 9.3, and the algorithm document, section
       3.4, state both readings and how SQ_LEVEL is set at 9.6 kbaud.
       Listed in the known issues.
     - ``top/squelch_0``, ``top/hdr_adjacent_strong``
   * - 58
     - Section 3.4 gave the C of B2 both for a division by 32 and by 64,
       3 dB apart, and the DS context total omitted the PLL's 13 bits.
     - medium
     - One C (14672) and the total of 3,767 bits.
     - ``burst_det/exact_model``, ``top/context_total``

8 Neighbour review
==================

Header RSSI and SNR were brought within their bounds beside a neighbour 10 dB
above whose carrier lies 11 kHz or more from the burst's. RSSI is read at
every rate from B2 behind a symmetric 33-tap band limit, the gain average A
takes the time constant of the power averages and restarts on a drop of the
gain of more than 6 dB, the FLL holds in tracking, and the timing loop's
proportional path runs while the carrier estimator waits, with its tracking
gains from the estimate on. The changed documents were reviewed as the plan
was, from the requirements and those documents alone. The claims that held
were the offsets C of B and B2 at every rate, the L table and the range of
g16 within the 16 bits of A, the 6 dB threshold of 3072, the delay and
widths of b, B and B2 under saturation, the timing NCO's bounds with the
gated paths, the squelch's fill after a clear, and the loop's behaviour on
long noise with its integrator held.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - The loop rules as built (FLL zero in tracking, the proportional
       path running in WAIT, tracking gains from the estimate on) were
       not yet those of the algorithm document, sections 4.2, 6.1 and 6.3,
       which still applied ``FLL_GAIN_TRACK`` in tracking and held the
       timing error whenever the estimator was busy.
     - high
     - The algorithm document and the model state the rules as built.
     - ``fll_timing/exact_clean``, ``fll_timing/exact_long_wait``
   * - 60
     - The RSSI figures of section 3.4 and the loop figures of sections
       10.1 to 10.4 were each measured on a model without the other
       change, and the squelch, which gates sync found, reads through the
       slower A.
     - medium
     - Both inputs of the neighbour case and the RSSI table beside a
       neighbour were measured again on the model with both changes.
     - ``python3 dv/model/run_neighbour_snr.py``,
       ``python3 dv/model/run_rssi.py``
   * - 61
     - With the FLL held in tracking a frequency step or ramp inside a frame
       rests on the PLL alone, and the cycle-slip figures of section 10.6
       and of the datasheet, section 9.3, were those of the FLL tracking.
     - medium
     - ``make slip-model`` was run again with the FLL held, and section
       10.6 and the datasheet's outcome table follow it.
     - ``make slip-model``, ``top/slip_*``
   * - 62
     - An estimate that lands on the noise just ahead of a burst, with its
       timing half a symbol off: the loop now takes its tracking gains once
       the estimate settles and needs about 28 symbols to pull the timing
       in, where the acquisition gains took about 2, so no dotting run forms
       before the search times out and the burst is lost.
     - low
     - None. An estimate on noise comes about once in 1,200,000 noise
       symbols (section 10.3). Listed in the known issues.
     - None, listed
