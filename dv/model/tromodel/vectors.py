"""Stimulus and expected files for the hard decoder testbench."""

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import channel, crc, frame, hamming, product
from .product import SHORTENED, SIDE

FRAME_BEAT_DIGITS = (product.FRAME_BEAT_WIDTH + 3) // 4
LINE_DIGITS = (product.BEAT_WIDTH * (1 + product.REL_WIDTH)) // 4
COUNT_DIGITS = 8
PATTERN_TRIES = 10000

# The verdict's bits-corrected field is 8 bits wide and holds at its maximum
CORRECTED_WIDTH = 8
CORRECTED_MAX = (1 << CORRECTED_WIDTH) - 1
CHECK_BITS = hamming.PARITY_BITS + 1


@dataclass
class Block:
    sent: np.ndarray
    hard: np.ndarray
    rel: np.ndarray
    note: str
    errors: list = field(default_factory=list)


@dataclass
class Expected:
    frame: np.ndarray
    verdict: int
    corrected: int
    corrected_total: int


def expect_hard(hard):
    """What the decoder must report for received hard bits."""
    decoded, verdict, corrected = product.hard_decode(hard)
    total = int(corrected)
    return Expected(product.block_to_frame(decoded), int(verdict), min(total, CORRECTED_MAX), total)


def expect(block):
    return expect_hard(block.hard)


def _sent(rng):
    sent_frame = frame.random_frame(rng)
    return sent_frame, product.encode(sent_frame)


def _injected(rng_payload, rng_pattern, positions, note):
    sent_frame, codeword = _sent(rng_payload)
    error_rel = rng_pattern.integers(0, 3, len(positions))
    hard, rel = channel.inject(codeword, positions, error_rel=error_rel)
    return Block(sent_frame, hard, rel, note, [tuple(map(int, p)) for p in positions])


def _describe(positions):
    return " ".join(f"({row},{column})" for row, column in positions)


def _weight_four_support(rng, avoid=()):
    """Four positions of a component word whose bits form a codeword."""
    while True:
        picked = rng.choice(hamming.HAMMING_N, 3, replace=False)
        syndrome = np.bitwise_xor.reduce(hamming.COLUMN_SYNDROME[picked])
        fourth = hamming.OVERALL_COLUMN if syndrome == 0 else hamming.POSITION_OF_SYNDROME[syndrome]
        support = sorted(int(p) for p in [*picked, fourth])
        if not set(support) & set(avoid):
            return support


def _minimum_weight_codeword(rng):
    # Row 56 is left out, so no bit lands on a shortened position
    rows = _weight_four_support(rng, avoid=[product.LAST_INFO_ROW])
    columns = _weight_four_support(rng)
    word = np.zeros((SIDE, SIDE), dtype=np.uint8)
    word[np.ix_(rows, columns)] = 1
    return word, rows, columns


def _first_pass_leaves_residual(hard):
    once, _, _ = product.hard_decode(hard, passes=1)
    return not product.all_checks_zero(once)


# Cases

