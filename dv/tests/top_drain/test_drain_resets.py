import cocotb
from cocotb.triggers import RisingEdge

from kyl_model import block
from kyl_model.nand import Packet

import codes
from drain_env import (CTX_LOADING, CTX_RUNNING, STEP_SOFT, DrainBench, find_context,
                       setup_pool, soft_page, wait_context)
from test_drain_aborts import hold_where


def check_pool_empty(bench, when):
    bench.watch_soft_pool()
    busy = [(core, ctx, view.state, view.job) for core, row in enumerate(bench.contexts)
            for ctx, view in enumerate(row) if view.holds()]
    if busy:
        bench.error(f"soft contexts hold work {when}: {busy}")
    if bench.eligible:
        bench.error(f"soft_eligible reads {bench.eligible:#x} {when}")


@cocotb.test()
async def test_reset_with_soft_pool_busy(dut):
    """Reset while both soft cores decode, an LLR load is in flight and a soft attempt
    gathers slots; the pool comes out empty, and packets of the old epoch are dropped."""
    bench = DrainBench(dut, 641, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    bench.require_probes()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile}, epoch=0x41)

    fillers = list(range(20, 79))
    hold_where(bench, lambda r: r["job"] in fillers)
    for job in fillers:
        bench.submit(job, bench.new_page(profile, rber=0.002), job_class=0)
    await bench.wait_for(lambda: len(bench.seq_model.held) == len(fillers), 40_000,
                         "59 slots to be held")
    for job, klass in ((1, 2), (2, 3)):
        bench.submit(job, soft_page(bench, soft_ok=False), job_class=klass)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_RUNNING) and
                       find_context(b, 1, state=CTX_RUNNING), 40_000,
                       "both soft cores to decode")
    bench.submit(3, soft_page(bench, soft_ok=False), job_class=0, iter_budget=2)
    await bench.wait_for(lambda: 3 in bench.model.jobs and bench.model.jobs[3].step == STEP_SOFT,
                         40_000, "a soft attempt to gather its slots")
    bench.submit(4, soft_page(bench), job_class=0)
    await wait_context(bench, lambda b: find_context(b, 0, state=CTX_LOADING, job=4) or
                       find_context(b, 1, state=CTX_LOADING, job=4), 40_000,
                       "the host job's LLR load")
    stale = list(bench.seq_model.held)

    page = bench.new_page(profile)
    await bench.reset(cycles=5, first_submission=dict(job=90, page=page),
                      first_apb=(block.REG_EPOCH, 0x42))
    first = bench.sub_driving[0]
    await RisingEdge(dut.clk)
    check_pool_empty(bench, "in the first cycle after reset")
    await bench.wait_subs([first], 2000)
    await bench.read(block.REG_CORE_STATUS)
    await bench.read(block.REG_SLOT_STATUS)

    bench.seq_model.fault_for = bench.faults_of
    await setup_pool(bench, {0: profile}, epoch=0x42)
    for packet in stale:
        packet.held = False
        packet.kind = "stale"
        bench.seq_model.inject(packet, drops=(len(packet.beats), len(packet.beats)))
    subs = [bench.submit(job, soft_page(bench, soft_ok=job % 2 == 0), job_class=job % 4)
            for job in range(8)]
    subs += [bench.submit(job, bench.new_page(profile, rber=0.002)) for job in range(8, 24)]
    await bench.wait_subs(subs, 100_000)
    await bench.finish()


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """A submission, an APB write, a stream beat and every ready input high in the first cycle
    after reset ends: the block takes all of them."""
    bench = DrainBench(dut, 642, max_cycles=60_000, cpl_ready=1.0, sreq_ready=1.0,
                       axi_pause=0.0, axis_pause=0.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await setup_pool(bench, {0: profile}, epoch=0x51)
    for job in range(6):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.wait_for(lambda: len(bench.completions) >= 2, 20_000, "traffic to flow")

    page = bench.new_page(profile)
    await bench.reset(cycles=4, first_submission=dict(job=5, page=page),
                      first_apb=(block.REG_IRQ_ENABLE, 0x7))
    tag = block.BEAT_TAG.pack(epoch=0x51, seq=3, slot=7, sense_idx=0)
    beat = Packet(dict(slot=7, seq=3, epoch=0x51, sense_idx=0, job=0, die=0, page=0), [(0, tag,
                  True)], 0, bench.cycle, kind="stale")
    beat.drops = (1, 1)
    bench.seq_model.in_flight.append((beat, 0))
    dut.s_axis_tdata.value = 0x1234
    dut.s_axis_tuser.value = tag
    dut.s_axis_tlast.value = 1
    dut.s_axis_tvalid.value = 1
    dut.cpl_ready.value = 1
    dut.sreq_ready.value = 1
    first = bench.sub_driving[0]
    start = bench.cycle
    await RisingEdge(dut.clk)
    dut.s_axis_tvalid.value = 0
    await bench.cycles(10)
    if beat.accepted != 1:
        bench.error("the stream beat of the first cycle after reset was not taken")
    elif beat.first_cycle != start + 1:
        bench.error(f"the stream beat of the first cycle after reset was taken "
                    f"{beat.first_cycle - start} cycles after release")
    if bench.apb_log[-1]["cycle"] > start + 5:
        bench.error("the APB write of the first cycle after reset took more than 4 cycles")
    await bench.wait_subs([first], 2000)
    await bench.read(block.REG_IRQ_ENABLE)
    await bench.check_counters()
    await setup_pool(bench, {0: profile}, epoch=0x52)
    subs = [bench.submit(job, soft_page(bench), job_class=job % 4) for job in range(6)]
    await bench.wait_subs(subs, 40_000)
    await bench.finish()
