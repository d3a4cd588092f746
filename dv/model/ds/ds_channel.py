# ============================================================================
# ds_channel.py : spread-burst synthesizer of one Mintaka-DS channel
# ============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import airframe  # noqa: E402
import channel   # noqa: E402
import ds_codes  # noqa: E402

CHIPS = 64
CHIP_RATE = 9600.0
BAUD = CHIP_RATE / CHIPS                  # 150 symbols per second
SAMPLES_PER_CHIP = channel.SAMPLE_RATE / CHIP_RATE
SAMPLES_PER_SYMBOL = SAMPLES_PER_CHIP * CHIPS
PREAMBLE_SYMBOLS = 64
SYNC_END_SYMBOL = PREAMBLE_SYMBOLS + airframe.SYNC_BITS - 1
NOISE_DBFS = -30.0                        # complex noise power over the 38.4 kHz band
FILTER_DELAY = 16                         # beats from filter input to output centre


# ----------------------------------------------------------------------------
# Codes and frames
# ----------------------------------------------------------------------------
_CODES = None


def codes():
    """The sixteen test code words, bit n = chip n."""
    global _CODES
    if _CODES is None:
        _CODES = ds_codes.read_codes()
    return _CODES


def code_chips(word):
    return ds_codes.chips(word)


def frame_bits(payload, crc_error=False, length=None):
    """Mintaka-RX frame bits behind a 64-symbol alternating preamble."""
    rx = airframe.frame_bits(payload, crc_error, length)
    preamble = np.array([1, 0] * (PREAMBLE_SYMBOLS // 2), dtype=np.uint8)
    return np.concatenate([preamble, rx[airframe.PREAMBLE_SYMBOLS:]])


def spread(symbols, word):
    """Chip stream: symbol a multiplies one period of the code."""
    return (np.asarray(symbols, dtype=float)[:, None] * code_chips(word)[None, :]).ravel()


# ----------------------------------------------------------------------------
# Levels
# ----------------------------------------------------------------------------
def signal_dbfs(ebn0_db, noise_dbfs=NOISE_DBFS):
    """Burst level for an Eb/N0 (one bit per symbol) over the noise level."""
    return noise_dbfs + ebn0_db - 10.0 * np.log10(channel.SAMPLE_RATE / BAUD)


def noise_power(noise_dbfs=NOISE_DBFS):
    return channel.dbfs_power(noise_dbfs)


# ----------------------------------------------------------------------------
# Bursts
# ----------------------------------------------------------------------------
class SpreadBurst(channel.Burst):
    """A spread frame, shaped as RRC chips by the narrowband burst model.

    start is the centre of chip 0 of symbol 0 in input samples, ppm the
    clock offset (positive is fast) and freq_hz the carrier offset.
    """

    def __init__(self, bits, word, start, level_dbfs, freq_hz=0.0, ppm=0.0,
                 phase=0.0, symbols=None):
        self.bits = np.asarray(bits, dtype=np.uint8)
        self.word = word
        sent = self.bits if symbols is None else self.bits[:symbols]
        super().__init__(spread(airframe.bits_to_symbols(sent), word), CHIP_RATE, start,
                         level_dbfs, freq_hz, ppm, phase)

    def chip_period(self):
        return self.period()

    def symbol_start(self, symbol):
        """Centre of chip 0 of a symbol, input samples."""
        return self.centre(symbol * CHIPS)

    def code_phase(self, beat):
        """True search hypothesis phase at a filter-output beat, half chips.

        Hypothesis t (line sample t is beat 2t) is aligned when sample t
        holds the last chip of a symbol. Returns t modulo 128 as a float.
        """
        return aligned_phase(self.start, self.ppm, beat)


def aligned_phase(start, ppm, beat):
    """Code phase of the aligned hypothesis near a beat, in half chips mod 128.

    The last chip of symbol s is centred on input sample
    start + (64 s + 63) Tc and leaves the matched filter 16 beats later, so
    the aligned line sample is t = (start + 16 + (64 s + 63) Tc) / 2.
    """
    tc = SAMPLES_PER_CHIP / (1.0 + np.asarray(ppm) * 1e-6)
    chip = (np.asarray(beat) - FILTER_DELAY - np.asarray(start)) / tc
    symbol = np.floor((chip - (CHIPS - 1)) / CHIPS)
    t = (np.asarray(start) + FILTER_DELAY + (CHIPS * symbol + CHIPS - 1) * tc) / 2.0
    return np.mod(t, 128.0)


def make_burst(rng, word, ebn0_db, freq_hz, ppm, start, payload=None, length=None,
               phase=None, noise_dbfs=NOISE_DBFS, symbols=None, inverted=False):
    """One SpreadBurst with a random payload unless one is given.

    symbols limits the symbols sent (the preamble and sync word only, for
    example), to save time where the rest of the frame is not needed.
    """
    if payload is None:
        payload = rng.integers(0, 256, 16 if length is None else length,
                               dtype=np.uint8).tobytes()
    bits = frame_bits(payload)
    if inverted:
        bits = 1 - bits
    if phase is None:
        phase = rng.uniform(0.0, 2.0 * np.pi)
    burst = SpreadBurst(bits, word, start, signal_dbfs(ebn0_db, noise_dbfs), freq_hz, ppm,
                        phase, symbols)
    burst.payload = payload
    return burst


def synthesize(n_samples, bursts, rng, noise_dbfs=NOISE_DBFS, impulses=(), adjacent=None):
    """Complex 12-bit input of one channel (I + jQ) and the clip flags.

    noise_dbfs None gives no noise.
    """
    noise = 0.0 if noise_dbfs is None else noise_power(noise_dbfs)
    i, q, clipped = channel.synthesize(n_samples, bursts, rng, noise, impulses, adjacent)
    return i + 1j * q, clipped


def burst_input(rng, word, ebn0_db, freq_hz=0.0, ppm=0.0, lead_symbols=0.0,
                n_samples=None, noise_dbfs=NOISE_DBFS, symbols=None, **kwargs):
    """Noise, then one burst starting lead_symbols symbols in (fractional).

    Returns the complex input and the burst, whose start, bits and payload
    describe what was sent.
    """
    start = lead_symbols * SAMPLES_PER_SYMBOL + channel.PULSE_SPAN * SAMPLES_PER_CHIP
    burst = make_burst(rng, word, ebn0_db, freq_hz, ppm, start, noise_dbfs=noise_dbfs,
                       symbols=symbols, **kwargs)
    if n_samples is None:
        n_samples = int(np.ceil(burst.end())) + 1
    x, _ = synthesize(n_samples, [burst], rng, noise_dbfs)
    return x, burst
