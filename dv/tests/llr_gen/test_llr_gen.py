import cocotb

from llr_gen_env import CODES, SLOTS, LlrGenBench, words_of

# cycles a host load may lose to the cancel of a background load
CANCEL_CYCLES = 6

# watchdog of one load under heavy backpressure
LOAD_LIMIT = 20_000


async def bench_for(dut, name, **options):
    bench = LlrGenBench(dut, name, **options)
    await bench.start()
    return bench


def bound(load):
    """Load time of the LLR generator specification, launch to last column, every port ready."""
    words = words_of(load.z, load.nb)
    if load.three_sense:
        return max(load.nb + 9, 3 * words + 8)
    return max(load.nb, words) + 7


@cocotb.test()
async def test_reset_state(dut):
    """No port takes or offers a transfer in reset, and the generator is idle after it."""
    bench = await bench_for(dut, "reset_state")
    await bench.cycles(4)
    for name in ("return_valid", "sb_req_valid", "load_valid", "cancel_valid", "pending"):
        if bench.sample(name):
            bench.error(f"{name} set after reset")
    if not bench.sample("launch_ready"):
        bench.error("launch_ready low after reset")
    bench.check()


@cocotb.test()
async def test_load_times(dut):
    """One-sense and three-sense loads of the shipped codes with every port always ready."""
    bench = await bench_for(dut, "load_times")
    job = 0
    table = []
    for key, name in (((0, 0), "production"), ((1, 0), "Z = 128"), ((2, 0), "Z = 64")):
        for three in (False, True):
            load = bench.launch(job, job % 2, 0, host=True, three_sense=three, profile=key[0],
                                bank=key[1], llr_map=job % 8)
            job += 1
            await bench.wait_load(load, LOAD_LIMIT)
            await bench.cycles(4)
            if load.done_at is None:
                bench.error(f"{load} did not complete")
                continue
            streaming = load.done_at - load.first_beat_at + 1
            table.append((name, "three" if three else "one", load.load_cycles,
                          load.first_beat_at - load.launched_at, streaming))
            if load.load_cycles > bound(load):
                bench.error(f"{load} took {load.load_cycles} cycles, bound {bound(load)}")
            if not three and streaming != load.nb:
                bench.error(f"{load} streamed {load.nb} columns in {streaming} cycles")
    for name, senses, total, first, streaming in table:
        bench.info(f"load time {name} {senses}-sense: {total} cycles from launch to last beat, "
                   f"first beat after {first}, {streaming} cycles of columns")
    bench.check()


