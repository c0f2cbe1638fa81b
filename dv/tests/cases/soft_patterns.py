#!/usr/bin/env python3
"""Writes the soft-path error patterns of the top-level link bench.

Each pattern is a set of block positions with a hard-bit flip and a 3-bit
reliability. Positions not listed arrive unflipped with reliability 7. Every
pattern is checked with the fixed-point model on random data flits before it
is written: the hard decoder must escalate it, and the soft decoder must give
the outcome the pattern is named for.

Run from the repository root:
    PYTHONPATH=dv/model python3 dv/tests/cases/soft_patterns.py [--out DIR]
"""

import argparse
import pathlib
import sys

import numpy as np

from tromodel import crc, frame, hamming, product, soft_fixed
from tromodel.soft_float import DECODED, FAILED

SIDE = product.SIDE
REL_MAX = product.REL_MAX
CHECK_FRAMES = 32
SEED = 20
LONG_MIN_HALVES = 6
LONG_TRIES = 40
LONG_BATCH = 128
HERE = pathlib.Path(__file__).resolve().parent

# Hex entry: bit 15 flip, bits 14:12 reliability, bits 11:6 row, bits 5:0 column
END_ENTRY = 0xFFFF


def entry(row, column, flip, rel):
    return (flip << 15) | (rel << 12) | (row << 6) | column


def apply(codeword, pattern):
    hard = codeword.copy()
    rel = np.full((SIDE, SIDE), REL_MAX, dtype=np.uint8)
    for row, column, flip, value in pattern:
        hard[row, column] ^= flip
        rel[row, column] = value
    return hard, rel


def sample_codewords(rng, count):
    frames = np.stack([frame.random_frame(rng) for _ in range(count)])
    return frames, product.encode(frames)


def weight_four_support(rng, limit):
    """Four distinct positions below limit whose remainders cancel, so the
    ones on them form a weight-4 codeword of the component code."""
    while True:
        chosen = [int(x) for x in rng.choice(limit, 3, replace=False)]
        rest = int(np.bitwise_xor.reduce(hamming.COLUMN_SYNDROME[chosen]))
        last = hamming.OVERALL_COLUMN if rest == 0 else int(hamming.POSITION_OF_SYNDROME[rest])
        if last not in chosen and last < limit:
            return sorted(chosen + [last])


def check_failure(name, pattern, codewords):
    """The soft decoder must end with nonzero syndromes on every sample codeword."""
    for codeword in codewords:
        hard, rel = apply(codeword, pattern)
        _, verdict, _ = product.hard_decode(hard)
        if verdict != product.ESCALATE:
            raise RuntimeError(f"{name}: the hard decoder does not escalate")
        _, outcome, used, _ = soft_fixed.decode(hard, rel)
        if outcome != FAILED or used != 8:
            raise RuntimeError(f"{name}: soft outcome {outcome} after {used} half-iterations")
    return [8] * len(codewords)


def check(name, pattern, codewords, frames, want_frame_ok, min_halves=1, max_halves=8):
    """Outcome of the pattern on every sample codeword; returns half-iterations used."""
    used_all = []
    for sent_frame, codeword in zip(frames, codewords):
        hard, rel = apply(codeword, pattern)
        _, verdict, _ = product.hard_decode(hard)
        if verdict != product.ESCALATE:
            raise RuntimeError(f"{name}: the hard decoder does not escalate")
        decoded, outcome, used, _ = soft_fixed.decode(hard, rel)
        if outcome != DECODED:
            raise RuntimeError(f"{name}: soft outcome {outcome}")
        same = bool((decoded == sent_frame).all())
        if want_frame_ok != same:
            raise RuntimeError(f"{name}: decoded frame {'equal to' if same else 'differs from'} the sent one")
        if not want_frame_ok and crc.crc_ok(decoded):
            raise RuntimeError(f"{name}: the wrong frame passes its CRC")
        if not min_halves <= used <= max_halves:
            raise RuntimeError(f"{name}: {used} half-iterations")
        used_all.append(used)
    return used_all


def square(rng):
    """Two rows by two columns of information bits at reliability 0."""
    rows = sorted(int(x) for x in rng.choice(product.LAST_INFO_ROW, 2, replace=False))
    columns = sorted(int(x) for x in rng.choice(product.INFO_SIDE, 2, replace=False))
    return [(r, c, 1, 0) for r in rows for c in columns]


def miscorrect(rng):
    """A weight-16 codeword on information bits: twelve of its bits flipped at
    reliability 7, and the other four (two rows by two columns) left as sent at
    reliability 0. The soft decoder flips the four and lands on the wrong
    codeword, which the CRC rejects."""
    rows = weight_four_support(rng, product.LAST_INFO_ROW)
    columns = weight_four_support(rng, product.INFO_SIDE)
    pattern = []
    for i, r in enumerate(rows):
        for j, c in enumerate(columns):
            if i < 2 and j < 2:
                pattern.append((r, c, 0, 0))
            else:
                pattern.append((r, c, 1, REL_MAX))
    return pattern