def case_clean(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    noise = channel.generator(seed, channel.STREAM_NOISE)
    blocks = []
    for _ in range(count):
        sent_frame, codeword = _sent(payload)
        rel = noise.integers(0, product.REL_MAX + 1, (SIDE, SIDE)).astype(np.uint8)
        blocks.append(Block(sent_frame, codeword, rel, "clean, random reliabilities"))
    return blocks


def case_random_errors(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        errors = 1 + index % 8
        flat = pattern.choice(SIDE * SIDE, errors, replace=False)
        positions = np.stack([flat // SIDE, flat % SIDE], axis=1)
        blocks.append(_injected(payload, pattern, positions, f"{errors} random errors {_describe(positions)}"))
    return blocks


def _second_pass_pattern(rng, variant):
    rows = [int(r) for r in rng.choice([r for r in range(SIDE) if r != product.LAST_INFO_ROW], 2, replace=False)]
    columns = [int(c) for c in rng.choice(SIDE, 5, replace=False)]
    if variant == 0:
        # Two double-error rows sharing one column: the column pass fixes the
        # other two bits and the shared column is left for the second row pass
        return [(rows[0], columns[0]), (rows[0], columns[1]), (rows[1], columns[0]), (rows[1], columns[2])]
    # Three errors in one row, which the row pass miscorrects or refuses
    return [(rows[0], columns[0]), (rows[0], columns[1]), (rows[0], columns[2]),
            (rows[1], columns[0]), (rows[1], columns[3])]


def case_second_pass(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        variant = index % 2
        for _ in range(PATTERN_TRIES):
            positions = _second_pass_pattern(pattern, variant)
            candidate = _injected(payload, pattern, positions, "")
            decoded, verdict, _ = product.hard_decode(candidate.hard)
            fixed = verdict == product.OK and np.array_equal(decoded, product.encode(candidate.sent))
            if fixed and _first_pass_leaves_residual(candidate.hard):
                break
        else:
            raise RuntimeError("no second-pass pattern found")
        shape = "two shared-column double rows" if variant == 0 else "triple row and double row"
        candidate.note = f"second pass only, {shape} {_describe(positions)}"
        blocks.append(candidate)
    return blocks


def case_residual_square(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        extras = index % 3
        while True:
            rows = pattern.choice(SIDE, 2 + extras, replace=False)
            columns = pattern.choice(SIDE, 2 + extras, replace=False)
            square = [(int(r), int(c)) for r in rows[:2] for c in columns[:2]]
            singles = [(int(rows[2 + k]), int(columns[2 + k])) for k in range(extras)]
            positions = square + singles
            if not any(SHORTENED[r, c] for r, c in positions):
                break
        note = f"2x2 square {_describe(square)}"
        if singles:
            note += f" and single errors {_describe(singles)}"
        block = _injected(payload, pattern, positions, note)
        if expect(block).verdict != product.ESCALATE:
            raise RuntimeError("square pattern did not leave a residual")
        blocks.append(block)
    return blocks


def case_residual_one_direction(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        # Two lines that each hold the same weight-4 codeword pattern. Those lines
        # check clean, and the four crossing lines each hold a double error.
        support = _weight_four_support(pattern, avoid=[product.LAST_INFO_ROW])
        lines = [int(line) for line in pattern.choice(
            [line for line in range(SIDE) if line != product.LAST_INFO_ROW], 2, replace=False)]
        if index % 2 == 0:
            positions = [(line, position) for line in lines for position in support]
            note = f"rows {lines} hold a row codeword on columns {support}, rows clean and columns not"
        else:
            positions = [(position, line) for line in lines for position in support]
            note = f"columns {lines} hold a column codeword on rows {support}, columns clean and rows not"
        block = _injected(payload, pattern, positions, note)
        if expect(block).verdict != product.ESCALATE:
            raise RuntimeError("one-direction pattern did not leave a residual")
        blocks.append(block)
    return blocks


def _row_refusal_pattern(rng):
    # Three errors in row 56 outside the shortened columns whose syndrome names a shortened column
    allowed = [c for c in range(SIDE) if not SHORTENED[product.LAST_INFO_ROW, c]]
    for _ in range(PATTERN_TRIES):
        columns = rng.choice(allowed, 3, replace=False)
        syndrome = np.bitwise_xor.reduce(hamming.SYNDROME_OF_POSITION[columns])
        named = hamming.POSITION_OF_SYNDROME[syndrome] if syndrome else hamming.OVERALL_COLUMN
        if SHORTENED[product.LAST_INFO_ROW, named]:
            return [(product.LAST_INFO_ROW, int(c)) for c in sorted(columns)], int(named)
    raise RuntimeError("no row refusal pattern found")


def _column_refusal_pattern(rng):
    # Three errors in a shortened column whose syndrome names row 56. Each of
    # those rows carries a second error so that the row pass leaves them alone.
    shortened_columns = np.nonzero(SHORTENED[product.LAST_INFO_ROW])[0]
    other_rows = [r for r in range(SIDE) if r != product.LAST_INFO_ROW]
    for _ in range(PATTERN_TRIES):
        column = int(rng.choice(shortened_columns))
        first, second = (int(r) for r in rng.choice(other_rows, 2, replace=False))
        syndrome = np.bitwise_xor.reduce(hamming.SYNDROME_OF_POSITION[[product.LAST_INFO_ROW, first, second]])
        third = int(hamming.POSITION_OF_SYNDROME[syndrome]) if syndrome else hamming.OVERALL_COLUMN
        rows = [first, second, third]
        if third in (first, second, product.LAST_INFO_ROW):
            continue
        partners = [int(c) for c in rng.choice([c for c in range(SIDE) if c != column], 3, replace=False)]
        positions = [(r, column) for r in rows] + list(zip(rows, partners))
        if not any(SHORTENED[r, c] for r, c in positions):
            return positions, column
    raise RuntimeError("no column refusal pattern found")


def case_shortened_refusal(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        if index % 2 == 0:
            positions, named = _row_refusal_pattern(pattern)
            note = f"row 56 correction names shortened column {named}, refused {_describe(positions)}"
        else:
            positions, column = _column_refusal_pattern(pattern)
            note = f"column {column} correction names row 56, refused {_describe(positions)}"
        block = _injected(payload, pattern, positions, note)
        result = expect(block)
        if result.verdict != product.OK or not np.array_equal(result.frame, block.sent):
            raise RuntimeError("shortened refusal pattern was not corrected")
        blocks.append(block)
    return blocks


def case_shortened_noise(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    shortened = np.argwhere(SHORTENED)
    blocks = []
    for _ in range(count):
        flips = pattern.integers(0, 2, len(shortened)).astype(bool)
        flips[pattern.integers(len(shortened))] = True
        positions = shortened[flips]
        blocks.append(_injected(payload, pattern, positions,
                                f"{len(positions)} ones on shortened bits, nothing else"))
    return blocks


def case_zero_syndrome(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        if index % 2 == 0:
            added = product.encode(pattern.integers(0, 2, product.FRAME_BITS, dtype=np.uint8))
            note = "random nonzero codeword added"
        else:
            added, rows, columns = _minimum_weight_codeword(pattern)
            note = f"weight-16 codeword added on rows {rows} and columns {columns}"
        positions = np.argwhere(added)
        block = _injected(payload, pattern, positions, note)
        if np.array_equal(product.block_to_frame(block.hard), block.sent):
            raise RuntimeError("added codeword left the frame unchanged")
        blocks.append(block)
    return blocks


def case_miscorrection(seed, count):
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    blocks = []
    for index in range(count):
        missing = 1 + index % 3
        for _ in range(PATTERN_TRIES):
            word, rows, columns = _minimum_weight_codeword(pattern)
            # Leave out one bit in each of the first rows, so each of those rows
            # holds three errors and the row pass completes the wrong codeword
            left_out = [(rows[k], columns[int(pattern.integers(4))]) for k in range(missing)]
            for row, column in left_out:
                word[row, column] = 0
            positions = np.argwhere(word)
            block = _injected(payload, pattern, positions, "")
            result = expect(block)
            if result.verdict == product.OK and not crc.crc_ok(result.frame):
                break
        else:
            raise RuntimeError("no miscorrection pattern found")
        block.note = (f"{len(positions)} errors next to the weight-16 codeword on rows {rows} and columns "
                      f"{columns}, missing {_describe(left_out)}, CRC must fail")
        blocks.append(block)
    return blocks


def _check_matrix():
    bits = np.arange(CHECK_BITS)[:, None]
    return ((hamming.COLUMN_CHECK[None, :] >> bits) & 1).astype(np.uint8)


def _unit_syndrome_words(check, allowed):
    """Words w_k on the allowed positions whose check value is bit k alone."""
    columns = np.nonzero(allowed)[0]
    work = np.concatenate([check[:, columns], np.eye(CHECK_BITS, dtype=np.uint8)], axis=1)
    pivots = []
    for column in range(len(columns)):
        rows = [r for r in range(len(pivots), CHECK_BITS) if work[r, column]]
        if not rows:
            continue
        top = len(pivots)
        work[[top, rows[0]]] = work[[rows[0], top]]
        for r in range(CHECK_BITS):
            if r != top and work[r, column]:
                work[r] ^= work[top]
        pivots.append(column)
        if len(pivots) == CHECK_BITS:
            break
    if len(pivots) != CHECK_BITS:
        raise RuntimeError("allowed positions do not reach every check value")
    words = np.zeros((SIDE, CHECK_BITS), dtype=np.uint8)
    for row, column in enumerate(pivots):
        words[columns[column]] = work[row, len(columns):]
    return words


def _affine_permutation(rng):
    """Permutation of positions, affine on their syndromes, with row 56 off the shortened columns."""
    syndrome_bits = ((hamming.SYNDROME_OF_POSITION[:, None] >> np.arange(hamming.PARITY_BITS)) & 1)
    position_of = hamming.POSITION_OF_SYNDROME.copy()
    position_of[0] = hamming.OVERALL_COLUMN
    while True:
        matrix = rng.integers(0, 2, (hamming.PARITY_BITS, hamming.PARITY_BITS))
        if round(abs(np.linalg.det(matrix))) % 2 == 1:
            break
    image = (syndrome_bits @ matrix.T % 2) @ (1 << np.arange(hamming.PARITY_BITS))
    free_columns = np.nonzero(~SHORTENED[product.LAST_INFO_ROW])[0]
    target = int(rng.choice(free_columns))
    offset = int(image[product.LAST_INFO_ROW]) ^ int(hamming.SYNDROME_OF_POSITION[target])
    return position_of[image ^ offset]


def case_corrected_saturation(seed, count):
    # Every line takes one correction in each of the four half-passes. The
    # errors are Y + P + F, where P is a permutation matrix, Y has codeword
    # columns and Y + P has codeword rows (such a Y exists because P is affine
    # on the syndromes), and F holds one error in every row. The first row pass
    # removes F, each column pass takes Y + P to Y and the second row pass takes
    # Y back to Y + P, so 256 bits are corrected. Leaving F out of one row
    # gives 255.
    payload = channel.generator(seed, channel.STREAM_PAYLOAD)
    pattern = channel.generator(seed, channel.STREAM_PATTERN)
    check = _check_matrix()
    unit_words = _unit_syndrome_words(check, ~SHORTENED[product.LAST_INFO_ROW])
    blocks = []
    for index in range(count):
        permutation = _affine_permutation(pattern)
        moved = np.zeros((SIDE, SIDE), dtype=np.uint8)
        moved[np.arange(SIDE), permutation] = 1
        column_words = (check[:, permutation].T.astype(np.int64) @ unit_words.T) % 2
        errors = (column_words.astype(np.uint8) ^ moved)
        skipped_row = int(pattern.integers(SIDE)) if index % 2 == 1 else None
        for row in range(SIDE):
            if row != skipped_row:
                errors[row, pattern.choice(np.nonzero(~SHORTENED[row])[0])] ^= 1
        positions = np.argwhere(errors)
        sent_frame, codeword = _sent(payload)
        error_rel = pattern.integers(product.REL_MAX - 1, product.REL_MAX + 1, len(positions))
        hard, rel = channel.inject(codeword, positions, error_rel=error_rel)
        note = (f"{len(positions)} high-reliability errors, every line corrected in every half-pass"
                + (f" but row {skipped_row} in the first" if skipped_row is not None else ""))
        block = Block(sent_frame, hard, rel, note, [tuple(map(int, p)) for p in positions])
        wanted = SIDE * 2 * product.HARD_PASSES - (skipped_row is not None)
        if expect(block).corrected_total != wanted:
            raise RuntimeError("saturation pattern did not correct every line in every half-pass")
        blocks.append(block)
    return blocks


def _awgn_case(raw_ber):
    def generate(seed, count):
        payload = channel.generator(seed, channel.STREAM_PAYLOAD)
        noise = channel.generator(seed, channel.STREAM_NOISE)
        blocks = []
        for _ in range(count):
            sent_frame, codeword = _sent(payload)
            hard, rel = channel.awgn(codeword, raw_ber, noise)
            errors = [tuple(map(int, p)) for p in np.argwhere(hard != codeword)]
            blocks.append(Block(sent_frame, hard, rel, f"raw BER {raw_ber:g}, {len(errors)} line errors", errors))
        return blocks
    return generate


CASES = {
    "clean": (case_clean, 16),
    "random_errors": (case_random_errors, 64),
    "second_pass": (case_second_pass, 16),
    "residual_square": (case_residual_square, 12),
    "residual_one_direction": (case_residual_one_direction, 8),
    "shortened_refusal": (case_shortened_refusal, 8),
    "shortened_noise": (case_shortened_noise, 4),
    "zero_syndrome": (case_zero_syndrome, 8),
    "miscorrection": (case_miscorrection, 6),
    "awgn_ber_1e-3": (_awgn_case(1e-3), 64),
    "awgn_ber_1e-5": (_awgn_case(1e-5), 128),
    "corrected_saturation": (case_corrected_saturation, 4),
}


def generate(case, seed, count=None):
    function, default_count = CASES[case]
    return function(seed, default_count if count is None else count)


# Files

def _hex(value, digits):
    return f"{value:0{digits}x}"


def write(blocks, out, case, seed):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    beat_lines = []
    notes = [f"case {case} seed {seed} blocks {len(blocks)}"]
    for number, block in enumerate(blocks):
        data = product.block_to_beats(block.hard)
        rel = product.rel_to_beats(block.rel)
        for beat in range(product.BLOCK_BEATS):
            word = (rel[beat] << product.BEAT_WIDTH) | data[beat]
            beat_lines.append(_hex(word, LINE_DIGITS))

        result = expect(block)
        lines = [_hex(value, FRAME_BEAT_DIGITS) for value in product.frame_beats(result.frame)]
        lines.append(_hex(result.verdict, 1))
        lines.append(_hex(result.corrected, COUNT_DIGITS))
        (out / f"expect_{number:04d}.hex").write_text("\n".join(lines) + "\n")

        verdict = "ok" if result.verdict == product.OK else "escalate"
        sent = "sent frame" if np.array_equal(result.frame, block.sent) else "WRONG frame"
        crc_state = "CRC ok" if crc.crc_ok(result.frame) else "CRC bad"
        notes.append(f"block {number}: {block.note}; expect {verdict}, {result.corrected} corrected "
                     f"of {result.corrected_total}, "
                     f"{sent}, {crc_state}")

    (out / "beats.hex").write_text("\n".join(beat_lines) + "\n")
    (out / "blocks.hex").write_text(_hex(len(blocks), COUNT_DIGITS) + "\n")
    (out / "notes.txt").write_text("\n".join(notes) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m tromodel.vectors", description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", required=True, type=int)
    parser.add_argument("--out", required=True)
    parser.add_argument("--blocks", type=int, help="block count, default set per case")
    options = parser.parse_args(argv)
    blocks = generate(options.case, options.seed, options.blocks)
    write(blocks, options.out, options.case, options.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
