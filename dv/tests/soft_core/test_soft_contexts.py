import cocotb

from kyl_bench import load_profile
from soft_core_env import (FREE, LOADED, RUNNING, SUSPENDED, codeword, iteration_estimate,
                           one_sense_llr)
from soft_core_jobs import (bench_for, measure_interval, start_background, long_job, switch_to,
                            ITERATION_LIMIT, TEST_LIMIT_NS)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_meets_kept_word(dut):
    """A yield waiting at the end of the iteration that confirms the kept word is dropped and the
    decode succeeds."""
    bench = await bench_for(dut, "yield_kept", out_ready_rate=1.0, return_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=21)
    for case in range(3):
        job = long_job(bench, case, 0, 0, host=case & 1, at_least=3, rber=3e-2, fail=False)
        while job.expected.count_pass:
            job = long_job(bench, case, 0, 0, host=case & 1, at_least=3, rber=3e-2, fail=False)
        await start_background(bench, job, case & 1, job.expected.iterations - 1)
        await bench.cycles(5)
        bench.pulse("yield", case & 1)
        await bench.wait_job(job, 3 * iteration_estimate(profile) + 500)
        if job.finished_how != "output":
            bench.error(f"job {job.job}: yield in its confirming iteration ended it by "
                        f"{job.finished_how}, expected its output")

        # the dropped yield must not reach the next job of that context
        x = codeword(bench, profile)
        follower = bench.make_job(10 + case, 0, 0, one_sense_llr(bench, profile, x, 3e-3), 30,
                                  host=1, codeword=x)
        bench.submit(follower, case & 1)
        await bench.wait_job(follower, bench.budget_cycles([follower]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_preemption_resume(dut):
    """A host context takes over at an iteration end and the background job resumes exactly."""
    bench = await bench_for(dut, "preemption_resume", out_ready_rate=1.0, result_ready_rate=1.0)
    profile = load_profile("production")
    bench.write_bank(0, 0, profile, gen=5)
    small = load_profile("z64")
    bench.write_bank(1, 1, small, gen=6)

    # uninterrupted iteration length first
    reference = long_job(bench, 90, 0, 0, host=0, at_least=4)
    bench.submit(reference, 0)
    await bench.wait_job(reference, bench.budget_cycles([reference]))
    period = measure_interval(reference)
    dut._log.info(f"production iteration length {period}")

    latencies = []
    for case, (prof_index, bank, fail) in enumerate([(0, 0, True), (1, 1, False), (0, 0, False)]):
        background = long_job(bench, 10 + case, 0, 0, host=0, at_least=8, fail=fail)
        host_profile = bench.banks[(prof_index, bank)][0]
        x = codeword(bench, host_profile)
        host = bench.make_job(20 + case, prof_index, bank,
                              one_sense_llr(bench, host_profile, x, 3e-3), 30, host=1,
                              codeword=x)
        await start_background(bench, background, case & 1, 2 + case)
        await bench.cycles(bench.rng.randint(5, 300))
        host_ctx = 1 - (case & 1)
        bench.submit(host, host_ctx)
        await bench.wait_until(lambda: host.loaded_at is not None, 4 * host_profile.nb + 500,
                               "host load")
        await bench.wait_until(lambda: not bench.fill.queue, 2000, "fill of the host context")
        await bench.cycles(2)
        switch_at = bench.cycle
        suspended_after = background.iterations_seen
        bench.pulse("switch", host_ctx)
        await bench.wait_until(lambda: host.started_at is not None, 2 * ITERATION_LIMIT,
                               "start of the host context")
        latency = host.started_at - switch_at
        latencies.append(latency)
        await bench.cycles(3)
        if bench.states[case & 1] != SUSPENDED and not background.done.is_set():
            bench.error(f"background context {bench.state_text(bench.states)} while the host "
                        f"job runs")
        await bench.wait_all(bench.budget_cycles([background, host]))
        dut._log.info(f"case {case}: switch after background iteration {suspended_after + 1} "
                      f"started the host in {latency} cycles; background ran "
                      f"{background.iterations_seen} iterations, model "
                      f"{background.expected.iterations}, ended by {background.finished_how}")
        if period and latency > max(period) + 2:
            bench.error(f"host start {latency} cycles after the switch, iteration "
                        f"length {max(period)}")

        # no cycle lost at the switch
        if background.iteration_cycles and host.iteration_cycles and period:
            before = [c for c in background.iteration_cycles if c <= host.iteration_cycles[0]]
            gap = host.iteration_cycles[0] - before[-1]
            host_period = measure_interval(host) or period
            if host_profile is profile and gap != period[0]:
                bench.error(f"switch cost: host's first iteration ended {gap} cycles after the "
                            f"background's, iteration length {period[0]}")
            dut._log.info(f"case {case}: first host iteration ended {gap} cycles after the "
                          f"suspended background iteration; host iteration length "
                          f"{host_period}")
    dut._log.info(f"switch to host start latencies {latencies}")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_switch_waits_for_load(dut):
    """A switch to a context still loading holds the core until the load ends."""
    bench = await bench_for(dut, "switch_waits_for_load", load_gap_rate=0.5)
    profile = load_profile("z64")
    bench.write_bank(2, 0, profile, gen=1)
    background = long_job(bench, 1, 2, 0, host=0, at_least=6)
    x = codeword(bench, profile)
    host = bench.make_job(2, 2, 0, one_sense_llr(bench, profile, x, 2e-3), 20, host=1,
                          codeword=x)
    await start_background(bench, background, 0, 1)
    bench.submit(host, 1)
    await bench.wait_until(lambda: bench.loading(1), 500, "host load start")
    bench.pulse("switch", 1)
    seen_before = background.iterations_seen

    def no_background_pass():
        if host.loaded_at is None and background.iterations_seen > seen_before + 1:
            bench.error("the background context ran on while the switch waited for a load")
            bench.watchers.remove(no_background_pass)
    bench.watchers.append(no_background_pass)
    await bench.wait_all(bench.budget_cycles([background, host]))
    if no_background_pass in bench.watchers:
        bench.watchers.remove(no_background_pass)
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_repeated_preemptions(dut):
    """A background decode suspended by several host jobs in turn ends as if never stopped."""
    bench = await bench_for(dut, "repeated_preemptions")
    bench.write_bank(0, 1, load_profile("z128"), gen=11)
    bench.write_bank(1, 0, load_profile("heavy"), gen=12)
    background = long_job(bench, 50, 0, 1, host=0, at_least=12, rber=3e-2)
    await start_background(bench, background, 0, 1)
    hosts = []
    for index in range(5):
        prof_index, bank = [(0, 1), (1, 0)][index % 2]
        profile = bench.banks[(prof_index, bank)][0]
        x = codeword(bench, profile)
        rber = bench.rng.choice([0.0, 3e-3, 8e-3])
        host = bench.make_job(60 + index, prof_index, bank, one_sense_llr(bench, profile, x, rber),
                              bench.rng.randint(1, 30), host=1, codeword=x)
        hosts.append(host)
        bench.submit(host, 1)
        if bench.rng.random() < 0.5:
            await bench.wait_until(lambda: host.loaded_at is not None, 2000, "host load")
        await switch_to(bench, 1)
        await bench.wait_job(host, bench.budget_cycles([host]) + 2 * ITERATION_LIMIT)
        if background.done.is_set():
            break
        await bench.cycles(bench.rng.randint(0, 400))
    await bench.wait_all(bench.budget_cycles([background] + hosts))
    dut._log.info(f"background: {background.iterations_seen} iterations, model "
                  f"{background.expected.iterations}, success {background.expected.success}, "
                  f"{len(hosts)} host jobs")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_iteration_end(dut):
    """A yield stops a running context at its iteration end and hands its job back."""
    bench = await bench_for(dut, "yield_iteration_end")
    profile = load_profile("z64")
    bench.write_bank(0, 0, profile, gen=2)
    for case in range(4):
        job = long_job(bench, case, 0, 0, host=case & 1, at_least=8)
        k = bench.rng.randint(1, 6)
        job.outcome = "return"
        await start_background(bench, job, case & 1, k - 1)
        await bench.cycles(5)
        bench.pulse("yield", case & 1)
        await bench.wait_job(job, 3 * iteration_estimate(profile) + 1000)
        if job.iterations_seen != k:
            bench.error(f"job {job.job}: yield in iteration {k} returned after "
                        f"{job.iterations_seen} iterations")

        # the job comes back later from its channel LLRs with a fresh count
        job.outcome = "decode"
        bench.submit(job, 1 - (case & 1))
        await bench.wait_job(job, bench.budget_cycles([job]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_loaded_suspended_loading(dut):
    """A yield of a loaded or suspended context acts at once, of a loading one at its end."""
    bench = await bench_for(dut, "yield_states")
    profile = load_profile("heavy")
    bench.write_bank(1, 1, profile, gen=3)
    background = long_job(bench, 1, 1, 1, host=0, at_least=20, rber=4e-2)
    await start_background(bench, background, 0, 1)

    # loaded beside a running context
    x = codeword(bench, profile)
    loaded = bench.make_job(2, 1, 1, one_sense_llr(bench, profile, x, 1e-3), 10, host=1)
    loaded.outcome = "return"
    bench.submit(loaded, 1)
    await bench.wait_until(lambda: bench.states[1] == LOADED, 2000, "context 1 loaded")
    bench.pulse("yield", 1)
    await bench.wait_job(loaded, 20)

    # loading: the yield takes effect when the load ends
    loading = bench.make_job(3, 1, 1, one_sense_llr(bench, profile, x, 1e-3), 10, host=1)
    loading.outcome = "return"
    bench.submit(loading, 1)
    await bench.wait_until(lambda: bench.loading(1), 2000, "context 1 loading")
    bench.pulse("yield", 1)
    await bench.wait_job(loading, 4 * profile.nb + 200)
    if loading.loaded_at is None or loading.finished_at < loading.loaded_at:
        bench.error("a loading context was handed back before its load ended")

    # suspended behind a host job
    host = bench.make_job(4, 1, 1, one_sense_llr(bench, profile, x, 5e-3), 30, host=1)
    bench.submit(host, 1)
    await switch_to(bench, 1)
    await bench.wait_until(lambda: bench.states[0] == SUSPENDED, 4 * iteration_estimate(profile),
                           "background suspended")
    if not background.done.is_set():
        background.outcome = "return"
        bench.pulse("yield", 0)
        await bench.wait_job(background, 200)
        if bench.states[1] != RUNNING and not host.done.is_set():
            bench.error("the host context stopped when the suspended one was handed back")
    await bench.wait_all(bench.budget_cycles([host]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_count_pass_preemption_point(dut):
    """A yield that meets the start of the count pass hands the job back, one during the count
    pass is dropped, and a switch at its start suspends the context."""
    bench = await bench_for(dut, "count_pass_point", out_ready_rate=1.0, result_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=9)
    budget = 4

    # yield during the last iteration: the job comes back without its count pass
    job = long_job(bench, 1, 0, 0, host=0, at_least=budget, rber=5e-2, budget=budget, fail=True)
    job.outcome = "return"
    await start_background(bench, job, 0, budget - 1)
    await bench.cycles(5)
    bench.pulse("yield", 0)
    await bench.wait_job(job, 3 * iteration_estimate(profile) + 500)
    if job.finished_how != "return":
        bench.error(f"yield in the last iteration ended the job by {job.finished_how}, expected "
                    f"it handed back at the count pass start")
    if job.iterations_seen != budget:
        bench.error(f"job {job.job} handed back after {job.iterations_seen} iterations, budget "
                    f"{budget}")

    # loaded again, a yield during its count pass is dropped and the result follows
    job.outcome = "decode"
    await start_background(bench, job, 1, budget)
    await bench.cycles(5)
    bench.pulse("yield", 1)
    await bench.wait_job(job, 2 * iteration_estimate(profile) + 500)
    if job.finished_how != "result":
        bench.error(f"yield during the count pass ended the job by {job.finished_how}, expected "
                    f"its result")

    # switch during the last iteration: suspended before the count pass, which runs on resume
    background = long_job(bench, 2, 0, 0, host=0, at_least=budget, rber=5e-2, budget=budget,
                          fail=True)
    x = codeword(bench, profile)
    host = bench.make_job(3, 0, 0, one_sense_llr(bench, profile, x, 2e-3), 30, host=1,
                          codeword=x)
    await start_background(bench, background, 0, budget - 1)
    bench.submit(host, 1)
    await bench.wait_until(lambda: host.loaded_at is not None, 2000, "host load")
    if background.iterations_seen == budget - 1:
        bench.pulse("switch", 1)
        await bench.wait_until(lambda: host.started_at is not None, 4 * ITERATION_LIMIT,
                               "host start")
        if bench.states[0] != SUSPENDED and not background.done.is_set():
            bench.error(f"background {bench.state_text(bench.states)} after a switch at its "
                        f"count pass start")
    else:
        bench.error("the host load took longer than an iteration, case not reached")
    await bench.wait_all(bench.budget_cycles([background, host]))
    if background.finished_how != "result" or background.finished_at < host.finished_at:
        bench.error(f"background ended by {background.finished_how} at {background.finished_at}, "
                    f"host at {host.finished_at}")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_cancel(dut):
    """Cancel of a loading, a loaded and a suspended context frees it and leaves no output."""
    bench = await bench_for(dut, "cancel")
    profile = load_profile("z64")
    bench.write_bank(0, 1, profile, gen=4)

    # loading, with no other work
    x = codeword(bench, profile)
    job = bench.make_job(1, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1)
    job.outcome = "cancel"
    bench.submit(job, 0, abort_after=bench.rng.randint(1, profile.nb - 1))
    await bench.wait_until(lambda: bench.load is None and not bench.load_queue, 2000,
                           "aborted load")
    bench.pulse("cancel", 0)
    await bench.wait_job(job, 20)

    # the context loads again at once
    x = codeword(bench, profile)
    again = bench.make_job(2, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1,
                           codeword=x)
    bench.submit(again, 0)
    await bench.wait_job(again, bench.budget_cycles([again]))

    # loaded beside a running background job
    background = long_job(bench, 3, 0, 1, host=0, at_least=10)
    await start_background(bench, background, 0, 1)
    loaded = bench.make_job(4, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1)
    loaded.outcome = "cancel"
    bench.submit(loaded, 1)
    await bench.wait_until(lambda: bench.states[1] == LOADED, 2000, "context 1 loaded")
    bench.pulse("cancel", 1)
    await bench.wait_job(loaded, 20)

    # suspended behind a host job
    x = codeword(bench, profile)
    host = bench.make_job(5, 0, 1, one_sense_llr(bench, profile, x, 6e-3), 30, host=1,
                          codeword=x)
    bench.submit(host, 1)
    await switch_to(bench, 1)
    await bench.wait_until(lambda: bench.states[0] == SUSPENDED or background.done.is_set(),
                           4 * iteration_estimate(profile) + 2000, "background suspended")
    if not background.done.is_set():
        background.outcome = "cancel"
        bench.pulse("cancel", 0)
        await bench.wait_job(background, 20)
    await bench.wait_all(bench.budget_cycles([host]))

    # loading beside a running context
    runner = long_job(bench, 6, 0, 1, host=1, at_least=6)
    bench.submit(runner, 0)
    x = codeword(bench, profile)
    partial = bench.make_job(7, 0, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=0)
    partial.outcome = "cancel"
    bench.submit(partial, 1, abort_after=bench.rng.randint(1, profile.nb - 1))
    await bench.wait_until(lambda: bench.load is None and not bench.load_queue, 4000,
                           "aborted load")
    bench.pulse("cancel", 1)
    await bench.wait_all(bench.budget_cycles([runner]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_loads_open_after_yield(dut):
    """With no drain input, a load opens into every free context: a yielded background job comes
    back and the context loads a host job at once, while the other context keeps running."""
    bench = await bench_for(dut, "loads_after_yield")
    profile = load_profile("heavy")
    bench.write_bank(2, 1, profile, gen=8)
    background = long_job(bench, 1, 2, 1, host=0, at_least=10, rber=4e-2)
    runner = long_job(bench, 2, 2, 1, host=1, at_least=6, rber=4e-2)
    await start_background(bench, background, 0, 1)
    bench.submit(runner, 1)
    background.outcome = "return"
    bench.pulse("yield", 0)
    await bench.wait_job(background, 3 * iteration_estimate(profile) + 500)
    x = codeword(bench, profile)
    host = bench.make_job(3, 2, 1, one_sense_llr(bench, profile, x, 2e-3), 10, host=1,
                          codeword=x)
    bench.submit(host, 0)
    await bench.wait_until(lambda: host.loaded_at is not None, 4 * profile.nb + 200,
                           "load into the freed context")

    # the returned job loads again and decodes from its channel LLRs
    background.outcome = "decode"
    bench.submit(background, 0)
    await bench.wait_all(bench.budget_cycles([background, runner, host]))
    await bench.settle()
    bench.report()


def suspended_job(bench, job_id, prof_index, bank, fail):
    return long_job(bench, job_id, prof_index, bank, host=0, at_least=6, rber=4e-2, fail=fail)


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_suspended_counts(dut):
    """Results, returns and outputs carry the cycles their context spent suspended since its
    load, over one or more suspensions, and zero for a job never suspended."""
    bench = await bench_for(dut, "suspended_counts")
    profile = load_profile("heavy")
    small = load_profile("z64")
    bench.write_bank(0, 0, profile, gen=1)
    bench.write_bank(1, 0, small, gen=2)
    for case, ending in enumerate(["output", "result", "return"]):
        background = suspended_job(bench, 10 + case, 0, 0, fail=(ending == "result"))
        ctx = case & 1
        await start_background(bench, background, ctx, 1)
        hosts = []
        for turn in range(1 + (case == 0)):
            x = codeword(bench, small)
            host = bench.make_job(20 + 2 * case + turn, 1, 0,
                                  one_sense_llr(bench, small, x, bench.rng.choice([0.0, 4e-3])),
                                  30, host=1, codeword=x)
            hosts.append(host)
            bench.submit(host, 1 - ctx)
            await switch_to(bench, 1 - ctx)
            await bench.wait_until(lambda: bench.states[ctx] == SUSPENDED or
                                   background.done.is_set(), 4 * iteration_estimate(profile),
                                   "background suspended")
            if ending == "return" and not background.done.is_set():
                await bench.cycles(bench.rng.randint(1, 50))
                background.outcome = "return"
                bench.pulse("yield", ctx)
            await bench.wait_job(host, bench.budget_cycles([host]) + 2 * ITERATION_LIMIT)
        await bench.wait_all(bench.budget_cycles([background]))
        reported = {job: (how, seen) for job, how, seen in bench.reported_suspended}
        dut._log.info(f"case {case}: background ended by {background.finished_how}, suspended "
                      f"{reported.get(background.job)}; hosts "
                      f"{[reported.get(h.job) for h in hosts]}")
        if background.finished_how != ending and background.expected.iterations > 2:
            bench.error(f"case {case}: background ended by {background.finished_how}, expected "
                        f"{ending}")
        if reported.get(background.job, (None, 0))[1] == 0 and \
                background.finished_how in ("output", "result", "return"):
            bench.error(f"case {case}: background reported no suspended cycle")
        for host in hosts:
            if reported.get(host.job, (None, 0))[1] != 0:
                bench.error(f"host job {host.job} reported suspended cycles")
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_yield_and_switch_one_point(dut):
    """A yield of the running background context and a switch to the host context meet at one
    preemption point: the background job is handed back and the host context runs, or the core
    waits for the host load."""
    bench = await bench_for(dut, "yield_switch", return_ready_rate=1.0, out_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=3)
    for case in range(2):
        ctx = case & 1
        waits = case == 1
        background = long_job(bench, 10 + case, 0, 0, host=0, at_least=8, rber=4e-2)
        background.outcome = "return"
        await start_background(bench, background, ctx, 2)
        x = codeword(bench, profile)
        host = bench.make_job(20 + case, 0, 0, one_sense_llr(bench, profile, x, 3e-3), 30,
                              host=1, codeword=x)
        seen_before = background.iterations_seen
        bench.submit(host, 1 - ctx)
        if waits:
            await bench.wait_until(lambda: bench.loading(1 - ctx), 500, "host load start")
        else:
            await bench.wait_until(lambda: host.loaded_at is not None, 4 * profile.nb + 500,
                                   "host load")
        bench.pulse("yield", ctx)
        bench.pulse("switch", 1 - ctx)
        await bench.wait_job(background, 2 * iteration_estimate(profile) + 500)
        if background.iterations_seen != seen_before + 1:
            bench.error(f"case {case}: background handed back after "
                        f"{background.iterations_seen - seen_before} more iterations, expected 1")
        await bench.wait_until(lambda: host.started_at is not None,
                               4 * profile.nb + 2 * ITERATION_LIMIT, "host start")
        if waits and host.loaded_at is not None and host.started_at < host.loaded_at:
            bench.error(f"case {case}: host started before its load ended")
        if not waits and host.started_at - background.finished_at > ITERATION_LIMIT:
            bench.error(f"case {case}: host started {host.started_at - background.finished_at} "
                        f"cycles after the background job was handed back")
        await bench.wait_job(host, bench.budget_cycles([host]))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_repeated_requests(dut):
    """Yields and switches held for many cycles act once: a yield held through the pass, the
    hand-back and the free context that follows returns one job only, and a held switch to a
    running context is harmless."""
    bench = await bench_for(dut, "repeated_requests", return_ready_rate=0.3)
    profile = load_profile("heavy")
    bench.write_bank(0, 1, profile, gen=4)
    for case in range(2):
        ctx = case & 1
        job = long_job(bench, 10 + case, 0, 1, host=0, at_least=6, rber=4e-2)
        job.outcome = "return"
        other = long_job(bench, 20 + case, 0, 1, host=1, at_least=3, rber=4e-2)
        await start_background(bench, job, ctx, 1)
        bench.submit(other, 1 - ctx)

        # held from the middle of a pass until well after the context is free
        bench.pulse("yield", ctx, cycles=2 * iteration_estimate(profile))
        await bench.wait_job(job, 2 * iteration_estimate(profile) + 500)
        await bench.wait_until(lambda: not bench.pulses, 3 * iteration_estimate(profile),
                               "end of the held yield")
        if bench.states[ctx] != FREE:
            bench.error(f"case {case}: context {ctx} {bench.state_text(bench.states)} after "
                        f"its held yield")

        # the next job of that context is untouched
        follower = long_job(bench, 30 + case, 0, 1, host=case & 1, at_least=3, rber=4e-2)
        bench.submit(follower, ctx)
        await bench.wait_all(bench.budget_cycles([follower, other]))

    # a switch held on the running context and on the one beside it
    first = long_job(bench, 40, 0, 1, host=0, at_least=6, rber=4e-2)
    second = long_job(bench, 41, 0, 1, host=1, at_least=3, rber=4e-2)
    bench.submit(first, 0)
    await bench.wait_until(lambda: first.started_at is not None, 4 * profile.nb + 2000,
                           "first start")
    bench.pulse("switch", 0, cycles=3 * iteration_estimate(profile))
    bench.submit(second, 1)
    await bench.wait_until(lambda: second.loaded_at is not None, 4 * profile.nb + 2000,
                           "second load")
    bench.pulses.clear()
    bench.pulse("switch", 1, cycles=iteration_estimate(profile) * 2)
    await bench.wait_all(bench.budget_cycles([first, second]))
    bench.pulses.clear()
    await bench.settle()
    bench.report()


def run_end(bench, ctx, after):
    """Cycles at which ctx left running, and whether it was suspended, from cycle after on."""
    ends = [cycle for cycle, c, before, _ in bench.state_log
            if c == ctx and cycle >= after and before == RUNNING]
    suspended = any(c == ctx and cycle >= after and now == SUSPENDED
                    for cycle, c, _, now in bench.state_log)
    return ends, suspended


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_host_contexts_in_load_order(dut):
    """Two host contexts start in the order their loads began: the core waits through the slow
    fill of a cold context loaded first while a warm one beside it is ready, and runs a warm one
    loaded first at once."""
    bench = await bench_for(dut, "host_load_order", out_ready_rate=1.0, result_ready_rate=1.0)
    profile = load_profile("heavy")
    bench.write_bank(0, 0, profile, gen=5)
    bench.write_bank(1, 1, profile, gen=6)
    bench.write_bank(2, 1, profile, gen=7)

    # warm the cache of context 0
    x = codeword(bench, profile)
    warmup = bench.make_job(1, 0, 0, one_sense_llr(bench, profile, x, 2e-3), 10, host=1,
                            codeword=x)
    bench.submit(warmup, 0)
    await bench.wait_job(warmup, bench.budget_cycles([warmup]))

    # about ten cycles per fill word from here on
    bench.fill.gap_rate = 0.9
    bench.fill.ready_rate = 0.2

    # case 0 loads the cold context first, case 1 the warm one
    for case, cold_bank in enumerate([(1, 1), (2, 1)]):
        cold = long_job(bench, 10 + case, *cold_bank, host=1, at_least=6, rber=4e-2,
                        fail=False)
        warm = long_job(bench, 20 + case, 0, 0, host=1, at_least=6, rber=4e-2, fail=False)
        first, second = (cold, warm) if case == 0 else (warm, cold)
        requests_before = len(bench.fill.requests)
        ends_before = len(bench.fill.ends)
        since = bench.cycle
        bench.submit(first, 1 if first is cold else 0)
        bench.submit(second, 1 if second is cold else 0)
        await bench.wait_all(bench.budget_cycles([first, second]))
        ends = [cycle for cycle, _ in bench.fill.ends[ends_before:]]

        # one fill, for the cold context
        requests = [request for _, request in bench.fill.requests[requests_before:]]
        keys = [(request["profile"], request["bank"]) for request in requests]
        if keys != [cold_bank]:
            bench.error(f"case {case}: fill requests {keys}, expected one for {cold_bank}")
        fill_end = next((cycle for cycle in ends if cycle >= cold.load_started_at), None)
        if fill_end is None:
            bench.error(f"case {case}: no fill ended for the cold context")
            continue
        dut._log.info(f"case {case}: cold loaded {cold.loaded_at}, fill ended {fill_end}, "
                      f"started {cold.started_at}; warm loaded {warm.loaded_at}, started "
                      f"{warm.started_at}")
        if case == 0 and warm.loaded_at >= fill_end:
            bench.error("case not reached: the warm context loaded only after the cold fill "
                        "ended")

        # first loaded, first started, after its load and fill
        if first.started_at >= second.started_at:
            bench.error(f"case {case}: job {second.job} started at {second.started_at}, before "
                        f"job {first.job} loaded first and started at {first.started_at}")
        if first.started_at <= first.loaded_at:
            bench.error(f"case {case}: job {first.job} started before its load ended")
        if cold.started_at <= fill_end:
            bench.error(f"case {case}: cold job started at {cold.started_at}, before its fill "
                        f"ended at {fill_end}")

        # the second waits for the whole decode of the first
        ends_first, suspended = run_end(bench, first.ctx, since)
        if suspended:
            bench.error(f"case {case}: job {first.job} was suspended for the later host job")
        if not ends_first or second.started_at < ends_first[0]:
            bench.error(f"case {case}: job {second.job} started at {second.started_at} while "
                        f"job {first.job} decoded, its run ended at {ends_first}")
    await bench.settle()
    bench.report()


# a switch request is registered at the end of its cycle, the hold it makes lapses at the end of
# the first cycle without one, the start comes in the cycle after and the state shows it a cycle
# later
RESUME_AFTER_LAST_SWITCH = 3

# cycles for which a switch is repeated until the test clears it
SWITCH_HELD = 50_000


def running_since(bench, ctx, after):
    return [cycle for cycle, c, _, now in bench.state_log
            if c == ctx and cycle > after and now == RUNNING]


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_switch_to_placed_context(dut):
    """A switch repeated for a free context, the place of a host job whose load has not begun,
    holds back the loaded background context beside it: the host job starts first once it has
    loaded, and without it the background context starts once the requests stop."""
    bench = await bench_for(dut, "switch_placed", out_ready_rate=1.0, result_ready_rate=1.0)
    profile = load_profile("z64")
    bench.write_bank(0, 0, profile, gen=8)
    hold = 300
    for case, host_comes in enumerate([True, False, True, False]):
        ctx = (case >> 1) & 1
        background = long_job(bench, 10 + case, 0, 0, host=0, at_least=4)
        bench.pulse("switch", 1 - ctx, cycles=SWITCH_HELD)
        bench.submit(background, ctx)
        await bench.wait_until(lambda: background.loaded_at is not None and not bench.fill.queue,
                               4 * profile.nb + 2000, "background load and fill")
        await bench.cycles(hold)
        if background.started_at is not None:
            bench.error(f"case {case}: background job started at {background.started_at} while "
                        f"the switch named the free context {1 - ctx}")
        jobs = [background]
        if host_comes:
            x = codeword(bench, profile)
            host = bench.make_job(20 + case, 0, 0, one_sense_llr(bench, profile, x, 3e-3), 30,
                                  host=1, codeword=x)
            jobs.append(host)
            bench.submit(host, 1 - ctx)
            await bench.wait_until(lambda: host.started_at is not None or
                                   background.started_at is not None,
                                   4 * profile.nb + 4000, "start after the host load")
            bench.pulses.clear()
            if host.started_at is None or (background.started_at is not None and
                                           background.started_at <= host.started_at):
                bench.error(f"case {case}: background job started at {background.started_at}, "
                            f"ahead of the host job placed beside it")
            elif host.started_at <= host.loaded_at:
                bench.error(f"case {case}: host job started before its load ended")
            if background.iterations_seen:
                bench.error(f"case {case}: a background pass ran before the host job")
        else:
            bench.pulses.clear()
            await bench.wait_until(lambda: background.started_at is not None, 20,
                                   "background start after the requests stopped")
            want = bench.last_switch + RESUME_AFTER_LAST_SWITCH
            if background.started_at != want:
                bench.error(f"case {case}: background job started at {background.started_at}, "
                            f"expected {want} after the last switch in {bench.last_switch}")
        await bench.wait_all(bench.budget_cycles(jobs))
    await bench.settle()
    bench.report()


@cocotb.test(timeout_time=TEST_LIMIT_NS, timeout_unit="ns")
async def test_switch_to_placed_context_at_preemption_point(dut):
    """A running background context that meets a switch repeated for a free context at its next
    preemption point is suspended, and the core waits: for the host load when a host job comes,
    and otherwise until the requests stop, when the background context resumes."""
    bench = await bench_for(dut, "switch_placed_point", out_ready_rate=1.0,
                            result_ready_rate=1.0)
    profile = load_profile("z64")
    bench.write_bank(0, 0, profile, gen=9)
    hold = 300
    for case, host_comes in enumerate([True, False, True, False]):
        ctx = (case >> 1) & 1
        background = long_job(bench, 10 + case, 0, 0, host=0, at_least=8)
        await start_background(bench, background, ctx, 1)
        await bench.cycles(5)
        seen = background.iterations_seen
        bench.pulse("switch", 1 - ctx, cycles=SWITCH_HELD)
        await bench.wait_until(lambda: bench.states[ctx] == SUSPENDED or
                               background.done.is_set(),
                               2 * iteration_estimate(profile) + 500, "background suspended")
        await bench.cycles(2)
        suspended_at = max((cycle for cycle, c, _, now in bench.state_log
                            if c == ctx and now == SUSPENDED), default=bench.cycle)
        if background.done.is_set():
            bench.error(f"case {case}: background job ended before the switch, case not reached")
            continue
        if background.iterations_seen != seen + 1:
            bench.error(f"case {case}: background suspended after {background.iterations_seen} "
                        f"iterations, expected {seen + 1}")
        await bench.cycles(hold)
        for running_ctx in range(2):
            started = running_since(bench, running_ctx, suspended_at)
            if started:
                bench.error(f"case {case}: context {running_ctx} ran from {started[0]} while the "
                            f"switch named a free context")
        jobs = [background]
        if host_comes:
            x = codeword(bench, profile)
            host = bench.make_job(20 + case, 0, 0, one_sense_llr(bench, profile, x, 3e-3), 30,
                                  host=1, codeword=x)
            jobs.append(host)
            bench.submit(host, 1 - ctx)
            await bench.wait_until(lambda: host.started_at is not None or
                                   bool(running_since(bench, ctx, suspended_at)),
                                   4 * profile.nb + 4000, "start after the host load")
            bench.pulses.clear()
            resumed = running_since(bench, ctx, suspended_at)
            if host.started_at is None or (resumed and resumed[0] <= host.started_at):
                bench.error(f"case {case}: background job resumed at {resumed}, ahead of the "
                            f"host job placed beside it")
            if background.iterations_seen != seen + 1:
                bench.error(f"case {case}: background ran {background.iterations_seen - seen - 1} "
                            f"passes while the host job loaded")
        else:
            bench.pulses.clear()
            await bench.wait_until(lambda: bool(running_since(bench, ctx, suspended_at)), 20,
                                   "background resumed after the requests stopped")
            resumed = running_since(bench, ctx, suspended_at)[0]
            want = bench.last_switch + RESUME_AFTER_LAST_SWITCH
            if resumed != want:
                bench.error(f"case {case}: background job resumed at {resumed}, expected {want} "
                            f"after the last switch in {bench.last_switch}")
        await bench.wait_all(bench.budget_cycles(jobs))
    await bench.settle()
    bench.report()
