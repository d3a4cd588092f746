.. ===========================================================================
.. testplan.rst : top-level tests and cover points of Mintaka-RX
.. ===========================================================================

=============================
Mintaka-RX top-level testplan
=============================

1 Testbench
===========

The top-level testbench drives ``mtk_rx_top`` at its ports only. It is
written from the Mintaka-RX interface datasheet and never refers to signals
inside the design. Every check named below compares a port value with a value
taken from that datasheet, from the stimulus generator or from the channel
synthesizer's record of what was sent.

The testbench is built from the components listed below.

=====================  ======================================================
Component              Function
=====================  ======================================================
Sample source          Plays the beats of a stimulus folder, idle cycles
                       included, and makes the register writes of the
                       folder before the beat they name
Frame sink             Drives ``m_axis_tready`` with a set probability and
                       optional stall, assembles frames and checks their
                       format (``tkeep``, ``tlast``, reserved header bits)
APB4 driver            Reads and writes with the error response returned,
                       shared by all threads of a test
Scoreboard             Matches each delivered frame with a sent frame and
                       checks its header and payload, then reads and checks
                       the counters and pending bits
Protocol checkers      Concurrent assertions and cover points bound to both
                       AXI4-Stream ports and the APB4 port
Frame coverage         Covergroup over the header of every delivered frame
Watchdog               Ends a test that runs past its cycle limit
=====================  ======================================================

The simulation options are listed below.

=============================  ==============================================
Option                         Meaning
=============================  ==============================================
``+test=NAME``                 Directed test of section 3, no stimulus folder
``+stim_dir=DIR``              Stimulus folder, used when no test is named
``+ready_prob=P``              Probability (0 to 1) of ``m_axis_tready`` per
                               cycle, default 1
``+stall_at=C +stall_len=N``   ``m_axis_tready`` low for N cycles from cycle C
``+reset_at=B``                Reset pulse before global beat B
``+irq_enable=M``              ``IRQ_ENABLE`` written with M (hex) before
                               the first beat
``+watchdog=N``                Cycle limit, overrides the folder's limit
``+status_every=N``            Prints ``STATUS`` of channels 0 to 3 every N
                               cycles, for debugging
``+seed=N``                    Seed printed in reports, for Verilator runs
``-GNUM_CHANNELS=N``           Channel count of the design and testbench
=============================  ==============================================

A test prints ``TEST PASSED`` only when no mismatch was found, and a failed
concurrent assertion also fails it. A reset pulse is followed in its first
cycle by an APB4 access and an input beat, as the requirements ask for every
reset.

2 Stimulus folders and scoring
==============================

The stimulus generator writes one folder per scenario and seed. It contains
the beats, the register writes, the frames sent with the channel beat count
of their last sync symbol, and the expectations of the scenario. After the
run the testbench writes one line per delivered frame and the final counter
values into the same folder, and the result checker scores them.

A delivered frame is matched with the frame of the same channel whose last
sync symbol lies 3.5 to 5.5 symbols before ``TIMESTAMP`` (the receiver delay
of the interface datasheet, section 6.3). Frames of one channel must arrive in
the order sent and at most once. The criteria of the scenarios are listed
below.

===============  ============================================================
Criterion        Checked by the scoreboard
===============  ============================================================
exact            Every frame not listed as absent is delivered once, with
                 length, payload, ``CRC_ERR`` and ``RATE`` as sent. No other frame is delivered. ``OVR_CNT`` stays 0
                 unless the sink stalls, and a frame missing behind a
                 stalling sink must be counted in its ``OVR_CNT``.
ber, acq         Frames may be missed or corrupted. A frame that passes its
                 CRC must match the frame sent exactly.
false_start      Any frame may appear. The result checker counts them.
===============  ============================================================

At the end of every scenario the scoreboard also checks that ``FRAMES_OUT``
equals the frames delivered, ``LEVELS`` is 0, each pending bit is set exactly
for the channels with a delivered frame, a CRC count or an overrun count,
``IRQ_STATUS`` is the OR of the pending bits, ``irq`` follows ``IRQ_ENABLE``,
and ``FRAMES_LOST`` equals the aborted frames plus the frames dropped for a
bad CRC. Counter values listed by the scenario are compared exactly.

