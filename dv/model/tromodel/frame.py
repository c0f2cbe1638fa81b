"""Flit frame packing and unpacking, with field positions read from the RTL include file."""

import numpy as np

from . import crc, defs
from .product import bits_to_int, int_to_bits

FRAME_BITS = defs.value("TRO_FRAME_BITS")
SLOTS = defs.value("TRO_SLOTS")
SLOT_WIDTH = defs.value("TRO_SLOT_W")
PAYLOAD_LSB = defs.value("TRO_PAYLOAD_LSB")
LINK_STATE_LSB = defs.value("TRO_LINK_STATE_LSB")
LINK_STATE_WIDTH = defs.value("TRO_LINK_STATE_W")
POSITIONS = defs.value("TRO_POSITIONS")
LS_PATH_WIDTH = defs.value("TRO_LS_PATH_W")

HEADER_FIELDS = defs.fields("TRO_HDR_")
LINK_STATE_FIELDS = defs.fields("TRO_LS_")

# Link-state fields inside the first group repeat once per bundle position
PATH_FIELDS = {name: (lsb, width) for name, (lsb, width) in LINK_STATE_FIELDS.items()
               if lsb + width <= LS_PATH_WIDTH}
WORD_FIELDS = {name: place for name, place in LINK_STATE_FIELDS.items() if name not in PATH_FIELDS}

KIND_DATA = defs.value("TRO_KIND_DATA")
KIND_CONTROL = defs.value("TRO_KIND_CONTROL")


def _put(word, lsb, width, value, name):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name}={value} does not fit in {width} bits")
    return word | (value << lsb)


def _get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def pack_link_state(state):
    """state has 'paths' (four dicts of park, tx_state, restart) and the word-level fields."""
    word = 0
    for position, path in enumerate(state.get("paths", [])):
        if position >= POSITIONS:
            raise ValueError("more paths than bundle positions")
        for name, (lsb, width) in PATH_FIELDS.items():
            word = _put(word, lsb + LS_PATH_WIDTH * position, width, path.get(name, 0), name)
    for name, (lsb, width) in WORD_FIELDS.items():
        word = _put(word, lsb, width, state.get(name, 0), name)
    return word


def unpack_link_state(word):
    paths = [{name: _get(word, lsb + LS_PATH_WIDTH * position, width)
              for name, (lsb, width) in PATH_FIELDS.items()} for position in range(POSITIONS)]
    state = {name: _get(word, lsb, width) for name, (lsb, width) in WORD_FIELDS.items()}
    state["paths"] = paths
    return state


def pack_header(header):
    unknown = set(header) - set(HEADER_FIELDS)
    if unknown:
        raise ValueError(f"unknown header fields {sorted(unknown)}")
    word = 0
    for name, (lsb, width) in HEADER_FIELDS.items():
        word = _put(word, lsb, width, header.get(name, 0), name)
    return word


def unpack_header(word):
    return {name: _get(word, lsb, width) for name, (lsb, width) in HEADER_FIELDS.items()}


def pack_frame(header, slots, link_state):
    """Build a 3200-bit frame with its CRC. link_state is a dict or a 32-bit value."""
    if len(slots) != SLOTS:
        raise ValueError(f"a frame has {SLOTS} slots")
    if isinstance(link_state, dict):
        link_state = pack_link_state(link_state)
    frame = np.zeros(FRAME_BITS, dtype=np.uint8)
    header_word = pack_header(header)
    frame[:PAYLOAD_LSB] = int_to_bits(header_word, PAYLOAD_LSB)
    for index, slot in enumerate(slots):
        low = PAYLOAD_LSB + SLOT_WIDTH * index
        frame[low:low + SLOT_WIDTH] = int_to_bits(slot, SLOT_WIDTH)
    frame[LINK_STATE_LSB:LINK_STATE_LSB + LINK_STATE_WIDTH] = int_to_bits(link_state, LINK_STATE_WIDTH)
    return crc.insert_crc(frame)


def unpack_frame(frame):
    frame = np.asarray(frame, dtype=np.uint8)
    slots = [bits_to_int(frame[PAYLOAD_LSB + SLOT_WIDTH * index:PAYLOAD_LSB + SLOT_WIDTH * (index + 1)])
             for index in range(SLOTS)]
    link_word = bits_to_int(frame[LINK_STATE_LSB:LINK_STATE_LSB + LINK_STATE_WIDTH])
    return {
        "header": unpack_header(bits_to_int(frame[:PAYLOAD_LSB])),
        "slots": slots,
        "link_state": unpack_link_state(link_word),
        "link_state_word": link_word,
        "crc": crc.stored_crc(frame),
        "crc_ok": crc.crc_ok(frame),
    }


def random_frame(rng, kind=KIND_DATA):
    """A data frame with random fields, payload and link state, and a valid CRC."""
    header = {name: int(rng.integers(0, 1 << width)) for name, (_, width) in HEADER_FIELDS.items()}
    header["kind"] = kind
    header["reserved"] = 0
    slots = [bits_to_int(rng.integers(0, 2, SLOT_WIDTH, dtype=np.uint8)) for _ in range(SLOTS)]
    state = {name: int(rng.integers(0, 1 << width)) for name, (_, width) in WORD_FIELDS.items()}
    state["reserved"] = 0
    state["paths"] = [{name: int(rng.integers(0, 1 << width)) for name, (_, width) in PATH_FIELDS.items()}
                      for _ in range(POSITIONS)]
    return pack_frame(header, slots, state)
