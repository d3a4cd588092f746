.. ===========================================================================
.. demodulator.rst : demodulation algorithm of Mintaka-RX
.. ===========================================================================

=================================
Mintaka-RX demodulation algorithm
=================================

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

3.1 Power estimate
------------------

The power estimate P is an exponential average of the instantaneous power
x = I^2 + Q^2 of the unblanked input. P is held as an unsigned 32-bit word
with 8 fraction bits, and every coefficient is a power of two, so each update
is a shift and an add with the shifted difference truncated. In acquisition
mode a beat updates P as listed below, in order of precedence.

=============================  ===============================================
Condition                      Update
=============================  ===============================================
x > P                          P + (x - P) x ``AGC_FAST``
16 x < P on the 8th beat in    P = mean of x over those 8 beats
a row (``AGC_DROP_RUN``)
Otherwise                      P - (P - x) x ``AGC_SLOW``
=============================  ===============================================

A beat with 16 x < P is a low beat. Low beats in a row are counted and their
powers summed, and any other unblanked beat restarts the count. The reload
after ``AGC_DROP_RUN`` low beats lets the estimate follow a drop of 40 dB
within 8 symbols, where the slow decay alone would take about 2400 beats.

In tracking mode (tag TRACK) P is frozen and the low-beat count is held at
zero. A REACQ or a clear releases it. A clear also restarts the channel with
P at zero, the squelch closed and no blanking in progress.

Because the attack is 32 times faster than the decay, P settles above the
mean power of a signal whose envelope fluctuates. P settles at the power of a
constant-envelope input, reads about 2.8 dB above the mean of an RRC-shaped
BPSK signal and about 4.6 dB above the mean of Gaussian noise. The output
level and the RSSI of such signals are offset by the same amount.

3.2 Impulse blanking
--------------------

A beat is an impulse when x exceeds ``BLANK_FACTOR`` times the larger of P
and ``BLANK_FLOOR``. The impulse and the next ``BLANK_HOLD`` beats leave the
AGC as zero and do not enter P or the low-beat count. The first beat after a
blanking hold is never taken for an impulse, so that a step up in level that
outlasts the hold enters P and the estimate can attack. Without that rule a
burst starting more than 12 dB above the previous level would be blanked for
as long as it lasts. The floor keeps an empty channel (P = 0) from blanking
its first beats of noise. Blanking also acts in tracking mode.

3.3 Gain
--------

The gain applied to a beat is computed from P before the beat's own update.
Let e be the position of the leading one of P and E = e - 8 the exponent of
its integer part. When P is below 1, E is taken as 0 and the mantissa bits
as 0. The 3 bits below the leading one and the lowest bit of E select one of
16 mantissas

    M = round(4 x ``AGC_TARGET`` x sqrt(2) / sqrt(m)),

where m is the centre of the mantissa bin, in [1, 2) for even E and in
[2, 4) for odd E. The output is

    y = round(x M 2^-(floor(E / 2) + 2))

for I and Q, saturated to -2047 to 2047 (12 bits). A constant-envelope input
therefore leaves with an rms per component within 3.1% of ``AGC_TARGET``.
The largest gain, at P below 1, is 351. The mantissas are listed below.

==========  =====  =====  =====  =====  =====  =====  =====  =====
E           Bin 0  Bin 1  Bin 2  Bin 3  Bin 4  Bin 5  Bin 6  Bin 7
==========  =====  =====  =====  =====  =====  =====  =====  =====
Even        1405   1329   1264   1208   1159   1115   1076   1040
Odd         993    940    894    854    819    788    761    736
==========  =====  =====  =====  =====  =====  =====  =====  =====

Clipping is detected on the input. A beat with a component at -2048 or 2047
sets CLIP in its side band, whether or not it is blanked.

3.4 RSSI and squelch
--------------------

RSSI is 10 log10(P / (2 x 2047^2)) in dBFS, computed from P before the
beat's update. It is formed in units of 1/256 dB as

    RSSI = round((771 e + T(k) - 23889) / 256),

where k is the 4 bits below the leading one of P and
T(k) = round(2560 log10(1 + (k + 0.5) / 16)). The error before rounding is
within 0.3 dB. P = 0 reads -128.

The squelch of a channel opens when RSSI is -SQ_LEVEL or higher and closes
when RSSI is -SQ_LEVEL - 3 or lower. In between it keeps its state. RSSI,
the squelch state and CLIP are handed on in the side band, with FREQ = 0.

3.5 Word lengths
----------------

The word lengths of the AGC are listed below.

=========================  =====  ============================================
Quantity                   Bits   Format
=========================  =====  ============================================
Input I, Q                 12     Two's complement
Instantaneous power x      24     Unsigned integer
Power estimate P           32     Unsigned, 8 fraction bits
Low-beat sum               23     Unsigned integer
Gain mantissa M            12     Unsigned, 2 fraction bits
Product x M                24     Two's complement
Output I, Q                12     Two's complement, -2047 to 2047
RSSI                       8      Two's complement, dB
Row of the agc bank        62     P, low-beat sum and count, hold count,
                                  guard, squelch
=========================  =====  ============================================

4 Derotator, FLL correction and decimator
=========================================

4.1 Derotator
-------------

The carrier NCO of a channel has a 20-bit phase, in units of 2^-20 cycle,
and an 18-bit signed frequency word with 4 fraction bits below the units of
section 2 (1/16 of 38400 / 65536 Hz). For each beat, in this order, the
derotator

1. adds the FLL correction when the beat is the first of its 4-sps sample
   (section 4.2) and limits its magnitude to ``FREQ_LIMIT`` header units,
2. multiplies the beat by exp(-j 2 pi phase / 2^20),
3. advances the phase by the new word, modulo one cycle.

The top 10 bits of the phase select the sine and cosine from a quarter-wave
table of 256 entries, T(k) = round(2047 sin(2 pi (k + 0.5) / 1024)), which is
sampled at the centres of the phase bins, so the phase error is at most half
a bin (1/2048 cycle). The complex product is formed on two 12 x 12-bit
multipliers, rounded by 2^-11 and saturated to -2047 to 2047. Its gain is
2047 / 2048.

A REACQ or a clear sets the word and the phase to zero before the beat is
rotated. The FREQ field of the side band is the word after the beat's
correction, shifted right arithmetically by 4 bits. The row of the nco bank
holds the phase, the word and the count of samples still to skip (40 bits).

4.2 FLL correction
------------------

The FLL error of a 4-sps sample is 4 Im(A conj(B)) of a band-edge pair,
scaled by ``FLL_SCALE``. The pair is the wide one in acquisition and the
narrow one in tracking, except at 9.6 kbaud, where the narrow pair is used in
both modes because the wide pair would reach into the adjacent channel. The
correction is the error times ``FLL_GAIN_ACQ`` or ``FLL_GAIN_TRACK``. While
the carrier estimate of section 4.4 is formed the correction is zero, and
the estimate takes the place of the correction of the sample that brings it.

