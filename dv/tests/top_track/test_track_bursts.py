import cocotb

from kyl_model import block

from track_env import TrackEnv, at_offsets, exact_bench, start_apb_read, start_apb_write

GROUP = 4


async def burst(env, group, count, corr, read_shift=None, others=(0, 2)):
    """count jobs of one group whose records enter the queue in consecutive cycles. The first job
    writes data and its write response is held. The others are of the code without data, so their
    steps complete without a write as soon as the step ahead of them has, once their checks are
    in. Their codeword is all zeros, so they can only have 1-to-0 corrections (others)."""
    bench = env.bench
    env.hold_responses(True)
    base = len(bench.b_waiting[0])
    seen = len(bench.completions)
    subs = [env.submit(group, corr=corr, read_shift=read_shift)]
    await env.outputs_waiting(base + 1)
    subs += [env.submit(group, corr=others, read_shift=read_shift, empty=True)
             for _ in range(count - 1)]
    await bench.wait_for(lambda: not bench.sub_queue and bench.sub_driving is None, 1_000,
                         "the burst to be admitted")
    await bench.cycles(400)
    if len(bench.completions) != seen:
        bench.error("a job of the burst completed before the held response was released")
    env.hold_responses(False)
    await env.settle()
    env.require_ok(subs)
    return subs


@cocotb.test()
async def test_burst_window_one(dut):
    """T1. Window 1, step 1: a burst of samples of one group moves its shift one step, and the
    later samples of the burst are stale."""
    bench = exact_bench(dut, seed=1101, max_cycles=120_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=1)

    for round_number, corr in enumerate([(6, 2), (6, 2), (2, 6), (6, 2)]):
        before = len(env.samples(GROUP))
        shift = env.track.shift_of(GROUP)
        await burst(env, GROUP, 6, corr)
        outcomes = env.outcomes(GROUP)[before:]
        env.require(outcomes.count("added") == 1 and outcomes.count("stale") == 5,
                    f"round {round_number}: outcomes {outcomes}, expected one sample added and "
                    f"five stale")
        step = 1 if corr[0] > corr[1] else -1
        env.require(env.track.shift_of(GROUP) == shift + step,
                    f"round {round_number}: the model moved the shift from {shift} to "
                    f"{env.track.shift_of(GROUP)}")
        await env.check_groups([GROUP])
        await env.check_counters()

    # samples sensed at an old shift never move the current one
    before = len(env.samples(GROUP))
    await burst(env, GROUP, 4, (6, 2), read_shift=env.track.shift_of(GROUP) - 1)
    env.require(env.outcomes(GROUP)[before:] == ["stale"] * 4,
                f"samples at an old shift: {env.outcomes(GROUP)[before:]}")
    await env.check_groups([GROUP])
    await env.check_counters()

    env.require(env.back_to_back(GROUP) >= 10,
                f"only {env.back_to_back(GROUP)} pairs of samples entered in consecutive cycles "
                f"(entries {[s.entry for s in env.samples(GROUP)]})")
    if env.back_to_back(GROUP):
        bench.cover["back-to-back samples of one group"] += 1
    await bench.finish()


@cocotb.test()
async def test_burst_larger_window(dut):
    """T1 at windows 3 and 4: each burst of ten fills one window, decides once, and leaves the
    rest stale; a burst of two leaves the group part-filled."""
    bench = exact_bench(dut, seed=1102, max_cycles=150_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=4, step=2)

    # the lead's counts decide the direction of the four samples added
    for corr in ((8, 0), (8, 0), (1, 7)):
        before = len(env.samples(GROUP))
        shift = env.track.shift_of(GROUP)
        await burst(env, GROUP, 10, corr)
        outcomes = env.outcomes(GROUP)[before:]
        env.require(outcomes == ["added"] * 4 + ["stale"] * 6,
                    f"burst of ten at window 4: {outcomes}")
        env.require(env.track.shift_of(GROUP) != shift, "the window of four did not move the shift")
        await env.check_groups([GROUP])
        await env.check_counters()

    await burst(env, GROUP, 2, (4, 4), others=(0, 0))
    values = await env.check_groups([GROUP])
    env.require(values[GROUP] is not None and values[GROUP][3] == 2,
                f"group {GROUP} after two samples: {values[GROUP]}")

    await env.configure(window=3)
    before = len(env.samples(GROUP))
    await burst(env, GROUP, 6, (4, 4), others=(0, 0))
    outcomes = env.outcomes(GROUP)[before:]
    # the group holds two samples, so the first of the burst fills the window and decides no move
    env.require(outcomes == ["added"] * 6, f"burst at window 3 without a move: {outcomes}")
    await env.check_groups([GROUP])
    await env.check_counters()
    if env.back_to_back(GROUP):
        bench.cover["back-to-back samples of one group"] += 1
    await bench.finish()


