import cocotb

from kyl_model import block
from kyl_model.block import STATUS_ABORTED, STATUS_OK, STATUS_READ_ERROR
from kyl_model.nand import Fault, Packet

import codes
import core_watch
from bench import Bench


@cocotb.test()
async def test_packet_faults(dut):
    """Short, long and failed packets end their job with a read error; stale and duplicate
    packets are dropped by their tag."""
    bench = Bench(dut, seed=301, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("mid")
    await bench.setup({0: profile}, retry={0: [5]})
    beats = block.beats_of(profile.n)
    cases = {
        0: [Fault("short", 1)], 1: [Fault("short", beats - 1)], 2: [Fault("long", 1)],
        3: [Fault("long", 3)], 4: [Fault("fail", 0)], 5: [Fault("fail", beats - 1)],
        6: [Fault("stale")], 7: [Fault("stale", field="seq")], 8: [Fault("dup")],
        9: [Fault("fail", 2), Fault("short", 2)], 10: [], 11: [Fault("stale"), Fault("dup")],
    }
    read_errors = {0, 1, 2, 3, 4, 5, 9}
    bench.seq_model.fault_for = lambda r: cases.get(r["job"], []) if r["offset_idx"] == 0 else \
        ([Fault("short", 2)] if r["job"] == 20 else [])
    for job in cases:
        bench.submit(job, bench.new_page(profile, rber=0.002))

    # a read error at a re-read keeps the fields of the failed first decode
    bench.submit(20, bench.new_page(profile, rber={0: 0.08, 5: 0.0}), retry_list=0)
    await bench.drain()
    for _, job in bench.completions:
        status = job.completion["status"]
        if job.id in read_errors and status != STATUS_READ_ERROR:
            bench.error(f"job {job.id} with {cases[job.id]} ended with status {status}")
        if job.id in cases and job.id not in read_errors and status == STATUS_READ_ERROR:
            bench.error(f"job {job.id} with {cases[job.id]} ended with a read error")
    await bench.finish()


@cocotb.test()
async def test_abort(dut):
    """Aborts at a held first read, at a held re-read with its data arriving afterwards, and of
    ids that are not live; a copy of the aborted job's packet is dropped later."""
    bench = Bench(dut, seed=302, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile}, retry={2: [9, 17]})
    await bench.write(block.REG_ABORT, 3)

    held = {10, 11}
    bench.seq_model.fault_for = lambda r: [Fault("hold")] if r["job"] in held and (
        r["job"] == 10 or r["offset_idx"] != 0) else []
    aborted = [bench.submit(10, bench.new_page(profile)),
               bench.submit(11, bench.new_page(profile, rber={0: 0.08, 9: 0.0}), retry_list=2)]
    await bench.wait_for(lambda: sum(1 for r in bench.seq_model.requests if r["job"] in held) == 3,
                         20_000, "the first read of job 10 and the re-read of job 11")
    await bench.write(block.REG_ABORT, 10)
    await bench.write(block.REG_ABORT, 11)
    await bench.write(block.REG_ABORT, 11)
    await bench.cycles(300)
    early = [job.id for _, job in bench.completions if job.id in held]
    if early:
        bench.error(f"jobs {early} completed while a packet they requested was outstanding")

    stale = [p for p in bench.seq_model.held if p.request["job"] == 11][0]
    bench.seq_model.release()
    await bench.wait_subs(aborted, 5000)
    for _, job in bench.completions:
        if job.id in held and job.completion["status"] != STATUS_ABORTED:
            bench.error(f"aborted job {job.id} ended with status {job.completion['status']}")

    # the same packet again, after its slot went to other jobs
    bench.seq_model.fault_for = lambda request: []
    for job in range(20, 40):
        bench.submit(job, bench.new_page(profile, rber=0.002))
    await bench.wait_for(lambda: len(bench.seq_model.requests) >= 23, 20_000, "new requests")
    copy = Packet(stale.request, list(stale.beats), stale.channel, bench.cycle, kind="stale")
    bench.seq_model.inject(copy, drops=(len(copy.beats), len(copy.beats)))
    await bench.write(block.REG_ABORT, 11)
    await bench.finish()


