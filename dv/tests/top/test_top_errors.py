import cocotb
from cocotbext.axi.constants import AxiResp

from kyl_model import block
from kyl_model.block import STATUS_DMA_ERROR, STATUS_REJECTED
from kyl_model.nand import Fault, Packet

import codes
from bench import DATA_ID, RING_BASE, Bench
from test_top_basic import resubmit_on_sight

UNDEFINED = [0x028, 0x02C, 0x048, 0x04C, 0x058, 0x05C, 0x07C, 0x088, 0x08C, 0x094, 0x098, 0x09C,
             0x0D8, 0x0FC, 0x128, 0x200, 0x400, 0x800, 0xFFC]


@cocotb.test()
async def test_dma_error(dut):
    """SLVERR and DECERR responses on data writes, also on one burst in the middle of a long
    output, end the job with status DMA error."""
    bench = Bench(dut, seed=501, max_cycles=200_000)
    await bench.start()
    small = codes.get_profile("mid")
    large = codes.get_profile("production")
    await bench.setup({0: small, 1: large})

    failing = {}
    for job, resp in ((1, AxiResp.SLVERR), (2, AxiResp.DECERR)):
        sub = bench.submit(job, bench.new_page(small, rber=0.002))
        bench.error_response(sub["buf_addr"], sub["buf_addr"] + 0x1000, resp)
        failing[job] = sub
    sub = bench.submit(3, bench.new_page(large), profile=1)
    middle = sub["buf_addr"] + 64 * 40
    bench.error_response(middle, middle + 64, AxiResp.SLVERR)
    for job in range(4, 12):
        profile = large if job % 2 else small
        bench.submit(job, bench.new_page(profile, rber=0.0005), profile=job % 2)
    await bench.drain()
    for _, job in bench.completions:
        if job.id in (1, 2, 3) and job.completion["status"] != STATUS_DMA_ERROR:
            bench.error(f"job {job.id} with a write error ended with status "
                        f"{job.completion['status']}")
    bench.expect_cover("write error after the first burst")
    await bench.finish()


@cocotb.test()
async def test_ring(dut):
    """Ring records, the phase bit over wraps, and a full ring holding back the port."""
    bench = Bench(dut, seed=502, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})
    size = 4
    await bench.enable_ring(size, consume=False)
    await bench.write(block.REG_RING_HEAD, 0)
    for job in range(14):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.cycles(3000)
    if len(bench.completions) != size or len(bench.port_records) > size:
        bench.error(f"{len(bench.completions)} completions and {len(bench.port_records)} on the "
                    f"port with a full ring of {size}")
    await bench.read(block.REG_RING_TAIL, expect=size)

    head = 0
    while bench.model.jobs:
        head += 2
        await bench.write(block.REG_RING_HEAD, head)
        await bench.wait_for(lambda: bench.model.ring_tail >= min(head + size, 14), 5000,
                             "the ring to take two more records")
        await bench.read(block.REG_RING_TAIL)
    await bench.write(block.REG_RING_HEAD, bench.model.ring_tail)
    if bench.ring_records != bench.port_records:
        bench.error("the ring and the port show different records")
    bench.expect_cover("ring record with phase 0", "ring record with phase 1")
    await bench.finish()


@cocotb.test()
async def test_full_ring_behind_long_outputs(dut):
    """A full ring holds back the records of many long outputs, so the write master's steps and
    write credits fill behind a step that waits for its out_done. Firmware then frees two entries
    at a time, and the ring must take records again until every job has completed."""
    bench = Bench(dut, seed=505, max_cycles=300_000, cpl_ready=1.0, axi_pause=0.0)
    await bench.start()
    profile = codes.get_profile("production")
    await bench.setup({0: profile})
    size = 4
    count = 48
    await bench.enable_ring(size, consume=False)
    await bench.write(block.REG_RING_HEAD, 0)
    for job in range(count):
        bench.submit(job, bench.new_page(profile))
    await bench.cycles(20_000)

    head = 0
    while bench.model.jobs:
        head += 2
        await bench.write(block.REG_RING_HEAD, head)
        await bench.wait_for(lambda: bench.model.ring_tail >= min(head + size, count), 5000,
                             f"the ring to take records up to entry {min(head + size, count)}")
    await bench.write(block.REG_RING_HEAD, bench.model.ring_tail)
    await bench.finish()


