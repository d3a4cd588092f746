.. ===========================================================================
.. ds_algorithm.rst : acquisition and despreading algorithm of Mintaka-DS
.. ===========================================================================

======================================
Mintaka-DS acquisition and despreading
======================================

1 Signal
========

A meter spreads each BPSK symbol by one period of a 64-chip code and shapes
the chips with a root-raised-cosine pulse (roll-off 0.25) at 9.6 kchip/s.
The symbol rate is 150 baud. The channelizer delivers 38.4 kS/s per channel,
so a chip is exactly four input beats and a symbol 256 beats. The chip
stream of symbol a (+1 or -1) is a c(0), ..., a c(63), where c(n) = +1 when
bit n of the channel's code word is 0 and -1 when it is 1.

The frame is the air frame of Mintaka-RX (sync word, length byte, payload
and CRC-16) behind a preamble of 64 alternating symbols, 1 first. Each
symbol is one code period starting at chip 0, and bit 1 is sent as +1.

Every channel runs through the AGC, the derotator and the filter array's
root-raised-cosine matched filter of Mintaka-RX at its 9.6 kbaud setting, so
the matched-filter output of every beat is one sample at four samples per
chip. Its sample index j is the SIDX of the beat's tag, counted from the
channel's last clear. The clear beat itself carries j = 0, and j counts
modulo 2^16.

1.1 Test codes
--------------

The tests use the 16 balanced codes listed below (32 chips of each sign).
They are generated with a fixed seed by ``dv/model/ds/ds_codes.py``, which
writes ``dv/tests/cases/ds_codes.txt``, one word per line with bit n as
chip n. The sidelobes are the largest magnitude of the periodic, aperiodic
and odd autocorrelation over the nonzero shifts, in dB of the peak of 64.
The odd autocorrelation is the one that a misaligned window sees on the
alternating preamble.

====  ==================  ========  =========  =====
Code  Word                Periodic  Aperiodic  Odd
====  ==================  ========  =========  =====
0     8AA13A45B684E7E7    -18.1     -18.1      -18.1
1     2721368D7BAA0E1F    -18.1     -20.6      -18.1
2     462071D7F12EDB0B    -18.1     -19.2      -18.1
3     D9D07811CEBA4A75    -18.1     -19.2      -18.1
4     F8D1BDB409847553    -18.1     -19.2      -18.1
5     8550E0B7B36C437D    -18.1     -19.2      -18.1
6     A97E47DB48317138    -18.1     -19.2      -18.1
7     C15F4FCB44B33146    -18.1     -18.1      -18.1
8     DE61AFCC9C068555    -18.1     -18.1      -18.1
9     8BE8B5D8B378C286    -18.1     -19.2      -18.1
10    D22C7A039AAF3536    -18.1     -19.2      -20.6
11    CFE962AA5991E903    -18.1     -18.1      -18.1
12    8E854319737F825B    -18.1     -20.6      -18.1
13    5B935B35C40A3E1D    -18.1     -19.2      -18.1
14    252CC74C15703EBF    -18.1     -20.6      -18.1
15    3DF7D84AC2E448B8    -18.1     -20.6      -18.1
====  ==================  ========  =========  =====

1.2 RSSI
--------

The header RSSI comes from the burst detector of Mintaka-RX (its
demodulation algorithm, section 3.4) at the 9.6 kbaud setting, behind the
band limit and without the lag-one term. The chip Es/N0 is 18.1 dB below
Eb/N0, so the spread burst lies below the noise within the band at low Eb/N0
and above it at high Eb/N0. The band limit reads white noise 1.44 dB high
(its noise bandwidth of 16.7 kHz against 12 kHz) and the spread signal
0.61 dB high. The offset C of RATE 0 is 19526, which takes out 1.02 dB,
halfway between the two, so the bias lies within 0.42 dB whatever the share
of the noise.

