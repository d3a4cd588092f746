# ============================================================================
# ds_search.py : front end and code search of Mintaka-DS
# ============================================================================

import os
import re
import sys

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view
from scipy import signal

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import demod  # noqa: E402

CHIPS = 64
PERIOD = 128                  # hypotheses per code period, half chips
WINDOW = 2 * CHIPS - 1        # line samples spanned by one hypothesis
BIN_MAX = 34
BINS = 2 * BIN_MAX + 1
CANDS = 8
SUM_MAX = (1 << 19) - 1
POWER_MAX = 65535
MF_MAX = 32767
DEFS = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                    "..", "..", "..", "rtl", "mtk_ds_defs.vh")


# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
def read_defs(path=DEFS):
    """Search constants from the shared header, without the MTK_DS_ prefix."""
    values = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"`define\s+MTK_DS_(\w+)\s+(?:\d+'d)?(\d+)\s*$", line.strip())
            if match:
                values[match.group(1)] = int(match.group(2))
    return dict(q_shift=values["Q_SHIFT"], power_shift=values["POWER_SHIFT"],
                floor_frac=values["FLOOR_FRAC"], floor_leak=values["FLOOR_LEAK"],
                looks=values["LOOKS"], handoff_looks=values["HANDOFF_LOOKS"],
                thresh=values["THRESH_RESET"], entry_shift=values["ENTRY_SHIFT"])


# ----------------------------------------------------------------------------
# Front end
# ----------------------------------------------------------------------------
class FrontEnd:
    """AGC and RRC matched filter of Mintaka-RX at 9.6 kbaud, in blocks.

    A block is the complex 12-bit input of every channel, one row each.
    The output is the 16-bit matched-filter output (I + jQ, integer valued)
    at gain 8 and 64 rms per component at the filter input.
    """

    def __init__(self, count):
        self.rx = demod.Demodulator(count, 0)
        self.state = np.zeros((count, demod.TAPS - 1), dtype=complex)

    def __call__(self, x):
        x = np.atleast_2d(x)
        agc = np.empty(x.shape, dtype=complex)
        for beat in range(x.shape[1]):
            agc[:, beat] = self.rx.agc(x[:, beat])
        self.agc = agc
        line = np.clip(np.round(agc / 4.0), -511, 511)
        mf, self.state = signal.lfilter(demod.MF, 1.0, line, axis=1, zi=self.state)
        mf = np.clip(np.round(mf.real), -MF_MAX - 1, MF_MAX) + 1j * np.clip(
            np.round(mf.imag), -MF_MAX - 1, MF_MAX)
        return mf


def front_end(x):
    """Matched-filter output of whole inputs, one row per channel."""
    return FrontEnd(np.atleast_2d(x).shape[0])(x)


def quantize(m, shift):
    """4-bit line samples, round half up and clamp to +-7."""
    def one(v):
        return np.clip(np.floor((v + (1 << (shift - 1))) / (1 << shift)), -7, 7)
    return one(m.real) + 1j * one(m.imag)


# ----------------------------------------------------------------------------
# Integer transform
# ----------------------------------------------------------------------------
def twiddle(e, n):
    """Integer twiddle W_n(e) as real and imaginary int32 parts."""
    angle = 2.0 * np.pi * np.asarray(e) / n
    return (np.floor(256.0 * np.cos(angle) + 0.5).astype(np.int32),
            np.floor(-256.0 * np.sin(angle) + 0.5).astype(np.int32))


def rotate(ar, ai, wr, wi):
    """R(a W), rounded and shifted per component."""
    return (ar * wr - ai * wi + 128) >> 8, (ar * wi + ai * wr + 128) >> 8


def butterfly(xr, xi):
    """Radix-4 sums X(k) = sum over n of x(n) (-j)^(n k), exact."""
    s02r, s02i = xr[0] + xr[2], xi[0] + xi[2]
    d02r, d02i = xr[0] - xr[2], xi[0] - xi[2]
    s13r, s13i = xr[1] + xr[3], xi[1] + xi[3]
    d13r, d13i = xr[1] - xr[3], xi[1] - xi[3]
    return ([s02r + s13r, d02r + d13i, s02r - s13r, d02r - d13i],
            [s02i + s13i, d02i - d13r, s02i - s13i, d02i + d13r])