def expected_outcome(offset, same_value):
    """Outcome of a window-1 sample that would move its shift, and the firmware write that
    completes offset cycles after its record entered the queue."""
    if offset <= 0:
        return "added" if same_value else "stale"
    if offset <= 4:
        return "stale"
    return "added"


async def firmware_trial(env, group, release_at, write_at, value, address=block.REG_TRACK_SHIFT):
    """One job of the group held at its write response; the response is released and a
    TRACK_SHIFT write of the group, or a write of another register, started at the given
    offsets. Returns the entry cycle of the record, the completion cycle of the write, and the
    cycles in which both actions started."""
    bench = env.bench
    await bench.write(block.REG_TRACK_GROUP, group)
    env.hold_responses(True)
    base = len(bench.b_waiting[0])
    sub = env.submit(group, corr=(6, 2))
    await env.outputs_waiting(base + 1)
    writes = []
    marks = {}

    def release():
        marks["release"] = bench.cycle
        env.hold_responses(False)

    def write():
        marks["write"] = bench.cycle
        start_apb_write(bench, address, value, writes)

    actions = [(release_at, release)]
    if write_at is not None:
        actions.append((write_at, write))
    await at_offsets(bench, actions)
    await env.settle()
    env.require_ok([sub])
    samples = env.samples(group)
    if not samples:
        bench.error(f"group {group}: no sample")
        return None, None, marks
    written = writes[0]["cycle"] if writes and writes[0] else None
    return samples[-1].entry, written, marks


@cocotb.test()
async def test_firmware_write_around_decision(dut):
    """T1. A TRACK_SHIFT write that completes in each cycle from 3 before to 6 after the entry of
    a sample that decides, once with the value the group holds and once with another; the model
    and the ports agree on every outcome, shift, count and level update."""
    bench = exact_bench(dut, seed=1103, max_cycles=250_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=1)

    # cycles from the release of the response to the entry, and from the start of a write to its
    # completion
    entry, written, marks = await firmware_trial(env, 200, 0, 40, 0)
    if entry is None or written is None:
        bench.assert_clean()
        raise AssertionError("the calibration trial gave no sample or no write")
    to_entry = entry - marks["release"]
    write_latency = written - marks["write"]
    bench.log.info("record enters %d cycles after the release, a write takes %d cycles",
                   to_entry, write_latency)

    group = 10
    reached = {}
    for same_value in (True, False):
        value = 0 if same_value else -5
        for offset in range(-3, 7):
            correction = 0
            for _ in range(3):
                delay = to_entry + offset - write_latency + correction
                release_at, write_at = (0, delay) if delay >= 0 else (-delay, 0)
                entry, written, _ = await firmware_trial(env, group, release_at, write_at, value)
                group += 1
                if entry is None or written is None:
                    break
                achieved = written - entry
                if achieved == offset:
                    reached[(offset, same_value)] = env.samples(group - 1)[-1].outcome
                    break
                correction += offset - achieved
            await env.check_groups([group - 1])
            await env.check_counters()

    for same_value in (True, False):
        kind = "same" if same_value else "other"
        for offset in range(-3, 7):
            outcome = reached.get((offset, same_value))
            if outcome is None:
                bench.error(f"no trial put the write {offset} cycles after the entry ({kind} "
                            f"value)")
            elif outcome != expected_outcome(offset, same_value):
                bench.error(f"write {offset} cycles after the entry with the {kind} value: the "
                            f"model's sample is {outcome}, the interface document gives "
                            f"{expected_outcome(offset, same_value)}")
    if len(reached) == 20:
        bench.cover["firmware shift write in each cycle around a decision"] += 1
    await bench.finish()


# a window read completes within this many cycles of the first cycle of its access phase or
# later in which no sample is checked
WINDOW_READ_LATENCY = 4


