"""Consistency checks of the reference model: vectorized decoders against direct transcriptions
of the algorithms document, encoder, CRC layout and store words."""

import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from kyl_model import channel, crc, encoder, hard, profile_gen, soft  # noqa: E402
from kyl_model.profile import Profile, decode_hard_word, girth, unpack_fields  # noqa: E402

PROFILES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                        "profiles")
SHIPPED = ["production", "z128", "z64", "heavy"]

results = []


def check(name, condition, detail=""):
    results.append((name, bool(condition)))
    print(f"{'pass' if condition else 'FAIL'} {name}{': ' + detail if detail else ''}")


def shipped(name):
    return Profile.load(os.path.join(PROFILES, f"{name}.json"))


def small_profiles(rng, count):
    out = [shipped("heavy")]
    while len(out) < count:
        profile = profile_gen.random_profile(rng, z=64)
        if profile.n <= 2600:
            out.append(profile)
    return out


def check_profiles():
    for name in SHIPPED:
        profile = shipped(name)
        try:
            profile.check()
            ok = True
        except ValueError as error:
            ok = False
            print(error)
        check(f"{name} within the limits and lists consistent", ok)
        check(f"{name} girth at least 6", girth(profile) >= 6)
        regenerated = profile_gen.build(name, profile.generated_by)
        regenerated.thresholds = profile.thresholds
        regenerated.bf_weight = profile.bf_weight
        regenerated.sweep_limit = profile.sweep_limit
        regenerated.ms_offset = profile.ms_offset
        check(f"{name} regenerates identically", regenerated.dumps() == profile.dumps())


