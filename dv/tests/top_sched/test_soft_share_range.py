import os

import cocotb

from share import share_run

LONG = os.environ.get("KYL_LONG") == "1"


@cocotb.test()
async def test_soft_share_32(dut):
    await share_run(dut, 32, seed=635, long=LONG)


@cocotb.test()
async def test_soft_share_129(dut):
    await share_run(dut, 129, seed=636, long=LONG)


@cocotb.test()
async def test_soft_share_160(dut):
    await share_run(dut, 160, seed=637, long=LONG)


@cocotb.test()
async def test_soft_share_240(dut):
    await share_run(dut, 240, seed=638, long=LONG)