async def window_read_sweep(env, first_group, offsets):
    """One burst of eight samples per offset, each of a group of its own, with reads of
    TRACK_ACC and TRACK_COUNT started at that offset from the release of the burst. Each read is
    judged by the testbench and must complete within 4 cycles of the first cycle of its access
    phase or later in which no sample is checked. Returns the number of reads held back by
    checks."""
    bench = env.bench
    delayed = 0
    for trial, offset in enumerate(offsets):
        group = first_group + trial
        await bench.write(block.REG_TRACK_GROUP, group)
        env.hold_responses(True)
        base = len(bench.b_waiting[0])
        subs = [env.submit(group, corr=(6, 2))]
        await env.outputs_waiting(base + 1)
        subs += [env.submit(group, corr=(0, 2), empty=True) for _ in range(7)]
        await bench.wait_for(lambda: not bench.sub_queue and bench.sub_driving is None, 1_000,
                             "the burst to be admitted")
        await bench.cycles(400)
        reads = []

        def read_both():
            start_apb_read(bench, block.REG_TRACK_ACC, reads)
            start_apb_read(bench, block.REG_TRACK_COUNT, reads)
        await at_offsets(bench, [(0, lambda: env.hold_responses(False)), (offset, read_both)])
        await env.settle()
        env.require_ok(subs)

        checked = {s.entry + 1 for s in env.samples()}
        for start, access in reads:
            if access is None:
                continue
            free = start
            while free in checked:
                free += 1
            if access["cycle"] > free + WINDOW_READ_LATENCY:
                bench.error(f"{block.REGISTERS[access['addr']][0]} in its access phase from "
                            f"cycle {start} "
                            f"completed in cycle {access['cycle']}, more than "
                            f"{WINDOW_READ_LATENCY} cycles after cycle {free}, the first in "
                            f"which no sample was checked")
            if free > start + 1:
                delayed += 1
        await env.check_groups([group])
    return delayed


@cocotb.test()
async def test_window_read_during_burst(dut):
    """Reads of TRACK_ACC and TRACK_COUNT started in each cycle from before to after a burst of
    eight samples of the group that enter in consecutive cycles: each read shows the group with
    or without the samples in flight, as the interface document leaves free, and completes
    within 4 cycles of the first cycle in which no sample is checked."""
    bench = exact_bench(dut, seed=1104, max_cycles=200_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=32, step=1)

    delayed = await window_read_sweep(env, 40, range(0, 24))
    if not delayed:
        bench.error("no window read started while samples were checked in every cycle")
    else:
        bench.cover["window read while a sample is checked in every cycle"] += 1
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_window_read_at_window_end(dut):
    """The reads of test_window_read_during_burst under window 8, so that the last sample of
    each burst ends the window and restarts its group: each read shows the group before the
    burst, within it, or restarted after the decision, as the tracking model gives."""
    bench = exact_bench(dut, seed=1107, max_cycles=200_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=8, step=1)

    await window_read_sweep(env, 80, range(0, 24))
    # the model decides each burst at its eighth sample, the last to enter
    last = {}
    for sample in env.samples():
        if sample.group >= 80 and sample.entry >= last.get(sample.group, sample).entry:
            last[sample.group] = sample
    decided = [group for group, sample in last.items() if sample.decided is not None]
    env.require(len(decided) == 24,
                f"{len(decided)} of 24 bursts ended in a decision at their last sample")
    await env.check_counters()
    await bench.finish()


# (register, value before, value written, sample outcome with the old value, with the new)
SETTINGS = [
    (block.REG_TRACK_WINDOW, 16, 1, ("added", None), ("added", 1)),
    (block.REG_TRACK_CTRL, 0, 1, ("ignored", None), ("added", 1)),
    (block.REG_TRACK_CTRL, 1, 0, ("added", 1), ("ignored", None)),
]


@cocotb.test()
async def test_setting_written_four_cycles_ahead(dut):
    """Writes of TRACK_WINDOW and TRACK_CTRL.ENABLE that complete 4, 5 or 6 cycles before the
    entry of a sample apply to it, and writes 5 or 6 cycles after it do not. Writes in between
    meet the sample in flight, where the interface document leaves the order free."""
    bench = exact_bench(dut, seed=1105, max_cycles=250_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=16, step=1)

    # a write of the value the register holds changes nothing
    entry, written, marks = await firmware_trial(env, 220, 0, 40, 16,
                                                 address=block.REG_TRACK_WINDOW)
    if entry is None or written is None:
        bench.assert_clean()
        raise AssertionError("the calibration trial gave no sample or no write")
    to_entry = entry - marks["release"]
    write_latency = written - marks["write"]

    group = 100
    reached = set()
    for address, old, new, before, after in SETTINGS:
        for offset in (-6, -5, -4, 5, 6):
            correction = 0
            for _ in range(3):
                if address == block.REG_TRACK_WINDOW:
                    await env.configure(window=old)
                else:
                    await env.configure(enable=bool(old), window=1)
                delay = to_entry + offset - write_latency + correction
                release_at, write_at = (0, delay) if delay >= 0 else (-delay, 0)
                entry, written, _ = await firmware_trial(env, group, release_at, write_at, new,
                                                         address=address)
                group += 1
                if entry is None or written is None:
                    break
                achieved = written - entry
                if achieved != offset:
                    correction += offset - achieved
                    continue
                reached.add((address, old, offset))
                sample = env.samples(group - 1)[-1]
                expected = after if offset <= -4 else before
                if (sample.outcome, sample.shift_after) != expected:
                    bench.error(f"{block.REGISTERS[address][0]} from {old} to {new} written "
                                f"{offset} cycles from the entry: the model's sample is "
                                f"{sample.outcome} with shift {sample.shift_after}, expected "
                                f"{expected}")
                break
            await env.check_groups([group - 1])
            await env.check_counters()
    missing = len(SETTINGS) * 5 - len(reached)
    if missing:
        bench.error(f"{missing} trials did not put the write at their offset")
    await bench.finish()


