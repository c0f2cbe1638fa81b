"""Sweep of the PHY's reliability step and the decoder's channel-value map.

For each pair the fixed-point decoder decodes the same noisy blocks, at the
noise point where the float decoder on unquantised line values has a frame
error rate near 1e-2, and the table gives its frame error rate against that
float figure.
"""

import argparse
import math
import os
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from . import accuracy, channel, soft_fixed, soft_float

STEPS = (0.125, 0.1875, 0.25, 0.3125, 0.375, 0.5)

# Channel value magnitude for reliabilities 0 to 7
MAPS = {
    "odd": (1, 3, 5, 7, 9, 11, 13, 15),
    "offset": (2, 4, 6, 8, 10, 12, 14, 15),
    "three_quarter": (1, 2, 4, 5, 7, 8, 10, 11),
    "half": (1, 2, 3, 4, 5, 6, 7, 8),
}


def run_chunk(job):
    seed, chunk, count, raw_ber, steps, maps = job
    sent, codewords, noise = accuracy.chunk_blocks(seed, chunk, count)
    soft = 1.0 - 2.0 * codewords + channel.sigma_for_ber(raw_ber) * noise
    decoded, outcome, _, _ = soft_float.decode(soft)
    result = {"unquantised": accuracy.frame_errors(sent, decoded, outcome)}
    for step in steps:
        hard, rel = channel.quantise(soft, step)
        for name in maps:
            decoded, outcome, _, _ = soft_fixed.decode(hard, rel, channel_map=MAPS[name])
            result[(step, name)] = accuracy.frame_errors(sent, decoded, outcome)
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=3000)
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--raw-ber", type=float, help="skip the search and sweep at this raw BER")
    parser.add_argument("--steps", type=float, nargs="+", default=STEPS)
    parser.add_argument("--maps", nargs="+", default=list(MAPS), choices=list(MAPS))
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    args = parser.parse_args(argv)

    start = time.monotonic()

    def log(text):
        print(f"[{time.monotonic() - start:7.1f} s] {text}", flush=True)

    with ProcessPoolExecutor(max_workers=args.workers) as pool:
        raw_ber = args.raw_ber
        if raw_ber is None:
            raw_ber = accuracy.find_noise_point(pool, args.seed, args.blocks, log)
        log(f"sweeping {len(args.steps)} steps and {len(args.maps)} maps on {args.blocks} blocks at raw BER {raw_ber:.5f}")
        jobs = []
        for chunk in range(math.ceil(args.blocks / accuracy.CHUNK_BLOCKS)):
            count = min(accuracy.CHUNK_BLOCKS, args.blocks - chunk * accuracy.CHUNK_BLOCKS)
            jobs.append((args.seed, chunk, count, raw_ber, tuple(args.steps), tuple(args.maps)))
        parts = list(pool.map(run_chunk, jobs))

    total = {key: int(np.concatenate([part[key] for part in parts]).sum()) for key in parts[0]}
    reference = total["unquantised"]
    print(f"seed {args.seed}, {args.blocks} blocks, raw BER {raw_ber:.5f}, "
          f"unquantised float frame errors {reference} (FER {reference / args.blocks:.5f})")
    print("step    " + "".join(f"{name:>15}" for name in args.maps))
    for step in args.steps:
        cells = []
        for name in args.maps:
            errors = total[(step, name)]
            ratio = errors / reference if reference else float("inf")
            cells.append(f"{errors:>7} {ratio:>6.2f}x")
        print(f"{step:<8}" + "".join(f"{cell:>15}" for cell in cells))
    print("each cell: fixed-point frame errors, and their ratio to the unquantised float decoder's")
    print(f"elapsed {time.monotonic() - start:.1f} s on {args.workers} workers")
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
