import os

import cocotb

from kyl_model import block
from kyl_model.block import STATUS_ABORTED, STATUS_OK, STATUS_UNCORRECTABLE
from kyl_model.nand import Fault

import codes
import soft_env
from soft_env import CTX_LOADING, CTX_RUNNING, CTX_SUSPENDED, SoftBench

LONG = os.environ.get("KYL_LONG") == "1"

FAIL = (False, False)


def hard_fail_soft_ok(steps, three_ok, three):
    return steps[0] == (False, True)


def all_fail_three_ok(steps, three_ok, three):
    return all(step == FAIL for step in steps) and three_ok


def all_fail(steps, three_ok, three):
    return all(step == FAIL for step in steps) and not three_ok


def first_fails_reread_ok(steps, three_ok, three):
    return steps[0] == FAIL and steps[1][0]


def first_fails_reread_soft_ok(steps, three_ok, three):
    return steps[0] == FAIL and steps[1] == (False, True)


def requests_of(bench, job_id):
    return [r for r in bench.seq_model.requests if r["job"] == job_id]


def reads_of(bench, job_id):
    """(offset, sense index) of every sense request of a job, in order."""
    return [(r["offset_idx"], r["sense_idx"]) for r in requests_of(bench, job_id)]


def soft_attempt_reads(reads):
    return sorted(reads) == [(0, 0), (0, 1), (0, 2)]


def completion(bench, job_id):
    return next(job.completion for _, job in reversed(bench.completions) if job.id == job_id)


def expect_status(bench, job_id, status):
    record = completion(bench, job_id)
    if record["status"] != status:
        bench.error(f"job {job_id}: status {block.STATUS_NAMES.get(record['status'])}, the case "
                    f"needs {block.STATUS_NAMES[status]}")
    return record


@cocotb.test()
async def test_soft_decodes_per_profile(dut):
    """One-sense and three-sense soft decodes on the Z = 64, Z = 128 and production profiles from
    the threshold-voltage channel; an uncorrectable completion and one at a short budget."""
    bench = SoftBench(dut, seed=1101, max_cycles=400_000)
    await bench.start()
    names = ["z64", "z128", "production"]
    profiles = {index: codes.get_profile(name) for index, name in enumerate(names)}
    await bench.setup_soft(profiles)

    job = 0
    plan = []
    for index, profile in profiles.items():
        cases = [
            ("light", hard_fail_soft_ok, dict(start_step=0)),
            ("medium", lambda s, ok, three: ok, dict(start_step=16)),
            ("hopeless", lambda s, ok, three: not ok, dict(start_step=16, iter_budget=4)),
            ("medium", lambda s, ok, three: not ok and three.iterations == 2,
             dict(start_step=16, iter_budget=2)),
        ]
        for kind, want, fields in cases:
            budget = fields.get("iter_budget", 10)
            offsets = None if fields["start_step"] == 16 else ()
            page = bench.find_page(profile, kind, want, offsets=offsets, budget=budget,
                                   seed=job + 1)
            bench.submit(job, page, profile=index, llr_map=soft_env.MAP_OF[kind], **fields)
            plan.append((job, fields["start_step"]))
            job += 1
    await bench.drain(limit=350_000)

    for job_id, start in plan:
        reads = reads_of(bench, job_id)
        wanted = [(0, 0)] if start == 0 else None
        if start == 0 and reads != wanted:
            bench.error(f"job {job_id}: reads {reads}, a one-sense decode needs no new read")
        if start == 16 and not soft_attempt_reads(reads):
            bench.error(f"job {job_id}: reads {reads}, the soft attempt senses 0, 1 and 2")
        record = completion(bench, job_id)
        if record["decoder"] != block.DECODER_SOFT:
            bench.error(f"job {job_id}: decoder {record['decoder']}, expected soft")
    bench.expect_cover("output of a soft decode", "hard fail, one-sense ok at step 0",
                       "three-sense success", "soft attempt uncorrectable")
    await bench.finish()


