.. ===========================================================================
.. ds_algorithm.rst : acquisition and despreading algorithm of Mintaka-DS
.. ===========================================================================

=====================================
Mintaka-DS acquisition and despreading
=====================================

1 Signal
========

A meter spreads each BPSK symbol by one period of a 64-chip code and shapes
the chips with a root-raised-cosine pulse (roll-off 0.25) at 9.6 kchip/s.
The symbol rate is 150 baud. The channelizer delivers 38.4 kS/s per channel,
so a chip is exactly four input beats and a symbol 256 beats. The chip
stream of symbol a (+1 or -1) is a c(0), ..., a c(63), where c(n) = +1 when
bit n of the channel's code word is 0 and -1 when it is 1.

Every channel runs through the AGC, the derotator and the filter array's
root-raised-cosine matched filter of Mintaka-RX at its 9.6 kbaud setting, so
the matched-filter output of every beat is one sample at four samples per
chip. Its sample index j is the SIDX of the beat's tag, counted from the
channel's last clear. The clear beat itself carries j = 0, and j counts
modulo 2^16.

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
last clear, and saturates at 127. A clear beat with an even index writes
its sample and sets the count to 1, and one with an odd index sets it to 0.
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
complete, searching or not, and whether or not the beat carries REACQ
(section 2.6).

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
entrant replaces it when it is invalid or when P x looks > sum. The entrant
holds the hypothesis's code phase, bin k, sum P and one look.

A clear empties the list, restarts the fill count and the floor, and sets
the channel searching. A REACQ empties the list and sets the channel
searching, and keeps the fill count and the floor.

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
``MTK_DS_LOOKS``           4      Looks M before the test
``MTK_DS_HANDOFF_LOOKS``   2      Looks of an eligible candidate
``MTK_DS_THRESH_RESET``    40     Reset value of the search threshold T,
                                  units of 1/8
=========================  =====  ===========================================
