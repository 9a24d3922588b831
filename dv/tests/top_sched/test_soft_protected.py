import cocotb

from kyl_model import block

import codes
from sched_env import Traffic, sched_word0
from pool_env import (CTX_FREE, CTX_LOADED, CTX_SUSPENDED, HOLDING, RUNNABLE, START_BOUND,
                      SoftBench, busy_page)
from aging import ELECTION, fill_cycles, iteration_cycles, load_cycles

BACKGROUND_PROFILE = 0
HOST_PROFILE = 1
FILLER_LIVE = 2
TARGET_SCENES = 2
TARGET_TRIES = 10
FILLER_BUDGET = 6
TARGET_BUDGET = 3
BACKGROUND_BUDGET = 30
WINDOW = 8
NONE = 0x0
HOST_ONLY = 0x1
ALL = 0xF
# an aborted job's completion leaves the job table within this many cycles of its hand-back
COMPLETION_PATH = 200


def soft_masks(core0, core1):
    return [ALL] * 6 + [core0, core1]


def host_progress_bound(profile, iteration, share, passes):
    """H of Kyllini-LDPC soft pool, section Host progress on a protected core: cycles from the
    soft eligibility of a host decode of this many passes beside a protected background context
    to its end on the core, with the completion path added."""
    catch_up = block.core_catch_up(share)
    return ELECTION + load_cycles(profile) + fill_cycles(profile) + \
        (passes + 1) * (catch_up + 2) * iteration + COMPLETION_PATH


def beside_protected(probes, job):
    """The host context of job when it sits beside the protected background context."""
    context = probes.context_of(job)
    if context is None or not context.host:
        return None
    other = probes.contexts[context.core][1 - context.ctx]
    if other.host or other.state not in RUNNABLE:
        return None
    return context if probes.credit.is_protected(context.core, other.ctx) else None


def scene_open(probes):
    return probes.credit.is_protected(0) and \
        any(c.state == CTX_FREE for c in probes.contexts[0]) and \
        all(c.state in HOLDING and c.host for c in probes.contexts[1])


