"""Hard decoder vectors: file format and the property each case is meant to have."""

import numpy as np
import pytest

from tromodel import crc, hamming, product, vectors
from tromodel.product import OK, ESCALATE, SHORTENED

SEED_CASES = 11
SMALL_COUNT = 6


def _read_case(out):
    lines = (out / "beats.hex").read_text().split()
    count = int((out / "blocks.hex").read_text(), 16)
    assert len(lines) == 8 * count
    assert all(len(line) == 512 for line in lines)
    words = [int(line, 16) for line in lines]
    mask = (1 << 512) - 1
    read = []
    for number in range(count):
        beats = words[8 * number:8 * number + 8]
        hard = product.beats_to_block([word & mask for word in beats])
        rel = product.beats_to_rel([word >> 512 for word in beats])
        expect_lines = (out / f"expect_{number:04d}.hex").read_text().split()
        assert len(expect_lines) == 10
        assert all(len(line) == 114 for line in expect_lines[:8])
        frame_bits = np.concatenate([product.int_to_bits(int(line, 16), 456) for line in expect_lines[:8]])
        assert not frame_bits[7 * 456 + 8:].any()
        read.append((hard, rel, frame_bits[:product.FRAME_BITS], int(expect_lines[8], 16), int(expect_lines[9], 16)))
    return read


@pytest.mark.parametrize("case", sorted(vectors.CASES))
def test_files_hold_the_blocks_and_the_model_result(case, tmp_path):
    blocks = vectors.generate(case, SEED_CASES, SMALL_COUNT)
    vectors.write(blocks, tmp_path, case, SEED_CASES)
    read = _read_case(tmp_path)
    assert len(read) == SMALL_COUNT
    for block, (hard, rel, frame_bits, verdict, corrected) in zip(blocks, read):
        assert np.array_equal(hard, block.hard)
        assert np.array_equal(rel, block.rel)
        decoded, model_verdict, model_corrected = product.hard_decode(block.hard)
        assert np.array_equal(frame_bits, product.block_to_frame(decoded))
        assert (verdict, corrected) == (model_verdict, min(model_corrected, vectors.CORRECTED_MAX))


def _decode_without_refusal(hard):
    blocks = np.array(hard, dtype=np.uint8)
    blocks[SHORTENED] = 0
    corrected = 0
    for _ in range(2):
        blocks, row_status, _ = hamming.decode(blocks)
        columns, column_status, _ = hamming.decode(blocks.T)
        blocks = columns.T.copy()
        corrected += int((row_status == hamming.CORRECTED).sum() + (column_status == hamming.CORRECTED).sum())
    return blocks, corrected


def _outcome(block):
    result = vectors.expect(block)
    return result, np.array_equal(result.frame, block.sent)


def test_cases_have_their_property():
    def each(case):
        return vectors.generate(case, SEED_CASES, SMALL_COUNT)

    for block in each("clean"):
        result, sent = _outcome(block)
        assert result.verdict == OK and result.corrected == 0 and sent

    for block in each("random_errors"):
        result, sent = _outcome(block)
        if len(block.errors) <= 2:
            assert result.verdict == OK and sent

    for block in each("second_pass"):
        result, sent = _outcome(block)
        once, _, _ = product.hard_decode(block.hard, passes=1)
        assert result.verdict == OK and sent and not product.all_checks_zero(once)

    for block in each("residual_square"):
        result, _ = _outcome(block)
        assert result.verdict == ESCALATE

    for block in each("residual_one_direction"):
        result, _ = _outcome(block)
        assert result.verdict == ESCALATE and result.corrected == 0

    for block in each("shortened_refusal"):
        result, sent = _outcome(block)
        assert result.verdict == OK and sent
        # A decoder without the refusal flips the shortened bit and later flips
        # it back, so only the corrected count tells the two apart here
        without, corrected_without = _decode_without_refusal(block.hard)
        assert product.all_checks_zero(without)
        assert corrected_without == result.corrected + 2

    for block in each("shortened_noise"):
        result, sent = _outcome(block)
        assert result.verdict == OK and result.corrected == 0 and sent

    for block in each("zero_syndrome"):
        result, sent = _outcome(block)
        assert result.verdict == OK and result.corrected == 0 and not sent
        assert np.array_equal(result.frame, product.block_to_frame(block.hard))

    for block in each("miscorrection"):
        result, sent = _outcome(block)
        assert result.verdict == OK and not sent and not crc.crc_ok(result.frame)

    for number, block in enumerate(each("corrected_saturation")):
        result, _ = _outcome(block)
        _, _, raw = product.hard_decode(block.hard)
        assert result.verdict == ESCALATE and result.corrected == 255
        assert result.corrected_total == int(raw) == (256 if number % 2 == 0 else 255)
        assert not block.hard[SHORTENED].any()
        assert np.all(block.rel[tuple(np.array(block.errors).T)] >= product.REL_MAX - 1)


def test_corrected_count_saturates_at_255():
    assert vectors.CORRECTED_MAX == 255
    block = vectors.generate("corrected_saturation", SEED_CASES, 1)[0]
    result = vectors.expect(block)
    assert (result.corrected_total, result.corrected) == (256, 255)
    clean = vectors.generate("clean", SEED_CASES, 1)[0]
    assert vectors.expect(clean).corrected == vectors.expect(clean).corrected_total == 0


def test_command_line(tmp_path):
    assert vectors.main(["--case", "second_pass", "--seed", "3", "--out", str(tmp_path), "--blocks", "2"]) == 0
    assert len(_read_case(tmp_path)) == 2
    assert (tmp_path / "notes.txt").read_text().startswith("case second_pass seed 3 blocks 2")


def test_same_seed_same_files(tmp_path):
    for run in ("first", "second"):
        vectors.main(["--case", "awgn_ber_1e-3", "--seed", "5", "--out", str(tmp_path / run), "--blocks", "3"])
    assert (tmp_path / "first" / "beats.hex").read_bytes() == (tmp_path / "second" / "beats.hex").read_bytes()


@pytest.mark.parametrize("case", sorted(vectors.CASES))
def test_every_case_generates_on_several_seeds(case):
    for seed in range(1, 6):
        assert len(vectors.generate(case, seed)) == vectors.CASES[case][1]