The averages are longer than in Mintaka-RX, because a reading that is mostly
noise needs many samples. B leaks by 2^-10, a time constant of 1,024 beats
(256 chips), and the gain average by 2^-8 (256 beats). The preamble lasts
16,384 beats, so both have settled on the burst at sync found. B then holds
10 fraction bits in 30 bits, and the unit adds 4 x 771 to C for them. The
gain average A holds 8 fraction bits in 19 bits, because the gain of the AGC
spans 50.9 dB to -20.9 dB (A from -208,640 to 85,760), and RSSI takes
floor(A' / 16). The squelch of the burst detector is not used.

The error at sync found against 10 log10(Ps + Pband), with Pband the input
noise within 12 kHz, was measured on the Mintaka-RX model with these
settings by ``python3 dv/model/ds/ds_rssi.py --bursts 200``. The bursts
carry the preamble and sync word with a random test code and offsets across
2.4 kHz and 100 ppm. The mean, the standard deviation and the range of the
error before rounding are listed below in dB. The last column counts the
bursts whose header RSSI would lie outside +-2 dB, averaged over the
position of the true level between two whole dB.

=====  =======  ======  =====  ====  ==============  =======
Eb/N0  Ps dBFS  Bursts  Mean   SD    Range           Outside
=====  =======  ======  =====  ====  ==============  =======
4      -45      200     +0.42  0.23  -0.18 to +0.98  0.0
10     -40.7    200     +0.32  0.24  -0.32 to +0.93  0.0
13     -35      200     +0.23  0.24  -0.34 to +0.86  0.0
20     -30      200     -0.11  0.23  -0.62 to +0.43  0.0
30     -25      200     -0.52  0.15  -1.05 to -0.05  0.0
=====  =======  ======  =====  ====  ==============  =======

2 Code search
=============

The search takes every second matched-filter output into a line of two
samples per chip, despreads each window of 64 chip-spaced samples with the
channel's code and transforms it into 69 carrier bins of 75 Hz. This
section gives the exact integer form that the RTL and the unit testbench's
integer model both follow. The constants are named as in
``rtl/mtk_ds_defs.vh`` and their values are listed in section 2.10.

2.1 Search line
---------------

A beat with an even sample index j writes line sample t = j / 2. Each
component of the matched-filter output m (16 bits, signed) is quantized as

    q = clamp((m + 2^(S - 1)) >> S, -7, 7),   S = ``MTK_DS_Q_SHIFT``,

with an arithmetic shift. Sample t goes to sub-line p = t mod 2 at position
u = (t >> 1) mod 64. Each sub-line therefore holds the newest 64 samples of
one parity, which are one chip apart.

The fill count of the channel counts the line samples written since the
last clear or REACQ, and saturates at 127. A clear or REACQ beat with an
even index writes its sample and sets the count to 1, and one with an odd
index sets it to 0.
The window that ends at sample t is complete when the count, including
sample t, is 127.

2.2 Hypotheses and their halves
-------------------------------

Hypothesis t is the window of 64 samples t, t - 2, ..., t - 126. As its
sample n (0 to 63) it takes line[p][(u - 63 + n) mod 64], so n = 63 is the
newest. Its code phase is t mod 128 in half chips: hypothesis t is aligned
with the code when sample t is the last chip of a symbol.

The hypothesis is computed over the two beats after its newest sample. The
beat with index j = 2t + 1 computes the even half, and the beat with
j = 2t + 2 the odd half. Every beat therefore computes exactly one half.

An even half is evaluated when the channel is searching, the window is
complete and the beat carries neither CLR nor REACQ. The odd half is
evaluated when the even half of the same hypothesis was, and its own beat
carries neither CLR nor REACQ. A half that is not evaluated changes no
candidate. The noise floor is updated on every even half whose window is
complete, searching or not (section 2.6).

2.3 Despreading and the odd twiddles
------------------------------------

The despread window is d(n) = x(n) c(n), per component. The FFT input is

* even half: a(n) = 2 d(n);
* odd half: a(n) = R(2 d(n) W128(n)),

where W_N(e) is the twiddle (round(256 cos(2 pi e / N)),
round(-256 sin(2 pi e / N))), with round(v) = floor(v + 1/2), the complex
product is (ar wr - ai wi) + j (ar wi + ai wr), and R(v) = (v + 128) >> 8
with an arithmetic shift, per component. The input a is 6 bits signed.

The even half gives the even bins of a 128-point transform of the window
padded with 64 zeros, and the odd half its odd bins.

2.4 FFT
-------

The 64-point transform is a radix-4 decimation in frequency with
n = 16 n1 + 4 n2 + n3 and k = k1 + 4 k2 + 16 k3, each digit 0 to 3:

    A1(k1, n2, n3) = sum over n1 of a(16 n1 + 4 n2 + n3) (-j)^(n1 k1)
    B1(k1, n2, n3) = R(A1 W64(4 n2 k1))
    A2(k1, k2, n3) = sum over n2 of B1(k1, n2, n3) (-j)^(n2 k2)
    B2(k1, k2, n3) = R(A2 W64(n3 (k1 + 4 k2)))
    X(k1 + 4 k2 + 16 k3) = sum over n3 of B2(k1, k2, n3) (-j)^(n3 k3)

Exponents of W64 are taken modulo 64. A product by a power of -j is exact.
The widths per component, signed, are listed below. None of them can
overflow, so no stage saturates.

=========  =====
Value      Bits
=========  =====
a          6
A1         8
B1         9
A2         11
B2         12
X          14
=========  =====

2.5 Bins and powers
-------------------

Output X(m) is bin k = 2 m' of an even half and k = 2 m' + 1 of an odd
half, where m' = m for m below 32 and m - 64 otherwise. Bins with
abs(k) at most 34 are kept: 35 of the even half and 34 of the odd half, 69
in all, from -2550 Hz to +2550 Hz. A carrier offset f puts the peak near
bin f / 75 Hz. The power of a kept bin is

    P = min((Xr^2 + Xi^2) >> ``MTK_DS_POWER_SHIFT``, 65535).

In a complete window abs(a) is at most 20.25, and each of the two twiddle
stages multiplies by at most 1.0019 and adds at most 0.71 by rounding, so
abs(X) is at most 1,315 and P at most 27,008. P is therefore held in 15 bits
wherever the search keeps it, and the limit of 65535 never acts.

The best bin of a hypothesis is the kept bin of either half with the
highest P, and among equal powers the one with the lowest k.

2.6 Noise floor
---------------

The window energy of an even half is E = sum over n of dI(n)^2 + dQ(n)^2,
13 bits. Both halves of a hypothesis read the same window, so their E is
the same. The widths of sections 2.4 to 2.6 hold for samples within -7 to
7, which every written sample is. A window that is not complete can hold
other values, and its results are never used. On white noise the expected bin power is 4 E before the power
shift, so the floor in units of 2^-F of P (F = ``MTK_DS_FLOOR_FRAC``) is
measured as

    G = (E << (2 + F)) >> ``MTK_DS_POWER_SHIFT``

and averaged with a leak of 2^-L (L = ``MTK_DS_FLOOR_LEAK``):

    floor = floor + ((G - floor) >> L)

with an arithmetic shift of the signed difference. The first update after a
clear loads G instead. Because 2 + F equals the power shift, G is E itself,
and the floor, which stays between the smallest and the largest G, is held
in the 13 bits of E.

2.7 Candidates and looks
------------------------

Each channel keeps a list of 8 candidates. A candidate holds its code phase
(7 bits), its bin (7 bits, signed), the sum of its looks (18 bits) and the
number of its looks (3 bits). A candidate is valid while its number of looks
is not zero. The sum saturates at 2^19 - 1, but a candidate is tested at its
M-th look, after which it is dropped or the channel detects and stops
searching. At most M looks of at most 27,008 are therefore summed, and the
sum never reaches 2^18.

A candidate is looked at by the hypothesis whose code phase equals its own,
one code period after the previous look. Its look is the highest P among
the kept bins k of that hypothesis with abs(k - bin) at most 1, over both
halves. The look is added to the sum and the count of looks advances.

A candidate whose count reaches M (``MTK_DS_LOOKS``) is tested:

    pass when sum x 2^(F + 3) >= T x M x floor,

where T is the channel's search threshold (``THRESH`` of the tag of the
odd half's beat, 8 bits in units of 1/8). A candidate that fails is
dropped.

2.8 Detection and handoff
-------------------------

Detection is decided at the end of the odd half, after the looks and the
tests. When a candidate passed, the channel detects. The candidate handed
off is the strongest eligible one by average power per look. A candidate is
eligible when it is valid, has at least ``MTK_DS_HANDOFF_LOOKS`` looks and
meets the test above with its own count in place of M. The candidate that
passed is always eligible. Averages are compared without a division: the
average of a is below that of b when sum(a) looks(b) < sum(b) looks(a).
Among equal averages the lowest list index wins.

The handoff carries the code phase and the bin of that candidate, its sum,
its count of looks and the floor. The channel stops searching until a clear
or a REACQ, and its list is kept as it is until then.

2.9 Replacement
---------------

When no detection was made, the best bin of the hypothesis (P, k) may then
enter the list, which is taken after the looks, tests and drops of the same
hypothesis. A candidate dropped by its test can therefore enter again at
once with one look when it is the best bin of its hypothesis. It does not when a valid candidate lies within one half
chip of its code phase (modulo 128) and within one bin of k. Otherwise the
weakest candidate is chosen: the lowest invalid index, or, when all are
valid, the one with the lowest average, the lowest index among equals. The
entrant replaces it when it is invalid or when

    P x looks > sum x 2^E,   E = ``MTK_DS_ENTRY_SHIFT``,

compared at 20 bits. The entrant holds the hypothesis's code phase, bin k,
sum P and one look.

The margin of 2^E is needed because an entrant is the largest of 69 bins,
so its one look is biased high. Without it, noise entrants evict the
candidates before they reach M looks, the true one among them, and
detection at the corners of the carrier and code-phase range is late.

A clear empties the list, restarts the fill count and the floor, and sets
the channel searching. A REACQ empties the list, restarts the fill count
and sets the channel searching, and keeps the floor. The fill count restarts
because the line still holds samples that the derotator turned with the
word of the abandoned detection, and a window over them would enter the
burst's candidate one or two bins off, beyond the reach of the pull-in.

2.10 Constants
--------------

The constants are listed below.

=========================  =====  ===========================================
Constant                   Value  Meaning
=========================  =====  ===========================================
``MTK_DS_Q_SHIFT``         7      Quantizer shift of the line samples
``MTK_DS_POWER_SHIFT``     6      Bin power shift
``MTK_DS_FLOOR_FRAC``      4      Fraction bits of the floor
``MTK_DS_FLOOR_LEAK``      8      Floor leak, 2^-L per even half
``MTK_DS_LOOKS``           7      Looks M before the test
``MTK_DS_HANDOFF_LOOKS``   5      Looks of an eligible candidate
``MTK_DS_ENTRY_SHIFT``     1      Margin 2^E of an entrant over the weakest
                                  candidate's average
``MTK_DS_THRESH_RESET``    47     Reset value of the search threshold T,
                                  units of 1/8
=========================  =====  ===========================================

3 Despreading and tracking
==========================

After a detection the channel despreads the burst at the code phase and
carrier of the handoff. A code NCO at the chip rate drives the cubic Farrow
interpolator of Mintaka-RX at half-chip spacing, so every chip gets an
on-time and a half-time sample. Three correlators sum them over each
symbol with the code, and the prompt of each symbol is the input of the
decision PLL of Mintaka-RX, in place of the interpolated symbol of the
narrowband path. A DLL on the early and late powers keeps the code phase,
a feed-forward estimate from the preamble takes out the carrier error that
the search leaves, and a slow FLL keeps the carrier during the frame. The
integer form is given in section 3.9, and the float model follows the same
steps.

3.1 Handoff
-----------

The handoff of section 2.8 gives the tracking unit the beat h at which the
search detected, the code phase p and the bin k. The tracking unit takes
it at beat h + 8, the handoff delay of the Mintaka-DS microarchitecture,
and writes the word 128 k (75 Hz is 128 header units) as the FLL history
entry of that beat. The derotator stays at zero up to beat h + 10, takes
the word from beat h + 11 and keeps its phase. A filter output covers the
33 newest derotator outputs, so the outputs up to beat h + 42 still hold
input from before the load and are not used.

A symbol ends on the filter-output beats e = 2 p (mod 256), because line
sample t is filter output 2 t. The first symbol tracked is the first whose
chip 0 has its on-time sample at e - 252 >= h + 47, 39 beats after the
handoff beat, so that the interpolator's first tap for its early sample is
beat h + 43 or later. Its on-time sample is placed on that beat, so the
code phase starts within a quarter chip of the burst when the search
picked the nearest hypothesis.

3.2 Code NCO and interpolator
-----------------------------

The code NCO holds the point count k, the half chip of the symbol that is
issued next (0 to 127), and a signed fraction f of 26 bits in units of
2^-24 half chip. Every beat adds the step 2^23 + R to f, where the rate R
is signed, in units of 2^-24 half chip per beat, and limited to -1048 to
1048 (125 ppm of the chip rate). A positive R follows a fast transmitter
clock.

A beat at which f reaches 2^24 issues sample k of the symbol, subtracts
2^24 from f and advances k modulo 128. The step is below one half chip, so
a beat never issues two. The wrap took place 2 f beats before the beat,
with f the remainder, and the sample is taken one beat before the wrap, as
in the Mintaka-RX timing NCO:

    lag = min(floor(f / 2^11), 4096),   mu = 4096 - lag.

The DLL (section 3.4) adds its step to f and never to k. A negative step
therefore delays the next sample and cannot issue a sample twice, and a
positive one can bring f past 2^24 + 2^23, where the lag saturates at one
beat.

The interpolator is the integer cubic Farrow of Mintaka-RX (its
demodulation algorithm, section 6.4) on the filter outputs of the four
newest beats, unchanged. Its output y is 16 bits per component.

3.3 Correlators
---------------

Sample k of a symbol is the on-time sample of chip k / 2 when k is even,
and the half-time sample between chips (k - 1) / 2 and (k + 1) / 2 when it
is odd. Each chip is weighted by c(n), +1 for code bit 0 and -1 for bit 1,
which is an addition or a subtraction. Over one symbol

    P  = sum over n of c(n) y(2 n),
    E  = sum over n of c(n) y(2 n - 1),
    L  = sum over n of c(n) y(2 n + 1),
    P1 = sum over n < 32 of c(n) y(2 n),   P2 = P - P1,
    W  = sum over n of (yI(2 n) >> 5)^2 + (yQ(2 n) >> 5)^2.

The early sample of chip 0, y(-1), is the last half-time sample of the
previous symbol (k = 127), which therefore enters both the late sum of its
own symbol and the early sum of the next one. The first symbol after the
handoff takes it from the same NCO one half chip before chip 0.

A symbol ends at its sample k = 127. The interpolator delivers that sample
too late in its beat for the symbol work, so the sums are handed to the
loops of sections 3.4 to 3.7 at the channel's next beat, the loop beat,
which also restarts them. Every decision of a symbol (DLL, floor, abandon
count, pull-in, state and the result handed to the PLL) is made at its
loop beat.

The powers of the correlators are taken from their top 16 bits, for
example abs(P)^2 = (PI >> 6)^2 + (PQ >> 6)^2, 32 bits.

3.4 DLL
-------

The DLL compares the early and late powers, normalised by their sum:

    e = 4096 (abs(E)^2 - abs(L)^2) / (abs(E)^2 + abs(L)^2),

formed without a divider as the PLL's error is (its demodulation algorithm,
section 7.1, step 3): with d and s the difference and the sum each halved,
q the position of the leading one of s and r the 3 bits below it,
e = floor(d R(r) 2^(4 - q)). For a noise-free burst e is 4096 D(tau), and
the slope of D at zero error is 4.12 per chip for the raised-cosine chip
pulse of roll-off 0.25 (a positive tau is a late sample, for which the
early power is the larger).

