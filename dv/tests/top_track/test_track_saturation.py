import os

import cocotb

from kyl_model import block, soft
from kyl_model.track import ACC_MAX, COUNT_MAX

import codes
from track_env import ONE_SENSE_MAP, SOFT_BUDGET, TrackEnv, crafted_read, exact_bench

WIDE = 2
WINDOW = 255
LONG = os.environ.get("KYL_LONG", "0") == "1"
HEAVY = 450
HEAVY_CANDIDATES = 24
LIGHT = (6, 2)


def heavy_page(env, profile, corr):
    """A page of the wide code whose first read the hard decoder fails and the one-sense soft
    decode of step 0 corrects, with exactly these corrections. Of several such reads the one
    that the soft decode corrects in the fewest iterations is stored, because every heavy sample
    holds a soft core for the whole decode."""
    if corr not in env.pages:
        key = env.bench.new_page(profile)
        page = env.bench.pages[key]
        reads = [crafted_read(profile, page.x, *corr, env.rng, by_soft=True)
                 for _ in range(HEAVY_CANDIDATES)]
        page.reads[(0, 0)] = min(reads, key=lambda y: soft.decode_fixed(
            profile, ONE_SENSE_MAP.map_one(y), SOFT_BUDGET).iterations)
        env.pages[corr] = key
    return env.pages[corr]


class Tally:
    """The values that the accumulation rules give for one group from its samples."""

    def __init__(self, group):
        self.group = group
        self.a = self.b = self.count = 0

    def add(self, corr, times):
        self.a = min(self.a + corr[0] * times, ACC_MAX)
        self.b = min(self.b + corr[1] * times, ACC_MAX)
        self.count = min(self.count + times, COUNT_MAX)


async def run_batches(env, tally, counts, total, batch=48, **fields):
    bench = env.bench
    while total:
        size = min(batch, total)
        subs = [env.submit(tally.group, **fields) for _ in range(size)]
        await env.settle(limit=400_000)
        env.require_ok(subs)
        ours = {id(sub) for sub in subs}
        hard_only = [j for _, j in bench.completions if id(j.sub) in ours
                     and j.completion["decoder"] != block.DECODER_SOFT]
        if fields.get("profile") == WIDE and hard_only:
            bench.error(f"{len(hard_only)} heavy jobs of group {tally.group} did not end with the "
                        f"soft decoder")
        tally.add(counts, size)
        total -= size


async def expect_window(env, tally, shift):
    values = (await env.check_groups([tally.group]))[tally.group]
    expected = (shift, tally.a, tally.b, tally.count)
    env.bench.log.info("group %d reads %s", tally.group, values)
    if values != expected:
        env.bench.error(f"group {tally.group} reads {values}, the rules give {expected}")
    if env.track.groups[tally.group].values() != expected[1:]:
        env.bench.error(f"the model holds {env.track.groups[tally.group].values()} for group "
                        f"{tally.group}, the rules give {expected[1:]}")


async def saturate(env, group, corr, move):
    """Heavy samples until the accumulator of corr has passed 65,535, light ones up to the
    window, then the deciding sample."""
    bench = env.bench
    profile = codes.get_profile("wide")
    page = heavy_page(env, profile, corr)
    heavy = corr[0] + corr[1]
    tally = Tally(group)
    below = (ACC_MAX - 1) // heavy

    # growing, then one sample short of saturation
    for size in [48] * ((below - 1) // 48) + [(below - 1) % 48, 1]:
        if size:
            await run_batches(env, tally, corr, size, page=page, profile=WIDE)
            await expect_window(env, tally, 0)

    # saturated and held there
    await run_batches(env, tally, corr, 1, page=page, profile=WIDE)
    await expect_window(env, tally, 0)
    await run_batches(env, tally, corr, 8, page=page, profile=WIDE)
    await expect_window(env, tally, 0)
    saturated = tally.a if corr[0] else tally.b
    if saturated != ACC_MAX:
        bench.error(f"group {group}: {tally.count} samples of {corr} leave {saturated}, not a "
                    f"saturated accumulator")

    light = LIGHT if corr[0] else LIGHT[::-1]
    await run_batches(env, tally, light, WINDOW - 1 - tally.count, corr=light)
    await expect_window(env, tally, 0)

    # the sample at the window decides
    await run_batches(env, tally, light, 1, corr=light)
    if env.track.shift_of(group) != move:
        bench.error(f"group {group}: the decision at the window left the model's shift at "
                    f"{env.track.shift_of(group)}, the rules give {move}")
    tally = Tally(group)
    await expect_window(env, tally, move)
    bench.cover["tracking accumulator saturated"] += 1


@cocotb.test()
async def test_accumulator_saturation(dut):
    """Window 255: heavy soft-decoded samples saturate a at 65,535, and the 255th sample moves
    the shift up. With KYL_LONG=1 a second group does the same with b and moves down."""
    bench = exact_bench(dut, seed=1511, max_cycles=400_000 if LONG else 200_000)
    await bench.start()
    env = TrackEnv(bench)
    await bench.setup({0: env.profile, 1: env.empty, WIDE: codes.get_profile("wide")})
    await env.configure(window=WINDOW, step=1)
    await saturate(env, 40, (HEAVY, 0), 1)
    if LONG:
        await saturate(env, 41, (0, HEAVY), -1)
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_window_lowered_below_count(dut):
    """A group at count 10 under window 16, then window 4: the next sample decides, once with a
    move and once without."""
    bench = exact_bench(dut, seed=1512, max_cycles=200_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=16, step=1)
    cases = [(42, (6, 2), 1), (43, (2, 6), -1), (44, (4, 4), 0)]
    tallies = {}
    for group, corr, _ in cases:
        tallies[group] = Tally(group)
        await run_batches(env, tallies[group], corr, 10, corr=corr)
        await expect_window(env, tallies[group], 0)

    # lowered well ahead of the next entry
    await bench.write(block.REG_TRACK_WINDOW, 4)
    await bench.cycles(8)

    for group, corr, move in cases:
        await run_batches(env, tallies[group], corr, 1, corr=corr)
        if env.track.shift_of(group) != move:
            bench.error(f"group {group}: a sample at count 11 over window 4 left the model's "
                        f"shift at {env.track.shift_of(group)}, the rules give {move}")
        await expect_window(env, Tally(group), move)
    samples = env.samples()
    if any(s.outcome != "added" for s in samples) or \
            [s.decided for s in samples if s.decided is not None] != [1, -1, 0]:
        bench.error("the model did not add every sample or decide once per group")
    await env.check_counters()
    bench.cover["tracking window lowered below a count"] += 1
    await bench.finish()