At the first beat (DPHASE 0) of 4-sps sample n the derotator adds the
correction of sample n - 3 (architecture, section 7). The history row holds
the correction of its newest sample in ERR0 and those of the two samples
before it in ERR1 and ERR2, so the entry of n - 3 is ERRa with
a = SIDX(row) - (n - 3). The correction reads as zero when any of the
conditions below holds.

* The GEN of the row differs from the GEN of the tag.
* n is below 3.
* The sample is one of the three after a REACQ or a clear.
* a is outside 0 to 2, which a checker reports as an error when none of the
  conditions above holds.

The fields of the 74-bit history row are listed below. The entries are 18
bits wide, signed, in 1/16 of a frequency-word LSB, so that an entry can
carry the carrier estimate. An FLL correction uses only 12 of them.

=======  =======  ===============================================
Field    Bits     Content
=======  =======  ===============================================
ERR0     17:0     Correction of the newest sample
ERR1     35:18    Correction of the sample before it
ERR2     53:36    Correction of the sample before that
SIDX     69:54    SIDX of the newest sample
GEN      73:70    GEN of the tag that wrote the row
=======  =======  ===============================================

4.3 CIC decimator
-----------------

The decimator is a second-order CIC with a differential delay of one,
decimating by D. Its integrators run on every beat and its combs on the last
beat of each 4-sps sample (DSTROBE), so a 4-sps output is

    v = sum over k of w(k) x(b - k),   w(k) = min(k + 1, 2D - 1 - k),

over the newest 2D - 1 beats of the channel, where b is the strobe beat. A
clear zeroes the integrators and combs before its own beat enters, so the
beats before it read as zero. The gain is trimmed by 1 / (4 D^2), a right
shift of 2, 4 or 6 bits, so the output is

    y = (v + 2^(s - 1)) >> s,   s = 2 + 2 log2(D),

saturated to -511 to 511 (10 bits). An in-band signal at ``AGC_TARGET``
leaves with about 64 rms per component at every rate. The integrators and
combs are 16 bits wide and wrap, which is exact because the magnitude of v
is at most 2047 D^2. CLIP of the output is the OR of CLIP over the beats of
the sample. The row of the decim bank holds the two integrators and the two
comb delays of I and Q and the CLIP of the beats so far (129 bits).

4.4 Feed-forward carrier estimate
---------------------------------

The FLL of section 4.2 cannot remove offsets of up to 2.4 kHz within the
preamble (section 10.1). The carrier offset of a burst is therefore
estimated once, feed-forward, from the start of its preamble and loaded into
the derotator's frequency word, and the FLL then tracks the residual. The
estimator works on the decimator output x(n), the 4-sps input of the
filters of section 5. It does not use the matched-filter output, because
the matched filter passes the two tones of the alternating preamble, at
f + Rs / 2 and f - Rs / 2, with unequal gains once the offset f exceeds a
few percent of the symbol rate Rs, and the squared output is then pulled
towards the stronger tone. In floating point, an offset of 0.02 Rs reads
0.09 Rs away on the matched-filter output, and offsets beyond 0.1 Rs read
about 0.5 Rs away.

Three sums are formed over a window of W = 64 samples (16 symbols):

    S1 = sum of y(n) conj(y(n - 1)),   y(n) = x(n)^2,
    S4 = sum of x(n) conj(x(n - 4)),
    S8 = sum of x(n) conj(x(n - 8)).

Squaring removes the BPSK data, so arg S1 = pi f / Rs on any part of the
burst, unambiguous for abs(f) < Rs but noisy. On the alternating preamble,
x(n) conj(x(n - 4)) is a non-negative multiple of -exp(j 2 pi f / Rs) and
x(n) conj(x(n - 8)) one of exp(j 4 pi f / Rs), whatever the timing and
whatever the gains of the two tones. S4 thus gives f modulo Rs and S8 gives
f modulo Rs / 2, each with less noise than the sum before it. Each finer
angle takes its whole turns from the coarser offset:

    f1 = Rs arg(S1) / pi,
    g4 = Rs arg(-S4) / (2 pi),   f4 = g4 + Rs round((f1 - g4) / Rs),
    g8 = Rs arg(S8) / (4 pi),    f  = g8 + (Rs / 2) round(2 (f4 - g8) / Rs),

with f4 and f folded into -Rs to Rs. On random data S4 and S8 have zero
mean, so a window that reaches past the preamble is noisier but not biased.

4.4.1 Window
~~~~~~~~~~~~

A clear, a REACQ or a rising SQ arms the channel: the sample that carries
it starts from an empty row. SQ rises on a sample with SQ set in its side
band when the previous sample of the channel had SQ clear. The first 4-sps
sample after arming with SQ set is position 0 of the window. Positions 0 to
7 (two symbols, for the AGC to settle) only fill the history, and positions
8 to 71 enter the sums. The angles are computed on the next three samples of
the channel, and the window is judged with the third of them, at position
74. The squelch is looked at again only for a rising SQ, which restarts the
window. A sample with TRACK set in its tag ends the estimate without a
result.

A window is coherent when

    abs(S4) >= (7 / 16) P,   P = sum of abs(x(n))^2,

over the same 64 samples as S4. The sums are also checked every 16 samples,
at positions 24, 40 and 56, where the sums over the positions before must
pass abs(S4) >= (5 / 16) P. When they fail, the window starts again with the
checked sample as position 8, so that a window opened on noise moves on to
the burst within 16 samples of its start. The estimate of a coherent window leaves with
its sample at position 74. The channel then stays busy for 24 more samples
(SETTLE), while the filters of section 5 still hold samples from before the
correction, and gives no other estimate until it is armed again. A window that is not coherent gives no estimate,
and the next sample of the channel starts a new window at position 8, with
empty sums and the history as it stands, so windows follow each other until
one is coherent or TRACK is seen. The states of a channel
are listed below.

=======  ================================================  ==========
State    Meaning                                           Busy
=======  ================================================  ==========
WAIT     Armed, squelch not yet open                       1
OPEN     Window positions 0 to 71                          1
SOLVE    Positions 72 and 73, angles and coherence         1
FINISH   Position 74, the estimate leaves when coherent    0 when
                                                           coherent,
                                                           else 1
SETTLE   24 samples after the estimate                     1
IDLE     Estimate given and settled, or TRACK seen         0
=======  ================================================  ==========

On the alternating preamble abs(S4) / P is about S / (S + N) for a
signal-to-noise ratio S / N per 4-sps sample, and on noise alone it is about
1/8 on average. The threshold was chosen from a floating-point computation of
this section, with abs(S4) taken as in section 4.4.2. Its results are listed
below, for windows that lie within the preamble and, for noise, for 2 million
windows of white Gaussian noise.

