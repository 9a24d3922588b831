import cocotb

from kyl_model import block
from kyl_model.nand import Fault

import codes
from bench import Bench


def hold_all(request):
    return [Fault("hold")]


@cocotb.test()
async def test_slot_exhaustion(dut):
    """128 host jobs with their data held: exactly 64 sense requests, then the rest as slots free."""
    bench = Bench(dut, seed=201, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    bench.seq_model.fault_for = hold_all
    for job in range(128):
        bench.submit(job, bench.new_page(profile, rber=0.001))
    await bench.wait_for(lambda: len(bench.seq_model.requests) >= 64, 20_000, "64 sense requests")
    await bench.cycles(500)
    if len(bench.seq_model.requests) != 64:
        bench.error(f"{len(bench.seq_model.requests)} sense requests with 64 slots and none freed")
    slots = {r["slot"] for r in bench.seq_model.requests}
    if len(slots) != 64:
        bench.error(f"64 open requests use {len(slots)} distinct slots")
    await bench.read(block.REG_SLOT_STATUS, expect=0)
    bench.expect_cover("every slot open")

    bench.seq_model.fault_for = lambda request: []
    bench.seq_model.release()
    await bench.finish()


@cocotb.test()
async def test_background_quota(dut):
    """Background jobs stop at the slot quota while host reads keep their floor."""
    bench = Bench(dut, seed=202, max_cycles=300_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    quota = 8
    await bench.write(block.REG_SLOT_QUOTA, quota)

    background = list(range(100, 124))
    bench.seq_model.fault_for = lambda r: [Fault("hold")] if r["job"] in background else []
    for job in background:
        bench.submit(job, bench.new_page(profile), job_class=bench.rng.choice([1, 2, 3]))
    await bench.wait_for(lambda: len(bench.seq_model.requests) >= quota, 20_000,
                         "background requests up to the quota")
    await bench.cycles(400)
    granted = [r["job"] for r in bench.seq_model.requests]
    if len(granted) != quota:
        bench.error(f"{len(granted)} background sense requests with a quota of {quota}")
    if granted != background[:len(granted)]:
        bench.error(f"background slots went to jobs {granted}, not in order of request")
    await bench.read(block.REG_SLOT_STATUS, expect=(64 - quota) | (quota << 16))

    # host jobs still get slots while the background ones wait at the quota
    hosts = [bench.submit(job, bench.new_page(profile, rber=0.001)) for job in range(40)]
    await bench.wait_subs(hosts)
    await bench.read(block.REG_SLOT_STATUS, expect=(64 - quota) | (quota << 16))

    # a larger quota lets more background jobs in at once
    await bench.write(block.REG_SLOT_QUOTA, quota + 4)
    await bench.cycles(300)
    if len(bench.seq_model.requests) != 40 + quota + 4:
        bench.error(f"after raising the quota to {quota + 4}, "
                    f"{len(bench.seq_model.requests) - 40} background requests")
    bench.seq_model.fault_for = lambda request: []
    bench.seq_model.release()
    await bench.finish()


@cocotb.test()
async def test_sixteen_channel_interleave(dut):
    """Packets of 16 channels interleave beat by beat on the stream."""
    bench = Bench(dut, seed=203, max_cycles=200_000, latency=(0, 8), axis_pause=0.0)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})
    switches = [0, None]
    original = bench.seq_model.beat_accepted

    def accepted(cycle):
        packet = original(cycle)
        if switches[1] is not None and switches[1] is not packet:
            switches[0] += 1
        switches[1] = packet
        return packet
    bench.seq_model.beat_accepted = accepted

    for job in range(96):
        bench.submit(job, bench.new_page(profile, rber=0.002, die=job % 16))
    await bench.finish()
    beats = 96 * block.beats_of(profile.n)
    if switches[0] < beats // 2:
        bench.error(f"only {switches[0]} packet changes in {beats} beats: the stimulus did not "
                    f"interleave")
    bench.assert_clean()
