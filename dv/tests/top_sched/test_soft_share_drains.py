import cocotb
from cocotb.triggers import RisingEdge

from kyl_model import block

from pool_env import SOFT_CORE_BASE, child, read_lanes
from sched_env import sched_word0
from share import WINDOW, ShareScene, share_bench, soft_masks

SHARE = 192
ALL_CORES = 0xFF
# iterations of both soft cores between two changes of CORE_ENABLE
SETTLE_ITERATIONS = 120
# a drain that is cancelled is let run this long first, so that its yields and cancels go out
CANCEL_AFTER = 400


def draining(probes, core):
    value = read_lanes(probes.core_handles[1], 1)
    return bool(value and value[0] >> (SOFT_CORE_BASE + core) & 1)


async def count_core_returns(dut, counts):
    """Jobs that the soft cores hand back to the job table, one a core and cycle at most."""
    valid = child(dut, "soft_return_valid")
    ready = child(dut, "soft_return_ready")
    while True:
        await RisingEdge(dut.clk)
        if valid.value.is_resolvable and ready.value.is_resolvable:
            counts["core"] += bin(int(valid.value) & int(ready.value)).count("1")


@cocotb.test()
async def test_soft_share_drains(dut):
    """Soft cores drained to offline and brought back, and drains cancelled part way, under the
    traffic of the share tests at a share of 192. No job is placed on a disabled or draining soft
    core, no host placement is held against a core that could not take it, every judged
    preemption point goes as the model chooses, and every job completes as the model decides."""
    bench, code, form = await share_bench(dut, seed=656, long=False, phases=2)
    probes = bench.probes
    scene = ShareScene(bench, code, form, quick_hosts=False)
    await bench.set_sched(word0=sched_word0(soft_share=SHARE, credit_window=WINDOW),
                          masks=soft_masks(None))
    scene.start()

    async def iterations(count, what):
        base = scene.counted(0)
        await bench.wait_for(lambda: scene.counted(0) >= base + count,
                             count * probes.iteration_limit, what)

    await iterations(SETTLE_ITERATIONS, "the share traffic to settle")
    returns = len(probes.returns)
    core_returns = {"core": 0}
    counter = cocotb.start_soon(count_core_returns(dut, core_returns))
    for core, cancel in ((0, False), (1, True), (1, False), (0, True)):
        mask = ALL_CORES & ~(1 << (SOFT_CORE_BASE + core))
        await bench.write(block.REG_CORE_ENABLE, mask)
        start = bench.cycle
        await bench.wait_for(lambda: draining(probes, core), 100,
                             f"soft core {core} to drain")
        if cancel:
            await bench.cycles(CANCEL_AFTER)
            if not draining(probes, core):
                bench.error(f"soft core {core} went offline within {CANCEL_AFTER} cycles, so its "
                            f"drain was not cancelled")
        else:
            await bench.wait_for(lambda: not draining(probes, core), 20 * probes.iteration_limit,
                                 f"soft core {core} to go offline")
            await iterations(SETTLE_ITERATIONS // 2, f"iterations with soft core {core} offline")
        await bench.write(block.REG_CORE_ENABLE, ALL_CORES)
        bench.log.info("soft core %d %s from cycle %d to %d", core,
                       "drained, drain cancelled" if cancel else "drained to offline", start,
                       bench.cycle)
        await iterations(SETTLE_ITERATIONS, f"the share traffic after the drain of soft core "
                                            f"{core}")

    counter.cancel()
    placements = dict(probes.placements)
    handed_back = len(probes.returns) - returns + core_returns["core"]
    bench.log.info("host placements judged %s, preemption points %s, %d jobs handed back while "
                   "the cores changed (%d by the LLR generator, %d by the soft cores)", placements,
                   probes.choice_summary(), handed_back, len(probes.returns) - returns,
                   core_returns["core"])
    if not placements.get("other core closed"):
        bench.error("no host placement was made while the other soft core was disabled or "
                    "draining")
    if not placements.get("judged"):
        bench.error("no host placement was judged against an idle soft core")
    if not handed_back:
        bench.error("no job went back to the table during the drains")
    if not probes.choices.get("alternating"):
        bench.error("no preemption point of a protected core with both kinds of work was judged")
    await scene.finish()
