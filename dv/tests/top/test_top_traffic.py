import os
import random

import cocotb

from kyl_model import block
from kyl_model.channel import NandChannel, TransferModel, sigma_for_rber
from kyl_model.nand import Fault

import codes
import core_watch
from bench import Bench

LONG = os.environ.get("KYL_LONG", "0") == "1"
TARGET_BYTES_PER_CYCLE = 36


@cocotb.test()
async def test_throughput(dut):
    """Production codewords at a raw bit error rate of 1e-3 through the whole block, read as
    transfers of sensed pages over 16 channels; user bytes per cycle against the target."""
    count = 200
    transfer = TransferModel()
    bench = Bench(dut, seed=801, max_cycles=400_000, cpl_ready=1.0, sub_gap=0.0, sreq_ready=1.0,
                  axis_pause=0.0, axi_pause=0.0, channels=transfer.channels,
                  beat_interval=transfer.beat_interval,
                  latency=lambda r: transfer.command_cycles +
                  (0 if r["transfer_only"] else transfer.sense_cycles))
    await bench.start()
    profile = codes.get_profile("production")
    await bench.setup({0: profile})
    sigma = sigma_for_rber(1e-3)

    pages = [bench.new_page(profile, die=index % 64, cells=NandChannel(sigma=sigma, seed=index))
             for index in range(count)]
    # Each page's deadline comes from a stream of its own, so the stimulus does not follow the
    # order of completions and the figure compares from one RTL to the next.
    deadlines = random.Random(801).sample(range(1000, 100000), count)
    queue = list(enumerate(pages))

    def next_job(job=None, record=None):
        if queue:
            index, page = queue.pop(0)
            bench.submit(index % 128 if job is None else job.id, page, deadline=deadlines[index])
    for _ in range(min(count, 128)):
        next_job()
    bench.on_completion.append(next_job)
    start = bench.cycle
    await bench.drain(limit=400_000)

    bench.report_throughput(profile, count, start, "throughput.txt", TARGET_BYTES_PER_CYCLE)
    await bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """A random mix of classes, codes, error rates, ladders and packet faults under backpressure
    on every port."""
    jobs_total = 1200 if LONG else 300
    # the soft work of 300 jobs keeps both soft cores busy for 245,000 cycles, up to 330,000, +50 %
    bench = Bench(dut, seed=802, max_cycles=2_000_000 if LONG else 500_000, cpl_ready=0.6,
                  sub_gap=0.5, sreq_ready=0.6, axis_pause=0.3, axi_pause=0.3, latency=(0, 300))
    await bench.start()
    watches = core_watch.watch_elections(bench)
    profiles = {0: codes.get_profile("tiny"), 1: codes.get_profile("mid"),
                2: codes.get_profile("tiny_b")}
    await bench.setup(profiles, retry={0: [], 1: [5, 6], 2: [1, 2, 3, 4], 3: [250]})
    await bench.write(block.REG_SLOT_QUOTA, bench.rng.randrange(3, 65))

    faults = [[]] * 30 + [[Fault("short", 1)], [Fault("long", 2)], [Fault("fail", 0)],
                          [Fault("stale")], [Fault("dup")], [Fault("stale", field="seq")]]
    bench.seq_model.fault_for = lambda r: bench.rng.choice(faults)
    state = dict(submitted=0)

    def submit_one(job_id):
        index = bench.rng.randrange(3)
        profile = profiles[index]
        rates = bench.rng.choice([{"default": 0.0}, {"default": 0.002}, {0: 0.08, "default": 0.001},
                                  {"default": 0.08}])
        page = bench.new_page(profile, rber=rates,
                              payload_crc=0x1234 if bench.rng.random() < 0.03 else None)
        bench.submit(job_id, page, profile=index, job_class=bench.rng.randrange(4),
                     retry_list=bench.rng.randrange(4), start_step=bench.rng.choice([0] * 8 + [1, 16]),
                     iter_budget=bench.rng.randrange(1, 31), deadline=bench.rng.randrange(1 << 32))
        state["submitted"] += 1

    def refill(job, record):
        if state["submitted"] < jobs_total:
            submit_one(job.id)
    bench.on_completion.append(refill)
    for job in range(96):
        submit_one(job)
    await bench.wait_for(lambda: state["submitted"] >= jobs_total, 2_000_000, "every submission")
    # the last 96 jobs hold 150,000 cycles of soft work, up to 200,000, +50 %
    await bench.drain(limit=300_000)
    core_watch.report_all(watches)
    await bench.finish()
    bench.expect_cover("status ok", "status uncorrectable", "status rejected", "status read error")
    bench.assert_clean()