=========================  ================  ===================
Input                      1st percentile    Windows coherent
=========================  ================  ===================
Preamble at 10 dB Eb/N0    0.645             100 %
Preamble at 7 dB Eb/N0     0.426             98 to 99 %
Preamble at 4 dB Eb/N0     0.20              43 to 46 %
Noise only                 n/a               1.7 in 10^5
=========================  ================  ===================

A window that straddles the start of the burst is coherent when most of it
lies on the preamble, and its estimate is then within 0.09 Rs in 99 % of
bursts at 10 dB, a residual that the FLL removes. When the squelch is open on noise before a burst, the
windows on the noise fail the test and the first coherent window falls on
the preamble.

4.4.2 Arithmetic
~~~~~~~~~~~~~~~~

The square is scaled as y = (floor((xi^2 - xq^2 + 8) / 16),
floor((2 xi xq + 8) / 16)), which never exceeds 16 bits. Products and sums
are exact. Each sum is then normalised: both components are shifted left
until the highest bit that differs from the sign, in either of them, lies
just below the sign, and the top 16 bits are kept. A vectoring CORDIC turns
the vector by a quarter turn into the right half-plane and runs iterations
i = 0 to 15 with arithmetic right shifts and the arctangents
round(2^19 atan(2^-i) / pi). Its angle a is 20 bits in units of
pi 2^-19 and wraps at +-pi. The iterations run one per clock, 0 to 4 on the
first sample after the window, 5 to 12 on the second and 13 to 15 on the
third. In between, the three CORDIC states are held in the sum fields of the
row. The row lives in the unit's own bank (freq), and four 16 x 16-bit
multipliers are shared over the slot, 16 products in four issue cycles.

The power P is the exact sum of xi^2 + xq^2. For the coherence test the
magnitude of S4 is taken as max(abs Re, abs Im) + floor(min(abs Re, abs Im)
/ 2), which reads up to 11.8 % high, and the window is coherent when 16 times
that magnitude is at least 7 P. The test is made on the first sample after
the window, and its result is kept in the row until the third.

The angles a1, a4 and a8 of S1, S4 and S8 are combined in units of
2^-20 Rs, 22 bits wide:

    u1 = 2 a1,
    u4 = a4 - 2^19, taken modulo 2^20 as a signed value,
    u8 = floor(a8 / 2),
    v4 = fold(u4 + c20(u1 - u4 + 2^19)),
    u  = fold(u8 + c19(v4 - u8 + 2^18)),

where ck() clears the k lowest bits and fold() keeps the 21 lowest bits as
a signed value. A unit of u is 1 / (4 D) of 1/16 of a frequency-word LSB,
so the estimate is

    E = floor((u + 2^(s - 1)) / 2^s),   s = 2 + log2(D),

signed, 21 bits, in the units of the FLL correction. The word lengths are
listed below.

=========================  =====  ============================================
Quantity                   Bits   Format
=========================  =====  ============================================
Input x, I and Q           10     Decimator output
Square y                   16     Two's complement, x^2 / 16 rounded
Term of S1                 33     Exact
S1                         39     Exact over 64 terms at full scale
Terms of S4 and S8         21     Exact
S4 and S8                  27     Exact over 64 terms at full scale
Power P                    26     Exact over 64 terms at full scale
CORDIC x and y             18     Normalised to 16 bits, CORDIC gain 1.65
CORDIC angle               20     pi 2^-19 units, wraps
Offset u                   22     2^-20 Rs units, folded to 21 bits
Estimate E                 21     1/16 frequency-word LSB
Row of the freq bank       416    State, count, 8 samples of history,
                                  y(n - 1), three sums, P, the SQ of the
                                  previous sample, the coherence result
=========================  =====  ============================================

4.4.3 Accuracy and range
~~~~~~~~~~~~~~~~~~~~~~~~

The error of the estimate at 10 dB Eb/N0 is listed below in units of the
symbol rate, from a floating-point computation of this section with NumPy.
The bursts have the alternating preamble, carrier offsets uniform over
+-2.4 kHz, clock offsets uniform over +-100 ppm, a random timing and a
signal of 64 rms per component with white noise in the 4-sps band. The rms,
percentile and maximum are over 3000 bursts per rate, with the error taken
modulo 2 Rs. The last column is from 1000 other bursts per rate, where a
reading at the opposite edge of the range counts as an error. The unit
tests measure at most 0.0002 Rs without noise, at the AGC level and 20 dB
below it, up to +-0.95 Rs.

==========  ======  ================  ======  ====================
Rate        rms     99th percentile   Max     Within 0.01 Rs (%)
==========  ======  ================  ======  ====================
9.6 kbaud   0.0037  0.0101            0.0129  99.3
4.8 kbaud   0.0036  0.0091            0.0133  99.4
2.4 kbaud   0.0037  0.0097            0.0143  99.2
==========  ======  ================  ======  ====================

The estimate must be within 0.002 Rs without noise and within 0.012 Rs in at
least 99 % of bursts at 10 dB Eb/N0.

The range is abs(f) < Rs. At 2.4 kbaud the +-2.4 kHz extreme of the
requirements lies at the edge of that range, and an offset within about
0.01 Rs (25 Hz) of it can be read at the opposite edge, 4.8 kHz away. Of
1000 bursts uniform over +-2.4 kHz at 10 dB, 2 were read so. The estimate
also exceeds the 18-bit frequency word at 9.6 kbaud beyond +-4.8 kHz,
where the derotator limits it.

4.4.4 Use by the FLL and the derotator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit ``mtk_freq_est`` sits beside the filter array and takes the same
decimator output, one 4-sps sample of a channel per slot. It answers 18
clocks after ``s_valid`` on every sample, the latency of the filter array,
so its outputs reach the FLL and timing unit with the filter outputs of the
same tag. Its ports are listed below.

================  ======  =================================================
Port              Width   Meaning
================  ======  =================================================
``s_valid``       1       Sample strobe, once per 4-sps sample
``s_tag``         69      Slot tag (CH, RATE, CLR, REACQ, TRACK used)
``s_side``        26      Side band (SQ used)
``s_line_i``      10      Decimator output, I
``s_line_q``      10      Decimator output, Q
``m_valid``       1       Result of the sample, 18 clocks after ``s_valid``
``m_est_valid``   1       The estimate leaves with this sample
``m_est_freq``    21      Estimate E, zero without ``m_est_valid``
``m_est_busy``    1       States WAIT to SOLVE, FINISH without an estimate,
                          and SETTLE
``m_est_settle``  1       State SETTLE
================  ======  =================================================

The FLL and timing unit writes a correction of zero for every sample with
``m_est_busy``, so the frequency word keeps its value while the window is
open and while the estimate settles. For the sample n with ``m_est_valid``
it writes E, saturated to 18 bits, in place of the FLL correction, so the
derotator adds it at the first beat of sample n + 3 through the history like
any correction (section 4.2) and limits the word to ``FREQ_LIMIT``. The FLL
resumes after SETTLE, once the filters hold only corrected samples. The
symbols of the samples with ``m_est_settle`` leave the FLL and timing unit
as zero (section 6.4), because the filters then mix samples from before and
after the correction.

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
Narrow    0.625  0.5    FLL at 9.6 kbaud and in tracking, timing
Wide      1.0    1.5    FLL in acquisition at 4.8 and 2.4 kbaud
========  =====  =====  ==========================================