_DIGITS = np.arange(4)
_W1 = twiddle(np.mod(4 * np.outer(_DIGITS, _DIGITS), 64), 64)                 # [k1, n2]
_W2 = twiddle(np.mod(_DIGITS[None, None, :]
                     * (_DIGITS[:, None, None] + 4 * _DIGITS[None, :, None]), 64), 64)
_W_ODD = twiddle(np.arange(CHIPS), 128)


def fft64_int(ar, ai):
    """Radix-4 integer transform of the algorithm document.

    ar and ai are int32 arrays of 64 rows (sample n) by any number of
    columns. Returns the outputs X(k) in rows k.
    """
    columns = ar.shape[1]
    outr = np.empty((CHIPS, columns), dtype=np.int32)
    outi = np.empty((CHIPS, columns), dtype=np.int32)
    a1r, a1i = butterfly([ar[16 * n1:16 * n1 + 16] for n1 in range(4)],
                         [ai[16 * n1:16 * n1 + 16] for n1 in range(4)])
    for k1 in range(4):
        b1r, b1i = rotate(a1r[k1], a1i[k1], np.repeat(_W1[0][k1], 4)[:, None],
                          np.repeat(_W1[1][k1], 4)[:, None])
        a2r, a2i = butterfly([b1r[4 * n2:4 * n2 + 4] for n2 in range(4)],
                             [b1i[4 * n2:4 * n2 + 4] for n2 in range(4)])
        for k2 in range(4):
            b2r, b2i = rotate(a2r[k2], a2i[k2], _W2[0][k1, k2][:, None], _W2[1][k1, k2][:, None])
            xr, xi = butterfly(list(b2r), list(b2i))
            for k3 in range(4):
                outr[k1 + 4 * k2 + 16 * k3] = xr[k3]
                outi[k1 + 4 * k2 + 16 * k3] = xi[k3]
    return outr, outi


_SIGNED = np.where(np.arange(CHIPS) < 32, np.arange(CHIPS), np.arange(CHIPS) - 64)
_EVEN_KEEP = np.flatnonzero(np.abs(2 * _SIGNED) <= BIN_MAX)
_ODD_KEEP = np.flatnonzero(np.abs(2 * _SIGNED + 1) <= BIN_MAX)


def powers_int(dr, di, power_shift):
    """Bin powers P (rows k = -34 .. 34) and window energies E, integer.

    dr and di hold the despread window, 64 rows by one column per hypothesis.
    """
    er, ei = fft64_int(2 * dr, 2 * di)
    odd_r, odd_i = rotate(2 * dr, 2 * di, _W_ODD[0][:, None], _W_ODD[1][:, None])
    qr, qi = fft64_int(odd_r, odd_i)
    power = np.empty((BINS, dr.shape[1]), dtype=np.int32)
    power[2 * _SIGNED[_EVEN_KEEP] + BIN_MAX] = (
        er[_EVEN_KEEP] ** 2 + ei[_EVEN_KEEP] ** 2) >> power_shift
    power[2 * _SIGNED[_ODD_KEEP] + 1 + BIN_MAX] = (
        qr[_ODD_KEEP] ** 2 + qi[_ODD_KEEP] ** 2) >> power_shift
    energy = (dr * dr + di * di).sum(0)
    return np.minimum(power, POWER_MAX), energy


def powers_float(d):
    """Float bin powers in the units of the integer P before its shift."""
    spectrum = np.fft.fft(d, 128, axis=-1)
    x = 2.0 * np.concatenate([spectrum[..., 128 - BIN_MAX:], spectrum[..., :BIN_MAX + 1]], -1)
    return np.abs(x) ** 2, (np.abs(d) ** 2).sum(-1)


