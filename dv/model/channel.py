# ============================================================================
# channel.py : complex baseband synthesizer of one channel
# ============================================================================

import numpy as np
from scipy import signal

SAMPLE_RATE = 38400.0
FULL_SCALE = 2047
BAUD = {0: 9600.0, 1: 4800.0, 2: 2400.0}
ROLL_OFF = 0.25
PULSE_SPAN = 12                  # symbols each side of the pulse centre
CHANNEL_SPACING = 12500.0
ADJACENT_CUTOFF = 7500.0         # channelizer pass band edge, Hz
ADJACENT_STOP = 11000.0          # channelizer stop band edge, Hz


def dbfs_power(dbfs):
    """Complex power of a level in dBFS, where 0 dBFS is I = Q = 2047."""
    return 2.0 * FULL_SCALE ** 2 * 10.0 ** (dbfs / 10.0)


def rrc(t, beta=ROLL_OFF):
    """Root-raised-cosine pulse, t in symbols, unit energy over t."""
    t = np.asarray(t, dtype=float)
    h = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9
    rest = ~(zero | edge)
    x = t[rest]
    h[rest] = ((np.sin(np.pi * x * (1 - beta))
                + 4 * beta * x * np.cos(np.pi * x * (1 + beta)))
               / (np.pi * x * (1 - (4 * beta * x) ** 2)))
    h[zero] = 1 - beta + 4 * beta / np.pi
    h[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                   + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return h


def samples_per_symbol(baud, ppm=0.0):
    """Transmit symbol period in input samples; a positive ppm is a fast clock."""
    return SAMPLE_RATE / (baud * (1.0 + ppm * 1e-6))


def shape(symbols, baud, ppm, start, n_samples):
    """Real RRC-shaped waveform with symbol k centred at sample start + k T.

    The pulse is evaluated in closed form at every sample, so a clock offset
    is an exact fractional resampling. Random data gives unit mean power.
    """
    period = samples_per_symbol(baud, ppm)
    out = np.zeros(n_samples)
    reach = int(np.ceil(PULSE_SPAN * period)) + 1
    offsets = np.arange(-reach, reach + 1)
    for first in range(0, len(symbols), 256):
        k = np.arange(first, min(first + 256, len(symbols)))
        centre = start + k * period
        index = np.floor(centre).astype(int)[:, None] + offsets[None, :]
        t = (index - centre[:, None]) / period
        value = rrc(t) * (np.abs(t) <= PULSE_SPAN) * symbols[k][:, None]
        keep = (index >= 0) & (index < n_samples)
        np.add.at(out, index[keep], value[keep])
    return out


def noise_power(signal_dbfs, baud, ebn0_db):
    """Complex noise power per sample for a given Eb/N0.

    Eb/N0 = Ps T / N0 with Ps the mean power of the modulated signal at the
    receiver input, T = 1 / baud, and N0 = Pn / fs the density of complex
    white noise of power Pn over the whole fs = 38.4 kHz band. So
    Pn = Ps (fs / baud) / (Eb/N0), half of it on each of I and Q.
    """
    return dbfs_power(signal_dbfs) * (SAMPLE_RATE / baud) / 10.0 ** (ebn0_db / 10.0)


def complex_noise(rng, n, power):
    return np.sqrt(power / 2.0) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))


def adjacent_channel(rng, n, baud, level_dbfs, side=1, offset_hz=0.0):
    """Random-data BPSK 12.5 kHz away, limited by the channelizer's filter.
    offset_hz is the neighbour's carrier offset from its own channel centre."""
    period = SAMPLE_RATE / baud
    count = int(n / period) + 2 * PULSE_SPAN + 2
    symbols = rng.choice([-1.0, 1.0], count)
    base = shape(symbols, baud, 0.0, -PULSE_SPAN * period, n)
    t = np.arange(n) / SAMPLE_RATE
    tone = np.exp(1j * (2 * np.pi * side * CHANNEL_SPACING * t + 2 * np.pi * offset_hz * t
                        + rng.uniform(0, 2 * np.pi)))
    taps = signal.remez(95, [0, ADJACENT_CUTOFF, ADJACENT_STOP, SAMPLE_RATE / 2],
                        [1, 0], fs=SAMPLE_RATE)
    return np.sqrt(dbfs_power(level_dbfs)) * signal.lfilter(taps, 1.0, base * tone)


