import cocotb

from kyl_model import block
from kyl_model.track import to_bits

from track_env import TrackEnv, exact_bench

UP = (6, 2)
DOWN = (2, 6)


async def one_sample(env, group, corr):
    """One sample of the group at its current shift, judged once the port is quiet. Returns the
    shift before and after."""
    before = env.track.shift_of(group)
    sub = env.submit(group, corr=corr)
    await env.settle()
    env.require_ok([sub])
    return before, env.track.shift_of(group)


async def set_shift(bench, group, shift):
    await bench.write(block.REG_TRACK_GROUP, group)
    await bench.write(block.REG_TRACK_SHIFT, shift)
    await bench.levels_settled()


async def walk(env, group, steps):
    """steps: (corrections, expected shift after the sample)."""
    for corr, expected in steps:
        before, after = await one_sample(env, group, corr)
        if after != expected:
            env.bench.error(f"group {group}: a sample {corr} at shift {before} left the model's "
                            f"shift at {after}, the limits give {expected}")
        await env.check_groups([group])


@cocotb.test()
async def test_clamp_at_limits(dut):
    """Steps clamp at each limit, a decision at a limit changes nothing and sends nothing, and a
    shift that firmware set beyond a limit only moves back towards the range."""
    bench = exact_bench(dut, seed=1501, max_cycles=150_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=2, limits=(-2, 3))
    group = 20

    changes = len(env.track.changes)
    await walk(env, group, [(UP, 2), (UP, 3), (UP, 3), (DOWN, 1), (DOWN, -1), (DOWN, -2),
                            (DOWN, -2)])
    made = [c for c in env.track.changes[changes:] if c.group == group]
    sent = [u for u in bench.level_updates if u[0] == group]
    if len(made) != 5 or len(sent) < 5:
        bench.error(f"{len(made)} changes and {len(sent)} level updates of group {group}, the "
                    f"walk makes 5")

    # TRACK is raised by engine changes only
    await bench.write(block.REG_IRQ_ENABLE, block.IRQ_TRACK)
    await bench.check_irq()
    await bench.write(block.REG_IRQ_STATUS, block.IRQ_TRACK)
    await bench.check_irq()
    await set_shift(bench, group, 10)
    await walk(env, group, [(UP, 10)])
    await bench.check_irq()
    if bench.model.regs[block.REG_IRQ_STATUS] & block.IRQ_TRACK:
        bench.error("the model raised TRACK without an engine change")
    await walk(env, group, [(DOWN, 8), (DOWN, 6)])
    await bench.check_irq()
    if not bench.model.regs[block.REG_IRQ_STATUS] & block.IRQ_TRACK:
        bench.error("the model did not raise TRACK at an engine change")
    await set_shift(bench, group, -9)
    await walk(env, group, [(DOWN, -9), (UP, -7)])

    await env.configure(step=15, limits=(-128, 127))
    await set_shift(bench, group, 120)
    await walk(env, group, [(UP, 127), (UP, 127), (DOWN, 112)])
    await set_shift(bench, group, -120)
    await walk(env, group, [(DOWN, -128), (DOWN, -128), (UP, -113)])

    # equal limits hold every shift at one value
    await env.configure(step=1, limits=(4, 4))
    await set_shift(bench, group, 0)
    await walk(env, group, [(DOWN, 0), (UP, 1), (UP, 2), (UP, 3), (UP, 4), (UP, 4), (DOWN, 4)])
    await env.check_counters()
    bench.cover["tracking shift clamped at both limits"] += 1
    await bench.finish()


# (settings, corrections, move) with the move worked out from the decision rules by hand
DECISIONS = [
    (dict(floor=8, fraction=2), (4, 3), 0),
    (dict(floor=8, fraction=2), (5, 3), 1),
    (dict(floor=0, fraction=2), (0, 0), 0),
    (dict(floor=8, fraction=4), (5, 3), 0),
    (dict(floor=8, fraction=3), (5, 3), 1),
    (dict(floor=8, fraction=16), (8, 0), 0),
    (dict(floor=8, fraction=15), (8, 0), 1),
    (dict(floor=8, fraction=0), (4, 4), 0),
    (dict(floor=8, fraction=0), (5, 4), 1),
    (dict(floor=8, fraction=0), (4, 5), -1),
    (dict(floor=8, fraction=3), (3, 5), -1),
    (dict(floor=8, fraction=4), (3, 5), 0),
    (dict(floor=11, fraction=2), (7, 3), 0),
    (dict(floor=10, fraction=2), (7, 3), 1),
    (dict(floor=0xFFFF, fraction=0), (8, 2), 0),
    (dict(floor=8, fraction=2, polarity=True), (6, 2), -1),
    (dict(floor=8, fraction=2, polarity=True), (2, 6), 1),
    (dict(floor=8, fraction=2, polarity=True), (4, 4), 0),
]