@cocotb.test()
async def test_long_packet_then_reread(dut):
    """The tail of an over-long packet arrives after its slot was re-armed for a re-read of
    another job, and must not reach that job's data."""
    bench = Bench(dut, seed=303, max_cycles=200_000)
    await bench.start()
    profile = codes.get_profile("tiny")
    await bench.setup({0: profile}, retry={1: [33, 44]})

    fillers = list(range(64, 127))
    bench.seq_model.fault_for = lambda r: [Fault("hold")] if r["job"] in fillers else \
        ([Fault("long", 1)] if r["job"] == 1 else [])
    for job in fillers:
        bench.submit(job, bench.new_page(profile))
    await bench.wait_for(lambda: len(bench.seq_model.requests) >= 63, 20_000, "63 held slots")
    await bench.wait_subs([bench.submit(1, bench.new_page(profile))])
    first = [r for r in bench.seq_model.requests if r["job"] == 1][0]
    tail = [(0x5A5A << 64 | k, block.BEAT_TAG.pack(epoch=first["epoch"], seq=first["seq"],
                                                   slot=first["slot"]), k == 2)
            for k in range(3)]

    def put_tail_first(request, job):
        if job.id == 2:
            if request["slot"] != first["slot"]:
                bench.error(f"job 2 got slot {request['slot']}, the only free one was "
                            f"{first['slot']}")
            packet = Packet(first, tail, request["die"] % bench.seq_model.channels, bench.cycle,
                            kind="stale")
            bench.cover["tail of a long packet after its slot was armed again"] += 1
            bench.seq_model.inject(packet, drops=(3, 3))
    bench.on_request.append(put_tail_first)
    await bench.wait_subs([bench.submit(2, bench.new_page(profile, rber={44: 0.002}),
                                        retry_list=1, start_step=2)])
    statuses = {job.id: job.completion["status"] for _, job in bench.completions}
    if statuses.get(1) != STATUS_READ_ERROR or statuses.get(2) != STATUS_OK:
        bench.error(f"long packet job ended {statuses.get(1)}, re-read job {statuses.get(2)}")
    bench.seq_model.fault_for = lambda request: []
    bench.seq_model.release()
    await bench.finish()


@cocotb.test()
async def test_ingest_rate(dut):
    """64 packets of 16 channels offered back to back with tvalid held high, each into the slot
    its request reserved; every beat must be taken in the cycle it is offered, which is the 25.6
    GB/s of 16 channels at 1.6 GB/s at 400 MHz."""
    bench = Bench(dut, seed=304, max_cycles=100_000, axis_pause=0.0, sreq_ready=1.0, latency=(0, 0))
    await bench.start()
    stream = core_watch.StreamWatch(bench)
    profile = codes.get_profile("mid")
    await bench.setup({0: profile})

    bench.seq_model.fault_for = lambda request: [Fault("hold")]
    for job in range(block.NUM_SLOTS):
        bench.submit(job, bench.new_page(profile, die=job % 16))
    await bench.wait_for(lambda: len(bench.seq_model.held) == block.NUM_SLOTS, 20_000,
                         "a held packet in every slot")
    bench.seq_model.fault_for = lambda request: []
    stream.open()
    bench.seq_model.release()
    await bench.wait_for(lambda: bench.seq_model.idle(), 20_000, "every packet to be taken")
    cycles, offered, accepted, longest = stream.close()

    beats = block.NUM_SLOTS * block.beats_of(profile.n)
    rate = accepted / cycles if cycles else 0.0
    bench.log.info("ingest rate: %d beats of %d packets in %d cycles, tvalid high in %d (longest "
                   "run %d), %d accepted: %.3f beats per cycle, %.1f GB/s at %d MHz", beats,
                   block.NUM_SLOTS, cycles, offered, longest, accepted, rate,
                   rate * core_watch.BEAT_BYTES * core_watch.CLOCK_MHZ / 1000,
                   core_watch.CLOCK_MHZ)
    if longest < beats:
        bench.error(f"the stimulus held tvalid high for {longest} cycles, not for all {beats} beats")
    if accepted != offered or accepted != beats:
        bench.error(f"{accepted} of {offered} offered beats accepted, {beats} sent: the stream "
                    f"must take one beat every cycle")
    await bench.finish()
    stream.report()
    bench.assert_clean()
