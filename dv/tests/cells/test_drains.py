import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cells_env import start

CORES = 8
SOFT = (6, 7)


class DrainModel:
    """Core drains as the configuration document states them, one bit per core: a core goes
    offline after finishing in the cycle before, with its enable bit low in this cycle and in
    both cycles that core_enabled reflects."""

    def __init__(self):
        self.online = [1] * CORES
        self.draining = [0] * CORES
        self.done = [0] * CORES
        # the enable bits registered once (core_enabled) and twice, the finish of the cycle before
        self.enabled = [1] * CORES
        self.enabled_before = [1] * CORES
        self.finished_before = [0] * CORES

    def step(self, enable, idle, dispatch, load):
        for core in range(CORES):
            self.done[core] = 0
            if enable[core]:
                self.online[core] = 1
                self.draining[core] = 0
            elif (self.online[core] and not self.enabled[core] and not self.enabled_before[core]
                  and self.finished_before[core]):
                self.online[core] = 0
                self.draining[core] = 0
                self.done[core] = 1
            elif self.online[core]:
                self.draining[core] = 1
            self.enabled_before[core] = self.enabled[core]
            self.enabled[core] = enable[core]
            self.finished_before[core] = int(idle[core] and not dispatch[core] and not load[core])


def bits(values):
    return sum(value << index for index, value in enumerate(values))


def unpack(value):
    return [(value >> index) & 1 for index in range(CORES)]


class CoreWork:
    """Work held by one core: a busy spell shows as idle low or a dispatch or load pending,
    handed from one signal to the next without a gap, as the sources must."""

    def __init__(self, rng):
        self.rng = rng
        self.stages = []

    def signals(self, enabled):
        if not self.stages and enabled and self.rng.random() < 0.05:
            # dispatch, then load, then the core holds it
            self.stages = [("dispatch", self.rng.randint(1, 4)), ("overlap", 1),
                           ("load", self.rng.randint(1, 6)), ("both", 1),
                           ("busy", self.rng.randint(1, 40))]
        if not self.stages:
            return 1, 0, 0
        name, left = self.stages[0]
        if left == 1:
            self.stages.pop(0)
        else:
            self.stages[0] = (name, left - 1)
        return {
            "dispatch": (1, 1, 0),
            "overlap": (1, 1, 1),
            "load": (1, 0, 1),
            "both": (0, 0, 1),
            "busy": (0, 0, 0),
        }[name]


@cocotb.test()
async def drains_all_cores(dut):
    """Random drains of all eight cores against the model, with work handed on without a gap,
    drains cancelled by setting the bit again, and both soft cores drained together."""
    rng = await start(dut, "drains_all_cores")
    model = DrainModel()
    work = [CoreWork(rng) for _ in range(CORES)]
    enable = [1] * CORES
    seen = {"done": [0] * CORES, "cancelled": 0, "soft_pair": 0, "drained_busy": [0] * CORES}

    for cycle in range(20000):
        await FallingEdge(dut.clk)
        if rng.random() < 0.01:
            core = rng.randrange(CORES)
            enable[core] ^= 1
        for core in range(CORES):
            if model.draining[core] and rng.random() < 0.02:
                enable[core] = 1
                seen["cancelled"] += 1
        if rng.random() < 0.002:
            enable[6] = enable[7] = 0
            seen["soft_pair"] += 1
        signals = [work[core].signals(enable[core]) for core in range(CORES)]
        idle = [signal[0] for signal in signals]
        dispatch = [signal[1] for signal in signals]
        load = [signal[2] for signal in signals]
        dut.drain_core_enable.value = bits(enable)
        dut.drain_core_idle.value = bits(idle)
        dut.drain_dispatch_pending.value = bits(dispatch)
        dut.drain_load_pending.value = bits(load)
        await ReadOnly()
        # outputs still show the edge before, the model steps over the edge to come
        assert int(dut.drain_core_enabled.value) == bits(model.enabled), \
            f"cycle {cycle}: core_enabled"
        assert unpack(int(dut.drain_core_online.value)) == model.online, \
            f"cycle {cycle}: online {int(dut.drain_core_online.value):#04x}"
        assert unpack(int(dut.drain_core_draining.value)) == model.draining, \
            f"cycle {cycle}: draining {int(dut.drain_core_draining.value):#04x}"
        assert unpack(int(dut.drain_done.value)) == model.done, \
            f"cycle {cycle}: drain_done {int(dut.drain_done.value):#04x}"
        for core in range(CORES):
            seen["done"][core] += model.done[core]
            busy = not (idle[core] and not dispatch[core] and not load[core])
            if not enable[core] and model.online[core] and not model.draining[core] and busy:
                seen["drained_busy"][core] += 1
        model.step(enable, idle, dispatch, load)

    dut._log.info("drains seen: %s", seen)
    for core in range(CORES):
        assert seen["done"][core] >= 3, f"core {core} went offline only {seen['done'][core]} times"
        assert seen["drained_busy"][core] >= 1, f"core {core} was never drained while busy"
    assert seen["cancelled"] >= 3 and seen["soft_pair"] >= 3, f"too few special cases: {seen}"
