"""Channel noise and error injection."""

import numpy as np
import pytest

from tromodel import channel

SEED_NOISE = 1000
BITS = 4_000_000


@pytest.mark.parametrize("raw_ber", [1e-2, 1e-3])
def test_measured_ber_matches(raw_ber):
    rng = channel.generator(SEED_NOISE, channel.STREAM_NOISE)
    bits = np.random.default_rng(SEED_NOISE).integers(0, 2, BITS, dtype=np.uint8)
    hard, _ = channel.awgn(bits, raw_ber, rng)
    errors = int((hard != bits).sum())
    expected = raw_ber * BITS
    assert abs(errors - expected) < 6 * np.sqrt(expected)


def test_quantiser():
    hard, rel = channel.quantise([1.0, -1.0, 0.1, -0.2, 0.34, 1.16, 1.17, -3.0, 0.0])
    assert hard.tolist() == [0, 1, 0, 1, 0, 0, 0, 1, 0]
    assert rel.tolist() == [6, 6, 0, 1, 2, 6, 7, 7, 0]
    _, rel = channel.quantise([0.26, 1.74, 1.76], step=0.25)
    assert rel.tolist() == [1, 6, 7]


def test_wrong_bits_are_less_reliable():
    rng = channel.generator(SEED_NOISE, channel.STREAM_NOISE)
    bits = np.zeros(BITS, dtype=np.uint8)
    hard, rel = channel.awgn(bits, 1e-2, rng)
    assert rel[hard != bits].mean() < 1.0 < rel[hard == bits].mean()


def test_streams_are_fixed_and_apart():
    first = channel.generator(7, channel.STREAM_NOISE).integers(0, 1 << 30, 8)
    again = channel.generator(7, channel.STREAM_NOISE).integers(0, 1 << 30, 8)
    other = channel.generator(7, channel.STREAM_PAYLOAD).integers(0, 1 << 30, 8)
    assert np.array_equal(first, again)
    assert not np.array_equal(first, other)


def test_inject():
    bits = np.zeros((64, 64), dtype=np.uint8)
    hard, rel = channel.inject(bits, [(1, 2), (63, 63)], error_rel=[0, 3], clean_rel=6)
    assert sorted(map(tuple, np.argwhere(hard))) == [(1, 2), (63, 63)]
    assert rel[1, 2] == 0 and rel[63, 63] == 3 and rel[0, 0] == 6
    with pytest.raises(ValueError):
        channel.inject(bits, [(1, 2), (1, 2)])
