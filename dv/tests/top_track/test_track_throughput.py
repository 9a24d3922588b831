import cocotb

from kyl_model import block
from kyl_model.channel import TransferModel

import codes
from drift_groups import TRACK_ENABLE, DriftedGroups, TrackedReads, delivered_shift
from bench import Bench

TARGET_BYTES_PER_CYCLE = 36

# group: drift in level steps
GROUPS = {5: -3, 36: -2, 67: -1, 98: 0, 129: 1, 160: 2, 191: 3, 222: 0}


@cocotb.test()
async def test_throughput_with_tracking(dut):
    """The throughput test with tracking on: 200 production codewords at a raw bit error rate of
    1e-3 in eight drifted groups whose saved shifts firmware restored before the traffic, a window
    of 4 and the reset fraction, so that the engine decides and moves shifts under load."""
    count = 200
    transfer = TransferModel()
    bench = Bench(dut, seed=811, max_cycles=400_000, cpl_ready=1.0, sub_gap=0.0,
                       sreq_ready=1.0, axis_pause=0.0, axi_pause=0.0, channels=transfer.channels,
                       beat_interval=transfer.beat_interval, lvl_ready=0.5,
                       latency=lambda r: transfer.command_cycles +
                       (0 if r["transfer_only"] else transfer.sense_cycles))
    await bench.start()
    profile = codes.get_profile("production")
    await bench.setup({0: profile})
    groups = DriftedGroups(GROUPS, seed=811)
    bench.log.info("channel: %s", groups.describe(profile.n))

    await bench.write(block.REG_TRACK_WINDOW, 4)
    await bench.write(block.REG_TRACK_CTRL, TRACK_ENABLE)
    await bench.levels_settled()
    for group, best in groups.best.items():
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.write(block.REG_TRACK_SHIFT, best & 0xFF)
    await bench.wait_for(lambda: all(delivered_shift(bench, g) == groups.best[g] for g in GROUPS),
                         5_000, "the restored shifts on the level-update port")
    reads = TrackedReads(bench, groups)

    order = sorted(GROUPS)
    pages = []
    for index in range(count):
        group = order[index % len(order)]
        pages.append((group, bench.new_page(profile, die=index % 64, cells=groups.cells(group))))
    queue = list(enumerate(pages))

    def next_job(job=None, record=None):
        if queue:
            index, (group, page) = queue.pop(0)
            bench.submit(index % 128 if job is None else job.id, page, track_group=group,
                         track_en=1, read_shift=delivered_shift(bench, group) & 0xFF)
    for _ in range(min(count, 128)):
        next_job()
    bench.on_completion.append(next_job)
    start = bench.cycle
    changes = len(bench.level_updates)
    await bench.drain(limit=400_000)

    samples = sum(1 for group in GROUPS for read in reads.reads[group] if read["first"])
    updates = len(bench.level_updates) - changes
    bench.report_throughput(profile, count, start, "throughput_tracking.txt",
                            TARGET_BYTES_PER_CYCLE, condition=" with tracking on",
                            details=f"{samples} at step 0, {updates} level updates, ")
    for line in reads.check_corrections(profile.n):
        bench.log.info(line)
    await bench.finish()