At the loop beat of each symbol the loop advances the phase and the rate:

    f <- f + e 2^a,   R <- R + round(e 2^-b),

with a = 10 and b = 2 in PULL_IN and a = 8 and b = 5 in TRACK and FRAME
(section 3.9), where round() is a shift right after adding half an LSB. A
late sample (e > 0) moves the next samples earlier and raises the rate.
Near lock D is 4.12 tau, so the proportional gains take about 0.5 and
0.125 of the timing error per symbol, and the rate gains are about 2^-5
and 2^-8 chip per symbol per chip of error.

The phase step is added after the NCO step of the loop beat, so the next
sample k = 0 is issued at the following beat at the earliest. A step that
would place it before that beat saturates its lag (section 3.2), and the
sample is then taken up to e 2^a / 2^23 beats late, at most half a beat in
PULL_IN and an eighth of a beat in TRACK and FRAME. Only the on-time sample
of chip 0 is affected, and the samples after it take the full step. The
new rate is used from the beat after the loop beat.

3.5 Pull-in estimate
--------------------

The handoff leaves a carrier error of tens of hertz, and the PLL holds only
a few hertz at 150 baud (section 5.1). PULL_IN therefore estimates the carrier
feed-forward from eight prompts of the preamble.

PULL_IN counts its symbols from 1. The prompts of symbols 3 onwards are
kept as P >> 6, saturated to 16 bits, in a ring of 8 entries. The first
two symbols give the DLL time to take out the half-chip error of the
handoff. The DLL is settled when the leaky averages (coefficient 1/4) of
abs(P)^2, abs(E)^2 and abs(L)^2 leave the prompt the largest of the three.
The averages load the powers of the first symbol after the handoff. At the
loop beat of every PULL_IN symbol from the 10th on at which the DLL is
settled, the channel enters TRACK, and the estimate is made from the newest
eight prompts, oldest first, with the alternation of the preamble taken
out:

    z(m) = (-1)^m P(m),   m = 0 .. 7,
    R1 = sum over m = 1 .. 7 of z(m) conj(z(m - 1)),
    R4 = sum over m = 4 .. 7 of z(m) conj(z(m - 4)).

