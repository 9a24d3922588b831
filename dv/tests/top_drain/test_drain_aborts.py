import cocotb

from kyl_model import block
from kyl_model.nand import Fault, Packet

import codes
from drain_env import (CTX_RUNNING, CTX_SUSPENDED, FIRST_SOFT, STEP_SOFT, DrainBench,
                       find_context, setup_pool, soft_page, wait_context)

ONLY_SOFT0 = 0xFF & ~(1 << (FIRST_SOFT + 1))
REREAD_OFFSET = 12


def hold_where(bench, predicate):
    """Hold every packet whose request satisfies predicate, on top of the page faults."""
    page_faults = bench.faults_of

    def faults(request):
        found = list(page_faults(request))
        if predicate(request):
            found.append(Fault("hold"))
        return found
    bench.seq_model.fault_for = faults


def stale_copy(bench, request, bits_from):
    """A packet of an earlier request of the same slot, which ingest must drop by its tag."""
    tag = block.BEAT_TAG.pack(epoch=request["epoch"], seq=(request["seq"] - 1) & 0xF,
                              slot=request["slot"], sense_idx=request["sense_idx"])
    beats = [(word, tag, last) for word, _, last in bits_from.beats]
    packet = Packet(request, beats, request["die"] % bench.seq_model.channels, bench.cycle,
                    kind="stale")
    bench.seq_model.inject(packet, drops=(len(beats), len(beats)))


async def abort(bench, job):
    await bench.write(block.REG_ABORT, job)


@cocotb.test()
async def test_abort_waiting_for_reread(dut):
    """A job aborted while its re-read is outstanding completes aborted once the packet ends;
    a later copy of that packet is dropped and counted."""
    bench = DrainBench(dut, 631, max_cycles=80_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("mid")
    await setup_pool(bench, {0: profile}, retry={1: [REREAD_OFFSET]})
    hold_where(bench, lambda r: r["job"] == 1 and r["offset_idx"] == REREAD_OFFSET)
    sub = bench.submit(1, soft_page(bench, soft_ok=False), job_class=1, retry_list=1)
    await bench.wait_for(lambda: bench.seq_model.held, 40_000, "the re-read request")
    held = bench.seq_model.held[0]
    await abort(bench, 1)
    await bench.cycles(200)
    if sub.get("completed"):
        bench.error("the job completed before the packet it requested ended")
    bench.seq_model.release()
    await bench.wait_subs([sub], 10_000)
    stale_copy(bench, held.request, held)
    await bench.finish()


@cocotb.test()
async def test_abort_while_gathering(dut):
    """A job aborted while its soft attempt gathers three slots completes aborted, gives its
    slots back, and sensing data tagged for it afterwards is dropped."""
    bench = DrainBench(dut, 632, max_cycles=120_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile})
    fillers = list(range(10, 72))
    hold_where(bench, lambda r: r["job"] in fillers)
    subs = [bench.submit(job, bench.new_page(profile, rber=0.002), job_class=0)
            for job in fillers]
    await bench.wait_for(lambda: len(bench.seq_model.held) == len(fillers), 40_000,
                         "62 slots to be held")
    sub = bench.submit(1, soft_page(bench, soft_ok=False), job_class=0)
    await bench.wait_for(lambda: bench.model.jobs.get(1) is not None and
                         bench.model.jobs[1].step == STEP_SOFT, 40_000,
                         "the job to reach the soft attempt")
    start = bench.cycle
    while True:
        status = await bench.read(block.REG_SLOT_STATUS, check=False)
        if status is not None and status & 0x7F == 0:
            break
        if bench.cycle - start > 20_000:
            bench.error(f"SLOT_STATUS still reads {status & 0x7F} free slots 20,000 cycles after "
                        f"the job reached the soft attempt")
            break
        await bench.cycles(40)
    requested = [r for r in bench.seq_model.requests if r["job"] == 1 and r["offset_idx"] == 0
                 and r["transfer_only"] == 0]
    if requested:
        bench.log.info("%d sensings were requested before all three slots were held",
                       len(requested))
    first = next(r for r in bench.seq_model.requests if r["job"] == 1)
    await abort(bench, 1)
    aborted = bench.cycle
    await bench.wait_for(lambda: sub.get("completed") or bench.cycle - aborted > 3000, 4000,
                         "the aborted job")
    if not sub.get("completed"):
        bench.error(f"job 1, aborted while its soft attempt gathered slots and with every "
                    f"sensing it had requested ended, had not completed 3,000 cycles later: "
                    f"{bench.describe(bench.model.jobs[1])}")
    bench.seq_model.release()
    sensing = dict(first, sense_idx=1, seq=(first["seq"] + 2) & 0xF)
    words = [(0, 0, k == first["beats"] - 1) for k in range(first["beats"])]
    stale_copy(bench, sensing, Packet(sensing, words, 0, 0))
    await bench.wait_subs(subs, 60_000)
    await bench.read(block.REG_SLOT_STATUS)
    await bench.finish()



def soft_sensings(bench, job):
    return [r for r in bench.seq_model.requests if r["job"] == job and r["offset_idx"] == 0
            and r["transfer_only"] == 0]