The polarity at which a frame is received depends on the carrier phase at
lock as well as on the polarity sent. ``INVERTED`` is therefore compared only
for the frames that the scenario sends with zero carrier phase and offset,
which it lists with their expected value. Every scenario counts the frames
received inverted. ``CLIP`` is compared for the frames whose expected value
the scenario lists.

Where the expectations give a frame's level or offset (``rssi`` or ``freq``
with the channel and start beat) together with a tolerance (``rssi_tol`` in
dB, ``freq_tol`` in Hz), the header's ``RSSI`` and ``FREQ`` are compared with
them.

3 Directed tests
================

The directed tests need no stimulus folder. They are listed below with the
section of the interface datasheet that each covers.

====================  ==========================================  ===========
Test                  Checks                                      Section
====================  ==========================================  ===========
reg_reset             Reset value of every global register and    3, 8
                      of every register of every channel
reg_access            Read-back of ``IRQ_ENABLE`` and ``CFG``     8.1, 8.4
                      under every strobe pattern, refused RATE
                      3, immediate enable, counter and pending
                      clears
reg_random            600 constrained-random accesses of every    8.1, 8.2,
                      kind against a register model, values       8.3
                      and error responses
apb_errors            Unmapped, unaligned and absent-channel      8.1
                      addresses, writes to read-only registers,
                      read of the write-only command
reset_first_cycle     Write and beat held over reset, access      3
                      and beat in the first cycle after reset,
                      loss of all state
reset_traffic         Reset with a full input FIFO and traffic    3
                      on eight channels, reset values after it,
                      normal operation afterwards
ovr_saturate          Overrun count after 300 back-to-back        4.2, 8.3,
                      beats, FIFO level, saturation at 0xFFFF,    10
                      clear under strobe 0 only, clear under
                      continuous overrun, disabled and absent
                      channels not counted
irq                   Overrun pending bit, ``IRQ_STATUS``,        8.5, 10
                      mask of every source, W1C per channel
                      and word, clear meeting an event
cfg_pending           Immediate enable, pending rate and          9.1, 9.2
                      disable, cancel by write-back, latest
                      write wins, commit after the 8-beat
                      delay, beats of a disabled channel
                      discarded
clear                 Clear of a disabled channel, clear that     9.1, 10
                      applies a pending rate or disable at the
                      next beat, two clears in a row
====================  ==========================================  ===========

``reg_reset``, ``apb_errors`` and ``ovr_saturate`` also run with 32 channels
and ``reg_random`` with 8, which maps out the blocks of the absent channels
and exercises their beats.

The tests below check counters, pending bits and register timing under
traffic against a register model of the testbench. Most of them play a
stimulus folder while they read and clear the registers at checkpoints
between beats. A field whose next change may fall inside a checkpoint is
neither compared nor cleared there.

=====================  =========================================  ===========
Test                   Checks                                     Section
=====================  =========================================  ===========
cnt_crc                ``CRC_CNT``, the CRC and frame pending     7, 8.2,
                       bits, ``FRAMES_OUT`` and ``FRAMES_LOST``   8.3, 8.5
                       over the ``crc_error`` folder, read and
                       cleared while its frames play
cnt_abort_length       Same for ``ABT_CNT.LENGTH`` over the       7, 8.3
                       ``bad_length`` folder
cnt_abort_clear        Same for ``ABT_CNT.CLEAR`` over the        7, 8.3,
                       ``clear_midframe`` folder                  9.1
cnt_abort_timeout      ``ABT_CNT.TIMEOUT``, with the second       8.3, 9.3
                       frame of channels 0 and 2 of the
                       ``smoke`` folder cut from 60 symbols
                       after sync found to its end
cnt_page_overrun       Page overrun in ``OVR_CNT``, the overrun   6.2, 7,
                       pending bit and ``FRAMES_LOST``, with the  8.3
                       sink stalled and channel 1 disabled so
                       that the second frame of channel 0 finds
                       both pages taken
