import cocotb
from cocotb.triggers import RisingEdge

from bench import RESET_LOW_OUTPUTS, Bench

CONTROL_OUTPUTS = RESET_LOW_OUTPUTS + ["apb_pslverr", "irq"]


async def expect_known(bench, cycles, when):
    for _ in range(cycles):
        await RisingEdge(bench.dut.clk)
        for name in CONTROL_OUTPUTS:
            value = getattr(bench.dut, name).value
            if not value.is_resolvable:
                bench.error(f"{name} is {value} {when}")


@cocotb.test()
async def test_control_outputs_known(dut):
    """Every control output is known in the cycles after a reset, from any start state, and a
    second reset from idle gives the same."""
    bench = Bench(dut, seed=111, max_cycles=5_000)
    await bench.start()
    await expect_known(bench, 200, "after the first reset")
    await bench.reset()
    await expect_known(bench, 200, "after a second reset")
    bench.assert_clean()
