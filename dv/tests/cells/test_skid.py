from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from cells_env import start


class SkidState:
    def __init__(self):
        self.expected = deque()
        self.offered = None


async def skid_traffic(dut, rng, state, cycles, in_rate, out_rate, probe_every=0):
    """Scoreboard through the buffer; returns the number of transfers out."""
    expected = state.expected
    offered = state.offered
    delivered = 0
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        if offered is None and rng.random() < in_rate:
            offered = rng.getrandbits(32)
        out_ready = int(rng.random() < out_rate)
        dut.skid_in_valid.value = int(offered is not None)
        dut.skid_in_data.value = offered if offered is not None else 0
        if probe_every and cycle % probe_every == 0:
            # in_ready must not follow out_ready within a cycle
            dut.skid_out_ready.value = 0
            await Timer(100, unit="ps")
            ready_low = int(dut.skid_in_ready.value)
            dut.skid_out_ready.value = 1
            await Timer(100, unit="ps")
            ready_high = int(dut.skid_in_ready.value)
            assert ready_low == ready_high, "in_ready follows out_ready in the same cycle"
        dut.skid_out_ready.value = out_ready
        await ReadOnly()
        if int(dut.skid_out_valid.value) and out_ready:
            assert expected, "out_valid with nothing sent"
            got = int(dut.skid_out_data.value)
            want = expected.popleft()
            assert got == want, f"out_data {got:#x}, expected {want:#x}"
            delivered += 1
        if offered is not None and int(dut.skid_in_ready.value):
            expected.append(offered)
            offered = None
        assert len(expected) <= 2, f"{len(expected)} entries held, the buffer has two"
    state.offered = offered
    return delivered


@cocotb.test()
async def skid_random_backpressure(dut):
    rng = await start(dut, "skid_random_backpressure")
    state = SkidState()
    for in_rate, out_rate in ((0.9, 0.3), (0.3, 0.9), (0.7, 0.7)):
        delivered = await skid_traffic(dut, rng, state, 1000, in_rate, out_rate, probe_every=7)
        assert delivered > 150, f"only {delivered} transfers"


@cocotb.test()
async def skid_full_rate(dut):
    rng = await start(dut, "skid_full_rate")
    delivered = await skid_traffic(dut, rng, SkidState(), 300, 1.0, 1.0)
    assert delivered >= 298, f"only {delivered} transfers in 300 cycles"


@cocotb.test()
async def skid_accepts_after_reset(dut):
    await start(dut, "skid_accepts_after_reset")
    dut.skid_in_valid.value = 1
    dut.skid_in_data.value = 0x1234
    await ReadOnly()
    assert int(dut.skid_in_ready.value) == 1, "in_ready low in the first cycle after reset"
