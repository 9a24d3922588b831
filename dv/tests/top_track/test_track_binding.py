import itertools

import cocotb

from kyl_model import block
from kyl_model.block import STATUS_OK, STATUS_UNCORRECTABLE
from kyl_model.nand import Fault
from kyl_model.track import to_bits

from track_env import TrackEnv, exact_bench, start_apb_write


def bound_shifts(bench, subs):
    """(admission cycle, bound shift) of each submission's job, as the model bound it."""
    found = {}
    for _, job in bench.completions:
        for index, sub in enumerate(subs):
            if job.sub is sub:
                found[index] = (job.admit_cycle, job.level_shift)
    return [found.get(index) for index in range(len(subs))]


def job_of(bench, sub):
    return next((job for _, job in bench.completions if job.sub is sub), None)


def requests_of(bench, sub):
    return [r for r in bench.seq_model.requests
            if r["job"] == sub["job"] and r["page"] == sub["page"] and r["die"] == sub["die"]]


@cocotb.test()
async def test_admission_at_engine_change(dut):
    """A stream of submissions of one group, one a cycle, across the cycle in which a decision
    changes its shift: jobs admitted up to that cycle bind the old shift and later ones the new,
    on every sense request, and samples sensed at the old shift are stale."""
    bench = exact_bench(dut, seed=1301, max_cycles=100_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=1)
    group = 7
    stream = []

    def on_sample(job, record):
        sample = getattr(job, "track_sample", None)
        if sample is None or sample.group != group or stream:
            return
        # queued now, in cycle e + 1, the stream is admitted from cycle e + 2
        for index in range(6):
            stream.append(env.submit(group, corr=(6, 2), read_shift=0 if index < 3 else 1))
    bench.on_completion.append(on_sample)

    first = env.submit(group, corr=(6, 2))
    await bench.wait_for(lambda: stream, 20_000, "the sample of the first job")
    await env.settle()
    env.require_ok([first] + stream)
    decision = env.samples(group)[0]
    env.require(decision.shift_after == 1, f"the first sample left the shift at "
                                           f"{env.track.shift_of(group)}")
    cycles = bound_shifts(bench, stream)
    expected = [(decision.entry + 2 + index, 0 if index < 3 else 1) for index in range(6)]
    if cycles != expected:
        bench.error(f"admissions (cycle, bound shift) {cycles}, expected {expected}")
    for sub, (_, shift) in zip(stream, expected):
        carried = {r["level_shift"] for r in requests_of(bench, sub)}
        if carried != {to_bits(shift)}:
            bench.error(f"job {sub['job']}: sense requests carry {carried}, bound {shift}")
    outcomes = [getattr(job_of(bench, sub), "track_sample", None) for sub in stream]
    outcomes = [sample.outcome if sample else None for sample in outcomes]
    env.require(outcomes[:3] == ["stale"] * 3 and "added" in outcomes[3:],
                f"outcomes {outcomes}: the samples sensed at the old shift must be stale, and one "
                f"sensed at the new shift must be added")
    if cycles == expected:
        bench.cover["admission in the cycle of a shift change"] += 1
    await env.check_groups([group])
    await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_admission_at_firmware_write(dut):
    """Submissions of one group in every cycle around a TRACK_SHIFT write: the one admitted in
    the cycle in which the write completes binds the old shift, the next one the new."""
    bench = exact_bench(dut, seed=1302, max_cycles=100_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=1, step=1)
    group = 8
    for value in (-2, None, 100):
        await bench.write(block.REG_TRACK_GROUP, group)
        await bench.levels_settled()
        old = env.track.shift_of(group)
        new = old if value is None else value
        writes = []
        stream = [env.submit(group, corr=(6, 2), read_shift=old) for _ in range(8)]
        start_apb_write(bench, block.REG_TRACK_SHIFT, new, writes)
        await env.settle()
        env.require_ok(stream)
        written = writes[0]["cycle"] if writes and writes[0] else None
        cycles = bound_shifts(bench, stream)
        landed = {cycle - written: shift for cycle, shift in cycles
                  if written is not None and cycle is not None}
        if landed.get(0) != old or landed.get(1) != new:
            bench.error(f"write of {new} over {old} completed in cycle {written}: bound shifts by "
                        f"admission cycle {landed}, expected {old} at 0 and {new} at 1")
        else:
            bench.cover["admission in the cycle of a shift change"] += 1
        for sub, (_, shift) in zip(stream, cycles):
            carried = {r["level_shift"] for r in requests_of(bench, sub)}
            if carried != {to_bits(shift)}:
                bench.error(f"job {sub['job']}: sense requests carry {carried}, bound {shift}")
        await env.check_groups([group])
        await env.check_counters()
    await bench.finish()


