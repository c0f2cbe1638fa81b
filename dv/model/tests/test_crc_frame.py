"""CRC-32 trailer and frame fields."""

import zlib

import numpy as np
import pytest

from tromodel import crc, defs, frame

SEED_FRAMES = 396
# Residue of the zlib CRC-32 over a message followed by its own CRC, little-endian
CRC32_RESIDUE = 0x2144DF1C


def test_residue_over_400_bytes():
    rng = np.random.default_rng(SEED_FRAMES)
    assert defs.value("TRO_CRC_RESIDUE") == CRC32_RESIDUE
    for _ in range(50):
        data = crc.frame_to_bytes(frame.random_frame(rng))
        assert len(data) == 400
        assert zlib.crc32(data) == CRC32_RESIDUE


def test_crc_bit_i_at_frame_bit_3168_plus_i():
    rng = np.random.default_rng(SEED_FRAMES + 1)
    bits = frame.random_frame(rng)
    data = crc.frame_to_bytes(bits)
    value = zlib.crc32(data[:396])
    assert int.from_bytes(data[396:400], "little") == value
    assert all(bits[3168 + i] == (value >> i) & 1 for i in range(32))
    assert all(data[j] >> i & 1 == bits[8 * j + i] for j in (0, 1, 399) for i in range(8))


def test_every_single_bit_flip_fails_the_crc():
    rng = np.random.default_rng(SEED_FRAMES + 2)
    bits = frame.random_frame(rng)
    assert crc.crc_ok(bits)
    for position in range(len(bits)):
        bits[position] ^= 1
        assert not crc.crc_ok(bits)
        bits[position] ^= 1


def _tile(fields, width):
    used = np.zeros(width, dtype=int)
    for lsb, field_width in fields:
        used[lsb:lsb + field_width] += 1
    return used


def test_header_fields_tile_the_header_once():
    assert np.all(_tile(frame.HEADER_FIELDS.values(), defs.value("TRO_HDR_W")) == 1)


def test_link_state_fields_tile_the_word_once():
    places = list(frame.WORD_FIELDS.values())
    for position in range(frame.POSITIONS):
        places += [(lsb + frame.LS_PATH_WIDTH * position, width) for lsb, width in frame.PATH_FIELDS.values()]
    assert np.all(_tile(places, frame.LINK_STATE_WIDTH) == 1)


def test_frame_regions_add_up():
    assert defs.value("TRO_PAYLOAD_LSB") == defs.value("TRO_HDR_W")
    assert defs.value("TRO_PAYLOAD_LSB") + defs.value("TRO_PAYLOAD_W") == defs.value("TRO_TRAILER_LSB")
    assert defs.value("TRO_LINK_STATE_LSB") + defs.value("TRO_LINK_STATE_W") == defs.value("TRO_CRC_LSB")
    assert defs.value("TRO_CRC_LSB") + defs.value("TRO_CRC_W") == defs.value("TRO_FRAME_BITS")
    assert 8 * defs.value("TRO_CRC_COVER_BYTES") == defs.value("TRO_CRC_LSB")


def test_pack_unpack_round_trip():
    rng = np.random.default_rng(SEED_FRAMES + 3)
    header = {"kind": 1, "epoch": 1, "psn": 127, "bsn": 1023, "vc": 1, "dest": 9, "ack_path": 2,
              "ack_epoch": 1, "ack_base": 100, "ack_nak": 1, "ack_chunk": 7, "ack_map": 0xA5,
              "credit_vc": 1, "credit_count": 777, "rx_health": 11}
    slots = [int(rng.integers(0, 1 << 62)) << 450 | position for position in range(6)]
    state = {"counter": 9, "psn_low": 120, "init": 1,
             "paths": [{"park": 1, "tx_state": 3, "restart": 0}, {"park": 0, "tx_state": 1, "restart": 1},
                       {"park": 0, "tx_state": 0, "restart": 0}, {"park": 1, "tx_state": 2, "restart": 1}]}
    bits = frame.pack_frame(header, slots, state)
    unpacked = frame.unpack_frame(bits)
    assert unpacked["crc_ok"]
    assert unpacked["header"] == {**header, "reserved": 0}
    assert unpacked["slots"] == slots
    assert unpacked["link_state"] == state
    lsb, width = defs.field("TRO_HDR_PSN")
    assert int("".join(str(b) for b in bits[lsb:lsb + width][::-1]), 2) == 127


def test_field_out_of_range_is_refused():
    with pytest.raises(ValueError):
        frame.pack_header({"psn": 128})
    with pytest.raises(ValueError):
        frame.pack_header({"nonsense": 1})


def test_defs_parser(tmp_path):
    include = tmp_path / "sample.vh"
    include.write_text("`ifndef A_VH\n`define A_VH\n`define A_W 12\n`define A_FIELD 9:3 // note\n`define A_BIT 2\n"
                       "`define A_HEX 32'h2144df1c\n`define A_BIN 7'b1000011\n")
    table = defs.parse(include)
    assert table == {"A_W": 12, "A_FIELD": (9, 3), "A_BIT": 2, "A_HEX": 0x2144DF1C, "A_BIN": 0b1000011}
    include.write_text("`define A_BAD foo + 1\n")
    with pytest.raises(ValueError):
        defs.parse(include)