The angles come from the normalising vectoring CORDIC of the Mintaka-RX
frequency estimator (``mtk_freq_cordic``), which shifts both components of
its input left or right until the larger holds 16 significant bits and
runs 12 iterations, in units of 2^-20 turn. The angles of R1 and R4 are a1
and a4. a1 is unambiguous over +-75 Hz, and a4, four times as precise,
over +-18.75 Hz. Four times the carrier error, in 2^-20 turn per symbol, is
then

    n = (4 a1 - a4 + 2^19) >> 20,   t4 = a4 + n 2^20,

and w = t4 / 4 is the error per symbol. The phase of the centre of the
eight prompts is the CORDIC angle theta_c of
S = sum over m of z(m) exp(-j 2 pi w (m - 3.5)), with the rotations taken
from the derotator's sine table. The carrier is then corrected by

    word <- word + round(t4 2^-10)   (2^-4 header unit),
    theta = theta_c + t4 x 2099 / 2^11,

where t4 x 2099 / 2^11 is the rotation of w over the 1,049.5 beats from
the centre of the eight prompts, in the derotator's input, to the beat at
which the word reaches the derotator. The centre lies 1,042.5 beats before
the loop beat at the mean lag of half a beat, and the word arrives 7 beats
after it. Every following prompt is rotated by -theta, taken to 2^-10 turn,
in the tracking unit. This is the same as a phase load of the derotator,
because a constant phase commutes with the filter and the correlators, and
it brings the prompts near 0 or 180 degrees. The sign is left to the
synchronizer.

