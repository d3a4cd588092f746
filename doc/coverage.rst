.. ===========================================================================
.. coverage.rst : line and branch coverage of the Mintaka-RX RTL
.. ===========================================================================

===========================
Mintaka-RX RTL coverage
===========================

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator 5.052, because
the simulator counts neither. ``make coverage`` runs
``dv/coverage/run_coverage.py``, which builds every testbench it needs once
per top module and parameter set, runs the chosen tests into one coverage
data file each, merges the files with ``verilator_coverage`` and computes the
figures from the merged file. Build, run data and annotated sources are
written under ``build/coverage/``.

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
``coverage_waivers.vlt``       Lint waivers of section 3
``-j 2`` (``-j 4`` at top)     Build jobs, with builds run side by side on
                               half the cores that ``nproc`` reports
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
* Continuous assignments carry no line point in Verilator, so
  ``mtk_crc16.v`` and ``mtk_rx_top.v``, which hold only plain assignments
  and instances, have no figure. Toggle coverage is not measured.

A test that fails, or does not write its data, fails the run unless it is
in the known-issues list, and a failed test adds no coverage. The script
exits with 1 when a build, a run or the figures fail, and with 0 otherwise.
Its last lines state whether the 90 % target of lines and branches is MET or
MISSED, and give both totals. A miss does not change the exit code.

2 Test set
==========

Every unit test list runs in full, because each unit testbench reaches the
corners of its own unit. Of the top-level list, every directed test runs, and
nine stimulus tests are chosen to reach the frame, error and reset paths of
the whole design in the run-time budget of 15 minutes on eight cores.

The tests run are listed below.

=========================  =====  ======  ====================================
Test list                  Tests  Builds  Selection
=========================  =====  ======  ====================================
Top level, directed        14     3       All, at 128, 32 and 8 channels
Top level, stimulus        9      1       ``smoke``, ``smoke_backpressure``,
                                          ``crc_error``, ``bad_length``,
                                          ``clear_midframe``, ``rate_change``,
                                          ``inverted``,
                                          ``reset_midtraffic_bp``,
                                          ``impulse_preamble``
Units                      128    37      All
=========================  =====  ======  ====================================

The other top-level stimulus tests are left out. The error-rate,
acquisition, isolation and noise-only tests exercise the same logic as the
chosen ones with longer inputs, and a single noise-only run takes more than
nine minutes under Verilator. The isolation comparisons are not simulations.
The cover properties of the checkers are counted and reported for
information. The frame covergroup is not, because under Verilator its bins
disagree with the frames delivered (no 9.6 kbaud frame is counted in runs
made mostly of them), so the test plan's cover points are taken from the
simulator.

3 Testbench changes for Verilator
=================================

The testbenches needed the changes below to build and run under Verilator.
Each keeps the check as it was.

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
============================  ================================================

The waivers of ``dv/coverage/coverage_waivers.vlt`` are listed below. They
waive lint warnings only, which Verilator would otherwise treat as fatal.

=========================  ==========================  =======================
Warning                    Files                       Reason
=========================  ==========================  =======================
WIDTHEXPAND, WIDTHTRUNC,   Testbenches and checkers    Implicit widths and
REALCVT, IMPLICITSTATIC                                conversions that the
                                                       simulator accepts
TICKCOUNT                  Checkers                    Long ``$past`` delays
                                                       cost run time only
MULTIDRIVEN                Context bank test           Requests driven from
                                                       its reset and stimulus
                                                       processes
WIDTHEXPAND                ``mtk_frame_sync.v``,       Channel number
                           channel fields only         zero-extended at 8 and
                                                       32 channels
=========================  ==========================  =======================

4 Exclusions
============

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line with the
file, a line range or a pattern of the source text, and the reason. Only
points that cannot be reached by design are excluded, and the run fails when
an exclusion matches no point. The exclusion in force is listed below.

==========================  ====================  ===========================
File                        Point                 Reason
==========================  ====================  ===========================
``mtk_pll_log_table.v``     ``default`` arm of    The case lists all 64
                            the table             values of the 6-bit
                                                  mantissa
==========================  ====================  ===========================

The ``default`` arms and zero centre taps of the coefficient table
(``mtk_filter_coeffs.v``), the ``default`` arm of the timing sine table and
the ``default`` state of the frame synchronizer are not excluded. They would
be reached only if the MAC schedule, the interpolator phase or the state
register left their legal values, which has not been shown to be impossible.

5 Results
=========

The figures below were measured with ``make coverage`` and are grouped by
unit. Both totals meet the 90 % target. The run took 621 s on eight cores
that were shared with other jobs, and it exited with 1 because of the PLL
test named in section 6.

=======================  ============  =======  ==========  ==========
Unit                     Lines         Lines %  Branches    Branches %
=======================  ============  =======  ==========  ==========
Input scheduler          21 of 21      100.0    46 of 46    100.0
Context engine           49 of 49      100.0    78 of 78    100.0
AGC and burst detector   85 of 85      100.0    54 of 54    100.0
Filter array             123 of 131    93.9     55 of 56    98.2
FLL and timing recovery  600 of 610    98.4     250 of 254  98.4
Decision-feedback PLL    110 of 110    100.0    95 of 104   91.3
Frame synchronizer       43 of 45      95.6     74 of 74    100.0
Output and registers     125 of 125    100.0    148 of 148  100.0
Top level                none          none     none        none
Total                    1156 of 1176  98.3     800 of 814  98.3
=======================  ============  =======  ==========  ==========

The cover properties of the checkers were hit at 15 of 18 points. The three
missed are the APB access and the AXI4-Stream transfer in the first cycle
after reset, and the AXI4-Stream beat offered during reset.

6 Uncovered areas
=================

The points not reached are listed below with the test that would reach
them. ``build/coverage/uncovered.txt`` lists their lines after each run, and
``build/coverage/annotate/`` holds the annotated sources.

========================  ==========================  ========================
Unit                      Not reached                 Test worth adding
========================  ==========================  ========================
Decision-feedback PLL     Saturation of the rotated   PLL unit test with
                          symbol, the integrator,     full-scale input and a
                          the EVM deviation and the   large frequency step,
                          power square, and the SNR   and one with noise-free
                          output for zero EVM and     input
                          above 255
FLL and timing recovery   Both limits of the timing   Timing unit test with
                          error and the integrator,   full-scale input and a
                          the power-sample clamp,     clock offset beyond the
                          the Farrow output limits    pull-in range
                          and the sine table's
                          ``default`` arm
Filter array              One limit of the output     Filter test with a
                          clip, and the ``default``   full-scale input of
                          arms and zero centre taps   each sign
                          of the coefficient table
Frame synchronizer        ``default`` state of the    None, unless the state
                          state machine               register is shown to
                                                      reach it
========================  ==========================  ========================

The PLL unit test ``lock_random_phase_b`` failed in the run of section 5
(channel 0, trial 37, ``m_freq`` 1441 against 1253 expected), so its
coverage was not counted. The cause was the design, not a difference between
the simulators. The loop gain then followed the input level, and at the
test's amplitudes of up to 4,096 LSB the frequency integrator read about 57
header units rms at 9.6 kbaud, so about one seed in ten ended a trial beyond
the 180-unit bound in either simulator. The phase error is now scaled by the
magnitude average (Mintaka-RX demodulation algorithm, section 7.1), the
integrator reads about 17 units rms, and the test passes in both
simulators.