The narrow lobes are centred on the band edges at +-(1 + 0.25) / 2 and
span 0.375 to 0.875 and -0.875 to -0.375, so their inner halves cover the
roll-off band. The two tones of the alternating preamble at +-0.5 fall on
the inner slopes of the lobes, where a carrier offset raises the power in
one lobe and lowers it in the other.

The matched filter uses the root-raised-cosine pulse for a symbol period of
1, whose centre value is 0.75 + 1 / pi (at t = 1 and t = -1 the usual limit
is taken). Each output of a channel is the convolution

    y(k) = sum over n of h(n) x(k - 16 - n)

of its 4-sps input x with the coefficients h(n) of the filter, so an output
lags the newest input by 16 samples (4 symbols). At a sample whose tag
clears the channel, the 32 previous inputs read as zero.

Every coefficient is h(n) times 1024, rounded to the nearest integer with
halves away from zero, as 12-bit two's complement. Pre-adding the symmetric
taps and summing the products is exact. An output is the sum plus
2^(s - 1), shifted right arithmetically by s bits and saturated to 16 bits.
Both filters of a pair share one shift, so their power difference and cross
product are not biased by scaling. The word lengths and shifts are listed
below. Gain is the output over the unquantized sum of h(n) x.

=========================  =====  =====  =================================
Quantity                   Bits   Shift  Scaling
=========================  =====  =====  =================================
Input x, I and Q           10     n/a    Integer, about 64 rms at the AGC
                                         level
Pre-added tap pair         11     n/a    x(k - j) + x(k - 32 + j), or the
                                         difference for b
Coefficient                12     n/a    h(n) x 2^10
Product                    23     n/a
Sum                        24     n/a    At most 4.6e6 in magnitude
Matched filter output      16     7      Gain 8
Narrow pair outputs A, B   16     8      Gain 4
Wide pair outputs A, B     16     6      Gain 16
=========================  =====  =====  =================================

A noise-free RRC-shaped BPSK signal at the AGC level (64 rms per component
at the filter input) gives a matched-filter symbol peak of about 2900,
between 2^11 and 2^12. On the same signal the narrow outputs are about
390 rms and the wide ones about 470 rms per component. A full-scale input
cannot overflow. The largest possible output magnitudes are 25992 for the
matched filter, 17788 for the narrow pair and 20032 for the wide pair, so
the saturation never acts on a 10-bit input.

6 Timing recovery and interpolation
===================================

The FLL and timing unit takes one 4-sps sample of a channel at a time: the
matched-filter output x and both band-edge pairs, 16 bits each (section 5).
It forms the FLL correction of the sample, updates the timing loop and, on a
symbol strobe, interpolates one symbol. All arithmetic is on integers and is
given exactly below, so a model that follows it reproduces the RTL. Division
by 2^k with floor() is an arithmetic right shift, and sat_w() saturates to a
w-bit two's complement word.

6.1 FLL correction
------------------

With A and B of the pair selected in section 4.2, the error and the
correction (in 1/16 of a frequency-word LSB) are

    E = 4 (Aq Bi - Ai Bq),
    c = sat_12(floor((E + 2^(k - 1)) / 2^k)),   k = kS + kG + log2(D),

where 2^-kS is ``FLL_SCALE`` and 2^-kG the gain ``FLL_GAIN_ACQ`` or
``FLL_GAIN_TRACK`` (tag TRACK). The term log2(D) keeps the loop bandwidth in
symbols the same at every rate. For a noise-free signal at the level of
section 5 and small offsets, the correction removes about 1/15 of the
frequency error per 4-sps sample on the alternating preamble and 1/105 on
random data in acquisition with the narrow pair, 1/54 with the wide pair,
and 1/840 on random data in tracking. These rates scale with the square of
the signal level at the filters, so the noise share that the AGC admits
slows the pull-in.

On the preamble the correction of the narrow pair peaks at an offset of
0.125 of the symbol rate (1.2 kHz at 9.6 kbaud), where one tone sits at the
centre of its lobe and the other has left its own. It falls to half of the
peak at 0.25 (2.4 kHz) and to zero at 0.375. The 16-sample delay of the
filters and the three samples of the history delay the loop by about 19
samples, so the pull-in on the preamble overshoots before it settles
(section 6.6).

The history row of the channel is written with ERR0 = c, ERR1 and ERR2 the
corrections of the two samples before it, and the SIDX and GEN of the tag.
For a sample with ``s_est_busy`` ERR0 is zero, and for a sample with
``s_est_valid`` it is the carrier estimate saturated to 18 bits (section
4.4.4).
The write is issued 9 clocks after ``s_valid``, or one clock later when the
derotator reads the same row in that clock. After a clear or a REACQ the
earlier corrections read as zero.

6.2 Timing error
----------------

The timing error is formed from the narrow pair, with U = A + jB and
L = A - jB, as

    X = Ai^2 + Aq^2 - Bi^2 - Bq^2,   Y = 2 (Ai Bi + Aq Bq),
    P = Ai^2 + Aq^2 + Bi^2 + Bq^2,

so that U conj(L) = X + jY, exactly in 34 bits. X and Y are normalised by an
average of P, which keeps the loop gain independent of the signal level.
The average Q is 24 bits wide, unsigned, and follows p = min(floor(P / 2^8),
2^24 - 1) with an attack of 1/4 and a decay of 1/32:

    Q' = Q + floor((p - Q) / 4)    when p > Q,
    Q' = Q - floor((Q - p) / 32)   otherwise.

The normalisation of a sample uses Q from before its own update. With m the
position of the leading one of Q (0 when Q is 0 or 1) and s = max(m - 4, 0),

    Xn = sat_16(floor(X / 2^s)),   Yn = sat_16(floor(Y / 2^s)).

The line is rotated by the NCO phase plus a quarter cycle, on a table of
2^-8 cycle steps. With phi = (floor(theta / 2^16) + 64) mod 256,
C = round(2047 cos(2 pi phi / 256)) and S = round(2047 sin(2 pi phi / 256)),

    e = sat_16(floor((Yn C - Xn S) / 2^12)),

which is Im(U conj(L) exp(-j 2 pi (theta + 1/4))) scaled. The quarter cycle
puts the NCO wrap one 4-sps sample after the symbol centre, which is where
the interpolator of section 6.4 expects it. A positive e advances the NCO.
On a noise-free signal e varies with the timing offset as a sine of one
cycle per symbol, with an amplitude of about 2500 on the alternating
preamble and 1600 on random data. On random data e also carries
self-noise, about 280 rms at the zero crossings and 1500 rms at the peaks,
which the narrow pair keeps small at the crossings because its lobes lie in
the roll-off band.

