import cocotb

from kyl_model import block

from drain_env import CTX_UNLOADING, find_context, set_enable, soft_page, wait_context
from test_drain_states import HOST, drain_soft0, scene_bench


@cocotb.test()
async def test_drain_unloading(dut):
    """A soft core drained while a context unloads the decisions of a finished decode, with the
    write channels stalled so that the unload lasts; the job completes once and the core goes
    offline."""
    bench = await scene_bench(dut, 619)
    bench.set_axi_pause(0.95)
    sub = bench.submit(3, soft_page(bench), job_class=HOST)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_UNLOADING), 40_000,
                       "a context of soft core 0 to unload")
    await drain_soft0(bench, "unloading", lambda b: find_context(b, 0, state=CTX_UNLOADING))
    await bench.wait_subs([sub])
    bench.set_axi_pause(0.2)
    await set_enable(bench, 0xFF)
    await bench.read(block.REG_CORE_STATUS)
    await bench.finish()