cnt_abort_slip         ``ABT_CNT.SLIP`` over the ``slip_ramp``    8.3, 9.3
                       folder, the second frame of every channel
                       aborted as a slip
cnt_input_overrun      Input overruns of one channel and of       4.2, 8.3,
                       every channel in turn against a full       8.5
                       FIFO, saturation, clears under traffic,
                       pending bits and ``irq`` after the clears
ovr_every_beat         Overrun beats at phases 2 to 15 of every   4.2, 8.3,
                       slot behind a filler beat at phase 1,      8.5, 10
                       ``OVR_CNT`` and ``OVR_PEND`` read and
                       cleared to the cycle (beats up to C - 4)
apb_full_rate          Back-to-back accesses of every kind while  8.1, 10
                       ``clean_all128`` plays, reads against the
                       model, completion in the cycle that the
                       start phase gives, every frame delivered
cfg_slot               Enable against the beats around its        9.1
                       completion, a beat sent at phase 8 into
                       an empty FIFO leaving at the next
                       phase 0, and a ``CRC_DROP`` write against
                       the beat that completes the CRC, for
                       access phases 5 to 15 of the slot before
                       and 0 and 1 of the slot of that beat
reset_mid_access       Reset at every cycle of an access from     3, 8.1
                       setup to completion, the access carried
                       out once after reset and completing at
                       phase 7, an access set up in the first
                       cycle after reset
ovr_double             Input and page overrun of one channel in   10
                       one slot, ``OVR_CNT`` advancing by both
=====================  =========================================  ===========

The tests named with ``_8ch`` run the test of the same name with 8 channels.

4 Scenario tests
================

The scenario tests run a stimulus folder through the design and the result
checker. They are listed below with the requirement or corner case that each
covers.

====================  ==========================================================
Test                  Requirement or corner case
====================  ==========================================================
smoke                 Four channels, two frames each, lengths 0 and 64
smoke_backpressure    Same, ``m_axis_tready`` high 30% of cycles
smoke_stall           Same, sink stalled for 20,000 cycles
smoke_seed4           Other payloads, ``m_axis_tready`` high 80% of cycles,
                      frame interrupt enabled
clean_all128          All 128 channels at 9.6 kbaud with no overrun
clean_all128_bp       Same, ``m_axis_tready`` high 50% of cycles, frame
                      interrupt masked
burst_all128_40       Input in bursts of 128 beats, absorbed by the FIFO
sync_all128           All channels hit their sync word in the same slot
inverted              Inverted-polarity lock
b2b_opposite          Back-to-back bursts with opposite frequency offsets
rate_change           Symbol-rate change while the channel carries a frame
impulse_preamble      Clipped impulse inside the preamble
impulse_payload       Impulse of a whole symbol inside the payload, frame
                      delivered with ``CLIP``
amp_range             Input levels from -50 to -10 dBFS
clear_midframe        Clear command inside a frame, counted in ``ABT_CNT``
crc_error             Bad CRC delivered flagged, or dropped with ``CRC_DROP``
bad_length            Length byte above 64 aborted
reset_midtraffic      Reset during frames, frames after it delivered
reset_midtraffic_bp   Same, ``m_axis_tready`` high 50% of cycles
isolation_A to C      Channel 5 with idle, saturated and noisy neighbours
isolation_b2b         Channel 5 alone, reference for the isolation comparison
isolation_saturated   Frames of channel 5 identical in isolation_A and _B
isolation_noise       Same for isolation_A and _C
isolation_spacing     Same for isolation_A and isolation_b2b
awgn_ebn0_4 to _8     Bit error rate within 1 dB of coherent BPSK, at 4, 6, 7
                      and 8 dB Eb/N0
offset_awgn_ebn0_7    Same at the 2.4 kHz and 100 ppm extremes
acq_rate_0 to 2       At least 99% of frames acquired at 10 dB Eb/N0, at 9.6,
                      4.8 and 2.4 kbaud
noise_only            At most one false start per 100,000 noise symbols
noise_only_sq_reset   Same with noise at -70 dBFS and the squelch at its
                      reset level
adjacent              Equal-power neighbours 12.5 kHz above and below, no
                      frame lost
