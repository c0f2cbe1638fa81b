"""Float and fixed-point soft decoders against hand-worked cases and a literal per-word reference."""

import numpy as np
import pytest

from tromodel import channel, product, soft_fixed, soft_float
from tromodel.product import SHORTENED, SIDE

SEED_FRAMES = 5700
SEED_WORDS = 5701
SEED_ERRORS = 5702
SEED_NOISE = 5703

GENERATOR = 0b1000011
NO_SHORTENED = np.zeros(SIDE, dtype=bool)
ROW_56_SHORTENED = SHORTENED[56]
COLUMN_8_SHORTENED = SHORTENED[:, 8]


def _frames(count, seed=SEED_FRAMES):
    return np.random.default_rng(seed).integers(0, 2, (count, product.FRAME_BITS), dtype=np.uint8)


def _float_values(hard, rel):
    """Float channel values at the middle of each reliability interval."""
    return (1.0 - 2.0 * hard) * (2.0 * rel + 1.0) / 8.0


def _decode_both(hard, rel):
    return soft_fixed.decode(hard, rel), soft_float.decode(_float_values(hard, rel))


# Literal reference of one row or column step, written from the step list

def _remainder(bits):
    value = 0
    for position in range(63):
        value = (value << 1) | int(bits[position])
        if value >> 6:
            value ^= GENERATOR
    return value


def _unit(position):
    unit = np.zeros(64, dtype=np.uint8)
    unit[position] = 1
    return unit


POINTED_POSITION = {_remainder(_unit(position)): position for position in range(63)}
assert len(POINTED_POSITION) == 63 and 0 not in POINTED_POSITION


def _literal_siso(soft_in, shortened, beta):
    soft_in = [int(value) for value in soft_in]
    eligible = [j for j in range(64) if not shortened[j]]
    order = sorted(eligible, key=lambda j: (abs(soft_in[j]), j))[:4]
    hard = [1 if value < 0 else 0 for value in soft_in]

    candidates = []
    for test in range(16):
        word = list(hard)
        for bit in range(4):
            if test >> bit & 1:
                word[order[bit]] ^= 1
        remainder = _remainder(word)
        if remainder:
            word[POINTED_POSITION[remainder]] ^= 1
        word[63] = sum(word[:63]) % 2
        if any(word[j] and shortened[j] for j in range(64)):
            continue
        metric = sum(abs(soft_in[j]) for j in range(64) if word[j] != hard[j])
        candidates.append((metric, test, word))

    if not candidates:
        return hard, [0] * 64
    decided_metric, _, decided = min(candidates)
    extrinsic = []
    for j in range(64):
        sign = 1 - 2 * decided[j]
        rivals = [metric for metric, _, word in candidates if word[j] != decided[j]]
        if shortened[j]:
            extrinsic.append(0)
        elif rivals:
            extrinsic.append(max(-15, min(15, sign * (min(rivals) - decided_metric) - soft_in[j])))
        else:
            extrinsic.append(sign * beta)
    return decided, extrinsic


def _literal_decode(hard, rel, trace):
    values = [[(1 - 2 * int(hard[r, c])) * (2 * int(rel[r, c]) + 1) for c in range(64)] for r in range(64)]
    for r, c in zip(*np.nonzero(SHORTENED)):
        values[r][c] = 15
    received = np.array([[1 if v < 0 else 0 for v in row] for row in values], dtype=np.uint8)
    if product.all_checks_zero(received):
        return received, soft_fixed.CLEAN, 0

    extrinsic = [[0] * 64 for _ in range(64)]
    for half in range(1, 9):
        alpha = (2, 2, 4, 6, 7, 8, 8, 8)[half - 2] if half > 1 else 0
        beta = (2, 3, 5, 6, 8, 8, 8, 8)[half - 1]
        scaled = [[0] * 64 for _ in range(64)]
        for r in range(64):
            for c in range(64):
                w = extrinsic[r][c]
                magnitude = (alpha * abs(w) + 4) // 8
                scaled[r][c] = max(-15, min(15, values[r][c] + (magnitude if w >= 0 else -magnitude)))
        decisions = np.zeros((64, 64), dtype=np.uint8)
        extrinsic = [[0] * 64 for _ in range(64)]
        for index in range(64):
            if half % 2:
                word = scaled[index]
                decided, written = _literal_siso(word, SHORTENED[index], beta)
                decisions[index] = decided
                extrinsic[index] = written
            else:
                word = [scaled[r][index] for r in range(64)]
                decided, written = _literal_siso(word, SHORTENED[:, index], beta)
                decisions[:, index] = decided
                for r in range(64):
                    extrinsic[r][index] = written[r]
        trace.append((np.array(scaled), np.array(extrinsic), decisions.copy()))
        if product.all_checks_zero(decisions):
            return decisions, soft_fixed.DECODED, half
    return decisions, soft_fixed.FAILED, 8


# Whole blocks