@cocotb.test()
async def test_soft_ladder(dut):
    """The recovery ladder end to end with soft cores, on the threshold-voltage channel."""
    bench = SoftBench(dut, seed=1102, max_cycles=300_000)
    await bench.start()
    profile = codes.get_profile("mid")
    worse = [10, 20]
    better = [soft_env.offset_index(-10), soft_env.offset_index(-12)]
    nearer = [soft_env.offset_index(-4), soft_env.offset_index(-6)]
    retry = {0: [], 1: worse, 2: better, 3: nearer}
    await bench.setup_soft({0: profile}, retry=retry)

    cases = {
        # hard fails, min-sum succeeds on the same data
        0: ("light", hard_fail_soft_ok, dict(retry_list=1), [(0, 0)]),
        # hard and min-sum fail, the re-read decodes
        1: ("shifted", first_fails_reread_ok, dict(retry_list=2), [(0, 0), (better[0], 0)]),
        2: ("shifted", first_fails_reread_soft_ok, dict(retry_list=3), [(0, 0), (nearer[0], 0)]),
        # every read fails, the soft attempt decodes
        3: ("heavy", all_fail_three_ok, dict(retry_list=1), None),
        # everything fails
        4: ("hopeless", all_fail, dict(retry_list=1), None),
        # start steps: a re-read, the last re-read, the soft attempt
        5: ("shifted", lambda s, ok, t: s[1][0], dict(retry_list=2, start_step=1),
            [(better[0], 0)]),
        6: ("heavy", lambda s, ok, t: s[2] == FAIL and ok, dict(retry_list=1, start_step=2),
            None),
        7: ("heavy", lambda s, ok, t: ok, dict(retry_list=1, start_step=16), None),
        8: ("hopeless", lambda s, ok, t: not ok, dict(retry_list=0, start_step=16), None),
        # no retry list: step 0 straight to the soft attempt
        9: ("heavy", all_fail_three_ok, dict(retry_list=0), None),
    }
    for job, (kind, want, fields, _) in cases.items():
        offsets = None if fields.get("start_step") == 16 else retry[fields["retry_list"]]
        page = bench.find_page(profile, kind, want, offsets=offsets, seed=100 + job)
        bench.submit(job, page, llr_map=soft_env.MAP_OF[kind], **fields)
    await bench.drain(limit=250_000)

    for job, (kind, _, fields, reads) in cases.items():
        seen = reads_of(bench, job)
        if reads is not None and seen != reads:
            bench.error(f"job {job}: reads {seen}, expected {reads}")
        offsets = retry[fields["retry_list"]]
        start = fields.get("start_step", 0)
        if reads is None:
            hard_reads = [] if start == 16 else [(0, 0)] * (start == 0) + \
                [(offset, 0) for offset in offsets[max(start, 1) - 1:]]
            if seen[:len(hard_reads)] != hard_reads or not soft_attempt_reads(
                    seen[len(hard_reads):]):
                bench.error(f"job {job}: reads {seen}, expected {hard_reads} and the soft attempt")
    for job in (0, 1, 2, 3, 5, 6, 7, 9):
        expect_status(bench, job, STATUS_OK)
    for job in (4, 8):
        record = expect_status(bench, job, STATUS_UNCORRECTABLE)
        if record["final_step"] != 16 or record["syndrome_weight"] == 0:
            bench.error(f"job {job}: uncorrectable at step {record['final_step']} with weight "
                        f"{record['syndrome_weight']}")
    bench.expect_cover("hard fail, one-sense ok at step 0", "hard fail, one-sense ok at step s",
                       "one-sense failure to a re-read", "one-sense failure to the soft attempt",
                       "soft attempt ok", "soft attempt uncorrectable")
    await bench.finish()