adjacent_strong       Acquisition with one neighbour 10 dB stronger
squelch_0 to 2        Squelch open on bursts at 10 dB Eb/N0, closed on noise
                      3 dB below the squelch level
slip_180              Carrier phase step of 180 degrees in the payload,
                      frame delivered with ``CRC_ERR``, next frame acquired
slip_ramp             Carrier phase turned by two cycles over 48 symbols in
                      the payload, a cycle slip, frame aborted and counted
                      in ``ABT_CNT.SLIP``, next frame acquired
slip_freq_step        Carrier frequency steps of +0.03 and -0.05 of the
                      symbol rate from the middle of the payload, two
                      channels at each rate, 10 dB Eb/N0. The frame is
                      aborted and counted in ``ABT_CNT.SLIP``, the frame
                      interrupt is enabled and the next burst is delivered
slip_noise_4          Sixteen channels of 64-byte frames at 4 dB Eb/N0. The
                      model runs on the same input, and the SLIP aborts of
                      ``ABT_CNT`` are within one of the frames that the
                      model aborts as a slip
slip_step             Carrier phase steps of 120 and 135 degrees either way
                      in the payload, four channels at each rate, 15 dB
                      Eb/N0. No slip is counted in ``ABT_CNT.SLIP``, the
                      frame is delivered with ``CRC_ERR`` and the burst 60
                      symbols later is delivered
header_level          Header fields within their bounds for frames of 0 and
                      64 bytes at -50 and -10 dBFS, at every rate
header_offset_0 to 2  Same at the four corners of 2.4 kHz and 100 ppm and
                      10 dB Eb/N0, at 9.6, 4.8 and 2.4 kbaud
header_snr_4          SNR and the other fields for frames of 0 and 64 bytes
                      alternating at 4 dB Es/N0, at 9.6 kbaud
header_snr_20         Same at 20 dB Es/N0, at every rate
header_clip           Bursts from 6 dB below to 3 dB above full scale, which
                      clip, delivered exactly with RSSI within the bound for
                      clipped input
header_inverted       ``INVERTED`` of inverted and upright bursts sent with
                      zero carrier phase, at every rate and both level edges
est_stale_sync_err    Back-to-back bursts, the first with 0x22DB in place of
                      the sync word, the second a good frame 10 to 50 symbols
                      later, delivered with its header in bounds
est_stale_len_abort   Same with a first frame aborted at its length byte
                      (0xA0), its 32-byte payload still sent
est_stale_squelch     Same with a first burst at -45 dBFS under the squelch
                      (``SQ_LEVEL`` 35) and the second at -25 dBFS 20 to 60
                      symbols later
est_stale_clean_0     Noise-free input, a first burst with two sync-word
                      errors and a good frame 40 symbols later, at 9.6 kbaud
est_stale_clean_1     Same at 4.8 kbaud
est_stale_clean_2     Same at 2.4 kbaud
est_tail_strong_1     Bursts at -25 dBFS over noise at -74 dBFS, 60 to 70
                      symbols after the enable, SNR 18 dB or more, at 4.8
                      kbaud
est_tail_strong_2     Same at 2.4 kbaud
est_tail_enable_0     Bursts at 25 dB Es/N0 whose pulse starts 0 to 8 symbols
                      after the enable, at 9.6 kbaud
est_tail_enable_35    Same at 35 dB Es/N0, 64 bursts
====================  ==========================================================

The tests below send impulses longer than the blanking hold and check the
header fields at the edges of their conditions. Every impulse is 6
consecutive beats of random phase, 30 dB above the burst power, and every
burst has its own carrier and clock offsets drawn over the full range.

=====================  ========================================================
Test                   Requirement or corner case
=====================  ========================================================
impulse_long           Four impulses in each 32-byte payload at 9.6 kbaud and
                       15 dB Es/N0, 16 frames. Every frame is delivered, with
                       ``CRC_ERR`` allowed, none is aborted and the header
                       fields hold their bounds
impulse_long_one       Same with one impulse per payload, 128 frames
impulse_long_preamble  One impulse inside the preamble, 72 frames of 16 bytes
                       at the three rates, every frame delivered
