"""Frame error rate of a codeword decoded alone from its three sensings and rebuilt by a combine
from its stripe's accumulator, with one to three failed members and with its read lost."""

import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from kyl_model import crc, hard, parity, soft  # noqa: E402
from kyl_model.profile import Profile  # noqa: E402
from kyl_model.stripe import Stripe, sigma_of  # noqa: E402
from kyl_model import channel  # noqa: E402

PROFILES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                        "profiles")
MAP_SCALE = 2.0
FAILED_CASES = (1, 2, 3)


def die_map(rber):
    """The measured LLR map of a die at this error rate, from cells of their own seed."""
    return soft.measured_map(channel.NandChannel(sigma=sigma_of(rber), seed=900),
                             scale=MAP_SCALE, cells=60000)


def ladder(profile, reads, maps, evens, budget):
    """Every stream of each member's ladder with an empty retry list, in order: the hard and
    one-sense decodes of step 0, then the soft attempt, as (step, x, crc_ok, failed)."""
    count = len(reads)
    streams = [[] for _ in range(count)]
    done = np.zeros(count, dtype=bool)

    def check(index, x, read0):
        return crc.check(profile, x, read0, even=evens[index])[0]

    first = np.array([r[0] for r in reads])
    success, x, _, _, _ = hard.decode_batch(profile, first)
    for index in range(count):
        if success[index]:
            ok = check(index, x[index], None)
            streams[index].append((0, x[index], ok, False))
            done[index] = ok

    going = np.flatnonzero(~done)
    if going.size:
        llr = np.array([maps[i].map_one(reads[i][0]) for i in going])
        success, x, _, _ = soft.decode_fixed_batch(profile, llr, budget)
        for row, index in enumerate(going):
            if success[row]:
                ok = check(index, x[row], None)
                streams[index].append((0, x[row], ok, False))
                done[index] = ok

    going = np.flatnonzero(~done)
    if going.size:
        llr = np.array([maps[i].map_three(*reads[i]) for i in going])
        success, x, _, _ = soft.decode_fixed_batch(profile, llr, budget)
        for row, index in enumerate(going):
            ok = check(index, x[row], None)
            streams[index].append((parity.STEP_LAST, x[row], ok, not success[row]))
    return streams


def accumulate(members):
    """An accumulator opened and fed with the streams of each member in turn, every member
    counted at its free."""
    model = parity.ParityModel()
    model.open(0)
    for job, streams in enumerate(members):
        model.admit(job, parity.ROLE_MEMBER, 0)
        for step, x, ok, failed in streams:
            if model.stream(job, 0, step, x, ok, failed).committed:
                break
        model.free(job, parity.ROLE_MEMBER, 0)
    return model


def trial_seed(options, trial, calibration=False):
    return options.seed * 1_000_003 + trial + (500_000 if calibration else 0)


def build_batch(options, profile, trials, calibration=False):
    """Stripes of the batch, with the target's reads and two reads of every other member: on a
    healthy die and on a failing die at the target's error rate."""
    batch = []
    for trial in trials:
        stripe = Stripe(profile, options.data_pages, trial_seed(options, trial, calibration))
        target = trial % (options.data_pages + 1)
        others = [m.index for m in stripe.members if m.index != target]
        entry = dict(stripe=stripe, target=target, others=others,
                     target_reads=stripe.sense(target, options.rber),
                     healthy={i: stripe.sense(i, options.healthy_rber) for i in others},
                     failing={i: stripe.sense(i, options.rber, draw=1)
                              for i in others[:max(FAILED_CASES)]})
        batch.append(entry)
    return batch


def member_streams(options, profile, batch, maps):
    """Ladders of every member read of the batch, decoded together."""
    keys, reads, member_maps, evens = [], [], [], []
    for number, entry in enumerate(batch):
        stripe = entry["stripe"]
        for kind in ("healthy", "failing"):
            for index, sensed in entry[kind].items():
                keys.append((number, kind, index))
                reads.append(sensed)
                member_maps.append(maps[kind])
                evens.append(stripe.members[index].even)
    streams = ladder(profile, reads, member_maps, evens, options.budget)
    return dict(zip(keys, streams))