def long_candidate(rng):
    """Errors clustered on three to six rows and columns, mixed reliabilities,
    with some unflipped bits of low reliability among them."""
    rows = rng.choice(product.LAST_INFO_ROW, int(rng.integers(3, 7)), replace=False)
    columns = rng.choice(product.INFO_SIDE, int(rng.integers(3, 7)), replace=False)
    cells = [(int(r), int(c)) for r in rows for c in columns]
    picked = rng.choice(len(cells), int(rng.integers(len(cells) // 3, len(cells))), replace=False)
    pattern = []
    for k in picked:
        r, c = cells[k]
        flip = int(rng.random() < 0.7)
        pattern.append((r, c, flip, int(rng.integers(0, 5)) if flip else int(rng.integers(0, 3))))
    return pattern


def candidate_batch(rng, codeword):
    """A batch of random candidate patterns on one codeword, with both decoders' results."""
    candidates = [long_candidate(rng) for _ in range(LONG_BATCH)]
    hard, rel = zip(*(apply(codeword, pattern) for pattern in candidates))
    _, verdicts, _ = product.hard_decode(np.stack(hard))
    decoded, outcome, used, _ = soft_fixed.decode(np.stack(hard), np.stack(rel))
    return candidates, verdicts, decoded, outcome, used


def long_decode(rng, codewords, frames):
    """A pattern that the soft decoder clears only after several half-iterations."""
    for _ in range(LONG_TRIES):
        candidates, verdicts, decoded, outcome, used = candidate_batch(rng, codewords[0])
        for k, pattern in enumerate(candidates):
            if verdicts[k] != product.ESCALATE or outcome[k] != DECODED or used[k] < LONG_MIN_HALVES:
                continue
            if not (decoded[k] == frames[0]).all():
                continue
            try:
                check("long", pattern, codewords, frames, True, LONG_MIN_HALVES, 8)
            except RuntimeError:
                continue
            return pattern
    raise RuntimeError("no long soft decode found")


def soft_failure(rng, codewords):
    """A pattern that the soft decoder cannot clear in four iterations."""
    for _ in range(LONG_TRIES):
        candidates, verdicts, _, outcome, _ = candidate_batch(rng, codewords[0])
        for k, pattern in enumerate(candidates):
            if verdicts[k] != product.ESCALATE or outcome[k] != FAILED:
                continue
            try:
                check_failure("failure", pattern, codewords)
            except RuntimeError:
                continue
            return pattern
    raise RuntimeError("no soft failure found")


def write(folder, name, pattern, note, used):
    path = folder / name
    lines = [
        "// Generated by soft_patterns.py in this folder from the fixed-point model, do not edit",
        f"// {note}",
        f"// Soft decoder half-iterations on {CHECK_FRAMES} random data flits: {min(used)} to {max(used)}",
        "// Entry: bit 15 flip, bits 14:12 reliability, bits 11:6 row, bits 5:0 column",
    ]
    lines += [f"{entry(*p):04x}" for p in sorted(pattern)]
    lines.append(f"{END_ENTRY:04x}")
    path.write_text("\n".join(lines) + "\n")
    print(f"{name}: {len(pattern)} positions, half-iterations {min(used)} to {max(used)}")


def main():
    parser = argparse.ArgumentParser(description="Writes the soft-path error patterns.")
    parser.add_argument("--out", type=pathlib.Path, default=HERE, help="folder for the .hex files")
    folder = parser.parse_args().out
    folder.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(SEED)
    frames, codewords = sample_codewords(rng, CHECK_FRAMES)

    pattern = square(rng)
    used = check("square", pattern, codewords, frames, True, 1, 1)
    write(folder, "soft_square.hex", pattern, "Two rows by two columns flipped at reliability 0, soft decoded to the sent frame",
          used)

    pattern = miscorrect(rng)
    used = check("miscorrect", pattern, codewords, frames, False)
    write(folder, "soft_miscorrect.hex", pattern,
          "Twelve bits of a weight-16 codeword flipped at reliability 7 and its other four at reliability 0, "
          "soft decoded to a wrong frame that fails its CRC", used)

    pattern = long_decode(rng, codewords, frames)
    used = check("long", pattern, codewords, frames, True, LONG_MIN_HALVES, 8)
    write(folder, "soft_long.hex", pattern, "Clustered errors that the soft decoder clears only after several half-iterations",
          used)

    pattern = soft_failure(rng, codewords)
    used = check_failure("failure", pattern, codewords)
    write(folder, "soft_failure.hex", pattern, "Clustered errors that the soft decoder still leaves with nonzero syndromes",
          used)
    return 0


if __name__ == "__main__":
    sys.exit(main())
