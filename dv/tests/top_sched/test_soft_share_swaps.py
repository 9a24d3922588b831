import os

import cocotb

from share import share_mask_swaps

LONG = os.environ.get("KYL_LONG") == "1"


@cocotb.test()
async def test_soft_share_mask_swaps(dut):
    """Scheduling-table commits under traffic that keep soft core 0 to host work and then open
    it again move the pool from two protectable cores to one and back; every preemption point
    goes as the model chooses and each phase delivers its own share."""
    await share_mask_swaps(dut, 192, seed=654, long=LONG, phases=[None, 0, None])
