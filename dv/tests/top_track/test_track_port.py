import collections

import cocotb

from kyl_model import block
from kyl_model.track import NUM_GROUPS

from track_env import TrackEnv, exact_bench

HOLD_CYCLES = 4000
ENGINE_GROUPS = list(range(60, 68))
FIRMWARE_GROUPS = list(range(100, 130))


async def traffic(env, again):
    """Jobs whose samples move the shifts of eight groups, and firmware writes to thirty more,
    some of them written twice. Returns the completions as (cycle from the start, id, status)."""
    bench = env.bench
    env.next_id = 0
    start = bench.cycle
    subs = []
    for index in range(32):
        group = ENGINE_GROUPS[index % len(ENGINE_GROUPS)]
        corr = (6, 2) if index % 3 else (2, 6)
        subs.append(env.submit(group, corr=corr, read_shift=0, fixed=True))
    for index, group in enumerate(FIRMWARE_GROUPS):
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.write(block.REG_TRACK_SHIFT, index - 15)
    for group in FIRMWARE_GROUPS[::4] + [again]:
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.write(block.REG_TRACK_SHIFT, group % 7 - 3)
    await bench.drain(settle=20)
    env.require_ok(subs)
    return [(cycle - start, job.id, job.completion["status"])
            for cycle, job in bench.completions if cycle >= start]


@cocotb.test()
async def test_port_held_not_ready(dut):
    """lvl_ready held low for 4,000 cycles while 38 groups change, some several times, and the
    group on offer changes again. Every completion comes in the same cycle as in a run with the
    port always ready, and on release each dirty group is sent once with its last shift, the
    group that was on offer a second time."""
    bench = exact_bench(dut, seed=1401, max_cycles=200_000)
    await bench.start()
    env = TrackEnv(bench)

    async def prepare():
        await env.setup(window=1, step=1)
        await bench.levels_settled()

    await prepare()
    bench.lvl_hold = True
    start = bench.cycle
    # the first change is offered at once and then waits, so it is known before the traffic
    await bench.write(block.REG_TRACK_GROUP, 5)
    await bench.write(block.REG_TRACK_SHIFT, 9)
    await bench.wait_for(lambda: bench.lvl_offer is not None, 100, "an offer of group 5")
    on_offer = bench.lvl_offer[0]
    if on_offer != 5:
        bench.error(f"group {on_offer} offered after the only change, of group 5")
    sent = len(bench.level_updates)
    held_run = await traffic(env, again=on_offer)
    await bench.wait_for(lambda: bench.cycle - start >= HOLD_CYCLES, HOLD_CYCLES, "the hold")
    if len(bench.level_updates) != sent:
        bench.error("level updates were taken while lvl_ready was low")
    if bench.lvl_offer is None or bench.lvl_offer[0] != on_offer:
        bench.error(f"the offer of group {on_offer} did not wait: {bench.lvl_offer}")
    await env.check_counters()

    dirty = set(env.track.dirty_groups())
    changed = (set(ENGINE_GROUPS) & {c.group for c in env.track.changes}) | set(FIRMWARE_GROUPS)
    if dirty != changed | {on_offer}:
        bench.error(f"dirty groups {sorted(dirty)}, expected {sorted(changed | {on_offer})}")
    bench.lvl_hold = False
    await bench.levels_settled()
    released = [(group, shift) for group, shift, cycle in bench.level_updates[sent:]]
    counts = collections.Counter(group for group, _ in released)
    twice = sorted(group for group, count in counts.items() if count > 1)
    if twice != [on_offer]:
        bench.error(f"groups sent more than once after the release: {twice}, expected only "
                    f"group {on_offer}, which changed while on offer")
    if released and released[0] != (on_offer, 9):
        bench.error(f"the first update after the release is {released[0]}, the waiting offer "
                    f"was group {on_offer} shift 9")
    wrong = [g for g in range(NUM_GROUPS) if bench.delivered_shift[g] != env.track.shift_of(g)]
    if wrong:
        bench.error(f"the sequencers hold other shifts than the block in groups {wrong[:8]}")
    bench.cover["level-update port held while groups change"] += 1

    # the same traffic with the port always ready
    await bench.reset()
    await prepare()
    await bench.write(block.REG_TRACK_GROUP, 5)
    await bench.write(block.REG_TRACK_SHIFT, 9)
    await bench.cycles(10)
    ready_run = await traffic(env, again=on_offer)
    if held_run != ready_run:
        first = next((pair for pair in zip(held_run, ready_run) if pair[0] != pair[1]), None)
        bench.error(f"completions differ with the port held: {len(held_run)} against "
                    f"{len(ready_run)}, first difference {first}")
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_port_random_ready(dut):
    """Random lvl_ready under samples of many groups and firmware writes: every offer is the
    next dirty group in round-robin order with the shift it held when it was chosen."""
    bench = exact_bench(dut, seed=1402, max_cycles=150_000, lvl_ready=0.15)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=2, step=2)
    rng = bench.rng
    subs = []
    for round_number in range(6):
        for _ in range(24):
            group = rng.choice([1, 2, 3, 130, 131, 250])
            subs.append(env.submit(group, corr=rng.choice([(6, 2), (2, 6), (4, 4)])))
        for _ in range(10):
            await bench.write(block.REG_TRACK_GROUP, rng.randrange(NUM_GROUPS))
            await bench.write(block.REG_TRACK_SHIFT, rng.randrange(-128, 128))
        await bench.cycles(rng.randrange(50, 400))
    await env.settle(limit=100_000)
    env.require_ok(subs)
    # the 256 offers after reset carry no change
    if len(env.track.changes) <= len(env.track.offers) - NUM_GROUPS:
        bench.error("no change was merged with another while it waited for the port")
    else:
        bench.cover["changes merged while waiting for the level-update port"] += 1
    await env.check_counters()
    await bench.finish()
