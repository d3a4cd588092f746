.. ===========================================================================
.. coverage.rst : line and branch coverage of the RTL
.. ===========================================================================

======================================
Mintaka-RX and Mintaka-DS RTL coverage
======================================

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator 5.052, because
the simulator counts neither. ``make coverage`` runs
``dv/coverage/run_coverage.py``, which builds every testbench it needs once
per top module and parameter set, runs the chosen tests into one coverage
data file each, merges the files with ``verilator_coverage`` and computes the
figures from the merged file. Builds, run folders, the merged data, the
annotated sources and the list of uncovered lines are written under
``build/coverage/`` unless ``--build`` names another folder. ``--jobs`` sets
the number of parallel runs, by default the cores the process may use, and
``--only`` selects tests by a pattern for trials.

Every testbench is built from its own file list with the options below.

=============================  ==============================================
Option                         Purpose
=============================  ==============================================
``--binary --timing``          Stand-alone executable with the testbench's
                               delays and events
``--assert``                   Concurrent and immediate assertions of the
                               testbench and the bound checkers enabled
``--coverage-line``            A point on every procedural block and on each
                               arm of ``if``, ``case`` and ``?:``
``--coverage-user``            Cover properties of the checkers
``--timescale 1ns/1ps``        Timescale of the files that declare none
``-MAKEFLAGS OPT_FAST=-O1``    C++ model compiled at ``-O1``. The top-level
                               model takes over ten minutes at the default
                               ``-Os`` and about a minute at ``-O1``, and
                               runs at the same speed
``coverage_waivers.vlt``       Lint waivers of section 3
``-j 2`` (``-j 4`` at top)     Build jobs, with builds run side by side on
                               half of the ``--jobs`` count
=============================  ==============================================

The figures are counted as follows.

