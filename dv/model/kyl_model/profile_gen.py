"""QC-LDPC profile generator with a girth check."""

import argparse
import os
import sys

import numpy as np

from .profile import Profile, girth


class ShiftPlanner:
    """Places circulants column by column with no 4-cycle and few 6-cycles.

    A closed walk of the base graph lifts to a cycle when the sum of its steps is 0 mod Z, where
    the step from row a to row b through column j is shift(a, j) - shift(b, j). single[a][b]
    counts one-step values, double[a][b] two-step values; a new column must avoid every value
    that would close a 4-cycle and is steered away from those that close a 6-cycle.
    """

    def __init__(self, z, mb, rng):
        self.z = z
        self.mb = mb
        self.rng = rng
        self.single = np.zeros((mb, mb, z), dtype=np.int64)
        self.double = np.zeros((mb, mb, z), dtype=np.int64)

    def cost_vector(self, placed, row):
        shifts = np.arange(self.z)
        four = np.zeros(self.z, dtype=np.int64)
        six = np.zeros(self.z, dtype=np.int64)
        for other_row, other_shift in placed:
            back = (other_shift - shifts) % self.z
            four += self.single[other_row, row, back]
            six += self.double[other_row, row, back]
        return four, six

    def add_column(self, pairs):
        z = self.z
        steps = [(a, b, (sa - sb) % z) for a, sa in pairs for b, sb in pairs if a != b]

        # two-step walks through the new column and an old one, either order
        for a, b, value in steps:
            for c in range(self.mb):
                self.double[a, c] += np.roll(self.single[b, c], value)
                self.double[c, b] += np.roll(self.single[c, a], value)
        for a, b, value in steps:
            self.single[a, b, value] += 1

    def place(self, rows, avoid_six=True, forbid_six=False):
        """Shifts for a new column on the given rows, or None when every choice closes a cycle."""
        placed = [(rows[0], int(self.rng.integers(self.z)))]
        for row in rows[1:]:
            four, six = self.cost_vector(placed, row)
            allowed = np.flatnonzero(four == 0)
            if allowed.size == 0:
                return None
            if avoid_six:
                score = six[allowed]
                if forbid_six and score.min() > 0:
                    return None
                allowed = allowed[score == score.min()]
            placed.append((row, int(self.rng.choice(allowed))))
        return placed


def dual_diagonal(kb, mb, top_shift=1):
    """Parity part: a weight-3 column on rows 0, mb/2 and mb-1, then a staircase of identities."""
    middle = mb // 2
    entries = [(0, kb, top_shift), (middle, kb, 0), (mb - 1, kb, top_shift)]
    for p in range(1, mb):
        entries += [(p - 1, kb + p, 0), (p, kb + p, 0)]
    return entries


def pick_rows(degree, weight, rng):
    """The weight least-loaded rows, ties broken at random."""
    order = np.lexsort((rng.random(len(degree)), degree))
    return sorted(int(r) for r in order[:weight])


def generate_base(z, mb, nb, kb, weights, rng, avoid_six=True, tries=20):
    """Base matrix (row, col, shift) with information column weights and a dual-diagonal part.

    Girth 8 is tried first; when it cannot be met the 6-cycles are only kept few.
    """
    if nb - kb != mb:
        raise ValueError("the dual-diagonal parity part needs nb - kb == mb")
    attempts = [True] * (tries if avoid_six else 0) + [False] * tries
    for forbid_six in attempts:
        planner = ShiftPlanner(z, mb, rng)
        parity = dual_diagonal(kb, mb)
        degree = np.zeros(mb, dtype=int)
        by_column = {}
        for row, col, shift in parity:
            by_column.setdefault(col, []).append((row, shift))
        for col in sorted(by_column):
            planner.add_column(by_column[col])
            for row, _ in by_column[col]:
                degree[row] += 1
        base = list(parity)
        failed = False
        for col in range(kb):
            rows = pick_rows(degree, weights[col], rng)
            pairs = None
            for _ in range(50):
                pairs = planner.place(rows, avoid_six=avoid_six, forbid_six=forbid_six)
                if pairs is not None:
                    break
                rows = sorted(int(r) for r in rng.choice(mb, weights[col], replace=False))
            if pairs is None:
                failed = True
                break
            planner.add_column(pairs)
            for row, shift in pairs:
                degree[row] += 1
                base.append((row, col, shift))
        if not failed:
            return sorted(base)
    raise RuntimeError("no base matrix without 4-cycles was found")


def order_layers(profile):
    """Soft list in layer order, with columns shared with the previous layer placed late.

    Layers are chained greedily so that neighbours share few columns. Within a layer the
    unshared columns come first, then the shared ones in the order the previous layer wrote them,
    so a posterior read waits for its write-back as rarely as possible.
    """
    rows = {}
    for row, col, shift in profile.base:
        rows.setdefault(row, []).append((col, shift))
    columns = {row: {c for c, _ in entries} for row, entries in rows.items()}
    remaining = set(rows)
    order = [min(remaining)]
    remaining.discard(order[0])
    while remaining:
        previous = columns[order[-1]]
        nxt = min(remaining, key=lambda r: (len(columns[r] & previous), r))
        order.append(nxt)
        remaining.discard(nxt)

    soft = []
    previous_cols = []
    # the first layer follows the last one of the previous iteration
    last_layer = order[-1]
    previous_cols = [c for c, _ in sorted(rows[last_layer])]
    for row in order:
        position = {c: i for i, c in enumerate(previous_cols)}
        entries = sorted(rows[row], key=lambda e: (e[0] in position, position.get(e[0], 0), e[0]))
        soft += [(row, col, shift) for col, shift in entries]
        previous_cols = [col for col, _ in entries]
    return soft