def test_clean_block_is_returned_unchanged():
    sent = _frames(4)
    codewords = product.encode(sent)
    rel = np.random.default_rng(SEED_ERRORS).integers(0, 8, codewords.shape, dtype=np.uint8)
    for frames, outcome, used, decisions in _decode_both(codewords, rel):
        assert np.array_equal(frames, sent)
        assert (outcome == soft_fixed.CLEAN).all() and (used == 0).all()
        assert np.array_equal(decisions, codewords)


def test_other_codeword_at_low_reliability_is_not_altered():
    # The sum of two codewords has zero syndromes, so it passes unchanged
    sent, other = _frames(2)
    received = product.encode(sent) ^ product.encode(other)
    rel = np.zeros(received.shape, dtype=np.uint8)
    for frame_out, outcome, used, _ in _decode_both(received, rel):
        assert outcome == soft_fixed.CLEAN and used == 0
        assert np.array_equal(frame_out, sent ^ other)


@pytest.mark.parametrize("pattern", [
    [(3, 17)],
    [(3, 17), (3, 40)],
    [(3, 17), (3, 40), (20, 17), (20, 40)],
    [(56, 2), (60, 63), (0, 0)],
])
def test_low_reliability_errors_are_corrected(pattern):
    sent = _frames(1)[0]
    codeword = product.encode(sent)
    hard, rel = channel.inject(codeword, pattern, error_rel=0, clean_rel=4)
    if len(pattern) == 4:
        assert product.hard_decode(hard)[1] == product.ESCALATE
    for frame_out, outcome, used, decisions in _decode_both(hard, rel):
        assert outcome == soft_fixed.DECODED
        assert used <= 2
        assert np.array_equal(frame_out, sent)
        assert np.array_equal(decisions, codeword)


def test_single_error_stops_after_the_row_half_iteration():
    codeword = product.encode(_frames(1)[0])
    hard, rel = channel.inject(codeword, [(10, 10)], error_rel=1)
    _, outcome, used, _ = soft_fixed.decode(hard, rel)
    assert outcome == soft_fixed.DECODED and used == 1


def test_hopeless_block_fails_after_eight_half_iterations():
    codewords = product.encode(_frames(2))
    noise = channel.generator(SEED_NOISE, channel.STREAM_NOISE)
    hard, rel = channel.awgn(codewords, 0.12, noise)
    for _, outcome, used, _ in _decode_both(hard, rel):
        assert (outcome == soft_fixed.FAILED).all() and (used == 8).all()


def test_shortened_bits_come_out_zero():
    codewords = product.encode(_frames(24))
    noise = channel.generator(SEED_NOISE + 1, channel.STREAM_NOISE)
    hard, rel = channel.awgn(codewords, 0.04, noise)

    # Certain ones on the shortened bits must be ignored
    hard[:, SHORTENED] = 1
    rel[:, SHORTENED] = 7
    for _, outcome, _, decisions in _decode_both(hard, rel):
        assert set(outcome.tolist()) >= {soft_fixed.DECODED}
        assert not decisions[:, SHORTENED].any()


def test_fixed_and_float_agree_at_moderate_noise():
    sent = _frames(40, SEED_FRAMES + 1)
    codewords = product.encode(sent)
    noise = channel.generator(SEED_NOISE + 2, channel.STREAM_NOISE)
    soft = 1.0 - 2.0 * codewords + channel.sigma_for_ber(0.02) * noise.standard_normal(codewords.shape)
    hard, rel = channel.quantise(soft)
    fixed_frames, fixed_outcome, _, _ = soft_fixed.decode(hard, rel)
    float_frames, float_outcome, _, _ = soft_float.decode(soft)
    agree = (fixed_frames == float_frames).all(axis=1) & (fixed_outcome == float_outcome)
    assert agree.sum() >= 38
    assert (fixed_frames == sent).all(axis=1).sum() >= 38


@pytest.mark.parametrize("raw_ber", [0.035, 0.045])
def test_decoder_matches_literal_reference(raw_ber):
    codewords = product.encode(_frames(2, SEED_FRAMES + 2))
    noise = channel.generator(SEED_NOISE + 3, channel.STREAM_NOISE)
    hard, rel = channel.awgn(codewords, raw_ber, noise)
    trace = []
    _, outcome, used, decisions = soft_fixed.decode(hard, rel, trace=trace)
    assert used.max() >= 5
    for block in range(len(codewords)):
        expected_trace = []
        expected, expected_outcome, expected_used = _literal_decode(hard[block], rel[block], expected_trace)
        assert (outcome[block], used[block]) == (expected_outcome, expected_used)
        assert np.array_equal(decisions[block], expected)

        # R', W and decisions of every half-iteration
        steps = [(soft_in[active == block][0], extrinsic[active == block][0], decided[active == block][0])
                 for _, active, soft_in, extrinsic, decided in trace if block in active]
        assert len(steps) == len(expected_trace)
        for step, wanted in zip(steps, expected_trace):
            for got, value in zip(step, wanted):
                assert np.array_equal(got, value)