@cocotb.test()
async def test_soft_z_changes(dut):
    """Jobs of Z = 64, 128 and 256 back to back on one soft core and in its two contexts."""
    bench = SoftBench(dut, seed=1103, max_cycles=300_000, watch=True)
    await bench.start()
    await bench.start_watch()
    profiles = {0: codes.get_profile("tiny"), 1: codes.get_profile("mid"),
                2: codes.get_profile("production")}
    await bench.setup_soft(profiles)
    await bench.write(block.REG_CORE_ENABLE, 0x7F)
    await bench.cycles(50)

    # the small code needs more noise than the others to fail its hard decode
    kinds = {0: "heavy", 1: "light", 2: "light"}
    order = [0, 1, 0, 2, 1, 0, 1, 2, 0] if LONG else [0, 1, 0, 2, 1, 0]
    for job, index in enumerate(order):
        kind = kinds[index]
        page = bench.find_page(profiles[index], kind, hard_fail_soft_ok, offsets=(),
                               seed=200 + job)
        bench.submit(job, page, profile=index, llr_map=soft_env.MAP_OF[kind],
                     deadline=5000 + 100 * job)
    await bench.drain(limit=250_000)

    runs = bench.runs_on()
    if runs.get(1):
        bench.error(f"soft core 1 ran jobs {runs[1]} while it was disabled")
    if sorted(runs.get(0, [])) != list(range(len(order))):
        bench.error(f"soft core 0 ran jobs {runs.get(0)}, expected all of {len(order)}")
    sizes = [profiles[order[job]].z for job in runs.get(0, [])]
    if sum(1 for a, b in zip(sizes, sizes[1:]) if a != b) < 2:
        bench.error(f"soft core 0 ran sizes {sizes}, with too few changes of Z")
    for job in range(len(order)):
        expect_status(bench, job, STATUS_OK)
    bench.expect_cover("two contexts of one soft core with different Z")
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_soft_host_burst_at_limit(dut):
    """A host burst fills the table while both soft cores run decodes to the iteration limit, and
    a deep-retry job that starts at the soft attempt gathers its three slots from the slots that
    the host reads free."""
    bench = SoftBench(dut, seed=1104, max_cycles=400_000, watch=True, cpl_ready=0.9)
    await bench.start()
    await bench.start_watch()
    heavy = codes.get_profile("production")
    light = codes.get_profile("tiny")
    await bench.setup_soft({0: heavy, 1: light})

    long_jobs = [0, 1]
    for job in long_jobs:
        page = bench.find_page(heavy, "hopeless", lambda s, ok, t: not ok, offsets=None,
                               budget=30, seed=300 + job, tries=4)
        bench.submit(job, page, start_step=16, iter_budget=30, llr_map=soft_env.MAP_OF["hopeless"])
    await bench.wait_for(lambda: bench.cover["every soft core running"] > 0, 40_000,
                         "both soft cores to run")

    # the burst's reads wait until every id is live
    burst = list(range(2, block.NUM_JOBS - 1))
    gathering = block.NUM_JOBS - 1
    bench.seq_model.fault_for = lambda request: [Fault("hold")] if request["job"] in burst else []

    def full(sub, kind, job):
        if len(bench.model.jobs) == block.NUM_JOBS and all(
                (bench.context_of(j) or (0, 0, 0))[2] in (CTX_RUNNING, CTX_SUSPENDED)
                for j in long_jobs):
            bench.cover["table full while both soft cores decode"] += 1
    bench.on_submit.append(full)
    for job in burst:
        bench.submit(job, bench.new_page(light, rber=0.002), profile=1)
    page = bench.find_page(light, "heavy", lambda s, ok, t: ok, offsets=None, seed=310)
    bench.submit(gathering, page, profile=1, job_class=1, start_step=16,
                 llr_map=soft_env.MAP_OF["heavy"])
    await bench.wait_for(lambda: not bench.sub_queue and bench.sub_driving is None, 20_000,
                         "the burst to be taken")
    await bench.cycles(200)
    release = bench.cycle
    bench.seq_model.release()
    bench.seq_model.fault_for = lambda request: []
    await bench.drain(limit=300_000)

    # burst jobs that need a soft decode wait for a soft context, the others must not
    ends = {job.id: cycle for cycle, job in bench.completions}
    hard_only = [j for j in burst if completion(bench, j)["decoder"] == block.DECODER_HARD]
    last_hard = max(ends[j] for j in hard_only)
    early = [j for j in long_jobs if ends[j] < last_hard]
    if early or len(hard_only) < len(burst) // 2:
        bench.error(f"long decodes of jobs {early} ended before the last of {len(hard_only)} "
                    f"hard-decoded burst jobs")

    for job in long_jobs:
        record = expect_status(bench, job, STATUS_UNCORRECTABLE)
        if record["iterations"] != 30:
            bench.error(f"job {job}: {record['iterations']} iterations, expected the limit of 30")

    # the gathering request takes the first slots that the host reads free
    sensings = requests_of(bench, gathering)
    if len(sensings) != 3 or min(r["cycle"] for r in sensings) < release:
        bench.error(f"job {gathering}: sensings at {[r['cycle'] for r in sensings]}, expected "
                    f"three after the release at {release}")
    else:
        last = max(r["cycle"] for r in sensings)
        ahead = [r for r in bench.seq_model.requests if r["job"] in burst and
                 release <= r["cycle"] < last]
        waiting = [r for r in bench.seq_model.requests if r["job"] in burst and
                   r["cycle"] >= release]
        if len(ahead) > 6:
            bench.error(f"{len(ahead)} host reads took slots while job {gathering} gathered its "
                        f"three")
        if len(waiting) > len(ahead) + 20:
            bench.cover["three slots gathered under host reads"] += 1
    bench.expect_cover("table full while both soft cores decode",
                       "three slots gathered under host reads")
    await bench.finish()