@cocotb.test()
async def test_abort_gathering_with_sensings_open(dut):
    """A job aborted while its soft attempt waits for its third slot, with both sensings it
    requested still open, completes aborted only once those packets end, and never asks for
    the third."""
    bench = DrainBench(dut, 634, max_cycles=120_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile})
    fillers = list(range(10, 72))
    hold_where(bench, lambda r: r["job"] in fillers or
               (r["job"] == 1 and r["transfer_only"] == 0))
    subs = [bench.submit(job, bench.new_page(profile, rber=0.002), job_class=0)
            for job in fillers]
    await bench.wait_for(lambda: len(bench.seq_model.held) == len(fillers), 40_000,
                         "62 slots to be held")
    sub = bench.submit(1, soft_page(bench, soft_ok=False), job_class=0)
    await bench.wait_for(lambda: len(soft_sensings(bench, 1)) == 2, 40_000,
                         "two sensings of the soft attempt")
    await bench.cycles(200)
    await abort(bench, 1)
    await bench.cycles(500)
    if sub.get("completed"):
        bench.error("the job completed while the sensings it requested were still held")
    bench.seq_model.release(lambda packet: packet.request["job"] == 1)
    released = bench.cycle
    await bench.wait_for(lambda: sub.get("completed") or bench.cycle - released > 3000, 4000,
                         "the aborted job")
    if not sub.get("completed"):
        bench.error("job 1 had not completed 3,000 cycles after the packets it requested ended")
    bench.seq_model.release()
    await bench.wait_subs(subs, 60_000)
    requested = len(soft_sensings(bench, 1))
    if requested != 2:
        bench.error(f"the aborted soft attempt requested {requested} sensings, expected the 2 it "
                    f"had before the abort")
    await bench.finish()


@cocotb.test()
async def test_abort_gathering_without_slots(dut):
    """A background job aborted while its soft attempt is held back by the slot quota before
    it holds any slot completes aborted at once and requests no sensing of the attempt."""
    bench = DrainBench(dut, 635, max_cycles=120_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile})
    fillers = [10, 11, 12]
    hold_where(bench, lambda r: r["job"] in fillers or
               (r["job"] == 1 and r["transfer_only"] == 1))
    subs = [bench.submit(job, bench.new_page(profile, rber=0.002), job_class=1)
            for job in fillers]
    sub = bench.submit(1, soft_page(bench, soft_ok=False), job_class=1)
    await bench.wait_for(lambda: len(bench.seq_model.held) == len(fillers) + 1, 40_000,
                         "four background slots to be held")
    await bench.write(block.REG_SLOT_QUOTA, 3)
    bench.seq_model.release(lambda packet: packet.request["job"] == 1)
    start = bench.cycle
    while True:
        status = await bench.read(block.REG_SLOT_STATUS, check=False)
        if status is not None and bench.model.jobs[1].step == STEP_SOFT and \
                status >> 16 & 0x7F == len(fillers):
            break
        if bench.cycle - start > 40_000:
            bench.error("the soft attempt never gave up its slot under the quota")
            break
        await bench.cycles(40)
    await bench.cycles(200)
    await abort(bench, 1)
    aborted = bench.cycle
    await bench.wait_for(lambda: sub.get("completed") or bench.cycle - aborted > 3000, 4000,
                         "the aborted job")
    if not sub.get("completed"):
        bench.error("job 1, aborted with no sensing of its soft attempt requested, had not "
                    "completed 3,000 cycles later")
    bench.seq_model.release()
    await bench.write(block.REG_SLOT_QUOTA, 48)
    await bench.wait_subs(subs, 60_000)
    requested = len(soft_sensings(bench, 1))
    if requested:
        bench.error(f"the aborted soft attempt requested {requested} sensings, expected none")
    await bench.finish()

@cocotb.test()
async def test_abort_suspended(dut):
    """A background job aborted while suspended on a soft core completes once, aborted or with
    the status its decode decides; no re-read follows and a stale copy of its packet is
    dropped."""
    bench = DrainBench(dut, 633, max_cycles=100_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("mid")
    await setup_pool(bench, {0: profile}, retry={1: [REREAD_OFFSET]}, enable=ONLY_SOFT0)
    background = bench.submit(1, soft_page(bench, soft_ok=False), job_class=3, retry_list=1)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_RUNNING, job=1), 40_000,
                       "the background job to run")
    host = bench.submit(2, soft_page(bench), job_class=0)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_SUSPENDED, job=1), 40_000,
                       "the host job to preempt it")
    await abort(bench, 1)
    if not find_context(bench, 0, state=CTX_SUSPENDED, job=1):
        bench.error("the background job was no longer suspended when the abort completed")
    await bench.wait_subs([background, host], 60_000)
    rereads = [r for r in bench.seq_model.requests
               if r["job"] == 1 and r["offset_idx"] == REREAD_OFFSET]
    if rereads:
        bench.error("the aborted job asked for its re-read")
    first = next(r for r in bench.seq_model.requests if r["job"] == 1)
    words = [(0, 0, k == first["beats"] - 1) for k in range(first["beats"])]
    stale_copy(bench, first, Packet(first, words, 0, 0))
    await bench.finish()
