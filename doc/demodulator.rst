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
6    Burst detector       4 sps      In-band power, squelch and RSSI
7    Carrier estimator    4 sps      Carrier offset and symbol timing of the
                                     preamble, feed-forward
8    Filters              4 sps      RRC matched filter, narrow band-edge pair
9    FLL                  4 sps      Power difference of the band-edge pair
10   Timing recovery      4 sps      Cross product of the band-edge pair
11   Farrow interpolator  4 sps      Cubic, one symbol per symbol strobe
12   Decision PLL         symbol     Second-order decision-directed loop
13   Frame synchronizer   symbol     Dotting run, sync word, length, CRC
===  ===================  =========  =========================================

A burst is acquired feed-forward. The carrier estimator watches the
decimator output of the channel on every 4-sps sample, and once enough of
the alternating preamble has arrived it loads the carrier offset into the
derotator and the symbol timing into the timing NCO together. The filters
then settle, the PLL starts its phase from the first clean symbols, and the
frame synchronizer finds the sync word from the dotting run. The FLL, the
timing loop and the PLL only track what the estimate leaves.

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

An unblanked beat with 16 x < P is a low beat. A blanked beat is never a low
beat, whatever its x, and enters neither the count nor the reload. Low beats
in a row are counted and their powers summed, and any other beat restarts
the count. The reload after ``AGC_DROP_RUN`` low beats lets the estimate
follow a drop of 40 dB within 8 symbols, where the slow decay alone would
take about 2400 beats.

In tracking mode (tag TRACK) P is frozen, and the low-beat count and the
stretch count of section 3.2 are held at zero, until a REACQ or a clear. A
clear also restarts the channel with P at zero and no blanking in progress.

Because the attack is 32 times faster than the decay, P settles above the
mean power of a signal whose envelope fluctuates. P settles at the power of a
constant-envelope input, reads about 2.8 dB above the mean of an RRC-shaped
BPSK signal and about 4.6 dB above the mean of Gaussian noise. The output
level of such signals is offset by the same amount. RSSI and the squelch do
not use P (section 3.4).

3.2 Impulse blanking
--------------------

A beat is over the threshold when x exceeds ``BLANK_FACTOR`` times the
larger of P and ``BLANK_FLOOR``. Such a beat and the next ``BLANK_HOLD``
beats leave the AGC as zero and do not enter P, and every beat over the
threshold starts the hold again. Blanked beats in a row form a stretch, so an
impulse is blanked for its whole length and the hold after it.

A step up in level looks like an impulse until it outlasts one. In
acquisition mode the stretch counts its beats and sums x over its first
``AGC_STEP_RUN`` beats, each x divided by 8 and truncated. The largest x,
2^23 at I = Q = -2048, is taken as 2^23 - 1 in this sum, so that eight
full-scale beats sum to 2^23 - 8 and fit its 23 bits. The stretch is counted
and summed in the fields of the low-beat count and sum (section 3.5), which
is possible because a blanked beat is never a low beat. A beat of the other
kind restarts both. A beat over the threshold that arrives when the stretch
already holds ``AGC_STEP_RUN`` beats is a step. It is blanked, P is loaded
with the mean of x over the first ``AGC_STEP_RUN`` beats, and the stretch
and the hold end. In tracking mode the stretch is not counted, so beats over
the threshold are blanked for as long as they last. The count starts again
at the REACQ that releases P.

The outcome of an impulse or a step is listed below. The longest impulse
blanked whole in acquisition mode, 8 beats, lasts 0.21 ms.

=============================  ===============================================
Input                          Outcome
=============================  ===============================================
Impulse of up to 8 beats       Blanked whole with its hold, P unchanged, in
                               both modes
Impulse of any length,         Blanked whole with its hold, P unchanged
tracking mode
Impulse of more than 8 beats,  Its first 9 beats blanked and P loaded with its
acquisition mode               level, the rest passed at the AGC level. P
                               falls back by the reload or the decay of
                               section 3.1 once the impulse ends.
Step, acquisition mode         P loaded on the first beat over the threshold
                               after 8 blanked beats in a row, which is the
                               9th beat of the new level when every beat is
                               over the threshold. The beats up to the load
                               are blanked.
Step, tracking mode            Blanked up to the REACQ, then as in
                               acquisition mode
=============================  ===============================================

A step whose beats all exceed the threshold therefore costs 9 beats, which
is 2.25 symbols at 9.6 kbaud, 1.1 at 4.8 kbaud and 0.56 at 2.4 kbaud. A dip
of one or two beats below the threshold is bridged by the hold and counted,
and can delay the load by up to two beats. A dip of three beats or more ends
the stretch. Its third beat passes at the gain of the old P and updates P,
and the count starts again at the next beat over the threshold. The cost of
a step whose envelope dips therefore has no fixed bound. The alternating
preamble falls to zero once per symbol. The most beats that the model blanks
on it are listed below, for a preamble started at full level, with every
start phase and a peak power 0 to 40 dB above 16 P. The worst case at 2.4 kbaud has its peak
11 dB above 16 P. Its first 8 beats over the threshold and the 2 held after
them end the first stretch, one beat passes, and P is loaded on the 9th beat
of the next stretch. A preamble that rises through the RRC filter of the
transmitter lets the attack of P follow it and is blanked less.

=====  =======  ==========================  ==========================
Rate   Beats    Last blanked beat of the    Last blanked beat, symbols
       blanked  preamble                    of the preamble
=====  =======  ==========================  ==========================
9.6    9        11th                        2.75
4.8    14       17th                        2.1
2.4    19       20th                        1.25
=====  =======  ==========================  ==========================

An impulse among the first 8 beats of a step enters the mean that loads P.
One beat at I = Q = -2048 in a step to -25 dBFS loads P 16 dB high. The
beats after the load are then low beats, and the reload of section 3.1
corrects P on the 8th of them, so that step costs 17 beats, 9 blanked and 8
passed at a power 16 dB below the AGC level.

After a clear or an enable P is zero, and the threshold is 16 x
``BLANK_FLOOR`` = 64, which is -51 dBFS. Input whose beats stay below that
level passes from the first beat. Input above it, noise at -40 dBFS included, is taken as
a step, so its first 9 beats are blanked and P is loaded with the mean of
the first 8.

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

3.4 Burst detector: RSSI and squelch
------------------------------------

RSSI and the squelch are formed from the in-band power of the channel at 4
sps, so that neither the noise outside the band of the burst nor the
leakage of an adjacent channel holds the squelch open or enters RSSI. The
squelch follows an average B of the sample z(n) of section 4.4.1. At 9.6
kbaud z(n) is the decimator output through the band limit of section 4.4.1,
four samples late. At 4.8 and 2.4 kbaud z(n) is the decimator output of
section 4.3 itself, and the noise that the decimator passes outside the
occupied band is cancelled by a lag-one term instead. RSSI is read at every
rate from a second average B2 behind a sharper band limit, which stops an
adjacent channel whose carrier lies 11 kHz or more from that of the burst.
The AGC hands on CLIP, SQ = 0, FREQ = 0 and the gain code of each beat in
the side band, the gain code in the field that carries RSSI further down
the chain. The code is G = 8 min(E, 23) + j, where j is the 3-bit mantissa
bin of section 3.3, and the decimator hands on the code of the last beat of
each sample.

The burst detector ``mtk_burst_det`` belongs to the AGC and burst detector
unit and sits beside the filter array on the decimator output, with the
same latency of 18 clocks. For each 4-sps sample z = zi + j zq of a channel
(``m_lag0`` of the filter array, 2 clocks after ``s_valid``) it updates its
power average B, an unsigned 27-bit word with 6 fraction bits, as

    p = zi(n)^2 + zq(n)^2 + 3 (zi(n) zi(n - 1) + zq(n) zq(n - 1)),
    B' = max(0, B + p - floor(B / 64)),

so that B / 64 is the mean of p with a time constant of 64 samples
(16 symbols). The lag-one term is used at 4.8 and 2.4 kbaud only. There
z(n - 1) is the previous decimator output of the channel, which the filter
array reads from its line row (``m_lag1``). The line reads as zero before a
clear, so on the sample after a clear z(n - 1) is the clear's own output,
which is zero unless the input lies below the blanking floor of section
3.2. In the frequency domain p weights the power at f by 1 + 3 cos(2 pi f /
(4 Rs)), which is 4 at the carrier and -2 at the edges of the 4-sps band.
Behind the decimator this weight reads white input noise as its power
within 1.25 Rs with the gain that it has on random data, +5.6 dB at 4.8
kbaud (+5.7 dB for noise at 2.4 kbaud), so the reading no longer grows with
the noise. A single p can be negative, and B' is held at zero from below.

At every rate the second average B2, an unsigned 19-bit word, takes the
sample b = bi + j bq of a band limit over the decimator output and the line
row (``m_burst`` of the filter array, 4 clocks after ``s_valid``):

    b(n) = sat_10(floor((sum over i = 0 to 32 of g(i) x(n - i) + 128) / 256)),
    g = (1, 1, 1, -2, -3, -3, 1, 6, 7, 2, -8, -15, -10, 9, 38, 65, 76,
         65, 38, 9, -10, -15, -8, 2, 7, 6, 1, -3, -3, -2, 1, 1, 1),
    B2' = B2 + floor((bi(n)^2 + bq(n)^2 + 32) / 64) - floor(B2 / 64),

with the time constant of B, zero after a clear. x(n) is the decimator
output of the sample and x(n - 1) to x(n - 32) are the samples of the line
row, the 33 samples that the filters of section 5 take. The taps are
symmetric, g(i) = g(32 - i), so b lags x(n) by exactly 16 samples and the
pairs around the centre share a pre-add. They add up to 256 and are a
least-squares fit to one up to 0.5 Rs and to zero from 0.7 Rs, with the
stop band weighted ten times the pass band, scaled and rounded with the
centre tap taking up the rounding (``python3 rtl/gen/gen_burst_taps.py``
prints the taps and the figures of this paragraph). The power gain is
within 0.1 dB of one up to 0.375 Rs, +0.3 dB at 0.45 Rs, -0.6 dB at 0.5 Rs,
-10.4 dB at 0.625 Rs and -29 dB at 0.7 Rs, and it is -36 dB or less from
0.72 Rs up to 2 Rs. Random data passes with -0.06 dB and the preamble tones
with -0.63 dB, so the preamble and the data are read with nearly the same
gain. Because the band limit is defined at 4 sps, it scales with the
symbol rate and serves every rate behind the decimator.

Once the carrier estimate lands, the derotator shifts the adjacent channel
by the burst's offset as well, so a burst and a neighbour whose offsets
point towards each other bring the neighbour closer to the burst's carrier.
A 9.6 kbaud neighbour whose carrier lies 11 kHz from that of the burst then
has its roll-off from 5 kHz (0.52 Rs at 9.6 kbaud) and its flat band from
7.4 kHz (0.77 Rs), where b gives -1.3 dB and -40 dB. Its roll-off therefore
reaches RSSI only in its far tail, and its flat band not at all. At 4.8 and
2.4 kbaud the same neighbour lies beyond 1 Rs of the burst's carrier, where
b and the decimator stop it. The lag-one weight of B, in contrast, is
negative beyond 1.22 Rs (5.8 kHz at 4.8 kbaud), so such a neighbour 10 dB
above a 4.8 kbaud burst would pull an RSSI read from B low, as the figures
at the end of this section show. The squelch keeps following B of z, because
a band limit as sharp as that of b reads the preamble either later or lower
against the noise, and the squelch would open later.

The gain of the code is averaged as well, because the gain of one beat
scatters around the mean gain of the samples that B and B2 hold. With g =
1541 (floor(E / 2) + 2) - L, the gain of the AGC in 1/256 dB with the sign
reversed, and g16 = floor((g + 8) / 16), the average A in 1/16 dB with 5
fraction bits is

    A' = A + floor((32 g16 - A + 32) / 64),