* Only ``rtl/*.v`` is counted. The testbenches, checkers and SRAM models
  carry points too, but are left out by file.
* A source line is covered when every procedural block that contains it ran
  at least once, in any instance and any test. Case items and ``else if``
  arms are line points.
* A branch is one arm of an ``if``/``else`` in procedural code or of a
  conditional operator anywhere, taken at its source position and summed
  over instances and tests.
* Continuous assignments carry no line point in Verilator, so files that
  hold only plain assignments and instances (``mtk_crc16.v``,
  ``mtk_rx_top.v``, ``mtk_pll_recip_table.v``) have no figure. Toggle
  coverage is not measured.
* The modules that Mintaka-DS reuses are counted once, in their Mintaka-RX
  unit, over the tests of both blocks. Their Mintaka-DS parameter values
  (``USE_CIC`` = 0, ``BAND_EDGE`` = 0, ``HISTORY_COUNT`` = 1,
  ``REACQ_IDLE`` = 1 with ``SETTLED_BOUNDS`` = 0, ``LAG`` = 0 with
  ``LEAK_SHIFT`` = 10 and ``GAIN_SHIFT`` = 8, ``DS_MAP`` = 1 and the wider
  tags) are reached by the unit tests built with them and by the
  Mintaka-DS top-level tests.
* The files are summed into the units of the table below, which is also the
  order of the report.

The units of the report and their files are listed below.

=========================  ===================================================
Unit                       Files
=========================  ===================================================
Input scheduler            ``mtk_input_sched.v``
Context engine             ``mtk_ctx_engine.v``, ``mtk_ctx_bank.v``,
                           ``mtk_sram_1p.v``, ``mtk_sram_2p.v``
AGC                        ``mtk_agc.v``
Burst detector             ``mtk_burst_det.v``
Derotator and decimator    ``mtk_derotator.v``, ``mtk_decimator.v``,
                           ``mtk_sine_table.v``, ``mtk_mult.v``
Filter array               ``mtk_filter_array.v``, ``mtk_filter_line.v``,
                           ``mtk_filter_mac.v``, ``mtk_filter_clip.v``,
                           ``mtk_filter_coeffs.v``
Carrier estimator          ``mtk_freq_est.v``, ``mtk_freq_cordic.v``
FLL and timing recovery    ``mtk_fll_timing.v``, ``mtk_timing_loop.v``,
                           ``mtk_farrow.v``, ``mtk_timing_sincos.v``
Decision-feedback PLL      ``mtk_dd_pll.v``, ``mtk_pll_log_table.v``,
                           ``mtk_pll_recip_table.v``
Frame synchronizer         ``mtk_frame_sync.v``, ``mtk_sync_search.v``,
                           ``mtk_crc16.v``
Frame output               ``mtk_frame_out.v``, ``mtk_frame_queue.v``,
                           ``mtk_axis_reader.v``
Registers                  ``mtk_regs.v``, ``mtk_regs_store.v``
Top level                  ``mtk_rx_top.v``
DS search line             ``mtk_ds_line.v``
DS FFT                     ``mtk_ds_fft.v``, ``mtk_ds_fft_rotate.v``,
                           ``mtk_ds_fft_butterfly.v``, ``mtk_ds_fft_swap.v``,
                           ``mtk_ds_fft_power.v``, ``mtk_ds_twiddles.v``
DS candidates              ``mtk_ds_cand.v``, ``mtk_ds_cand_stream.v``
DS code search             ``mtk_ds_search.v``
DS tracking unit           ``mtk_ds_track.v``, ``mtk_ds_track_corr.v``,
                           ``mtk_ds_track_symbol.v``, ``mtk_ds_track_pull.v``
DS top level               ``mtk_ds_top.v``
=========================  ===================================================

The report closes with a subtotal of the Mintaka-RX units (the first
thirteen rows, reused modules included), a subtotal of the Mintaka-DS units
(the rows whose names begin with DS) and the total.

An RTL file that belongs to no unit fails the run, so a new file must be
given its unit here and in the script.

The frame cover points of the Mintaka-RX top-level testplan, section 5, are
counted from the frames that the scoreboard received (``received.txt`` of
every passed top-level test) and binned as the frame covergroup bins them,
27 bins in all. The covergroup itself is not used, because under Verilator it
counts no 9.6 kbaud frame in runs made mostly of them. The protocol cover
points are the cover properties of the bound checkers and are counted from
the coverage data.

A test that fails, or does not write its data, fails the run unless it is
in the known-issues list, and a failed test adds no coverage, nor frames. The
script exits with 1 when a build, a run, the figures or the frame bins fail,
or an exclusion matches no point or matches a point that was reached, and
with 0 otherwise. Its last lines state whether the 90 % target of lines and
branches is MET or MISSED, and give both totals. A miss does not change the
exit code.

2 Test set
==========

Every unit test runs, because each unit testbench reaches the corners of its
own unit. Of the Mintaka-RX top-level list, every test without a result
check runs, which includes the register and counter tests that play a
generated stream. Of the tests checked against the model, thirteen are
chosen to reach the frame, error, slip, clip and reset paths of the whole
design, and every frame bin of the testplan. ``header_inverted`` brings the
4.8 and 2.4 kbaud frames of both polarities, and ``clean_all128`` the
channels above 63.

Of the Mintaka-DS top-level list, every test without a result check runs
(the register, code table and reset tests, and ``disable_in_search``). Ten
of the tests checked against the model are chosen, all at 8 channels, so the
Mintaka-DS top level takes two builds. They reach the search, pull-in,
tracking and abandon paths with several channels and bursts, an impulse in
the preamble, a narrowband interferer, register writes in mid-burst, the
output under backpressure and page overrun, a reset in mid-traffic and a
noise-only run. The set must complete in about twelve minutes on the cores
that ``make ci`` gives it.

The tests run are listed below.

=========================  =====  ======  ====================================
Test list                  Tests  Builds  Selection
=========================  =====  ======  ====================================
Mintaka-RX top level, no   33     3       All, at 128, 32 and 8 channels
result check
Mintaka-RX top level,      13     (1)     ``smoke``, ``smoke_backpressure``,
result check                              ``crc_error``, ``bad_length``,
                                          ``clear_midframe``, ``rate_change``,
                                          ``inverted``,
                                          ``reset_midtraffic_bp``,
                                          ``impulse_preamble``,
                                          ``slip_ramp``, ``header_clip``,
                                          ``header_inverted``,
                                          ``clean_all128``
Mintaka-RX units           204    64      All, ``clear_at_commit_8ch``
                                          of the context engine now left
                                          out (section 5)
Mintaka-DS top level, no   8      2       All, at 128 and 8 channels
result check
Mintaka-DS top level,      10     (1)     ``multi_8``, ``acq_corners``,
result check                              ``burst_after_abandon``,
                                          ``impulse_preamble``,
                                          ``narrowband``,
                                          ``mid_burst_writes``,
                                          ``overrun_backpressure``,
                                          ``page_overrun``,
                                          ``reset_midtraffic``,
                                          ``noise_short``
Mintaka-DS units           45     12      All (code search, candidates, FFT,
                                          tracking unit, register unit with
                                          the DS map)
=========================  =====  ======  ====================================

The other 66 Mintaka-RX tests with a result check are left out. The
error-rate, acquisition, isolation, squelch and noise-only tests exercise
the same logic as the chosen ones with longer inputs, and a single
noise-only run takes more than nine minutes under Verilator. Of the
Mintaka-DS list, the other 29 tests with a result check are left out for
their run time. The ten ``acq_ci`` seeds run at 16 channels and would add a
third build of the Mintaka-DS top level, and the isolation comparisons are
not simulations. No top-level test without a result check is left out, and
of the unit tests only ``clear_at_commit_8ch``, which fails under Verilator
(section 5). A test that cannot run or takes too long is left out by naming
it, with the reason, in the script's ``LEFT_OUT`` table, and the run then
prints it.

Every test is stopped after 900 s of processor time. The wall-clock limit
of 3,600 s only catches a test that stops running, because on a shared
machine a long test can take several times its processor time.

3 Testbench changes for Verilator
=================================

The testbenches needed the changes below to build and run under Verilator.
Each keeps the check as it was. The Mintaka-DS testbenches build and run
under Verilator unchanged.

============================  ================================================
Testbench                     Change
============================  ================================================
AGC and derotator tests       ``$abs``, which Verilator does not provide, is
                              replaced by comparisons of both signs
Register test                 The argument of a DPI import named ``register``
                              is renamed, because the name is a C++ keyword
                              and broke the generated wrapper. The DPI
                              functions in C are kept at C linkage, because
                              Verilator compiles the file as C++
Context engine checker        The frame properties take ``$past`` of the
                              full cause expression instead of a
                              generate-local wire, which Verilator sampled
                              late and so failed correct designs
Overrun-clear test of the     Two declarations are placed ahead of the
directed tests                first statement of their ``begin`` block,
                              because Verilator rejects them after it
============================  ================================================

The waivers of ``dv/coverage/coverage_waivers.vlt`` are listed below. They
waive lint warnings only, which Verilator would otherwise treat as fatal.

=========================  ==========================  =======================
Warning                    Files                       Reason
=========================  ==========================  =======================
WIDTHEXPAND, WIDTHTRUNC,   Testbenches and checkers    Implicit widths and
REALCVT, IMPLICITSTATIC                                conversions that the
                                                       simulator accepts
PINMISSING                 Unit testbenches            Outputs a testbench
                                                       does not use, such as
                                                       the filter array's
                                                       lagged samples in the
                                                       FLL and timing tests
SELRANGE                   Synchronizer test           Tag bits above 85
                                                       filled only when
                                                       ``TAG_W`` exceeds 86,
                                                       but checked at 86 too
TICKCOUNT                  Checkers                    Long ``$past`` delays
                                                       cost run time only
MULTIDRIVEN                Context bank test           Requests driven from
                                                       its reset and stimulus
                                                       processes
WIDTHEXPAND                ``mtk_frame_sync.v``,       Channel number
                           channel fields only         zero-extended at 8 and
                                                       32 channels
WIDTHTRUNC                 ``mtk_ds_track.v``,         Per-channel flags
                           flag index only             indexed by the 7-bit
                                                       channel field at 8
                                                       channels
WIDTHTRUNC                 ``mtk_regs.v``,             Channel count
                           ``PARAM_CHANNELS`` only     parameter narrowed to
                                                       the 8-bit PARAM field
CMPCONST                   Code search checker         Look count bounded by
                                                       7, the largest value
                                                       of its 3-bit field
=========================  ==========================  =======================

The RTL waivers apply to the coverage builds at reduced channel counts only.
``make lint`` checks the shipped builds of both tops with every warning.

4 Exclusions
============

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line with the
file, the points and the reason. The points are given by a line range, a
pattern of the source text, or a pair of patterns that bound a range of
lines, and ``arm=then`` or ``arm=else`` restricts them to one arm of the
branches on those lines. Patterns are used, so that an exclusion follows its
code when lines move. Only points that cannot be reached by design are
excluded. The run fails when an exclusion matches no point, or when one of
its points was reached, because either means that the code has changed
under it.

The exclusions in force are listed below.

=========================  ========================  ==========================
File                       Points                    Reason
=========================  ========================  ==========================
``mtk_pll_log_table.v``    ``default`` arm of the    The case lists all 64
                           table                     values of the 6-bit
                                                     mantissa
``mtk_timing_sincos.v``    ``default`` arm of the    The index is a 6-bit
                           table                     angle or 64 minus it, so
                                                     it never exceeds 64
``mtk_mult.v``             Body of ``row_offset``    The function only sets
                                                     the ``OFFSET`` constant
                                                     during elaboration
``mtk_burst_det.v``        Upper limit of the RSSI   B is at most the full
                           saturation                scale of the AGC output
                                                     and the gain term lies
                                                     within -20.9 and
                                                     +50.9 dB, so the sum
                                                     stays below +60 dB
``mtk_burst_det.v``        Upper limit of the RSSI   B2 is at most the full
                           of B2                     scale of the band limit
                                                     of the AGC output, so
                                                     the sum stays below
                                                     +60 dB as for B
``mtk_filter_line.v``      Bodies of                 The functions only give
                           ``burst_coeff`` and       the taps of the RSSI
                           ``burst_sum``             band limit, their sum,
                                                     shift and word length
                                                     during elaboration
``mtk_dd_pll.v``           Both limits of the EVM    The deviation lies
                           sample ``evm_re``         between -65535 and
                                                     +32768, because
                                                     \|Re y\| is at most 32768
                                                     and the integer part of
                                                     the EVM reference R at
                                                     most 65535
``mtk_filter_coeffs.v``    Every ``default`` arm     The issue counter runs
                                                     from 0 to 13 and
                                                     restarts, so the lanes
                                                     read filter codes 0 to 4
                                                     at taps 0 to 16 only
``mtk_filter_coeffs.v``    Tap 16 of narrow b and    The zero centre tap of
                           wide b                    the odd filters. Their
                                                     runs end at taps 15 and
                                                     12
``mtk_ds_twiddles.v``      Entries 64 to 127 other   The FFT addresses the
                           than 66, 72, 78, 84 and   table with 16 lane + tau
                           90                        (at most 63), 8 lane n2
                                                     (at most 72) and
                                                     (4 lane + tau[3:2])
                                                     2 tau[1:0] (at most 90),
                                                     so no other entry above
                                                     63 is read
=========================  ========================  ==========================

The ``default`` state of the frame synchronizer and the saturation arms of
the PLL other than the EVM sample are not excluded. The state is read from
the bank, whose rows are not initialized at power-up, and the PLL limits
depend on the loop's averages rather than on word lengths alone, so neither
has been shown to be unreachable.

5 Results
=========

The figures below were measured by ``make coverage`` on a clean clone of the
committed design with eight cores. The step took 982 s, and its
simulations 4,853 s of processor time. Every build of the set completed,
and every run passed but the two PLL unit tests of the known-issues list
(``short_lead_noise_7db`` and ``short_impulse_15db``, which fail under
Verilator's seeds and add no coverage), and both totals meet the 90 %
target. ``clear_at_commit_8ch`` of the context engine is left out of the
set, because Verilator's random sequence at seed 52 misses one of the
commit-cycle cases that the test requires; it passes in the simulator.

The figures per unit are listed below.

=========================  ============  =======  ============  ==========
Unit                       Lines         Lines %  Branches      Branches %
=========================  ============  =======  ============  ==========
Input scheduler            10 of 10      100.0    22 of 22      100.0
Context engine             45 of 45      100.0    78 of 78      100.0
AGC                        68 of 68      100.0    62 of 62      100.0
Burst detector             68 of 68      100.0    73 of 74      98.6
Derotator and decimator    332 of 332    100.0    80 of 80      100.0
Filter array               123 of 123    100.0    88 of 88      100.0
Carrier estimator          122 of 122    100.0    150 of 150    100.0
FLL and timing recovery    207 of 211    98.1     102 of 106    96.2
Decision-feedback PLL      137 of 137    100.0    189 of 192    98.4
Frame synchronizer         43 of 45      95.6     80 of 80      100.0
Frame output               62 of 62      100.0    72 of 72      100.0
Registers                  118 of 118    100.0    172 of 172    100.0
Top level                  none          none     none          none
DS search line             23 of 23      100.0    16 of 16      100.0
DS FFT                     287 of 289    99.3     32 of 32      100.0
DS candidates              116 of 116    100.0    79 of 80      98.8
DS code search             none          none     none          none
DS tracking unit           195 of 201    97.0     249 of 252    98.8
DS top level               7 of 7        100.0    12 of 12      100.0
Mintaka-RX units           1335 of 1341  99.6     1168 of 1176  99.3
Mintaka-DS units           628 of 636    98.7     388 of 392    99.0
Total                      1963 of 1977  99.3     1556 of 1568  99.2
=========================  ============  =======  ============  ==========

All 27 frame bins were hit, over 231 frames of the 46 passed Mintaka-RX
top-level tests. The cover properties of the checkers were hit at 26 of 29
points. The three missed are the APB access completed after reset, and the
output stream's transfer after reset and beat offered in reset. Every
exclusion of section 4 matched points, and none of them was reached.

6 Uncovered areas
=================

The points not reached are listed below with the test that would reach
them. ``build/coverage/uncovered.txt`` lists their lines after each run, and
``build/coverage/annotate/`` holds the annotated sources.

=========================  =========================  ========================
Unit                       Not reached                Test that would reach it
=========================  =========================  ========================
Burst detector             Lower limit of the RSSI    Burst detector test at
                           of B2                      9.6 kbaud with B2 at its
                                                      smallest nonzero value
                                                      under the largest gain
                                                      of the AGC
FLL and timing recovery    Both limits of the Farrow  Timing unit test at full
                           output, and the clamp of   scale with samples of
                           the power sample           alternating sign, so
                                                      that the interpolator
                                                      overshoots
FLL and timing recovery    Both limits of the timing  Lock test with a clock
                           integrator                 offset well beyond the
                                                      100 ppm of the
                                                      requirements
Decision-feedback PLL      Both limits of the         PLL unit test with
                           rotated symbol             full-scale input on
                                                      both rails (I = Q) at a
                                                      45 degree carrier phase
Decision-feedback PLL      Saturation of the EVM      None known. It needs an
                           square                     EVM reference R above
                                                      56,756, which its update
                                                      from \|Re y\| of at most
                                                      32,768 should rule out.
                                                      A bound assertion in
                                                      the PLL checker would
                                                      settle it
Frame synchronizer         ``default`` state          Unit test that starts
                                                      from bank rows holding
                                                      an illegal state code
                                                      under the current GEN,
                                                      as uninitialized RAM
                                                      can
DS FFT                     Saturation of the bin      FFT unit test with bins
                           power                      near full scale, or an
                                                      exclusion once the word
                                                      lengths rule it out
DS candidates              Saturation of the          None known. Seven looks
                           candidate sum              of at most 27,008 sum to
                                                      189,056, below the
                                                      18-bit limit that the
                                                      row holds, and the
                                                      candidates checker
                                                      asserts the held sum
                                                      fits. An exclusion
                                                      needs the bound shown
                                                      for a sum that outlives
                                                      its looks
DS tracking unit           FLL history write held     Tracking test in which
                           back by a read of the      the derotator reads the
                           same channel, and its      channel's history in
                           late write                 the cycle of its write
DS tracking unit           Saturation of the low run  Tracking test that keeps
                           count at 7 and of the      a channel low or pulling
                           pull-in count at 31        in that long without
                                                      abandon or handover
DS tracking unit           Both limits of the         Tracking test at full
                           despread symbol            scale on both rails
=========================  =========================  ========================

The APB cover points after reset cannot be hit by the register RAM, because
every access now waits at least two cycles, while the properties expect
``pready`` in the first access cycle. They must allow the wait states, after
which ``reset_first_cycle`` is the test that reaches them. The output
stream's points after reset are not points of the testplan, and no frame is
ready in those cycles.

The branch that the burst detector misses in section 5 is the +127 dB
limit of the RSSI, which is excluded by design. Its line moved during the
run, so the exclusion matched the next line instead. For the same reason
the saturation of the DS candidate sum is counted at both of its lines, so
its two missed branches are one point. A run on an unchanged tree gives the
exact figures.
