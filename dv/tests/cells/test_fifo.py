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


async def reset_mid_traffic(dut, rng, prefix, depth, width, push_rate=0.9, pop_rate=0.3,
                            low=20, high=120):
    driver = FifoDriver(dut, rng, prefix, depth, width)
    for _ in range(4):
        await driver.run(rng.randrange(low, high), push_rate, pop_rate)
        assert driver.model.entries, "the reset should meet a fifo that holds entries"

        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        signal(dut, prefix, "push_valid").value = 1
        signal(dut, prefix, "pop_ready").value = 1
        for _ in range(2):
            await ReadOnly()
            assert int(signal(dut, prefix, "push_ready").value) == 0, "push_ready high in reset"
            assert int(signal(dut, prefix, "pop_valid").value) == 0, "pop_valid high in reset"
            assert int(signal(dut, prefix, "level").value) == 0, "level not cleared in reset"
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        driver.reset()

        # the first cycle after reset accepts a push
        value = rng.getrandbits(width)
        signal(dut, prefix, "push_valid").value = 1
        signal(dut, prefix, "push_data").value = value
        signal(dut, prefix, "pop_ready").value = 0
        await ReadOnly()
        assert int(signal(dut, prefix, "push_ready").value) == 1, "push refused in the first cycle after reset"
        driver.model.entries.append(value)
    # the entries from before the last reset are gone and the new one comes out first
    await driver.run(4 * depth, 0.5, 0.9)


async def fill_and_empty(dut, rng, prefix, depth, width):
    """Fill to full with the pop side stalled and hold an offer there, drain to empty, then
    run at full rate from half full, where the pop side must see an entry in every cycle."""
    driver = FifoDriver(dut, rng, prefix, depth, width)
    pushes, _ = await driver.run(depth + 20, 1.0, 0.0)
    assert pushes == depth, f"{pushes} pushes accepted before full, expected {depth}"
    assert driver.offered is not None, "no offer waiting at full"
    # the waiting offer goes in with the first pop
    _, pops = await driver.run(depth + 20, 0.0, 1.0)
    assert pops == depth + 1 and not driver.model.entries, \
        f"{pops} pops to empty, expected {depth + 1}"
    if depth >= 4:
        await driver.run(depth // 2, 1.0, 0.0)
        _, pops = await driver.run(3 * depth, 1.0, 1.0)
        assert pops == 3 * depth, f"{pops} pops in {3 * depth} cycles at full rate"


@cocotb.test()
async def fifo_reset_mid_traffic(dut):
    rng = await start(dut, "fifo_reset_mid_traffic")
    await reset_mid_traffic(dut, rng, "fifo5", 5, 13)


@cocotb.test()
async def fifo_flops_fill_and_empty(dut):
    rng = await start(dut, "fifo_flops_fill_and_empty")
    await fill_and_empty(dut, rng, "fifo5", 5, 13)
    await fill_and_empty(dut, rng, "fifo1", 1, 8)


@cocotb.test()
async def fifo_ram_random(dut):
    """Deep and wide FIFOs past the flop limit, on the tiled two-port RAM."""
    rng = await start(dut, "fifo_ram_random")
    for prefix, depth, width in (("fifor", 300, 16), ("fifow", 33, 130)):
        driver = FifoDriver(dut, rng, prefix, depth, width)
        for push_rate, pop_rate in ((0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 1.0), (0.95, 0.9),
                                    (0.6, 0.65)):
            pushes, pops = await driver.run(1500, push_rate, pop_rate)
            assert pushes > 300 and pops > 300, f"too little traffic: {pushes} pushes, {pops} pops"


@cocotb.test()
async def fifo_ram_fill_and_empty(dut):
    rng = await start(dut, "fifo_ram_fill_and_empty")
    await fill_and_empty(dut, rng, "fifor", 300, 16)
    await fill_and_empty(dut, rng, "fifow", 33, 130)


@cocotb.test()
async def fifo_ram_reset_mid_traffic(dut):
    rng = await start(dut, "fifo_ram_reset_mid_traffic")
    await reset_mid_traffic(dut, rng, "fifor", 300, 16, low=100, high=600)
    await reset_mid_traffic(dut, rng, "fifow", 33, 130)
