import cocotb

from kyl_model.block import STATUS_OK

import codes
from bench import Bench, expect_known

CODEWORDS = 8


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
