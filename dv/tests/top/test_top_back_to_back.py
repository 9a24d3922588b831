from dataclasses import dataclass

import cocotb

from kyl_model import block
from kyl_model.block import DECODER_HARD, STATUS_ABORTED, STATUS_OK, STEP_SOFT

import codes
from bench import Bench
from test_top_sched import decode_floor, stall_elections

# hard core 0 alone, or every hard core; both soft cores offline in each
HARD_CORE_ZERO = 0x01
HARD_CORES = 0x3F
SENSE_LATENCY = 60
COARSE_STEP = 8
MAX_TRIALS = 40


@dataclass
class Trial:
    delay: int
    job: object
    last_beat: int
    abort: int
    late: bool = False

    @property
    def wait(self):
        return self.job.completion["wait_cycles"]

    @property
    def execute(self):
        return self.job.completion["exec_cycles"]

    @property
    def total(self):
        return self.wait + self.execute


def quiet_bench(dut, seed):
    """Every port ready and a fixed sense time, so that one delay gives one timing."""
    return Bench(dut, seed=seed, max_cycles=120_000, cpl_ready=1.0, sub_gap=0.0, sreq_ready=1.0,
                 axis_pause=0.0, axi_pause=0.0, latency=(SENSE_LATENCY, SENSE_LATENCY))


def job_ids():
    while True:
        yield from range(1, block.NUM_JOBS)


async def abort_at(bench, job_id, cycle):
    """ABORT of the job with its setup phase in the given cycle; returns the abort cycle of the
    job table."""
    if bench.cycle > cycle:
        bench.error(f"testbench fault: abort of job {job_id} due in cycle {cycle}, now "
                    f"{bench.cycle}")
    await bench.cycles(max(0, cycle - bench.cycle))
    access = await bench.raw_apb_write(block.REG_ABORT, job_id, after_reset=False)
    return None if access is None else block.abort_cycle(access["cycle"])


async def read_in(bench, job_id, requests=1, limit=5_000):
    def there():
        job = bench.model.jobs.get(job_id)
        return job is not None and job.steps and len(job.steps[-1].requests) >= requests
    await bench.wait_for(there, limit, f"job {job_id} to request its data")
    return bench.model.jobs[job_id]


async def sweep(bench, run, first, step):
    """Trials at first, first + step, and on until one is late, then at every delay from the
    cycle before the last early trial to two past the first late one, so that the change from
    early to late is crossed one cycle at a time."""
    trials = {}
    delay = first
    while len(trials) < MAX_TRIALS:
        trials[delay] = await run(delay)
        if trials[delay].late:
            break
        delay += step
    else:
        bench.error(f"no late trial in {MAX_TRIALS} delays from {first}")
        return sorted(trials.values(), key=lambda t: t.delay)
    early = [d for d in trials if not trials[d].late]
    if not early:
        bench.error(f"the trial at the first delay {first} was already late")
        return list(trials.values())
    for delay in range(max(early) - 1, min(d for d in trials if trials[d].late) + 3):
        if delay not in trials:
            trials[delay] = await run(delay)
    return sorted(trials.values(), key=lambda t: t.delay)


