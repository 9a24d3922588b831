import os

import cocotb

from share import share_run

LONG = os.environ.get("KYL_LONG") == "1"


@cocotb.test()
async def test_soft_share_160_core1_host(dut):
    """With soft core 1 kept to host work by its class mask, the one core left protects its
    background context at a target of min(2 s, 255), so background work receives what one core
    can carry."""
    await share_run(dut, 160, seed=651, long=LONG, host_only=1)


@cocotb.test()
async def test_soft_share_192_core0_host(dut):
    await share_run(dut, 192, seed=652, long=LONG, host_only=0)


@cocotb.test()
async def test_soft_share_255_core1_host(dut):
    await share_run(dut, 255, seed=653, long=LONG, host_only=1)