@cocotb.test()
async def test_port_hold_behind_long_outputs(dut):
    """The completion port is held while 48 production outputs finish, so the completion queues
    fill and later out_done events wait at the write master. Every job then completes, and its
    wait and execution totals are judged against the interface's output bound, which while the
    completion path is held lets an output end as late as its completion."""
    bench = Bench(dut, seed=506, max_cycles=300_000, cpl_ready=1.0, axi_pause=0.0)
    await bench.start()
    profile = codes.get_profile("production")
    await bench.setup({0: profile}, ring=True, ring_size=64)
    bench.cpl_hold = True
    for job in range(48):
        bench.submit(job, bench.new_page(profile))
    await bench.cycles(20_000)
    bench.cpl_hold = False
    await bench.finish()


@cocotb.test()
async def test_apb_refusals(dut):
    """Undefined addresses, writes to read-only registers and refused values complete with
    pslverr and change nothing."""
    bench = Bench(dut, seed=504, max_cycles=100_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile})

    for address in UNDEFINED:
        await bench.read(address)
        await bench.write(address, 0xFFFFFFFF)
    for address, (name, access, _, _) in sorted(block.REGISTERS.items()):
        if access in ("RO", "RC"):
            await bench.write(address, 0xFFFFFFFF)
            if address not in (block.REG_TIME,):
                await bench.read(address)

    for value in (0, 1, 2, 65, 127, 0x80):
        await bench.write(block.REG_SLOT_QUOTA, value)
    await bench.read(block.REG_SLOT_QUOTA)
    for value in (0, 1, 3, 6, 100, 65537, 0x20000):
        await bench.write(block.REG_RING_SIZE, value)
    await bench.read(block.REG_RING_SIZE)
    for value in (0x00, 0xC0, 0x40):
        await bench.write(block.REG_CORE_ENABLE, value)
    await bench.read(block.REG_CORE_ENABLE)
    for job in (0, 5, 127):
        await bench.write(block.REG_ABORT, job)

    # ring registers are locked while the ring runs
    await bench.enable_ring(16, consume=False)
    await bench.write(block.REG_RING_BASE_LO, 0x1000)
    await bench.write(block.REG_RING_BASE_HI, 0x3)
    await bench.write(block.REG_RING_SIZE, 32)
    await bench.write(block.REG_RING_HEAD, 0)
    for address in (block.REG_RING_BASE_LO, block.REG_RING_BASE_HI, block.REG_RING_SIZE):
        await bench.read(address)
    await bench.write(block.REG_CTRL, 0)

    # the byte strobes are ignored: every write is a whole word
    await bench.write(block.REG_EPOCH, 0x5A, strobe=0x2)
    await bench.read(block.REG_EPOCH)

    # table stores: the current bank, indexes outside the table, a table that does not exist
    for table_id, index in ((0, 0), (block.TABLE_LLR, 8), (block.TABLE_RETRY, 16),
                            (block.TABLE_SCHED, 2), (7, 0)):
        current = bench.model.tables[table_id].current if table_id < 7 else 0
        bank = current if index == 0 and table_id == 0 else 1 - current
        await bench.write(block.REG_TBL_ADDR, (table_id << 16) | (bank << 12) | index)
        await bench.write(block.REG_TBL_DATA0, 0x12345678)
        await bench.write(block.REG_TBL_DATA2, 0x9A)
        await bench.read(block.REG_TBL_ADDR)
        await bench.read(block.REG_TBL_DATA2)

    # a bank that a live job holds
    bench.seq_model.fault_for = lambda r: [Fault("hold")]
    bench.submit(7, bench.new_page(profile))
    await bench.wait_for(lambda: bench.seq_model.held, 5000, "job 7 to request its data")
    await bench.load_profile(0, codes.get_profile("tiny_b"))
    old_bank = 1 - bench.model.tables[0].current
    await bench.write(block.REG_TBL_ADDR, old_bank << 12)
    await bench.read(block.REG_REFCOUNT, expect=1)
    await bench.write(block.REG_TBL_DATA2, 0)
    await bench.read(block.REG_TBL_ADDR)
    await bench.write(block.REG_ABORT, 7)
    bench.seq_model.fault_for = lambda r: []
    bench.seq_model.release()
    await bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with jobs, packets and writes in flight; a submission and an APB write in the first
    cycle after release; packets requested before the reset are dropped by their epoch."""
    bench = Bench(dut, seed=505, max_cycles=300_000)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile}, epoch=0x21, ring=True, ring_size=32)
    held = set(range(0, 40, 3))
    bench.seq_model.fault_for = lambda r: [Fault("hold")] if r["job"] in held else []
    for job in range(40):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.wait_for(lambda: len(bench.completions) >= 10, 50_000, "traffic to flow")
    stale = list(bench.seq_model.held)

    page = bench.new_page(profile)
    await bench.reset(cycles=7, first_submission=dict(job=77, page=page),
                      first_apb=(block.REG_EPOCH, 0x22))
    first = bench.sub_driving[0]
    await bench.cycles(20)
    await bench.read(block.REG_EPOCH)
    await bench.wait_subs([first], 2000)
    if bench.completions[-1][1].completion["status"] != STATUS_REJECTED:
        bench.error("the submission in the first cycle after reset was not rejected")

    await bench.setup({0: profile}, epoch=0x22)
    for packet in stale:
        packet.held = False
        packet.kind = "stale"
        bench.seq_model.inject(packet, drops=(len(packet.beats), len(packet.beats)))

    # a packet from before the reset that matches a new request in all but its epoch
    def old_epoch_first(request, job):
        old = stale[job.id % len(stale)]
        tag = block.BEAT_TAG.pack(epoch=0x21, seq=request["seq"], slot=request["slot"],
                                  sense_idx=request["sense_idx"])
        beats = [(word, tag, last) for word, _, last in old.beats]
        packet = Packet(request, beats, request["die"] % bench.seq_model.channels, bench.cycle,
                        kind="stale")
        bench.seq_model.inject(packet, drops=(len(beats), len(beats)))
        bench.cover["beat of the old epoch matching an open request"] += 1
    if stale:
        bench.on_request.append(old_epoch_first)
    else:
        bench.error("no packet was outstanding at the reset")
    bench.seq_model.fault_for = lambda r: []
    for job in range(20):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.finish()


@cocotb.test()
async def test_resubmit_on_ring_record(dut):
    """Each id submitted again on the cycle after its ring record is written, the port slow."""
    await resubmit_on_sight(dut, 106, ring=True)


FAILED_ENTRY = 1


def written(bench, sub):
    """The job's record is on its way to the completion queue: every write of its output has its
    response."""
    job = bench.model.jobs.get(sub["job"])
    if sub.get("completed") or job is None:
        return bool(sub.get("completed"))
    return job.done and job.outputs and all(o.last_b_cycle is not None for o in job.outputs)


async def ring_error_in_flight(dut, seed):
    """A ring write with an error response while three later ring writes wait for their
    responses and another record waits for its ring write. Returns the bench and the numbers of
    ring writes behind the failed one that were in flight at its response and that went out in
    all.

    The completion port is held while the jobs finish, so their records wait in the completion
    queue with only the head's ring write out. That write (entry 0) completes, then the write
    responses are held and the port is let go, so that entries 1 to 4 go out and the fifth record
    waits for a ring write. Entry 1 then fails with the others in flight, whatever the timing of
    the completions."""
    bench = Bench(dut, seed=seed, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile}, ring=True, ring_size=16)
    await bench.write(block.REG_IRQ_ENABLE, 0x2)
    bench.error_response(RING_BASE + FAILED_ENTRY * 64, RING_BASE + (FAILED_ENTRY + 1) * 64,
                         AxiResp.SLVERR)
    bench.cpl_hold = True
    subs = [bench.submit(job, bench.new_page(profile, rber=0.002)) for job in range(12)]

    await bench.wait_for(lambda: all(written(bench, sub) for sub in subs), 50_000,
                         "every job's output to be written")
    await bench.wait_for(lambda: len(bench.ring_responses) == 1 and not bench.bursts and
                         not any(bench.b_waiting.values()), 5_000,
                         "the head's ring write and every data write to end")
    await bench.cycles(200)

    responses = bench.ram.b_channel
    responses.clear_pause_generator()
    responses.pause = True
    bench.cpl_hold = False
    await bench.wait_for(lambda: len(bench.ring_aw_cycles) == 1 + block.RING_IN_FLIGHT and
                         len(bench.port_records) > block.RING_IN_FLIGHT + 1, 5_000,
                         "four ring writes in flight and a record waiting behind them")
    await bench.cycles(20)
    held = len(bench.port_records) - len(bench.ring_aw_cycles)
    if held > 0 and len(bench.ring_aw_cycles) == 1 + block.RING_IN_FLIGHT:
        bench.cover["ring write error with four ring writes in flight and a record waiting"] += 1
    else:
        bench.error(f"{len(bench.ring_aw_cycles)} ring writes and {len(bench.port_records)} "
                    f"records on the port before the failure")
    bench.set_axi_pause(bench.axi_pause)
    await bench.drain()

    behind = after = None
    failures = [k for k, (_, resp, counted) in enumerate(bench.ring_responses)
                if resp and counted]
    if failures != [FAILED_ENTRY]:
        bench.error(f"ring responses {failures} failed, expected only entry {FAILED_ENTRY}")
    else:
        stopped = bench.ring_responses[FAILED_ENTRY][0]
        behind = sum(cycle <= stopped for cycle in bench.ring_aw_cycles[FAILED_ENTRY + 1:])
        after = len(bench.ring_aw_cycles) - FAILED_ENTRY - 1
        bench.log.info("ring stopped with %d writes in flight behind the failed one, %d went "
                       "out after it", behind, after)
    for sub in subs:
        seen = [record for record in bench.port_records if record["job"] == sub["job"]]
        if len(seen) != 1:
            bench.error(f"job {sub['job']} completed {len(seen)} times on the port")
    return bench, behind, after


@cocotb.test()
async def test_ring_write_error(dut):
    """A ring write error with three later ring writes in flight stops the ring at the failed
    entry. The next record's ring write is not offered while four are in flight, nor in the
    cycle of the failing response, so no ring write follows but the three in flight. No job
    completes twice, and clearing then setting RING_EN resumes writing at the failed entry."""
    bench, behind, after = await ring_error_in_flight(dut, 503)
    if after is not None and (after != behind or behind != block.RING_IN_FLIGHT - 1):
        bench.error(f"{after} ring writes after the failed one, {behind} of them in flight when "
                    f"it failed; expected the {block.RING_IN_FLIGHT - 1} in flight alone")
    await bench.read(block.REG_RING_STATUS)
    await bench.read(block.REG_RING_TAIL, expect=FAILED_ENTRY)
    await bench.read(block.REG_ERR_STATUS)
    await bench.check_irq()

    await bench.write(block.REG_CTRL, 0)
    await bench.read(block.REG_RING_STATUS)
    await bench.write(block.REG_ERR_STATUS, 2)
    await bench.write(block.REG_IRQ_STATUS, 2)
    await bench.check_irq()
    await bench.write(block.REG_CTRL, 1)
    bench.realign_ring()
    before = len(bench.ring_records)
    profile = codes.get_profile("tiny")
    for job in range(12, 20):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.finish()
    if len(bench.ring_records) != before + 8:
        bench.error(f"{len(bench.ring_records) - before} ring records after the restart, "
                    f"expected 8")
    bench.assert_clean()


@cocotb.test()
async def test_ring_error_while_disabled(dut):
    """A ring write fails after CTRL.RING_EN was cleared with it in flight. The error sets
    ERR_STATUS.RING, the error interrupt and RING_STATUS.ENTRY but not RING_STATUS.STOPPED,
    RING_TAIL stays at the failed entry, and once RING_EN is set again the next record is written
    there."""
    bench = Bench(dut, seed=508, max_cycles=100_000, cpl_ready=1.0)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile}, ring=True, ring_size=16)
    bench.ring_consumer_on = False
    await bench.write(block.REG_IRQ_ENABLE, 0x2)
    subs = [bench.submit(job, bench.new_page(profile, rber=0.002)) for job in range(2)]
    await bench.wait_subs(subs)
    await bench.wait_for(lambda: len(bench.ring_responses) == len(subs) and not bench.bursts and
                         not any(bench.b_waiting.values()), 5_000, "the first ring writes to end")

    failed = len(subs)
    bench.error_response(RING_BASE + failed * 64, RING_BASE + (failed + 1) * 64, AxiResp.SLVERR)
    bench.cpl_hold = True
    sub = bench.submit(failed, bench.new_page(profile, rber=0.002))
    await bench.wait_for(lambda: written(bench, sub), 20_000, "the job's output to be written")
    responses = bench.ram.b_channel
    responses.clear_pause_generator()
    responses.pause = True
    bench.cpl_hold = False
    await bench.wait_for(lambda: len(bench.ring_aw_cycles) == failed + 1 and sub.get("completed"),
                         5_000, f"the ring write of entry {failed}")
    await bench.write(block.REG_CTRL, 0)
    responses.pause = False
    await bench.wait_for(lambda: len(bench.ring_responses) == failed + 1, 2_000,
                         "the failing ring response")
    bench.set_axi_pause(bench.axi_pause)
    if bench.ring_responses[-1][1] == 0:
        bench.error(f"the ring write of entry {failed} had no error response")
    bench.cover["ring write error while RING_EN is clear"] += 1
    # the error reaches the registers at the end of the cycle after the response
    await bench.cycles(1)
    await bench.read(block.REG_ERR_STATUS)
    await bench.read(block.REG_RING_STATUS, expect=failed << 16)
    await bench.read(block.REG_RING_TAIL, expect=failed)
    await bench.check_irq()

    await bench.write(block.REG_ERR_STATUS, 2)
    await bench.write(block.REG_IRQ_STATUS, 2)
    await bench.check_irq()
    await bench.write(block.REG_CTRL, 1)
    bench.realign_ring()
    before = len(bench.ring_records)
    for job in range(failed + 1, failed + 5):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.finish()
    if len(bench.ring_records) != before + 4:
        bench.error(f"{len(bench.ring_records) - before} ring records after RING_EN was set "
                    f"again, expected 4")
    await bench.read(block.REG_RING_TAIL, expect=failed + 4)
    bench.assert_clean()


@cocotb.test()
async def test_ring_offered_write_at_error(dut):
    """A ring write fails while the next ring write is offered and the write master is held in
    the middle of a data burst, where no ring write can be placed. The offered write goes out once
    the burst ends, as a stale write, and no other ring write follows the failed one.

    The completion port and the write responses are held so that the failing ring write (entry 1)
    is the only one in flight. A long output is then held in its first burst by the W channel, and
    the port is let go, so that the next record's ring write waits behind the burst when the
    failure returns."""
    bench = Bench(dut, seed=507, max_cycles=200_000, cpl_ready=1.0)
    await bench.start()
    tiny = codes.get_profile("tiny")
    production = codes.get_profile("production")
    await bench.setup({0: tiny, 1: production}, ring=True, ring_size=16)
    bench.error_response(RING_BASE + FAILED_ENTRY * 64, RING_BASE + (FAILED_ENTRY + 1) * 64,
                         AxiResp.SLVERR)
    bench.port_limit = 0
    subs = [bench.submit(job, bench.new_page(tiny, rber=0.002)) for job in range(6)]

    await bench.wait_for(lambda: all(written(bench, sub) for sub in subs), 50_000,
                         "every job's output to be written")
    await bench.wait_for(lambda: len(bench.ring_responses) == 1 and not bench.bursts and
                         not any(bench.b_waiting.values()), 5_000,
                         "the head's ring write and every data write to end")

    responses = bench.ram.b_channel
    responses.clear_pause_generator()
    responses.pause = True
    bench.port_limit = 1
    await bench.wait_for(lambda: len(bench.ring_records) == 2, 2_000,
                         "the ring write of entry 1")
    await bench.cycles(20)

    writes = bench.ram.w_channel
    writes.clear_pause_generator()
    writes.pause = True
    subs.append(bench.submit(20, bench.new_page(production), profile=1))
    await bench.wait_for(lambda: any(burst.awid == DATA_ID for burst in bench.bursts), 20_000,
                         "the long output's first burst")
    await bench.cycles(100)
    bench.port_limit = None
    await bench.cycles(50)
    offered = len(bench.port_records) - len(bench.ring_aw_cycles)
    if offered == 1 and len(bench.ring_aw_cycles) == FAILED_ENTRY + 1:
        bench.cover["ring write error while the next ring write is offered"] += 1
    else:
        bench.error(f"{len(bench.ring_aw_cycles)} ring writes and {len(bench.port_records)} "
                    f"records on the port before the failure")
    responses.pause = False
    await bench.wait_for(lambda: len(bench.ring_responses) == FAILED_ENTRY + 1, 2_000,
                         "the failing ring response")
    await bench.cycles(50)
    bench.set_axi_pause(bench.axi_pause)
    await bench.drain()

    after = len(bench.ring_aw_cycles) - FAILED_ENTRY - 1
    if after != 1:
        bench.error(f"{after} ring writes after the failed one, expected the one offered")
    for sub in subs:
        seen = [record for record in bench.port_records if record["job"] == sub["job"]]
        if len(seen) != 1:
            bench.error(f"job {sub['job']} completed {len(seen)} times on the port")
    await bench.read(block.REG_RING_STATUS)
    await bench.read(block.REG_RING_TAIL, expect=FAILED_ENTRY)
    await bench.finish()