The products and angles do not fit the slot of one beat, so the estimate
is spread over the seven beats of the channel that follow the loop beat,
as listed below. The next symbol's loop beat comes at least 255 beats
later.

====  ==================================================================
Beat  Step
====  ==================================================================
+1    The 7 products of R1 and the 4 of R4
+2    Angle of R1, iterations 0 to 8
+3    Angle of R1, iterations 9 to 11, then angle of R4, iterations 0 to 4
+4    Angle of R4, iterations 5 to 11, then t4 and the word, written as
      the FLL history entry of this beat
+5    The 8 rotated prompts of S
+6    Angle of S, iterations 0 to 8
+7    Angle of S, iterations 9 to 11, then theta
====  ==================================================================

Every PULL_IN symbol and the first TRACK symbol are handed on with SETTLE,
so the PLL takes each as zero and restarts, and the synchronizer restarts
its search timer, as in Mintaka-RX. The first TRACK symbol is not used
because its filter outputs straddle the load, and the PLL starts from the
second.

A burst is therefore in PULL_IN for 10 symbols when its DLL settles in time.
A PULL_IN that reaches its 24th symbol without an estimate returns the
channel to SEARCH.

3.6 FLL
-------

In TRACK and FRAME the half-symbol cross product keeps the derotator on the
carrier. Its angle a, from the CORDIC of P2 conj(P1) (normalised as above,
in 2^-20 turn), is one half-symbol's rotation, and each symbol updates

    word <- word + round(a 2^-16)   (2^-4 header unit),

which removes 2^-9 of the measured error per symbol. The 12 iterations
are split over two beats, 6 at the loop beat and 6 at the channel's next
beat, which writes the correction as its FLL history entry, so the
derotator takes it 4 beats after the loop beat. The detector needs no
decision, because both halves carry the same symbol. Each half
holds only half the symbol energy, so the angle is noisy. The FLL is
therefore kept far slower than the tracking PLL, and the PLL's integrator
takes the fast part of the residual carrier.

3.7 Noise floor and abandon rule
--------------------------------

The tracking unit measures the floor of its own prompt by Parseval's
relation, as the search does for its window (section 2.6). On noise the
on-time samples are one chip apart and uncorrelated through the
raised-cosine response, so the expected abs(P)^2 is the energy W. The floor
F loads W at the first symbol after the handoff and then follows it with a
leak of 1/8:

    F <- F + ((W - F) >> 3).

A symbol is low when 4 abs(P)^2 < F, which is a prompt power below the floor
itself in the units of section 3.3 (a multiple of 1). The count of
consecutive low symbols is kept in PULL_IN and TRACK and restarts at the
loop beat that enters TRACK. The fourth low symbol in a row returns the
channel to SEARCH. On noise a symbol is low
with probability 1 - e^-1 = 0.63, so a false detection is abandoned after
a few symbols. A burst at 10 dB Eb/N0 is low with probability 6e-4 per
symbol and one at 4 dB with 0.13 (noncentral chi-square with two degrees of
freedom). In FRAME the rule is not applied, and a faded burst ends by the
synchronizer's frame timeout.

3.8 Channel states
------------------

A channel is in one of the four states below.

=========  ==============================================================
State      Work
=========  ==============================================================
SEARCH     Code search of section 2, derotator at zero
PULL_IN    DLL with the pull-in gains, prompts kept for the estimate
TRACK      DLL and FLL, PLL in acquisition mode, synchronizer searching
FRAME      DLL and FLL, PLL in tracking mode, synchronizer in a frame
=========  ==============================================================

The transitions and their conditions, each checked at the loop beat of a
symbol (the detection at the end of a hypothesis), are listed below.

==========  ==========  ==================================================
From        To          Condition
==========  ==========  ==================================================
SEARCH      PULL_IN     Detection and handoff (section 2.8)
PULL_IN     TRACK       10th symbol or later and DLL settled, which starts
                        the estimate
PULL_IN     SEARCH      Fourth low symbol in a row, or the 24th symbol
TRACK       FRAME       Sync found
TRACK       SEARCH      Fourth low symbol in a row, LOCK falling, or the
                        synchronizer's search timeout (24 symbols after
                        the last dotting run or the first TRACK symbol)
FRAME       SEARCH      END or ABORT of the synchronizer (slip, 16 symbols
                        without LOCK, length above 64)
any         SEARCH      Clear, or a change of the channel's code entry
==========  ==========  ==================================================

LOCK falling is seen one symbol late. The lock that the tracking unit reads
at a loop beat is that of the PLL's result for the previous symbol, because
the PLL's result for the symbol itself comes later in the same beat (the
Mintaka-DS microarchitecture, section 7.2). A channel whose PLL drops LOCK
at symbol s therefore returns to SEARCH at symbol s + 1, which is handed on
with SQ low.

Every return to SEARCH empties the candidate list, restarts the fill count
and keeps the floor of the search, as a REACQ does (section 2.9). The squelch
input of the synchronizer is open in PULL_IN, TRACK and FRAME and closed in
SEARCH.

3.9 Word lengths
----------------

The state of the tracking unit per channel is held in two rows, track and
corr, whose fields are listed below. The track row holds 698 bits and the
corr row 329, 1,027 in all. The prompt ring, the arm averages and the
estimate are needed in PULL_IN and the seven beats after it only, and the
FLL keeps its resumed CORDIC state in the estimate's CORDIC field.

Several fields are held narrower than the arithmetic that forms them, and
the unit's checker asserts each bound below. The bounds of W, F, the arm
averages and R4 rest on the interpolator output y, which never exceeds
32,500 in magnitude, because the matched-filter output is at most 25,992
(Mintaka-RX demodulation algorithm, section 5) and the coefficients of the
cubic add up to at most 1.25 in magnitude, at mu = 2048, with less than 2
from rounding.