def check_store_words():
    profile = shipped("heavy")
    words = dict(profile.table_words())
    hdr0 = unpack_fields(words[0], [7, 8, 13, 10, 11, 8, 8, 5, 2])
    check("header word 0 fields", hdr0[1:] == [profile.meta_bytes, profile.user_bytes,
                                               profile.hard_words, profile.soft_count,
                                               profile.kb, profile.nb, profile.mb, 0])
    back = [decode_hard_word(words[512 + i]) for i in range(profile.hard_words)]
    check("hard words decode back to the hard list",
          back == [(c, [tuple(p) for p in pairs], last) for c, pairs, last in profile.hard_list])
    soft_entries = []
    for i in range(-(-profile.soft_count // 4)):
        word = words[64 + i]
        for slot in range(4):
            value = (word >> (17 * slot)) & ((1 << 17) - 1)
            soft_entries.append((value & 0xFF, (value >> 8) & 0xFF, value >> 16))
    flags = profile.soft_last_flags()
    expected = [(c, s, int(f)) for (_, c, s), f in zip(profile.soft_list, flags)]
    check("soft words hold the soft list", soft_entries[:profile.soft_count] == expected and
          not any(any(entry) for entry in soft_entries[profile.soft_count:]))
    llr_map = soft.LlrMap([7, -7], [-15, -3, 0, 2, 15, 4, -1, 9])
    round_trip = soft.LlrMap.from_word(llr_map.word())
    check("LLR map word round trip", round_trip.one_sense == llr_map.one_sense and
          round_trip.three_sense == llr_map.three_sense)


def check_encoder(rng):
    for name in SHIPPED:
        profile = shipped(name)
        x, user, meta = encoder.random_codeword(profile, rng)
        ok, up, down, data = crc.check(profile, x, x)
        check(f"{name} codeword satisfies H and CRC", encoder.check(profile, x) and ok and
              data == user + meta and up == 0 and down == 0)
        h_product = profile.h_matrix() @ x
        check(f"{name} sparse H agrees with the syndrome", not h_product.any())
    profile = shipped("heavy")
    info = encoder.info_bits(profile, bytes(range(profile.user_bytes)),
                             bytes(profile.meta_bytes))
    gauss = encoder.GaussEncoder(profile).parity(info)
    dual = encoder.encode_info(profile, info)[profile.k:]
    check("elimination and dual-diagonal parity agree", (gauss == dual).all())
    x, user, meta = encoder.random_codeword(profile, rng)
    stored = zlib.crc32(user + meta).to_bytes(4, "little")
    packed = np.packbits(x[:8 * (len(user) + len(meta) + 4)], bitorder="little").tobytes()
    check("CRC bytes follow the data, low byte first", packed[-4:] == stored)
    y = x.copy()
    y[3] ^= 1
    flipped = crc.check(profile, y, x)
    check("corrupted data fails the CRC and counts one correction",
          not flipped[0] and flipped[1] + flipped[2] == 1)


def check_hard(rng):
    mismatches = 0
    for trial, profile in enumerate(small_profiles(rng, 12)):
        profile = profile.copy()
        profile.thresholds = sorted((int(t) for t in rng.integers(1, 6, 8)), reverse=True)
        profile.bf_weight = int(rng.integers(0, 4))
        profile.sweep_limit = int(rng.integers(1, 8))
        x, _, _ = encoder.random_codeword(profile, rng)
        y = channel.bsc(x, [0.0, 2e-3, 1e-2, 3e-2][trial % 4], rng)
        fast = hard.decode(profile, y)
        slow = hard.decode_reference(profile, y)
        same = (fast.success, fast.sweeps, fast.syndrome_weight, fast.steps) == \
            (slow.success, slow.sweeps, slow.syndrome_weight, slow.steps) and \
            (fast.x == slow.x).all()
        mismatches += not same
        if fast.success:
            check(f"hard success {trial} satisfies H", encoder.check(profile, fast.x))
        else:
            check(f"hard failure {trial} weight is exact",
                  fast.syndrome_weight == int(profile.syndrome(fast.x).sum()))
    check("hard decoder agrees with its transcription", mismatches == 0, f"{mismatches} differ")
    profile = shipped("z64")
    x, _, _ = encoder.random_codeword(profile, rng)
    result = hard.decode(profile, x)
    check("error-free word stops with 0 sweeps", result.success and result.sweeps == 0 and
          result.steps == 0)


def one_circulant_layers(rng, extra):
    """Small random profile with extra layers of one circulant, and a codeword of it.

    Each added layer covers an information column whose bits are then zero in every codeword.
    The first one goes between two layers that both hold its column when such a place exists.
    """
    while True:
        base_profile = profile_gen.random_profile(rng, z=64)
        if base_profile.n <= 2600 and base_profile.mb + extra <= 20:
            break
    soft_list = list(base_profile.soft_list)
    base = list(base_profile.base)
    columns = []
    for number in range(extra):
        starts = [i for i, entry in enumerate(soft_list)
                  if i == 0 or soft_list[i - 1][0] != entry[0]]
        members = [{c for r, c, _ in soft_list if r == soft_list[i][0]} for i in starts]
        places = []
        for index, cut in enumerate(starts[1:], 1):
            for column in range(base_profile.kb):
                if column in columns:
                    continue
                shared = column in members[index - 1] and column in members[index]
                places.append((shared, cut, column))
        if number == 0 and any(shared for shared, _, _ in places):
            places = [p for p in places if p[0]]
        _, cut, column = places[int(rng.integers(len(places)))]
        entry = (base_profile.mb + number, column, int(rng.integers(64)))
        columns.append(column)
        base.append(entry)
        soft_list.insert(cut, entry)
    profile = Profile(z=64, mb=base_profile.mb + extra, nb=base_profile.nb, kb=base_profile.kb,
                      user_bytes=base_profile.user_bytes, meta_bytes=base_profile.meta_bytes,
                      base=base, ms_offset=int(rng.integers(0, 8)), soft_list=soft_list,
                      name="one_circulant_layers")
    profile.check()
    info = rng.integers(0, 2, base_profile.k, dtype=np.uint8)
    for column in columns:
        info[column * 64:(column + 1) * 64] = 0
    return profile, encoder.encode_info(base_profile, info)


def same_decode(fast, slow):
    return (fast.success, fast.iterations, fast.syndrome_weight, fast.count_pass) == \
        (slow.success, slow.iterations, slow.syndrome_weight, slow.count_pass) and \
        (fast.x == slow.x).all() and (fast.posteriors == slow.posteriors).all()


def awgn_llr(rng, x, sigma, scale=1.5):
    received = 1.0 - 2.0 * x + sigma * rng.standard_normal(x.size)
    return soft.quantize_llr(2 * received / sigma ** 2, scale)


def check_soft(rng):
    mismatches = 0
    for trial, profile in enumerate(small_profiles(rng, 6)):
        profile = profile.copy()
        profile.ms_offset = int(rng.integers(0, 4))
        x, _, _ = encoder.random_codeword(profile, rng)
        llr = awgn_llr(rng, x, [0.45, 0.6, 0.8][trial % 3])
        budget = int(rng.integers(1, 6))
        mismatches += not same_decode(soft.decode_fixed(profile, llr, budget),
                                      soft.decode_reference(profile, llr, budget))
    check("soft decoder agrees with its transcription", mismatches == 0, f"{mismatches} differ")

    # layers of one circulant
    mismatches = 0
    wrong = 0
    for trial in range(6):
        profile, x = one_circulant_layers(rng, 1 + trial % 2)
        if not encoder.check(profile, x):
            wrong += 1
            continue
        llr = awgn_llr(rng, x, [0.45, 0.55, 0.7][trial % 3])
        budget = int(rng.integers(1, 6))
        fast = soft.decode_fixed(profile, llr, budget)
        slow = soft.decode_reference(profile, llr, budget)
        mismatches += not same_decode(fast, slow)
        if fast.success and profile.syndrome(fast.x).any():
            wrong += 1
    check("soft decoder agrees with its transcription on layers of one circulant",
          mismatches == 0 and wrong == 0, f"{mismatches} differ, {wrong} wrong codewords")
    check_message_cap()

    profile = shipped("heavy")
    x, _, _ = encoder.random_codeword(profile, rng)
    llr = np.where(x == 0, 9, -9)
    result = soft.decode_fixed(profile, llr, 5)
    check("soft decode of a clean word takes one iteration",
          result.success and result.iterations == 1 and (result.x == x).all())
    check_count_pass_success(rng)
    check_lost_convergence(rng)


def check_message_cap():
    # a layer of one circulant on column 0, then a layer on columns 0 and 1, every lane alike
    profile = Profile(z=64, mb=2, nb=2, kb=1, user_bytes=1, meta_bytes=0,
                      base=[(0, 0, 5), (1, 0, 0), (1, 1, 9)], ms_offset=0,
                      soft_list=[(0, 0, 5), (1, 0, 0), (1, 1, 9)], name="message_cap")
    cases = [
        # all +15: m2 = 31 gives P0 = 15 + 31, then R = 15 to column 0 and 31 to column 1
        ([15, 15], 1, [61, 46]),
        # column 1 at -3: one dirty iteration, then R_old = 31 is taken off column 0
        ([15, -3], 2, [43, 28]),
    ]
    ok = True
    for (first, second), iterations, expected in cases:
        llr = np.repeat([first, second], 64)
        want = np.repeat(expected, 64)
        for decoder in (soft.decode_fixed, soft.decode_reference):
            result = decoder(profile, llr, 5)
            ok &= result.success and result.iterations == iterations and \
                (result.posteriors == want).all()
    check("check messages capped at 31 and a lone circulant gets m2 = 31", ok)


def check_count_pass_success(rng):
    profile = shipped("heavy")
    found = None
    for _ in range(400):
        x, _, _ = encoder.random_codeword(profile, rng)
        magnitude = int(rng.integers(2, 9))
        y = channel.bsc(x, [1e-2, 2e-2, 3e-2][int(rng.integers(3))], rng)
        llr = np.where(y == 0, magnitude, -magnitude)
        trace = []
        soft.decode_fixed(profile, llr, 30, trace=trace)
        # a budget that ends on an iteration after which H x = 0 while signs still moved
        zero = [t for t, (clean, weight) in enumerate(trace) if weight == 0 and not clean]
        if zero:
            found = (llr, zero[0] + 1)
            break
    if found is None:
        check("count pass with H x = 0 succeeds with the budget", False, "no stimulus found")
        return
    llr, budget = found
    fast = soft.decode_fixed(profile, llr, budget)
    slow = soft.decode_reference(profile, llr, budget)
    check("count pass with H x = 0 succeeds with the budget",
          same_decode(fast, slow) and fast.success and fast.count_pass and
          fast.iterations == budget and fast.syndrome_weight == 0 and
          not profile.syndrome(fast.x).any(), f"budget {budget}")


def check_lost_convergence(rng):
    # Hard decisions at LLR 15 with 1.5 % bit errors are used because about one heavy word in
    # 130 then meets H x = 0 and loses it in the next iteration. AWGN words almost never do.
    profile = shipped("heavy")
    name = "kept word delivered where the next iteration loses H x = 0"
    found = None
    for _ in range(30):
        words = np.stack([encoder.random_codeword(profile, rng)[0] for _ in range(100)])
        llr = np.where(channel.bsc(words, 1.5e-2, rng) == 0, 15, -15)
        trace = []
        success, _, iterations, _ = soft.decode_fixed_batch(profile, llr, 30, trace=trace)
        after = np.array([trace[count - 1][1][row] for row, count in enumerate(iterations)])
        lost = np.flatnonzero(success & (iterations >= 2) & (after > 0))
        if lost.size:
            found = llr[lost[0]]
            break
    if found is None:
        check(name, False, "no stimulus found")
        return

    fast = soft.decode_fixed(profile, found, 30)
    slow = soft.decode_reference(profile, found, 30)
    kept = fast.iterations - 1
    next_word = (fast.posteriors < 0).astype(np.uint8)

    # a budget of t ends in a count pass on x_t, which shows that no earlier word had H x = 0
    first = soft.decode_reference(profile, found, max(kept, 1))
    check(name, same_decode(fast, slow) and fast.success and not fast.count_pass and
          kept >= 1 and not profile.syndrome(fast.x).any() and
          profile.syndrome(next_word).any() and first.count_pass and first.success and
          (first.x == fast.x).all(),
          f"x_{kept} after {fast.iterations} iterations, "
          f"{int((next_word != fast.x).sum())} signs turned in the next")


def check_channel():
    sigma = channel.sigma_for_rber(1e-3)
    nand = channel.NandChannel(sigma=sigma, seed=3)
    bits = np.random.default_rng(4).integers(0, 2, 400000, dtype=np.uint8)
    nand.program(bits)
    measured = float((nand.read() != bits).mean())
    check("cell channel meets the target error rate", 0.8e-3 < measured < 1.2e-3, f"{measured:.3e}")
    reads = nand.soft_reads()
    check("sense 0 of the soft reads is the default read", (reads[0] == nand.read()).all())

    sigma = channel.sigma_for_rber(1e-3, page=channel.TRACKING_PAGE)
    best = [channel.NandChannel(sigma=sigma, page=channel.TRACKING_PAGE, drift=drift).best_shift()
            for drift in range(-3, 4)]
    check("best level shift of a drifted group equals its drift", best == list(range(-3, 4)),
          f"{best}")
    drifted = channel.NandChannel(sigma=sigma, page=channel.TRACKING_PAGE, drift=-2, seed=5)
    drifted.program(bits)
    worst = 0.0
    for shift in (0, -1, -2, -3):
        read = drifted.read(0, 0, shift & 0xFF)
        measured = (((bits == 1) & (read == 0)).sum(), ((bits == 0) & (read == 1)).sum())
        expected = drifted.expected_corrections(bits.size, 0, shift)
        for seen, mean in zip(measured, expected):
            worst = max(worst, abs(seen - mean) / np.sqrt(mean))
    check("directed error counts of a drifted group match the Gaussian model", worst < 4.5,
          f"worst {worst:.1f} standard deviations")


def main():
    rng = np.random.default_rng(2024)
    check_profiles()
    check_store_words()
    check_encoder(rng)
    check_hard(rng)
    check_soft(rng)
    check_channel()
    failed = sum(1 for _, ok in results if not ok)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
