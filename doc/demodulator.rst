.. ===========================================================================
.. demodulator.rst : demodulation algorithm of Mintaka-RX
.. ===========================================================================

================================
Mintaka-RX demodulation algorithm
================================

1 Signal path
=============

Each channel is demodulated by the steps below, in this order. The rate of
each step is given in samples per symbol (sps) or per input beat. D is the
decimation, 1, 2 or 4 for 9.6, 4.8 and 2.4 kbaud, so the input of every
channel is 4D samples per symbol at 38.4 kS/s.

===  ===================  =========  =========================================
No.  Step                 Rate       Function
===  ===================  =========  =========================================
1    Clip detection       beat       Flags a component at -2048 or 2047
2    Impulse blanking     beat       Zeroes samples far above the power
                                     average, and their neighbours
3    AGC                  beat       Scales the channel to a fixed level
4    Derotator            beat       Removes the carrier offset
5    CIC decimator        beat       Second order, by D, to 4 sps
6    Filters              4 sps      RRC matched filter, two band-edge pairs
7    FLL                  4 sps      Power difference of a band-edge pair
8    Timing recovery      4 sps      Cross product of the narrow pair
9    Farrow interpolator  4 sps      Cubic, one symbol per symbol strobe
10   Decision PLL         symbol     Second-order decision-directed loop
11   Frame synchronizer   symbol     Dotting run, sync word, length, CRC
===  ===================  =========  =========================================

2 Levels and units
==================

The carrier frequency word is a signed number in units of 38400 / 65536 Hz
at the derotator's beat rate, so a word f rotates the phase by f / 65536
cycles per beat. The same units are used for the header's FREQ.

The AGC scales the channel so that the rms of each component at its output
is ``AGC_TARGET``. The CIC normalises its gain of D^2, so the filters see the
same level at every rate.

3 AGC, blanking and squelch
===========================

The power estimate P is an exponential average of I^2 + Q^2 of the
unblanked input. A beat whose instantaneous power exceeds ``BLANK_FACTOR``
times P is replaced by zero, and so are the next ``BLANK_HOLD`` beats; none
of them enters P. In acquisition mode P uses the fast coefficient
``AGC_FAST`` while the input power is above P and the slow one
``AGC_SLOW`` otherwise. In tracking mode P, and so the gain, is frozen. A
REACQ or a clear releases it. The gain is 2^(-k) times a mantissa from a
table, chosen from the leading-zero count of P, with no divider.

RSSI is 10 log10(P / (2 x 2047^2)) rounded to whole dB. The squelch opens
when RSSI reaches -SQ_LEVEL and closes when it falls 3 dB below that.

4 Derotator and FLL
===================

The derotator multiplies each beat by exp(-j 2 pi phase / 65536), then
advances the phase by the frequency word. At the first beat of every 4-sps
sample n it adds the FLL correction computed from the error of 4-sps sample
n - 3 (architecture, section 7). The FLL error of a 4-sps sample is
4 Im(A conj(B)) of a band-edge pair, scaled by ``FLL_SCALE``. The pair is
the wide one in acquisition and the narrow one in tracking, except at 9.6
kbaud, where the narrow pair is used in both modes because the wide pair
would reach into the adjacent channel. The correction is the error times
``FLL_GAIN_ACQ`` or ``FLL_GAIN_TRACK``. The frequency word is limited to
``FREQ_LIMIT``. A REACQ or a clear sets it to zero.

5 Filters
=========

All filters have 33 taps at 4 sps, indexed n = -16 to 16, with t = n / 4 in
symbols. The matched filter is the root-raised-cosine pulse with a roll-off
of 0.25. A band-edge pair is defined by a centre f0 and a width W, both in
units of the symbol rate. Its lobe is

    L(t) = cos(pi W t) / (1 - 4 W^2 t^2)

(the limit at 4 W^2 t^2 = 1 is pi / 4), and its even and odd parts are

    a(n) = L(t) cos(2 pi f0 t),   b(n) = L(t) sin(2 pi f0 t).

With A = x * a and B = x * b, the upper filter is A + jB and the lower one
A - jB. The two pairs are listed below.

========  =====  =====  ==========================================
Pair      f0     W      Use
========  =====  =====  ==========================================
Narrow    0.5    0.5    FLL in tracking, every rate; timing
Wide      1.0    1.5    FLL in acquisition at 4.8 and 2.4 kbaud
========  =====  =====  ==========================================

6 Timing recovery and interpolation
===================================

