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


def check_soft(rng):
    mismatches = 0
    for trial, profile in enumerate(small_profiles(rng, 6)):
        profile = profile.copy()
        profile.ms_offset = int(rng.integers(0, 4))
        x, _, _ = encoder.random_codeword(profile, rng)
        sigma = [0.45, 0.6, 0.8][trial % 3]
        received = 1.0 - 2.0 * x + sigma * rng.standard_normal(x.size)
        llr = soft.quantize_llr(2 * received / sigma ** 2, 1.5)
        budget = int(rng.integers(1, 6))
        fast = soft.decode_fixed(profile, llr, budget)
        slow = soft.decode_reference(profile, llr, budget)
        same = (fast.success, fast.iterations, fast.syndrome_weight) == \
            (slow.success, slow.iterations, slow.syndrome_weight) and (fast.x == slow.x).all()
        mismatches += not same
    check("soft decoder agrees with its transcription", mismatches == 0, f"{mismatches} differ")
    profile = shipped("heavy")
    x, _, _ = encoder.random_codeword(profile, rng)
    llr = np.where(x == 0, 9, -9)
    result = soft.decode_fixed(profile, llr, 5)
    check("soft decode of a clean word takes one iteration",
          result.success and result.iterations == 1 and (result.x == x).all())


def check_channel():
    sigma = channel.sigma_for_rber(1e-3)
    nand = channel.NandChannel(sigma=sigma, seed=3)
    bits = np.random.default_rng(4).integers(0, 2, 400000, dtype=np.uint8)
    nand.program(bits)
    measured = float((nand.read() != bits).mean())
    check("cell channel meets the target error rate", 0.8e-3 < measured < 1.2e-3, f"{measured:.3e}")
    reads = nand.soft_reads()
    check("sense 0 of the soft reads is the default read", (reads[0] == nand.read()).all())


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