the time constant of B and B2, 64 samples. Beside a strong neighbour the
gain of the AGC follows the neighbour's envelope, and b takes the gain of
each beat 16 samples after A does. An average of 32 samples would then let
RSSI scatter by a third more (see the end of this section). A sample whose B
is zero restarts A as A' = 32 g16, and the sample of a clear is one of them.
A sample whose gain lies more than 6 dB below the average, 32 g16 - A >
3072 (g carries the gain with its sign reversed), restarts A in the same
way. Over the preamble of a burst well above
the noise the gain of the AGC drops by up to the signal-to-noise ratio, and
without the restart about 4 % of the gain before the burst would remain in A
at sync found, so a noise-free burst would read about 1.2 dB low. A rise of
the gain does not restart A, because the AGC raises the gain for a sample or
two where the envelope of a burst dips, at 2.4 kbaud by 12 dB and more. The
restart on B keeps the gain of an empty AGC out of A. After a clear P is
zero, and input above -51 dBFS is blanked for 9 beats as a step (section
3.2), so the first samples carry the largest gain with z = 0. A then starts
from the gain of the first sample that enters B. On noise at -40 dBFS at 9.6
kbaud (``python3 dv/model/run_rssi.py --enable``), RSSI reads 6.4 dB low 11
symbols after a clear, 2.5 dB low after 22 and within 0.1 dB after 64. The
restart on a drop also takes the gain of the empty AGC out of A, so a
restart at the clear alone reads the same. The RSSI of a sample is B'
referred to the input through A', in units of 1/256 dB:

    RSSI = round((771 e + T(k) + floor(A' / 2) - C) / 256),

where e is the position of the leading one of B', k the 4 bits below it
(zeros below bit 0), T(k) = round(2560 log10(1 + (k + 0.5) / 16)), E =
floor(G / 8) and j = G mod 8. L = round(5120 log10(M)) for the mantissa M of
section 3.3 that E mod 2 and j select. The outer round() takes a half up.
The result is saturated to -128 to 127, and B' = 0 reads -128. C is 19444 at
9.6 kbaud and 20622 at 4.8 and 2.4 kbaud. This RSSI of B drives the
squelch and is not an output. The RSSI output is formed in the same way
from B2' in place of B', with C = 14476 at 9.6 kbaud, 14423 at 4.8 kbaud
and 14410 at 2.4 kbaud. The value 19265 =
round(2560 log10(4 x 2 x 2047^2)) takes the 6 fraction bits of B, the CIC
gain of 1/4 in amplitude (1/16 in power) and the full scale into account.
Full scale (0 dBFS) is the power of an input at I = Q = 2047.

At 9.6 kbaud C of B is larger by 179, which takes out the mean power gain
of the band limit of z on the signal that B holds at sync found, 1.175
(+0.70 dB). That signal is the preamble tail and the sync word, RRC-shaped
with a roll-off of 0.25 and weighted by the time constant of B. The gain
follows from h, and it would be +0.77 dB on the preamble tones (4.8 kHz)
alone and +0.61 dB on random data. At 4.8 and 2.4 kbaud C of B is larger
by 1357 (5.30 dB), the gain of p on the preamble tail and sync word, which
lies between +4.6 dB on the preamble tones and +5.6 dB on random data. The
C of B2 is 19265 + c - 6 x 771, where 6 x 771 takes out the division of the
power by 64. The correction c is -163, -216 and -229 at 9.6, 4.8 and 2.4
kbaud. It is the sum of two terms. The first is the mean power gain of b
behind the decimator of the rate on the signal that B2 holds at sync found,
the preamble tail, the sync word and the first data symbols weighted by the
time constant of B2: -0.30, -0.51 and -0.56 dB (-78, -131 and -144, printed
by the generator). The second, -85 at every rate (-0.33 dB), takes out the
mean bias of the gain average, measured on the model at 10 dB Es/N0. The
gain of the AGC falls where the power of the channel rises, so B2 takes its
largest samples at a gain below the mean. The band limit passes white noise
with -0.49 dB, 0.19 dB below its gain on the signal at 9.6 kbaud, so a noisy
channel reads slightly low there. The table L is listed below.

========  =====  =====  =====  =====  =====  =====  =====  =====
E mod 2   j = 0  j = 1  j = 2  j = 3  j = 4  j = 5  j = 6  j = 7
========  =====  =====  =====  =====  =====  =====  =====  =====
0         16116  15992  15881  15780  15688  15602  15523  15447
1         15344  15222  15111  15009  14916  14830  14753  14678
========  =====  =====  =====  =====  =====  =====  =====  =====

RSSI therefore reads the mean in-band power of the channel (signal and the
noise within 1.25 Rs) in dBFS at the input, without the fast-attack bias of
P. The squelch of a channel opens when the RSSI of B is -SQ_LEVEL or higher
and closes when it is -SQ_LEVEL - 3 or lower. In between it keeps its
state. The RSSI of B reads close to the RSSI output on noise and on a burst
alone. At 9.6 kbaud it reads about 2 dB above it on a preamble 1.2 kHz off
the carrier before the estimate, whose outer tone b stops, and above it
beside a strong neighbour, by about 4 dB ahead of a burst with a neighbour
10 dB above the burst and about 8 dB on an idle channel with a neighbour 30
dB above its noise (worked cases of the design review, section 7). At 4.8
kbaud it reads 1.2 to 1.6 dB below the RSSI output beside a 9.6 kbaud
neighbour 10 dB above the burst. A clear zeroes B and B2 and closes the
squelch. B, B2 and A keep running in tracking mode.

A takes the gain of every sample, including samples that the AGC blanks or
passes far below its level, because the side band does not mark them. An
impulse of more than 8 beats in acquisition mode loads P with its level, and
the samples after it pass at the gain of the impulse's level until P falls
back. Its gain lies far below A, so A restarts at it, and A then returns to
the gain of the burst with its time constant of 64 samples, while RSSI reads
high. One impulse 30 dB above a 9.6 kbaud burst at 15 dB Es/N0 that lands in
the preamble leaves the header RSSI 4.0 dB high on average for 16 beats and
4.9 dB for 40 beats (``python3 dv/model/run_rssi.py --bursts 300 --esn0 15
--rates 0 --levels=-35,-35 --length 16 --impulse 16``), against 0.6 and 1.0
dB with an average of 32 samples and no restart on a drop (``--gain-samples
32 --no-gain-step``). An impulse of 6 beats is blanked whole and leaves P
and RSSI unchanged (-0.09 dB). The bounds of the Mintaka-RX interface
datasheet, section 6.4, do not cover such impulses.

The error of RSSI at sync found against 10 log10(Ps + Pband) (section 6.4 of
the Mintaka-RX interface datasheet) was measured on the floating-point model
of section 10 with ``python3 dv/model/run_rssi.py --bursts 1500 --esn0
inf,4,5,7,10``. The bursts carry a 4-byte payload at -25, -40 and -32 dBFS,
carrier offsets across 2.4 kHz and clock offsets across 100 ppm. The mean,
the standard deviation and the range of the error before rounding are listed
below in dB, with the frames whose header RSSI lies outside the bound of the
row, 2 dB from 10 dB Es/N0 and 3 dB below.

====  ========  ============  =====  ====  ==============  =====  =======
Rate  Es/N0     Frames        Mean   SD    Range           Bound  Outside
====  ========  ============  =====  ====  ==============  =====  =======
9.6   No noise  1500 of 1500  +0.05  0.07  -0.17 to +0.34  2      0
9.6   4         637 of 1500   +0.09  0.55  -2.05 to +1.91  3      0
9.6   5         1043 of 1500  +0.02  0.50  -1.45 to +1.79  3      0
9.6   7         1441 of 1500  +0.05  0.47  -1.57 to +1.67  3      0
9.6   10        1500 of 1500  -0.02  0.34  -1.29 to +1.00  2      0
4.8   No noise  1500 of 1500  +0.05  0.11  -0.20 to +0.31  2      0
4.8   4         505 of 1500   +0.07  0.55  -1.69 to +2.12  3      0
4.8   5         995 of 1500   +0.04  0.53  -1.71 to +1.51  3      0
4.8   7         1462 of 1500  +0.03  0.48  -1.77 to +1.51  3      0
4.8   10        1500 of 1500  +0.00  0.36  -1.14 to +1.21  2      0
2.4   No noise  1500 of 1500  -0.10  0.10  -0.38 to +0.15  2      0
2.4   4         479 of 1500   +0.04  0.60  -2.75 to +1.64  3      0
2.4   5         920 of 1500   +0.02  0.54  -1.92 to +1.86  3      0
2.4   7         1441 of 1500  +0.01  0.47  -1.62 to +1.39  3      0
2.4   10        1498 of 1500  -0.01  0.34  -1.17 to +1.24  2      0
====  ========  ============  =====  ====  ==============  =====  =======

Frames counts the delivered frames of those sent. Most of the spread is the
product of the burst and the noise within its band over the time constant of
B2, which no band limit removes. At 20 and 30 dB Es/N0 (``--bursts 600
--esn0 20,30``) the mean lies between -0.17 and +0.03 dB and every frame
within -0.61 and +0.53 dB. Without the restart of A on a drop of the gain
(``--bursts 1500 --esn0 inf --no-gain-step``), noise-free bursts read -1.26,
-1.15 and -1.28 dB at 9.6, 4.8 and 2.4 kbaud, and 19 and 25 of 1500 frames
lie outside the bound at 9.6 and 2.4 kbaud.

Beside a neighbour 10 dB above the burst in the adjacent channel, 12.5 kHz
away on alternate sides and sending random data behind the channelizer's
filter of section 10.4, the error at 10 dB Es/N0 is listed below. Each
burst has its own power between -35 and -20 dBFS and follows 16 to 200
symbols of noise. The bursts of the rows with offsets carry a carrier
offset u of 350 to 700 Hz towards the neighbour and a clock offset within
100 ppm, and the neighbour carries u the other way from its own channel
centre, so the carriers lie 11.1 to 11.8 kHz apart (11.0 to 11.1 kHz for u
of 700 to 750 Hz). The command of each row is ``python3
dv/model/run_rssi.py --esn0 10 --levels=-35,-20`` with ``--bursts 4500
--rates 0`` for the first two rows and ``--bursts 1500`` and the rate of the
row otherwise, ``--opposite 350,700 --length 32`` or ``--opposite 700,750
--length 32`` for the offsets, and ``--neighbour-rate 1`` or ``2`` for a
neighbour at the rate of the burst. The frames delivered at 4.8 kbaud
beside a 9.6 kbaud neighbour are as few as in section 10.4. Outside counts
the frames whose header RSSI lies outside 2 dB.

====  ========  ==========  ============  =====  ====  ==============  =======
Rate  Its rate  u (Hz)      Frames        Mean   SD    Range           Outside
====  ========  ==========  ============  =====  ====  ==============  =======
9.6   9.6       None        3579 of 4500  +0.16  0.36  -1.27 to +1.32  0
9.6   9.6       350 to 700  3471 of 4500  +0.18  0.37  -1.16 to +1.63  0
9.6   9.6       700 to 750  1024 of 1500  +0.25  0.39  -1.19 to +1.35  0
4.8   9.6       None        755 of 1500   +0.15  0.37  -1.11 to +1.19  0
4.8   9.6       350 to 700  287 of 1500   +0.11  0.38  -0.87 to +1.12  0
4.8   9.6       700 to 750  161 of 1500   +0.09  0.34  -0.73 to +0.96  0
4.8   4.8       None        1498 of 1500  +0.06  0.36  -1.07 to +1.31  0
4.8   4.8       350 to 700  1500 of 1500  +0.06  0.34  -1.03 to +1.13  0
2.4   9.6       None        1500 of 1500  +0.12  0.37  -1.19 to +1.35  0
2.4   9.6       350 to 700  1499 of 1500  +0.07  0.37  -1.14 to +1.85  1
2.4   9.6       700 to 750  1498 of 1500  +0.04  0.36  -1.39 to +1.38  0
2.4   2.4       None        1500 of 1500  +0.09  0.35  -1.02 to +1.33  0
2.4   2.4       350 to 700  1498 of 1500  +0.02  0.36  -1.07 to +1.09  0
====  ========  ==========  ============  =====  ====  ==============  =======

The frame outside at 2.4 kbaud reads +1.85 dB before rounding and +2.06 dB
in the header. With an average of 32 samples and no restart on a drop
(``--gain-samples 32 --no-gain-step``), the same frame reads +2.10 dB, and
the first two rows read +0.37 dB on average with a standard deviation of
0.47 and 0.45 dB, up to +2.24 dB, with 6 and 5 frames outside the bound.
Read from B (``--read-b``), the 4.8 kbaud rows beside a 9.6 kbaud neighbour
without and with offsets read -1.07 and -1.46 dB on average, down to -3.24
dB, with 50 of 755 and 56 of 287 frames outside the bound. At 2.4 kbaud,
where the decimator stops more of the neighbour, B reads -0.10 and -0.24 dB
with no frame outside.

On a burst at 10 dB Eb/N0, B rises about 9 dB above the noise at every
rate. With SQ_LEVEL set 3 dB above the RSSI of the noise alone, the squelch
opens within 9 symbols of the preamble at 9.6 and 4.8 kbaud and within 16
symbols at 2.4 kbaud, where the gain average follows the attack of the AGC
over more of the preamble, and stays shut on the noise (section 10.3).

The unit reads its row (B, the squelch state, A and B2, 63 bits, bank
burst) at ``s_valid``, registers z0 at ``s_lag_valid``, z(n - 1)
(``s_lag1``) a clock later and b at ``s_burst_valid``, 4 clocks after
``s_valid``. Six 10 x 10-bit multipliers (two without the lag-one term and
two without B2) form the squares and the lag-one products in two clocks
each. B' and B2' are formed 8 clocks after ``s_valid``, the leading ones
and the 4 bits below them a clock later, the sums of the tables one and the
saturation and squelch decision one, so the row is written back 12 clocks
after ``s_valid``. A' is formed 2 clocks after ``s_valid``. ``m_sq`` and ``m_rssi`` leave 18
clocks after ``s_valid`` together with the filter outputs of the same tag
and hold until the next result. The FLL and timing unit writes them into
the SQ and RSSI fields of the side band it hands on, so the PLL and the
frame synchronizer see them as before. Upstream of the filter array the SQ
field is zero. The parameters and ports of the unit are listed below.
Mintaka-DS builds the unit with the parameters of its algorithm document,
section 1.2, without B2 and without the restart of A on a step of the gain.
B then holds 10 fraction bits and A 8, A' = A + g16 - floor(A / 256) with
the time constant of 256 samples, the gain term of RSSI is floor(A' / 16),
and C is 19526 + 4 x 771 = 22610.

=====================  ========  ===============================================
Parameter              Default   Meaning
=====================  ========  ===============================================
``OFFSET_9K6``         19444     C of B at 9.6 kbaud, for 6 fraction bits of B
``OFFSET_BAND``        19102     C of B2 at 9.6 kbaud before the 6 x 771 of its
                                 division by 64
``OFFSET_BAND_4K8``    19049     The same at 4.8 kbaud
``OFFSET_BAND_2K4``    19036     The same at 2.4 kbaud
``LEAK_SHIFT``         6         Leak of B and B2 (time constant 2^LEAK_SHIFT
                                 samples) and their fraction bits. Each
                                 fraction bit past 6 adds 771 to C
``GAIN_SHIFT``         5         Fraction bits of A. RSSI takes
                                 floor(A' / 2^(GAIN_SHIFT - 4))
``GAIN_LEAK_SHIFT``    6         Leak of A (time constant 2^GAIN_LEAK_SHIFT
                                 samples), with a rounded step. Equal to
                                 ``GAIN_SHIFT`` it gives the truncated step
                                 A' = A + g16 - floor(A / 2^GAIN_SHIFT)
``GAIN_JUMP``          3072      A restarts when 2^GAIN_SHIFT g16 exceeds A
                                 by more than this, a drop of the gain of
                                 6 dB at 5 fraction bits. 0 turns the
                                 restart off
``LAG``                1         1 builds the lag-one term
``BAND``               1         1 builds B2, from which RSSI is read at every
                                 rate
=====================  ========  ===============================================

=================  ======  ====================================================
Port               Width   Meaning
=================  ======  ====================================================
``s_valid``        1       Sample strobe, once per 4-sps sample
``s_tag``          86      Slot tag (CH, RATE, CLR and SQ_LEVEL used)
``s_side``         27      Side band of the decimator (the code G in the RSSI
                           field used)
``s_lag_valid``    1       z0 from the filter array, 2 clocks after ``s_valid``
``s_lag0``         20      z0, Q in the upper 10 bits
``s_lag1``         20      z1 from the filter array, 3 clocks after
                           ``s_valid``, taken as z(n - 1) below 9.6 kbaud
``s_burst_valid``  1       b from the filter array, 4 clocks after ``s_valid``
``s_burst``        20      b, Q in the upper 10 bits
``m_valid``        1       Result of the sample, 18 clocks after ``s_valid``
``m_sq``           1       Squelch state after the sample
``m_rssi``         8       RSSI of the sample, signed, dBFS
=================  ======  ====================================================

3.5 Word lengths
----------------

The word lengths of the AGC and the burst detector are listed below.

=========================  =====  ============================================
Quantity                   Bits   Format
=========================  =====  ============================================
Input I, Q                 12     Two's complement
Instantaneous power x      24     Unsigned integer
Power estimate P           32     Unsigned, 8 fraction bits
Low-beat or stretch sum    23     Unsigned integer, x / 8 per beat in a
                                  stretch
Gain mantissa M            12     Unsigned, 2 fraction bits
Product x M                24     Two's complement
Output I, Q                12     Two's complement, -2047 to 2047
Gain code G                8      Unsigned, in the RSSI field of the side band
                                  up to the burst detector
RSSI                       8      Two's complement, dB
Row of the agc bank        61     P (32), low-beat or stretch sum (23),
                                  low-beat or stretch count (3), hold count
                                  (2), stretch flag (1)
=========================  =====  ============================================

The word lengths of the burst detector follow from its parameters. B holds
21 + ``LEAK_SHIFT`` bits with the lag-one term and 20 + ``LEAK_SHIFT``
without it, enough for p at full scale over 2^LEAK_SHIFT samples. B2 holds
13 + ``LEAK_SHIFT`` bits, for p / 64 at full scale. A holds
11 + ``GAIN_SHIFT`` bits, because g16 lies between -815 (P below 1) and
+335 (E = 23, j = 7). They are listed below for both builds.

=====================  ==========  ==========  ================================
Quantity               Mintaka-RX  Mintaka-DS  Format
=====================  ==========  ==========  ================================
In-band power p        24          24          Two's complement
In-band average B      27          30          Unsigned, 6 (RX) or 10 (DS)
                                               fraction bits
Gain average A         16          19          Two's complement, 1/16 dB, 5
                                               (RX) or 8 (DS) fraction bits
Band average B2        19          None        Unsigned, 6 fraction bits
Row of the burst bank  63          50          B, squelch, A, B2 (RX only)
=====================  ==========  ==========  ================================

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

The FLL error of a 4-sps sample is 4 Im(A conj(B)) of the narrow band-edge
pair, scaled by ``FLL_SCALE``, at every rate. The wide pair is not used,
because at 4.8 and 9.6 kbaud it would reach into the adjacent channel. The
correction is the error times ``FLL_GAIN_ACQ``, divided by D (section 6.1).
The carrier estimate does the acquisition (section 4.4), so the FLL only
takes out what the estimate leaves, from the end of SETTLE until the frame
is found. The correction is zero while the estimator is busy and in
tracking mode (tag TRACK) alike, and the estimate takes the place of the
correction of the sample that brings it.

The FLL is held in tracking because the integrator of the PLL holds the
residual offset once the frame is found (section 7.1), while a strong
neighbour would pull the carrier. The derotator moves a neighbour whose
carrier lies u towards the burst 2u closer to the channel centre once the
estimate has landed. At 9.6 kbaud the roll-off of a neighbour 11.1 kHz from
the burst's carrier then begins at 5.1 kHz, inside the upper lobe of the
narrow pair (section 5), and an FLL that tracked would drag and jitter the
carrier within the frame and lower the header SNR of long frames (section
10.4).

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

The decimator has the response of a second-order CIC with a differential
delay of one, decimating by D. A 4-sps output is

    v = sum over k of w(k) x(b - k),   w(k) = min(k + 1, 2D - 1 - k),

over the newest 2D - 1 beats of the channel, where b is the last beat of the
4-sps sample (DSTROBE). A clear zeroes the state of the channel before its
own beat enters, so the beats before it read as zero. The gain is trimmed by
1 / (4 D^2), a right shift of 2, 4 or 6 bits, so the output is

    y = (v + 2^(s - 1)) >> s,   s = 2 + 2 log2(D),

saturated to -511 to 511 (10 bits). An in-band signal at ``AGC_TARGET``
leaves with about 64 rms per component at every rate. CLIP of the output is
the OR of CLIP over the beats of the sample.

The sum is formed per 4-sps sample instead of by integrators and combs. A
beat at position p (DPHASE, 0 to D - 1) of sample m has the weight D - p in
the output of m and the weight p in that of m + 1. Each component therefore
keeps two sums, S for the output of the current sample and C for the carry
into the next. The first beat of a sample (p = 0) starts S from C and C from
zero, and every beat then adds (D - p) x to S and p x to C, so S of the
strobe beat is v. S is 16 bits and C 15 bits, and both wrap, which is exact
because the magnitude of v is at most 2047 D^2 and that of C at most
6 x 2047. The row of the decim bank holds S and C of I and Q and the CLIP of
the beats so far (63 bits).

4.4 Feed-forward carrier and timing estimate
--------------------------------------------

The FLL of section 4.2 cannot remove offsets of up to 2.4 kHz within the
preamble, so the carrier offset of a burst is estimated feed-forward from its
preamble and loaded into the derotator's frequency word, and the FLL then
tracks the residual. The symbol timing is estimated from the same samples and
loaded into the timing NCO at the same time. The estimator ``mtk_freq_est``
works on the band-limited samples z of section 4.4.1, formed from the
decimator output x(n), the 4-sps input of the filters of section 5. It does
not use the matched-filter output, because the matched
filter passes the two tones of the alternating preamble, at f + Rs / 2 and
f - Rs / 2, with unequal gains once the offset f exceeds a few percent of the
symbol rate Rs, and its output is then pulled towards the stronger tone.

4.4.1 Sums
~~~~~~~~~~

Every 4-sps sample n of a channel updates five sums that leak with a
coefficient of 2^-4 (``EST_LEAK``, a time constant of 4 symbols):

    C1 from z0 conj(z1),
    C4 from z0 conj(z4),
    C16 from z0 conj(z16),
    P from abs(z0)^2,
    T from abs(z0)^2 (-j)^n,

where the power of -j takes n as the SIDX of the sample modulo 4. Each
component of a sum S is updated with its term t as

    S' = S + t - floor(S / 16),

so that S / 16 is the average of t. At 4.8 and 2.4 kbaud zk is the sample
x(n - k) itself. At 9.6 kbaud the decimator passes the whole 38.4 kS/s band,
so the leakage of an adjacent channel 12.5 kHz away, which the channelizer
leaves between about 6.5 and 11 kHz, would enter P, the lag products and
the power B of section 3.4. There zk is x(n - 4 - k) through a symmetric
nine-tap band limit,

    zk = sat_10(floor((sum over i = 0 to 8 of h(i) x(n - k - i) + 32) / 64)),
    h = (-3, -4, 4, 20, 30, 20, 4, -4, -3),

for k = 0, 1, 4 and 16, where x(n) is the decimator output of the sample and
x(n - 1) to x(n - 32) are the samples of the line row. The four values thus
take the line taps 0 to 8, 1 to 9, 4 to 12 and 16 to 24, tap 0 being the
sample itself. Every coefficient is a shift or a sum of two shifts (30 = 32 -
2, 20 = 16 + 4, 3 = 2 + 1), and the pairs around the centre share a pre-add.
The sum before the shift needs 17 bits, and the result saturates to -511 to
511. The coefficients add up to 64, so the gain is one at 0 Hz, and it is
+0.8 to -2.7 dB up to 7.2 kHz (the outer preamble tone at a 2.4 kHz offset),
-6.4 dB at 8.4 kHz (0.625 Rs + 2.4 kHz), -22 dB at 11 kHz and -35 dB at
12.5 kHz. The leakage of a neighbour at the level of the burst falls from
-8.7 dB to -15 dB of the burst's power. The band limit delays the estimate by
exactly four samples, one symbol, which leaves the power of -j in T
unchanged. The lagged samples are not kept by the estimator. The filter
array forms z0, z1, z4 and z16 from the line row it reads for the sample and
hands them to the estimator, and z0 and z1 also to the burst detector
(section 4.4.5). The burst detector also takes the sample b of section 3.4,
which the filter array forms from the same line row at every rate.

On the alternating preamble, z0 conj(z4) is a non-negative multiple
of -exp(j 2 pi f / Rs) and z0 conj(z16) one of exp(j 8 pi f / Rs),
whatever the timing and whatever the gains of the two tones. C4 thus gives f
modulo Rs and C16 gives f modulo Rs / 4, with less noise. C1 is the
delay-and-multiply estimate at one sample, arg C1 = pi f / (2 Rs), which is
unambiguous for abs(f) < 2 Rs. Behind the CIC it reads low, by a factor of
about 0.76 at 4.8 kbaud and 0.70 at 2.4 kbaud over the whole range, which
the combination of section 4.4.3 corrects. It only has to pick the whole
turns of C4, so its noise (about 0.1 Rs rms) does no harm within 0.5 Rs. At
9.6 kbaud the band limit weights the two tones so unequally that C1 reads
only 0.1 to 0.2 of the offset, and C1 is not used there, because the
offsets of up to 2.4 kHz (0.25 Rs) lie within the half turn of C4 around
zero. On random data the terms of C4 and C16 have zero mean, so data or
white noise in the sums adds noise but no bias. The band-limited noise of
9.6 kbaud is correlated over a few samples, which adds a small bias to C4
(-0.18 of the noise power) but none to C16, from which the estimate is
taken.

The power abs(x)^2 of the preamble has a line at the symbol rate whatever
the carrier offset, with its peaks at the symbol centres, so the angle of T
gives the symbol timing.

4.4.2 Decision and states
~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator of a channel is in one of the states listed below.

=======  ================================================  =====
State    Meaning                                           Busy
=======  ================================================  =====
WAIT     Sums running, judged on every sample              1
SOLVE    Three samples, sums held, angles computed         1
SETTLE   21 or 22 samples after the estimate               1
         (``EST_SETTLE``)
IDLE     Estimate given and settled, or TRACK seen         0
=======  ================================================  =====

In WAIT every sample updates the sums and increments a count that saturates
at 31. After the update the sums are coherent when all of

    count >= 24 (``EST_COUNT``),   P >= 256 (``EST_POWER``),   h = 0,
    P <= 2 R (``EST_RISE``),
    16 mag(C4) > c P,   16 mag(C16) > c P   (``EST_COHERENCE``),

and at 9.6 kbaud also 16 mag(T) > 4 P (``EST_LINE``), hold, with c = 9 at
4.8 and 2.4 kbaud and c = 12 at 9.6 kbaud, where mag(z) = max(abs Re z,
abs Im z) + floor(min(abs Re z, abs Im z) / 2), which reads up to 11.8 %
high. The band-limited noise of 9.6 kbaud passes c = 9 about once in 1000
samples, and the preamble there reads 0.7 or more at 10 dB Eb/N0. The test on
T rejects a single tone, such as the 7.7 kHz tone of a neighbour's preamble,
whose power has no line at the symbol rate. The floor on P lies about 27 dB
below the level at which the AGC holds noise (P near 2^17). It keeps a
channel whose input has fallen silent, as after a noise-free burst, from
passing on the residues that floor() leaves in the sums (components of up to
15 while P decays to 15), and the strict comparisons keep a channel of
zero samples (P = 0) from passing.

The AGC holds its largest gain on silence and on noise too weak for its
range (section 3.3), so ahead of a strong burst it raises the leading tail
of the RRC pulses to about the level of the burst. The tail is nonzero for
as long as the transmitter's pulse extends before its centre, 12 symbols in
the test stimulus. It rings near the band edge, 0.125 Rs beyond the preamble
tones, and is coherent enough to pass the tests, so an estimate taken on it
is 0.125 Rs off. Two holds keep the estimate off the tail, one after silence
and one on a rise of the power.

The hold h, in symbols, covers a burst after silence. After the update of a
sample in WAIT, h is set to 16 (``EST_HOLD``) when the count is at least
``EST_COUNT`` and P is below ``EST_POWER``. Otherwise it is decremented,
down to zero, on every sample whose SIDX modulo 4 is zero. A clear, and a
REACQ that restarts the channel, set h to zero. After silence the estimate
waits 16 symbols from the rise of P, which covers the tail and lets the
preamble take over the sums, and it leaves about 9 symbols into the
preamble. h is kept in the step field of the row, which is not otherwise
used in WAIT.

The rise test covers a burst far above what the sums held before it, over a
low noise floor or after a clear. The reference R is a slow average of the
power, and every sample updates it as

    R' = R + floor(X / 64) - floor(R / 64),

with X = P in WAIT, taken after the update of P, and X = 16 abs(z0)^2 in the
other states, a time constant of 16 symbols (``EST_REFERENCE_LEAK``). No
estimate is taken on a sample with P > 2 R (``EST_RISE``). A clear sets R to
zero, and a REACQ leaves it as it is, so the sums of a channel that restarts
between two bursts at one level start from zero below an R at that level and
the second burst is not held. On the leading tail P climbs faster than R can
follow, and the estimate waits until the preamble has held the sums long
enough. After a clear R trails P for about 15 symbols on a steady input. A
burst at 10 dB Eb/N0 arrives over noise that already holds the AGC at its
level, so P rises little above R and the landing of section 10.1 moves by
0.2 symbols or less. R is 23 bits, unsigned, and has its own field in the
row.

A coherent sample moves the channel to SOLVE. The next three samples of the
channel compute the angles from the held sums, and the third of them carries
the estimate (``m_est_valid``) and moves the channel to SETTLE. SETTLE
covers the following ``EST_SETTLE`` samples and is followed by IDLE. The
sample that carries the estimate is not counted in SETTLE.

``EST_SETTLE`` is 21 at 9.6 kbaud and 22 at 4.8 and 2.4 kbaud, so SETTLE
ends at the first sample whose symbol strobe uses only matched-filter outputs
with a corrected centre tap. The estimate of sample n reaches the derotator
at sample n + 3, and at 4.8 and 2.4 kbaud the CIC output of n + 3 still
holds beats of n + 2. A strobe at sample k takes the outputs of k - 3 to k,
and the centre tap of the output of k - 3 is sample k - 19, so the first
clean strobe is at n + 22 (n + 23). The outer taps then still hold
uncorrected samples for up to 14 more samples. Their weight is small, and
neither the PLL, which restarts on the first symbol after SETTLE, nor the
FLL, which removes about 1/840 of its error per sample, loses anything
measurable. Holding SETTLE until the filters contain only corrected samples
(36 and 37) costs about four symbols of lock time and delivers no more bursts
(section 10.1), and after an estimate that lands at symbol 16 it would leave
only about 7 preamble symbols for the dotting run.

On the alternating preamble abs(C4) / P tends to S / (S + N) for a
signal-to-noise ratio S / N per 4-sps sample, about 0.7 at 10 dB Eb/N0 (0.9
at 9.6 kbaud, where the band limit removes half of the noise), and the
estimate leaves about 8 symbols into the preamble at that level (section
10.1). On noise it is about 0.2 on average, and both ratios must pass
together. The sums run whatever the squelch, so the estimate lands as soon as
enough preamble has arrived, whether the squelch opened on the noise ahead
of the burst or not at all.

A clear sets the channel to WAIT with zero sums and count. A REACQ does the
same when the channel has left WAIT since it was last set to WAIT, and
otherwise leaves the sums and the count running. A REACQ from a search
timeout on the noise ahead of a burst thus does not restart sums that are
already taking in its preamble. A clear or a REACQ that reaches a sample in
SOLVE therefore restarts the channel in WAIT with that sample, and no
estimate and no timing phase leave for the held sums.

Unlike a clear, a REACQ leaves the line row as it is, so the lag terms of
the first samples after it still take samples from before it, such as the
tail of an aborted burst at another carrier offset. After a REACQ that
restarts the channel, each term is therefore taken as zero for as long as
it reaches a line sample from before the REACQ, which is what the zero line
gives after a clear. With c the count before the sample's update (0 for the
sample that carries the REACQ), the terms of C1, C4 and C16 are zero while c
is below 1, 4 and 16 at 4.8 and 2.4 kbaud. At 9.6 kbaud the band limit
reaches 8 samples further back, so they are zero while c is below 9, 12 and
24, and the terms of P and T while c is below 8. The row keeps this as a
guard bit, set by a REACQ that restarts the channel and cleared by a clear. A sample with TRACK
set in its tag moves the channel to IDLE. The clear and the REACQ of a
sample act before its TRACK.

4.4.3 Arithmetic
~~~~~~~~~~~~~~~~

The terms are exact. A product term such as x(n) conj(x(n - 4)) has
components of at most 2 x 511^2 in magnitude (21 bits), abs(x)^2 is at most
2 x 511^2 (20 bits, unsigned), and the terms of T are abs(x)^2 or its
negative on one component and zero on the other. The five terms take 14
products of 10 x 10 bits, issued on the four multipliers of the unit over
four clocks. The sums C1, C4, C16 and T are 24 bits per component, signed,
and P is 23 bits, unsigned. The shifts are arithmetic. The coherence test is
made on the updated sums, in the clocks after the update.

Each of C1, C4, C16 and T is normalised before its CORDIC: both
components are shifted left until the highest bit that differs from the sign,
in either of them, lies just below the sign, and the top 16 bits are kept.
When no bit differs from the sign, the shift is 22. Four vectoring CORDICs
turn each vector with a negative real part by a quarter turn into the right
half-plane (clockwise when its imaginary part is zero or positive, with the
angle starting at 2^18, and anticlockwise otherwise, starting at -2^18), and
run iterations i = 0 to 15 with arithmetic right shifts and the arctangents
round(2^19 atan(2^-i) / pi). The angles a1, a4, a16 and aT are
20 bits in units of pi 2^-19 and wrap at +-pi. The iterations run one per
clock, 0 to 4 on the first sample of SOLVE, 5 to 12 on the second and 13 to
15 on the third. In between, the CORDIC states are held in the sum, P and
count fields of the row (220 bits). Each state is x (17 bits), y (18 bits,
signed) and the angle (20 bits). x is kept without a sign bit, because it is
never negative after the quarter turn and only grows in the iterations, and
it stays below 2^17 because the CORDIC gain of 1.65 on a vector of at most
2^15 sqrt(2) gives about 76,300.

The angles are combined in units of 2^-20 Rs, 23 bits wide:

    u1  = floor(K a1 / 4),   K = 0, 21 or 23 for D = 1, 2 or 4,
    u4  = a4 - 2^19, taken modulo 2^20 as a signed value,
    v4  = u4 + c20(u1 - u4 + 2^19),
    u16 = floor(a16 / 4),
    u   = u16 + c18(v4 - u16 + 2^17),

where ck() clears the k lowest bits. u1 covers -2 Rs to 2 Rs with the gain K
/ 16 that corrects the reading of C1 behind the CIC (K = 0 at 9.6 kbaud, where
v4 is the turn of u4 nearest zero), u4 and u16 give the
offset modulo Rs and Rs / 4, and u takes its whole quarter turns of Rs from
v4. A unit of u is 1 / (4 D) of 1/16 of a frequency-word LSB, so the estimate
is

    E = floor((u + 2^(s - 1)) / 2^s),   s = 2 + log2(D),

signed, 21 bits, in the units of the FLL correction.

The timing phase is taken from aT. With m the SIDX of the sample that
carries the estimate, the timing NCO phase loaded for that sample is

    theta0 = (2^22 (m - 1) + 16 aT) mod 2^24

in the units of section 6.3. It puts the wrap of the NCO one 4-sps sample
after a peak of the symbol-rate line of abs(x)^2, which falls on a symbol
centre of the matched-filter output because the filter delay is exactly 4
symbols.

The word lengths are listed below.

=========================  =====  ============================================
Quantity                   Bits   Format
=========================  =====  ============================================
Input z0, z1, z4, z16      10     I and Q, from the filter array
Band limit sum             17     Per component, before the shift by 6
Product terms              21     Exact, per component
Power term                 20     Unsigned
C1, C4, C16, T             24     Per component, 16 times the average
P                          23     Unsigned, 16 times the average
R                          23     Unsigned, scale of P
Count                      5      Saturates at 31
CORDIC x and y             18     Normalised to 16 bits, CORDIC gain 1.65
CORDIC angles              20     pi 2^-19 units, wraps
Offset u                   23     2^-20 Rs units
Estimate E                 21     1/16 frequency-word LSB
Timing phase theta0        24     2^-24 symbol
Row of the freq bank       251    C1, C4, C16, T (192), P (23), count (5),
                                  state (2), SOLVE and SETTLE step or
                                  h (5), guard (1), R (23)
=========================  =====  ============================================

The row is 166 bits shorter than that of the windowed estimator it replaces,
which kept its own history of 8 samples and y(n - 1).

4.4.4 Accuracy, range and landing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The landing time and the error of the estimate at 10 dB Eb/N0 are listed in
section 10.1. The estimate leaves about 8 symbols into the preamble (11 at
the 99th percentile), one symbol later at 9.6 kbaud because of the band
limit and its higher threshold, and is within about 0.02 Rs in 99 % of
bursts.

The range is abs(f) < 2 Rs for C1, so a burst at +-2.4 kHz at 2.4 kbaud
(abs(f) = Rs) lies in the middle of its whole turn of C4 and is read at the
opposite edge only when the noise of C1 exceeds 0.5 Rs, which section 10.1
counts as a wrong turn. At 9.6 kbaud, where K = 0, the range is abs(f) < 0.5
Rs (4.8 kHz), which is also where the estimate would exceed the 18-bit
frequency word.

4.4.5 Ports and use by the FLL and timing unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit ``mtk_freq_est`` sits beside the filter array and takes the
band-limited samples that the filter array forms from its line row, one
4-sps sample of a channel per slot. It answers 18
clocks after ``s_valid`` on every sample, the latency of the filter array,
so its outputs reach the FLL and timing unit with the filter outputs of the
same tag. Its ports are listed below.

================  ======  =================================================
Port              Width   Meaning
================  ======  =================================================
``s_valid``       1       Sample strobe, once per 4-sps sample
``s_tag``         86      Slot tag (CH, RATE, SIDX, CLR, REACQ, TRACK used)
``s_lag_valid``   1       z0 from the filter array, 2 clocks after
                          ``s_valid``
``s_lag0``        20      z0 of section 4.4.1, Q in the upper 10 bits
``s_lag1``        20      z1, one clock after ``s_lag_valid``
``s_lag4``        20      z4, one clock after ``s_lag_valid``
``s_lag16``       20      z16, one clock after ``s_lag_valid``
``m_valid``       1       Result of the sample, 18 clocks after ``s_valid``
``m_est_valid``   1       The estimate leaves with this sample
``m_est_freq``    21      Estimate E, zero without ``m_est_valid``
``m_est_theta``   24      Timing phase theta0, zero without ``m_est_valid``
``m_est_busy``    1       States WAIT, SOLVE and SETTLE, and not the sample
                          with ``m_est_valid``
``m_est_settle``  1       State SETTLE
================  ======  =================================================

The filter array drives them on its ports ``m_lag_valid``, ``m_lag0``,
``m_lag1``, ``m_lag4`` and ``m_lag16``, from the line row it reads for the
sample and the decimator output, by the rate of the tag. At 4.8 and 2.4
kbaud they are x(n), x(n - 1), x(n - 4) and x(n - 16). At 9.6 kbaud each is
the band limit of section 4.4.1 over nine taps, 4 pre-adds and the shift
and add terms per component, 8 sums in all. Each value is pre-added in the
clock in which its taps are read and summed, rounded and saturated in the
next. z0 takes the sample and row A of the line, read at ``s_valid``, so it
leaves with ``m_lag_valid``. z1, z4 and z16 take samples of row B, read a
clock later, so they follow one clock after ``m_lag_valid``, and the
estimator writes its row back 15 clocks after ``s_valid``.
``m_lag0`` also feeds the burst detector, and so does ``m_lag1``, which
it takes as z(n - 1) at 4.8 and 2.4 kbaud. The filter array also forms b of
section 3.4 for the burst detector alone (``m_burst`` with
``m_burst_valid``, 4 clocks after ``s_valid``, at every rate). It takes the
pre-added tap pairs of the matched filter. The eight outer pairs, ready 2
clocks after ``s_valid``, are weighted and summed in that clock, and the
eight inner pairs and the centre in the next, together with the outer sum
and the rounding half, then shifted and saturated. The sum before the shift
needs 19 bits. At a sample whose tag clears the channel the previous
samples read as zero, as in the filters.
The estimator no longer reads the side band.

The FLL and timing unit writes a correction of zero for every sample with
``m_est_busy``, so the frequency word keeps its value while the estimator
waits and while the estimate settles, and for every sample with TRACK. For
the sample n with ``m_est_valid`` it writes E, saturated to 18 bits, in
place of the FLL correction, so the derotator adds it at the first beat of
sample n + 3 through the history like any correction (section 4.2) and
limits the word to ``FREQ_LIMIT``. The same sample loads the timing NCO
(section 6.3). The FLL resumes after SETTLE, once the centre taps of the
filters hold corrected samples, until TRACK. The timing loop takes
``m_est_busy`` and ``m_est_settle`` as section 6.3 gives. The symbols of the
samples with ``m_est_settle`` leave the FLL and timing unit as zero with
SETTLE set in the side band (section 6.4), because the filters then mix
samples from before and after the correction.

5 Filters
=========

All filters have 33 taps at 4 sps, indexed n = -16 to 16, with t = n / 4 in
symbols. The matched filter is the root-raised-cosine pulse with a roll-off
of 0.25. A band-edge pair is defined by a centre f0 and a width W, both in
units of the symbol rate, and a gain g. Its lobe is

    L(t) = cos(pi W t) / (1 - 4 W^2 t^2)

(the limit at 4 W^2 t^2 = 1 is pi / 4), and its even and odd parts are

    a(n) = g L(t) cos(2 pi f0 t),   b(n) = g L(t) sin(2 pi f0 t).

With A = x * a and B = x * b, the upper filter is A + jB and the lower one
A - jB. The two pairs are listed below. The wide pair is no longer used by
the FLL (section 4.2), and the filter array may drop it.

========  =====  =====  =====  ======================================
Pair      f0     W      g      Use
========  =====  =====  =====  ======================================
Narrow    0.55   0.35   0.59   FLL and timing, every rate and mode
Wide      1.0    1.5    1      Not used
========  =====  =====  =====  ======================================

The narrow lobes span 0.375 to 0.725 and -0.725 to -0.375, so they cover the
roll-off band and end at 7.0 kHz at 9.6 kbaud. A neighbour 12.5 kHz away at
9.6 kbaud is still in its own roll-off there, because its spectrum begins at
6.5 kHz, so little of it enters the FLL. Lobes that reach 8.4 kHz take in
enough of a neighbour 10 dB above the burst to drag the carrier within a
short frame and lower its header SNR (section 10.4). A neighbour whose
carrier lies towards the burst's comes closer once the carrier estimate has
landed, and its roll-off then enters the narrow lobes as well, so the FLL
is held in tracking (section 4.2). The two tones of the
alternating preamble at +-0.5 fall on the inner slopes of the lobes, where a
carrier offset raises the power in one lobe and lowers it in the other. The
gain g sets the slope of the FLL error on random data (section 6.1).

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
420 rms and the wide ones about 470 rms per component. A full-scale input
cannot overflow. The largest possible output magnitudes are 25992 for the
matched filter, 14396 for the narrow pair and 20032 for the wide pair, so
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

With A and B of the narrow pair (section 4.2), the error and the
correction (in 1/16 of a frequency-word LSB) are

    E = 4 (Aq Bi - Ai Bq),
    c = sat_12(floor((E + 2^(k - 1)) / 2^k)),   k = kS + kG + log2(D),

where 2^-kS is ``FLL_SCALE``, 2^-kG the gain ``FLL_GAIN_ACQ``, the same at
every rate, and D the decimation factor. The term log2(D) keeps the loop
bandwidth in symbols the same at every rate, so k is 16, 17 and 18 at 9.6,
4.8 and 2.4 kbaud. For a noise-free signal at the level of section 5 and
small offsets, the correction removes about 1/840 of the frequency error
per 4-sps sample on random data. The rate scales with the square of the
signal level at the filters. A sample whose tag has TRACK takes c = 0
(section 4.2).

On the preamble the correction of the narrow pair peaks at an offset of
0.075 of the symbol rate (720 Hz at 9.6 kbaud). It falls to half of the peak
at 0.14 and to zero at 0.25 (2.4 kHz), which is enough, because the FLL only
tracks what the carrier estimate leaves (section 4.2). Up to 0.025 its slope
on the preamble is 6.6 times that on random data. The 16-sample delay of the
filters and the three samples of the history delay the loop by about 19
samples, which is short against the time constant of the loop.

The history row of the channel is written with ERR0 = c, ERR1 and ERR2 the
corrections of the two samples before it, and the SIDX and GEN of the tag.
For a sample with ``s_est_busy`` or TRACK ERR0 is zero, and for a sample
with ``s_est_valid`` it is the carrier estimate saturated to 18 bits
(section 4.4.5).
The write enable of the history RAM is raised 10 clocks after ``s_valid``,
or one clock later when the derotator reads the same row in that clock. After a clear or a REACQ the
earlier corrections read as zero.

6.2 Timing error
----------------

The timing error is formed from the narrow pair, with U = A + jB and
L = A - jB, as

    X = Ai^2 + Aq^2 - Bi^2 - Bq^2,   Y = 2 (Ai Bi + Aq Bq),
    P = Ai^2 + Aq^2 + Bi^2 + Bq^2,

so that U conj(L) = X + jY, exactly in 34 bits. X and Y are normalised by an
average of P, which keeps the loop gain within a factor of two at any
signal level.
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
cycle per symbol. At the AGC level its amplitude is about 2970 on the
alternating preamble and 1600 on random data. The normalisation divides by a
power of two only, so the amplitude falls with the square of the level
until Q crosses a power of two, where s drops by one and the amplitude
doubles. On the preamble it therefore lies between 2100 and 4110 at any
level, with the step 1.6 dB below the AGC level
(``python3 dv/model/timing_amplitude.py``, levels 0 to -3 dB in 0.1 dB
steps). On random data e also carries
self-noise, about 390 rms at the zero crossings and 1500 rms at the peaks,
which the narrow pair keeps small at the crossings because its lobes lie
mostly in the roll-off band.

6.3 Loop and NCO
----------------

The NCO phase theta is 24 bits, unsigned, in units of 2^-24 cycle, and one
cycle is one symbol. The integrator I is 24 bits, signed, in units of 2^-32
cycle per 4-sps sample. Each sample updates them, in this order, as

    I' = sat_24(I + ei 2^ki),
    T  = theta + 2^22 + ep 2^kp + floor(I' / 2^8),
    theta' = T mod 2^24,   wrap' = (T >= 2^24),

where the proportional error ep and the integral error ei are both e of
section 6.2 except that

* ep is zero for a sample with ``s_est_settle`` or ``s_est_valid``,
* ei is zero for a sample with ``s_est_busy`` or ``s_est_valid``.

kp and ki are those of the mode listed below. The tracking gains apply to a
sample whose tag has TRACK and to a sample without ``s_est_busy``, and the
acquisition gains to the others. The sum T is never negative. The rotation
keeps the magnitude of Xn + jYn, so the magnitude of e is at most 23170.
The magnitude of e 2^kp then stays below 2^22 - 2^15, and floor(I' / 2^8)
is at least -2^15.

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

While the estimator waits (WAIT and SOLVE) the loop runs on its
proportional path alone at the acquisition gain, so a burst that brings no
estimate is still timed over its preamble. The REACQ or clear that starts
WAIT zeroes I, and I stays zero there. The integrator is held because on
noise alone the error has no restoring force, so a running I would drift
towards its limit, and a burst without an estimate would carry that drift
into tracking as a static timing error (section 10.4). While the estimate
settles both paths are held, so the NCO runs at its nominal step. The sample
with ``s_est_valid`` takes theta0 of ``s_est_theta`` in place of the theta
of its row, with wrap cleared, I = 0 and ep = ei = 0, and updates it as
above. The loop therefore starts within about 0.05 symbol of the symbol
centre and only tracks, at the tracking gains from the end of SETTLE. The
acquisition gains would let the leakage of a strong neighbour into the
narrow pair move the timing within the frame (section 10.4).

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
Only one sample in four leaves the unit, so the CLIP of an output is the OR
of the side CLIP over every sample of the channel since its previous output,
the sample itself included. The timing row keeps this OR in one bit, which a
clear zeroes and every output clears.
A symbol strobed on a sample with ``s_est_settle`` leaves as zero, with its
tag and side band and with SETTLE set in the side band, so that the decision
PLL does not follow the mix of samples from before and after the carrier
estimate of section 4.4. SETTLE restarts the PLL (section 7.1) and the
search timer of the frame synchronizer (section 8.3). SETTLE is a new bit of
the side band, low on every other symbol.

6.5 Reset values and state
--------------------------

A clear starts the sample from a row of zeros: theta, wrap, I, Q, the three
matched-filter outputs, the two earlier FLL corrections and the CLIP OR. A
REACQ zeroes theta, wrap, I and the earlier corrections and keeps the
matched-filter outputs, Q and the CLIP OR. The timing bank row holds these
fields, 206 bits (theta 24, wrap 1, I 24, Q 24, the matched-filter outputs
6 x 16, the corrections 2 x 18 and the CLIP OR 1), unchanged by the timing
preset. TRACK selects the tracking gains of the timing loop and holds the
FLL for the sample that carries it (sections 4.2 and 6.3).

6.6 Measured behaviour
----------------------

The unit testbench drives 9.6 kbaud signals at the AGC level with a random
initial timing and carrier phase, either as filter outputs built from the
responses of section 5 or through the filter array itself. The FLL cases
drive derotator input beats through the derotator, decimator, filter array
and this unit, with the loop closed through the history. They hand the unit
a carrier estimate 0.02 Rs off the offset at sample 40 (busy before it,
SETTLE for the 21 samples after it). The lock and relock cases present the
estimator in WAIT (``s_est_busy``) from the clear up to symbol 32 and from a
REACQ up to TRACK, and idle otherwise, as after an estimate that leaves the
loop's timing and carrier as they are. The integer cases compare every
output and history row with a model of sections 4.2, 4.4.5 and 6 that is
written from the formulas. The results are listed below. They come from the
tests of ``dv/unit/fll_timing/tests.list`` (``make test-unit
ONLY=fll_timing``), and the figures over many seeds from the same tests run
by ``tools/run_tests.py`` with seeds 1 to 200, or 1 to 400 for the relock on
random data.

=======================================  =================================
Case                                     Result
=======================================  =================================
Preamble lock, +-100 ppm, no noise       Within 24 symbols, then eye
                                         opening 0.91 to 0.99 of the mean
                                         in 200 seeds (bound 0.5)
Preamble lock with the estimator in      Within 24 symbols, then eye
WAIT throughout, +-100 ppm, no noise     opening 0.77 to 0.96 of the mean
                                         in 200 seeds (bound 0.5)
Symbol count, 11,900 symbols, +-100 ppm  Equal to the symbols sent, within
                                         one
Filter array, Es/N0 10 dB, +-100 ppm     One symbol error in about 190,000
                                         symbols over 48 seeds and no slip
FLL correction through the filter array  Sign of the offset, mean within
                                         about 10 % of the slopes of 6.1,
                                         zero with TRACK
Estimate and FLL, +-1.2 and +-2.4 kHz,   Word zero up to the estimate and
no noise                                 equal to it through SETTLE. The
                                         FLL leaves 0.19 to 0.23 of the
                                         residual over the last 40 of 240
                                         symbols (bound 0.6)
Estimate and FLL, Es/N0 10 dB            Error 105 to 265 header units rms
                                         after SETTLE (bound 600)
Integer model, 13,600 samples with       Every symbol, side band and
clears, REACQ, WAIT of up to 500         history row equal
samples, estimates, SETTLE, TRACK and
random full-scale words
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
even when its own symbol did not reach the PLL. A symbol with SETTLE set in
the side band (section 6.4) leaves every field at zero after it, so the
first clean symbol after the carrier estimate starts the loop from its reset
state. The PLL takes such a symbol as zero, whatever its value, so it
leaves with ``m_bit`` 0, ``m_soft`` 0, ``m_lock`` 0, ``m_snr`` 0, ``m_freq``
equal to the side FREQ and no slip.

===========  ===============================  ================================
State        Unit and range                   Meaning
===========  ===============================  ================================
phi          2^-24 turn, wraps                Loop phase
F            2^-24 turn per symbol,           Frequency integrator
             -2^21 to 2^21 - 1
A            LSB, 2 fraction bits, 18 bits    Average of abs(Re y)
N            LSB, 4 fraction bits, 20 bits    Average of the magnitude of y
M            LSB, 4 fraction bits, signed     Lock metric
LOCK         1 bit                            Lock state
V            LSB^2, 32 bits                   EVM average
R            LSB, 3 fraction bits, 19 bits    Reference of the EVM deviation
H            1 bit                            Hold of the symbol after an
                                              outlier
n            0 to 511, saturating, 31 before  Symbols since the last restart
             sync found (TRACK low)
r            2^-16 turn, wraps                Slip reference
P, Q         8 LSB, 2 fraction bits, signed,  Turn average of the folded
             16 bits each                     square (section 7.2)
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
3. Phase error. The error is scaled by the amplitude of the symbol, so
   that the loop gain does not depend on the level at the PLL. With
   h = min(4, floor(log2(n + 1))) and
   mag(y) = max(abs Re y, abs Im y) + floor(min(abs Re y, abs Im y) / 2),
   the magnitude average is updated first:

       N <- N + (mag(y) - N) 2^-h,

   so the first symbol after a restart loads it. With q the position of the
   leading one of floor(N) and r the 3 bits below it (zeros where floor(N)
   has fewer), the error is

       e = sat_16(floor(d Im y R(r) 2^(4 - q))),

   R(r) = round(256 / (1 + (r + 0.5) / 8)), which is 241, 216, 195, 178,
   164, 152, 141 and 132 for r = 0 to 7. For q below 4 the factor
   2^(4 - q) is a left shift. e is 4096 times the sine of the phase error,
   within 6 %, and mag() reads up to 11.8 % high on a symbol off the axes.
   e is zero when floor(N) is zero.
4. Loop update. The integrator is updated first and saturated to its range,
   then the phase:

       F <- F + KI e,     phi <- phi + KP e + F.

   KP and KI are ``PLL_KP`` and ``PLL_KI``, with the acquisition values while
   the tag's TRACK is low and the tracking values while it is high.

   The first symbol after a restart (n = 0) instead sets the start phase,
   half the angle of x^2 in (-90, 90] degrees, and leaves F at zero. A burst
   received with zero carrier phase therefore starts at phase 0 and keeps
   the polarity it was sent with. x is first turned into the right half
   plane: it is negated when Re x < 0, or Re x = 0 and Im x < 0. Twelve
   CORDIC steps in vectoring mode then give the angle, with X_0 and Y_0 the
   components of the turned x and Z_0 = 0. For i = 0 to 11, with d = +1 when
   Y_i >= 0 and -1 otherwise,

       X_(i+1) = X_i + d floor(Y_i / 2^i),
       Y_(i+1) = Y_i - d floor(X_i / 2^i),
       Z_(i+1) = Z_i + d a_i,

   where a_i = round(2^24 atan(2^-i) / (2 pi)), which is 2097152, 1238021,
   654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215, 2608 and 1304.
   phi is set to Z_12 modulo 2^24, and to 0 when x is 0.
5. Averages. The first symbol after a restart leaves A, R, V, M and H at
   zero, and the next one loads A, R and V directly. With
   g = min(8, floor(log2(n))) for n >= 1 and the EVM sample

       s = (abs(Re y) - floor(R_old))^2 + (Im y)^2,

   where R_old is R before this symbol, the averages are updated as

       A <- A + round((abs(Re y) - A) 2^-g),
       R <- R + (abs(Re y) - R) 2^-min(3, g),
       V <- V + round((s - V) 2^-g),
       M <- M + ((abs(Re y) - abs(Im y)) - M) / 16  (LOCK_ALPHA).

   round() is to the nearest unit of the stored value, 2^-2 LSB for A and
   1 LSB^2 for V, with halves rounded up. In the stored units this is
   floor((d + 2^(g - 1)) / 2^g) for g >= 1, d the difference in those
   units. The sample of the loading symbol (g = 0) is (Im y)^2 alone,
   because R_old is still zero and the sample would otherwise hold the
   whole symbol power. The difference abs(Re y) - floor(R_old) is limited
   to -65535 to 65535 and s to 2^32 - 1.

   From n = 8 on, a symbol with s > 6 V_old is an outlier. An outlier and
   the symbol after it are held: they leave R and V unchanged, and A too
   when abs(Re y) <= floor(R_old), while M is updated as usual. H is set by an outlier and cleared by every other
   symbol, and a symbol is held when it is an outlier or H was set before
   it. Every symbol then sets n <- min(n + 1, 511) while the tag's TRACK is
   high and n <- min(n + 1, 31) while it is low.

   The deviation is taken from R, which follows the level at the PLL within
   about 8 symbols, because the level of the data symbols can differ from
   that of the preamble by several percent. A deviation from A, which
   averages the whole burst, would add the square of that step to every
   data symbol of a short frame. The outlier test keeps disturbed symbols
   out of the averages, such as those whose samples were blanked or whose
   strobe came a quarter symbol off. The matched filter spreads a blanked
   stretch of up to 8 beats over the symbols on either side of it, and both
   sides are disturbed alike. The symbols at its centre exceed 6 V, and the
   symbol after them, which can read 3 to 7 V, is held with them. The
   symbol before the first outlier can read 3 to 6 V as well, but it is
   processed before the outlier is seen, so it enters V. A is held as well
   where abs(Re y) of such a symbol is low, but it follows a rise of the
   level, so a symbol that reads high once moves A by its share alone. A
   lasting step of the level by more than about a quarter at 20 dB Es/N0,
   without a restart, makes every later symbol an outlier and holds R and V
   until the loop restarts. A fall of the level also holds A, and LOCK is
   then lost, as after the end of a burst. On Gaussian noise one symbol in
   about 400 (e^-6) is an outlier, so one in about 200 is held with the
   symbol after it, and V reads about 2 % low.

   The limit of n before sync found gives the averages a time constant of
   16 symbols until the frame is found. When a burst's preamble brings no
   restart, because its carrier estimate landed on the noise ahead of it,
   about 5 % of that noise is left in A and V after the 48 symbols of
   preamble and sync word, where a count running on would keep most of it
   to the end of a short frame. In the PLL's unit testbench, 5 of 160
   frames of 64 symbols at 7 dB Es/N0 read 3.25 to 3.75 dB low after 100
   symbols of noise alone without a restart, against 1 of 160 without the
   noise. With the
   rounding, the widths of A and V move the SNR of a frame by 0.013 dB at
   most against exact averages, over 1,685 frames of 0 to 4 bytes
   (``python3 dv/model/run_snr.py --case short --runs 32 --bands 4,20
   --rounding``).
6. Lock. LOCK is set when M exceeds half of A (``LOCK_ON``) and cleared
   when M falls below a quarter of A (``LOCK_OFF``), with the updated M and
   A. In the stored units (A in 2^-2 LSB, M in 2^-4 LSB) the tests are
   M > 2 A and M < A. ``m_lock`` is the new LOCK.
7. SNR. With L(x) = 128 k + T(m) for an integer x >= 1, where k is the
   position of the leading one of x and m the six bits below it (zeros
   where x has fewer), and T(m) = round(128 log2(1 + (m + 0.5) / 64)),

       SNR = round((2 L(floor(A)) - L(V)) x 1541 / 2^14),

   limited to 0 to 255, is ``m_snr`` in 0.25 dB units (1541 / 2^14 is
   4 x 10 log10(2) / 128). It is 0 when floor(A) is 0, whatever V, and
   otherwise 255 when V is 0.
   The estimate is Es/N0 = A^2 / V, because V holds the noise of both
   components.
8. Slip. See section 7.2.
9. Frequency. ``m_freq`` = side FREQ + floor(F / 2^(10 + RATE)), modulo
   2^16. One LSB of F is 2^-24 turn per symbol, which is 2^-(10 + RATE)
   header units at 9600 / 2^RATE symbols per second.

The phase and integrator used to rotate a symbol are those left by the
previous symbol of the channel. The PLL hands each symbol on exactly 16
clocks after its input, with the tag and side band unchanged.

The loop gains normalised to radians per radian (Kp' = 2 pi 4096 KP,
Ki' = 2 pi 4096 KI) are listed below. They hold at any symbol amplitude.

================  =======  =======  =======  =====
Mode              Kp'      Ki'      Damping  BnT
================  =======  =======  =======  =====
Acquisition       0.393    0.0245   1.25     0.114
Tracking          0.098    0.0031   0.89     0.032
================  =======  =======  =======  =====

The noise bandwidth BnT is that of the continuous loop with the same gains.
The acquisition loop takes out the residual of the carrier estimate (up to
0.02 of the symbol rate, 7 degrees per symbol) within the preamble, and the
tracking loop keeps the phase jitter small at low Eb/N0 (section 10.2).

From a random phase with a frequency offset of up to 0.004 turn per symbol
(38 Hz at 9.6 kbaud) and Es/N0 of 10 dB, LOCK is set within 40 symbols of
the restart. The SNR estimate in tracking mode is within 1 dB of Es/N0 at
10 and 20 dB after 1200 symbols. At the end of a short frame the averages
have run over fewer symbols (g below 8), so the estimate is noisier. It
also reads low, because the EVM samples of the symbols before sync found
are 1.3 to 1.5 times the noise, against 1.2 to 1.35 times in tracking mode,
from the phase noise of the acquisition loop and the timing error at the
PLL's input. The start phase and the EVM sample of the loading symbol keep
the power of the first symbols out of V, which would otherwise hold a short
frame without noise near 20 dB. The noise of R raises V by about 3 %, so a
long frame reads about 0.1 dB lower than with an exact reference.

The model gives the header SNR errors below on frames of 0 to 4 bytes, 12
per channel and 20 to 60 symbols apart, on 96 channels per row, with Ps
from -40 to -20 dBFS and carrier and clock offsets spread over their
ranges (``python3 dv/model/run_snr.py --case short --runs 96``). Every
delivered frame is counted, CRC errors included, and Frames gives those
delivered of those sent. Fewer frames are delivered at 4 dB, below the
Eb/N0 of the acquisition target. Three frames at 4 dB read more than 3 dB
low, and two of them carry CRC errors (option ``--frames-out`` lists every
frame). Outside counts the frames beyond the bound of the interface
datasheet, section 6.4, for LENGTH 0 to 15 (-5 to +3 dB).

=====  ==========  =========  =========  ========  =========  =======
Rate   Es/N0 (dB)  Frames     Mean (dB)  Low (dB)  High (dB)  Outside
=====  ==========  =========  =========  ========  =========  =======
9.6    4 to 4.5    622/1152   -0.46      -2.92     +2.72      0
9.6    10          1152/1152  -0.53      -2.55     +1.53      0
9.6    19.5 to 20  1151/1152  -0.73      -2.76     +1.50      0
4.8    4 to 4.5    509/1152   -0.59      -5.01     +1.67      1
4.8    10          1152/1152  -0.55      -2.82     +1.70      0
4.8    19.5 to 20  1152/1152  -0.84      -3.04     +1.79      0
2.4    4 to 4.5    477/1152   -0.62      -3.62     +2.02      0
2.4    10          1151/1152  -0.57      -3.18     +1.52      0
2.4    19.5 to 20  1152/1152  -0.85      -3.04     +1.43      0
=====  ==========  =========  =========  ========  =========  =======

The three frames more than 3 dB low at 10 and 20 dB lie within 0.2 dB of
3 dB, at 3.5 to 3.8 standard deviations of their row, the spread of an
average over 50 to 80 symbols. One frame at 4.8 kbaud and 4 dB reads 5.01
dB low, just outside the bound.

With four blanked impulses of 6 beats at 30 dB above Ps in each payload of
eight 32-byte frames per channel, from the third byte on, at 9.6 kbaud and
15 dB Es/N0 with Ps from -35 to -25 dBFS, the model reads -0.41 dB on
average over 767 frames, -1.32 dB at worst
(``python3 dv/model/run_snr.py --case impulse --runs 96``). The same frames
without impulses read -0.30 dB on average and -1.26 dB at worst (option
``--impulses 0``). Frames of 32 bytes without impulses read -0.16 to
-0.47 dB on average at 4, 10 and 20 dB, -1.23 dB at worst
(``python3 dv/model/run_snr.py --case long --runs 24 --frames 4``).

7.2 Cycle slips
---------------

A cycle slip is a move of the phase error from one stable point of the
decision-directed loop to the next, half a turn away, after which every
decision is inverted. It happens when the carrier frequency changes inside a
frame by more than the tracking loop follows, and it is flagged on ``m_slip``
by either of two tests, only in tracking mode.

The first test watches the averaged square of the symbol, which is free of
the data and turns with twice the phase error. With u = abs(Re y) - abs(Im y)
and v = min(abs(Re y), abs(Im y)), negated when exactly one of Re y and Im y
is negative, the vector (u, v) lies in the quadrant of y^2. Every symbol
except the first after a restart updates

    P <- P + floor((4 floor(u / 8) - P) / 4),
    Q <- Q + floor((4 floor(v / 8) - Q) / 4),

with P and Q in units of 2 LSB (8 LSB and 2 fraction bits). A slip is
flagged when P is negative before and after the update and Q changes sign,
where zero counts as positive. The average (P, Q) has then crossed the
negative real axis, so the averaged phase error has passed a quarter turn.
The weight of 1/4 (``SLIP_TURN``) makes the flag follow the true slip by 1
to 3 symbols at a step of 0.03 of the symbol rate (section 10.6), well ahead
of the 16 symbols without lock of the timeout.

The second test flags a jump of the loop phase. The reference r follows the
phase that the integrator predicts and leaks towards the loop phase with a
time constant of ``SLIP_WINDOW`` symbols:

    r_p = r + floor(F / 256),   o = floor(phi x 2^16) - r_p  (signed, 16 bits).

It flags a slip when abs(o) > 2^14, a quarter turn. After a slip of either
kind, and at every symbol outside tracking mode, r is set to
floor(phi x 2^16). Otherwise r <- r_p + floor(o / 32). This test was the only
one of the earlier design. A real slip moves the loop phase more slowly than
the carrier, so the test rarely sees one, and it catches a sudden jump of
the loop phase instead.

The synchronizer aborts the frame on a slip and reacquires. The detection
covers the disturbances listed below, as measured on the model at 10 dB
Eb/N0 by ``make slip-model`` (section 10.6).

==================================  ==========================================
Disturbance inside the frame        Outcome
==================================  ==========================================
Frequency step up to 0.015 Rs       Followed without a slip. The phase error
                                    stays near 45 degrees long enough for a
                                    TIMEOUT in most frames
Frequency step of 0.02 Rs           A slip in about one frame in five, flagged
                                    ahead of the timeout in more than half of
                                    them
Frequency step of 0.03 Rs or more   Slips in every frame, flagged within 3
                                    symbols of the first slip at 0.03 Rs and
                                    within 26 symbols at 0.05 and 0.08 Rs
Two turns over 48 symbols           Slips in every frame, flagged within 13
                                    symbols
Noise alone, 4 to 6 dB Eb/N0        See section 10.6
==================================  ==========================================

Note that a phase step is not a slip. The decisions cannot tell a step
between a quarter and a half turn from a smaller step the other way with
inverted data, so the loop settles on the nearer stable point and the rest
of the frame is inverted without a slip being seen. A step of exactly half a
turn leaves the phase error unchanged and is not seen at all.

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
sync word is found, the side SQ is open and the tag's CFGPEND is low.
``s_lock`` does not gate sync found, because the dotting run already shows
that the decisions are right, and LOCK, whose metric averages over 16
symbols, would wait for about 16 clean symbols. LOCK keeps its part in the
frame timeout (section 8.2), the slip logic and the status. An inverted match sets INV for the frame, and every later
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

CLIP is set when the side CLIP is set at any symbol after sync found, up to
and including the last CRC bit. The side CLIP of a symbol covers every 4-sps
sample since the previous symbol (section 6.4), so CLIP covers any 4-sps
sample of the symbols from the one after sync found to the last CRC bit.
These are the input beats after the beat of sync found up to the beat of the
last CRC bit. The side CLIP of the sync-found symbol is left out, because it
covers beats ahead of sync found.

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
at a symbol with the side SQ open, D(n) set or the side SETTLE set. A search
ends at sync found, or at a search timeout, when the channel returns to
idle. A frame ends at END or ABORT. ``STATUS.BUSY`` is the state after the
symbol, and is high unless the channel is idle. As in the PLL, a symbol
whose tag GEN differs from the GEN stored with the row is processed from the
reset state.

A search in which a symbol had SETTLE set is settled. The row keeps this as
one bit, set with SETTLE and cleared when a search starts without it. The
search times out at the first symbol n that meets the condition listed
below, where S is the last symbol of the search with SETTLE set and d the
last symbol with D(n) set. A symbol with sync found or D(n) set never times
out, so sync found at the symbol that would time out starts the frame and
raises TRACK alone.

=============  ============================================================
Search         Timeout at symbol n
=============  ============================================================
Not settled    127 symbols after the first symbol of the search or after d,
               whichever is later
Settled        n >= S + 2R and n >= d + 18
=============  ============================================================

Counting from the last D(n) and SETTLE keeps the timeout out of a preamble
that has formed a dotting run or brought a carrier estimate. Without the
count from SETTLE, a search that noise opened ahead of the burst could time
out just after the estimate, and its REACQ would clear the frequency word
halfway through the preamble.

A settled search follows a carrier estimate, which the estimator keeps in
IDLE until a clear or a REACQ (section 4.4.2). On a preamble the run
restarts at S + 1 at the latest, so D(n) is set by S + R. A decision error
at S + j, for j from 1 to R, sets c = 1 at S + j and S + j + 1, and D(n) is
then set at S + j + R. Errors among the first R symbols after S therefore
delay D(n) to S + 2R at the latest, where it keeps the search alive. A sync
word ends at most 18 symbols after the last symbol with D(n) set (section
8.1). The settled bound thus loses a frame only when a decision error
follows S + R and comes before D(n), which takes a second error after one
among the first R symbols. An estimate taken on anything else, such as a
burst under the squelch, a burst whose sync word is not found, the payload
of a frame aborted at its length byte, or noise, is followed by a REACQ at
S + 2R, or 18 symbols after the last dotting symbol that the burst brought
when that is later. The estimator then restarts in WAIT, in time for the
preamble of a burst that follows (section 8.5).

The row keeps one search timer, which reads k at the k-th symbol after the
symbol that last loaded it. It is loaded at the first symbol of a search, at
every symbol with SETTLE set and, in a search that is not settled, at every
symbol with D(n) set. A search that is not settled times out at k = 127. A
settled search times out at k >= 2R when the flags D(n - 17) to D(n) are all
clear, because the flags of section 8.1 span the 18 symbols after d.

A search timeout raises REACQ only when the search is settled. Any other
search ends quietly, because the estimator is then still in WAIT, the
frequency word is zero and the timing loop runs at its nominal step, so a
REACQ would restore nothing. It would only take 8 beats to arrive and could
meet an estimate that lands in the meantime, which it would discard
(section 4.4.2).

At most one event is sent per symbol, with ``ev_index`` = tag IDX and
``ev_gen`` = tag GEN. The events are listed below in order of priority.

=========  ====================================================================
Event      Condition
=========  ====================================================================
CONFIG     Tag CFGPEND set and the channel idle after the symbol. It is sent
           at every such symbol until the change takes effect.
REACQ      END, an abort other than CLEAR, the timeout of a settled search,
           ``s_slip`` high in any state, or an owed REACQ
TRACK      Sync found
=========  ====================================================================

A REACQ raised at a symbol whose tag has CFGPEND set is owed. CONFIG
outranks it at that symbol, and a CONFIG pending in the event store
outranks a later REACQ (the architecture document, section 5). When a
write cancels the change, that CONFIG is dropped without a clear, and the
REACQ would be lost with it. An owed REACQ is therefore sent again at every
symbol outside a frame with CFGPEND low and no sync found, until a symbol
whose tag carries REACQ. Sync found and every clear also discharge it,
because the frame raises its own REACQ at END or ABORT and a clear restarts
every unit. The row keeps the owed REACQ in its INV bit, which only a frame
uses. A REACQ sent again can apply twice, 4 beats apart at 9.6 kbaud, when
its event reaches the store after the first has applied, which is harmless
because the estimator is still in WAIT.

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
starts per symbol in search, with the squelch open, is therefore

    P = 2 N(E) / 2^16 x 2^-(R - 1).

With the reset values R = 8 and E = 1 this is 4.05e-6, or 0.41 per 100,000
symbols, so the limit of one false start per 100,000 noise symbols holds even
with the squelch open all the time, as on a channel whose noise lies above
-SQ_LEVEL, and without LOCK. The rate per 100,000 symbols for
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

The limit holds without the squelch for E = 0 at any R, E = 1 with R >= 7,
E = 2 with R >= 10 and E = 3 with R >= 13. A false start that passes the
length byte (65 in 256) keeps the channel in a frame, where no other frame
can start, until its CRC fails.

The rules cost little on real frames. A frame is lost by them only when a
decision error falls among the last R preamble bits other than the last two,
or more than E errors fall in the sync word. At the bit error rate of 3.9e-6
of coherent BPSK at 10 dB Eb/N0 this is below 1e-4 of frames.

The false-start tests count the starts over 200,000 random decisions with
the squelch held open, for the reset values (at most 5 allowed, 0.81
expected) and for R = 4, E = 2 and R = 6, E = 3, where the count must lie
within four standard deviations of P times the symbols spent searching.

8.5 Bursts behind a burst that starts no frame
----------------------------------------------

The bounds of section 8.3 were measured with the reference model on pairs of
bursts on one channel, 200 pairs per case and rate, by
``python3 dv/model/pairs_model.py``. The first burst of a pair starts at
symbol 40 and starts no frame, or a frame that is delivered, and the second
is a good frame with a 4-byte payload. Each burst has its own carrier offset
within +-2.4 kHz and clock offset within +-100 ppm. Unless stated otherwise,
both bursts are at -30 dBFS with noise for 20 dB Es/N0, so the squelch is
open on the noise. The cases are listed below, with the gap from the last
symbol of the first burst to the first symbol of the second.

=================  ===================================================  ========
Case               First burst                                          Gap
=================  ===================================================  ========
Sync word 0x22DB   Preamble, 0x22DB in place of the sync word, 6        10 to 50
                   random bytes
Length 0xA0        Frame whose length byte reads 0xA0, with its         10 to 50
                   32-byte payload and CRC
Under the squelch  Good frame at -45 dBFS with SQ_LEVEL 35, the         20 to 60
                   second burst at -25 dBFS
Two sync errors    Frame with two sync-word errors against SYNC_ERR 1,  40
                   no noise
Delivered frame    Good frame, 28.8 dB Es/N0                            23
None               No first burst, no noise                             40
=================  ===================================================  ========

The share of second frames delivered and the lowest header SNR among them
are listed below, as designed and with every search timing out 127 symbols
after its last restart.

=================  ====  =========  ========  ==========  ===========
Case               Rate  Delivered  Lowest    Without     Lowest SNR
                         (%)        SNR (dB)  bounds (%)  (dB)
=================  ====  =========  ========  ==========  ===========
Sync word 0x22DB   9.6   100.0      17.5      51.0        6.8
Sync word 0x22DB   4.8   100.0      17.6      30.0        9.2
Sync word 0x22DB   2.4   99.0       17.9      16.0        6.4
Length 0xA0        9.6   99.5       11.1      95.0        11.1
Length 0xA0        4.8   99.0       17.6      47.0        1.3
Length 0xA0        2.4   99.0       17.6      38.5        2.8
Under the squelch  9.6   100.0      22.7      59.5        2.8
Under the squelch  4.8   100.0      22.3      43.0        4.3
Under the squelch  2.4   100.0      21.8      31.0        2.9
Two sync errors    9.6   100.0      30.6      53.5        22.6
Two sync errors    4.8   100.0      27.4      30.0        18.4
Two sync errors    2.4   100.0      24.3      12.0        15.1
Delivered frame    9.6   100.0      23.7      100.0       23.7
Delivered frame    4.8   100.0      24.3      100.0       24.3
Delivered frame    2.4   100.0      24.3      100.0       24.3
None               9.6   100.0      29.7      100.0       29.7
None               4.8   100.0      30.1      100.0       30.1
None               2.4   100.0      23.9      100.0       23.9
=================  ====  =========  ========  ==========  ===========

With the bounds, every case meets the target of 99 %. At most 2 pairs in
200 are lost behind a length abort or a false sync word. The acquisition of
section 10.1 was measured again with the bounds on 500 bursts at 9.6 kbaud
and 250 each at 4.8 and 2.4 kbaud. All were delivered, with lock times
(median and 90th percentile) of 32 / 35, 30 / 33 and 31 / 34 symbols. The
search timeout case of section 10.5, on 250 bursts, delivered 100.0 % with
no estimate lost to a REACQ. The bounds only end searches earlier, so the
false-start rates of section 8.4 still hold. On the noise of section 10.3
the model made 6 frame starts and 1 carrier estimate in 1,200,000 symbols
with the bounds, as without them.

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
``AGC_DROP_RUN``    8                Unblanked beats in a row with
                                     16 x < P that reload P
``BLANK_FACTOR``    2^4              Impulse threshold over P
``BLANK_FLOOR``     4                Smallest P of the impulse threshold,
                                     -63 dBFS
``BLANK_HOLD``      2                Beats blanked after the last beat over
                                     the threshold
``AGC_STEP_RUN``    8                Blanked beats in a row after which a
                                     beat over the threshold is a step that
                                     loads P, acquisition mode only
``SQ_LEAK``         2^-6             In-band power average coefficient, per
                                     4-sps sample
``EST_LEAK``        2^-4             Carrier estimator sum coefficient, per
                                     4-sps sample
``EST_COUNT``       24               Samples in WAIT before an estimate
``EST_POWER``       256              Smallest P of an estimate
``EST_HOLD``        16               Symbols without an estimate after P
                                     rises from below ``EST_POWER``
``EST_RISE``        2                Largest P over its slow reference R
                                     for an estimate. R has the coefficient
                                     2^-6 per 4-sps sample
                                     (``EST_REFERENCE_LEAK``)
``EST_COHERENCE``   9/16, 12/16      Smallest abs(C4) and abs(C16) over P,
                                     4.8 and 2.4 kbaud, and 9.6 kbaud
``EST_LINE``        4/16             Smallest abs(T) over P at 9.6 kbaud,
                                     no test at the other rates
``EST_SETTLE``      22, 21           Samples blanked after an estimate, 4.8
                                     and 2.4 kbaud, and 9.6 kbaud
``FLL_SCALE``       2^-13            Error scaling, narrow pair
``FLL_GAIN_ACQ``    2^-3             Acquisition gain, after the estimate,
                                     before the division by D of section 6.1
``FLL_GAIN_TRACK``  0                Tracking gain, the FLL is held
``FREQ_LIMIT``      6144             Frequency word limit (3.6 kHz), header
                                     units
``TIM_KP``          2^-17, 2^-21     Timing loop proportional gain, cycle per
                                     LSB of e, acquisition and tracking
``TIM_KI``          2^-30, 2^-32     Timing loop integral gain, cycle per
                                     sample per LSB of e, acquisition and
                                     tracking
``PLL_KP``          2^-16, 2^-18     PLL proportional gain, turn per LSB of
                                     e, acquisition and tracking
``PLL_KI``          2^-20, 2^-23     PLL integral gain, turn per symbol per
                                     LSB of e, acquisition and tracking
``LOCK_ALPHA``      1/16             Lock metric average coefficient
``LOCK_ON``         0.5              Lock threshold, M over A
``LOCK_OFF``        0.25             Unlock threshold, M over A
``SLIP_WINDOW``     32               Time constant of the slip reference,
                                     symbols
``SLIP_TURN``       1/4              Weight of the turn averages P and Q
==================  ===============  =========================================

9.1 Context per channel
-----------------------

The context rows that this algorithm defines are listed below with their
fields in bits. The microarchitecture document, section 4, lists every bank
of the design and the total per channel.

==========  =====  ============================================================
Bank        Bits   Fields
==========  =====  ============================================================
agc         61     P (32), low-beat or stretch sum (23) and count (3), hold
                   count (2), stretch flag (1)
burst       63     B (27), squelch (1), A (16), B2 (19)
freq_est    251    C1, C4, C16 and T (192), P (23), count (5), state (2),
                   SOLVE and SETTLE step or h (5), guard (1), R (23)
timing      206    Section 6.5
pll         219    phi (24), F (22), A (18), N (20), M (21), LOCK (1), V (32),
                   n (9), r (16), P and Q (32), R (19), H (1), GEN (4)
sync        96     State (3), bit history (18), dotting run (4), dotting
                   flags (18), search timer (7), lost count (5), bit
                   count (4), byte index (7), length (7), CRC (16), INV or
                   owed REACQ (1), CLIP OR (1), settled (1), GEN (4)
==========  =====  ============================================================

The burst row is that of the default parameters of section 3.4.

The side band is 27 bits wide with SETTLE, and between the AGC and the
filter array its RSSI field carries the gain code G. The filter array hands
four band-limited samples to the estimator and two of them and b of
section 3.4 to the burst detector (100 bits of wiring, no storage).

10 Model results
================

The reference model follows sections 1 to 9 in floating point, without the
word lengths, tables and rounding of the RTL, and runs bursts from the
channel synthesizer. Each burst follows a stretch of noise of 16 to 200
symbols, with a random timing and carrier phase, at -25 dBFS with the
squelch at its reset level (SQ_LEVEL 60), so the squelch is open on the
noise ahead of the burst. Every figure in this section was measured by
``make demod-model``.

Nine configurations are compared. The first is the design as described in
sections 3 to 9. The second is the description before the acquisition was
revised: the carrier window of 16 symbols aligned on the wide-band squelch,
six settling symbols, the PLL gain set by the input level and sync found
waiting for LOCK. The next four each take one measure back from the design:
the timing preset of section 4.4.3, the amplitude normalisation of section
7.1, the release of sync found from LOCK (section 8.1), and the FLL in
acquisition at its former gain with the wide pair at 4.8 and 2.4 kbaud. The
seventh and eighth take the band limit of section 4.4.1 away at 9.6 kbaud,
and hold SETTLE until the filters contain only corrected samples (36 samples
at 9.6 kbaud and 37 at the other rates, section 4.4.2). The ninth restores
the loop gating of the earlier design: the timing loop held while the
estimator is busy, its acquisition gains until TRACK, and the FLL tracking
at its acquisition gain (sections 4.2 and 6.3). The model delivers REACQ and
TRACK events 8 beats after the symbol that raised them, as the event store
does, and a symbol takes SETTLE from the sample that strobes it (section
6.4).

10.1 Acquisition
----------------

The share of bursts delivered, in percent, is listed below with 4-byte
payloads at 10 dB Eb/N0, carrier offsets uniform over +-2.4 kHz with every
tenth burst at one of the extremes, and clock offsets uniform over +-100
ppm. The lock time in parentheses is the median and the 90th percentile, in
symbols from the first preamble symbol to LOCK.

====================  ======  ===============  ===============  ===============
Configuration         Bursts  9.6 kbaud        4.8 kbaud        2.4 kbaud
====================  ======  ===============  ===============  ===============
As designed           1000    100.0 (32 / 35)  100.0 (31 / 34)  100.0 (31 / 35)
Previous description  300     54.7 (35 / 59)   36.0 (32 / 61)   40.0 (33 / 67)
No timing preset      300     100.0 (32 / 35)  99.7 (31 / 34)   100.0 (31 / 35)
PLL not normalised    300     97.7 (25 / 42)   96.7 (24 / 42)   92.7 (23 / 40)
Sync found on LOCK    300     100.0 (32 / 35)  100.0 (31 / 34)  100.0 (31 / 34)
FLL acquisition gain  300     97.7 (32 / 36)   85.0 (31 / 35)   96.0 (31 / 35)
No band limit         300     100.0 (30 / 33)  100.0 (31 / 34)  100.0 (31 / 34)
Settle 36 and 37      300     100.0 (36 / 39)  100.0 (34 / 38)  100.0 (35 / 38)
Loops as before       300     100.0 (32 / 35)  100.0 (31 / 34)  100.0 (31 / 34)
====================  ======  ===============  ===============  ===============

The design meets the target of 99 % of frames acquired from the 32-symbol
preamble at every rate, with 100.0, 100.0 and 100.0 % at 9.6, 4.8 and 2.4
kbaud.

The carrier estimates of the design are listed below, from the same bursts.
The landing is the symbol of the burst, counted from the first preamble
symbol at the input, at which the estimate leaves the estimator. The error
is the carrier offset left after the estimate, in units of the symbol rate,
over the bursts whose estimate took the right whole turn. Wrong turn counts
the estimates more than half a symbol rate off.

====  ==============  ====  ====  ====  =========  ======  ======  ==========
Rate  Landing median  90th  99th  Max   Error rms  99th    Max     Wrong turn
====  ==============  ====  ====  ====  =========  ======  ======  ==========
9.6   10.0            11.9  14.7  16.5  0.0059     0.0171  0.0277  0
4.8   7.9             9.1   10.8  11.9  0.0080     0.0196  0.0253  0
2.4   8.0             9.8   11.1  12.7  0.0082     0.0216  0.0316  0
====  ==============  ====  ====  ====  =========  ======  ======  ==========

The delay from the beat that carries the centre of the last sync symbol to
the TIMESTAMP beat is 4.48 symbols on average (4.20 to 4.73) over the
delivered bursts of the design.

10.2 Bit error rate
-------------------

The bit error rate over the payloads of delivered 64-byte frames is listed
below, 200 frames per point, next to coherent BPSK and the requirement's
limit (theory at 1 dB less Eb/N0). At the extremes the bursts take the four
combinations of +-2.4 kHz and +-100 ppm in turn, and points with fewer than
8,000 bits are not judged.

====  ====================  ========  ========  ========  ========  ======
Rate  Offsets               Eb/N0 dB  Theory    Limit     Model     Bits
====  ====================  ========  ========  ========  ========  ======
9.6   0 Hz, 0 ppm           4         1.25e-02  2.29e-02  1.42e-02  59392
9.6   0 Hz, 0 ppm           6         2.39e-03  5.95e-03  2.61e-03  95232
9.6   0 Hz, 0 ppm           7         7.73e-04  2.39e-03  1.18e-03  100352
9.6   0 Hz, 0 ppm           8         1.91e-04  7.73e-04  2.93e-04  102400
9.6   +-2.4 kHz, +-100 ppm  4         1.25e-02  2.29e-02  1.45e-02  13824
9.6   +-2.4 kHz, +-100 ppm  6         2.39e-03  5.95e-03  2.85e-03  65536
9.6   +-2.4 kHz, +-100 ppm  7         7.73e-04  2.39e-03  7.79e-04  91136
9.6   +-2.4 kHz, +-100 ppm  8         1.91e-04  7.73e-04  2.42e-04  99328
2.4   +-2.4 kHz, +-100 ppm  7         7.73e-04  2.39e-03  1.22e-03  93696
====  ====================  ========  ========  ========  ========  ======

All 9 judged points are within the limit.

10.3 False starts and squelch
-----------------------------

On 48 channels of noise alone at -40 dBFS at 9.6 kbaud, with the squelch
open (SQ_LEVEL 60) and the reset values of DOT_RUN and SYNC_ERR, the design
made 4 frame starts in 1,200,000 symbols, 0.33 per 100,000 symbols against
the limit of 1. The carrier estimator gave 1 estimates on the same noise.

The squelch was measured on 100 channels per rate. The in-band RSSI of noise
alone at the level of a 10 dB Eb/N0 burst at -25 dBFS was read first, and
SQ_LEVEL was then set 3 dB above it. The share of the noise samples with the
squelch open and the symbol of the preamble at which the squelch opened on
such bursts are listed below.

====  ===============  =================  =============  =============  =============
Rate  Noise RSSI dBFS  Open on noise (%)  Bursts opened  Median symbol  Latest symbol
====  ===============  =================  =============  =============  =============
9.6   -33              0.0000             100 of 100     3.8            7.3
4.8   -33              0.0000             100 of 100     3.4            8.3
2.4   -33              0.0000             100 of 100     4.6            15.3
====  ===============  =================  =============  =============  =============

10.4 Adjacent channels
----------------------

Each burst of this test has a neighbour 12.5 kHz above or below it, in turn,
behind the channelizer's filter (pass band to 7.5 kHz, stop band from 11
kHz). The neighbour sends random data or an endless alternating preamble, at
the level of the burst or 10 dB above it, at the rate of the burst or at 9.6
kbaud. The bursts are those of section 10.1, 100 per case. The share
delivered and the bursts that brought no estimate are listed below.

================  ====  =========  ========  ========  =============  ===========
Configuration     Rate  Neighbour  Its rate  Level dB  Delivered (%)  No estimate
================  ====  =========  ========  ========  =============  ===========
As designed       9.6   data       9.6       +0        100.0          0
As designed       9.6   data       9.6       +10       68.0           23
As designed       9.6   preamble   9.6       +0        44.0           25
As designed       9.6   preamble   9.6       +10       11.0           28
As designed       4.8   data       4.8       +0        100.0          0
As designed       4.8   data       4.8       +10       100.0          0
As designed       4.8   preamble   4.8       +0        100.0          0
As designed       4.8   preamble   4.8       +10       100.0          0
As designed       4.8   data       9.6       +10       39.0           1
As designed       2.4   data       2.4       +0        100.0          0
As designed       2.4   data       2.4       +10       100.0          0
As designed       2.4   preamble   2.4       +0        100.0          0
As designed       2.4   preamble   2.4       +10       100.0          0
As designed       2.4   data       9.6       +10       100.0          0
No band limit     9.6   data       9.6       +0        99.0           0
No band limit     9.6   data       9.6       +10       10.0           0
No band limit     9.6   preamble   9.6       +0        1.0            3
No band limit     9.6   preamble   9.6       +10       0.0            100
FLL held          9.6   data       9.6       +0        100.0          0
FLL held          9.6   data       9.6       +10       68.0           23
FLL held          9.6   preamble   9.6       +0        47.0           24
FLL held          9.6   preamble   9.6       +10       11.0           28
Lobes to 8.4 kHz  9.6   data       9.6       +0        100.0          0
Lobes to 8.4 kHz  9.6   data       9.6       +10       58.0           23
Lobes to 8.4 kHz  9.6   preamble   9.6       +0        46.0           25
Lobes to 8.4 kHz  9.6   preamble   9.6       +10       10.0           27
================  ====  =========  ========  ========  =============  ===========

With a 9.6 kbaud neighbour 10 dB above a 9.6 kbaud burst, the band limit of
section 4.4.1 raises the share delivered from 10.0 to 68.0 % with random
data and from 0.0 to 11.0 % with a preamble. The target of 99 % is not
reached next to such neighbours in 4 cases, so the neighbour problem is not
yet solved: 9.6 kbaud with data at 9.6 kbaud +10 dB (68.0 %), 9.6 kbaud with
preamble at 9.6 kbaud +0 dB (44.0 %), 9.6 kbaud with preamble at 9.6 kbaud
+10 dB (11.0 %), 4.8 kbaud with data at 9.6 kbaud +10 dB (39.0 %). Random
data 10 dB above gives 68.0 % with the FLL held after the estimate and 58.0
% with a narrow pair of f0 0.625 and W 0.5, whose upper lobe reaches 8.4 kHz
at 9.6 kbaud and takes in the leakage. The rest of the loss lies in the
carrier estimate, which does not land on many of these bursts. A preamble
neighbour at 9.6 kbaud puts a tone at 7.7 kHz, which the band limit cannot
separate from the outer preamble tone of a burst at a 2.4 kHz offset (7.2
kHz).

The header SNR of 9.6 kbaud bursts beside a random-data neighbour at 9.6
kbaud 10 dB above is listed below, 600 bursts per row with 4-byte payloads
at 10 dB Eb/N0 without carrier or clock offset, after 16 to 200 symbols of
noise (``python3 dv/model/run_neighbour_snr.py --bursts 600 --genie --narrow
0.625,0.5,1`` prints the same rows). The burst, its noise and the neighbour
are also carried apart through the gain, derotator and filters of the
channel and interpolated at the strobes and phase of the PLL. Restarted
counts the delivered frames whose PLL restarted within the burst, with the
mean and worst SNR error in dB and the count outside +-3 dB, and Others the
rest. Leakage is the neighbour's power at the symbols and Phase the power of
the burst's own symbols in Q, both in dB relative to the noise, the median
over the restarted frames. Matched filter clean takes the matched filter's
input without the neighbour, and lobes to 8.4 kHz is the narrow pair of f0
0.625 and W 0.5.

====================  ======  =========  =====  =====  =======  ======  =======  =======  =====
Configuration         Frames  Restarted  Mean   Worst  Outside  Others  Outside  Leakage  Phase
====================  ======  =========  =====  =====  =======  ======  =======  =======  =====
No neighbour          600     600        -0.41  -1.89  0        0       0        none     -7.7
As designed           485     428        -0.56  -2.34  0        57      0        -27.6    -7.5
Matched filter clean  493     436        -0.53  -2.36  0        57      27       -27.6    -7.5
Loops as before       464     426        -0.68  -3.52  1        38      17       -27.6    -7.5
FLL held              484     427        -0.57  -2.36  0        57      0        -27.6    -7.4
Lobes to 8.4 kHz      484     428        -0.77  -3.29  2        56      0        -27.5    -6.9
Same, FLL held        484     428        -0.58  -2.38  0        56      0        -27.6    -7.4
====================  ======  =========  =====  =====  =======  ======  =======  =======  =====

The neighbour's leakage through the matched filter lies 28 dB below the
noise, and with the matched filter fed without the neighbour 0 of 436
restarted frames read outside the bound, against 0 of 428. The narrow pair
of section 5 leaves a phase error of -7.5 dB (-7.7 dB without a neighbour),
and the worst restarted frame reads -2.34 dB. With lobes to 8.4 kHz the
phase error is -6.9 dB and 2 of 428 restarted frames read outside the bound,
against 0 of 428 with the FLL held after the estimate. The 57 frames that
the PLL did not restart within the burst, because no carrier estimate landed
in it, read -2.20 to +1.01 dB, 0 of them outside the bound, and 0 carry CRC
errors, although the count limit of section 7.1 still leaves about 5 % of
the noise ahead of the burst in A and V at sync found. The timing loop runs
while the estimator waits (section 6.3), so such a burst is timed over its
preamble. With the loops as before, the timing loop held while the estimator
waited, the 38 such frames read -5.94 to -0.46 dB, 17 of them outside the
bound, because the PLL acquired the burst with the timing that the loop had
on the noise.

The header SNR and FREQ of 9.6 kbaud bursts with 32-byte payloads beside the
same neighbour are listed below, 1200 bursts per row at 10 dB Eb/N0 with Ps
drawn from -35 to -20 dBFS per burst. The burst's carrier lies u towards the
neighbour and the neighbour's lies u towards the burst from its own channel
centre, u drawn from 350 to 700 Hz per burst, so the two carriers are 11.1
to 11.8 kHz apart, and the clock offsets are drawn within +-100 ppm
(``python3 dv/model/run_neighbour_snr.py --case offsets --levels=-35,-20
--bursts 1200`` prints the first two rows). Every delivered frame is
counted. Mean, Low and High give the SNR error in dB and Outside the frames
beyond +-2 dB. Phase and Timing are the median power of the burst's own
symbols in Q and in I, relative to the noise, and FREQ the range of the
header FREQ less the offset sent, in Hz towards the neighbour. FLL tracking
tracks at the acquisition gain, Timing acquisition to TRACK keeps the
acquisition gains of the timing loop until TRACK, and Loops as before takes
both back and holds the timing loop while the estimator waits. The last two
rows take 600 bursts each after 2000 to 4000 symbols of noise alone, and
Timing integrator in WAIT lets the integrator of the timing loop run while
the estimator waits.

====================================  ======  =====  =====  =====  =======  =====  ======  ===========
Configuration                         Frames  Mean   Low    High   Outside  Phase  Timing  FREQ (Hz)
====================================  ======  =====  =====  =====  =======  =====  ======  ===========
No neighbour                          1200    -0.31  -1.20  +0.72  0        -11.2  -17.5   -33 to +39
As designed                           918     -0.40  -1.70  +0.54  0        -11.1  -16.4   -76 to +59
FLL tracking                          914     -0.79  -3.91  +0.43  46       -8.9   -16.0   -76 to +59
Timing acquisition to TRACK           921     -0.47  -2.04  +0.49  2        -11.1  -14.7   -96 to +60
Loops as before                       900     -0.86  -3.92  +0.37  61       -8.8   -14.6   -92 to +60
As designed, long lead                451     -0.41  -1.84  +0.64  0        -11.0  -16.7   -119 to +55
Timing integrator in WAIT, long lead  452     -0.48  -6.11  +0.64  9        -11.0  -16.7   -119 to +55
====================================  ======  =====  =====  =====  =======  =====  ======  ===========

Once the estimate has landed, the derotator moves the neighbour 2u closer to
the channel centre, and its roll-off from 5.1 kHz enters the upper lobe of
the narrow pair. An FLL that tracks at its acquisition gain drags and
jitters the carrier within the frame, so the phase error rises from -11.1 to
-8.9 dB relative to the noise and 46 of 914 frames read outside the bound of
+-2 dB, against 0 of 918 with the FLL held in tracking (section 4.2). The
acquisition gains of the timing loop up to TRACK let the same leakage move
the timing, which raises the timing error from -16.4 to -14.7 dB and leaves
2 frames outside. The loops as before leave 61 outside, down to -3.92 dB.
After 2000 to 4000 symbols of noise alone, a timing integrator that runs
while the estimator waits has drifted, and 9 of the 14 frames without an
estimate then read outside the bound, down to -6.11 dB, against 0 of 14 with
the integrator held (section 6.3). FREQ lies within 119 Hz of the offset
sent on every delivered frame of the table, inside the bound of +-0.02 Rs
(192 Hz).

10.5 Search timeouts
--------------------

The bursts of this test follow 100 to 600 symbols of noise at 9.6 kbaud, so
searches opened by the squelch time out ahead of the burst, some of them
while the estimate lands. The design raises REACQ at a search timeout only
after SETTLE (section 8.3), and is compared with a REACQ on every search
timeout and with the loops as before. A lost estimate is a REACQ that
reached the estimator in SOLVE or SETTLE, and an early start a frame started
inside the burst ahead of its sync word, which ends with the burst lost.

======================  ======  =============  ==============  ============
Configuration           Bursts  Delivered (%)  Lost estimates  Early starts
======================  ======  =============  ==============  ============
As designed             500     99.8           0               1
REACQ on every timeout  500     100.0          12              0
Loops as before         500     100.0          0               0
======================  ======  =============  ==============  ============

The design started 1 frame inside a burst ahead of its sync word, against 0
with the loops as before. The timing loop times the preamble while the
estimator waits (section 6.3), so the preamble can decode before the
estimate lands, and the decisions of the preamble and the zero symbols of
SETTLE (section 6.4) can then match the sync word within the bit errors that
SYNC_ERR accepts.

10.6 Cycle slips
----------------

The model was run with the aborts of the frame synchronizer turned off, so
that every frame runs to its end, and the true phase error of every symbol
after sync found was taken from the symbol sent. The error is averaged over
8 symbols, and a true slip is counted where the average enters another half
turn by more than 0.7 of a half turn. A frame then ends at its first slip
flag (SLIP) or after 16 symbols without lock (TIMEOUT), whichever comes
first, and a flag more than 8 symbols before the first true slip is a false
SLIP. Steps and the ramp start in the middle of a 32-byte payload at 10 dB
Eb/N0, half of them up and half down, with the offsets of section 10.1. The
runs without a disturbance use 64-byte payloads. Delay is the median and the
largest number of symbols from the first true slip to the flag. Every figure
in this section was measured by ``make slip-model``.

The outcome of every frame is listed below.

===============  ====  ======  =======  ====  =======  ======  ==========  =============
Disturbance      Rate  Frames  Slipped  SLIP  TIMEOUT  Delay   False SLIP  Clean TIMEOUT
===============  ====  ======  =======  ====  =======  ======  ==========  =============
Step 0.01 Rs     9.6   100     0        0     0        -       0           0
Step 0.01 Rs     4.8   100     0        0     0        -       0           0
Step 0.01 Rs     2.4   100     0        0     0        -       0           0
Step 0.015 Rs    9.6   100     0        0     0        -       0           98
Step 0.015 Rs    4.8   100     0        0     0        -       0           99
Step 0.015 Rs    2.4   100     0        0     0        -       0           96
Step 0.02 Rs     9.6   100     22       12    10       2 / 3   0           78
Step 0.02 Rs     4.8   100     25       19    6        2 / 3   0           75
Step 0.02 Rs     2.4   100     19       14    5        2 / 4   0           81
Step 0.03 Rs     9.6   100     100      100   0        2 / 3   0           0
Step 0.03 Rs     4.8   100     100      100   0        2 / 3   0           0
Step 0.03 Rs     2.4   100     100      100   0        2 / 3   0           0
Step 0.05 Rs     9.6   100     100      100   0        1 / 22  0           0
Step 0.05 Rs     4.8   100     100      100   0        1 / 13  0           0
Step 0.05 Rs     2.4   100     100      100   0        1 / 13  0           0
Step 0.08 Rs     9.6   100     100      100   0        6 / 20  0           0
Step 0.08 Rs     4.8   100     100      100   0        7 / 26  0           0
Step 0.08 Rs     2.4   100     100      100   0        6 / 20  0           0
Two turns in 48  9.6   100     100      100   0        2 / 13  0           0
Two turns in 48  4.8   100     100      100   0        2 / 3   0           0
Two turns in 48  2.4   100     100      100   0        2 / 3   0           0
None, 4 dB       9.6   179     3        0     3        -       6           12
None, 4 dB       4.8   164     7        0     7        -       7           13
None, 4 dB       2.4   136     3        0     3        -       2           7
None, 5 dB       9.6   265     0        0     0        -       0           3
None, 5 dB       4.8   273     1        0     1        -       1           4
None, 5 dB       2.4   259     2        0     2        -       1           4
None, 6 dB       9.6   343     0        0     0        -       0           0
None, 6 dB       4.8   360     0        0     0        -       0           0
None, 6 dB       2.4   342     1        0     1        -       0           0
None, 10 dB      9.6   400     0        0     0        -       0           0
None, 10 dB      4.8   400     0        0     0        -       0           0
None, 10 dB      2.4   400     0        0     0        -       0           0
===============  ====  ======  =======  ====  =======  ======  ==========  =============

Every frame of Step 0.03 Rs, Step 0.05 Rs, Step 0.08 Rs, Two turns in 48
slipped and was aborted as SLIP before the lock timeout. Step 0.015 Rs does
not slip, but the phase error stays near 45 degrees for tens of symbols
while the integrator of the PLL catches up, so the lock is lost and 96 to 99
% of these frames, which would decode, end in TIMEOUT. At 0.02 Rs the slower
slips come after the lock timeout in 5 to 10 of 19 to 25 slipped frames, and
0 of the frames without a true slip were flagged.

Without a disturbance a false SLIP was raised on 15 of 479 frames at 4 dB, 2
of 797 frames at 5 dB, 0 of 1045 frames at 6 dB, 0 of 1200 frames at 10 dB.
17 of the 17 frames that slipped on noise alone lost the loop and ended in
TIMEOUT.
