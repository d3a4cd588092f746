# ============================================================================
# airframe.py : air frame bits, symbols and CRC-16
# ============================================================================

import numpy as np

PREAMBLE_SYMBOLS = 32
SYNC_WORD = 0x2DD4
SYNC_BITS = 16
MAX_LENGTH = 64
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF

# symbol index of the last sync symbol, counted from the first preamble symbol
SYNC_END_SYMBOL = PREAMBLE_SYMBOLS + SYNC_BITS - 1


def crc16(data, crc=CRC_INIT):
    for byte in bytes(data):
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


assert crc16(b"123456789") == 0x29B1, "CRC-16 known answer"


def byte_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))


def frame_bits(payload, crc_error=False, length=None):
    """Bits of one frame in order of transmission.

    length overrides the length byte (a bad length above 64 is sent as given,
    followed by the payload and a CRC over what was sent). crc_error flips the
    last CRC bit.
    """
    payload = bytes(payload)
    length = len(payload) if length is None else length
    body = bytes([length & 0xFF]) + payload
    crc = crc16(body)
    if crc_error:
        crc ^= 0x0001
    preamble = np.array([1, 0] * (PREAMBLE_SYMBOLS // 2), dtype=np.uint8)
    sync = byte_bits(SYNC_WORD.to_bytes(2, "big"))
    return np.concatenate([preamble, sync, byte_bits(body),
                           byte_bits(crc.to_bytes(2, "big"))])


def bits_to_symbols(bits, inverted=False):
    symbols = 2.0 * np.asarray(bits, dtype=float) - 1.0
    return -symbols if inverted else symbols


def frame_symbols(payload, crc_error=False, length=None, inverted=False):
    return bits_to_symbols(frame_bits(payload, crc_error, length), inverted)
