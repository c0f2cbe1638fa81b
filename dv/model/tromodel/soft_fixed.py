"""Bit-exact fixed-point Chase-Pyndiah decoder, the reference for the soft decoder RTL."""

import numpy as np

from . import defs, product
from .soft_float import (CLEAN, DECODED, FAILED, HALF_ITERATIONS, LEAST_RELIABLE, SIDE, chase_candidates,
                         choose_words, shortened_words)

LLR_MAX = (1 << (defs.value("TRO_LLR_W") - 1)) - 1
CHANNEL_MAX = (1 << defs.value("TRO_CHANNEL_W")) - 1
EIGHTHS = 8

# Pyndiah's alpha and beta in eighths of the signal amplitude, index h - 1,
# from the shared include where the RTL reads them
ALPHA_EIGHTHS = tuple((defs.value("TRO_SOFT_ALPHA_EIGHTHS") >> (4 * h)) & 0xF for h in range(8))
BETA_EIGHTHS = tuple((defs.value("TRO_SOFT_BETA_EIGHTHS") >> (4 * h)) & 0xF for h in range(8))

# Above the largest metric, 64 positions of LLR_MAX
NO_METRIC = SIDE * LLR_MAX + 1

# Channel value magnitude for each reliability
CHANNEL_MAP = tuple(2 * r + 1 for r in range(product.REL_MAX + 1))

if max(CHANNEL_MAP) > CHANNEL_MAX or min(CHANNEL_MAP) < 1:
    raise ValueError("reliability map leaves the channel value range")


def saturate(values):
    return np.clip(values, -LLR_MAX, LLR_MAX)


def scale(eighths, values):
    """sign(W) * floor((a * |W| + 4) / 8), rounding half away from zero."""
    values = np.asarray(values, dtype=np.int32)
    return np.sign(values) * ((eighths * np.abs(values) + EIGHTHS // 2) // EIGHTHS)


def channel_values(hard, rel, channel_map=CHANNEL_MAP):
    """R = d * map(r), with the shortened positions at +15."""
    hard = np.asarray(hard, dtype=np.int32)
    rel = np.asarray(rel, dtype=np.int32)
    values = (1 - 2 * hard) * np.asarray(channel_map, dtype=np.int32)[rel]
    values[..., product.SHORTENED] = CHANNEL_MAX
    return values


def least_reliable(soft_in, shortened):
    """Positions of the Lr smallest |R'|, least first and lower position first on ties."""
    position = np.arange(SIDE)
    key = np.abs(soft_in) * SIDE + position
    key = np.where(shortened, NO_METRIC * SIDE, key)
    return np.argsort(key, axis=1)[:, :LEAST_RELIABLE]


def siso(soft_in, shortened, beta_eighths):
    """One row or column step on (N, 64) integer R'. Returns (decided, W)."""
    soft_in = np.asarray(soft_in, dtype=np.int32)
    magnitude = np.abs(soft_in)
    hard = (soft_in < 0).astype(np.uint8)

    candidates = chase_candidates(hard, least_reliable(soft_in, shortened))
    survive = ~(candidates.astype(bool) & shortened[:, None, :]).any(axis=-1)
    metric = ((candidates ^ hard[:, None, :]) * magnitude[:, None, :]).sum(axis=-1, dtype=np.int32)

    decided, decided_metric, concurrent, best = choose_words(candidates, survive, metric, NO_METRIC)
    none_survive = best < 0
    decided[none_survive] = hard[none_survive]

    # Full-width extrinsic, saturated once
    sign = 1 - 2 * decided.astype(np.int32)
    reliability = saturate(sign * (concurrent - decided_metric[:, None]) - soft_in)
    extrinsic = np.where(concurrent < NO_METRIC, reliability, sign * beta_eighths)
    extrinsic[shortened | none_survive[:, None]] = 0
    return decided, extrinsic.astype(np.int32)


def decode(hard, rel, half_iterations=HALF_ITERATIONS, trace=None, channel_map=CHANNEL_MAP):
    """Decode (B, 64, 64) or (64, 64) line hard bits and reliabilities.

    Returns (frames, outcome, half-iterations run, hard decision matrices).
    A list given as trace receives (half, block index, R', W, decisions)
    for every half-iteration, in block orientation.
    """
    channel = channel_values(hard, rel, channel_map)
    single = channel.ndim == 2
    if single:
        channel = channel[None]
    count = channel.shape[0]

    received = (channel < 0).astype(np.uint8)
    decisions = received.copy()
    outcome = np.full(count, FAILED, dtype=np.int64)
    used = np.zeros(count, dtype=np.int64)
    clean = product.all_checks_zero(received)
    outcome[clean] = CLEAN

    active = np.nonzero(~clean)[0]
    extrinsic = np.zeros((active.size, SIDE, SIDE), dtype=np.int32)
    for half in range(1, half_iterations + 1):
        if active.size == 0:
            break
        soft_in = channel[active]
        if half > 1:
            soft_in = saturate(soft_in + scale(ALPHA_EIGHTHS[half - 2], extrinsic))

        columns = half % 2 == 0
        words = np.swapaxes(soft_in, 1, 2) if columns else soft_in
        decided, extrinsic = siso(words.reshape(-1, SIDE), shortened_words(active.size, columns),
                                  BETA_EIGHTHS[half - 1])
        decided = decided.reshape(-1, SIDE, SIDE)
        extrinsic = extrinsic.reshape(-1, SIDE, SIDE)
        if columns:
            decided = np.swapaxes(decided, 1, 2)
            extrinsic = np.swapaxes(extrinsic, 1, 2)

        if trace is not None:
            trace.append((half, active.copy(), soft_in.copy(), extrinsic.copy(), decided.copy()))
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