@cocotb.test()
async def test_bound_shift_on_every_request(dut):
    """Every sense request of a job carries the shift it bound at admission, through re-reads,
    one-sense and three-sense soft steps and an uncorrectable end, while firmware changes the
    group's shift before each of its packets arrives."""
    bench = exact_bench(dut, seed=1303, max_cycles=200_000)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(retry={1: [3, 250, 7], 2: [9]}, window=1)
    profile = env.profile
    group = 21

    async def set_shift(target, shift):
        await bench.write(block.REG_TRACK_GROUP, target)
        await bench.write(block.REG_TRACK_SHIFT, shift)

    await set_shift(group, -3)
    await set_shift(50, -128)
    await set_shift(51, 127)
    await bench.levels_settled()

    held = set()
    bench.seq_model.fault_for = lambda r: [Fault("hold")] if r["job"] in held else []
    cases = [
        # re-reads at three offsets, the last one clean
        dict(group=group, rber={"default": 0.3, 7: 0.0}, retry_list=1, status=STATUS_OK),
        # every read fails: re-read, the soft attempt, uncorrectable
        dict(group=group, rber=0.3, retry_list=2, status=STATUS_UNCORRECTABLE),
        # the soft attempt from the start
        dict(group=group, rber=0.0, start_step=16, status=STATUS_OK),
        # tracking off binds 0 in a group whose shift is not 0
        dict(group=group, rber={"default": 0.3, 9: 0.0}, retry_list=2, track_en=0,
             status=STATUS_OK),
        dict(group=50, rber={"default": 0.3, 3: 0.0}, retry_list=1, status=STATUS_OK),
        dict(group=51, rber=0.0, start_step=16, status=STATUS_OK),
    ]
    subs = []
    bound = {group: -3, 50: -128, 51: 127}
    for case in cases:
        job = env.job_id()
        held.add(job)
        fields = {name: value for name, value in case.items()
                  if name in ("retry_list", "start_step", "track_en")}
        page = bench.new_page(profile, rber=case["rber"])
        subs.append(env.submit(case["group"], job=job, page=page, **fields))

    await bench.wait_for(lambda: not bench.sub_queue and bench.sub_driving is None, 1_000,
                         "the jobs to be admitted")

    # before each packet is released its group's shift changes
    values = itertools.cycle([40, -41, 5, 127, -128, 1, 0])
    while any(not sub.get("completed") for sub in subs):
        await bench.wait_for(lambda: bench.seq_model.held or
                             all(sub.get("completed") for sub in subs), 20_000,
                             "a held packet or the end of the jobs")
        if not bench.seq_model.held:
            break
        packet = bench.seq_model.held[0]
        target = next(c["group"] for c, s in zip(cases, subs) if s["job"] == packet.request["job"])
        await set_shift(target, next(values))
        await bench.cycles(10)
        bench.seq_model.release(lambda p, packet=packet: p is packet)
    await env.settle(limit=100_000)

    for case, sub in zip(cases, subs):
        job = next((j for _, j in bench.completions if j.sub is sub), None)
        if job is None:
            bench.error(f"job {sub['job']} did not complete")
            continue
        if job.completion["status"] != case["status"]:
            bench.error(f"job {sub['job']} ended with status {job.completion['status']}, the case "
                        f"needs {case['status']}")
        requests = requests_of(bench, sub)
        expected = bound[case["group"]] if sub["track_en"] else 0
        if job.level_shift != expected:
            bench.error(f"job {sub['job']}: the model bound {job.level_shift}, expected "
                        f"{expected}")
        carried = {r["level_shift"] for r in requests}
        if carried != {to_bits(expected)}:
            bench.error(f"job {sub['job']}: sense requests carry {sorted(carried)}, expected "
                        f"{to_bits(expected)}")
        if len(requests) < 2:
            bench.error(f"job {sub['job']} made {len(requests)} sense requests, the case needs "
                        f"several")
    bench.expect_cover("soft attempt sensing")
    await env.check_counters()
    await bench.finish()