def check_sweep(bench, trials, what, execute):
    """The early trials complete at the event's own boundary, the late ones as a job that has
    waited from its read's end to the abort. A step from late back to early fails, and so does a
    sweep that never crosses from early to late one cycle at a time."""
    for trial in trials:
        record = trial.job.completion
        if record["status"] != STATUS_ABORTED:
            bench.error(f"{what}, delay {trial.delay}: status {record['status']}, expected aborted")
        if trial.execute != execute:
            bench.error(f"{what}, delay {trial.delay}: exec {trial.execute}, expected {execute}, "
                        f"because an abort adds only wait")
        if not trial.late:
            continue
        low, high = block.wait_since_read(trial.last_beat, trial.abort)
        if not low <= trial.total <= high:
            bench.error(f"{what}, delay {trial.delay}: wait {trial.wait} + exec {trial.execute} "
                        f"= {trial.total}, the abort in cycle {trial.abort} after the last beat in "
                        f"cycle {trial.last_beat} allows {low} to {high}")
    # on a quiet bench the read ends the same number of cycles after its last beat every time
    ends = {trial.abort - trial.last_beat - trial.total for trial in trials if trial.late}
    if len(ends) > 1:
        bench.error(f"{what}: the late trials put the read's end {sorted(ends)} cycles after its "
                    f"last beat, which a quiet bench makes one number")
    order = [trial.late for trial in trials]
    if True in order and False in order[order.index(True):]:
        bench.error(f"{what}: early totals at a later delay than late ones "
                    f"({[(t.delay, t.total) for t in trials]})")
    delays = {trial.delay: trial.late for trial in trials}
    crossings = [d for d in delays if delays.get(d) is False and delays.get(d - 1) is False
                 and delays.get(d + 1) is True and delays.get(d + 2) is True]
    if crossings:
        bench.cover[f"{what}: abort in the cycles before and after"] += 1
    else:
        bench.error(f"{what}: the sweep has no early trials at d - 1 and d with late ones at d + 1 "
                    f"and d + 2 ({sorted(delays.items())})")
    bench.log.info("%s: %s", what, [(t.delay, t.abort - t.last_beat, t.wait, t.execute)
                                    for t in trials])


@cocotb.test()
async def test_result_then_abort(dut):
    """A failed hard decode and an ABORT of its job in back-to-back cycles of the job table.

    The job waits for a soft core that is offline after its hard decode fails, and the abort is
    swept one cycle at a time across the result's arrival. An abort that comes before the result
    reaches the table, or in the same cycle, completes the job at that boundary with the decode's
    totals. An abort in any later cycle finds it waiting and adds the cycles from the result to
    the abort as wait, read from the totals that the result has just written. The first delay is
    the decode floor after the read's last beat, which is below the execution, so the first trial
    is early. A trial before the sweep fills the core's schedule cache, so that every decode of the
    sweep takes the same time. Trials go on in steps of 8 cycles to the first late one, then fill
    in every cycle around the change. The test fails unless early trials at d - 1 and d and late
    ones at d + 1 and d + 2 are seen, which places the abort in the cycle before, the cycle of and
    the cycle after the result's write to the table."""
    bench = quiet_bench(dut, 921)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await bench.write(block.REG_CORE_ENABLE, HARD_CORE_ZERO)
    floor = decode_floor(profile, failed=True)

    # one page whose hard decode fails, read the same way in every trial
    while True:
        page = bench.new_page(profile, rber=0.06)
        first_read = bench.pages[page].read(dict(offset_idx=0, sense_idx=0))
        decode = bench.codec.decode(profile, first_read)
        if not decode.success:
            break
    ids = job_ids()

    async def run(delay):
        job_id = next(ids)
        sub = bench.submit(job_id, page, job_class=1, iter_budget=1)
        await read_in(bench, job_id)
        await bench.wait_for(lambda: bench.model.jobs[job_id].steps[-1].read_in_cycle is not None,
                             5_000, f"the read of job {job_id}")
        job = bench.model.jobs[job_id]
        last_beat = job.steps[-1].read_in_cycle
        abort = await abort_at(bench, job_id, last_beat + delay)
        await bench.wait_subs([sub], 5_000)
        return Trial(delay, job, last_beat, abort)

    # the first decode on the core also fills its schedule cache
    await run(floor)
    reference = await run(floor)
    plateau_total = reference.total

    async def classified(delay):
        trial = reference if delay == floor else await run(delay)
        trial.late = trial.total != plateau_total
        return trial
    trials = await sweep(bench, classified, floor, COARSE_STEP)

    if reference.execute < floor:
        bench.error(f"exec {reference.execute} of a failed decode, below its floor of {floor}")
    if reference.wait < 4:
        bench.error(f"wait {reference.wait}, below the four cycles of an election")
    for trial in trials:
        record = trial.job.completion
        wanted = dict(decoder=DECODER_HARD, iterations=int(decode.sweeps),
                      syndrome_weight=int(decode.syndrome_weight))
        for name, value in wanted.items():
            if record[name] != value:
                bench.error(f"delay {trial.delay}: {name} {record[name]}, expected {value}")
    check_sweep(bench, trials, "failed hard decode then abort", reference.execute)
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


