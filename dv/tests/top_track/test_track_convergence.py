import os

import cocotb

from kyl_model import block

import codes
from drift_groups import TRACK_ENABLE, DriftedGroups, TrackedReads, delivered_shift
from bench import Bench

LONG = os.environ.get("KYL_LONG", "0") == "1"

# group: drift in level steps
SHORT_GROUPS = {3: -3, 77: -1, 140: 2, 255: 3}
LONG_GROUPS = {3: -3, 40: -2, 77: -1, 128: 0, 140: 1, 200: 2, 255: 3}

IN_FLIGHT = 3


async def convergence(dut, drifts, window, fraction, settle_windows, seed, max_cycles):
    bench = Bench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sub_gap=0.2,
                       sreq_ready=0.8, axis_pause=0.05, axi_pause=0.1, latency=(0, 60),
                       lvl_ready=0.5)
    await bench.start()
    profile = codes.get_profile("production")
    await bench.setup({0: profile})
    groups = DriftedGroups(drifts, seed=seed)
    bench.log.info("channel: %s", groups.describe(profile.n))

    await bench.write(block.REG_TRACK_WINDOW, window)
    await bench.write(block.REG_TRACK_FRACTION, fraction)
    await bench.write(block.REG_TRACK_CTRL, TRACK_ENABLE)
    await bench.levels_settled()

    reads = TrackedReads(bench, groups)
    free = list(range(block.NUM_JOBS))
    owner = {}
    budget = {group: (abs(groups.best[group]) + settle_windows + 4) * (window + IN_FLIGHT) * 2
              for group in drifts}
    submitted = dict.fromkeys(drifts, 0)
    finished = set()

    def submit(group):
        job = free.pop(bench.rng.randrange(len(free)))
        owner[job] = group
        submitted[group] += 1
        page = bench.new_page(profile, die=group, cells=groups.cells(group))
        bench.submit(job, page, track_group=group, track_en=1,
                     read_shift=delivered_shift(bench, group) & 0xFF)

    def completed(job, record):
        group = owner.pop(job.id, None)
        if group is None:
            return
        free.append(job.id)
        if group in finished:
            return
        if group in reads.failed:
            finished.add(group)
            return
        if group in reads.reached and reads.settled(group) >= settle_windows * window:
            finished.add(group)
            return
        if submitted[group] >= budget[group]:
            finished.add(group)
            bench.error(f"group {group} (drift {drifts[group]:+d}): {submitted[group]} reads and "
                        f"{'a settled run' if group in reads.reached else 'its best shift'} "
                        f"{groups.best[group]:+d} not reached; shifts delivered "
                        f"{[shift for _, shift in reads.history[group]]}")
            return
        submit(group)

    bench.on_completion.append(completed)
    for group in drifts:
        for _ in range(IN_FLIGHT):
            submit(group)
    await bench.wait_for(lambda: len(finished) == len(drifts), max_cycles, "every group to settle")
    await bench.drain(limit=100_000)

    for line in reads.check_corrections(profile.n):
        bench.log.info(line)
    for group in sorted(drifts):
        values = await bench.read_track_window(group)
        if values is not None and abs(values[0] - groups.best[group]) > 1:
            bench.error(f"group {group}: TRACK_SHIFT reads {values[0]:+d} at the end, its best "
                        f"shift is {groups.best[group]:+d}")
    await bench.finish()


@cocotb.test()
async def test_track_convergence(dut):
    """Production codewords on groups drifted by up to three level steps: each group's shift
    reaches the channel's best shift and stays within one step of it, and the corrections of a
    first read fall to the channel's figure at that shift."""
    if LONG:
        await convergence(dut, LONG_GROUPS, window=8, fraction=2, settle_windows=6, seed=901,
                          max_cycles=2_000_000)
    else:
        await convergence(dut, SHORT_GROUPS, window=4, fraction=3, settle_windows=3, seed=901,
                          max_cycles=400_000)
