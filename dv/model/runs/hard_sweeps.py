"""Sweep count, failure rate and cycle cost of the hard decoder at a raw bit error rate."""

import argparse
import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from kyl_model import channel, encoder, hard  # noqa: E402
from kyl_model.profile import Profile  # noqa: E402

DEFAULT_PROFILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests",
                               "cases", "profiles", "production.json")


def read_words(profile, count, rber, seed, use_cells=True):
    """Codewords and their first reads through the cell channel at the given raw error rate."""
    rng = np.random.default_rng(seed)
    sigma = channel.sigma_for_rber(rber)
    nand = channel.NandChannel(sigma=sigma, seed=seed)
    words = np.zeros((count, profile.n), dtype=np.uint8)
    reads = np.zeros((count, profile.n), dtype=np.uint8)
    for index in range(count):
        x, _, _ = encoder.random_codeword(profile, rng)
        words[index] = x
        if use_cells:
            nand.program(x)
            reads[index] = nand.read()
        else:
            reads[index] = channel.bsc(x, rber, rng)
    return words, reads


def measure(profile, words, reads, thresholds, bf_weight, sweep_limit, delay=hard.HARD_D,
            batch=250, build_in_load=True):
    schedule = hard.HardSchedule(profile)
    width = len(schedule)
    rows = []
    for start in range(0, len(reads), batch):
        success, x, sweeps, weight, steps = hard.decode_batch(
            profile, reads[start:start + batch], thresholds=thresholds, bf_weight=bf_weight,
            sweep_limit=sweep_limit, delay=delay, schedule=schedule)
        wrong = (x != words[start:start + batch]).any(axis=1)
        for ok, bad, sw, st, we in zip(success, wrong, sweeps, steps, weight):
            rows.append((bool(ok), bool(bad), int(sw), int(st), int(we)))
    ok = np.array([r[0] for r in rows])
    miscorrected = np.array([r[0] and r[1] for r in rows])
    steps = np.array([r[3] for r in rows], dtype=float)
    sweeps = np.array([r[2] for r in rows], dtype=float)
    # the core builds the syndrome while the codeword loads, beside the other buffer's decode
    cycles = steps + delay + (0 if build_in_load else width)
    return {
        "codewords": len(rows),
        "failures": int((~ok).sum()),
        "miscorrections": int(miscorrected.sum()),
        "mean_sweeps": float((steps / width).mean()),
        "mean_reported_sweeps": float(sweeps.mean()),
        "max_sweeps": float((steps / width).max()),
        "mean_cycles": float(cycles.mean()),
        "mean_cycles_success": float(cycles[ok].mean()) if ok.any() else float("nan"),
        "p99_cycles": float(np.percentile(cycles, 99)),
    }


def tune(profile, words, reads, sweep_limit):
    """Lowest mean cycle cost over a grid of threshold schedules and channel weights."""
    best = None
    firsts = [4, 3]
    results = []
    for first, second, third, rest, weight in itertools.product(firsts, [4, 3, 2], [3, 2],
                                                                [2], [0, 1]):
        if second > first or third > second or rest > third:
            continue
        thresholds = [first, second, third] + [rest] * 5
        stats = measure(profile, words, reads, thresholds, weight, sweep_limit)
        results.append((stats["mean_cycles"], thresholds, weight, stats))
        print(f"thresholds {thresholds} weight {weight}: cycles {stats['mean_cycles']:.1f} "
              f"sweeps {stats['mean_sweeps']:.3f} failures {stats['failures']}", file=sys.stderr)
        if best is None or (stats["failures"], stats["mean_cycles"]) < \
                (best[3]["failures"], best[0]):
            best = results[-1]
    return best


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default=DEFAULT_PROFILE)
    parser.add_argument("--rber", type=float, default=1e-3)
    parser.add_argument("--codewords", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--thresholds", type=int, nargs=8)
    parser.add_argument("--bf-weight", type=int)
    parser.add_argument("--sweep-limit", type=int, nargs="*")
    parser.add_argument("--delay", type=int, default=hard.HARD_D)
    parser.add_argument("--bsc", action="store_true", help="independent bit errors, no cells")
    parser.add_argument("--build-after-load", action="store_true",
                        help="count a syndrome build of W cycles after each load")
    parser.add_argument("--tune", type=int, default=0,
                        help="codewords for a threshold search before the measurement")
    args = parser.parse_args(argv)

    profile = Profile.load(args.profile)
    thresholds = args.thresholds or profile.thresholds
    weight = profile.bf_weight if args.bf_weight is None else args.bf_weight
    limits = args.sweep_limit or [profile.sweep_limit]

    if args.tune:
        words, reads = read_words(profile, args.tune, args.rber, args.seed + 1000, not args.bsc)
        _, thresholds, weight, _ = tune(profile, words, reads, limits[0])

    words, reads = read_words(profile, args.codewords, args.rber, args.seed, not args.bsc)
    measured = (reads != words).mean()
    print(f"profile {profile.name}, W {profile.hard_words}, D {args.delay}, "
          f"raw bit error rate {measured:.3e}, "
          f"thresholds {' '.join(map(str, thresholds))}, channel weight {weight}")
    keys = None
    for limit in limits:
        stats = measure(profile, words, reads, thresholds, weight, limit, args.delay,
                        build_in_load=not args.build_after_load)
        if keys is None:
            keys = list(stats)
            print("sweep_limit " + " ".join(keys))
        print(f"{limit} " + " ".join(f"{stats[k]:.4g}" if isinstance(stats[k], float)
                                     else str(stats[k]) for k in keys), flush=True)


if __name__ == "__main__":
    main()
