"""Frame CRC-32, computed as zlib computes it."""

import zlib

import numpy as np

from . import defs

FRAME_BITS = defs.value("TRO_FRAME_BITS")
FRAME_BYTES = defs.value("TRO_FRAME_BYTES")
COVER_BYTES = defs.value("TRO_CRC_COVER_BYTES")
CRC_LSB = defs.value("TRO_CRC_LSB")
CRC_WIDTH = defs.value("TRO_CRC_W")
RESIDUE = defs.value("TRO_CRC_RESIDUE")


def frame_to_bytes(frame):
    """Byte j holds frame bits 8j..8j+7, bit 8j+i as its bit i."""
    frame = np.asarray(frame, dtype=np.uint8)
    if frame.shape != (FRAME_BITS,):
        raise ValueError(f"frame must have {FRAME_BITS} bits")
    return np.packbits(frame, bitorder="little").tobytes()


def bytes_to_frame(data):
    if len(data) != FRAME_BYTES:
        raise ValueError(f"frame must have {FRAME_BYTES} bytes")
    return np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")


def frame_crc(frame):
    return zlib.crc32(frame_to_bytes(frame)[:COVER_BYTES])


def insert_crc(frame):
    """Return a copy of the frame with its CRC stored little-endian in bytes 396..399."""
    frame = np.array(frame, dtype=np.uint8, copy=True)
    value = frame_crc(frame)
    frame[CRC_LSB:CRC_LSB + CRC_WIDTH] = (value >> np.arange(CRC_WIDTH)) & 1
    return frame


def stored_crc(frame):
    bits = np.asarray(frame[CRC_LSB:CRC_LSB + CRC_WIDTH], dtype=np.int64)
    return int((bits << np.arange(CRC_WIDTH)).sum())


def crc_ok(frame):
    return frame_crc(frame) == stored_crc(frame)
