"""Floating-point Chase-Pyndiah turbo decoder of the product code."""

import numpy as np

from . import defs, hamming, product

SIDE = product.SIDE
LEAST_RELIABLE = defs.value("TRO_LR")
TEST_VECTORS = defs.value("TRO_TEST_VECTORS")
HALF_ITERATIONS = defs.value("TRO_HALF_ITERATIONS")

if TEST_VECTORS != 1 << LEAST_RELIABLE:
    raise ValueError("test vector count must be 2 to the number of least reliable positions")

# Pyndiah's tables, index h - 1 for half-iteration h
ALPHA = (0.2, 0.3, 0.5, 0.7, 0.9, 1.0, 1.0, 1.0)
BETA = (0.2, 0.4, 0.6, 0.8, 1.0, 1.0, 1.0, 1.0)

# Channel value of a shortened position. It is never among the least reliable
# and never enters a metric, because candidates with a one there are dropped.
CERTAIN = 1.0e6

# Block outcomes
CLEAN = 0
DECODED = 1
FAILED = 2

# Bit i of test vector t flips the i-th least reliable position
FLIP_PATTERN = ((np.arange(TEST_VECTORS)[:, None] >> np.arange(LEAST_RELIABLE)) & 1).astype(np.uint8)


def shortened_words(blocks, columns):
    """Shortened mask of every word of a half-iteration, shape (blocks * 64, 64)."""
    mask = product.SHORTENED.T if columns else product.SHORTENED
    return np.broadcast_to(mask, (blocks, SIDE, SIDE)).reshape(-1, SIDE)


def chase_candidates(hard, order):
    """Test vectors and their algebraic decoding.

    hard is (N, 64) hard decisions and order (N, Lr) the least reliable
    positions, least reliable first. Returns (N, 16, 64) candidates, each a
    codeword of the extended code.
    """
    words = hard.shape[0]
    one_hot = np.zeros((words, LEAST_RELIABLE, SIDE), dtype=np.uint8)
    one_hot[np.arange(words)[:, None], np.arange(LEAST_RELIABLE), order] = 1
    flips = np.einsum("ti,nij->ntj", FLIP_PATTERN, one_hot, dtype=np.uint8)
    candidates = hard[:, None, :] ^ flips

    remainder, _ = hamming.syndrome(candidates)
    word_index, vector_index = np.nonzero(remainder)
    candidates[word_index, vector_index, hamming.POSITION_OF_SYNDROME[remainder[word_index, vector_index]]] ^= 1
    candidates[..., hamming.OVERALL_COLUMN] = candidates[..., :hamming.HAMMING_N].sum(axis=-1, dtype=np.uint8) & 1
    return candidates


def choose_words(candidates, survive, metric, no_metric):
    """Decided word, its metric and the concurrent metric of every position.

    metric is (N, 16) and no_metric a value above every real metric. The
    decided word is the surviving candidate of least metric, lowest test
    vector on ties. Words without a survivor get index -1.
    """
    scored = np.where(survive, metric, no_metric)
    best = np.argmin(scored, axis=1)
    rows = np.arange(candidates.shape[0])
    decided = candidates[rows, best]
    decided_metric = scored[rows, best]

    differs = (candidates != decided[:, None, :]) & survive[:, :, None]
    concurrent = np.where(differs, scored[:, :, None], no_metric).min(axis=1)
    best = np.where(survive.any(axis=1), best, -1)
    return decided, decided_metric, concurrent, best


def siso(soft_in, shortened, beta):
    """One Chase-Pyndiah step on (N, 64) soft inputs R'. Returns (decided, W)."""
    soft_in = np.asarray(soft_in, dtype=np.float64)
    magnitude = np.abs(soft_in)
    hard = (soft_in < 0).astype(np.uint8)

    # Least reliable positions, ties to the lower position
    ranking = np.where(shortened, np.inf, magnitude)
    order = np.argsort(ranking, axis=1, kind="stable")[:, :LEAST_RELIABLE]

    candidates = chase_candidates(hard, order)
    survive = ~(candidates.astype(bool) & shortened[:, None, :]).any(axis=-1)
    metric = ((candidates ^ hard[:, None, :]) * magnitude[:, None, :]).sum(axis=-1)

    decided, decided_metric, concurrent, best = choose_words(candidates, survive, metric, np.inf)
    none_survive = best < 0
    decided[none_survive] = hard[none_survive]
    decided_metric[none_survive] = 0.0

    sign = 1.0 - 2.0 * decided
    has_concurrent = np.isfinite(concurrent)
    reliability = sign * (concurrent - decided_metric[:, None]) - soft_in
    extrinsic = np.where(has_concurrent, reliability, sign * beta)
    extrinsic[shortened | none_survive[:, None]] = 0.0
    return decided, extrinsic


def decode(channel, half_iterations=HALF_ITERATIONS):
    """Decode (B, 64, 64) or (64, 64) channel values R, positive favouring 0.

    R is in units of the signal amplitude, as alpha and beta are. Returns
    (frames, outcome, half-iterations run, hard decision matrices).
    """
    channel = np.array(channel, dtype=np.float64, copy=True)
    single = channel.ndim == 2
    if single:
        channel = channel[None]
    count = channel.shape[0]
    channel[:, product.SHORTENED] = CERTAIN

    received = (channel < 0).astype(np.uint8)
    decisions = received.copy()
    outcome = np.full(count, FAILED, dtype=np.int64)
    used = np.zeros(count, dtype=np.int64)
    clean = product.all_checks_zero(received)
    outcome[clean] = CLEAN

    active = np.nonzero(~clean)[0]
    extrinsic = np.zeros((active.size, SIDE, SIDE))
    for half in range(1, half_iterations + 1):
        if active.size == 0:
            break
        soft_in = channel[active]
        if half > 1:
            soft_in = soft_in + ALPHA[half - 2] * extrinsic

        # Odd half-iterations take rows, even ones columns
        columns = half % 2 == 0
        if columns:
            soft_in = np.swapaxes(soft_in, 1, 2)
        decided, extrinsic = siso(soft_in.reshape(-1, SIDE), shortened_words(active.size, columns), BETA[half - 1])
        decided = decided.reshape(-1, SIDE, SIDE)
        extrinsic = extrinsic.reshape(-1, SIDE, SIDE)
        if columns:
            decided = np.swapaxes(decided, 1, 2)
            extrinsic = np.swapaxes(extrinsic, 1, 2)

        decisions[active] = decided
        used[active] = half
        done = product.all_checks_zero(decided)
        outcome[active[done]] = DECODED
        active = active[~done]
        extrinsic = extrinsic[~done]

    frames = product.block_to_frame(decisions)
    if single:
        return frames[0], int(outcome[0]), int(used[0]), decisions[0]
    return frames, outcome, used, decisions