With U = A + jB and L = A - jB from the narrow pair, U conj(L) equals
|A|^2 - |B|^2 + 2j Re(A conj(B)). It holds a line at the symbol rate whose
phase is the symbol timing. The timing error is the imaginary part of
U conj(L) exp(-j theta), where theta is the phase of the timing NCO, which
advances by a quarter cycle per 4-sps sample plus the loop correction. A
proportional-integral loop with gains ``TIM_KP`` and ``TIM_KI`` drives the
NCO. A symbol strobe is issued when the NCO passes the symbol centre, and the
fraction of the 4-sps sample at which it passes is the Farrow interpolator's
mu. The interpolator is a cubic Lagrange Farrow structure on four
consecutive matched-filter outputs. At most one strobe is issued per 4-sps
sample.

7 Decision PLL
==============

Each symbol y from the interpolator is rotated by exp(-j phi). The hard
decision is d = sign(Re y). The phase error is d Im y scaled by
``PLL_SCALE``. The loop updates phi by ``PLL_KP`` times the error plus the
integrator, and the integrator by ``PLL_KI`` times the error. A REACQ or a
clear sets phi and the integrator to zero.

The lock metric is an exponential average, coefficient ``LOCK_ALPHA``, of
(|Re y| - |Im y|) / A, where A is the average of |Re y|. Lock is declared
when the metric exceeds ``LOCK_ON`` and lost below ``LOCK_OFF``.

The EVM is the average of (|Re y| - A)^2 + (Im y)^2. The SNR estimate is
10 log10(A^2 / EVM), taken from leading-zero counts and a small table, with
no divider.

A cycle slip is declared in tracking mode when the PLL phase, less the phase
that its integrator predicts, moves by more than a quarter cycle within
``SLIP_WINDOW`` symbols. The synchronizer then aborts the frame and
reacquires.

The residual frequency is the derotator's frequency word plus the PLL
integrator converted to the same units.

8 Frame synchronizer
====================

The synchronizer starts a frame only while the squelch is open and the PLL
reports lock. It requires at least DOT_RUN consecutive alternating decisions,
and then a 16-bit window of decisions within SYNC_ERR bit errors of the sync
word 0x2DD4 or of its complement, ending no later than 24 symbols after the
run. A complement match inverts every later decision of the frame. The
window must not also be within SYNC_ERR errors of a dotting pattern.

False starts on noise follow from these rules. On noise the decisions are
independent and equiprobable. A run of at least R alternations ending at a
given symbol has probability 2^-(R-1), and a window within E errors of either
word has probability 2 (1 + 16 + ... + C(16, E)) / 2^16. Both must be met
within 24 symbols. With the reset values R = 8 and E = 1 the rate per symbol
is at most 24 x 2^-7 x 34 / 65536 = 9.7e-5 when squelch and lock pass, which
is 9.7 per 100,000 symbols. The squelch and lock gates are therefore
required to meet the limit of one false start per 100,000 noise symbols,
and the rate with the gates is measured by the false-start test.

The search timeout restarts acquisition when no sync word follows within
128 symbols of the burst start. The frame timeout aborts a frame in which
lock or squelch has been lost for 16 consecutive symbols.

9 Parameters
============

The parameters are listed below, with the value used by both the reference
model and the RTL.

==================  ===============  =========================================
Parameter           Value            Meaning
==================  ===============  =========================================
``AGC_TARGET``      256              rms per component after the AGC, LSB
``AGC_FAST``        1/8              Power average coefficient, attack
``AGC_SLOW``        1/256            Power average coefficient, decay
``BLANK_FACTOR``    16               Impulse threshold over P
``BLANK_HOLD``      2                Neighbours blanked after an impulse
``FLL_SCALE``       see RTL          Error scaling
``FLL_GAIN_ACQ``    tbd by model     Acquisition gain
``FLL_GAIN_TRACK``  tbd by model     Tracking gain
``FREQ_LIMIT``      6144             Frequency word limit (3.6 kHz)
``TIM_KP``          tbd by model     Timing loop proportional gain
``TIM_KI``          tbd by model     Timing loop integral gain
``PLL_KP``          tbd by model     PLL proportional gain
``PLL_KI``          tbd by model     PLL integral gain
``LOCK_ALPHA``      1/16             Lock metric average
``LOCK_ON``         0.5              Lock threshold
``LOCK_OFF``        0.25             Unlock threshold
``SLIP_WINDOW``     8                Symbols
==================  ===============  =========================================
