import cocotb
from cocotbext.axi.constants import AxiResp

from kyl_model import block
from kyl_model.block import (STATUS_ABORTED, STATUS_DMA_ERROR, STATUS_OK, STATUS_READ_ERROR,
                             STATUS_REJECTED, STATUS_UNCORRECTABLE)
from kyl_model.nand import Fault

from track_env import TrackEnv, exact_bench

GROUP = 30


@cocotb.test()
async def test_completions_that_are_not_samples(dut):
    """Window 1: completions of a tracked group at a re-read step, at the soft attempt, aborted,
    rejected, uncorrectable, with a read error or a DMA error, with track_en clear, and while
    TRACK_CTRL.ENABLE is clear, change nothing and count nothing; one proper sample then moves
    the shift."""
    bench = exact_bench(dut, seed=1601, max_cycles=200_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(retry={1: [3]}, window=1, step=1)
    profile = env.profile
    faults = {}
    bench.seq_model.fault_for = lambda r: faults.get(r["job"], [])
    sent = len(bench.level_updates)

    async def case(name, status, page=None, corr=(6, 2), before=None, **fields):
        sub = env.submit(GROUP, corr=corr, page=page, **fields)
        if before is not None:
            await before(sub)
        await env.settle(limit=60_000)
        job = next((j for _, j in bench.completions if j.sub is sub), None)
        if job is None or job.completion["status"] != status:
            seen = None if job is None else job.completion["status"]
            bench.error(f"{name}: status {seen}, the case needs {status}")
        counted = [s for s in env.samples(GROUP) if s.outcome != "ignored"]
        if counted:
            bench.error(f"{name}: the model counted {[s.outcome for s in counted]}")
        await env.check_groups([GROUP])
        await env.check_counters()
        if [u for u in bench.level_updates[sent:] if u[0] == GROUP]:
            bench.error(f"{name}: a level update of group {GROUP}")
        return sub

    await case("re-read step", STATUS_OK, page=bench.new_page(profile, rber={"default": 0.3,
                                                                            3: 0.0}),
               retry_list=1)
    await case("soft attempt", STATUS_OK, page=bench.new_page(profile), start_step=16)
    await case("rejected", STATUS_REJECTED, iter_budget=0)
    await case("uncorrectable", STATUS_UNCORRECTABLE, page=bench.new_page(profile, rber=0.3))

    async def fail_read(sub):
        faults[sub["job"]] = [Fault("fail", 1)]
    await case("read error", STATUS_READ_ERROR, page=bench.new_page(profile), before=fail_read)

    async def abort(sub):
        faults[sub["job"]] = [Fault("hold")]
        await bench.wait_for(lambda: bench.seq_model.held, 5_000, "the held first read")
        await bench.write(block.REG_ABORT, sub["job"])
        bench.seq_model.release()
    await case("aborted", STATUS_ABORTED, before=abort)

    async def write_error(sub):
        bench.error_response(sub["buf_addr"], sub["buf_addr"] + 0x1000, AxiResp.SLVERR)
    await case("DMA error", STATUS_DMA_ERROR, before=write_error)

    await case("track_en clear", STATUS_OK, track_en=0)

    # with ENABLE clear no sample is checked, so one sensed at another shift is not stale either
    await env.configure(enable=False, window=1)
    await case("ENABLE clear", STATUS_OK)
    await case("ENABLE clear, other shift", STATUS_OK, read_shift=5)
    await env.configure(enable=True)
    faults.clear()

    sub = env.submit(GROUP, corr=(6, 2))
    await env.settle()
    env.require_ok([sub])
    if env.track.shift_of(GROUP) != 1:
        bench.error(f"a sample after the cases left the shift at {env.track.shift_of(GROUP)}")
    await env.check_groups([GROUP])
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_soft_decode_of_first_read(dut):
    """A first read that the hard decoder fails and the one-sense soft decode of the same step
    corrects completes at step 0 with the soft decoder, so it is a sample with its own counts."""
    bench = exact_bench(dut, seed=1602, max_cycles=60_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=4)
    subs = []
    for corr in ((7, 5), (8, 6)):
        subs.append(env.submit(GROUP, page=env.page(*corr, by_soft=True)))
        await env.settle()
    env.require_ok(subs)
    for sub in subs:
        job = next(j for _, j in bench.completions if j.sub is sub)
        record = job.completion
        if record["decoder"] != block.DECODER_SOFT or record["final_step"] != 0:
            bench.error(f"job {sub['job']}: decoder {record['decoder']} at step "
                        f"{record['final_step']}, the case needs the soft decoder at step 0")
    values = await env.check_groups([GROUP])
    if values[GROUP] != (0, 15, 11, 2):
        bench.error(f"group {GROUP} reads {values[GROUP]} after the two soft-decoded samples, "
                    f"expected (0, 15, 11, 2)")
    await env.check_counters()
    bench.cover["soft decode of a first read counted as a sample"] += 1
    await bench.finish()