# One row or column

def _word(values, base=15):
    word = np.full(SIDE, base, dtype=np.int32)
    for position, value in values.items():
        word[position] = value
    return word


def _siso(word, shortened, beta):
    decided, extrinsic = soft_fixed.siso(word[None], shortened[None], beta)
    return decided[0], extrinsic[0]


# {6, 11, 12} is x^50 g(x), so {6, 11, 12, 63} is a weight-4 codeword and
# every test vector decodes to it or to the zero word
HAND_CASES = {
    # R'_11 = -2 is a lone error. Zero word metric 2, other word 3+4+5 = 12
    "plain": ({11: -2, 6: 3, 12: 4, 63: 5}, NO_SHORTENED, 2, [],
              {11: 12, 6: 7, 12: 6, 63: 5}),
    # Other word metric 27: 25 + 2, 25 - 7, 25 - 9 saturate, 25 - 11 does not
    "saturated": ({11: -2, 6: 7, 12: 9, 63: 11}, NO_SHORTENED, 2, [],
                  {11: 15, 6: 15, 12: 15, 63: 14}),
    # Both words have metric 6. Test vector 0 gives the zero word, so it wins
    "tie": ({11: -6, 6: 2, 12: 2, 63: 2}, NO_SHORTENED, 2, [],
            {11: 6, 6: -2, 12: -2, 63: -2}),
    # The weight-4 word is decided (metric 2, zero word 12), so d = -1 on its support
    "decided_ones": ({11: 2, 6: -3, 12: -4, 63: -5}, NO_SHORTENED, 3, [6, 11, 12, 63],
                     {11: -12, 6: -7, 12: -6, 63: -5}),
}


@pytest.mark.parametrize("name", HAND_CASES)
def test_hand_worked_step(name):
    values, shortened, beta, ones, expected = HAND_CASES[name]
    decided, extrinsic = _siso(_word(values), shortened, beta)
    assert np.nonzero(decided)[0].tolist() == ones
    for position in range(SIDE):
        sign = -1 if position in ones else 1
        assert extrinsic[position] == expected.get(position, sign * beta), position


def test_hand_worked_step_in_row_56():
    # x^55 g(x) is {1, 6, 7}. Shortened positions get W = 0, not beta
    word = _word({6: -2, 1: 7, 7: 9, 63: 11})
    decided, extrinsic = _siso(word, ROW_56_SHORTENED, 5)
    assert not decided.any()
    expected = {6: 15, 1: 15, 7: 15, 63: 14}
    for position in range(SIDE):
        wanted = 0 if ROW_56_SHORTENED[position] else expected.get(position, 5)
        assert extrinsic[position] == wanted, position


def test_hand_worked_step_in_float():
    values, shortened, beta, ones, expected = HAND_CASES["plain"]
    decided, extrinsic = soft_float.siso(_word(values)[None] / 8.0, shortened[None], beta / 8.0)
    assert np.nonzero(decided[0])[0].tolist() == ones
    wanted = np.full(SIDE, beta / 8.0)
    for position, value in expected.items():
        wanted[position] = value / 8.0
    assert np.allclose(extrinsic[0], wanted)


def test_least_reliable_order_and_ties():
    word = _word({40: 3, 5: 3, 9: -1, 30: 0, 60: 3})
    assert soft_fixed.least_reliable(word[None], NO_SHORTENED[None])[0].tolist() == [30, 9, 5, 40]
    shortened = NO_SHORTENED.copy()
    shortened[[30, 9]] = True
    assert soft_fixed.least_reliable(word[None], shortened[None])[0].tolist() == [5, 40, 60, 0]


def test_scale_rounds_half_away_from_zero():
    cases = [(2, 15, 4), (2, -15, -4), (2, 1, 0), (2, 2, 1), (4, 1, 1), (4, -1, -1), (7, 3, 3), (6, -15, -11),
             (8, -15, -15), (8, 0, 0)]
    for eighths, value, expected in cases:
        assert soft_fixed.scale(eighths, value) == expected


def test_step_matches_literal_reference_on_random_words():
    rng = np.random.default_rng(SEED_WORDS)
    masks = [NO_SHORTENED, ROW_56_SHORTENED, COLUMN_8_SHORTENED]
    shape = (150, SIDE)
    magnitude = np.where(rng.random(shape) < 0.15, rng.integers(0, 8, shape), rng.integers(8, 16, shape))
    words = (magnitude * np.where(rng.random(shape) < 0.1, -1, 1)).astype(np.int32)
    shortened = np.array([masks[index % 3] for index in range(len(words))])
    words[shortened] = 15
    for beta in (2, 8):
        decided, extrinsic = soft_fixed.siso(words, shortened, beta)
        for index in range(len(words)):
            expected_decided, expected_extrinsic = _literal_siso(words[index], shortened[index], beta)
            assert decided[index].tolist() == expected_decided, index
            assert extrinsic[index].tolist() == expected_extrinsic, index
