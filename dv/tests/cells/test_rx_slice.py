from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cells_env import start

DEPTH = 2


async def probe_ready(dut):
    """in_ready read under every setting of in_valid and out_ready within one cycle"""
    seen = set()
    for in_valid in (0, 1):
        for out_ready in (0, 1):
            dut.rx_in_valid.value = in_valid
            dut.rx_out_ready.value = out_ready
            await Timer(100, unit="ps")
            seen.add(int(dut.rx_in_ready.value))
    return seen


class RxState:
    def __init__(self):
        self.expected = deque()
        self.offered = None


async def rx_traffic(dut, rng, state, cycles, in_rate, out_rate, probe_every=0):
    """Scoreboard through the slice; returns the transfers out and the largest latency seen."""
    expected = state.expected
    offered = state.offered
    delivered = 0
    worst_latency = 0
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        if offered is None and rng.random() < in_rate:
            offered = rng.getrandbits(32)
        out_ready = int(rng.random() < out_rate)
        if probe_every and cycle % probe_every == 0:
            # ready leaves a flop, so nothing driven in the cycle moves it
            assert len(await probe_ready(dut)) == 1, "in_ready follows an input within a cycle"
        dut.rx_in_valid.value = int(offered is not None)
        dut.rx_in_data.value = offered if offered is not None else 0
        dut.rx_out_ready.value = out_ready
        await ReadOnly()
        if int(dut.rx_out_valid.value) and out_ready:
            assert expected, "out_valid with nothing sent"
            want, taken = expected.popleft()
            got = int(dut.rx_out_data.value)
            assert got == want, f"out_data {got:#x}, expected {want:#x}"
            worst_latency = max(worst_latency, cycle - taken)
            delivered += 1
        if offered is not None and int(dut.rx_in_ready.value):
            expected.append((offered, cycle))
            offered = None
        # the capture stage holds one beat beside the queue
        assert len(expected) <= DEPTH + 1, f"{len(expected)} beats held"
    state.offered = offered
    return delivered, worst_latency


@cocotb.test()
async def rx_random_backpressure(dut):
    rng = await start(dut, "rx_random_backpressure")
    state = RxState()
    for in_rate, out_rate in ((0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 0.5)):
        delivered, _ = await rx_traffic(dut, rng, state, 1000, in_rate, out_rate, probe_every=5)
        assert delivered > 150, f"only {delivered} transfers"


@cocotb.test()
async def rx_full_rate(dut):
    rng = await start(dut, "rx_full_rate")
    delivered, worst_latency = await rx_traffic(dut, rng, RxState(), 300, 1.0, 1.0)
    assert delivered >= 297, f"only {delivered} transfers in 300 cycles"
    assert worst_latency == 1, f"a beat took {worst_latency} cycles through an idle slice"


@cocotb.test()
async def rx_ready_after_reset(dut):
    """Ready is low through reset and rises at the first edge after it."""
    dut.rx_in_valid.value = 1
    dut.rx_in_data.value = 0x55AA
    dut.rx_out_ready.value = 1
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.rx_in_ready.value) == 0, "in_ready high in reset"
    await start(dut, "rx_ready_after_reset")
    dut.rx_in_valid.value = 1
    dut.rx_in_data.value = 0x55AA
    dut.rx_out_ready.value = 1
    await ReadOnly()
    assert int(dut.rx_in_ready.value) == 0, "in_ready high before the first edge after reset"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.rx_in_ready.value) == 1, "in_ready low after the first edge after reset"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.rx_out_valid.value) == 1, "first beat not out one cycle after it was taken"
    assert int(dut.rx_out_data.value) == 0x55AA