async def read_trial(env, group, release_at, read_at, address):
    """One window-1 sample of the group that moves its shift up, held at its write response,
    and a read of the register started at the given offsets from the release. Returns the cycle
    at whose end the engine changed the shift, the release cycle, the setup cycle of the read
    and the completed read."""
    bench = env.bench
    await bench.write(block.REG_TRACK_GROUP, group)
    env.hold_responses(True)
    base = len(bench.b_waiting[0])
    changes = len(env.track.changes)
    sub = env.submit(group, corr=(6, 2))
    await env.outputs_waiting(base + 1)
    reads = []
    marks = {}

    def release():
        marks["release"] = bench.cycle
        env.hold_responses(False)

    await at_offsets(bench, [(release_at, release),
                             (read_at, lambda: start_apb_read(bench, address, reads))])
    await env.settle()
    env.require_ok([sub])
    made = [c for c in env.track.changes[changes:] if c.group == group and c.source == "engine"]
    if len(made) != 1 or not reads or reads[0][1] is None:
        bench.error(f"group {group}: {len(made)} engine changes from one moving sample, "
                    f"{len(reads)} reads")
        return None
    start, access = reads[0]
    return made[0].cycle, marks["release"], start - 1, access


# reads timed by their completion; TRACK_SHIFT is timed by its setup cycle
TIMED_BY_END = (block.REG_IRQ_STATUS, block.REG_CNT_SHIFT_CHANGES)


async def reads_around_change(dut, seed, trials, cover):
    """One trial for each (register, offset): a read placed at the offset from an engine change,
    each placement retried up to three times from the measured delays."""
    bench = exact_bench(dut, seed=seed, max_cycles=250_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=1)
    await bench.write(block.REG_IRQ_ENABLE, block.IRQ_TRACK)

    # cycles from the release to the change, and from the setup cycle of a read to its end
    trial = await read_trial(env, 60, 0, 40, block.REG_IRQ_STATUS)
    if trial is None:
        bench.assert_clean()
        raise AssertionError("the calibration trial gave no change or no read")
    changed, released, setup, access = trial
    to_change = changed - released
    read_latency = access["cycle"] - setup
    bench.log.info("change %d cycles after the release, a read ends %d cycles after its setup",
                   to_change, read_latency)
    await bench.write(block.REG_IRQ_STATUS, block.IRQ_TRACK)

    group = 61
    reached = set()
    for address, offset in trials:
        correction = 0
        for _ in range(3):
            # the setup cycle follows the start by one cycle
            latency = read_latency + 1 if address in TIMED_BY_END else 1
            delay = to_change + offset - latency + correction
            release_at, read_at = (0, delay) if delay >= 0 else (-delay, 0)
            trial = await read_trial(env, group, release_at, read_at, address)
            group += 1
            if trial is None:
                break
            changed, _, setup, access = trial
            mark = access["cycle"] if address in TIMED_BY_END else setup
            achieved = mark - changed
            bench.log.info("%s read %d cycles from the change reads %#x",
                           block.REGISTERS[address][0], achieved, access["rdata"])
            if achieved == offset:
                reached.add((address, offset))
                break
            correction += offset - achieved
        await bench.write(block.REG_IRQ_STATUS, block.IRQ_TRACK)
        await bench.check_irq()
    missing = [(block.REGISTERS[a][0], o) for a, o in trials if (a, o) not in reached]
    if missing:
        bench.error(f"no trial put the read at {missing}")
    else:
        bench.cover[cover] += 1
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_shift_read_around_engine_change(dut):
    """Reads of TRACK_SHIFT whose setup cycle lies from two cycles before an engine change to two
    after it: each shows the shift of its setup cycle."""
    await reads_around_change(dut, 1106, [(block.REG_TRACK_SHIFT, offset)
                                          for offset in range(-2, 3)],
                              "TRACK_SHIFT read in each cycle around an engine change")


@cocotb.test()
async def test_irq_and_count_after_engine_change(dut):
    """Reads of IRQ_STATUS and CNT_SHIFT_CHANGES that complete from the cycle of an engine change
    to three cycles after it: TRACK and the count may show in a read that completes in the cycle
    after the change and must show in one that completes three cycles after it, whose access
    starts two cycles after the change."""
    await reads_around_change(dut, 1107, [(address, offset) for address in TIMED_BY_END
                                          for offset in range(0, 4)],
                              "TRACK and the change count read in each cycle after a change")
