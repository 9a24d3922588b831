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


async def ram_2p_traffic(dut, rng, prefix, width, depth, cycles, collide):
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
        if writing and reading and raddr == waddr and not collide:
            raddr = (waddr + rng.randrange(1, depth)) % depth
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
        # in flops a read meeting a write of its address returns the old word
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
    reads, collisions = await ram_2p_traffic(dut, rng, "ram2s", 12, 16, 3000, collide=True)
    assert reads > 500 and collisions > 50, f"{reads} reads, {collisions} same-address reads"


@cocotb.test()
async def ram_2p_tiled_random(dut):
    rng = await start(dut, "ram_2p_tiled_random")
    # a read of the address written in the same cycle is undefined in the register files
    reads, _ = await ram_2p_traffic(dut, rng, "ram2t", 100, 300, 4000, collide=False)
    assert reads > 500, f"only {reads} reads checked"


def unknown(handle):
    return not handle.value.is_resolvable


def require_four_state():
    # a two-state simulator turns the models' unknowns into values, so these checks cannot run
    assert "verilator" not in cocotb.SIM_NAME.lower(), \
        f"{cocotb.SIM_NAME} has no unknown values, so the macro models cannot be checked"


@cocotb.test()
async def macro_regfile_model(dut):
    """Register file model: enables and mask active high, rdata_out defined only in the cycle
    after a read, a read of the address written at the same edge unknown, a read of another
    address unaffected."""
    require_four_state()
    rng = await start(dut, "macro_regfile_model")
    words = {}

    async def cycle(ren=0, raddr=0, wen=0, waddr=0, wdata=0, wmask=(1 << 46) - 1):
        await FallingEdge(dut.clk)
        dut.regfile_ren.value = ren
        dut.regfile_raddr.value = raddr
        dut.regfile_wen.value = wen
        dut.regfile_waddr.value = waddr
        dut.regfile_wdata.value = wdata
        dut.regfile_wmask.value = wmask
        await ReadOnly()

    for address in range(32):
        words[address] = rng.getrandbits(46)
        await cycle(wen=1, waddr=address, wdata=words[address])
    for _ in range(200):
        address = rng.randrange(32)
        await cycle(ren=1, raddr=address)
        await cycle()
        assert int(dut.regfile_rdata.value) == words[address], f"read of {address}"
        await cycle()
        assert unknown(dut.regfile_rdata), "rdata_out known after a cycle without a read"

        # a partial mask writes only the bits it sets
        mask = rng.getrandbits(46)
        data = rng.getrandbits(46)
        await cycle(wen=1, waddr=address, wdata=data, wmask=mask)
        words[address] = (words[address] & ~mask) | (data & mask)

        other = (address + rng.randrange(1, 32)) % 32
        await cycle(ren=1, raddr=other, wen=1, waddr=address, wdata=words[address])
        await cycle()
        assert int(dut.regfile_rdata.value) == words[other], f"read of {other} beside a write"

        # the write itself is kept
        words[address] = rng.getrandbits(46)
        await cycle(ren=1, raddr=address, wen=1, waddr=address, wdata=words[address])
        await cycle()
        assert unknown(dut.regfile_rdata), "read of the address written at the same edge is known"


@cocotb.test()
async def macro_sram_model(dut):
    """One-port model: ce_in and we_in active high, rd_out defined only in the cycle after a
    read, unknown after a write or an idle cycle."""
    require_four_state()
    rng = await start(dut, "macro_sram_model")
    words = {}

    async def cycle(ce=0, we=0, addr=0, wd=0):
        await FallingEdge(dut.clk)
        dut.sram_ce.value = ce
        dut.sram_we.value = we
        dut.sram_addr.value = addr
        dut.sram_wd.value = wd
        await ReadOnly()

    for address in range(64):
        words[address] = rng.getrandbits(21)
        await cycle(ce=1, we=1, addr=address, wd=words[address])
    for _ in range(200):
        address = rng.randrange(64)
        await cycle(ce=1, addr=address)
        await cycle(ce=0, we=1, addr=rng.randrange(64), wd=rng.getrandbits(21))
        assert int(dut.sram_rd.value) == words[address], f"read of {address} after a disabled write"
        await cycle()
        assert unknown(dut.sram_rd), "rd_out known after an idle cycle"

        await cycle(ce=1, addr=address)
        new_word = rng.getrandbits(21)
        await cycle(ce=1, we=1, addr=address, wd=new_word)
        assert int(dut.sram_rd.value) == words[address], f"read of {address} before a write"
        words[address] = new_word
        await cycle()
        assert unknown(dut.sram_rd), "rd_out known after a write"
