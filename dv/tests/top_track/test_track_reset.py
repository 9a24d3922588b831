import cocotb

from kyl_model import block
from kyl_model.block import STATUS_REJECTED
from kyl_model.track import NUM_GROUPS

from track_env import TrackEnv, exact_bench

FRESH = (0, 0, 0, 0)


async def first_sample_exact(env, group, corr, untouched):
    """Groups that no sample reached read zero, and the first sample of a group reads back as
    exactly its own counts."""
    bench = env.bench
    values = await env.check_groups(untouched + [group])
    for other in untouched + [group]:
        env.require(values[other] == FRESH, f"group {other} reads {values[other]} before any "
                                            f"sample")
    sub = env.submit(group, corr=corr)
    await env.settle()
    env.require_ok([sub])
    values = await env.check_groups([group])
    expected = (0, corr[0], corr[1], 1)
    env.require(values[group] == expected,
                f"group {group} after its first sample reads {values[group]}, expected {expected}")
    if values[group] == expected and not bench.errors:
        bench.cover["first sample after reset counted exactly"] += 1


@cocotb.test()
async def test_first_sample_after_reset(dut):
    """T2. From a random start state and again after a reset in which many groups held
    accumulated counts, every group reads zero and the first sample counts exactly."""
    bench = exact_bench(dut, seed=1201, max_cycles=150_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=8)
    await first_sample_exact(env, 17, (5, 3), [0, 16, 18, 128, 255])

    # fill the accumulators of many groups, short of their window
    groups = [17, 60, 61, 62, 100, 200, 254]
    corrections = [(5, 3), (3, 5), (4, 4), (6, 2), (2, 6)]
    subs = []
    for index in range(35):
        group = groups[index % len(groups)]
        subs.append(env.submit(group, corr=corrections[index % len(corrections)]))
    await env.settle()
    env.require_ok(subs)
    values = await env.check_groups(groups)
    env.require(all(v is not None and v[3] for v in values.values()),
                f"some group holds no samples before the reset: {values}")

    await bench.reset()
    await env.setup(window=8)
    await first_sample_exact(env, 60, (3, 5), [17, 61, 62, 100, 200, 254])
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_reset_with_shifts_in_traffic(dut):
    """T3. Reset while groups hold shifts of both signs, jobs run and level updates wait. All 256
    shifts of 0 leave once in order from group 0, a TRACK_SHIFT write and a submission land in
    the first cycle after release, and tracking resumes with samples at shift 0."""
    bench = exact_bench(dut, seed=1202, max_cycles=200_000, lvl_ready=0.3)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=3)

    for group, shift in ((0, 7), (9, -4), (33, 12), (128, -100), (255, 1), (77, 0)):
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.write(block.REG_TRACK_SHIFT, shift)
    subs = [env.submit(group, corr=corr)
            for group, corr in ((40, (6, 2)), (41, (2, 6)), (42, (6, 2)))]
    await env.settle()
    env.require_ok(subs)
    moved = [g for g in (40, 41, 42) if env.track.shift_of(g) != 0]
    env.require(len(moved) == 3, f"only groups {moved} moved before the reset")

    # traffic and level updates in flight at the reset, the port held from here
    bench.lvl_hold = True
    for index in range(24):
        env.submit(40 + index % 3, corr=(6, 2) if index % 2 else (2, 6))
    for group in range(100, 140):
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.write(block.REG_TRACK_SHIFT, group - 120)
    await bench.wait_for(lambda: len(bench.completions) >= 12, 20_000, "traffic to flow")

    # the reset falls while a sample that would move group 50 is in the engine's pipeline
    env.submit(50, corr=(6, 2), read_shift=0)
    await bench.wait_for(lambda: any(s.group == 50 for s in env.track.pipeline), 20_000,
                         "the sample of group 50 in the pipeline")
    pending = len(env.track.dirty_groups())
    env.require(pending > 0, "no level update was waiting at the reset")
    env.require(bool(bench.model.jobs), "no job was live at the reset")

    page = env.page(6, 2)
    await bench.reset(cycles=1, first_submission=dict(job=77, page=page, track_group=3,
                                                      track_en=1),
                      first_apb=(block.REG_TRACK_SHIFT, 5))
    bench.lvl_hold = False
    first = bench.sub_driving[0]
    await bench.wait_subs([first], 2000)
    if bench.completions[-1][1].completion["status"] != STATUS_REJECTED:
        bench.error("the submission in the first cycle after reset was not rejected")
    await bench.levels_settled()

    # group 0 goes again with the shift of the write unless its first offer was chosen after it
    after = [update for update in bench.level_updates if update[2] > bench.reset_cycle]
    if len(after) < NUM_GROUPS:
        bench.assert_clean()
        raise AssertionError(f"{len(after)} level updates after the reset")
    groups = [group for group, _, _ in after[:NUM_GROUPS]]
    if groups != list(range(NUM_GROUPS)):
        bench.error(f"the first updates after reset are groups {groups[:12]}..., expected 0 to "
                    f"255 in order")
    nonzero = [(group, shift) for group, shift, _ in after[1:NUM_GROUPS] if shift]
    if nonzero:
        bench.error(f"updates after reset with a nonzero shift: {nonzero[:8]}")
    group_zero = [shift for group, shift, _ in after if group == 0]
    if group_zero not in ([0, 5], [5]):
        bench.error(f"group 0 was sent with shifts {group_zero} after the reset, expected 0 then "
                    f"5, or 5 alone")
    if groups == list(range(NUM_GROUPS)) and not nonzero:
        bench.cover["all 256 shifts sent after a reset in traffic"] += 1

    values = await env.check_groups([50])
    env.require(values[50] == FRESH, f"group 50 reads {values[50]} after a reset that cut its "
                                     f"sample")

    # tracking resumes, at shift 0 in every group that moved before the reset
    await env.setup(window=1, step=3)
    subs = [env.submit(group, corr=(6, 2)) for group in (9, 33, 40, 41, 128)]
    await env.settle()
    env.require_ok(subs)
    for group in (9, 33, 40, 41, 128):
        env.require(env.track.shift_of(group) == 3,
                    f"group {group} at {env.track.shift_of(group)} after a sample at shift 0")
    await env.check_groups([0, 3, 9, 33, 40, 41, 128])
    await env.check_counters()
    await bench.finish()