6.3 Loop and NCO
----------------

The NCO phase theta is 24 bits, unsigned, in units of 2^-24 cycle, and one
cycle is one symbol. The integrator I is 24 bits, signed, in units of 2^-32
cycle per 4-sps sample. Each sample updates them, in this order, as

    I' = sat_24(I + e 2^ki),
    T  = theta + 2^22 + e 2^kp + floor(I' / 2^8),
    theta' = T mod 2^24,   wrap' = (T >= 2^24),

with kp and ki of the acquisition or tracking mode (tag TRACK) listed below.
The sum T is never negative. The rotation keeps the magnitude of Xn + jYn,
so the magnitude of e is at most 23170. The magnitude of e 2^kp then stays
below 2^22 - 2^15, and floor(I' / 2^8) is at least -2^15.

===========  ====  ====  =================================================
Mode         kp    ki    Gains
===========  ====  ====  =================================================
Acquisition  7     2     ``TIM_KP`` 2^-17, ``TIM_KI`` 2^-30
Tracking     3     0     ``TIM_KP`` 2^-21, ``TIM_KI`` 2^-32
===========  ====  ====  =================================================

The integral gains are small against the proportional ones, so the loop is
nearly first order. Without the integrator the static error at 100 ppm
would still be below 0.005 symbol in tracking. A larger integral gain in
acquisition leaves more of the pull-in transient in the integrator, which
the weak tracking loop then releases as a slow timing drift.

6.4 Strobe and interpolation
----------------------------

The row of sample n holds theta and wrap as updated by sample n - 1. When
wrap is set, sample n issues a symbol strobe. The NCO passed its wrap
4 frac(theta) samples before sample n, and the symbol instant is one
sample before the wrap. With x0 to x3 the matched-filter outputs of samples
n - 3 to n, the symbol is interpolated between x1 and x2 at

    lag = floor(theta / 2^10),   mu = 4096 - min(lag, 4096),

in units of 2^-12 sample from x1. Taking 4 frac(theta) for the exact
frac(theta) over the step neglects the loop's share of the step, which is
small once the loop has locked. The interpolator is the cubic
Lagrange polynomial through x0 to x3 in Farrow form, for I and Q alike:

    d3 = -x0 + 3 x1 - 3 x2 + x3,
    d2 = 3 x0 - 6 x1 + 3 x2,
    d1 = -2 x0 - 3 x1 + 6 x2 - x3,
    t2 = d2 + floor(d3 mu / 2^12),
    t1 = d1 + floor(t2 mu / 2^12),
    v  = floor(mu 2731 / 2^14),
    y  = sat_16(x1 + floor((t1 v + 2^11) / 2^12)).

Here v is mu / 6, and y is x1 at mu = 0 and x2, to rounding, at
mu = 4096. The symbol leaves with the tag and side band of sample n,
16 clocks after ``s_valid``. At most one strobe is issued per 4-sps sample.
A sample whose tag has CLR or REACQ reads its row with wrap cleared and
never strobes, but it always produces an output, with its own tag and side
band and a symbol of zero, so that the units downstream see the clear or
reacquire.
A symbol strobed on a sample with ``s_est_settle`` leaves as zero, with its
tag and side band, so that the decision PLL does not follow the mix of
samples from before and after the carrier estimate of section 4.4.

6.5 Reset values and state
--------------------------

A clear starts the sample from a row of zeros: theta, wrap, I, Q, the three
matched-filter outputs and the two earlier FLL corrections. A REACQ zeroes
theta, wrap, I and the earlier corrections and keeps the matched-filter
outputs and Q. The timing bank row holds these fields, 193 bits. TRACK
selects the gains of both loops for the sample that carries it.

6.6 Measured behaviour
----------------------

The unit testbench drives 9.6 kbaud signals at the AGC level with a random
initial timing and carrier phase, either as filter outputs built from the
responses of section 5 or through the filter array itself. The FLL pull-in
cases drive derotator input beats through the derotator, decimator, filter
array and this unit, with the loop closed through the history. The results
are listed below.

=======================================  =================================
Case                                     Result
=======================================  =================================
Preamble lock, +-100 ppm, no noise       Within 24 symbols, then eye
                                         opening 0.93 to 0.99 of the mean
                                         in 200 seeds (bound 0.5)
Symbol count, 11,900 symbols, +-100 ppm  Equal to the symbols sent, within
                                         one
Filter array, Es/N0 10 dB, +-100 ppm     One symbol error in about 190,000
                                         symbols over 48 seeds and no slip
FLL correction through the filter array  Sign of the offset, mean within
                                         about 10 % of the slopes of 6.1
FLL pull-in on the preamble, +-1.2 and   Sign right by symbol 8, within
+-2.4 kHz, no noise                      25 % of the offset from symbol 32
                                         on, within 5 header units at the
                                         end, overshoot up to 37 %
FLL pull-in, Es/N0 10 dB, acquisition    Error 170 to 430 header units rms
gain                                     from symbol 32 on (bound 600)
Relock on random data after a REACQ      Within 32 symbols in 800 trials
                                         (400 seeds, two channels), one
                                         trial over 24
Relock on a new preamble after a REACQ,  Within 12 symbols in 400 trials,
timing jump random or half a symbol      for each kind of jump
=======================================  =================================

7 Decision PLL
==============

7.1 Loop
--------

The PLL runs once per symbol on the interpolator output x = I + jQ, in LSB
of the 16-bit symbol (about 2^11.5 at the AGC level). Its state per channel
is listed below. A REACQ or a clear sets every field to zero before the
symbol is processed. The row also keeps the GEN of the tag that wrote it, and
a symbol whose tag GEN differs is treated as a clear, so a clear takes effect
even when its own symbol did not reach the PLL.

===========  ===============================  ================================
State        Unit and range                   Meaning
===========  ===============================  ================================
phi          2^-24 turn, wraps                Loop phase
F            2^-24 turn per symbol,           Frequency integrator
             -2^21 to 2^21 - 1
A            LSB, 8 fraction bits             Average of abs(Re y)
M            LSB, 4 fraction bits, signed     Lock metric
LOCK         1 bit                            Lock state
V            LSB^2, 8 fraction bits           EVM average
n            0 to 255, saturating             Symbols since the last restart
r            2^-16 turn, wraps                Slip reference
===========  ===============================  ================================

Each symbol is processed in the steps below. Shifts of signed values round
towards minus infinity.

1. Rotation. The phase index is p = floor(phi x 1024). With
   c = round(2047 cos(2 pi (p + 0.5) / 1024)) and
   s = round(2047 sin(2 pi (p + 0.5) / 1024)), the rotated symbol is
   y = x (c - js) / 2048. Each component is rounded to the nearest integer,
   halves away from zero, and saturated to -32768 to 32767.
2. Decision. ``m_bit`` is 1 when Re y > 0, and d is +1 when ``m_bit`` is 1
   and -1 otherwise. ``m_soft`` is Re y / 32 rounded towards zero and
   saturated to -127 to 127.
3. Phase error. e = d Im y, in LSB.
4. Loop update. The integrator is updated first and saturated to its range,
   then the phase:

       F <- F + KI e,     phi <- phi + KP e + F.

   KP and KI are ``PLL_KP`` and ``PLL_KI``, with the acquisition values while
   the tag's TRACK is low and the tracking values while it is high.
5. Averages. With g = min(8, floor(log2(n + 1))), so that the first symbol
   after a restart loads the averages directly:

       A <- A + (abs(Re y) - A) 2^-g,
       V <- V + ((abs(Re y) - floor(A_old))^2 + (Im y)^2 - V) 2^-g,
       M <- M + ((abs(Re y) - abs(Im y)) - M) / 16  (LOCK_ALPHA),
       n <- min(n + 1, 255),

   where A_old is A before this symbol. The difference
   abs(Re y) - floor(A_old) is limited to -65535 to 65535 and the sum of the
   two squares to 2^32 - 1.
6. Lock. LOCK is set when M exceeds half of A (``LOCK_ON``) and cleared
   when M falls below a quarter of A (``LOCK_OFF``), with the updated M and
   A. In the stored units (A in 2^-8 LSB, M in 2^-4 LSB) the tests are
   16 M > floor(A / 2) and 16 M < floor(A / 4). ``m_lock`` is the new LOCK.
7. SNR. With L(x) = 128 k + T(m) for an integer x >= 1, where k is the
   position of the leading one of x and m the six bits below it (zeros
   where x has fewer), and T(m) = round(128 log2(1 + (m + 0.5) / 64)),

       SNR = round((2 L(floor(A)) - L(floor(V))) x 1541 / 2^14),

   limited to 0 to 255, is ``m_snr`` in 0.25 dB units (1541 / 2^14 is
   4 x 10 log10(2) / 128). It is 0 when floor(A) is 0 and 255 when
   floor(V) is 0. The estimate is Es/N0 = A^2 / V, because V holds the
   noise of both components.
8. Slip. See section 7.2.
9. Frequency. ``m_freq`` = side FREQ + floor(F / 2^(10 + RATE)), modulo
   2^16. One LSB of F is 2^-24 turn per symbol, which is 2^-(10 + RATE)
   header units at 9600 / 2^RATE symbols per second.

The phase and integrator used to rotate a symbol are those left by the
previous symbol of the channel. The PLL hands each symbol on exactly 16
clocks after its input, with the tag and side band unchanged.

The loop gains normalised to radians per radian at the nominal symbol
amplitude of 2896 LSB (Kp' = 2 pi 2896 KP, Ki' = 2 pi 2896 KI) are listed
below, together with their values at half that amplitude. The gain changes
in proportion to the symbol amplitude. With noise, a burst reaches the PLL
at about half the nominal amplitude (1100 to 1600 LSB at 7 to 10 dB Eb/N0
at 9.6 kbaud), because the AGC takes in the noise of the whole 38.4 kHz
band and its estimate reads above the mean (section 3.1). The gains are
chosen for that amplitude.

================  =======  =======  =======  =====  ==========  ==========
Mode              Kp'      Ki'      Damping  BnT    Kp' at      Ki' at
                                                    1448 LSB    1448 LSB
================  =======  =======  =======  =====  ==========  ==========
Acquisition       0.555    0.0694   1.05     0.17   0.278       0.0347
Tracking          0.278    0.0174   1.05     0.085  0.139       0.0087
================  =======  =======  =======  =====  ==========  ==========

The noise bandwidth BnT is that of the continuous loop with the same
gains. The tracking gains are a quarter of the acquisition ones in the
integral term and half in the proportional term, so the damping is kept.
The integrator enters tracking with the value it held at sync found, which
at 7 dB Eb/N0 can be off by 0.01 turn per symbol. The tracking loop must
pull that out without losing LOCK for 16 symbols (section 8.2), and it
would not with an integral gain 1/16 of the acquisition gain.

From a random phase with a frequency offset of up to 0.004 turn per symbol
(38 Hz at 9.6 kbaud) and Es/N0 of 10 dB, LOCK is set within 40 symbols of
the restart. The SNR estimate in tracking mode is within 1 dB of Es/N0 at
10 and 20 dB after 1200 symbols. At the end of a short frame the averages
have run over fewer symbols (g below 8), so the estimate is noisier.

7.2 Cycle slips
---------------

A slip is declared only in tracking mode. The reference r follows the phase
that the integrator predicts and leaks towards the loop phase with a time
constant of ``SLIP_WINDOW`` symbols:

    r_p = r + floor(F / 256),   o = floor(phi x 2^16) - r_p  (signed, 16 bits).

``m_slip`` is high for the symbol when abs(o) > 2^14, a quarter turn. After a
slip, and at every symbol outside tracking mode, r is set to
floor(phi x 2^16). Otherwise r <- r_p + floor(o / 32). The synchronizer
aborts the frame on a slip and reacquires.

Note that a step of exactly 180 degrees in the received phase leaves every
BPSK decision inverted but the phase error unchanged, so it cannot be seen by
the loop. A slip is recognised when the loop phase itself travels by more
than a quarter turn, faster than the integrator explains.

8 Frame synchronizer
====================

8.1 Search
----------

The synchronizer keeps, per channel, the last 19 decisions b(n), the length
c(n) of the run of alternating decisions that ends at symbol n (1 when
b(n) = b(n - 1)), and the dotting flags D(n) = (c(n) >= R) of the last 19
symbols. R is DOT_RUN, or 4 where DOT_RUN is below 4, and E is SYNC_ERR, or 3
where SYNC_ERR is above 3.

The window W(n) holds b(n - 15) to b(n), the oldest as the most significant
bit. A sync word is found at symbol n when one of the two conditions below
holds and W(n) is more than E bit errors away from both 0x5555 and 0xAAAA.

================  =======================  ===================================
Match             Window                   Run before the window
================  =======================  ===================================
Normal            At most E errors from    D(n - q) and b(n - q) = q mod 2,
                  0x2DD4                   for q = 16, 17 or 18
Inverted          At most E errors from    D(n - q) and b(n - q) != q mod 2,
                  0xD22B                   for q = 16, 17 or 18
================  =======================  ===================================

The run must therefore end 0, 1 or 2 symbols before the first sync symbol, on
the bit that the preamble has there in the polarity of the match (the last
preamble bit is 0). The slack of two symbols keeps a frame whose last or
second last preamble bit is wrong. The history and flags are kept in every
state. A REACQ in the tag outside a frame clears them.

A frame starts (sync found) at symbol n when the channel is not in a frame, a
sync word is found, the side SQ is open, ``s_lock`` is high and the tag's
CFGPEND is low. An inverted match sets INV for the frame, and every later
decision of the frame is inverted before it is used.

8.2 Frame
---------

After sync found, the next 8 decisions form the length byte, then
8 x length payload decisions, then the 16 CRC decisions, each field most
significant bit first. A length above 64 aborts the frame at its last bit.
The CRC register starts at 0xFFFF and runs over the length, the payload and
the received CRC, so a frame is good when the register is zero after the
last CRC bit.

Each frame produces the records below, at the symbol named.

========  ==========================  ==========================================
Record    Symbol                      Fields
========  ==========================  ==========================================
START     Sync found                  TIMESTAMP = tag IDX, RATE = tag RATE,
                                      RSSI = side RSSI, FREQ = ``s_freq``, INV
BYTE      Last bit of each payload    Byte, index from 0
          byte
END       Last CRC bit                Length, SNR = ``s_snr``, CRCERR, INV,
                                      CLIP
ABORT     See below                   Reason
========  ==========================  ==========================================

CLIP is set when the side CLIP is set at any symbol from sync found to the
last CRC bit, both included.

A frame is aborted for the reasons below, in order of priority. An abort
replaces the BYTE or END of the same symbol.

========  ======================================================================
Reason    Condition
========  ======================================================================
CLEAR     A discard clear whose old row was in a frame, or a symbol whose tag
          GEN differs from the GEN of a row in a frame. The symbol is then
          processed from the reset state.
SLIP      ``s_slip`` high in the frame
TIMEOUT   The 16th consecutive symbol of the frame with ``s_lock`` low or the
          side SQ closed
LENGTH    Length byte above 64
========  ======================================================================

8.3 Busy and events
-------------------

A channel is idle, searching or in a frame. An idle channel starts to search
at a symbol with the side SQ open or D(n) set. A search ends at sync found, or
at a search timeout, when the channel returns to idle. The search timer
counts the symbols of the search from 1, and every symbol with D(n) set
restarts it at 1. The search timeout is the symbol at which the count reaches
128, so it comes 127 symbols after the last symbol with D(n) set and never
inside a preamble that has already formed a dotting run. Without the
restart, a search that noise opened ahead of the burst could time out inside
the preamble, and its REACQ would restart the loops halfway through their
acquisition. A frame ends at END or ABORT. ``STATUS.BUSY`` is the state after the symbol,
and is high unless the channel is idle. As in the PLL, a symbol whose tag GEN
differs from the GEN stored with the row is processed from the reset state.

At most one event is sent per symbol, with ``ev_index`` = tag IDX and
``ev_gen`` = tag GEN. The events are listed below in order of priority.

=========  ====================================================================
Event      Condition
=========  ====================================================================
CONFIG     Tag CFGPEND set and the channel idle after the symbol. It is sent
           at every such symbol until the change takes effect.
REACQ      END, an abort other than CLEAR, a search timeout, or ``s_slip`` high
           in any state
TRACK      Sync found
=========  ====================================================================

The status (busy, ``s_lock``, side SQ, side RSSI and ``s_freq``) is written
at every symbol. Records, events and status are written 4 clocks after the
symbol's input.

8.4 False starts
----------------

On noise the decisions are independent and equiprobable, and the run before a
window does not overlap the window. Each of the three run conditions of
section 8.1 fixes R decisions and has probability 2^-R. They overlap, and
their union has probability exactly 2^-(R-1). The number N(E) of windows within
E errors of one word and more than E errors from both dotting patterns is 1,
17, 137 and 677 for E = 0 to 3. For E = 3 this excludes the 20 windows at 3
errors from both 0x2DD4 and 0x5555, which differ in 6 bits. The rate of false
starts per symbol in search, with squelch and lock passing, is therefore

    P = 2 N(E) / 2^16 x 2^-(R - 1).

With the reset values R = 8 and E = 1 this is 4.05e-6, or 0.41 per 100,000
symbols, so the limit of one false start per 100,000 noise symbols holds even
with squelch and lock open all the time. The rate per 100,000 symbols for
other settings is listed below.

=====  ========  ========  ========  ========
R      E = 0     E = 1     E = 2     E = 3
=====  ========  ========  ========  ========
4      0.38      6.5       52        258
6      0.095     1.6       13        65
7      0.048     0.81      6.5       32
8      0.024     0.41      3.3       16
10     0.006     0.10      0.82      4.0
13     0.0007    0.013     0.10      0.50
15     0.0002    0.003     0.026     0.13
=====  ========  ========  ========  ========

The limit holds without the gates for E = 0 at any R, E = 1 with R >= 7,
E = 2 with R >= 10 and E = 3 with R >= 13. A false start that passes the
length byte (65 in 256) keeps the channel in a frame, where no other frame
can start, until its CRC fails.

The rules cost little on real frames. A frame is lost by them only when a
decision error falls among the last R preamble bits other than the last two,
or more than E errors fall in the sync word. At the bit error rate of 3.9e-6
of coherent BPSK at 10 dB Eb/N0 this is below 1e-4 of frames.

The false-start tests count the starts over 200,000 random decisions with
squelch and lock held open, for the reset values (at most 5 allowed, 0.81
expected) and for R = 4, E = 2 and R = 6, E = 3, where the count must lie
within four standard deviations of P times the symbols spent searching.

9 Parameters
============

The parameters are listed below, with the value used by both the reference
model and the RTL.

==================  ===============  =========================================
Parameter           Value            Meaning
==================  ===============  =========================================
``AGC_TARGET``      256              rms per component after the AGC, LSB,
                                     constant-envelope input
``AGC_FAST``        2^-3             Power average coefficient, attack
``AGC_SLOW``        2^-8             Power average coefficient, decay
``AGC_DROP_RUN``    8                Low beats (16 x < P) that reload P
``BLANK_FACTOR``    2^4              Impulse threshold over P
``BLANK_FLOOR``     4                Smallest P of the impulse threshold,
                                     -63 dBFS
``BLANK_HOLD``      2                Neighbours blanked after an impulse
``FLL_SCALE``       2^-13, 2^-12     Error scaling, narrow and wide pair
``FLL_GAIN_ACQ``    1 / D            Acquisition gain
``FLL_GAIN_TRACK``  2^-3 / D         Tracking gain
``FREQ_LIMIT``      6144             Frequency word limit (3.6 kHz), header
                                     units
``TIM_KP``          2^-17, 2^-21     Timing loop proportional gain, cycle per
                                     LSB of e, acquisition and tracking
``TIM_KI``          2^-30, 2^-32     Timing loop integral gain, cycle per
                                     sample per LSB of e, acquisition and
                                     tracking
``PLL_KP``          2^-15, 2^-16     PLL proportional gain, turn per LSB of
                                     phase error, acquisition and tracking
``PLL_KI``          2^-18, 2^-20     PLL integral gain, turn per symbol per
                                     LSB of phase error, acquisition and
                                     tracking
``LOCK_ALPHA``      1/16             Lock metric average coefficient
``LOCK_ON``         0.5              Lock threshold, M over A
``LOCK_OFF``        0.25             Unlock threshold, M over A
``SLIP_WINDOW``     32               Time constant of the slip reference,
                                     symbols
==================  ===============  =========================================

10 Model results
================

The reference model follows sections 1 to 9 in floating point, without the
word lengths, tables and rounding of the RTL, and runs bursts from the
channel synthesizer. Each burst follows a stretch of noise of 16 to 200
symbols, so the squelch is already open when the preamble starts. Every
figure in this section was measured by ``make demod-model``.

Four configurations are compared. The first is the description as written.
The second loads the true carrier offset into the frequency word at every
REACQ and holds the FLL, which shows the rest of the chain with an ideal
frequency acquisition. The third also restarts the 128-symbol search timer
at every dotting run. The fourth keeps the FLL but uses the wide pair in
acquisition at 9.6 kbaud and restarts the search timer at every dotting run.

10.1 Acquisition
----------------

The share of bursts delivered, in percent, is listed below for 300 bursts
per figure with 4-byte payloads at 10 dB Eb/N0, carrier offsets uniform over
+-2.4 kHz and clock offsets uniform over +-100 ppm. The lock time in
parentheses is the median and the 90th percentile, in symbols from the
first preamble symbol to LOCK. Never means that fewer than half, or fewer
than 90 %, of the bursts locked after their start.

======================  ====================  =================  ===================
Configuration           9.6 kbaud             4.8 kbaud          2.4 kbaud
======================  ====================  =================  ===================
As described            11.7 (never / never)  7.0 (71 / never)   1.3 (never / never)
Frequency known         80.3 (11 / 25)        80.0 (12 / 24)     84.7 (13 / 27)
Frequency known, timer  100.0 (11 / 23)       100.0 (11 / 21)    99.0 (12 / 23)
Wide pair, timer        15.7 (33 / 71)        11.3 (62 / never)  1.7 (never / never)
======================  ====================  =================  ===================

The description as written misses the target of 99 % acquisition from the
32-symbol preamble. With the frequency known, the timing loop, the PLL and
the synchronizer of sections 6 to 8 deliver 99.0 to 100.0 % of the bursts,
once the search timer is restarted by dotting runs, so the frequency
acquisition is what fails. Without that restart the search timeout falls
inside a preamble in 15 to 20 % of the bursts, because the squelch is
open on the noise and the timer runs from the first open symbol.

The FLL cannot remove offsets of up to 2.4 kHz within the preamble for three
reasons. In the model the narrow pair gives no error on the preamble,
because its two tones fall symmetrically into the upper and lower lobes, so
4 Im(A conj(B)) is zero at any offset up to 0.25 of the symbol rate. Section
6.1 expects a response that peaks at 0.125, and the model follows the
filters of section 5. The loop sees its own corrections only after the
filter delay of 16 samples and the three samples of section 4.2, which
limits its bandwidth to a few percent of the symbol rate. At 10 dB Eb/N0 the
AGC also takes in noise of 0.4 (9.6 kbaud) to 1.6 (2.4 kbaud) times the
signal power in its 38.4 kHz band, so the in-band signal at the filters is
1.5 to 4 dB below the level at which the gains are stated.

The share of bursts delivered when the frequency word is loaded with an
error of a fraction of the symbol rate, the FLL held and the search timer
restarted by dotting runs, is listed below (100 bursts per figure, signs
alternating). It shows how close a frequency acquisition must come before
the PLL of section 7 takes over.

=======================  =========  =========  =========
Error                    9.6 kbaud  4.8 kbaud  2.4 kbaud
=======================  =========  =========  =========
0.01 of the symbol rate  99.0       100.0      98.0
0.02 of the symbol rate  98.0       96.0       90.0
0.04 of the symbol rate  78.0       38.0       7.0
=======================  =========  =========  =========

Even the smallest error of the table fails the target at some rate, so a
frequency acquisition must come closer than 0.01 of the symbol rate.

The delay from the beat that carries the centre of the last sync symbol to
the TIMESTAMP beat is 4.54 symbols on average (4.24 to 4.85) over the
delivered bursts.

10.2 Bit error rate
-------------------

The bit error rate over the payloads of delivered 64-byte frames at
9.6 kbaud is listed below, 200 frames per point, next to coherent BPSK and
the requirement's limit (theory at 1 dB less Eb/N0). The extremes alternate
between +-2.4 kHz and +-100 ppm, and points with fewer than 8,000 bits
are not judged.

======================  ====================  ========  ========  ========  ========  ======
Configuration           Offsets               Eb/N0 dB  Theory    Limit     Model     Bits
======================  ====================  ========  ========  ========  ========  ======
As described            0 Hz, 0 ppm           4         1.25e-02  2.29e-02  1.63e-02  11776
As described            0 Hz, 0 ppm           6         2.39e-03  5.95e-03  3.37e-03  28160
As described            0 Hz, 0 ppm           7         7.73e-04  2.39e-03  1.31e-03  40448
As described            0 Hz, 0 ppm           8         1.91e-04  7.73e-04  4.39e-04  40960
As described            +-2.4 kHz, +-100 ppm  4         1.25e-02  2.29e-02  none      0
As described            +-2.4 kHz, +-100 ppm  6         2.39e-03  5.95e-03  none      0
As described            +-2.4 kHz, +-100 ppm  7         7.73e-04  2.39e-03  none      0
As described            +-2.4 kHz, +-100 ppm  8         1.91e-04  7.73e-04  none      0
Frequency known, timer  0 Hz, 0 ppm           4         1.25e-02  2.29e-02  1.53e-02  53760
Frequency known, timer  0 Hz, 0 ppm           6         2.39e-03  5.95e-03  3.30e-03  92672
Frequency known, timer  0 Hz, 0 ppm           7         7.73e-04  2.39e-03  1.10e-03  99328
Frequency known, timer  0 Hz, 0 ppm           8         1.91e-04  7.73e-04  2.73e-04  102400
Frequency known, timer  +-2.4 kHz, +-100 ppm  4         1.25e-02  2.29e-02  1.47e-02  60416
Frequency known, timer  +-2.4 kHz, +-100 ppm  6         2.39e-03  5.95e-03  3.56e-03  88576
Frequency known, timer  +-2.4 kHz, +-100 ppm  7         7.73e-04  2.39e-03  1.12e-03  96256
Frequency known, timer  +-2.4 kHz, +-100 ppm  8         1.91e-04  7.73e-04  3.17e-04  100864
======================  ====================  ========  ========  ========  ========  ======

In the configuration "As described", all 4 judged points are within the
limit. In the configuration "Frequency known, timer", all 8 judged points
are within the limit.

10.3 False starts
-----------------

The described configuration, on 16 channels of noise alone at -40 dBFS with
the squelch open (SQ_LEVEL 60) and the reset values of DOT_RUN and SYNC_ERR,
made 0 frame starts in 400,000 symbols at 9.6 kbaud. That is 0.00 per
100,000 symbols, against the limit of 1.
