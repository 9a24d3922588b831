import os

import cocotb

from kyl_model import block

from track_env import TrackEnv, at_offsets, exact_bench, start_apb_read, start_apb_write

GROUPS = [12, 13, 14, 200]


@cocotb.test()
async def test_interleaved_bursts(dut):
    """Bursts whose records enter in consecutive cycles, of four groups interleaved at random,
    sensed at the current, an old or a random shift, with a TRACK_SHIFT write of one of those
    groups or window reads of it started at random cycles around them, random settings between
    bursts and a random lvl_ready. The model judges every sample, shift, count, counter, window
    read and level update."""
    rounds = 300 if os.environ.get("KYL_LONG") == "1" else 30
    bench = exact_bench(dut, seed=1701, max_cycles=100_000 + 10_000 * rounds, lvl_ready=0.5)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=2, step=1)
    rng = bench.rng

    for round_number in range(rounds):
        if round_number % 5 == 0:
            lower = rng.randrange(-8, 1)
            await env.configure(window=rng.choice([1, 2, 3, 5]), step=rng.randrange(1, 4),
                                fraction=rng.choice([0, 2, 5]), floor=rng.choice([0, 4, 8]),
                                limits=(lower, rng.randrange(lower, 9)),
                                polarity=rng.random() < 0.3)

        def read_shift(group):
            current = env.track.shift_of(group)
            return rng.choice([current, current, current, bench.delivered_shift[group],
                               current - 1, rng.randrange(-4, 5)])

        env.hold_responses(True)
        base = len(bench.b_waiting[0])
        seen = len(bench.completions)
        lead = rng.choice(GROUPS)
        subs = [env.submit(lead, corr=rng.choice([(6, 2), (2, 6), (8, 0), (4, 4)]),
                           read_shift=read_shift(lead))]
        await env.outputs_waiting(base + 1)
        for _ in range(rng.randrange(3, 9)):
            group = rng.choice(GROUPS)
            subs.append(env.submit(group, corr=(0, rng.randrange(0, 7)), empty=True,
                                   read_shift=read_shift(group)))
        await bench.wait_for(lambda: not bench.sub_queue and bench.sub_driving is None, 1_000,
                             "the burst to be admitted")
        await bench.cycles(400)
        if len(bench.completions) != seen:
            bench.error("a job of the burst completed before the held response was released")

        results = []
        target = rng.choice(GROUPS)
        value = rng.randrange(-6, 7)
        await bench.write(block.REG_TRACK_GROUP, target)
        delay = rng.randrange(-4, 16)
        release_at, access_at = (0, delay) if delay >= 0 else (-delay, 0)
        if rng.random() < 0.5:
            def access():
                start_apb_write(bench, block.REG_TRACK_SHIFT, value, results)
        else:
            def access():
                start_apb_read(bench, block.REG_TRACK_ACC, results)
                start_apb_read(bench, block.REG_TRACK_COUNT, results)
        await at_offsets(bench, [(release_at, lambda: env.hold_responses(False)),
                                 (access_at, access)])
        await env.settle()
        env.require_ok(subs)
        if round_number % 3 == 2:
            await env.check_groups(GROUPS)
            await env.check_counters()

    outcomes = env.outcomes()
    bench.log.info("%d samples added, %d stale, %d ignored, %d engine changes, %d pairs back to "
                   "back", outcomes.count("added"), outcomes.count("stale"),
                   outcomes.count("ignored"),
                   sum(c.source == "engine" for c in env.track.changes), env.back_to_back())
    for outcome in ("added", "stale"):
        if outcome not in outcomes:
            bench.error(f"no sample was {outcome}")
    if not any(c.source == "engine" for c in env.track.changes):
        bench.error("no decision changed a shift")
    await env.check_groups(GROUPS)
    await env.check_counters()
    await bench.finish()