@cocotb.test()
async def test_every_code(dut):
    """Every profile bank, both kinds of load, every map, under random stalls."""
    bench = await bench_for(dut, "every_code", sb_ready_rate=0.7, load_ready_rate=0.7,
                            return_ready_rate=0.5, first_beat_hold=20)
    job = 0
    for (profile, bank) in CODES:
        for three in (False, True):
            core, ctx = job % 2, (job // 2) % 2
            load = bench.launch(job, core, ctx, host=bool(job % 3), three_sense=three,
                                profile=profile, bank=bank, llr_bank=job % 2,
                                llr_map=(job // 2) % 8)
            job += 1
            await bench.wait_load(load, LOAD_LIMIT)
    await bench.cycles(10)
    bench.check()


@cocotb.test()
async def test_same_slot_three_times(dut):
    """Three sensings of one slot give patterns 0 and 7 only, on every lane."""
    bench = await bench_for(dut, "same_slot")
    slot = bench.rng.randrange(SLOTS)
    load = bench.launch(1, 1, 1, host=False, three_sense=True, profile=0, bank=0, llr_map=5,
                        slots=[slot, slot, slot])
    await bench.wait_load(load, LOAD_LIMIT)
    await bench.cycles(4)
    bench.check()


async def preempt(dut, name, host_three_sense):
    bench = await bench_for(dut, name)
    background = bench.launch(10, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: background.columns >= 20, 2000, "20 background columns")
    host = bench.launch(11, 1, 0, host=True, three_sense=host_three_sense, profile=0, bank=0)
    await bench.wait_load(host, LOAD_LIMIT)
    await bench.wait_load(background, LOAD_LIMIT)
    await bench.cycles(4)
    if background.cancelled_at is None or background.returned_at is None:
        bench.error(f"{background} was not cancelled and returned")
    elif not background.cancelled_at < background.returned_at:
        bench.error("the return came before the cancel")
    if host.done_at is None:
        bench.error(f"{host} did not complete")
    else:
        wait = host.first_beat_at - host.launched_at
        bench.info(f"host first beat {wait} cycles after its launch, load "
                   f"{host.load_cycles} cycles")
        if host.load_cycles > bound(host) + CANCEL_CYCLES:
            bench.error(f"preempting {host} took {host.load_cycles} cycles")
    bench.check()


@cocotb.test()
async def test_host_preempts_background(dut):
    """A host launch cancels the streaming background load, which goes back to the table."""
    await preempt(dut, "preempt", False)


@cocotb.test()
async def test_soft_attempt_preempts_background(dut):
    """A host soft-attempt load cancels a background load and still meets its load time."""
    await preempt(dut, "preempt_three", True)


@cocotb.test()
async def test_host_behind_host(dut):
    """A host launch waits for a host load and cancels nothing."""
    bench = await bench_for(dut, "host_behind_host")
    first = bench.launch(20, 0, 0, host=True, profile=1, bank=0)
    await bench.wait_until(lambda: first.columns >= 10, 2000, "10 columns")
    second = bench.launch(21, 0, 1, host=True, three_sense=True, profile=0, bank=0)
    await bench.wait_load(second, LOAD_LIMIT)
    await bench.cycles(4)
    if bench.cancels or bench.returns:
        bench.error(f"cancels {bench.cancels} or returns {bench.returns} between host loads")
    if not first.done_at < second.first_beat_at:
        bench.error("the second host load began before the first ended")
    bench.check()


@cocotb.test()
async def test_priority_order(dut):
    """Queued host launches go first, then background ones, each class in arrival order."""
    bench = await bench_for(dut, "priority")
    running = bench.launch(30, 0, 0, host=True, profile=2, bank=0)
    await bench.wait_until(lambda: running.columns >= 5, 2000, "5 columns")
    bench.hold_core(0, False)
    first_background = bench.launch(31, 1, 0, host=False, profile=3, bank=0)
    second_background = bench.launch(32, 1, 1, host=False, profile=1, bank=1)
    host = bench.launch(33, 0, 1, host=True, profile=2, bank=1)
    await bench.wait_until(lambda: not bench.launch_queue, 100, "launches taken")
    await bench.cycles(20)
    bench.hold_core(0, None)
    for load in (running, first_background, second_background, host):
        await bench.wait_load(load, LOAD_LIMIT)
    loads = (running, first_background, second_background, host)
    unloaded = [load.job for load in loads if load.first_beat_at is None]
    assert not unloaded, f"jobs {unloaded} sent no column"
    order = sorted(loads, key=lambda load: load.first_beat_at)
    expected = [running, host, first_background, second_background]
    if order != expected:
        bench.error(f"loads began in the order {[load.job for load in order]}, expected "
                    f"{[load.job for load in expected]}")
    bench.check()


@cocotb.test()
async def test_cancel_queued(dut):
    """A queued launch is dropped and returned without a cancel pulse; repeats do nothing."""
    bench = await bench_for(dut, "cancel_queued")
    running = bench.launch(40, 0, 0, host=True, three_sense=True, profile=0, bank=0)
    queued = bench.launch(41, 1, 1, host=False, profile=0, bank=0)
    await bench.wait_until(lambda: running.columns >= 5, 2000, "5 columns")
    bench.cancel(1, 1)
    bench.cancel(1, 1)
    bench.cancel(1, 0)
    await bench.wait_load(queued, 200)
    bench.cancel(1, 1)
    await bench.wait_load(running, LOAD_LIMIT)
    await bench.cycles(10)
    if queued.returned_at is None or queued.columns:
        bench.error(f"{queued} was not returned before its load")
    if bench.cancels:
        bench.error(f"cancel pulses {bench.cancels} for a launch that sent no beat")
    if running.done_at is None:
        bench.error(f"{running} did not complete")
    bench.check()


@cocotb.test()
async def test_cancel_loading(dut):
    """A cancel request stops the load: one cancel pulse, then the return; the next load runs."""
    bench = await bench_for(dut, "cancel_loading", sb_ready_rate=0.8, load_ready_rate=0.8)
    victim = bench.launch(50, 1, 0, host=True, three_sense=True, profile=1, bank=0)
    after = bench.launch(51, 0, 1, host=False, profile=0, bank=1)
    await bench.wait_until(lambda: victim.columns >= 30, 4000, "30 columns")
    bench.cancel(1, 0)
    bench.cancel(1, 0)
    await bench.wait_load(victim, 500)
    bench.cancel(1, 0)
    await bench.wait_load(after, LOAD_LIMIT)
    await bench.cycles(10)
    if victim.returned_at is None or victim.cancelled_at is None:
        bench.error(f"{victim} was not cancelled and returned")
    if len(bench.cancels) != 1:
        bench.error(f"{len(bench.cancels)} cancel pulses, expected one")
    if after.done_at is None:
        bench.error(f"{after} did not complete")
    bench.check()


@cocotb.test()
async def test_cancel_held_beat(dut):
    """A beat offered to a core that holds load_ready low stays offered through a cancel."""
    bench = await bench_for(dut, "cancel_held_beat")
    background = bench.launch(60, 0, 1, host=False, profile=2, bank=0)
    await bench.wait_until(lambda: background.columns >= 7, 2000, "7 columns")
    bench.hold_core(0, False)
    await bench.cycles(5)
    held_columns = background.columns
    host = bench.launch(61, 1, 1, host=True, profile=0, bank=0)
    await bench.cycles(60)
    if background.cancelled_at is not None or background.returned_at is not None:
        bench.error("the cancel went out while a beat was still offered")
    bench.hold_core(0, None)
    await bench.wait_load(host, LOAD_LIMIT)
    await bench.wait_load(background, LOAD_LIMIT)
    await bench.cycles(4)
    if background.returned_at is None or background.columns != held_columns + 1:
        bench.error(f"{background} took {background.columns} beats, expected "
                    f"{held_columns + 1} and a return")
    bench.check()


def expect_put_back(bench, background, host):
    """The background load was put back for the host load and completed after it, with no return
    and no cancel pulse."""
    if background.put_backs == 0:
        bench.error(f"{background} was not put back for {host}")
    if background.returned_at is not None or background.done_at is None:
        bench.error(f"{background}, put back, did not complete")
    elif host.done_at is None or not host.done_at < background.first_beat_at:
        bench.error(f"{background} sent a column before {host} ended")
    pulses = [cancel for cancel in bench.cancels
              if cancel[0] >= background.launched_at and cancel[1:] == background.key]
    if pulses:
        bench.error(f"cancel pulses {pulses} for a load put back")


@cocotb.test()
async def test_put_back_while_reads_wait(dut):
    """A background load whose reads wait when a host launch arrives is put back: no cancel pulse,
    no return, and it loads again after the host load."""
    bench = await bench_for(dut, "put_back_reads_wait")
    bench.hold_reads(False)
    background = bench.launch(70, 1, 1, host=False, three_sense=True, profile=1, bank=1)
    await bench.cycles(10)
    host = bench.launch(71, 0, 0, host=True, profile=3, bank=1)
    await bench.cycles(10)
    bench.hold_reads(None)
    await bench.wait_load(host, LOAD_LIMIT)
    await bench.wait_load(background, LOAD_LIMIT)
    await bench.cycles(4)
    expect_put_back(bench, background, host)
    bench.check()


async def cancelled_for_host(bench, job, core, ctx, host_job, host_key):
    """A background soft attempt of the production profile, cancelled by a host launch after 20
    columns; returns the host load, which has ended."""
    background = bench.launch(job, core, ctx, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: background.columns >= 20, 2000, "20 background columns")
    host = bench.launch(host_job, *host_key, host=True, profile=0, bank=0)
    await bench.wait_load(background, LOAD_LIMIT)
    await bench.wait_load(host, LOAD_LIMIT)
    if background.cancelled_at is None or background.returned_at is None:
        bench.error(f"{background} was not cancelled for the host launch")
    return background


def expect_kept(bench, background, host):
    """The background load finished with no cancel, and the host load began after it."""
    if background.done_at is None or background.returned_at is not None:
        bench.error(f"{background}, kept, did not finish its load")
    elif host.first_beat_at is None or not background.done_at < host.first_beat_at:
        bench.error(f"{host} did not wait for the kept {background}")


@cocotb.test()
async def test_kept_background_load(dut):
    """A job cancelled once for a host launch keeps its next load while a host launch waits, and
    the finished load clears its mark, so the load after it can be cancelled again."""
    bench = await bench_for(dut, "kept_background_load")
    await cancelled_for_host(bench, 90, 0, 0, 91, (1, 0))

    again = bench.launch(90, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: again.columns >= 20, 2000, "20 columns of the second load")
    waiting = bench.launch(92, 1, 0, host=True, three_sense=True, profile=0, bank=0)
    await bench.wait_load(again, LOAD_LIMIT)
    await bench.wait_load(waiting, LOAD_LIMIT)
    expect_kept(bench, again, waiting)

    await cancelled_for_host(bench, 90, 1, 1, 93, (0, 1))
    await bench.cycles(4)
    if len(bench.cancels) != 2:
        bench.error(f"{len(bench.cancels)} cancel pulses, expected two")
    bench.check()


@cocotb.test()
async def test_marks_of_cancel_requests(dut):
    """A load cancelled by a cancel request marks its job, a launch dropped while queued does
    not, and a cancel request still stops a kept load."""
    bench = await bench_for(dut, "marks_of_cancel_requests")
    victim = bench.launch(100, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: victim.columns >= 20, 2000, "20 columns")
    bench.cancel(0, 0)
    await bench.wait_load(victim, 500)

    running = bench.launch(102, 1, 0, host=True, three_sense=True, profile=0, bank=0)
    queued = bench.launch(101, 0, 1, host=False, profile=0, bank=0)
    await bench.wait_until(lambda: running.columns >= 5, 2000, "5 columns")
    bench.cancel(0, 1)
    await bench.wait_load(queued, 200)
    await bench.wait_load(running, LOAD_LIMIT)
    if queued.returned_at is None or queued.started:
        bench.error(f"{queued} was not dropped before its load")

    kept = bench.launch(100, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: kept.columns >= 20, 2000, "20 columns of the kept load")
    host = bench.launch(103, 1, 0, host=True, profile=0, bank=0)
    await bench.wait_load(kept, LOAD_LIMIT)
    await bench.wait_load(host, LOAD_LIMIT)
    expect_kept(bench, kept, host)

    await cancelled_for_host(bench, 101, 0, 1, 104, (1, 1))

    stopped = bench.launch(101, 1, 0, host=False, profile=0, bank=0)
    await bench.wait_until(lambda: stopped.columns >= 20, 2000, "20 columns of the last load")
    bench.cancel(1, 0)
    await bench.wait_load(stopped, 500)
    if stopped.cancelled_at is None or stopped.returned_at is None:
        bench.error(f"the cancel request did not stop the kept {stopped}")
    await bench.cycles(4)
    bench.check()


async def mark_job(bench, job, core, ctx):
    """Set the mark of a job by a cancel request after five columns of a background load."""
    marked = bench.launch(job, core, ctx, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: marked.columns >= 5, 2000, "5 columns")
    bench.cancel(core, ctx)
    await bench.wait_load(marked, 500)
    await bench.cycles(4)


async def host_at_offset(bench, job, offset, kept, host_three):
    """A background soft attempt of the production profile on core 0 context 0 and a host load on
    core 1 launched offset cycles after it, every port ready; returns both, ended."""
    if kept:
        await mark_job(bench, job, 0, 0)
    background = bench.launch(job, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: background.launched_at is not None, 100, "the launch")
    await bench.cycles(offset)
    host = bench.launch(job + 1, 1, 0, host=True, three_sense=host_three, profile=0, bank=0)
    await bench.wait_load(background, LOAD_LIMIT)
    await bench.wait_load(host, LOAD_LIMIT)
    await bench.cycles(4)
    if background.kept != kept:
        bench.error(f"{background}: kept {background.kept}, expected {kept}")
    return background, host


@cocotb.test()
async def test_host_behind_kept_load(dut):
    """Host launches at every cycle of the opening of a kept background soft attempt: before its
    column 0 is picked the load is put back, after it the host load waits for the rest of it. The
    longest host load gives the production load times behind a kept load."""
    bench = await bench_for(dut, "host_behind_kept_load")
    job = 0
    for host_three in (False, True):
        longest = None
        put_back_longest = 0
        seen = set()
        for offset in range(3, 16):
            background, host = await host_at_offset(bench, job, offset, True, host_three)
            job += 2
            if host.done_at is None or background.done_at is None:
                bench.error(f"{background} or {host} did not complete")
                continue
            if background.put_backs:
                seen.add("put back")
                expect_put_back(bench, background, host)
                limit = bound(host) + CANCEL_CYCLES
                put_back_longest = max(put_back_longest, host.load_cycles)
            else:
                seen.add("kept")
                expect_kept(bench, background, host)
                limit = background.launched_at + bound(background) - host.launched_at + bound(host)
            if host.load_cycles > limit:
                bench.error(f"{host} at offset {offset} took {host.load_cycles} cycles, "
                            f"bound {limit}")
            if longest is None or host.load_cycles > longest[0]:
                longest = (host.load_cycles, offset)
        if seen != {"put back", "kept"}:
            bench.error(f"outcomes {sorted(seen)}, expected both a put-back and a kept load")
        if longest is not None:
            bench.info(f"{'three' if host_three else 'one'}-sense host load behind a kept soft "
                       f"attempt: longest {longest[0]} cycles, host launch {longest[1]} cycles "
                       f"after the background launch; {put_back_longest} cycles at most behind a "
                       f"put-back")
    bench.check()


@cocotb.test()
async def test_put_back_boundary(dut):
    """Host launches at every cycle of the opening of a background load that is not kept: a load
    that offered no column by the second cycle after the host launch is put back, one that did is
    cancelled after the core took the offered column. Nothing of a load put back reaches the
    core, not even a column 0 picked in the cycle in which the put-back begins."""
    bench = await bench_for(dut, "put_back_boundary")
    job = 60
    seen = set()
    for offset in range(3, 16):
        background, host = await host_at_offset(bench, job, offset, False, False)
        job += 2
        if background.put_backs:
            seen.add("put back")
            expect_put_back(bench, background, host)
        else:
            seen.add("cancelled")
            if background.returned_at is None or background.cancelled_at is None or \
                    background.columns == 0:
                bench.error(f"{background}, opened, was not cancelled after a column")
    if seen != {"put back", "cancelled"}:
        bench.error(f"outcomes {sorted(seen)}, expected both a put-back and a cancel")
    bench.check()


async def put_back_at_column_0(bench, job, host_job, kept):
    """A background soft attempt of the production profile on core 0 context 0, held at column 0
    by the core, meets a host launch on core 1 and is put back; the core is released once the host
    load ended, and the background load completes."""
    bench.hold_core(0, False)
    background = bench.launch(job, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.cycles(60)
    if not background.started or background.offered_at is not None:
        bench.error(f"{background} did not wait at column 0")
    host = bench.launch(host_job, 1, 0, host=True, three_sense=True, profile=0, bank=0)
    await bench.wait_load(host, LOAD_LIMIT)
    await bench.cycles(30)
    if background.finished:
        bench.error(f"{background} ended while its core held load_ready low")
    if not bench.sample("pending") & 1:
        bench.error(f"pending low for {background}, put back")
    bench.hold_core(0, None)
    await bench.wait_load(background, LOAD_LIMIT)
    await bench.cycles(4)
    if background.kept != kept:
        bench.error(f"{background}: kept {background.kept}, expected {kept}")
    expect_put_back(bench, background, host)
    if host.done_at is not None and host.load_cycles > bound(host) + CANCEL_CYCLES:
        bench.error(f"{host} took {host.load_cycles} cycles behind a put-back")
    if len(background.spans) != 2:
        bench.error(f"{background} started {len(background.spans)} times, expected two")
    return background


@cocotb.test()
async def test_put_back_held_at_column_0(dut):
    """A background load whose core holds load_ready low at column 0 is put back for a host launch
    and completes later. A put-back load then dropped while queued leaves its mark clear, so its
    next load is cancelled for a host launch."""
    bench = await bench_for(dut, "put_back_column_0")
    await put_back_at_column_0(bench, 30, 31, False)

    bench.hold_core(0, False)
    dropped = bench.launch(32, 0, 1, host=False, three_sense=True, profile=0, bank=0)
    await bench.cycles(40)
    host = bench.launch(33, 1, 0, host=True, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: host.first_beat_at is not None, 500, "the host load")
    bench.cancel(0, 1)
    await bench.wait_load(dropped, 200)
    await bench.wait_load(host, LOAD_LIMIT)
    bench.hold_core(0, None)
    if dropped.returned_at is None or dropped.put_backs != 1 or dropped.started is False:
        bench.error(f"{dropped} was not put back and then dropped")
    if 32 in bench.marks:
        bench.error("the model marked a job dropped while queued")
    await bench.cycles(4)
    await cancelled_for_host(bench, 32, 0, 1, 34, (1, 1))
    if len(bench.cancels) != 1:
        bench.error(f"cancel pulses {bench.cancels}, expected one")
    bench.check()


@cocotb.test()
async def test_put_back_kept_held_at_column_0(dut):
    """A kept background load held at column 0 is put back for a host launch, stays kept, and a
    host launch after it opened waits for it."""
    bench = await bench_for(dut, "put_back_kept_column_0")
    await mark_job(bench, 40, 0, 0)
    background = await put_back_at_column_0(bench, 40, 41, True)
    if 40 in bench.marks:
        bench.error("the finished load left its mark in the model")

    await mark_job(bench, 42, 0, 0)
    again = bench.launch(42, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    bench.hold_core(0, False)
    await bench.cycles(40)
    first = bench.launch(43, 1, 0, host=True, profile=0, bank=0)
    await bench.wait_load(first, LOAD_LIMIT)
    bench.hold_core(0, None)
    await bench.wait_until(lambda: again.columns >= 20, 2000, "20 columns after the put-back")
    second = bench.launch(44, 1, 1, host=True, profile=0, bank=0)
    await bench.wait_load(again, LOAD_LIMIT)
    await bench.wait_load(second, LOAD_LIMIT)
    await bench.cycles(4)
    if again.put_backs != 1:
        bench.error(f"{again} was put back {again.put_backs} times, expected once")
    expect_kept(bench, again, second)
    if len(bench.cancels) != 2 or background.returned_at is not None:
        bench.error(f"cancel pulses {bench.cancels}, expected those of the two cancel requests")
    bench.check()


@cocotb.test()
async def test_cancel_request_during_put_back(dut):
    """A cancel request for a load being put back returns it without a cancel pulse and marks its
    job; one for the host launch drops that launch, and the load put back starts again."""
    bench = await bench_for(dut, "cancel_during_put_back")
    bench.hold_reads(False)
    background = bench.launch(50, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.cycles(5)
    host = bench.launch(51, 1, 0, host=True, profile=0, bank=0)
    await bench.cycles(5)
    bench.cancel(0, 0)
    await bench.cycles(5)
    bench.hold_reads(None)
    await bench.wait_load(background, 100)
    await bench.wait_load(host, LOAD_LIMIT)
    if background.put_backs != 1 or background.returned_at is None or background.columns:
        bench.error(f"{background} was not returned from its put-back")
    if 50 not in bench.marks:
        bench.error("the model did not mark a job returned from the engine")
    await bench.cycles(4)

    # the mark was set, so the next load is kept
    kept = bench.launch(50, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    await bench.wait_until(lambda: kept.columns >= 20, 2000, "20 columns of the kept load")
    waiting = bench.launch(52, 1, 0, host=True, profile=0, bank=0)
    await bench.wait_load(kept, LOAD_LIMIT)
    await bench.wait_load(waiting, LOAD_LIMIT)
    expect_kept(bench, kept, waiting)

    bench.hold_reads(False)
    restarted = bench.launch(53, 0, 1, host=False, profile=0, bank=0)
    await bench.cycles(5)
    dropped = bench.launch(54, 1, 1, host=True, profile=0, bank=0)
    await bench.cycles(5)
    bench.cancel(1, 1)
    await bench.wait_load(dropped, 100)
    await bench.cycles(5)
    bench.hold_reads(None)
    await bench.wait_load(restarted, LOAD_LIMIT)
    await bench.cycles(4)
    if restarted.put_backs != 1 or restarted.done_at is None or restarted.returned_at is not None:
        bench.error(f"{restarted} was not put back and completed")
    if dropped.returned_at is None or dropped.started:
        bench.error(f"{dropped} was not dropped while queued")
    if bench.cancels:
        bench.error(f"cancel pulses {bench.cancels}, expected none")
    bench.check()


@cocotb.test()
async def test_column_0_held_when_host_arrives(dut):
    """A column 0 already offered when a host launch arrives opens the load: one not kept is
    cancelled once the core takes that column, with a pulse and a return, and a kept one goes on
    while the host launch waits."""
    bench = await bench_for(dut, "column_0_held")
    for job, kept in ((60, False), (62, True)):
        if kept:
            await mark_job(bench, job, 0, 0)
        bench.hold_at_first_column(0)
        background = bench.launch(job, 0, 0, host=False, three_sense=True, profile=0, bank=0)
        await bench.wait_until(lambda: background.offered_at is not None, 500, "column 0 offered")
        host = bench.launch(job + 1, 1, 0, host=True, profile=0, bank=0)
        await bench.cycles(40)
        if background.finished or host.first_beat_at is not None:
            bench.error(f"{background} or {host} went on while column 0 waited")
        bench.hold_core(0, None)
        await bench.wait_load(background, LOAD_LIMIT)
        await bench.wait_load(host, LOAD_LIMIT)
        await bench.cycles(4)
        if background.put_backs:
            bench.error(f"{background}, opened, was put back")
        if kept:
            expect_kept(bench, background, host)
        elif background.returned_at is None or background.columns != 1 or \
                background.cancelled_at is None:
            bench.error(f"{background} took {background.columns} columns, expected one, a "
                        f"cancel pulse and a return")
    bench.check()


@cocotb.test()
async def test_random_relaunch(dut):
    """Random launches, returned jobs launched again, cancels and stalls, so that marks are set,
    kept and cleared against the rules of the generator."""
    bench = await bench_for(dut, "random_relaunch", sb_ready_rate=0.8, load_ready_rate=0.85,
                            return_ready_rate=0.6, first_beat_hold=10)
    rng = bench.rng
    keys = list(CODES)
    jobs = {}
    for job in range(24):
        jobs[job] = (rng.random() < 0.35, rng.choice(keys))
    for _ in range(90):
        await bench.wait_until(lambda: any(bench.free_context(key) for key in bench.contexts),
                               LOAD_LIMIT, "a free context")
        live = {load.job for load in bench.loads if not load.finished}
        job = rng.choice([job for job in jobs if job not in live])
        # a marked job goes again more often than chance, so kept loads meet host launches
        marked = [job for job in bench.marks if job not in live]
        if marked and rng.random() < 0.5:
            job = rng.choice(sorted(marked))
        host, (profile, bank) = jobs[job]
        key = rng.choice([key for key in bench.contexts if bench.free_context(key)])
        load = bench.launch(job, key[0], key[1], host=host, three_sense=rng.random() < 0.5,
                            profile=profile, bank=bank, llr_bank=rng.getrandbits(1),
                            llr_map=rng.getrandbits(3))
        await bench.cycles(rng.randint(0, 60))
        if rng.random() < 0.1:
            bench.cancel(rng.getrandbits(1), rng.getrandbits(1))
    await bench.wait_all(LOAD_LIMIT)
    await bench.cycles(10)
    done = sum(load.done_at is not None for load in bench.loads)
    kept = [load for load in bench.loads if load.kept]
    passed = [load for load in kept if load.host_behind]
    put_back = [load for load in bench.loads if load.put_backs]
    bench.info(f"{done} loads completed, {len(bench.returns)} returned, {len(kept)} kept, "
               f"{len(passed)} of them with a host launch behind, {len(put_back)} put back, "
               f"{len(bench.cancels)} cancel pulses")
    if not passed:
        bench.error("no kept load met a host launch")
    if not put_back:
        bench.error("no load was put back")
    bench.check()


@cocotb.test()
async def test_random_traffic(dut):
    """Random launches, cancels and stalls on every port, against the rules of the generator."""
    bench = await bench_for(dut, "random_traffic", sb_ready_rate=0.75, load_ready_rate=0.8,
                            return_ready_rate=0.6, first_beat_hold=30)
    rng = bench.rng
    keys = list(CODES)
    for job in range(80):
        await bench.wait_until(lambda: any(bench.free_context(key) for key in bench.contexts),
                               LOAD_LIMIT, "a free context")
        key = rng.choice([key for key in bench.contexts if bench.free_context(key)])
        profile, bank = rng.choice(keys)
        bench.launch(job, key[0], key[1], host=rng.random() < 0.4,
                     three_sense=rng.random() < 0.4, profile=profile, bank=bank,
                     llr_bank=rng.getrandbits(1), llr_map=rng.getrandbits(3))
        await bench.cycles(rng.randint(0, 120))
        if rng.random() < 0.25:
            bench.cancel(rng.getrandbits(1), rng.getrandbits(1))
    await bench.wait_all(LOAD_LIMIT)
    await bench.cycles(10)
    done = sum(load.done_at is not None for load in bench.loads)
    bench.info(f"{done} loads completed, {len(bench.returns)} returned, "
               f"{len(bench.cancels)} cancel pulses, {bench.reads} reads")
    bench.check()


@cocotb.test()
async def test_reset_mid_load(dut):
    """A reset in mid-load leaves nothing behind, and the next loads are correct."""
    bench = await bench_for(dut, "reset_mid_load", sb_ready_rate=0.8, load_ready_rate=0.8)
    first = bench.launch(80, 0, 0, host=False, three_sense=True, profile=0, bank=0)
    bench.launch(81, 1, 1, host=False, profile=1, bank=0)
    await bench.wait_until(lambda: first.columns >= 15, 4000, "15 columns")
    await bench.reset()
    await bench.cycles(3)
    if bench.sample("pending") or bench.sample("return_valid") or bench.sample("load_valid"):
        bench.error("state left after the reset")
    loads = [bench.launch(82, 0, 0, host=True, profile=0, bank=0),
             bench.launch(83, 1, 1, host=False, three_sense=True, profile=2, bank=1)]
    for load in loads:
        await bench.wait_load(load, LOAD_LIMIT)
    await bench.cycles(4)
    bench.check()