# ----------------------------------------------------------------------------
# Search
# ----------------------------------------------------------------------------
class Search:
    """Code search of many channels, one hypothesis of all of them per step.

    exact selects the integer search of the algorithm document. Otherwise
    the line is not quantized, the transform is float and the floor and
    powers keep their fractions. Handoffs are appended to detections.
    """

    def __init__(self, count, words, constants=None, exact=True):
        self.k = dict(read_defs(), **(constants or {}))
        self.exact = exact
        self.count = count
        self.code = np.array([[1.0 - 2.0 * ((int(w) >> n) & 1) for n in range(CHIPS)]
                              for w in np.broadcast_to(np.asarray(words, dtype=object), count)])
        self.thresh = np.broadcast_to(np.asarray(self.k["thresh"]), count).astype(np.int64)
        dtype = np.int64 if exact else float
        self.valid = np.zeros((count, CANDS), dtype=bool)
        self.phase = np.zeros((count, CANDS), dtype=np.int64)
        self.bin = np.zeros((count, CANDS), dtype=np.int64)
        self.sum = np.zeros((count, CANDS), dtype=dtype)
        self.looks = np.zeros((count, CANDS), dtype=np.int64)
        self.floor = np.zeros(count, dtype=dtype)
        self.floor_ok = np.zeros(count, dtype=bool)
        self.searching = np.ones(count, dtype=bool)
        self.detections = [[] for _ in range(count)]
        self.statistics = None             # test values in units of T, when a list
        self._rows = np.arange(count)
        self._none = np.zeros(count, dtype=bool)

    def line(self, m):
        """Line samples (every second filter output) of the channels."""
        line = m[:, 0::2]
        if self.exact:
            return quantize(line, self.k["q_shift"])
        return line / float(1 << self.k["q_shift"])

    def powers_of(self, line):
        """P (channel, hypothesis, bin) and E of every window that line closes."""
        windows = sliding_window_view(line, WINDOW, axis=1)[..., ::2]
        d = windows * self.code[:, None, :]
        if not self.exact:
            power, energy = powers_float(d)
            return power / float(1 << self.k["power_shift"]), energy
        shape = d.shape[:2]
        dr = np.ascontiguousarray(d.real.reshape(-1, CHIPS).T).astype(np.int32)
        di = np.ascontiguousarray(d.imag.reshape(-1, CHIPS).T).astype(np.int32)
        power, energy = powers_int(dr, di, self.k["power_shift"])
        return power.T.reshape(shape + (BINS,)), energy.reshape(shape).astype(np.int64)

    def run(self, x, control=None, stop=None):
        """Search whole inputs x (12-bit, one row per channel)."""
        Runner([self], [control]).feed(np.atleast_2d(x), stop)

    def reacquire(self, mask):
        self.valid[mask] = False
        self.searching[mask] = True

    def step(self, t, power, near3, best, p_best, energy, reacq):
        """One hypothesis: floor, looks, tests, detection, replacement.

        near3 holds the highest P of each bin and its two neighbours, best
        and p_best the hypothesis's best bin and its P.
        """
        k = self.k
        frac = k["floor_frac"]

        # floor
        if self.exact:
            g = (energy << (2 + frac)) >> k["power_shift"]
            self.floor = np.where(self.floor_ok, self.floor + ((g - self.floor) >> k["floor_leak"]), g)
        else:
            g = energy * (4.0 * (1 << frac) / (1 << k["power_shift"]))
            self.floor = np.where(self.floor_ok, self.floor + (g - self.floor) / (1 << k["floor_leak"]),
                                  g)
        self.floor_ok[:] = True

        # a REACQ beat evaluates no half
        if reacq.any():
            self.reacquire(reacq)
            active = self.searching & ~reacq
        else:
            active = self.searching
        phase = t % PERIOD
        rows = self._rows

        # looks
        looked = self.valid & (self.phase == phase)
        looked &= active[:, None]
        detected = self._none
        if looked.any():
            look = near3[rows[:, None], self.bin + BIN_MAX]
            total = self.sum + look
            if self.exact:
                total = np.minimum(total, SUM_MAX)
            self.sum = np.where(looked, total, self.sum)
            self.looks += looked

            # tests at M looks
            tested = looked & (self.looks == k["looks"])
            if tested.any():
                scale = 1 << (frac + 3)
                if self.statistics is not None:
                    floor = np.broadcast_to(self.floor[:, None], self.sum.shape)[tested]
                    self.statistics.append(self.sum[tested] * scale
                                           / (k["looks"] * np.maximum(floor, 1)))
                passed = tested & (self.sum * scale >= self.thresh[:, None] * k["looks"]
                                   * self.floor[:, None])
                self.valid &= ~(tested & ~passed)
                detected = passed.any(1)
                if detected.any():
                    self.handoff(t, detected, passed)

        # replacement by the hypothesis's best bin
        enter = active & ~detected
        distance = np.abs(((self.phase - phase + 64) & (PERIOD - 1)) - 64)
        blocked = (self.valid & (distance <= 1) & (np.abs(self.bin - best[:, None]) <= 1)).any(1)
        invalid = ~self.valid
        average = self.sum / np.maximum(self.looks, 1)
        weakest = np.where(invalid.any(1), np.argmax(invalid, axis=1), np.argmin(average, axis=1))
        w_valid = self.valid[rows, weakest]
        beats = ~w_valid | (p_best * self.looks[rows, weakest]
                            > self.sum[rows, weakest] * (1 << k["entry_shift"]))
        replace = enter & ~blocked & beats
        if replace.any():
            r = rows[replace]
            c = weakest[replace]
            self.valid[r, c] = True
            self.phase[r, c] = phase
            self.bin[r, c] = best[replace]
            self.sum[r, c] = p_best[replace]
            self.looks[r, c] = 1
        return detected

    def handoff(self, t, detected, passed):
        """Hand off the strongest eligible candidate of each detecting channel."""
        k = self.k
        scale = 1 << (k["floor_frac"] + 3)
        eligible = (self.valid & (self.looks >= k["handoff_looks"])
                    & (self.sum * scale >= self.thresh[:, None] * self.looks
                       * self.floor[:, None])) | passed
        score = np.where(eligible, self.sum / np.maximum(self.looks, 1), -1.0)
        pick = np.argmax(score, axis=1)
        for channel in np.flatnonzero(detected):
            c = pick[channel]
            self.detections[channel].append(dict(
                t=t, phase=int(self.phase[channel, c]), bin=int(self.bin[channel, c]),
                sum=float(self.sum[channel, c]), looks=int(self.looks[channel, c]),
                floor=float(self.floor[channel])))
        self.searching &= ~detected


