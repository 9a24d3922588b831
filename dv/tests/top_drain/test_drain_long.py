import cocotb

from test_drain_acceptance import acceptance


@cocotb.test()
async def test_acceptance_drains_and_swaps_long(dut):
    """The acceptance size: 200 bank swaps and 20 drains of hard and soft cores under mixed
    soft traffic."""
    await acceptance(dut, swaps=200, drain_count=20, max_cycles=2_500_000)
