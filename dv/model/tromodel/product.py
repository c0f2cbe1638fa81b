"""64x64 product code block, beat layout and the hard decoder reference."""

import numpy as np

from . import defs, hamming

SIDE = defs.value("TRO_CODE_N")
INFO_SIDE = defs.value("TRO_CODE_K")
LAST_INFO_ROW = defs.value("TRO_LAST_INFO_ROW")
LAST_ROW_FRAME_COLUMNS = defs.value("TRO_LAST_ROW_FRAME_COLS")
FRAME_BITS = defs.value("TRO_FRAME_BITS")
BLOCK_BEATS = defs.value("TRO_BLOCK_BEATS")
ROWS_PER_BEAT = defs.value("TRO_ROWS_PER_BEAT")
BEAT_WIDTH = defs.value("TRO_BEAT_W")
REL_WIDTH = defs.value("TRO_REL_W")
REL_MAX = (1 << REL_WIDTH) - 1
FRAME_BEATS = defs.value("TRO_FRAME_BEATS")
FRAME_BEAT_WIDTH = defs.value("TRO_FRAME_BEAT_W")
FRAME_LAST_BEAT_WIDTH = defs.value("TRO_FRAME_LAST_BEAT_W")

if INFO_SIDE * INFO_SIDE - FRAME_BITS != INFO_SIDE - LAST_ROW_FRAME_COLUMNS:
    raise ValueError("frame size does not fill the information rows as expected")

# Shortened bits: row 56, columns 8..56
SHORTENED = np.zeros((SIDE, SIDE), dtype=bool)
SHORTENED[LAST_INFO_ROW, LAST_ROW_FRAME_COLUMNS:INFO_SIDE] = True

OK = 0
ESCALATE = 1
HARD_PASSES = 2


def bits_to_int(bits):
    """Bit i of the result is bits[i]."""
    packed = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")
    return int.from_bytes(packed.tobytes(), "little")


def int_to_bits(value, width):
    raw = int(value).to_bytes((width + 7) // 8, "little")
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    if value >> width:
        raise ValueError(f"value does not fit in {width} bits")
    return bits[:width].copy()


def frame_to_info(frame):
    frame = np.asarray(frame, dtype=np.uint8)
    if frame.shape[-1] != FRAME_BITS:
        raise ValueError(f"frame must have {FRAME_BITS} bits")
    info = np.zeros(frame.shape[:-1] + (INFO_SIDE * INFO_SIDE,), dtype=np.uint8)
    info[..., :FRAME_BITS] = frame
    return info.reshape(frame.shape[:-1] + (INFO_SIDE, INFO_SIDE))


def block_to_frame(block):
    block = np.asarray(block)
    info = block[..., :INFO_SIDE, :INFO_SIDE]
    return info.reshape(block.shape[:-2] + (INFO_SIDE * INFO_SIDE,))[..., :FRAME_BITS].astype(np.uint8)


def encode(frame):
    """Encode one frame (3200 bits) or a stack of frames into 64x64 blocks."""
    info = frame_to_info(frame)
    rows = hamming.encode(info)
    columns = hamming.encode(np.swapaxes(rows, -1, -2))
    return np.swapaxes(columns, -1, -2).copy()


def checks(blocks):
    """Row and column syndromes and parities of (..., 64, 64) blocks."""
    blocks = np.asarray(blocks, dtype=np.uint8)
    row_syndrome, row_parity = hamming.syndrome(blocks)
    column_syndrome, column_parity = hamming.syndrome(np.swapaxes(blocks, -1, -2))
    return row_syndrome, row_parity, column_syndrome, column_parity


def all_checks_zero(blocks):
    row_syndrome, row_parity, column_syndrome, column_parity = checks(blocks)
    return ((row_syndrome == 0) & (row_parity == 0)).all(axis=-1) & (
        (column_syndrome == 0) & (column_parity == 0)
    ).all(axis=-1)


def hard_pass(blocks):
    """One pass: every row, then every column. Returns (blocks, flips per block)."""
    blocks, row_status, _ = hamming.decode(blocks, SHORTENED)
    columns, column_status, _ = hamming.decode(np.swapaxes(blocks, -1, -2), SHORTENED.T)
    flips = (row_status == hamming.CORRECTED).sum(axis=-1)
    flips += (column_status == hamming.CORRECTED).sum(axis=-1)
    return np.swapaxes(columns, -1, -2).copy(), flips


def hard_decode(blocks, passes=HARD_PASSES):
    """Hard decoder reference on received hard bits.

    Takes one 64x64 block or a stack of them. The received shortened bits
    are zeroed first, because they are certain. Returns the corrected
    blocks, the verdict (OK or ESCALATE) and the number of corrections made
    over all passes. A bit that is flipped twice counts twice.
    """
    blocks = np.array(blocks, dtype=np.uint8, copy=True)
    blocks[..., SHORTENED] = 0
    corrected = np.zeros(blocks.shape[:-2], dtype=np.int64)
    for _ in range(passes):
        blocks, flips = hard_pass(blocks)
        corrected += flips
    verdict = np.where(all_checks_zero(blocks), OK, ESCALATE)
    return blocks, verdict, corrected


def block_to_beats(block):
    """Eight 512-bit beat values of one block. Row r is at bit 64*(r%8)."""
    block = np.asarray(block, dtype=np.uint8)
    return [bits_to_int(block[ROWS_PER_BEAT * beat:ROWS_PER_BEAT * (beat + 1)].reshape(-1))
            for beat in range(BLOCK_BEATS)]


def beats_to_block(beats):
    bits = [int_to_bits(beat, BEAT_WIDTH) for beat in beats]
    return np.concatenate(bits).reshape(SIDE, SIDE)


def rel_to_beats(rel):
    """Eight 1536-bit reliability values. Beat bit i has its value at bits 3i..3i+2."""
    rel = np.asarray(rel, dtype=np.uint8)
    if rel.max(initial=0) > REL_MAX:
        raise ValueError("reliability out of range")
    weights = 1 << np.arange(REL_WIDTH)
    beats = []
    for beat in range(BLOCK_BEATS):
        values = rel[ROWS_PER_BEAT * beat:ROWS_PER_BEAT * (beat + 1)].reshape(-1)
        bits = ((values[:, None] & weights) != 0).astype(np.uint8).reshape(-1)
        beats.append(bits_to_int(bits))
    return beats


def beats_to_rel(beats):
    weights = 1 << np.arange(REL_WIDTH)
    rows = []
    for beat in beats:
        bits = int_to_bits(beat, BEAT_WIDTH * REL_WIDTH).reshape(BEAT_WIDTH, REL_WIDTH)
        rows.append(bits @ weights)
    return np.concatenate(rows).reshape(SIDE, SIDE).astype(np.uint8)


def frame_beats(frame):
    """Eight internal frame beats: 456 bits each, the last one 8 bits wide."""
    frame = np.asarray(frame, dtype=np.uint8)
    beats = []
    for beat in range(FRAME_BEATS):
        low = FRAME_BEAT_WIDTH * beat
        width = FRAME_BEAT_WIDTH if beat < FRAME_BEATS - 1 else FRAME_LAST_BEAT_WIDTH
        beats.append(bits_to_int(frame[low:low + width]))
    return beats
