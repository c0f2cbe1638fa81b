"""Line noise on fixed seeds, and directed error injection."""

import math

import numpy as np

from .product import REL_MAX

# Random streams drawn from one seed, kept apart so that a change in one
# (say a longer payload) leaves the noise of the others as it was
STREAM_PAYLOAD = 1
STREAM_NOISE = 2
STREAM_PATTERN = 3

# Quantiser step as a fraction of the noiseless amplitude, chosen by the sweep
# of tromodel.sweep_maps (see the README)
REL_STEP = 1.0 / 6.0


def generator(seed, stream):
    return np.random.default_rng([stream, seed])


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def sigma_for_ber(raw_ber):
    """Noise deviation that gives the wanted raw BER with unit amplitude."""
    if not 0.0 < raw_ber < 0.5:
        raise ValueError("raw BER must lie between 0 and 0.5")
    low, high = 1e-3, 1e3
    for _ in range(200):
        middle = math.sqrt(low * high)
        if q_function(1.0 / middle) > raw_ber:
            high = middle
        else:
            low = middle
    return math.sqrt(low * high)


def quantise(soft, step=None):
    """Hard bit and 3-bit reliability of soft values.

    Bit 0 is sent as +1 and bit 1 as -1. The hard bit is 1 where the soft
    value is negative. The reliability is |y| divided by the step (REL_STEP
    unless given), rounded down and saturated at 7, so with the step of a
    sixth a noiseless bit reads 6 and 0 means |y| is below a sixth of the
    amplitude.
    """
    step = REL_STEP if step is None else step
    soft = np.asarray(soft, dtype=np.float64)
    hard = (soft < 0).astype(np.uint8)
    rel = np.minimum(np.floor(np.abs(soft) / step), REL_MAX).astype(np.uint8)
    return hard, rel


def awgn(bits, raw_ber, rng):
    """Send bits through an AWGN channel at the given raw BER. Returns (hard, rel)."""
    bits = np.asarray(bits, dtype=np.uint8)
    soft = 1.0 - 2.0 * bits + sigma_for_ber(raw_ber) * rng.standard_normal(bits.shape)
    return quantise(soft)


def inject(bits, positions, error_rel=1, clean_rel=REL_MAX):
    """Flip the given (row, column) positions of a block.

    Flipped bits get error_rel (one value or one per position) and every
    other bit gets clean_rel.
    """
    hard = np.array(bits, dtype=np.uint8, copy=True)
    rel = np.full(hard.shape, clean_rel, dtype=np.uint8)
    positions = np.asarray(positions, dtype=np.int64).reshape(-1, 2)
    if len({tuple(p) for p in positions.tolist()}) != len(positions):
        raise ValueError("an error position is given twice")
    error_rel = np.broadcast_to(np.asarray(error_rel, dtype=np.uint8), (len(positions),))
    if error_rel.max(initial=0) > REL_MAX or clean_rel > REL_MAX:
        raise ValueError("reliability out of range")
    hard[positions[:, 0], positions[:, 1]] ^= 1
    rel[positions[:, 0], positions[:, 1]] = error_rel
    return hard, rel
