"""Ackee-PDC check codes"""

import numpy as np


def _table(poly, width):
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    table = np.zeros(256, dtype=np.uint64)
    for byte in range(256):
        reg = byte << (width - 8)
        for _ in range(8):
            reg = ((reg << 1) ^ poly) if reg & top else (reg << 1)
        table[byte] = reg & mask
    return [int(value) for value in table]


_CRC16 = _table(0x1021, 16)
_CRC32 = _table(0x04C11DB7, 32)


def crc16_bytes(data, crc=0xFFFF):
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ _CRC16[((crc >> 8) ^ byte) & 0xFF]
    return crc


def crc32_bytes(data, crc=0xFFFFFFFF):
    for byte in data:
        crc = ((crc << 8) & 0xFFFFFFFF) ^ _CRC32[((crc >> 24) ^ byte) & 0xFF]
    return crc


def _bytes_of(value, nbytes):
    return value.to_bytes(nbytes, "big")


def frame_crc16(sync, body, marker):
    """CRC-16/IBM-3740 of a frame: sync, body words and marker bits 31:16."""
    crc = crc16_bytes(_bytes_of(sync, 4))
    for word in body:
        crc = crc16_bytes(_bytes_of(word, 4), crc)
    return crc16_bytes(_bytes_of(marker >> 16, 2), crc)


def event_crc32(beats):
    """CRC-32/BZIP2 over 64-bit beats, most significant bit first."""
    crc = 0xFFFFFFFF
    for beat in beats:
        crc = crc32_bytes(_bytes_of(beat, 8), crc)
    return crc ^ 0xFFFFFFFF
