import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cells_env import start


async def ram_1p_traffic(dut, rng, prefix, width, depth, cycles):
    contents = {}
    expected = None
    reads = 0
    enable, write, address, write_data, read_data = (
        getattr(dut, f"{prefix}_{name}") for name in ("enable", "write", "address", "write_data", "read_data"))
    hot = [rng.randrange(depth) for _ in range(4)]
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        go = rng.random() < 0.8
        is_write = rng.random() < 0.5
        where = rng.choice(hot) if rng.random() < 0.3 else rng.randrange(depth)
        value = rng.getrandbits(width)
        enable.value = int(go)
        write.value = int(is_write)
        address.value = where
        write_data.value = value
        await ReadOnly()
        if expected is not None:
            got = int(read_data.value)
            assert got == expected[1], f"read of {expected[0]}: {got:#x}, expected {expected[1]:#x}"
            reads += 1
        expected = None
        if go and is_write:
            contents[where] = value
        elif go and where in contents:
            expected = (where, contents[where])
    return reads


async def ram_2p_traffic(dut, rng, prefix, width, depth, cycles):
    contents = {}
    expected = None
    reads = collisions = 0
    write_enable, write_address, write_data, read_enable, read_address, read_data = (
        getattr(dut, f"{prefix}_{name}") for name in (
            "write_enable", "write_address", "write_data", "read_enable", "read_address", "read_data"))
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        writing = rng.random() < 0.6
        reading = rng.random() < 0.6
        waddr = rng.randrange(depth)
        raddr = waddr if rng.random() < 0.3 else rng.randrange(depth)
        value = rng.getrandbits(width)
        write_enable.value = int(writing)
        write_address.value = waddr
        write_data.value = value
        read_enable.value = int(reading)
        read_address.value = raddr
        await ReadOnly()
        if expected is not None:
            got = int(read_data.value)
            assert got == expected[1], f"read of {expected[0]}: {got:#x}, expected {expected[1]:#x}"
            reads += 1
        expected = None
        # a read meeting a write of its address returns the old word
        if reading and raddr in contents:
            expected = (raddr, contents[raddr])
            collisions += int(writing and waddr == raddr)
        if writing:
            contents[waddr] = value
    return reads, collisions


@cocotb.test()
async def ram_1p_flops_random(dut):
    rng = await start(dut, "ram_1p_flops_random")
    reads = await ram_1p_traffic(dut, rng, "ram1s", 16, 32, 3000)
    assert reads > 500, f"only {reads} reads checked"


@cocotb.test()
async def ram_1p_tiled_random(dut):
    rng = await start(dut, "ram_1p_tiled_random")
    reads = await ram_1p_traffic(dut, rng, "ram1t", 72, 100, 4000)
    assert reads > 500, f"only {reads} reads checked"


@cocotb.test()
async def ram_2p_flops_random(dut):
    rng = await start(dut, "ram_2p_flops_random")
    reads, collisions = await ram_2p_traffic(dut, rng, "ram2s", 12, 16, 3000)
    assert reads > 500 and collisions > 50, f"{reads} reads, {collisions} same-address reads"


@cocotb.test()
async def ram_2p_tiled_random(dut):
    rng = await start(dut, "ram_2p_tiled_random")
    reads, collisions = await ram_2p_traffic(dut, rng, "ram2t", 100, 300, 4000)
    assert reads > 500 and collisions > 50, f"{reads} reads, {collisions} same-address reads"