def calibrate(options, profile, maps):
    """Weights for 1 to 3 failed members from the residual errors of failed members, on stripes
    of their own seeds: W = round(s ln((1 - q) / q)) with q the error rate of an image bit."""
    batch = build_batch(options, profile, range(options.calibration_trials), calibration=True)
    streams = member_streams(options, profile, batch, maps)
    errors = bits = 0
    for (number, kind, index), found in streams.items():
        if kind != "failing" or not found or found[-1][0] != parity.STEP_LAST:
            continue
        step, x, ok, failed = found[-1]
        if failed or not ok:
            errors += int(np.count_nonzero(x != batch[number]["stripe"].members[index].x))
            bits += profile.n
    residual = errors / bits if bits else 0.0
    weights = [parity.WEIGHT_MAX]
    for k in FAILED_CASES:
        q = (1.0 - (1.0 - 2.0 * residual) ** k) / 2.0
        weights.append(parity.WEIGHT_MAX if q <= 0 else
                       max(1, min(parity.WEIGHT_MAX, round(MAP_SCALE * math.log((1 - q) / q)))))
    return weights, residual, bits // profile.n


def run_batch(task):
    options, trials, weight_sets = task
    profile = Profile.load(options.profile)
    maps = {"healthy": die_map(options.healthy_rber), "failing": die_map(options.rber)}
    words = parity.words_of(profile.n)
    batch = build_batch(options, profile, trials)
    streams = member_streams(options, profile, batch, maps)

    # target alone, from its own three sensings
    llr = np.array([maps["failing"].map_three(*e["target_reads"]) for e in batch])
    success, x, iterations, _ = soft.decode_fixed_batch(profile, llr, options.budget)
    rows = {"alone": []}
    for entry, ok, decided, used in zip(batch, success, x, iterations):
        target = entry["stripe"].members[entry["target"]]
        passed = ok and crc.check(profile, decided, None, even=target.even)[0]
        rows["alone"].append(dict(error=not (passed and (decided == target.x).all()),
                                  wrong=passed and not (decided == target.x).all(),
                                  iterations=int(used), failed=None))

    # combines: k failed members with the target sensed, and the target's read lost
    cases = [(f"failed {k}", k, False) for k in FAILED_CASES] + [("read lost", 0, True)]
    for set_index, weights in enumerate(weight_sets):
        word = parity.map_word(maps["failing"].one_sense, maps["failing"].three_sense, weights)
        for name, k, lost in cases:
            combine_case(options, profile, batch, streams, rows, word, words,
                         name if set_index == 0 else f"{name} {weights}", k, lost)
    return rows


def combine_case(options, profile, batch, streams, rows, word, words, name, k, lost):
    """Combines of the batch with k failed members, the target sensed or its read lost."""
    llrs, admitted, info = [], [], []
    for number, entry in enumerate(batch):
        members = []
        for position, index in enumerate(entry["others"]):
            kind = "failing" if position < k else "healthy"
            members.append(streams[(number, kind, index)])
        model = accumulate(members)
        acc = model.accs[0]
        reason = model.admission_refusal(parity.ROLE_COMBINE, 0, int(lost), words, word)
        weight = model.weight(0, word)
        target = entry["stripe"].members[entry["target"]]
        info.append((target, acc.counts(), weight, reason))
        if reason is None:
            reads = None if lost else entry["target_reads"]
            llrs.append(parity.combining_llrs(word, reads, acc.image_bits(profile.n),
                                              weight))
            admitted.append(number)
    results = {}
    if llrs:
        success, x, iterations, _ = soft.decode_fixed_batch(profile, np.array(llrs),
                                                            options.budget)
        results = {n: (s, d, i) for n, s, d, i in zip(admitted, success, x, iterations)}
    rows[name] = []
    for number, (target, counts, weight, reason) in enumerate(info):
        if reason is not None:
            rows[name].append(dict(error=True, wrong=False, iterations=0, failed=counts[1],
                                   lost=counts[2], weight=weight, rejected=reason))
            continue
        ok, decided, used = results[number]
        passed = ok and crc.check(profile, decided, None, even=target.even)[0]
        exact = bool((decided == target.x).all())
        rows[name].append(dict(error=not (passed and exact), wrong=passed and not exact,
                               iterations=int(used), failed=counts[1], lost=counts[2],
                               weight=weight, rejected=None))