* P1 sums 32 samples of 16 bits, so it fits 21 bits signed.
* W sums 128 squares of y >> 5, each at most 1016^2, so it stays below
  2^27. F follows W between its smallest and largest values and fits
  27 bits as well.
* abs(E)^2, abs(P)^2 and abs(L)^2 are at most 2 x 32,500^2, below 2^31,
  and their leaky averages stay within the range of the powers.
* R1 sums 7 products of at most 2^31 and fits 35 bits signed. R4 sums 4
  products of prompts of at most 32,500 per component, which stay below
  2^33, and fits 34 bits signed. S, a1 and t4 are far smaller.
* The estimate step counts from 0 to 7.

=========================  ========  ============================================
Field                      Bits      Unit or use
=========================  ========  ============================================
**Track row**
State                      2         SEARCH, PULL_IN, TRACK, FRAME
Flags                      7         REACQ raised, correlators open, k = 127
                                     issued, first symbol, first TRACK symbol,
                                     previous lock, CLIP since the last result
Point count k              8         Next half chip of the symbol
Fraction f                 26        2^-24 half chip, signed
Rate R                     12        2^-24 half chip per beat, signed, +-1048
PULL_IN count              5         Symbols in PULL_IN, up to 24
Low count                  3         Consecutive low symbols
Chip 0 position            16        2^-8 beat, for the status PHASE
History entries            2 x 18    Entries of the two beats before the newest
Floor F                    27        As W
Arm averages               3 x 31    Leaky abs(E)^2, abs(P)^2, abs(L)^2
Prompt rotation            10        -theta in 2^-10 turn
Prompt ring                8 x 32    P >> 6, 16 bits per component
FLL pending                1         FLL iterations left for the next beat
Estimate step              3         Beat of the estimate, 0 when idle
Estimate sums              2 x 35,   R1, then a1 and t4
                           2 x 34    R4, then S
CORDIC state               55        Angle engine between two beats
**Corr row**
Filter history             3 x 32    Filter outputs of the three previous beats
P                          44        22 bits per component, signed
P1                         42        21 bits per component, signed
E, L                       2 x 44    22 bits per component, signed
Energy W                   27        (y >> 5)^2 summed over 64 chips
Half-time sample           32        Newest half-time sample, y(-1) of the next
                                     symbol
=========================  ========  ============================================

The constants are listed below. They are local parameters of
``mtk_ds_track_symbol``, except for the first chip delay
(``mtk_ds_track``), the estimate's shifts (``mtk_ds_track_pull``) and the
TRACK timeout (``MTK_DS_SYNC_TIMEOUT``).

=========================  =====  =================================================
Constant                   Value  Meaning
=========================  =====  =================================================
``DLL_PHASE_PULL``         10     DLL phase shift a in PULL_IN
``DLL_RATE_PULL``          2      DLL rate shift b in PULL_IN
``DLL_PHASE``              8      DLL phase shift a in TRACK and FRAME
``DLL_RATE``               5      DLL rate shift b in TRACK and FRAME
``RATE_LIMIT``             1048   Code NCO rate limit
``FLL_SHIFT``              16     FLL shift of the half-symbol angle (2^-20 turn)
``PULL_SKIP``              2      PULL_IN symbols before the prompts kept
``PULL_FULL``              10     First PULL_IN symbol that can end the pull-in,
                                  after 8 prompts
``PULL_TIMEOUT``           24     Last PULL_IN symbol
``ARM_LEAK``               2      Arm average shift, 1/4
``TRACK_FLOOR_LEAK``       3      Prompt floor shift, 1/8
``ABANDON_RUN``            4      Low symbols in a row that abandon
``FIRST_CHIP``             39     Earliest chip 0 after the handoff beat
``ENTRY_SHIFT``            10     Shift of t4 into the history entry
``LOAD_NUM``               2099   Beats from the window centre to the word's
                                  arrival, times 2
``MTK_DS_SYNC_TIMEOUT``    24     Search timeout of the synchronizer
``PROMPT_SHIFT``           6      Prompt shift to the PLL and the ring
=========================  =====  =================================================

3.10 Loss budget
----------------

The tracking losses at 6 dB Eb/N0 are listed below by item, with the
schedule of sections 3.1 to 3.7. The code, carrier and interpolator items
are computed from the measured errors and the chip pulse, and the total is
measured from the bit error rate, all by ``python3
dv/model/ds/ds_track.py --figures --only ber --ebn0 6`` (section 5.1).

==================================  ==========  ===============================
Item                                Loss (dB)   Basis
==================================  ==========  ===============================
DLL code error, 0.058 chip rms      0.049       Mean prompt power over the
                                                measured error
Cubic Farrow at the chip peak       0.017       Worst interpolation phase
Carrier at frame end, 1.52 Hz rms   0.002       Rotation over one symbol
Integer form against float          0.00        Same bursts, bit error rate
PLL phase noise and the rest        0.17        Total less the items above
Total, float model                  0.24        Bit error rate against
                                                Q(sqrt(2 Eb/N0))
==================================  ==========  ===============================

One standard deviation of the error count at 6 dB is worth about 0.05 dB,
so the split of the remainder is not resolved further. The saturated lag
of section 3.4 moves one on-time sample of 64 by at most an eighth of a
beat in TRACK and FRAME, which costs below 0.001 dB (computed from the chip
pulse), and is not listed.

4 Decision PLL and frames at 150 baud
=====================================

4.1 Decision PLL
----------------

The decision PLL of Mintaka-RX (its demodulation algorithm, section 7)
runs once per symbol on the prompt, P >> 6 saturated to 16 bits, with its
gains, lock detector, EVM and SNR estimate and slip detector unchanged. Its
gains are per symbol and its phase error is normalised by the symbol
magnitude, so the loop behaves at 150 baud as at 9.6 kbaud, and no new
constant is needed. The PLL runs in acquisition mode in TRACK and in
tracking mode in FRAME. It is restarted by SETTLE at every PULL_IN symbol
and at the first TRACK symbol (section 3.5), and the second TRACK symbol
sets its start phase as usual, close to 0 or 180 degrees after the prompt
rotation.

