import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cells_env import start

REQUESTERS = 5


class ArbiterModel:
    def __init__(self, count):
        self.count = count
        self.pointer = 0

    def winner(self, request):
        for offset in range(self.count):
            index = (self.pointer + offset) % self.count
            if request >> index & 1:
                return index
        return None

    def step(self, request, advance):
        index = self.winner(request)
        if advance and index is not None:
            self.pointer = (index + 1) % self.count


async def arb_traffic(dut, rng, model, cycles, request_fn, advance_rate):
    grants = [0] * REQUESTERS
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        request = request_fn()
        advance = int(rng.random() < advance_rate)
        dut.arb_request.value = request
        dut.arb_advance.value = advance
        await ReadOnly()
        index = model.winner(request)
        assert int(dut.arb_grant_valid.value) == int(index is not None)
        if index is None:
            assert int(dut.arb_grant.value) == 0
        else:
            assert int(dut.arb_grant.value) == 1 << index, f"grant {int(dut.arb_grant.value):05b}, expected {index}"
            assert int(dut.arb_grant_index.value) == index
            grants[index] += advance
        model.step(request, advance)
    return grants


@cocotb.test()
async def arb_random_requests(dut):
    rng = await start(dut, "arb_random_requests")
    model = ArbiterModel(REQUESTERS)
    await arb_traffic(dut, rng, model, 3000, lambda: rng.getrandbits(REQUESTERS), 0.6)


@cocotb.test()
async def arb_rotation_under_full_load(dut):
    rng = await start(dut, "arb_rotation_under_full_load")
    model = ArbiterModel(REQUESTERS)
    grants = await arb_traffic(dut, rng, model, 500, lambda: (1 << REQUESTERS) - 1, 1.0)
    assert max(grants) - min(grants) <= 1, f"uneven grants under full load: {grants}"


@cocotb.test()
async def arb_held_requests_are_served(dut):
    rng = await start(dut, "arb_held_requests_are_served")
    model = ArbiterModel(REQUESTERS)
    # sparse requests that hold until granted with advance
    held = 0

    def requests():
        nonlocal held
        held |= rng.getrandbits(REQUESTERS) & rng.getrandbits(REQUESTERS)
        return held

    waited = [0] * REQUESTERS
    for _ in range(2000):
        await FallingEdge(dut.clk)
        request = requests()
        dut.arb_request.value = request
        dut.arb_advance.value = 1
        await ReadOnly()
        index = model.winner(request)
        if index is not None:
            assert int(dut.arb_grant_index.value) == index
            held &= ~(1 << index)
        for requester in range(REQUESTERS):
            waited[requester] = waited[requester] + 1 if held >> requester & 1 else 0
            assert waited[requester] < REQUESTERS, f"requester {requester} waited {waited[requester]} grants"
        model.step(request, 1)