hdr_rssi_4k8_low       RSSI of 4-byte frames at 4.8 kbaud and 4 to 5 dB Es/N0,
                       half of the channels at exactly 4 dB, -40 to -25 dBFS
hdr_snr_2k4_short      SNR of frames of 0 to 4 bytes at 2.4 kbaud and 20 dB
                       Es/N0, -40 to -20 dBFS, 256 frames
ds_hdr_rssi            Mintaka-DS RSSI of bursts of 16 to 24 bytes at 10 to
                       13 dB Eb/N0, one at -35 dBFS, 2.4 kHz and 100 ppm and
                       21 at -40.7 dBFS and 10 dB, 32 bursts
=====================  ========================================================

The tests below each rerun one or two channels of a larger survey, with the
survey's seed, so that a frame whose header field lay outside its bound in
the survey is in the list. Every header field of every delivered frame on
those channels is checked.

======================  =======================================================
Test                    Requirement or corner case
======================  =======================================================
hdr_impulse_snr         SNR of 32-byte frames at 9.6 kbaud and 15 dB Es/N0
                        with four blanked 6-beat impulses 30 dB above the burst
                        (I and Q of equal size) in each payload, 8 frames
ds_hdr_impulse_snr      The same on Mintaka-DS, 2 channels of 8 frames
hdr_snr_9k6_4db         SNR of frames of 0 to 4 bytes at 4.0 to 4.5 dB Es/N0,
hdr_snr_4k8_4db         one test per rate, -40 to -20 dBFS, offsets over their
hdr_snr_2k4_4db         range
hdr_snr_9k6_20db        The same at 19.5 to 20 dB Es/N0
hdr_snr_4k8_20db
hdr_snr_2k4_20db
hdr_rssi_4k8_4db        RSSI of 4-byte frames at 4.8 kbaud and 4.0 to 4.5 dB
                        Es/N0
hdr_adjacent_strong     Header fields of the frames delivered beside a 9.6
                        kbaud data neighbour 10 dB above, at 10 dB Eb/N0
hdr_neighbour_4byte     Header fields of 4-byte frames without offsets beside
                        a 9.6 kbaud data neighbour 10 dB above, 12.5 kHz away
                        on alternate sides, at 10 dB Eb/N0 and -35 to -20
                        dBFS, each frame after 16 to 200 symbols of noise
hdr_neighbour_offsets   The same with 32-byte frames whose carrier lies 350 to
                        700 Hz towards the neighbour, the neighbour's carrier
                        as far towards the burst from its own channel centre,
                        and clock offsets within 100 ppm
hdr_neighbour_offsets_2 The same case on a channel of the second survey seed
context_total           Context bits per channel of both tops at 128 channels,
                        read from the elaborated design, against 1,768 and
                        3,783 bits
======================  =======================================================

The tests below rerun channels of the neighbour surveys, one survey for each
pair of burst rate and neighbour rate, with the survey's seed. A survey
sends frames of 4 and 32 bytes at 10 and 5 dB Es/N0 and -35 to -20 dBFS
beside a random-data neighbour 10 dB above the burst in the adjacent
channel, above the channel on some channels and below it on others. Both
carriers sit at their channel centres, or each lies 750 Hz towards the
other (11 kHz apart), or the burst draws its carrier and clock offsets over
the range that keeps the two carriers 11 kHz or more apart. Every header
field of every delivered frame on those channels is checked.
``dv/model/run_neighbour_probe.py`` scores a survey case by case, on the
model with the neighbour or without it, or from the simulator's results.

=========================  ====================================================
Test                       Requirement or corner case
=========================  ====================================================
hdr_nb_4k8_by_9k6_centred  4.8 kbaud frames beside a 9.6 kbaud neighbour, both
                           carriers at their channel centres, 4 and 32 bytes
                           at 10 and 5 dB Es/N0
hdr_nb_4k8_by_9k6_towards  The same with the carriers 750 Hz towards each
                           other, 4 and 32 bytes at 10 dB and 4 bytes at 5 dB
hdr_nb_4k8_by_9k6_random   The same with the burst's offsets drawn, 4 bytes at
                           10 dB
