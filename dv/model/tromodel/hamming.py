"""(64,57) extended Hamming component code with SEC-DED decoding."""

import numpy as np

from . import defs

N = defs.value("TRO_CODE_N")
K = defs.value("TRO_CODE_K")
PARITY_BITS = defs.value("TRO_CODE_PARITY")
HAMMING_N = N - 1
OVERALL_COLUMN = N - 1
GENERATOR = defs.value("TRO_HAMMING_POLY")

CLEAN = 0
CORRECTED = 1
DETECTED = 2


def _column_syndromes():
    # Column j holds the coefficient of x^(62-j), so its syndrome is x^(62-j) mod g(x)
    syndromes = np.zeros(HAMMING_N, dtype=np.int64)
    remainder = 1
    for column in range(HAMMING_N - 1, -1, -1):
        syndromes[column] = remainder
        remainder <<= 1
        if remainder >> PARITY_BITS:
            remainder ^= GENERATOR
    return syndromes


COLUMN_SYNDROME = _column_syndromes()
if len(set(COLUMN_SYNDROME.tolist())) != HAMMING_N or 0 in COLUMN_SYNDROME:
    raise ValueError("generator polynomial is not primitive")

# Syndrome of every column including the overall parity column, whose syndrome is 0
SYNDROME_OF_POSITION = np.append(COLUMN_SYNDROME, 0)

# Syndrome value to the column it names, -1 for syndrome 0
POSITION_OF_SYNDROME = np.full(1 << PARITY_BITS, -1, dtype=np.int64)
POSITION_OF_SYNDROME[COLUMN_SYNDROME] = np.arange(HAMMING_N)

# Check value of each column: syndrome in bits 0..5, overall parity in bit 6
COLUMN_CHECK = np.zeros(N, dtype=np.uint8)
COLUMN_CHECK[:HAMMING_N] = COLUMN_SYNDROME
COLUMN_CHECK |= 1 << PARITY_BITS

# Byte lookup over the eight bytes of a word
_BYTES = N // 8
_BYTE_VALUES = np.arange(256)
_BYTE_CHECK = np.zeros((_BYTES, 256), dtype=np.uint8)
for _byte in range(_BYTES):
    for _bit in range(8):
        _set = ((_BYTE_VALUES >> _bit) & 1).astype(bool)
        _BYTE_CHECK[_byte, _set] ^= COLUMN_CHECK[8 * _byte + _bit]
_SYNDROME_MASK = (1 << PARITY_BITS) - 1


def _checks(words):
    packed = np.packbits(np.ascontiguousarray(words), axis=-1, bitorder="little")
    check = _BYTE_CHECK[0].take(packed[..., 0])
    for byte in range(1, _BYTES):
        check ^= _BYTE_CHECK[byte].take(packed[..., byte])
    return (check & _SYNDROME_MASK).astype(np.int64), (check >> PARITY_BITS).astype(np.int64)


def syndrome(words):
    """Hamming syndrome (bit i is the coefficient of x^i) and overall parity."""
    words = np.asarray(words, dtype=np.uint8)
    if words.shape[-1] != N:
        raise ValueError(f"words must have {N} bits, got {words.shape[-1]}")
    return _checks(words)


def encode(messages):
    """Encode (..., 57) message bits into (..., 64) codewords."""
    messages = np.asarray(messages, dtype=np.uint8)
    if messages.shape[-1] != K:
        raise ValueError(f"messages must have {K} bits, got {messages.shape[-1]}")
    words = np.zeros(messages.shape[:-1] + (N,), dtype=np.uint8)
    words[..., :K] = messages

    # Remainder of m(x) x^6, its x^5 coefficient in column 57
    remainder, _ = _checks(words)
    for index in range(PARITY_BITS):
        words[..., K + index] = (remainder >> (PARITY_BITS - 1 - index)) & 1

    words[..., OVERALL_COLUMN] = words[..., :HAMMING_N].sum(axis=-1) & 1
    return words


def decode(words, forbidden=None):
    """SEC-DED decode of (..., W, 64) hard words.

    forbidden is a boolean mask of shape (64,) or (W, 64), W being the
    second-last axis of words. A single-error correction that names a
    forbidden position is reported as DETECTED and the word is left
    unchanged. Returns (words, status, flipped column), with -1 where
    nothing was flipped.
    """
    words = np.array(words, dtype=np.uint8, order="C", copy=True)
    syndromes, parity = syndrome(words)
    flat = words.reshape(-1, N)
    syndromes = syndromes.reshape(-1)
    parity = parity.reshape(-1)

    position = np.where(syndromes == 0, OVERALL_COLUMN, POSITION_OF_SYNDROME[syndromes])
    odd = parity == 1
    refused = np.zeros_like(odd)
    if forbidden is not None:
        mask = np.asarray(forbidden, dtype=bool).reshape(-1, N)
        if words.ndim < 2 and mask.shape[0] != 1:
            raise ValueError("a per-word mask needs words with a word axis")
        word_index = np.arange(flat.shape[0]) % mask.shape[0]
        if mask.shape[0] != 1 and words.shape[-2] != mask.shape[0]:
            raise ValueError("forbidden mask does not match the word axis")
        refused = odd & mask[word_index, position]

    correct = odd & ~refused
    rows = np.nonzero(correct)[0]
    flat[rows, position[rows]] ^= 1

    status = np.full(flat.shape[0], CLEAN, dtype=np.int64)
    status[correct] = CORRECTED
    status[refused | ((syndromes != 0) & ~odd)] = DETECTED
    flipped = np.where(correct, position, -1)

    shape = words.shape[:-1]
    return flat.reshape(words.shape), status.reshape(shape), flipped.reshape(shape)
