"""Frame error rate of the fixed-point soft decoder and of floating-point belief propagation on
BPSK over AWGN, and the gap between them at a target frame error rate."""

import argparse
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from kyl_model import encoder, soft  # noqa: E402
from kyl_model.profile import Profile  # noqa: E402

PROFILES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                        "profiles")


def frames(profile, count, ebn0_db, seed):
    """Codewords and their channel LLRs at Eb/N0, with Eb per information bit of the code.

    The words of a point depend on the seed and Eb/N0 only, so runs of single decoders or of
    part of the range see the same words.
    """
    rng = np.random.default_rng([seed, round(ebn0_db * 1000)])
    rate = profile.kb / profile.nb
    sigma = math.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10.0)))
    words = np.zeros((count, profile.n), dtype=np.uint8)
    for index in range(count):
        words[index] = encoder.random_codeword(profile, rng)[0]
    received = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
    return words, 2.0 * received / sigma ** 2


def frame_errors(profile, decoder, words, llr, options, scale=None):
    """Frame errors, mean iterations, and the failed fixed-point decodes that had reached H x = 0
    at the end of an iteration."""
    errors = 0
    iterations = 0
    lost = 0
    batch = options.batch
    for start in range(0, len(words), batch):
        chunk = llr[start:start + batch]
        converged = np.zeros(len(chunk), dtype=bool)
        if decoder == "fixed":
            quantized = soft.quantize_llr(chunk, scale)
            trace = []
            success, x, used, _ = soft.decode_fixed_batch(profile, quantized, options.budget,
                                                          options.offset, trace=trace)
            for _, weight in trace:
                converged |= weight == 0
        else:
            success, x, used = soft.decode_bp_batch(profile, chunk, options.bp_iterations)
        wrong = ~success | (x != words[start:start + batch]).any(axis=1)
        errors += int(wrong.sum())
        lost += int((~success & converged).sum())
        iterations += int(used.sum())
    return errors, iterations / len(words), lost


def crossing(points, target):
    """Eb/N0 where the frame error rate falls through target, by log-linear interpolation.

    None when the range does not hold the crossing or the point below it has no error.
    """
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= target > f1:
            if f1 == 0:
                return None
            return x0 + (math.log10(f0) - math.log10(target)) / \
                (math.log10(f0) - math.log10(f1)) * (x1 - x0)
    return None


def run_point(task):
    options, decoder, scale, ebn0 = task
    profile = Profile.load(options.profile)
    words, llr = frames(profile, options.codewords, ebn0, options.seed)
    return decoder, scale, ebn0, frame_errors(profile, decoder, words, llr, options, scale)


def curve_name(decoder, scale):
    return f"fixed point, scale {scale:g}" if decoder == "fixed" else "belief propagation"


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default=os.path.join(PROFILES, "z64.json"))
    parser.add_argument("--ebn0", type=float, nargs="+",
                        default=[3.4, 3.5, 3.6, 3.7, 3.8, 3.9, 4.0],
                        help="points of every curve, in dB")
    parser.add_argument("--extend", type=float, default=0.2,
                        help="step of the points added while the last point of a curve has errors")
    parser.add_argument("--ebn0-max", type=float, default=5.0, help="last point added")
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--decoders", nargs="+", choices=["fixed", "bp"], default=["fixed", "bp"])
    parser.add_argument("--scales", type=float, nargs="+", default=[1.0, 1.5, 2.5],
                        help="channel LLR units per nat of the fixed-point decoder")
    parser.add_argument("--offset", type=int, help="min-sum offset; the profile's by default")
    parser.add_argument("--budget", type=int, default=30)
    parser.add_argument("--bp-iterations", type=int, default=50)
    parser.add_argument("--target", type=float, default=1e-2)
    parser.add_argument("--limit", type=float, default=0.25, help="allowed gap in dB")
    parser.add_argument("--jobs", type=int, default=3, help="points run at once")
    parser.add_argument("--batch", type=int, default=500, help="codewords decoded together")
    options = parser.parse_args(argv)

    profile = Profile.load(options.profile)
    if options.offset is None:
        options.offset = profile.ms_offset
    print(f"profile {profile.name}, N {profile.n}, rate {profile.kb / profile.nb:.4f}, "
          f"{options.codewords} codewords a point, offset {options.offset}, budget "
          f"{options.budget}, belief propagation {options.bp_iterations} iterations", flush=True)

    curves = [("fixed", scale) for scale in options.scales] if "fixed" in options.decoders else []
    if "bp" in options.decoders:
        curves.append(("bp", None))
    results = {curve: {} for curve in curves}
    tasks = [(options, decoder, scale, round(ebn0, 3)) for decoder, scale in curves
             for ebn0 in sorted(options.ebn0)]

    # every curve goes on until a point of the run sees no error, or up to the last point
    with multiprocessing.Pool(options.jobs) as pool:
        while tasks:
            for decoder, scale, ebn0, outcome in pool.imap_unordered(run_point, tasks):
                results[(decoder, scale)][ebn0] = outcome
                print(f"{curve_name(decoder, scale)}: {ebn0:.2f} dB, {outcome[0]} errors",
                      flush=True)
            tasks = []
            for curve, points in results.items():
                last = max(points)
                following = round(last + options.extend, 3)
                if points[last][0] and following <= options.ebn0_max + 1e-9:
                    tasks.append((options, curve[0], curve[1], following))

    crossings = {}
    for curve, points in results.items():
        print(f"\n{curve_name(*curve)}")
        print("ebn0_db errors fer mean_iterations" + (" lost" if curve[0] == "fixed" else ""))
        for ebn0 in sorted(points):
            errors, mean_iterations, lost = points[ebn0]
            row = [f"{ebn0:.2f}", str(errors), f"{errors / options.codewords:.4g}",
                   f"{mean_iterations:.2f}"]
            if curve[0] == "fixed":
                row.append(str(lost))
            print(" ".join(row))
        line = [(ebn0, points[ebn0][0] / options.codewords) for ebn0 in sorted(points)]
        crossings[curve] = crossing(line, options.target)

    print()
    for curve, point in crossings.items():
        text = f"{point:.3f} dB" if point is not None else \
            "not found (outside the range, or no error at the point below it)"
        print(f"{curve_name(*curve)} crosses frame error rate {options.target:g}: {text}")
    reference = crossings.get(("bp", None))
    for curve, point in crossings.items():
        if curve[0] == "fixed" and point is not None and reference is not None:
            gap = point - reference
            verdict = "within" if gap <= options.limit else "exceeds"
            print(f"gap of the {curve_name(*curve)}: {gap:.3f} dB, {verdict} the "
                  f"{options.limit} dB allowed")


if __name__ == "__main__":
    main()
