"""Soft decoding accuracy: fixed-point against float frame error rate near 1e-2.

The target compares the fixed-point decoder, which sees each line bit as a
hard decision and a 3-bit reliability, with a float decoder given the
unquantised line values, at the noise point where the float decoder's frame
error rate is near 1e-2. A float decoder on the same quantised inputs (each
reliability at the middle of its interval) runs beside them, and its ratio is
the loss of the fixed-point arithmetic alone.
"""

import argparse
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import channel, frame, product, soft_fixed, soft_float

TARGET_FER = 1e-2
# The float figure counts as near the target within this factor either way
NEAR_FACTOR = 1.5
# Allowed ratio of fixed-point to float frame error rate
RATIO_LIMIT = 1.5

SEARCH_LOW_BER = 1e-3
SEARCH_HIGH_BER = 1e-1
SEARCH_STEPS = 9

# Blocks are drawn in chunks with their own streams, so a block's noise does
# not depend on the worker count. The noise is drawn once per block at unit
# deviation and scaled, so every noise point sees the same draws.
CHUNK_BLOCKS = 50


def chunk_blocks(seed, chunk, count):
    """Sent frames, codewords and unit-deviation noise of one chunk."""
    payload = np.random.default_rng([channel.STREAM_PAYLOAD, seed, chunk])
    noise = np.random.default_rng([channel.STREAM_NOISE, seed, chunk])
    frames = np.array([frame.random_frame(payload) for _ in range(count)], dtype=np.uint8)
    codewords = product.encode(frames)
    return frames, codewords, noise.standard_normal(codewords.shape)


def line_values(codewords, noise, raw_ber):
    """Received amplitudes of an AWGN line at the given raw BER, and their quantised form."""
    soft = 1.0 - 2.0 * codewords + channel.sigma_for_ber(raw_ber) * noise
    hard, rel = channel.quantise(soft)
    return soft, hard, rel


def frame_errors(sent, decoded, outcome):
    return (decoded != sent).any(axis=-1) | (outcome == soft_float.FAILED)


def run_chunk(job):
    seed, chunk, count, raw_ber, with_fixed = job
    sent, codewords, noise = chunk_blocks(seed, chunk, count)
    soft, hard, rel = line_values(codewords, noise, raw_ber)
    _, verdict, _ = product.hard_decode(hard)

    result = {"escalated": verdict == product.ESCALATE}
    decoded, outcome, used, _ = soft_float.decode(soft)
    result["unquantised_error"] = frame_errors(sent, decoded, outcome)
    result["unquantised_halves"] = used
    if not with_fixed:
        return result

    # Float reference on the 3-bit reliabilities, each at the middle of its interval
    midpoint = (1.0 - 2.0 * hard) * (2.0 * rel + 1.0) * channel.REL_STEP / 2.0
    reference_decoded, reference_outcome, reference_used, _ = soft_float.decode(midpoint)
    result["float_error"] = frame_errors(sent, reference_decoded, reference_outcome)
    result["float_halves"] = reference_used

    fixed_decoded, fixed_outcome, fixed_used, _ = soft_fixed.decode(hard, rel)
    result["fixed_error"] = frame_errors(sent, fixed_decoded, fixed_outcome)
    result["fixed_halves"] = fixed_used
    result["agree"] = ((fixed_decoded == reference_decoded).all(axis=-1)
                       & (fixed_outcome == reference_outcome))
    return result


def measure(pool, seed, blocks, raw_ber, with_fixed):
    jobs = []
    for chunk in range(math.ceil(blocks / CHUNK_BLOCKS)):
        count = min(CHUNK_BLOCKS, blocks - chunk * CHUNK_BLOCKS)
        jobs.append((seed, chunk, count, raw_ber, with_fixed))
    parts = list(pool.map(run_chunk, jobs))
    return {key: np.concatenate([part[key] for part in parts]) for key in parts[0]}


