import os

import cocotb

from share import share_run

LONG = os.environ.get("KYL_LONG") == "1"


@cocotb.test()
async def test_soft_share(dut):
    """With host and background work both keeping the soft pool busy, the background share of
    soft iterations follows the programmed share of 128 and every preemption point goes as the
    model chooses."""
    await share_run(dut, 128, seed=633, long=LONG)


@cocotb.test()
async def test_soft_share_0(dut):
    await share_run(dut, 0, seed=630, long=LONG)


@cocotb.test()
async def test_soft_share_64(dut):
    await share_run(dut, 64, seed=631, long=LONG)


@cocotb.test()
async def test_soft_share_192(dut):
    await share_run(dut, 192, seed=632, long=LONG)


@cocotb.test()
async def test_soft_share_255(dut):
    await share_run(dut, 255, seed=634, long=LONG)
