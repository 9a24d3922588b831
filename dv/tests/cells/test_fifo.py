from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cells_env import signal, start


class FifoModel:
    """Registered output without bypass: a pushed entry is visible from the next cycle."""

    def __init__(self, depth):
        self.depth = depth
        self.entries = deque()

    def check(self, level, push_ready, pop_valid, pop_data):
        size = len(self.entries)
        assert level == size, f"level {level}, expected {size}"
        assert push_ready == int(size < self.depth), f"push_ready {push_ready} at level {size}"
        assert pop_valid == int(size > 0), f"pop_valid {pop_valid} at level {size}"
        if size:
            assert pop_data == self.entries[0], f"pop_data {pop_data:#x}, expected {self.entries[0]:#x}"

    def step(self, offered, pop_ready):
        pushed = offered is not None and len(self.entries) < self.depth
        popped = pop_ready and len(self.entries) > 0
        if popped:
            self.entries.popleft()
        if pushed:
            self.entries.append(offered)
        return pushed


class FifoDriver:
    """Random traffic with backpressure; an offered entry stays until taken."""

    def __init__(self, dut, rng, prefix, depth, width):
        self.dut = dut
        self.rng = rng
        self.prefix = prefix
        self.width = width
        self.model = FifoModel(depth)
        self.offered = None

    def reset(self):
        self.model.entries.clear()
        self.offered = None

    async def run(self, cycles, push_rate, pop_rate):
        dut, rng, prefix, model = self.dut, self.rng, self.prefix, self.model
        pushes = pops = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            if self.offered is None and rng.random() < push_rate:
                self.offered = rng.getrandbits(self.width)
            pop_ready = int(rng.random() < pop_rate)
            offered = self.offered
            signal(dut, prefix, "push_valid").value = int(offered is not None)
            signal(dut, prefix, "push_data").value = offered if offered is not None else rng.getrandbits(self.width)
            signal(dut, prefix, "pop_ready").value = pop_ready
            await ReadOnly()
            model.check(
                int(signal(dut, prefix, "level").value),
                int(signal(dut, prefix, "push_ready").value),
                int(signal(dut, prefix, "pop_valid").value),
                int(signal(dut, prefix, "pop_data").value) if model.entries else None,
            )
            pops += int(pop_ready and len(model.entries) > 0)
            if model.step(offered, pop_ready):
                self.offered = None
                pushes += 1
        return pushes, pops


@cocotb.test()
async def fifo_depth4_random(dut):
    rng = await start(dut, "fifo_depth4_random")
    driver = FifoDriver(dut, rng, "fifo4", 4, 16)
    for push_rate, pop_rate in ((0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 1.0)):
        pushes, pops = await driver.run(500, push_rate, pop_rate)
        assert pushes > 100 and pops > 100, f"too little traffic: {pushes} pushes, {pops} pops"


@cocotb.test()
async def fifo_depth4_full_rate(dut):
    rng = await start(dut, "fifo_depth4_full_rate")
    driver = FifoDriver(dut, rng, "fifo4", 4, 16)
    _, pops = await driver.run(200, 1.0, 1.0)
    # one entry per cycle in steady state, after the first push reaches the output
    assert pops >= 198, f"only {pops} pops in 200 cycles"


@cocotb.test()
async def fifo_depth1_random(dut):
    rng = await start(dut, "fifo_depth1_random")
    driver = FifoDriver(dut, rng, "fifo1", 1, 8)
    pushes, _ = await driver.run(2000, 0.6, 0.6)
    assert pushes > 300, f"too little traffic: {pushes} pushes"


@cocotb.test()
async def fifo_depth5_struct_random(dut):
    rng = await start(dut, "fifo_depth5_struct_random")
    driver = FifoDriver(dut, rng, "fifo5", 5, 13)
    for push_rate, pop_rate in ((0.8, 0.4), (0.4, 0.8), (0.95, 0.95)):
        await driver.run(800, push_rate, pop_rate)


@cocotb.test()
async def fifo_reset_mid_traffic(dut):
    rng = await start(dut, "fifo_reset_mid_traffic")
    driver = FifoDriver(dut, rng, "fifo5", 5, 13)
    for _ in range(4):
        await driver.run(rng.randrange(20, 120), 0.9, 0.3)
        assert driver.model.entries, "the reset should meet a fifo that holds entries"

        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        signal(dut, "fifo5", "push_valid").value = 1
        signal(dut, "fifo5", "pop_ready").value = 1
        for _ in range(2):
            await ReadOnly()
            assert int(signal(dut, "fifo5", "push_ready").value) == 0, "push_ready high in reset"
            assert int(signal(dut, "fifo5", "pop_valid").value) == 0, "pop_valid high in reset"
            assert int(signal(dut, "fifo5", "level").value) == 0, "level not cleared in reset"
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        driver.reset()

        # the first cycle after reset accepts a push
        value = rng.getrandbits(13)
        signal(dut, "fifo5", "push_valid").value = 1
        signal(dut, "fifo5", "push_data").value = value
        signal(dut, "fifo5", "pop_ready").value = 0
        await ReadOnly()
        assert int(signal(dut, "fifo5", "push_ready").value) == 1, "push refused in the first cycle after reset"
        driver.model.entries.append(value)