The PLL's integrator F (2^-24 turn per symbol) is a frequency of
F x 150 / 2^24 Hz, so one header unit is 2^16 LSB of F. The FREQ of the
frame header is the derotator word plus floor(F / 2^16).

4.2 Frame synchronizer
----------------------

The frame synchronizer of Mintaka-RX (its demodulation algorithm, section
8) takes the decisions unchanged, with the dotting run of 8, one sync error
and the frame timeout of 16 symbols. Its squelch input comes from the
channel state (section 3.8), because a spread burst hardly raises the
in-band power, and SETTLE marks every PULL_IN symbol and the first TRACK
symbol (section 3.5). Its search timeout is the TRACK timeout of 24 symbols,
counted from the last of them or the last dotting run, and its settled
search bounds are off, because ``SETTLED_BOUNDS`` follows ``REACQ_IDLE``. The sync word follows the
preamble at most 2 symbols after the last dotting run, so the timeout only
ends a search that has lost the burst or never had one.

The synchronizer's own false-start rate on random decisions, 0.41 per
100,000 symbols searched (its demodulation algorithm, section 8.4), applies
to the symbols that a false detection spends in TRACK, which the abandon
rule keeps to a few.

5 Model results
===============

The figures of sections 5.2 to 5.5 are measured by ``make ds-model``,
which runs ``dv/model/ds/run_ds_model.py`` (``--quick`` gives a smoke
run of the same figures with fewer bursts). The channel is
synthesized by ``dv/model/ds/ds_channel.py`` with the level conventions of
the Mintaka-RX channel model and the noise at -30 dBFS over the 38.4 kHz
band. The search model ``dv/model/ds/ds_search.py`` runs behind the AGC and
matched filter of the Mintaka-RX model, in the integer form of section 2
with the constants of section 2.10, and in a floating-point form of the
same search (unquantized line, float transform, no shifts or saturation).
Acquisition runs the tracking model of sections 3 and 4 from each handoff.

5.1 Despreading and tracking
----------------------------

The tracking figures below are measured by ``python3
dv/model/ds/ds_track.py --figures`` (about 30 minutes on 3 cores with
``--workers 3``, and ``--only`` selects groups of figures), with the
schedule of sections 3.1 to 3.7. Each point takes 1,000 bursts with a
random test code,
carrier phase, carrier offset within +-2.4 kHz and clock offset within
+-100 ppm, and a 16-byte payload. The handoff falls 2 to 16 symbols into
the preamble, on the line sample nearest the end of a symbol, with the bin
nearest the offset after a uniform error of up to 20 Hz, so the carrier
error at the handoff reaches 57.5 Hz. The input is scaled to the AGC level
over the whole burst. The Mintaka-RX PLL and synchronizer run in the float
model of Mintaka-RX.

The bit error rate is counted over the length, payload and CRC bits of
every frame whose sync word was found, and compared with the bound of the
bit error rate target, Q(sqrt(2 Eb/N0)) at 1 dB less Eb/N0. The
extreme point puts every burst at +-2.4 kHz and +-100 ppm, with random
signs and a 64-byte payload, over which the code drifts by up to 3.9
chips. The results are listed below.

==========================  =======  ========  ========  ========  =========
Condition                   Eb/N0    Bits      BER       Q         Bound
==========================  =======  ========  ========  ========  =========
Full range                  4 dB     112,288   1.68e-02  1.25e-02  2.29e-02
Full range                  5 dB     134,066   7.20e-03  5.95e-03  1.25e-02
Full range                  6 dB     146,818   3.02e-03  2.39e-03  5.95e-03
Full range                  7 dB     151,096   8.47e-04  7.73e-04  2.39e-03
Full range                  8 dB     151,552   2.51e-04  1.91e-04  7.73e-04
+-2.4 kHz, +-100 ppm        7 dB     527,270   8.88e-04  7.73e-04  2.39e-03
==========================  =======  ========  ========  ========  =========

The measured rates lie 0.46, 0.24, 0.24, 0.07 and 0.18 dB from theory at 4
to 8 dB, and 0.11 dB at the extremes, within the 1 dB of the target. At
4 and 5 dB fewer bits are counted, because fewer frames reach sync found.
At the extremes 98.7 % of the frames were found.

The tracking figures are listed below.

==============================================  ==========================
Figure                                          Result
==============================================  ==========================
Frames found after the handoff, 10 dB           1.000 (1,000 of 1,000)
Pull-in at 10 dB in symbols, median, 99th       10, 10 and 11 symbols
percentile and maximum
Carrier error after the pull-in, 10 dB, rms     1.05 and 2.68 Hz
and 99th percentile
DLL code error, 10 dB, rms over the frame and   0.037 and 0.081 chip
99th percentile at the last symbol
DLL code error, 7 dB, extremes                  0.047 and 0.115 chip
Integer form against float, 6 dB, same bursts   3.02e-03 against 3.02e-03,
                                                0.00 dB
PLL hold from its reset state, 10 dB, 50        9 Hz
trials per hertz, all held
==============================================  ==========================

The 10 dB point hands off one burst in ten half a chip from the nearest
line sample, so its code starts up to 0.75 chip off. The PLL hold does not
depend on the tracking unit and was not measured again with its schedule.

A handoff must leave the pull-in, the symbol after the load and the
synchronizer's dotting run of 8 inside the preamble. With the handoff
right after preamble symbol 42 or 43 (counted from 0), 40 of 40 frames
were found at 10 dB, and after symbol 44, 45 or 46 none was. The search
must therefore detect by the end of symbol 43.

Handoffs of noise alone, 1,000 of them, were tracked for up to 160 symbols.
None produced a frame start, and 95.1 % were abandoned by the rule of
section 3.7, the rest by the PULL_IN and TRACK timeouts. The channel was
back in SEARCH after 11 symbols (median), 39 (99th percentile) and 52 at
most, counted from the handoff. False frame starts per noise symbol are
therefore the false detections of the search times the frame starts per
false handoff, which was not seen once in 1,000.

