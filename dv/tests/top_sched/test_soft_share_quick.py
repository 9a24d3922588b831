import os

import cocotb

from share import share_run

LONG = os.environ.get("KYL_LONG") == "1"


@cocotb.test()
async def test_soft_share_quick_192(dut):
    """Host jobs that converge in their first iteration, whose every iteration is a first one,
    still leave background work its share."""
    await share_run(dut, 192, seed=641, long=LONG, quick_hosts=True)


@cocotb.test()
async def test_soft_share_quick_240(dut):
    await share_run(dut, 240, seed=642, long=LONG, quick_hosts=True)


@cocotb.test()
async def test_soft_share_quick_255(dut):
    await share_run(dut, 255, seed=643, long=LONG, quick_hosts=True)
