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
clear loads G instead. The floor is 20 bits.

2.7 Candidates and looks
------------------------

Each channel keeps a list of 8 candidates. A candidate holds a valid flag,
its code phase (7 bits), its bin (7 bits, signed), the sum of its looks
(19 bits, saturating) and the number of its looks (3 bits).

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
or a REACQ.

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
search detected, the code phase p and the bin k. The derotator takes the
word 128 k (75 Hz is 128 header units) from beat h + 1 and keeps its
phase. The filter outputs of beats h + 1 to h + 33 still hold input from
before the load and are not used.

A symbol ends on the filter-output beats e = 2 p (mod 256), because line
sample t is filter output 2 t. The first symbol tracked is the first whose
chip 0 has its on-time sample at e - 252 >= h + 37, so that its early
sample and the interpolator's first tap come after beat h + 33. Its
on-time sample is placed on that beat, so the code phase starts within a
quarter chip of the burst when the search picked the nearest hypothesis.

3.2 Code NCO and interpolator
-----------------------------

The code NCO phase phi counts half chips of the symbol. It holds 7 integer
bits (the half chip k of the symbol, 0 to 127) and 24 fraction bits. Every
beat adds the step 2^23 + R, where the rate R is signed, in units of 2^-24
half chip per beat, and limited to -1048 to 1048 (125 ppm of the chip
rate). A positive R follows a fast transmitter clock.

A beat at which the fraction wraps issues one interpolated sample, which is
sample k of the symbol with k the new integer part. The step is below one
half chip, so a beat never issues two. The wrap took place 2 frac(phi)
beats before the beat, and the sample is taken one beat before the wrap,
as in the Mintaka-RX timing NCO:

    lag = floor(frac(phi) 2^24 / 2^11),   mu = 4096 - min(lag, 4096).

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
handoff takes it from the same NCO one half chip before chip 0. A symbol
ends at its sample k = 127, where its sums are handed to the loops and
restarted.

The powers of the correlators are taken from their top 16 bits, for
example abs(P)^2 = (PI >> 6)^2 + (PQ >> 6)^2, 33 bits.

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

At the end of each symbol the loop advances the phase and the rate:

    phi <- phi + e 2^a,   R <- R + round(e 2^-b),

with a = 10 and b = 2 in PULL_IN and a = 8 and b = 5 in TRACK and FRAME
(section 3.9), where round() is a shift right after adding half an LSB. A
late sample (e > 0) moves the next samples earlier and raises the rate.
Near lock D is 4.12 tau, so the proportional gains take about 0.5 and
0.125 of the timing error per symbol, and the rate gains are about 2^-5
and 2^-8 chip per symbol per chip of error.

3.5 Pull-in estimate
--------------------

The handoff leaves a carrier error of tens of hertz, and the PLL holds only
a few hertz at 150 baud (section 5.1). PULL_IN therefore estimates the carrier
feed-forward from eight prompts of the preamble.

PULL_IN counts its symbols from 1. The prompts of symbols 3 onwards are
kept as P >> 6, saturated to 16 bits, in a ring of 8 entries. The first
two symbols give the DLL time to take out the half-chip error of the
handoff. The DLL is settled when the leaky averages (coefficient 1/4) of
abs(P)^2, abs(E)^2 and abs(L)^2 leave the prompt the largest of the three. At the
end of every PULL_IN symbol from the 10th on at which the DLL is settled,
the estimate is made from the newest eight prompts, oldest first, with the
alternation of the preamble taken out:

    z(m) = (-1)^m P(m),   m = 0 .. 7,
    R1 = sum over m = 1 .. 7 of z(m) conj(z(m - 1)),
    R4 = sum over m = 4 .. 7 of z(m) conj(z(m - 4)).

Each of R1 and R4 is shifted right until both components fit 16 bits, and
the twelve-step CORDIC of the PLL gives its angle, a1 and a4 in 2^-24 turn.
a1 is unambiguous over +-75 Hz, and a4, four times as precise, over
+-18.75 Hz. The carrier error in 2^-24 turn per symbol is then

    n = (4 a1 - a4 + 2^23) >> 24,   w = (a4 + n 2^24) >> 2.

The phase of the centre of the eight prompts is the CORDIC angle theta_c of
S = sum over m of z(m) exp(-j 2 pi w (m - 3.5)), with the rotations taken
from the derotator's sine table. The derotator then takes

    word <- word + round(w 2^-12)   (2^-4 header unit),
    phase <- phase + theta_c + w (L - n_c) / 256,

where L is the beat that loads the word and n_c the centre of the eight
prompts, the mean beat of their on-time samples less the filter delay of
16 beats. The phase load brings the following prompts near 0 or 180
degrees, and the sign is left to the synchronizer. At the same symbol the
PLL and the synchronizer's history are restarted as by a REACQ, and the
channel enters TRACK. The symbol that follows is not passed to the PLL,
because its filter outputs straddle the load, as with SETTLE in Mintaka-RX.

A burst is therefore in PULL_IN for 10 symbols when its DLL settles in time.
A PULL_IN that reaches its 24th symbol without an estimate returns the
channel to SEARCH.

3.6 FLL
-------

In TRACK and FRAME the half-symbol cross product keeps the derotator on the
carrier. Its angle a, from the CORDIC of P2 conj(P1) (shifted as above, in
2^-24 turn), is one half-symbol's rotation, and each symbol updates

    word <- word + round(a 2^-20)   (2^-4 header unit),

which removes 2^-9 of the measured error per symbol. The detector needs no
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
consecutive low symbols is kept in PULL_IN and TRACK, and the fourth low
symbol in a row returns the channel to SEARCH. On noise a symbol is low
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