async def read_done_then_abort(dut, seed, soft_attempt):
    bench = quiet_bench(dut, seed)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    if soft_attempt:
        await bench.write(block.REG_CORE_ENABLE, HARD_CORES)
    else:
        await stall_elections(bench)
    page = bench.new_page(profile)
    requests = 3 if soft_attempt else 1
    ids = job_ids()

    async def run(delay):
        job_id = next(ids)
        sub = bench.submit(job_id, page, job_class=2,
                           start_step=STEP_SOFT if soft_attempt else 0)
        job = await read_in(bench, job_id, requests)
        asked = job.steps[-1].requests[-1]["cycle"]
        abort = await abort_at(bench, job_id, asked + delay)
        await bench.wait_subs([sub], 5_000)
        record = job.steps[-1]
        # no core took the job, so the model's decode at the read's arrival never ran
        if record.decode is not None:
            bench.model.counters["hard_decodes"][0] -= 1
        trial = Trial(delay, job, record.read_in_cycle, abort)
        trial.late = trial.total != 0
        return trial

    first = SENSE_LATENCY - 2
    trials = await sweep(bench, run, first, 1)
    what = "soft attempt read then abort" if soft_attempt else "read then abort"
    check_sweep(bench, trials, what, 0)
    await bench.write(block.REG_CORE_ENABLE, 0xFF)
    await bench.finish()


@cocotb.test()
async def test_read_done_then_abort(dut):
    """A read's end and an ABORT of its job in back-to-back cycles of the job table.

    Every class mask is clear, so the job waits for a hard core once its read is in. The abort is
    swept one cycle at a time from before the packet's first beat. An abort while the read is out
    completes the job at its read-done event with nothing counted, and a later one adds the cycles
    from the read's end to the abort as wait, from the timestamp that the read-done event has just
    written. The packet's first beat cannot come before the sense time has passed, so the first
    trial is early. The test fails unless early trials at d - 1 and d and late ones at d + 1 and
    d + 2 are seen."""
    await read_done_then_abort(dut, 922, soft_attempt=False)


@cocotb.test()
async def test_soft_attempt_read_then_abort(dut):
    """The same sweep for a job that starts at the soft attempt with both soft cores offline, so
    that the three sensings end in the soft-ready state. The delay counts from the third sense
    request."""
    await read_done_then_abort(dut, 923, soft_attempt=True)


@cocotb.test()
async def test_soft_return_then_abort(dut):
    """A soft core's return of a job and an ABORT of that job in back-to-back cycles of the job
    table.

    A background job at the soft attempt decodes a heavily corrupted page with a budget of 30
    iterations, and both soft cores are drained 80 cycles after its last beat, while it runs. The
    core hands the job back at its next preemption point, and it waits with both soft cores
    offline. The abort is swept from the cycle after the drain write completes: before the return
    reaches the table it completes the job at the return, and later it finds the job waiting and
    adds the cycles from the return to the abort as wait. The return cannot come before the core's
    next preemption point, which is after the drain reaches it, so the first trial is early.
    Trials go on in steps of 8 cycles to the first late one, then fill in every cycle around the
    change, and the test fails unless early trials at d - 1 and d and late ones at d + 1 and d + 2
    are seen. A job that is still loading at the drain is cancelled in the generator instead, and
    the same rules hold for its return. Trials before the sweep fill the schedule caches of both
    soft cores."""
    bench = quiet_bench(dut, 924)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    page = bench.new_page(profile, rber=0.12)
    drain_delay = 80
    ids = job_ids()

    async def run(delay):
        job_id = next(ids)
        sub = bench.submit(job_id, page, job_class=2, start_step=STEP_SOFT, iter_budget=30)
        job = await read_in(bench, job_id, 3)
        await bench.wait_for(lambda: job.steps[-1].read_in_cycle is not None, 5_000,
                             f"the read of job {job_id}")
        last_beat = job.steps[-1].read_in_cycle
        await bench.cycles(max(0, last_beat + drain_delay - bench.cycle))
        drain = await bench.raw_apb_write(block.REG_CORE_ENABLE, HARD_CORES, after_reset=False)
        abort = await abort_at(bench, job_id, drain["cycle"] + delay)
        await bench.wait_subs([sub], 5_000)
        await bench.write(block.REG_CORE_ENABLE, 0xFF)
        await bench.cycles(50)
        return Trial(delay, job, last_beat, abort)

    # the first decodes on the soft cores also fill their schedule caches
    for _ in range(block.NUM_SOFT):
        await run(1)
    reference = await run(1)
    plateau_total = reference.total

    async def classified(delay):
        trial = reference if delay == 1 else await run(delay)
        trial.late = trial.total != plateau_total
        return trial
    trials = await sweep(bench, classified, 1, COARSE_STEP)
    if reference.execute == 0:
        bench.error("the job was not on a soft core at the drain, so nothing was returned")
    check_sweep(bench, trials, "soft return then abort", reference.execute)
    await bench.finish()