def find_noise_point(pool, seed, blocks, log):
    """Bisect the raw BER, on a log scale, for an unquantised float frame error rate of TARGET_FER."""
    low, high = math.log(SEARCH_LOW_BER), math.log(SEARCH_HIGH_BER)
    for step in range(SEARCH_STEPS):
        middle = 0.5 * (low + high)
        fer = measure(pool, seed, blocks, math.exp(middle), False)["unquantised_error"].mean()
        log(f"search {step + 1}/{SEARCH_STEPS}: raw BER {math.exp(middle):.5f}, unquantised float FER {fer:.4f}")
        if fer > TARGET_FER:
            high = middle
        else:
            low = middle
    return math.exp(0.5 * (low + high))


def rate(errors, total):
    return errors / total if total else float("nan")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=10000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--search-blocks", type=int, default=2500,
                        help="blocks per step of the noise point search, the first of the measured ones")
    parser.add_argument("--raw-ber", type=float, help="skip the search and measure at this raw BER")
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    args = parser.parse_args(argv)
    if args.blocks < 1 or args.search_blocks < 1:
        parser.error("block counts must be positive")

    start = time.monotonic()

    def log(text):
        print(f"[{time.monotonic() - start:7.1f} s] {text}", flush=True)

    with ProcessPoolExecutor(max_workers=args.workers) as pool:
        raw_ber = args.raw_ber
        if raw_ber is None:
            raw_ber = find_noise_point(pool, args.seed, min(args.blocks, args.search_blocks), log)
        log(f"measuring {args.blocks} blocks at raw BER {raw_ber:.5f}")
        result = measure(pool, args.seed, args.blocks, raw_ber, True)

    escalated = result["escalated"]
    escalated_count = int(escalated.sum())
    columns = (("float", "float_error", "float_halves"),
               ("fixed", "fixed_error", "fixed_halves"),
               ("unquantised", "unquantised_error", "unquantised_halves"))
    errors = {name: int(result[key].sum()) for name, key, _ in columns}
    fer = {name: rate(errors[name], args.blocks) for name in errors}
    ratio = fer["fixed"] / fer["unquantised"] if errors["unquantised"] else float("inf")
    same_input_ratio = fer["fixed"] / fer["float"] if errors["float"] else float("inf")
    near = TARGET_FER / NEAR_FACTOR <= fer["unquantised"] <= TARGET_FER * NEAR_FACTOR
    passed = near and ratio <= RATIO_LIMIT

    # Unit amplitude, 3,200 frame bits carried by 4,096 line bits
    es_n0 = 10 * math.log10(1 / (2 * channel.sigma_for_ber(raw_ber) ** 2))
    eb_n0 = es_n0 - 10 * math.log10(product.FRAME_BITS / product.SIDE ** 2)
    print(f"seed {args.seed}, {args.blocks} blocks, raw BER {raw_ber:.5f} "
          f"(Es/N0 {es_n0:.2f} dB, Eb/N0 {eb_n0:.2f} dB)")
    print(f"{'':24}" + "".join(f"{name:>13}" for name, _, _ in columns))
    print(f"{'frame errors':24}" + "".join(f"{errors[name]:>13}" for name, _, _ in columns))
    print(f"{'frame error rate':24}" + "".join(f"{fer[name]:>13.5f}" for name, _, _ in columns))
    print(f"{'mean half-iterations':24}" + "".join(f"{result[key].mean():>13.2f}" for _, _, key in columns))
    print(f"{'FER of escalated':24}"
          + "".join(f"{rate(int(result[key][escalated].sum()), escalated_count):>13.5f}" for _, key, _ in columns))
    print(f"escalated by the hard decoder: {escalated_count} of {args.blocks} blocks")
    print(f"fixed and float outputs equal on {int(result['agree'].sum())} of {args.blocks} blocks")
    print(f"same inputs, fixed/float {same_input_ratio:.3f} (the fixed-point arithmetic alone)")
    print(f"ratio fixed/unquantised float {ratio:.3f}, limit {RATIO_LIMIT}")
    if not near:
        print(f"unquantised float FER {fer['unquantised']:.5f} is not within a factor {NEAR_FACTOR} of {TARGET_FER}")
    print(f"elapsed {time.monotonic() - start:.1f} s on {args.workers} workers")
    print(f"verdict: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
