"""Component code against galois and against SEC-DED theory."""

import galois
import numpy as np
import pytest

from tromodel import hamming

SEED_GALOIS = 5701
WORDS = 1000

GF2 = galois.GF(2)
# The Conway polynomial of GF(2^6) is not x^6 + x + 1, so name it
GF64 = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
BCH = galois.BCH(63, 57, field=GF2, extension_field=GF64)


def _messages(count, seed):
    return np.random.default_rng(seed).integers(0, 2, (count, hamming.K), dtype=np.uint8)


def test_generator_is_x6_x_1():
    assert BCH.generator_poly == galois.Poly.Str("x^6 + x + 1", field=GF2)


def test_column_syndrome_is_remainder_of_its_power():
    x = galois.Poly([1, 0], field=GF2)
    generator = BCH.generator_poly
    for column in range(hamming.HAMMING_N):
        remainder = (x ** (62 - column)) % generator
        value = sum(int(c) << power for power, c in enumerate(remainder.coeffs[::-1]))
        assert hamming.COLUMN_SYNDROME[column] == value


def test_encode_matches_galois():
    messages = _messages(WORDS, SEED_GALOIS)
    words = hamming.encode(messages)
    expected = np.array(BCH.encode(GF2(messages)))
    assert np.array_equal(words[:, :63], expected)
    assert np.array_equal(words[:, 63], expected.sum(axis=1) % 2)


@pytest.mark.parametrize("errors", [0, 1, 2])
def test_hard_decoding_matches_galois(errors):
    rng = np.random.default_rng(SEED_GALOIS + errors)
    words = hamming.encode(_messages(WORDS, SEED_GALOIS + 10 + errors))
    received = words.copy()
    for word in received:
        word[rng.choice(63, errors, replace=False)] ^= 1

    reference, reference_count = BCH.decode(GF2(received[:, :63]), output="codeword", errors=True)
    reference = np.array(reference)
    decoded, status, flipped = hamming.decode(received)

    # galois has no overall parity, so a double error looks like a single one to it.
    # The 6-bit syndrome must name the same position, and SEC-DED must refuse it.
    galois_flip = np.where((reference != received[:, :63]).any(axis=1),
                           np.argmax(reference != received[:, :63], axis=1), -1)
    syndrome, _ = hamming.syndrome(received)
    named = np.where(syndrome == 0, -1, hamming.POSITION_OF_SYNDROME[syndrome])
    assert np.array_equal(named, galois_flip)
    if errors < 2:
        assert np.array_equal(decoded[:, :63], reference)
        assert np.array_equal(decoded, words)
        assert np.array_equal(reference_count, np.full(WORDS, errors))
        assert np.all(status == (hamming.CLEAN if errors == 0 else hamming.CORRECTED))
    else:
        assert np.all(reference_count == 1)
        assert np.all(status == hamming.DETECTED)
        assert np.array_equal(decoded, received)
        assert np.all(flipped == -1)


def test_every_single_error_is_corrected():
    word = hamming.encode(_messages(1, SEED_GALOIS))[0]
    received = np.tile(word, (hamming.N, 1))
    received[np.arange(hamming.N), np.arange(hamming.N)] ^= 1
    decoded, status, flipped = hamming.decode(received)
    assert np.all(decoded == word)
    assert np.all(status == hamming.CORRECTED)
    assert np.array_equal(flipped, np.arange(hamming.N))


def test_every_double_error_is_detected_and_left_alone():
    word = hamming.encode(_messages(1, SEED_GALOIS))[0]
    first, second = np.triu_indices(hamming.N, 1)
    received = np.tile(word, (len(first), 1))
    received[np.arange(len(first)), first] ^= 1
    received[np.arange(len(first)), second] ^= 1
    decoded, status, _ = hamming.decode(received)
    assert np.array_equal(decoded, received)
    assert np.all(status == hamming.DETECTED)


def test_overall_parity_error_goes_to_column_63():
    word = hamming.encode(_messages(1, SEED_GALOIS))[0]
    received = word.copy()
    received[63] ^= 1
    syndrome, parity = hamming.syndrome(received)
    assert (syndrome, parity) == (0, 1)
    decoded, status, flipped = hamming.decode(received)
    assert np.array_equal(decoded, word) and status == hamming.CORRECTED and flipped == 63


def test_forbidden_position_is_refused():
    word = hamming.encode(_messages(1, SEED_GALOIS))[0]
    forbidden = np.zeros(hamming.N, dtype=bool)
    forbidden[20] = True
    received = word.copy()
    received[20] ^= 1
    decoded, status, flipped = hamming.decode(received, forbidden)
    assert np.array_equal(decoded, received)
    assert status == hamming.DETECTED and flipped == -1