async def protected_scene(dut, share, seed, filler_live=FILLER_LIVE):
    bench = SoftBench(dut, seed=seed, max_cycles=100_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile("mid")
    await bench.setup({BACKGROUND_PROFILE: code, HOST_PROFILE: code}, epoch=0x51)
    probes = bench.probes
    probes.iteration_limit = 300
    word0 = sched_word0(soft_share=share, credit_window=WINDOW)
    await bench.set_sched(word0=word0, masks=soft_masks(NONE, HOST_ONLY))

    pages = [busy_page(bench, code, die=die) for die in range(4)]
    fillers = Traffic(bench, ids=range(0, 40))
    background = Traffic(bench, ids=range(40, 100))
    targets = Traffic(bench, ids=range(100, 128))
    running = [True]
    # fillers that end on soft core 0 wait while a scene is being set
    holding = [False]
    deferred = []

    def filler_core(job_id):
        return next((core for _, core, _, _, _, job, _ in reversed(probes.transitions)
                     if job == job_id), None)

    def submit_filler(job=None, record=None):
        if not running[0]:
            return
        if job is not None and holding[0] and filler_core(job.id) == 0:
            deferred.append(job.id)
            return
        fillers.submit(bench.rng.choice(pages), profile=BACKGROUND_PROFILE, job_class=0,
                       start_step=16, iter_budget=FILLER_BUDGET, deadline=90_000)

    def submit_background(*_):
        if running[0]:
            background.submit(bench.rng.choice(pages), profile=BACKGROUND_PROFILE,
                              job_class=bench.rng.choice([2, 3]), start_step=16,
                              iter_budget=BACKGROUND_BUDGET)
    fillers.on_done.append(submit_filler)
    background.on_done.append(submit_background)
    for _ in range(4):
        submit_background()
    for _ in range(filler_live):
        submit_filler()

    # host work on soft core 1 fills the credit while background work waits
    limit = 256 * WINDOW
    await bench.wait_for(lambda: probes.credit.low >= limit, 60_000,
                         f"the credit to reach its ceiling of {limit}")
    await bench.set_sched(masks=soft_masks(ALL, HOST_ONLY))
    await bench.wait_for(lambda: probes.credit.is_protected(0), 20_000,
                         "the background job on soft core 0 to be protected")

    # a target host job goes beside the protected context when soft core 1 is full
    iteration = iteration_cycles(code)
    # a target that does not converge runs its budget and the count pass
    bound = host_progress_bound(code, iteration, share, TARGET_BUDGET + 1)
    # a filler placed beside the protected context holds the scene off until it ends there
    scene_limit = host_progress_bound(code, iteration, share, FILLER_BUDGET + 1)
    bench.max_cycles = bench.cycle + TARGET_TRIES * (scene_limit + bound + 2_000) + 40_000
    completed, aborted, elsewhere = [], [], []
    for number in range(TARGET_TRIES):
        if len(completed) >= TARGET_SCENES and len(aborted) >= TARGET_SCENES:
            break
        # submitted while soft core 1 is full, so that the free context of soft core 0 is the
        # only place for it. With a filler to spare, one that ends beside the protected context
        # is not replaced until the target is placed, so that the target takes that context.
        holding[0] = filler_live > FILLER_LIVE
        await bench.wait_for(lambda: scene_open(probes), scene_limit,
                             "soft core 1 full of host work beside a free context on the "
                             "protected soft core 0")
        job = targets.submit(bench.rng.choice(pages), profile=HOST_PROFILE, job_class=0,
                             start_step=16, iter_budget=TARGET_BUDGET, deadline=1_000)
        await bench.wait_for(lambda: job in bench.model.jobs, 2_000, f"job {job} admitted")
        # later admissions bind to the new bank, so the target alone holds the old one
        old_bank = bench.model.tables[HOST_PROFILE].current
        await bench.load_profile(HOST_PROFILE, code)
        await bench.wait_for(lambda: probes.context_of(job) is not None, 20_000,
                             f"target job {job} to be placed")
        placed = bench.cycle
        holding[0] = False
        while deferred:
            deferred.pop()
            submit_filler()
        if beside_protected(probes, job) is None:
            elsewhere.append(job)
            await bench.wait_job(job, bound, f"target job {job} to complete")
        elif len(aborted) < len(completed):
            context = probes.context_of(job)
            await bench.wait_for(lambda: job not in bench.model.jobs or
                                 context.state in (CTX_LOADED, CTX_SUSPENDED), bound,
                                 f"target job {job} to wait beside the protected context")
            if job in bench.model.jobs:
                # a loaded or suspended host context is yielded at once, a running one at its
                # next preemption point
                await bench.write(block.REG_ABORT, job)
                abort_at = bench.cycle
                await bench.wait_job(job, iteration + ELECTION + COMPLETION_PATH,
                                     f"aborted target job {job} to complete")
                aborted.append((job, bench.cycle - abort_at))
            else:
                completed.append((job, bench.cycle - placed))
        else:
            await bench.wait_job(job, bound, f"target job {job} beside the protected context "
                                              f"to complete within {bound} cycles")
            completed.append((job, bench.cycle - placed))

        # the old bank of the host profile has lost its last reference and takes a rewrite
        await bench.wait_bank_free(HOST_PROFILE, old_bank, limit=COMPLETION_PATH)
        await bench.load_profile(HOST_PROFILE, code, commit=False)
        await bench.write(block.REG_COMMIT, HOST_PROFILE)
        await bench.cycles(bench.rng.randint(100, 600))

    if len(completed) < TARGET_SCENES or len(aborted) < TARGET_SCENES:
        bench.error(f"scene reached {len(completed)} times for a completion and {len(aborted)} "
                    f"for an abort in {TARGET_TRIES} tries, {TARGET_SCENES} each needed; "
                    f"placed elsewhere: {elsewhere}")
    running[0] = False
    bench.log.info("share %d: target jobs beside the protected context completed in %s cycles "
                   "(bound %d), aborts completed in %s cycles, %d placed elsewhere; preemption "
                   "points %s", share, [c for _, c in completed], bound,
                   [c for _, c in aborted], len(elsewhere), probes.choice_summary())
    if probes.choices.get("alternating", 0) < 2:
        bench.error("the protected core never chose between host and background work")
    probes.dump(f"soft_protected_{share}")
    await bench.finish()


@cocotb.test()
async def test_host_beside_protected_128(dut):
    """Soft core 1 takes host work only and stays full of it, so host jobs go beside the
    protected background context of soft core 0 with the credit at its ceiling: each completes
    within its bound, an abort of one completes, and the bank it holds takes a rewrite."""
    await protected_scene(dut, 128, seed=651)


@cocotb.test()
async def test_host_beside_protected_120(dut):
    """The same at a share of 120, where soft core 0 yields to host work after 16 background
    iterations, so that a filler can take its free context at rank 1 of the placement. A third
    filler keeps soft core 1 full meanwhile."""
    await protected_scene(dut, 120, seed=652, filler_live=3)


@cocotb.test()
async def test_host_beside_cancelled_load(dut):
    """With the credit positive and soft core 1 closed, a host load on soft core 0 cancels the
    background load beside it: the core runs the host job and never idles beside it."""
    bench = SoftBench(dut, seed=653, max_cycles=200_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 0), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile("production")
    await bench.setup({0: code}, epoch=0x53)
    probes = bench.probes
    await bench.set_sched(word0=sched_word0(soft_share=255, credit_window=2),
                          masks=soft_masks(HOST_ONLY, NONE))
    traffic = Traffic(bench)
    offsets = [40, 100, 160, 10, 70, 130, 190, 220]
    cancelled = None
    for attempt, offset in enumerate(offsets):
        # a background job waits while a host job fills the credit
        background_page = busy_page(bench, code, die=1)
        host_page = busy_page(bench, code, die=2)
        bench.hold(host_page)
        background = traffic.submit(background_page, profile=0, job_class=2, start_step=16,
                                    iter_budget=2)
        filler = traffic.submit(busy_page(bench, code, die=3), profile=0, job_class=0,
                                start_step=16, iter_budget=3)
        host = traffic.submit(host_page, profile=0, job_class=0, start_step=16, iter_budget=2)
        await bench.wait_job(filler, 20_000, f"filler host job {filler} to complete")
        await bench.wait_for(lambda: any(p.request["job"] == host for p in bench.seq_model.held),
                             10_000, f"host job {host} to request its data")

        # the host data arrive while the background job, let in after offset cycles, loads
        bench.release_pages([host_page])
        await bench.cycles(offset)
        credit_at_release = probes.credit.low
        await bench.set_sched(masks=soft_masks(ALL, NONE))
        await bench.wait_job(host, 40_000)
        await bench.wait_job(background, 40_000)
        await bench.set_sched(masks=soft_masks(HOST_ONLY, NONE))
        returned = [cycle for cycle, job in probes.returns if job == background]
        starts = [s for s in probes.host_starts() if s["job"] == host]
        bench.log.info("attempt %d, background job let in %d cycles after the host data with "
                       "the credit at %d: %s, host start %s", attempt, offset, credit_at_release,
                       f"returned at {returned}" if returned else "not returned",
                       [s["start"] - s["rise"] for s in starts])
        if returned and credit_at_release > 0:
            cancelled = (attempt, background, returned[0], starts)
            break
    if cancelled is None:
        bench.error(f"no background load was cancelled by a host load with the credit positive "
                    f"over {len(offsets)} release offsets")
    else:
        attempt, job, cycle, starts = cancelled
        for start in starts:
            if start["start"] - start["rise"] > START_BOUND:
                bench.error(f"host job {start['job']} beside the cancelled load started "
                            f"{start['start'] - start['rise']} cycles after its eligibility")
    if probes.violations.get("P3"):
        bench.error("a soft core idled beside a ready host context")
    bench.log.info("preemption points %s", probes.choice_summary())
    await bench.finish()
