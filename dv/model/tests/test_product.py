"""Product code layout and the hard decoder reference."""

import numpy as np
import pytest

from tromodel import crc, frame, hamming, product
from tromodel.product import OK, ESCALATE, SHORTENED, SIDE

SEED_FRAMES = 3200
SEED_PAIRS = 4096
RANDOM_PAIRS = 20000


@pytest.fixture(scope="module")
def sent():
    rng = np.random.default_rng(SEED_FRAMES)
    sent_frame = frame.random_frame(rng)
    return sent_frame, product.encode(sent_frame)


def _decode_errors(codeword, flat_positions):
    """Decode copies of codeword, each with one row of flat_positions flipped."""
    flat_positions = np.atleast_2d(flat_positions)
    blocks = np.tile(codeword.reshape(-1), (len(flat_positions), 1))
    for column in flat_positions.T:
        blocks[np.arange(len(blocks)), column] ^= 1
    return product.hard_decode(blocks.reshape(-1, SIDE, SIDE))


# Encoding and layout

def test_every_row_and_column_is_a_codeword(sent):
    _, codeword = sent
    assert product.all_checks_zero(codeword)
    assert not codeword[SHORTENED].any()


def test_frame_bit_k_sits_at_row_k_div_57(sent):
    sent_frame, codeword = sent
    for k in (0, 56, 57, 3191, 3192, 3199):
        assert codeword[k // 57, k % 57] == sent_frame[k]
    assert np.array_equal(product.block_to_frame(codeword), sent_frame)


def test_information_part_is_systematic(sent):
    sent_frame, codeword = sent
    rows = hamming.encode(product.frame_to_info(sent_frame))
    assert np.array_equal(codeword[:57], rows)


def test_beat_layout():
    block = np.zeros((SIDE, SIDE), dtype=np.uint8)
    block[19, 45] = 1
    beats = product.block_to_beats(block)
    assert beats == [0, 0, 1 << (64 * 3 + 45), 0, 0, 0, 0, 0]
    assert np.array_equal(product.beats_to_block(beats), block)
    lane = (64 * 3 + 45) // 128
    assert (beats[2] >> (128 * lane)) & ((1 << 128) - 1) == 1 << (64 * 3 + 45 - 128 * lane)


def test_reliability_layout():
    rel = np.zeros((SIDE, SIDE), dtype=np.uint8)
    rel[63, 63] = 5
    rel[0, 1] = 6
    beats = product.rel_to_beats(rel)
    assert beats[0] == 6 << 3
    assert beats[7] == 5 << (3 * 511)
    assert np.array_equal(product.beats_to_rel(beats), rel)


def test_frame_beats():
    bits = np.zeros(product.FRAME_BITS, dtype=np.uint8)
    bits[[0, 455, 456, 3191, 3192, 3199]] = 1
    beats = product.frame_beats(bits)
    assert beats[0] == 1 | (1 << 455)
    assert beats[1] == 1
    assert beats[6] == 1 << 455
    assert beats[7] == 0x81


# Hard decoder

def test_clean_block_passes_untouched(sent):
    sent_frame, codeword = sent
    decoded, verdict, corrected = product.hard_decode(codeword)
    assert np.array_equal(decoded, codeword) and verdict == OK and corrected == 0


def test_every_single_error_is_corrected(sent):
    _, codeword = sent
    positions = np.arange(SIDE * SIDE)[:, None]
    decoded, verdict, corrected = _decode_errors(codeword, positions)
    assert np.all(decoded == codeword)
    assert np.all(verdict == OK)
    # A flipped shortened bit is zeroed before decoding and is not a correction
    assert np.array_equal(corrected, np.where(SHORTENED.reshape(-1), 0, 1))


def _check_pairs(codeword, pairs):
    decoded, verdict, corrected = _decode_errors(codeword, pairs)
    assert np.all(decoded == codeword)
    assert np.all(verdict == OK)
    expected = 2 - SHORTENED.reshape(-1)[pairs].sum(axis=1)
    assert np.array_equal(corrected, expected)


@pytest.mark.parametrize("axis", ["row", "column"])
def test_every_double_error_in_one_line_is_corrected(sent, axis):
    # The line's SEC-DED refuses the pair and the crossing lines each see one error
    _, codeword = sent
    first, second = np.triu_indices(SIDE, 1)
    for line in range(SIDE):
        if axis == "row":
            pairs = np.stack([line * SIDE + first, line * SIDE + second], axis=1)
        else:
            pairs = np.stack([first * SIDE + line, second * SIDE + line], axis=1)
        _check_pairs(codeword, pairs)


def test_random_double_errors_are_corrected(sent):
    _, codeword = sent
    rng = np.random.default_rng(SEED_PAIRS)
    pairs = np.array([rng.choice(SIDE * SIDE, 2, replace=False) for _ in range(RANDOM_PAIRS)])
    _check_pairs(codeword, pairs)


def test_second_pass_fixes_shared_column_pattern(sent):
    # Rows 3 and 40 each hold two errors and share column 10. The first
    # column pass fixes columns 20 and 30 and leaves column 10 with two.
    _, codeword = sent
    errors = [(3, 10), (3, 20), (40, 10), (40, 30)]
    received = codeword.copy()
    for row, column in errors:
        received[row, column] ^= 1
    once, _, corrected_once = product.hard_decode(received, passes=1)
    assert sorted(map(tuple, np.argwhere(once != codeword))) == [(3, 10), (40, 10)]
    assert corrected_once == 2
    decoded, verdict, corrected = product.hard_decode(received)
    assert np.array_equal(decoded, codeword) and verdict == OK and corrected == 4


def test_square_of_errors_escalates_unchanged(sent):
    _, codeword = sent
    received = codeword.copy()
    received[np.ix_([5, 44], [7, 60])] ^= 1
    decoded, verdict, corrected = product.hard_decode(received)
    assert np.array_equal(decoded, received) and verdict == ESCALATE and corrected == 0


@pytest.mark.parametrize("direction", ["rows", "columns"])
def test_residual_seen_in_one_direction_only_escalates(sent, direction):
    _, codeword = sent
    first_three = [0, 1, 2]
    fourth = int(hamming.POSITION_OF_SYNDROME[np.bitwise_xor.reduce(hamming.COLUMN_SYNDROME[first_three])])
    support = first_three + [fourth]
    received = codeword.copy()
    if direction == "rows":
        received[np.ix_([10, 20], support)] ^= 1
    else:
        received[np.ix_(support, [10, 20])] ^= 1
    decoded, verdict, corrected = product.hard_decode(received)
    assert np.array_equal(decoded, received) and verdict == ESCALATE and corrected == 0


def test_residual_check_includes_overall_parity():
    # Four ones in column 63 forming a column codeword: every syndrome is zero
    # but four rows have odd parity
    first_three = [0, 1, 2]
    fourth = int(hamming.POSITION_OF_SYNDROME[np.bitwise_xor.reduce(hamming.COLUMN_SYNDROME[first_three])])
    block = np.zeros((SIDE, SIDE), dtype=np.uint8)
    block[first_three + [fourth], 63] = 1
    row_syndrome, row_parity, column_syndrome, column_parity = product.checks(block)
    assert not row_syndrome.any() and not column_syndrome.any() and not column_parity.any()
    assert row_parity.sum() == 4
    assert not product.all_checks_zero(block)
    assert not product.all_checks_zero(block.T)


def test_row_56_correction_into_shortened_column_is_refused(sent):
    _, codeword = sent
    # Errors in row 56 at columns 0, 1 and 57 whose syndrome names a shortened column
    columns = [0, 1, 57]
    named = hamming.POSITION_OF_SYNDROME[np.bitwise_xor.reduce(hamming.COLUMN_SYNDROME[columns])]
    assert 8 <= named <= 56
    received = codeword.copy()
    received[56, columns] ^= 1
    _, status, _ = hamming.decode(received[56], SHORTENED[56])
    assert status == hamming.DETECTED
    decoded, verdict, corrected = product.hard_decode(received)
    assert np.array_equal(decoded, codeword) and verdict == OK and corrected == 3


def test_received_shortened_bits_are_ignored(sent):
    _, codeword = sent
    received = codeword.copy()
    received[SHORTENED] = 1
    decoded, verdict, corrected = product.hard_decode(received)
    assert np.array_equal(decoded, codeword) and verdict == OK and corrected == 0


def test_all_zero_syndrome_blocks_are_never_altered(sent):
    _, codeword = sent
    rng = np.random.default_rng(SEED_FRAMES + 1)
    added = product.encode(rng.integers(0, 2, (256, product.FRAME_BITS), dtype=np.uint8))
    received = codeword ^ added
    assert np.all(product.all_checks_zero(received))
    decoded, verdict, corrected = product.hard_decode(received)
    assert np.array_equal(decoded, received)
    assert np.all(verdict == OK) and np.all(corrected == 0)


def test_miscorrection_reaches_a_wrong_codeword_the_crc_catches(sent):
    sent_frame, codeword = sent
    # A weight-16 codeword on rows and columns {0, 1, 2, x}, less one bit. Row 0
    # then holds three errors and its decode completes the wrong codeword.
    first_three = [0, 1, 2]
    fourth = int(hamming.POSITION_OF_SYNDROME[np.bitwise_xor.reduce(hamming.COLUMN_SYNDROME[first_three])])
    support = first_three + [fourth]
    received = codeword.copy()
    received[np.ix_(support, support)] ^= 1
    received[0, 0] ^= 1
    decoded, verdict, corrected = product.hard_decode(received)
    assert verdict == OK and corrected == 1
    assert not np.array_equal(decoded, codeword)
    assert not crc.crc_ok(product.block_to_frame(decoded))