@cocotb.test()
async def test_dispatch_then_return(dut):
    """A soft dispatch and the return of the same job a few cycles apart.

    A background job at the soft attempt is dispatched to a soft core soon after its read ends.
    Both soft cores are drained at a delay swept one cycle at a time across that dispatch, and
    the job is aborted as soon as the drain write completes. A job drained before its dispatch
    waits, and its abort adds the cycles from the read's end to the abort as wait. A job drained
    just after it is cancelled in the generator or yielded by its core, and completes aborted at
    that return, with the wait from the read's end to its dispatch and nothing more. That wait is
    the same as a job's that decodes undisturbed, because the dispatch does not depend on the
    drain. The sweep runs from before the read's last beat to 12 cycles past the first dispatched
    trial, so the earliest returns after a dispatch that a drain can make are among its trials."""
    bench = quiet_bench(dut, 925)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    page = bench.new_page(profile, rber=0.12)
    ids = job_ids()

    async def soft_attempt():
        job_id = next(ids)
        sub = bench.submit(job_id, page, job_class=2, start_step=STEP_SOFT, iter_budget=30)
        job = await read_in(bench, job_id, 3)
        return sub, job

    # undisturbed jobs, which also fill the schedule caches of both soft cores
    for _ in range(block.NUM_SOFT + 1):
        sub, job = await soft_attempt()
        await bench.wait_subs([sub], 10_000)
    undisturbed = job.completion["wait_cycles"]

    async def run(delay):
        sub, job = await soft_attempt()
        asked = job.steps[-1].requests[-1]["cycle"]
        await bench.cycles(max(0, asked + delay - bench.cycle))
        drain = await bench.raw_apb_write(block.REG_CORE_ENABLE, HARD_CORES, after_reset=False)
        abort = await abort_at(bench, job.id, drain["cycle"] + 1)
        await bench.wait_subs([sub], 5_000)
        await bench.write(block.REG_CORE_ENABLE, 0xFF)
        await bench.cycles(50)
        trial = Trial(delay, job, job.steps[-1].read_in_cycle, abort)
        trial.late = trial.execute != 0
        return trial

    trials = []
    delay = SENSE_LATENCY - 2
    while len(trials) < MAX_TRIALS:
        trials.append(await run(delay))
        first = next((t for t in trials if t.late), None)
        if first is not None and delay >= first.delay + 12:
            break
        delay += 1
    else:
        bench.error(f"no dispatched trial in {MAX_TRIALS} delays")

    for trial in trials:
        record = trial.job.completion
        if record["status"] != STATUS_ABORTED:
            bench.error(f"delay {trial.delay}: status {record['status']}, expected aborted")
        if trial.late and trial.wait != undisturbed:
            bench.error(f"delay {trial.delay}: wait {trial.wait} of a job returned after its "
                        f"dispatch, an undisturbed job waits {undisturbed}")
        if not trial.late:
            # an abort while the read is out completes the job at its end with nothing counted
            low, high = block.wait_since_read(trial.last_beat, trial.abort)
            if trial.wait and not low <= trial.wait <= high:
                bench.error(f"delay {trial.delay}: wait {trial.wait} of a job drained before its "
                            f"dispatch, the abort in cycle {trial.abort} after the last beat in "
                            f"cycle {trial.last_beat} allows {low} to {high}")
    order = [trial.late for trial in trials]
    if True in order and False in order[order.index(True):]:
        bench.error(f"a job drained later was not dispatched, one drained earlier was "
                    f"({[(t.delay, t.execute) for t in trials]})")
    if order.count(False) >= 2 and order.count(True) >= 12:
        bench.cover["soft dispatch then return of the same job, swept"] += 1
    bench.log.info("dispatch then return: undisturbed wait %d, %s", undisturbed,
                   [(t.delay, t.abort - t.last_beat, t.wait, t.execute) for t in trials])
    await bench.finish()



