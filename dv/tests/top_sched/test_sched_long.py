import cocotb

from test_sched_acceptance import swaps_and_drains


@cocotb.test()
async def test_acceptance_swaps_and_drains_long(dut):
    """The acceptance size: 200 profile swaps and 20 core drains under mixed traffic, with no
    job lost, completed twice or decoded with mixed banks."""
    await swaps_and_drains(dut, swaps=200, drain_count=20, max_cycles=1_500_000)