@cocotb.test()
async def test_soft_abort(dut):
    """Aborts of jobs that are running, loading and suspended on a soft core."""
    bench = SoftBench(dut, seed=1105, max_cycles=400_000, watch=True)
    await bench.start()
    await bench.start_watch()
    profile = codes.get_profile("production")
    await bench.setup_soft({0: profile})

    def long_page(seed):
        return bench.find_page(profile, "hopeless", lambda s, ok, t: not ok, offsets=None,
                               budget=30, seed=seed, tries=4)

    async def abort_when(job_id, state, limit=60_000):
        def there():
            where = bench.context_of(job_id)
            return where is not None and where[2] == state
        await bench.wait_for(there, limit, f"job {job_id} to be {soft_env.CTX_NAMES[state]}")
        await bench.write(block.REG_ABORT, job_id)
        bench.cover[f"abort while {soft_env.CTX_NAMES[state]}"] += 1

    # running, then loading
    bench.submit(0, long_page(400), start_step=16, iter_budget=30)
    await abort_when(0, CTX_RUNNING)
    bench.submit(1, long_page(401), start_step=16, iter_budget=30)
    await abort_when(1, CTX_LOADING)
    await bench.drain(limit=100_000)

    # a background job suspended beside a host job
    background = [2, 3]
    for job in background:
        bench.submit(job, long_page(402 + job), start_step=16, iter_budget=30, job_class=2)
    await bench.wait_for(lambda: all((bench.context_of(j) or (0, 0, 0))[2] == CTX_RUNNING
                                     for j in background), 60_000, "both background jobs to run")
    bench.submit(4, long_page(410), start_step=16, iter_budget=30)

    def suspended():
        return next((j for j in background if (bench.context_of(j) or (0, 0, 0))[2] ==
                     CTX_SUSPENDED), None)
    await bench.wait_for(lambda: suspended() is not None, 60_000, "a background job to yield")
    victim = suspended()
    await bench.write(block.REG_ABORT, victim)
    bench.cover["abort while suspended"] += 1
    for job in [j for j in background if j != victim] + [4]:
        await bench.write(block.REG_ABORT, job)
    await bench.drain(limit=150_000)

    for job in (0, 1, victim):
        record = expect_status(bench, job, STATUS_ABORTED)
        if record["final_step"] != 16:
            bench.error(f"job {job}: aborted at step {record['final_step']}, expected 16")
    bench.expect_cover("abort while running", "abort while loading", "abort while suspended")
    await bench.finish()