# a part that carries into the high halves of the totals
LONG_PART = (1 << 16) + 300
HOST_ONLY = 0x1


@cocotb.test()
async def test_totals_past_sixteen_bits(dut):
    """Wait and execution parts of more than 2^16 cycles, which the totals add in two halves.

    Every class mask allows host work only. A background job waits and is aborted LONG_PART
    cycles after its read's last beat, so its wait is the cycles from the read's end to the
    abort. A host job decodes beside it with the write responses held for LONG_PART cycles after
    its first data write, so its execution covers that hold."""
    bench = quiet_bench(dut, 926)
    bench.max_cycles = 2 * LONG_PART
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    await bench.load_sched(block.SCHED_WORD0_RESET, block.sched_word1([HOST_ONLY] * 8))
    responses = bench.ram.b_channel
    responses.clear_pause_generator()
    responses.pause = True

    waiting = bench.submit(1, bench.new_page(profile), job_class=2)
    decoding = bench.submit(2, bench.new_page(profile, rber=0.002))
    background = await read_in(bench, 1)
    await bench.wait_for(lambda: background.steps[-1].read_in_cycle is not None, 5_000,
                         "the read of job 1")
    await bench.wait_for(lambda: 2 in bench.model.jobs and bench.model.jobs[2].outputs and
                         bench.model.jobs[2].outputs[-1].first_aw_cycle is not None, 20_000,
                         "the first data write of job 2")
    host = bench.model.jobs[2]

    last_beat = background.steps[-1].read_in_cycle
    abort = await abort_at(bench, 1, last_beat + LONG_PART)
    await bench.wait_subs([waiting], 5_000)
    # no core took job 1, so the model's decode at the read's arrival never ran
    if background.steps[-1].decode is not None:
        bench.model.counters["hard_decodes"][0] -= 1
    record = background.completion
    low, high = block.wait_since_read(last_beat, abort)
    if record["status"] != STATUS_ABORTED or record["exec_cycles"] or \
            not low <= record["wait_cycles"] <= high:
        bench.error(f"job 1 aborted {abort - last_beat} cycles after its read's last beat: status "
                    f"{record['status']}, wait {record['wait_cycles']}, exec "
                    f"{record['exec_cycles']}, expected aborted with a wait of {low} to {high} "
                    f"and no execution")

    await bench.cycles(max(0, host.outputs[-1].first_aw_cycle + LONG_PART - bench.cycle))
    responses.pause = False
    bench.set_axi_pause(bench.axi_pause)
    await bench.wait_subs([decoding], 5_000)
    held = host.outputs[-1].last_b_cycle - host.outputs[-1].first_aw_cycle
    if host.completion["status"] != STATUS_OK or host.completion["exec_cycles"] < held:
        bench.error(f"job 2 with its write responses held for {held} cycles: status "
                    f"{host.completion['status']}, exec {host.completion['exec_cycles']}, "
                    f"expected ok with an execution of at least {held}")
    bench.log.info("job 1 wait %d for an abort %d cycles after its read's last beat; job 2 exec "
                   "%d with its write responses held %d cycles", record["wait_cycles"],
                   abort - last_beat, host.completion["exec_cycles"], held)
    await bench.finish()
