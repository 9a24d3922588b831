from dataclasses import dataclass
from pathlib import Path

import numpy as np

from kyl_model import channel, crc, encoder, hard, soft
from kyl_model.profile import Profile

PROFILE_DIR = Path(__file__).resolve().parents[1] / "cases" / "profiles"


@dataclass
class CheckResult:
    crc_ok: bool
    corr_0to1: int
    corr_1to0: int
    data: bytes


def encode(profile, user, meta, crc=None):
    """Codeword of the data; a crc given here replaces the true one, so the word decodes with a
    zero syndrome and fails the post-decode check."""
    if crc is None:
        return encoder.encode(profile, user, meta)
    info = encoder.info_bits(profile, user, meta)
    start = 8 * (profile.user_bytes + profile.meta_bytes)
    info[start:start + 32] = np.unpackbits(
        np.frombuffer(crc.to_bytes(4, "little"), dtype=np.uint8), bitorder="little")
    return encoder.encode_info(profile, info)


def flip_at_rate(bits, rber, rng):
    return channel.bsc(bits, rber, rng)


class Codec:
    """The decoder and check models that the block model runs on the data of each read."""

    def decode(self, profile, y):
        return hard.decode(profile, y)

    def soft_decode(self, profile, llr, budget):
        return soft.decode_fixed(profile, llr, budget)

    def check(self, profile, x, read0, even=False):
        return CheckResult(*crc.check(profile, x, read0, even))


def load_profile(name):
    return Profile.load(PROFILE_DIR / f"{name}.json")


# small codes for the functional tests, built from fixed seeds; the tiny pair shares N
SMALL_PROFILES = {
    "tiny": dict(z=64, mb=4, nb=12, kb=8, user_bytes=40, meta_bytes=20, weight=3, seed=11),
    "tiny_b": dict(z=64, mb=4, nb=12, kb=8, user_bytes=44, meta_bytes=16, weight=3, seed=12),
    "tiny_c": dict(z=64, mb=4, nb=12, kb=8, user_bytes=40, meta_bytes=20, weight=3, seed=14),
    "mid": dict(z=128, mb=6, nb=24, kb=18, user_bytes=256, meta_bytes=28, weight=3, seed=13),
    "wide": dict(z=256, mb=20, nb=40, kb=20, user_bytes=600, meta_bytes=16, weight=3, seed=5),
}
SMALL_DECODER = dict(ms_offset=1, bf_weight=1, sweep_limit=8, thresholds=[3, 3, 2, 2, 2, 2, 2, 2])
_profiles = {}


def get_profile(name):
    """A shipped profile from the cases folder, or one of the small test codes."""
    if name not in _profiles:
        if name in SMALL_PROFILES:
            from kyl_model import profile_gen
            spec = dict(SMALL_PROFILES[name])
            weight, seed = spec.pop("weight"), spec.pop("seed")
            _profiles[name] = profile_gen.make_profile(
                name, weights=[weight] * spec["kb"], seed=seed, command="dv/tests/top/codes.py",
                **spec, **SMALL_DECODER)
        else:
            path = PROFILE_DIR / f"{name}.json"
            if not path.exists():
                raise FileNotFoundError(f"profile {name} is not in {PROFILE_DIR}")
            _profiles[name] = Profile.load(path)
    return _profiles[name]