class Burst:
    """One transmitted frame: symbols and their channel conditions."""

    def __init__(self, symbols, baud, start, level_dbfs=-20.0, freq_hz=0.0,
                 ppm=0.0, phase=0.0):
        self.symbols = np.asarray(symbols, dtype=float)
        self.baud = baud
        self.start = start
        self.level_dbfs = level_dbfs
        self.freq_hz = freq_hz
        self.ppm = ppm
        self.phase = phase
        self.phase_steps = []           # (symbol, radians, symbols to turn)

    def period(self):
        return samples_per_symbol(self.baud, self.ppm)

    def centre(self, k):
        return self.start + k * self.period()

    def end(self):
        return self.centre(len(self.symbols) - 1) + PULSE_SPAN * self.period()

    def carrier_phase(self, n_samples):
        """Carrier phase per sample, with the steps turned in linearly.

        A step of span 0 is taken at once, half a symbol before the centre of
        its symbol, so that symbol is the first to carry it.
        """
        samples = np.arange(n_samples)
        angle = 2 * np.pi * self.freq_hz * (samples / SAMPLE_RATE) + self.phase
        for symbol, step, span in self.phase_steps:
            begin = self.centre(symbol) - 0.5 * self.period()
            if span > 0:
                angle += step * np.clip((samples - begin) / (span * self.period()), 0.0, 1.0)
            else:
                angle += step * (samples >= begin)
        return angle

    def waveform(self, n_samples):
        real = shape(self.symbols, self.baud, self.ppm, self.start, n_samples)
        rotation = np.exp(1j * self.carrier_phase(n_samples))
        return np.sqrt(dbfs_power(self.level_dbfs)) * real * rotation


def synthesize(n_samples, bursts, rng, noise=0.0, impulses=(), adjacent=None):
    """Quantized 12-bit I and Q of one channel.

    noise is the complex AWGN power in LSB^2 over the whole band (0 for
    silence between and under the bursts). impulses are (sample, length,
    level_dbfs) tuples, each a short burst of random phase, or (sample,
    length, level_dbfs, "square") for beats whose I and Q are of equal size
    with random signs. adjacent is one
    neighbour (baud, level_dbfs, side) or (baud, level_dbfs, side, offset_hz),
    a list of them, or None, with side +1 above the channel and -1 below it
    and offset_hz the neighbour's carrier offset from its own channel centre. Returns I, Q as int arrays and a
    boolean array marking samples at full scale.
    """
    x = np.zeros(n_samples, dtype=complex)
    for burst in bursts:
        x += burst.waveform(n_samples)
    if noise > 0:
        x += complex_noise(rng, n_samples, noise)
    if adjacent is not None:
        neighbours = [adjacent] if np.isscalar(adjacent[0]) else adjacent
        for neighbour in neighbours:
            x += adjacent_channel(rng, n_samples, *neighbour)
    for impulse in impulses:
        position, length, level_dbfs = impulse[:3]
        amplitude = np.sqrt(dbfs_power(level_dbfs))
        beats = len(x[position:position + length])
        if impulse[3:] == ("square",):
            angle = np.pi / 4 + np.pi / 2 * rng.integers(0, 4, beats)
        else:
            angle = rng.uniform(0, 2 * np.pi, beats)
        x[position:position + length] += amplitude * np.exp(1j * angle)
    i = np.clip(np.round(x.real), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    q = np.clip(np.round(x.imag), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    clipped = (i == FULL_SCALE) | (i == -FULL_SCALE - 1) | (q == FULL_SCALE) | (q == -FULL_SCALE - 1)
    return i, q, clipped