class Runner:
    """Steps several searches of the same channels through blocks of input.

    The searches may differ in every constant but the quantizer and power
    shifts, whose powers they share. controls[i], when not None, is called
    after every hypothesis with (search, t, detected) and returns the
    channels that take a REACQ at the next hypothesis.
    """

    def __init__(self, searches, controls=None):
        lead = searches[0]
        for other in searches[1:]:
            assert (other.exact, other.k["q_shift"], other.k["power_shift"]) == (
                lead.exact, lead.k["q_shift"], lead.k["power_shift"]), "searches share powers"
        self.searches = searches
        self.controls = controls or [None] * len(searches)
        self.front = FrontEnd(lead.count)
        self.line = np.zeros((lead.count, 0), dtype=complex)
        self.written = 0                   # line samples so far
        self.parity = 0                    # beats so far, modulo 2
        self.reacq = [np.zeros(lead.count, dtype=bool) for _ in searches]

    def feed(self, x, stop=None, chunk=64):
        """Run the hypotheses that the block x completes (up to stop)."""
        lead = self.searches[0]
        m = self.front(x)
        new = lead.line(m[:, self.parity:])
        self.parity = (self.parity + x.shape[1]) % 2
        first = max(self.written, WINDOW - 1)
        self.line = np.concatenate([self.line, new], axis=1)
        base = self.written - self.line.shape[1] + new.shape[1]
        self.written += new.shape[1]
        last = self.written if stop is None else min(self.written, stop)
        for begin in range(first, last, chunk):
            end = min(begin + chunk, last)
            local = self.line[:, begin - base - WINDOW + 1:end - base]
            self.hypotheses(local, begin, end)
        self.line = self.line[:, -(WINDOW - 1):]

    def hypotheses(self, local, begin, end):
        lead = self.searches[0]
        power, energy = lead.powers_of(local)
        padded = np.pad(power, ((0, 0), (0, 0), (1, 1)), mode="edge")
        near3 = np.maximum(np.maximum(padded[..., :-2], padded[..., 1:-1]), padded[..., 2:])
        best = np.argmax(power, axis=2)
        p_best = np.take_along_axis(power, best[..., None], 2)[..., 0]
        best -= BIN_MAX
        for index, t in enumerate(range(begin, end)):
            for number, search in enumerate(self.searches):
                detected = search.step(t, power[:, index], near3[:, index], best[:, index],
                                       p_best[:, index], energy[:, index], self.reacq[number])
                control = self.controls[number]
                if control is not None:
                    self.reacq[number] = control(search, t, detected)