@cocotb.test()
async def test_floor_fraction_polarity(dut):
    """Decisions at both sides of the floor and of the fraction, fractions 0 and 16, and the
    polarity bit, one window-1 sample each."""
    bench = exact_bench(dut, seed=1502, max_cycles=150_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=1)
    group = 22
    for settings, corr, move in DECISIONS:
        await env.configure(**settings)
        before, after = await one_sample(env, group, corr)
        if after - before != move:
            bench.error(f"{settings}, sample {corr}: the model moved {after - before}, the "
                        f"decision rules give {move}")
        await env.check_groups([group])
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_window_of_255(dut):
    """Window 255: 254 samples accumulate without a decision, the 255th decides once."""
    bench = exact_bench(dut, seed=1503, max_cycles=400_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=255, step=1)
    group = 23
    pattern = [(5, 3), (3, 5), (4, 4), (6, 2)]
    for batch in range(0, 254, 64):
        subs = [env.submit(group, corr=pattern[index % len(pattern)])
                for index in range(batch, min(batch + 64, 254))]
        await env.settle(limit=60_000)
        env.require_ok(subs)
    values = await env.check_groups([group])
    a = sum(pattern[i % 4][0] for i in range(254))
    b = sum(pattern[i % 4][1] for i in range(254))
    if values[group] != (0, a, b, 254):
        bench.error(f"group {group} after 254 samples reads {values[group]}, expected "
                    f"(0, {a}, {b}, 254)")
    before, after = await one_sample(env, group, (6, 2))
    if after != 1:
        bench.error(f"the 255th sample left the shift at {after}")
    values = await env.check_groups([group])
    await env.check_counters()
    bench.cover["tracking window of 255"] += 1
    await bench.finish()


@cocotb.test()
async def test_register_refusals(dut):
    """Refused values of the tracking registers complete with pslverr and change nothing; range
    rules look at the field bits only; the window registers and counters refuse writes."""
    bench = exact_bench(dut, seed=1504, max_cycles=40_000)
    await bench.start()

    trials = {
        block.REG_TRACK_WINDOW: [0, 0x100, 0xFFFFFF00, 1, 0x1FF, 255, 16],
        block.REG_TRACK_FRACTION: [17, 31, 0xFFFFFFFF, 16, 0x20, 0xFFFFFFF0, 0, 2],
        block.REG_TRACK_STEP: [0, 0x10, 0xFFFFFFF0, 15, 0x11, 1],
        block.REG_TRACK_LIMITS: [0x0001, 0x807F, 0x7F80, 0x8080, 0x7F7F, 0xFFFF0000, 0x00FF,
                                 0xFF00, 0x1234F0F1, 0x10F0],
        block.REG_TRACK_FLOOR: [0, 0xFFFF, 0xFFFF0001, 8],
        block.REG_TRACK_CTRL: [0xFFFFFFFC, 3, 0],
        block.REG_TRACK_GROUP: [0x1FF, 0xFFFFFF80, 0],
    }
    for address, values in trials.items():
        for value in values:
            await bench.write(address, value)
            await bench.read(address)

    # a shift write takes the low byte of any word, signed
    for value in (0xFFFFFF85, 0x7F, 0x180, 0x80):
        await bench.write(block.REG_TRACK_SHIFT, value)
        await bench.read(block.REG_TRACK_SHIFT)
        if bench.model.track.shift_of(0) != to_bits(value) - (256 if value & 0x80 else 0):
            bench.error(f"the model holds {bench.model.track.shift_of(0)} after a write of "
                        f"{value:#x}")

    for address in (block.REG_TRACK_ACC, block.REG_TRACK_COUNT) + tuple(block.TRACK_COUNTERS):
        await bench.write(address, 0xFFFFFFFF)
        await bench.read(address)
    await bench.levels_settled()
    await bench.finish()