hdr_nb_4k8_by_4k8_towards  A 4-byte 4.8 kbaud frame at 5 dB beside a 4.8 kbaud
                           neighbour, the carriers towards each other
hdr_nb_2k4_by_9k6_towards  The same at 2.4 kbaud beside a 9.6 kbaud neighbour
hdr_nb_9k6_by_4k8          32-byte 9.6 kbaud frames at 10 dB beside a 4.8
                           kbaud neighbour above and below, the carriers
                           towards each other or the burst's offsets drawn
=========================  ====================================================

The acquisition tests send 400 bursts with 4-byte payloads at 10 dB Eb/N0,
four on each of 100 channels, so at most 4 may be lost. Each burst follows
16 to 200 symbols of noise and has its own random level (-35 to -20 dBFS),
carrier phase and symbol timing. Carrier offsets are uniform over 2.4 kHz
and clock offsets over 100 ppm in either direction, and the first burst of
every fourth channel sits at one of the four corners of that range. The
squelch is left at its reset level. ``adjacent_strong`` sends
the same bursts without offsets on 32 channels, each with a neighbour 10 dB
above its level on alternate sides, and is scored against the same 99%.

The squelch tests print ``STATUS`` of channels 0 to 3 (``+status_every``)
with ``SQ_LEVEL`` at 40. Channels 0 and 1 carry bursts at -25 dBFS, whose
noise alone is already above the opening level, and must read ``SQ_OPEN``
throughout every burst and deliver their frames. Channels 2 and 3 carry
noise whose mean power is 3 dB below the opening level. They must never read
``SQ_OPEN``, deliver no frame and abort none. ``dv/model/check_squelch.py``
scores the ``STATUS`` samples after the result checker.

The isolation invariant holds when the lines of channel 5 are identical in the
results of the four isolation folders. The result checker makes that
comparison in its comparison mode, in the three comparison tests of the test
list, once the folders have run.

The ``est_`` tests run one pair or one burst on each of 16 channels (64 in
``est_stale_len_abort``, ``est_tail_strong`` and ``est_tail_enable_35``, 128
in ``est_tail_enable_0``), with 4-byte payloads and carrier and clock offsets
drawn over the whole range for every burst. In the pair tests the first
burst starts no frame and is listed as absent, and its first symbol is at
symbol 40 after the enable. The noise gives 20 dB Es/N0 at -30 dBFS, so the
squelch at its reset level is open on it, except in the noise-free
``est_stale_clean`` tests. No 16-bit window of a first burst other than its
sync-word field lies within one error of the sync word in either polarity,
so none can start a frame. The transmitter's pulse extends 12 symbols on
either side of each symbol, and the gaps are counted between symbol centres.

5 Cover points
==============

The cover points are listed below. The protocol points are cover properties
of the bound checkers, the frame points are bins of the frame covergroup.

=========================  ==================================================
Cover point                Event
=========================  ==================================================
input stall                ``s_axis_tvalid`` high with ``s_axis_tready`` low
input back to back         Transfers on two consecutive cycles
input after reset          Beat transferred in the first cycle after reset
input held over reset      Beat offered in reset, transferred after it
output stall               ``m_axis_tvalid`` high with ``m_axis_tready`` low
output back to back        Words on two consecutive cycles
output last bytes 1 to 4   Last word with ``tkeep`` 0x1, 0x3, 0x7 and 0xF
APB read error             Read completed with ``s_apb_pslverr``
APB write error            Write completed with ``s_apb_pslverr``
APB partial strobes        Write with some but not all strobes
APB no strobes             Write with all strobes low
APB back to back           Access directly after a completed access
APB after reset            Setup phase in the first cycle after reset
APB held over reset        Access phase in reset, completed after it
irq raised, cleared        Rising and falling edge of ``irq``
frame length               0, 1, 2, 3, 4 to 63 and 64 bytes
frame length mod 4         0 to 3
frame rate                 9.6, 4.8 and 2.4 kbaud
frame rate x inverted      Every rate with both polarities
frame CRC_ERR, CLIP        Both values of each flag
frame channel              Channel 0, 1 to 63, 64 to 126, 127
=========================  ==================================================
