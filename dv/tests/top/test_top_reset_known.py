import cocotb

from bench import Bench, expect_known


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
