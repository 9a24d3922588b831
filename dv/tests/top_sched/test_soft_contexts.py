import cocotb

import codes
from sched_env import ALL_CLASSES, Traffic
from pool_env import (CTX_LOADED, CTX_LOADING, CTX_RUNNING, CTX_SUSPENDED, LOADED_STATES,
                      START_BOUND, SoftBench, busy_page)

HOST_ONLY_SOFT = [0xF] * 6 + [0x1, 0x1]


def background_running(bench):
    return [c for core in bench.probes.contexts for c in core
            if c.state == CTX_RUNNING and not c.host]


@cocotb.test()
async def test_suspended_job_and_mask_swap(dut):
    """A background job suspended beside a host job is elected by neither core and loaded
    nowhere else, and a class-mask commit that forbids its class on both soft cores while it is
    suspended does not strand it: it resumes in its own context and completes as the model
    decides. No background job is placed while the masks forbid background work."""
    bench = SoftBench(dut, seed=641, max_cycles=120_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile("mid")
    await bench.setup({0: code}, epoch=0x41)
    probes = bench.probes
    probes.iteration_limit = 300
    pages = [busy_page(bench, code, die=die) for die in range(3)]
    traffic = Traffic(bench)

    for _ in range(6):
        traffic.submit(bench.rng.choice(pages), profile=0, job_class=3, start_step=16,
                       iter_budget=30)
    await bench.wait_for(lambda: len(background_running(bench)) == 2, 20_000,
                         "background jobs running on both soft cores")
    await bench.cycles(bench.rng.randint(50, 400))

    for round_number in range(3):
        host = traffic.submit(bench.rng.choice(pages), profile=0, job_class=0, start_step=16,
                              iter_budget=8)
        await bench.wait_for(lambda: any(c.state == CTX_SUSPENDED for core in probes.contexts
                                         for c in core), 20_000,
                             f"round {round_number}: a background job suspended beside host "
                             f"job {host}")
        suspended = next(c for core in probes.contexts for c in core
                         if c.state == CTX_SUSPENDED)
        job, core, ctx = suspended.job, suspended.core, suspended.ctx
        await bench.set_sched(masks=HOST_ONLY_SOFT)
        forbidden_from = bench.apb_commit_cycles[-1]
        loads_before = [entry for entry in probes.transitions
                        if entry[4] == CTX_LOADED and not entry[6]]
        await bench.wait_job(host, 20_000)
        await bench.wait_for(lambda: probes.contexts[core][ctx].state == CTX_RUNNING and
                             probes.contexts[core][ctx].job == job, 5_000,
                             f"round {round_number}: job {job} to resume on soft core {core}")
        await bench.cycles(bench.rng.randint(200, 600))
        late = [entry for entry in probes.transitions
                if entry[4] == CTX_LOADED and not entry[6] and entry[0] > forbidden_from + 300
                and entry not in loads_before]
        if late:
            bench.error(f"round {round_number}: background loads while the soft cores' masks "
                        f"allowed host work only: {late[:3]}")
        await bench.set_sched(masks=ALL_CLASSES)
        bench.log.info("round %d: job %d suspended on soft core %d context %d, masks closed at "
                       "%d, resumed in place", round_number, job, core, ctx, forbidden_from)

    await bench.finish()
    if probes.suspensions < 3:
        bench.error(f"{probes.suspensions} suspensions seen, expected one per round at least")


def load_ends(probes, job, after):
    """Cycles after a given one at which a load of the job finished."""
    return [entry[0] for entry in probes.transitions
            if entry[5] == job and entry[3] == CTX_LOADING and entry[4] in LOADED_STATES and
            entry[0] > after]


@cocotb.test()
async def test_host_load_cancels_background_load(dut):
    """A host load that finds the LLR generator busy with a background load cancels it, and
    the background job goes back to the table. Its next load is kept: a second host job, of a
    short code, whose launch comes while that load streams waits for it and starts within the
    start bound, and the background job is handed back no more and completes as the model
    decides. The release of the first host's data is moved until a cancel is seen."""
    bench = SoftBench(dut, seed=642, max_cycles=150_000, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 0), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    code = codes.get_profile("production")
    short = codes.get_profile("tiny")
    await bench.setup({0: code, 1: short}, epoch=0x42)
    probes = bench.probes
    traffic = Traffic(bench)
    offsets = [0, 40, 80, 120, 20, 60, 100, 160]
    cancelled = None
    for attempt, offset in enumerate(offsets):
        background_page = busy_page(bench, code, die=1)
        host_page = busy_page(bench, code, die=2)
        waiter_page = busy_page(bench, short, die=3)
        for page in (background_page, host_page, waiter_page):
            bench.hold(page)
        background = traffic.submit(background_page, profile=0, job_class=2, start_step=16,
                                    iter_budget=1)
        host = traffic.submit(host_page, profile=0, job_class=0, start_step=16, iter_budget=1)
        waiter = traffic.submit(waiter_page, profile=1, job_class=0, start_step=16,
                                iter_budget=1)
        await bench.wait_for(lambda: {p.request["job"] for p in bench.seq_model.held} >=
                             {background, host, waiter}, 10_000, "the first sensings held")
        await bench.cycles(600)
        bench.release_pages([background_page])
        await bench.wait_for(lambda: any(c.state == CTX_LOADING for core in probes.contexts
                                         for c in core) or
                             background not in bench.model.jobs, 5_000,
                             f"background job {background} to load")
        released = bench.cycle
        await bench.cycles(offset)
        bench.release_pages([host_page])

        def returned():
            return [cycle for cycle, job in probes.returns
                    if job == background and cycle > released]
        await bench.wait_for(lambda: returned() or load_ends(probes, background, released) or
                             background not in bench.model.jobs, 20_000,
                             f"the first load of background job {background} to end")
        first = returned()
        if first:
            # the host launch of the waiter must meet the kept load
            await bench.wait_for(lambda: probes.kept.loading_job(background) or
                                 background not in bench.model.jobs, 20_000,
                                 f"the kept load of background job {background}")
        bench.release_pages([waiter_page])
        for job in (host, waiter, background):
            await bench.wait_job(job, 20_000)
        bench.log.info("attempt %d, host released %d cycles into the background load: %s",
                       attempt, offset, f"returned at {returned()}" if first else "not returned")
        if not first:
            continue
        if len(returned()) != 1:
            bench.error(f"background job {background} was handed back at cycles {returned()}, "
                        f"its load cancelled again after the first cancel")
        kept_end = min(load_ends(probes, background, first[0]), default=None)
        waited = probes.host_dispatches.get(waiter, (None,))[0]
        starts = [s for s in probes.host_starts() if s["job"] == waiter]
        if kept_end is None or waited is None or waited >= kept_end:
            bench.log.info("host job %d was dispatched at cycle %s, not while the kept load "
                           "streamed (ended at %s)", waiter, waited, kept_end)
            continue
        waiter_loaded = min(load_ends(probes, waiter, waited), default=None)
        bench.log.info("host job %d dispatched at cycle %d while the kept load of background job "
                       "%d streamed; the kept load ended at %d, the host load at %s, host start "
                       "%s cycles after its eligibility", waiter, waited, background, kept_end,
                       waiter_loaded, [s["start"] - s["rise"] for s in starts])
        if waiter_loaded is None or waiter_loaded <= kept_end:
            bench.error(f"host job {waiter} finished its load at cycle {waiter_loaded}, before "
                        f"the kept load it waited for ended at {kept_end}")
        for start in starts:
            if start["start"] - start["rise"] > START_BOUND:
                bench.error(f"host job {waiter} started {start['start'] - start['rise']} cycles "
                            f"after its eligibility, bound {START_BOUND}")
        cancelled = (attempt, background, first[0])
        break
    if cancelled is None:
        bench.error(f"no background load was cancelled by a host load, and then kept while a "
                    f"host launch waited, over {len(offsets)} release offsets")
    else:
        attempt, job, cycle = cancelled
        runs = [s for s in probes.starts if s["job"] == job and s["start"] > cycle]
        if not runs:
            bench.error(f"background job {job}, returned at cycle {cycle}, never ran again")
    bench.log.info("kept loads: %s", probes.kept.summary())
    await bench.finish()