@cocotb.test()
async def test_soft_time_accounting(dut):
    """Wait and execution totals of soft completions against the testbench's event times: a lone
    one-sense decode, a soft attempt, a re-read after a failed soft decode, and a background job
    preempted by a host job on one soft core."""
    bench = SoftBench(dut, seed=1106, max_cycles=300_000, watch=True, cpl_ready=1.0)
    bench.strict_times = True
    await bench.start()
    await bench.start_watch()
    small = codes.get_profile("mid")
    large = codes.get_profile("production")
    shifted = [soft_env.offset_index(-10)]
    await bench.setup_soft({0: small, 1: large}, retry={1: shifted})

    lone = [
        ("light", hard_fail_soft_ok, dict()),
        ("heavy", lambda s, ok, t: ok, dict(start_step=16)),
        ("shifted", first_fails_reread_ok, dict(retry_list=1)),
    ]
    for job, (kind, want, fields) in enumerate(lone):
        offsets = shifted if fields.get("retry_list") else []
        page = bench.find_page(small, kind, want, offsets=offsets, seed=500 + job)
        bench.submit(job, page, llr_map=soft_env.MAP_OF[kind], **fields)
        await bench.drain(limit=40_000, settle=20)

    # a long background decode on the only soft core, then a host job beside it
    await bench.write(block.REG_CORE_ENABLE, 0x7F)
    await bench.cycles(50)
    slow = bench.find_page(large, "medium", lambda s, ok, t: ok and t.iterations >= 6,
                           offsets=None, budget=20, seed=510, tries=8)
    bench.submit(10, slow, profile=1, start_step=16, iter_budget=20, job_class=1,
                 llr_map=soft_env.MAP_OF["medium"])
    await bench.wait_for(lambda: (bench.context_of(10) or (0, 0, 0))[2] == CTX_RUNNING, 60_000,
                         "the background job to run")
    quick = bench.find_page(large, "light", lambda s, ok, t: ok, offsets=None, seed=511)
    bench.submit(11, quick, profile=1, start_step=16, llr_map=soft_env.MAP_OF["light"])
    await bench.drain(limit=120_000)
    await bench.write(block.REG_CORE_ENABLE, 0xFF)

    for job in (0, 1, 2, 10, 11):
        expect_status(bench, job, STATUS_OK)
    if not any(states.get((0, ctx), (0,))[0] == CTX_SUSPENDED and states[(0, ctx)][1] == 10
               for _, states in bench.context_log for ctx in range(2)):
        bench.error("the background job was never suspended for the host job")
    # every suspended cycle is wait
    record = completion(bench, 10)
    suspended = bench.cycles_in(10, CTX_SUSPENDED)
    if record["wait_cycles"] < suspended - 4:
        bench.error(f"job 10: wait {record['wait_cycles']} leaves out part of its {suspended} "
                    f"suspended cycles")
    bench.expect_cover("time bounds of a soft completion")
    await bench.finish()


@cocotb.test()
async def test_soft_quota_gathering(dut):
    """A background soft attempt that the slot quota holds back while it gathers: host reads keep
    getting slots, and the attempt completes once background slots are freed."""
    bench = SoftBench(dut, seed=1107, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup_soft({0: profile})
    quota = 4
    await bench.write(block.REG_SLOT_QUOTA, quota)

    # three background reads held, and a fourth background job that fails into the soft attempt
    held = [0, 1, 2]
    bench.seq_model.fault_for = lambda request: [Fault("hold")] if request["job"] in held else []
    for job in held:
        bench.submit(job, bench.new_page(profile), job_class=2)
    page = bench.find_page(profile, "heavy", all_fail_three_ok, offsets=(), seed=700)
    bench.submit(3, page, job_class=2, llr_map=soft_env.MAP_OF["heavy"])
    await bench.wait_for(lambda: 3 in bench.model.jobs and
                         bench.model.jobs[3].step == block.STEP_SOFT, 20_000,
                         "job 3 to fail into the soft attempt")
    await bench.cycles(1000)

    hosts = [bench.submit(job, bench.new_page(profile, rber=0.002)) for job in range(10, 30)]
    await bench.wait_subs(hosts, 30_000)
    early = requests_of(bench, 3)[1:]
    if early:
        bench.error(f"job 3 sensed {len(early)} times for its soft attempt with the quota full")
    else:
        bench.cover["host reads granted while a background attempt gathers"] += 1

    bench.seq_model.release()
    bench.seq_model.fault_for = lambda request: []
    await bench.drain(limit=60_000)
    expect_status(bench, 3, STATUS_OK)
    if not soft_attempt_reads(reads_of(bench, 3)[1:]):
        bench.error(f"job 3 read {reads_of(bench, 3)}, expected its first read and the soft attempt")
    bench.expect_cover("host reads granted while a background attempt gathers")
    await bench.write(block.REG_SLOT_QUOTA, 48)
    await bench.finish()
