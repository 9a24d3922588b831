"""Frame error rate of the fixed-point soft decoder and of floating-point belief propagation on
BPSK over AWGN, and the gap between them at a target frame error rate."""

import argparse
import math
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


def frame_errors(profile, decoder, words, llr, options, batch=250):
    """Frame errors, mean iterations, and the failed fixed-point decodes that had reached H x = 0
    at the end of an iteration."""
    errors = 0
    iterations = 0
    collapses = 0
    for start in range(0, len(words), batch):
        chunk = llr[start:start + batch]
        converged = np.zeros(len(chunk), dtype=bool)
        if decoder == "fixed":
            quantized = soft.quantize_llr(chunk, options.scale)
            trace = []
            success, x, used, _ = soft.decode_fixed_batch(profile, quantized, options.budget,
                                                          options.offset, trace=trace)
            for _, weight in trace:
                converged |= weight == 0
        else:
            success, x, used = soft.decode_bp_batch(profile, chunk, options.bp_iterations)
        wrong = ~success | (x != words[start:start + batch]).any(axis=1)
        errors += int(wrong.sum())
        collapses += int((~success & converged).sum())
        iterations += int(used.sum())
    return errors, iterations / len(words), collapses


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


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default=os.path.join(PROFILES, "z64.json"))
    parser.add_argument("--ebn0", type=float, nargs="+",
                        default=[3.4, 3.5, 3.6, 3.7, 3.8, 3.9, 4.0, 4.2])
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--decoders", nargs="+", choices=["fixed", "bp"], default=["fixed", "bp"])
    parser.add_argument("--scale", type=float, default=1.5, help="channel LLR units per nat")
    parser.add_argument("--offset", type=int, help="min-sum offset; the profile's by default")
    parser.add_argument("--budget", type=int, default=30)
    parser.add_argument("--bp-iterations", type=int, default=50)
    parser.add_argument("--target", type=float, default=1e-2)
    parser.add_argument("--limit", type=float, default=0.25, help="allowed gap in dB")
    options = parser.parse_args(argv)
    options.ebn0 = sorted(options.ebn0)

    profile = Profile.load(options.profile)
    if options.offset is None:
        options.offset = profile.ms_offset
    print(f"profile {profile.name}, N {profile.n}, rate {profile.kb / profile.nb:.4f}, "
          f"{options.codewords} codewords a point, scale {options.scale}, offset {options.offset}, "
          f"budget {options.budget}, belief propagation {options.bp_iterations} iterations")
    curves = {decoder: [] for decoder in options.decoders}
    columns = {"fixed": "fixed_errors fixed_fer fixed_mean_iterations fixed_collapses",
               "bp": "bp_errors bp_fer bp_mean_iterations"}
    print("ebn0_db " + " ".join(columns[d] for d in options.decoders))
    for ebn0 in options.ebn0:
        words, llr = frames(profile, options.codewords, ebn0, options.seed)
        row = [f"{ebn0:.2f}"]
        for decoder in options.decoders:
            errors, mean_iterations, collapses = frame_errors(profile, decoder, words, llr,
                                                              options)
            fer = errors / options.codewords
            curves[decoder].append((ebn0, fer))
            row += [str(errors), f"{fer:.4g}", f"{mean_iterations:.2f}"]
            if decoder == "fixed":
                row.append(str(collapses))
        print(" ".join(row), flush=True)
    points = {d: crossing(c, options.target) for d, c in curves.items()}
    for decoder, point in points.items():
        text = f"{point:.3f} dB" if point is not None else \
            "not found (outside the range, or no error at the point below it)"
        print(f"{decoder} crosses frame error rate {options.target:g}: {text}")
    if len(points) == 2 and None not in points.values():
        gap = points["fixed"] - points["bp"]
        verdict = "within" if gap <= options.limit else "exceeds"
        print(f"gap {gap:.3f} dB, {verdict} the {options.limit} dB allowed")


if __name__ == "__main__":
    main()