def make_profile(name, z, mb, nb, kb, user_bytes, meta_bytes, weights, seed, command,
                 avoid_six=True, **decoder):
    rng = np.random.default_rng(seed)
    base = generate_base(z, mb, nb, kb, weights, rng, avoid_six=avoid_six)
    profile = Profile(z=z, mb=mb, nb=nb, kb=kb, user_bytes=user_bytes, meta_bytes=meta_bytes,
                      base=base, name=name, generated_by=command, **decoder)
    profile.soft_list = order_layers(profile)
    profile.check()
    return profile


def random_profile(rng, z=None, max_weight=8, decodable=True, empty_columns=0.0):
    """A random profile within the commit limits, for tests; no girth target.

    empty_columns is the share of information columns left without circulants, each of which
    still takes one hard-list word with no valid pair.
    """
    z = z or int(rng.choice([64, 128, 256]))
    max_nb = min(160, 38912 // z)
    mb = int(rng.integers(4, 21))
    nb = int(rng.integers(mb + 2, max_nb + 1))
    kb = nb - mb
    weights = rng.integers(1, min(max_weight, mb) + 1, size=kb)

    # keep inside the circulant and hard-word limits
    while weights.sum() + 3 * mb > 1024 or sum(-(-w // 4) for w in weights) + mb > 512:
        drop = int(rng.integers(kb))
        if weights[drop] > 1:
            weights[drop] -= 1
        elif kb > 1:
            weights = np.delete(weights, drop)
            kb -= 1
            nb -= 1
    weights = np.where(rng.random(kb) < empty_columns, 0, weights)
    info_bytes = kb * z // 8 - 4
    meta_bytes = int(rng.integers(0, min(255, info_bytes - 1) + 1))
    user_bytes = int(rng.integers(max(1, info_bytes - meta_bytes - 64), info_bytes - meta_bytes + 1))
    base = None
    if decodable and weights.min() > 0:
        try:
            base = generate_base(z, mb, nb, kb, [int(w) for w in weights], rng, avoid_six=False,
                                 tries=2)
        except RuntimeError:
            base = None
    if base is None:
        # dense small profiles may hold 4-cycles; the dual-diagonal part keeps them encodable
        base = []
        for col, w in enumerate(weights):
            for row in rng.choice(mb, int(w), replace=False):
                base.append((int(row), col, int(rng.integers(z))))
        base += dual_diagonal(kb, mb)
    thresholds = sorted((int(t) for t in rng.integers(1, 16, size=8)), reverse=True)
    profile = Profile(z=z, mb=mb, nb=nb, kb=kb, user_bytes=user_bytes, meta_bytes=meta_bytes,
                      base=base, ms_offset=int(rng.integers(0, 8)), bf_weight=int(rng.integers(0, 8)),
                      sweep_limit=int(rng.integers(1, 17)), thresholds=thresholds,
                      name="random", generated_by="random_profile")
    profile.soft_list = order_layers(profile)
    profile.check()
    return profile


# decoder settings of the shipped profiles; the bit-flipping values come from the sweep run
DECODER_DEFAULTS = dict(ms_offset=1, bf_weight=0, sweep_limit=12,
                        thresholds=[3, 2, 2, 2, 2, 2, 2, 2])

SHIPPED = {
    "production": dict(z=256, mb=18, nb=152, kb=134, user_bytes=4096, meta_bytes=188,
                       weight=4, seed=1),
    "z128": dict(z=128, mb=18, nb=152, kb=134, user_bytes=2048, meta_bytes=92, weight=4, seed=2),
    "z64": dict(z=64, mb=18, nb=152, kb=134, user_bytes=1024, meta_bytes=44, weight=4, seed=3),
    "heavy": dict(z=64, mb=10, nb=40, kb=30, user_bytes=224, meta_bytes=12,
                  weight=(5, 6, 7, 8), seed=4),
}


def build(name, command, decoder=None):
    spec = dict(SHIPPED[name])
    weight = spec.pop("weight")
    seed = spec.pop("seed")
    kb = spec["kb"]
    if isinstance(weight, tuple):
        weights = [weight[col % len(weight)] for col in range(kb)]
    else:
        weights = [weight] * kb
    settings = dict(DECODER_DEFAULTS)
    settings.update(decoder or {})
    return make_profile(name, weights=weights, seed=seed, command=command, **spec, **settings)


def main(argv=None):
    parser = argparse.ArgumentParser(description="write the shipped code profiles")
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                      "..", "..", "tests", "cases", "profiles"))
    parser.add_argument("--only", nargs="*", choices=sorted(SHIPPED))
    args = parser.parse_args(argv)
    command = "generated by python3 -m kyl_model.profile_gen in dv/model; do not edit"
    os.makedirs(args.out, exist_ok=True)
    for name in args.only or SHIPPED:
        profile = build(name, command)
        path = os.path.join(args.out, f"{name}.json")
        profile.save(path)
        print(f"{name}: z {profile.z} mb {profile.mb} nb {profile.nb} kb {profile.kb} "
              f"circulants {profile.soft_count} hard words {profile.hard_words} "
              f"girth {girth(profile)}", file=sys.stderr)


if __name__ == "__main__":
    main()
