import cocotb
from cocotb.triggers import RisingEdge

from kyl_model.block import STATUS_OK

import codes
from bench import RESET_LOW_OUTPUTS, Bench

CONTROL_OUTPUTS = RESET_LOW_OUTPUTS + ["apb_pslverr", "irq"]
CODEWORDS = 8


async def expect_known(bench, cycles, when):
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
        for name in CONTROL_OUTPUTS:
            value = getattr(bench.dut, name).value
            if not value.is_resolvable:
                bench.error(f"{name} is {value} {when}")


@cocotb.test()
async def test_start_state(dut):
    """From the start state of the seed, the control outputs are known after reset and
    production codewords with errors decode on the hard cores."""
    bench = Bench(dut, seed=121, max_cycles=60_000)
    await bench.start()
    await expect_known(bench, 20, "after the first reset")
    profile = codes.get_profile("production")
    await bench.setup({0: profile})
    for job in range(CODEWORDS):
        bench.submit(job, bench.new_page(profile, rber=1e-3))
    await bench.finish()
    statuses = [job.completion["status"] for _, job in bench.completions]
    if len(statuses) != CODEWORDS or any(status != STATUS_OK for status in statuses):
        bench.error(f"completions after the first reset: {statuses}")
    bench.assert_clean()