def summary(name, rows):
    count = len(rows)
    errors = sum(r["error"] for r in rows)
    wrong = sum(r["wrong"] for r in rows)
    mean = sum(r["iterations"] for r in rows) / count
    line = f"{name:24s} frame errors {errors:4d} of {count} (FER {errors / count:.4f}), " \
           f"wrong words passing the check {wrong}, mean iterations {mean:.1f}"
    if rows[0]["failed"] is not None:
        failed = {}
        for r in rows:
            failed[r["failed"]] = failed.get(r["failed"], 0) + 1
        rejected = sum(1 for r in rows if r.get("rejected"))
        weights = sorted({r["weight"] for r in rows})
        line += f", trials by failed count {dict(sorted(failed.items()))}, weights {weights}, " \
                f"rejected {rejected}, with a lost member {sum(1 for r in rows if r['lost'])}"
    return line


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profile", default=os.path.join(PROFILES, "production.json"))
    parser.add_argument("--trials", type=int, default=300)
    parser.add_argument("--data-pages", type=int, default=4)
    parser.add_argument("--rber", type=float, default=0.017,
                        help="raw bit error rate of the target's die and of failing dies")
    parser.add_argument("--healthy-rber", type=float, default=1e-3)
    parser.add_argument("--budget", type=int, default=30)
    parser.add_argument("--weights", type=int, nargs=4, default=None,
                        help="weights for 0 to 3 failed members; calibrated when not given")
    parser.add_argument("--also", nargs="*", default=[],
                        help="further weight sets, each as w0,w1,w2,w3, run on the same stripes")
    parser.add_argument("--calibration-trials", type=int, default=30)
    parser.add_argument("--batch", type=int, default=25)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args(argv)
    if options.data_pages < max(FAILED_CASES):
        parser.error(f"a stripe needs at least {max(FAILED_CASES)} data pages")

    start = time.time()
    profile = Profile.load(options.profile)
    print(f"profile {os.path.basename(options.profile)}, {options.trials} trials, stripes of "
          f"{options.data_pages} data pages and a parity page, target rotating over them, "
          f"raw bit error rate {options.rber} on the target's and the failing dies "
          f"(sigma {sigma_of(options.rber):.4f}), {options.healthy_rber} on healthy dies, "
          f"budget {options.budget}")
    if options.weights is None:
        maps = {"healthy": die_map(options.healthy_rber), "failing": die_map(options.rber)}
        weights, residual, failed = calibrate(options, profile, maps)
        print(f"weights {weights} from a residual error rate of {residual:.5f} over {failed} "
              f"failed members of {options.calibration_trials} calibration stripes")
    else:
        weights = list(options.weights)
        print(f"weights {weights}")
    print(f"three-sense map of the failing die {die_map(options.rber).three_sense}, of a "
          f"healthy die {die_map(options.healthy_rber).three_sense}")

    chunks = [range(s, min(s + options.batch, options.trials))
              for s in range(0, options.trials, options.batch)]
    weight_sets = [weights] + [[int(v) for v in text.split(",")] for text in options.also]
    tasks = [(options, chunk, weight_sets) for chunk in chunks]
    if options.jobs > 1:
        with multiprocessing.Pool(options.jobs) as pool:
            parts = pool.map(run_batch, tasks)
    else:
        parts = [run_batch(task) for task in tasks]
    rows = {}
    for part in parts:
        for name, found in part.items():
            rows.setdefault(name, []).extend(found)
    for name, found in rows.items():
        print(summary(name, found))
    both = sum(1 for a, c in zip(rows["alone"], rows["failed 1"]) if a["error"] and c["error"])
    print(f"trials failing alone and with one failed member: {both}")
    lost = rows["read lost"]
    exact = sum(1 for r in lost if not r["error"])
    print(f"read lost with every member decoded: {exact} of {len(lost)} rebuilt exactly")
    print(f"wall time {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