The transitions and their conditions, each checked at the end of a symbol
(the detection at the end of a hypothesis), are listed below.

==========  ==========  ==================================================
From        To          Condition
==========  ==========  ==================================================
SEARCH      PULL_IN     Detection and handoff (section 2.8)
PULL_IN     TRACK       10th symbol or later, DLL settled, estimate loaded
PULL_IN     SEARCH      Fourth low symbol in a row, or the 24th symbol
TRACK       FRAME       Sync found
TRACK       SEARCH      Fourth low symbol in a row, LOCK falling, or the
                        synchronizer's search timeout (24 symbols after
                        the last dotting run or the first TRACK symbol)
FRAME       SEARCH      END or ABORT of the synchronizer (slip, 16 symbols
                        without LOCK, length above 64)
any         SEARCH      Clear, or a change of the channel's code entry
==========  ==========  ==================================================

Every return to SEARCH empties the candidate list, restarts the fill count
and keeps the floor of the search, as a REACQ does (section 2.9). The squelch
input of the synchronizer is open in PULL_IN, TRACK and FRAME and closed in
SEARCH.

3.9 Word lengths
----------------

The registers of the tracking unit per channel are listed below.

==================  ======  ==============================================
Field               Bits    Unit or use
==================  ======  ==============================================
State               2       SEARCH, PULL_IN, TRACK, FRAME
Code NCO phase      31      2^-24 half chip, 7 integer bits
Code NCO rate R     12      2^-24 half chip per beat, signed, +-1048
P, E, L             3 x 44  22 bits per component, signed
P1                  42      21 bits per component, signed
Energy W            27      (y >> 5)^2 summed over 64 chips
Floor F             27      as W
Low count           3       consecutive low symbols
Arm averages        3 x 33  leaky abs(E)^2, abs(P)^2, abs(L)^2
Prompt ring         8 x 32  P >> 6, 16 bits per component
PULL_IN count       5       symbols in PULL_IN, up to 24
==================  ======  ==============================================

The row holds 636 bits, of which the prompt ring and the arm averages are
needed in PULL_IN only. The constants are listed below.

===========================  =====  =========================================
Constant                     Value  Meaning
===========================  =====  =========================================
``MTK_DS_DLL_PHASE_PULL``    10     DLL phase shift a in PULL_IN
``MTK_DS_DLL_RATE_PULL``     2      DLL rate shift b in PULL_IN
``MTK_DS_DLL_PHASE``         8      DLL phase shift a in TRACK and FRAME
``MTK_DS_DLL_RATE``          5      DLL rate shift b in TRACK and FRAME
``MTK_DS_RATE_LIMIT``        1048   Code NCO rate limit
``MTK_DS_FLL_SHIFT``         20     FLL shift of the half-symbol angle
``MTK_DS_PULL_SKIP``         2      PULL_IN symbols before the prompts kept
``MTK_DS_PULL_PROMPTS``      8      Prompts of the estimate
``MTK_DS_PULL_TIMEOUT``      24     Last PULL_IN symbol
``MTK_DS_ARM_LEAK``          2      Arm average shift, 1/4
``MTK_DS_TRACK_FLOOR_LEAK``  3      Prompt floor shift, 1/8
``MTK_DS_ABANDON_RUN``       4      Low symbols in a row that abandon
``MTK_DS_TRACK_TIMEOUT``     24     Search timeout of the synchronizer
``MTK_DS_PROMPT_SHIFT``      6      Prompt shift to the PLL and the ring
===========================  =====  =========================================

3.10 Loss budget
----------------

The tracking losses at 6 dB Eb/N0 are listed below by item. The code,
carrier and interpolator items are computed from the measured errors and
the chip pulse, and the total is measured from the bit error rate, all by
``make ds-model`` (section 5.1).

==================================  ==========  ===============================
Item                                Loss (dB)   Basis
==================================  ==========  ===============================
DLL code error, 0.058 chip rms      0.049       Mean prompt power over the
                                                measured error
Cubic Farrow at the chip peak       0.017       Worst interpolation phase
Carrier at frame end, 1.52 Hz rms   0.002       Rotation over one symbol
Integer form against float          0.01        Same bursts, bit error rate
PLL phase noise and the rest        0.17        Total less the items above
Total, float model                  0.24        Bit error rate against
                                                Q(sqrt(2 Eb/N0))
==================================  ==========  ===============================

One standard deviation of the error count at 6 dB is worth about 0.05 dB,
so the split of the remainder is not resolved further.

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
tracking mode in FRAME. It is restarted at the estimate load (section
3.5), and its first symbol sets its start phase as usual, close to 0 or
180 degrees after the phase load.

The PLL's integrator F (2^-24 turn per symbol) is a frequency of
F x 150 / 2^24 Hz, so one header unit is 2^16 LSB of F. The FREQ of the
frame header is the derotator word plus floor(F / 2^16).

4.2 Frame synchronizer
----------------------

The frame synchronizer of Mintaka-RX (its demodulation algorithm, section
8) takes the decisions unchanged, with the dotting run of 8, one sync error
and the frame timeout of 16 symbols. Its squelch input comes from the
channel state (section 3.8), because a spread burst hardly raises the
in-band power, and SETTLE is never set. Its search timeout is the TRACK
timeout of 24 symbols. The sync word follows the preamble at most 2
symbols after the last dotting run, so the timeout only ends a search that
has lost the burst or never had one.

The synchronizer's own false-start rate on random decisions, 0.41 per
100,000 symbols searched (its demodulation algorithm, section 8.4), applies
to the symbols that a false detection spends in TRACK, which the abandon
rule keeps to a few.

