"""Block model with cross-page parity, its tables loaded, and jobs run through their reads."""

import os
from dataclasses import dataclass

import numpy as np

from kyl_model import block, crc, hard, parity, profile_gen, soft
from kyl_model.profile import Profile

PROFILES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                        "profiles")
SMALL_DECODER = dict(ms_offset=1, bf_weight=1, sweep_limit=8, thresholds=[3, 3, 2, 2, 2, 2, 2, 2])
_profiles = {}


def shipped(name):
    if name not in _profiles:
        _profiles[name] = Profile.load(os.path.join(PROFILES, f"{name}.json"))
    return _profiles[name]


def small(name="tiny"):
    """Small codes of the model tests; tiny and tiny_other share N, short has fewer words."""
    specs = {
        "tiny": dict(z=64, mb=4, nb=12, kb=8, user_bytes=40, meta_bytes=20, seed=11),
        "tiny_other": dict(z=64, mb=4, nb=12, kb=8, user_bytes=44, meta_bytes=16, seed=12),
        "long": dict(z=128, mb=6, nb=24, kb=18, user_bytes=256, meta_bytes=28, seed=13),
    }
    if name not in _profiles:
        spec = dict(specs[name])
        _profiles[name] = profile_gen.make_profile(
            name, weights=[3] * spec["kb"], command="dv/model/tests/parity_env.py", **spec,
            **SMALL_DECODER)
    return _profiles[name]


@dataclass
class CheckResult:
    crc_ok: bool
    corr_0to1: int
    corr_1to0: int
    data: bytes


class Codec:
    def decode(self, profile, y):
        return hard.decode(profile, y)

    def soft_decode(self, profile, llr, budget):
        return soft.decode_fixed(profile, llr, budget)

    def check(self, profile, x, read0, even=False):
        return CheckResult(*crc.check(profile, x, read0, even))


ONE_SENSE = [7, -7]
THREE_SENSE = [7, 0, 2, -2, 2, -2, 0, -7]


def write_table(model, table_id, words, commit=True):
    bank = 1 - model.tables[table_id].current
    for position, word in words:
        assert model.reg_write(block.REG_TBL_ADDR, (table_id << 16) | (bank << 12) | position) \
            is None
        assert model.reg_write(block.REG_TBL_DATA0, word & 0xFFFFFFFF) is None
        assert model.reg_write(block.REG_TBL_DATA1, (word >> 32) & 0xFFFFFFFF) is None
        reason = model.reg_write(block.REG_TBL_DATA2, word >> 64)
        assert reason is None, reason
    if commit:
        assert model.reg_write(block.REG_COMMIT, table_id) is None


def load_maps(model, weights=(15, 8, 5, 3), one=ONE_SENSE, three=THREE_SENSE):
    """Every LLR map the same, with the given parity weights."""
    words = [(m, parity.map_word(one, three, weights)) for m in range(8)]
    write_table(model, block.TABLE_LLR, words)


def new_model(profiles, weights=(15, 8, 5, 3), soft_cores=2):
    model = block.BlockModel(Codec(), soft_cores=soft_cores, parity=True)
    for index, profile in profiles.items():
        write_table(model, index, profile.table_words())
    first, second = block.retry_words([])
    write_table(model, block.TABLE_RETRY, [(0, first), (1, second)])
    load_maps(model, weights)
    return model


def submission(job, role=0, acc=0, read_lost=0, even=0, profile=0, start_step=0, budget=20,
               job_class=1, **extra):
    sub = dict(job=job, job_class=job_class, tag=0x100 + job, profile=profile, llr_map=0,
               retry_list=0, deadline=0, buf_addr=0x1000 * (job + 1), die=job % 16, page=job,
               track_group=0, track_en=0, read_shift=0, start_step=start_step,
               iter_budget=budget, par_role=role, par_acc=acc, read_lost=read_lost,
               par_even=even)
    sub.update(extra)
    return sub


def run_reads(model, job, reads, limit=20):
    """Serve every read of a job's ladder: reads[0] for steps 0 to 15, the three sensings for the
    soft attempt; a combine whose read is lost takes its read event instead."""
    if model.is_combine(job) and job.read_lost:
        model.lost_read(job, cycle=0)
        return
    slot = 0
    while not job.done and limit:
        limit -= 1
        expected = model.expected_request(job)
        senses = sorted(expected["sense_idx"]) if job.step == block.STEP_SOFT else [0]
        for sense in senses:
            request = dict(expected, sense_idx=sense, slot=slot, seq=0)
            model.request_issued(job, request, cycle=0)
        for sense in senses:
            request = dict(expected, sense_idx=sense, slot=slot, seq=0)
            model.packet_done(job, request, reads[sense], cycle=0)
    assert job.done


def complete(model, job):
    """The record of a finished job enters the completion queue, and its expected fields."""
    assert job.done
    fields = {name: value.exact for name, value in job.expected.items()}
    model.entered_queue(job)
    return fields


def run_job(model, sub, reads):
    outcome, job = model.submit(sub)
    if outcome == "admitted":
        run_reads(model, job, reads)
    return outcome, job, complete(model, job)


def clean_reads(x):
    x = np.asarray(x, dtype=np.uint8)
    return [x.copy(), x.copy(), x.copy()]