5.2 Code search and acquisition at 10 dB Eb/N0
----------------------------------------------

The point takes 1,000 bursts with the carrier offset uniform over
+-2.4 kHz, the clock offset uniform over +-100 ppm, a random carrier phase
and code, and the start uniform in fractional samples after 0 to 200
symbols of noise. Every tenth burst is at a corner (+-2.4 kHz, +-100 ppm,
code a quarter chip off the line's grid), every tenth starts while a false
detection still keeps the channel out of SEARCH, and every tenth follows an
earlier burst with an empty payload and the opposite carrier offset, 0 to 8
symbols after its end. A false detection keeps the channel out of SEARCH
for a time drawn from the tracking model's noise handoffs (section 5.3).

A burst is detected when a handoff at the right cell (code phase within one
half chip, carrier within +-75 Hz) is made by symbol 46 of the preamble,
which leaves the pull-in and the synchronizer's dotting run inside the
preamble. It is acquired when the tracking model, started from that
handoff, finds the sync word. Section 5.1 shows that a handoff after
preamble symbol 43 leaves too little preamble, and the acquired figure
includes that loss because it runs the tracking from every handoff. A miss
is counted as blind when a false detection kept the channel out of SEARCH
after the burst had begun, and as late otherwise. The results are listed
below.

==============================================  ===============================
Figure                                          Result
==============================================  ===============================
Detected, integer search                        99.9 % (999 of 1,000)
Detected, floating-point search                 99.8 %
Missed by late detection                        0
Missed while blind after a false detection      1
Handoffs at a wrong cell                        20 (3 off in code phase, 17 in
                                                carrier)
False detections on the noise ahead             0
Acquired (sync word found by the tracking       99.0 %
model)
Acquired at the corners                         93 of 100
Acquired after a false detection                99 of 100
Acquired after an earlier burst                 100 of 100
Acquired, other bursts                          698 of 700
Detection symbol, median / 99th / largest       8 / 28 / 46
Handoff code error, 99th percentile             0.93 half chip
Handoff carrier error, 99th percentile          74.7 Hz
==============================================  ===============================

These acquisition figures were measured with the tracking model before its
schedule was aligned with the tracking unit's (handoff at j + 8, symbol loops
on the next beat). The alignment moved every tracking figure of section 5.1
by 0.01 dB or less, and the acquisition point has not been rerun since.

A handoff at a wrong cell is counted as a false detection, so the channel
is blind for a drawn time and the search starts again. The handoff carries
the bin of the candidate's entry, and a noisy entry can pick a neighbour
of the true bin, which puts the carrier just outside the +-75 Hz of the
pull-in estimate. Of the 10 bursts not acquired, 9 were detected at the
right cell, and 7 of those were at the corners, so the remaining loss lies
in the tracking of sections 3 and 4.

5.3 Noise
---------

The noise-only point runs 640 channels for 1,000 symbols each. After every
false detection the channel stays out of SEARCH for a blind time drawn from
400 handoffs of the tracking model into noise, and the rate counts the
symbols searched. The false frame starts are the rate of false detections
times the fraction of noise handoffs that start a frame in the tracking
model. The results are listed below.

==============================================  ===============================
Figure                                          Result
==============================================  ===============================
False detections                                3 in 639,316 searched symbols,
                                                4.7e-6 per symbol
Noise handoffs that started a frame             0 of 400
Back in SEARCH after a noise handoff, median    10 and 41 symbols
and 99th percentile
False frame starts per 100,000 noise symbols    below 3.5e-3
==============================================  ===============================

With no frame start in 400 noise handoffs, the fraction is bounded by 3 in
400 (95 % confidence), which gives the bound above, far inside the target
of one false frame start per 100,000 noise symbols. The false detections
are fewer than the 2e-5 per symbol of the design point, which keeps the
blind time of section 5.2 small.

5.4 Strong bursts
-----------------

A strong burst's code sidelobes enter the candidate list with the true
code phase, so the handoff rule of section 2.8 must still pick the true
one. Each point takes 300 bursts with the offsets of section 5.2 and 0 to
10 noise symbols ahead. The results are listed below.

==========  ========================  ==========================  =============
Es/N0 (dB)  Handed off at the true    Handoffs at a wrong cell    Code error,
            cell by symbol 46         (off by over a half chip)   99th (half
                                                                  chips)
==========  ========================  ==========================  =============
20          299 of 300                16 (14)                     0.99
30          300 of 300                4 (4)                       0.99
40          299 of 300                7 (7)                       0.99
==========  ========================  ==========================  =============

Every wrong handoff lay within 1.08 half chips of the true code phase, so
none landed on a code sidelobe. A neighbouring hypothesis that enters the
list first keeps the true cell out (section 2.9), so the handoff can sit a
full half chip from a true code phase on the grid, and the clock offset
then moves it just outside the tolerance. The DLL must pull in from there.

5.5 Loss budget of the search
-----------------------------

The losses of the search are listed below. Quantization and the transform
are measured as the drop of the mean bin power at the true cell over its
noise expectation (4 E, section 2.6), at 10 dB Eb/N0 over 200 bursts with
uniform offsets. Scalloping is the loss of a carrier between two bins of
the 128-point transform of a 64-sample window, and the half-chip grid the
loss of the raised-cosine chip response at up to a quarter chip from the
nearest hypothesis. Both are given at the worst offset and as the mean over
a uniform offset.

=============================  ==========  =========
Item                           Worst (dB)  Mean (dB)
=============================  ==========  =========
Line quantization (4 bits)                 0.09
FFT word lengths and rounding              -0.01
Integer against float                      0.09
Scalloping                     0.91        0.30
Half-chip grid                 0.94        0.33
=============================  ==========  =========

The transform loses nothing measurable, so the word lengths of section 2.4
stay.
