import cocotb

from kyl_model import block
from kyl_model.block import DECODER_NONE, STATUS_ABORTED, STATUS_NAMES, STATUS_READ_ERROR
from kyl_model.nand import Fault

import codes
from bench import Bench

QUOTA = 64
RETRY = {1: [5, 6, 7]}
HOLD_LIMIT = 20_000

# Cycles from the ABORT write's pready to the job's completion on the port, and from the last beat
# of a failed packet to the completion. With no packet ending, the read is dropped 2 cycles after
# pready and read_done follows 2 cycles later; after a last beat read_done follows in 4. The job
# table's four stages and the completion port add 5, and 5 more are left for other events.
ABORT_LIMIT = 16
READ_ERROR_LIMIT = 16
# cycles from the end of the packet into a slot, or from the admission of a job that finds a slot
# free, to the sense request of the job that waits for that slot
GRANT_LIMIT = 40
# the slow sensings of a failed soft attempt return this long after its failed packet
SLOW_SENSINGS = 1_500
# cycles in which three host reads of the tiny code complete one after another through one slot
HOSTS_LIMIT = 1_000


class Stand:
    """Every slot held by host jobs whose packets the sequencer keeps back, and jobs that wait
    for a slot behind them."""

    def __init__(self, bench):
        self.bench = bench
        self.holders = set()
        self.faults = {}
        self.requests = []
        self.ends = []
        self.admitted = {}
        bench.seq_model.fault_for = self.fault_for
        bench.on_request.append(lambda request, job: self.requests.append((request, job)))
        bench.on_submit.append(self.submitted)
        packet_end = bench.seq_model.on_packet_end

        def ended(packet, cycle):
            self.ends.append((cycle, packet))
            packet_end(packet, cycle)
        bench.seq_model.on_packet_end = ended

    def fault_for(self, request):
        if request["job"] in self.holders:
            return [Fault("hold")]
        rule = self.faults.get(request["job"])
        return list(rule(request)) if rule else []

    def submitted(self, sub, kind, job):
        if job is not None:
            self.admitted[id(job)] = self.bench.cycle

    async def hold_slots(self, profile, count):
        bench = self.bench
        self.holders = set(range(count))
        subs = [bench.submit(job, bench.new_page(profile, rber=0.002)) for job in range(count)]
        await bench.wait_for(lambda: len(bench.seq_model.held) == count, HOLD_LIMIT,
                             f"{count} slots to be held")
        return subs

    def release_holders(self):
        self.holders = set()
        self.bench.seq_model.release(lambda packet: packet.request["job"] < 64)

    def requests_of(self, job):
        """Sense requests made for one incarnation of a job (a model job object)."""
        return [request for request, owner in self.requests if owner is job]

    def requests_for_id(self, job_id, before=None):
        return [r for r in self.bench.seq_model.requests
                if r["job"] == job_id and (before is None or r["cycle"] < before)]

    def end_of(self, request):
        return next((cycle for cycle, packet in self.ends if packet.request is request), None)


async def start(dut, seed, profiles, retry=None, max_cycles=30_000):
    bench = Bench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                  latency=(0, 8))
    await bench.start()
    if not bench.soft_cores:
        bench.error("the build has no soft pool")
    await bench.setup(profiles, retry=retry)
    await bench.write(block.REG_SLOT_QUOTA, QUOTA)
    return bench, Stand(bench)


async def abort_waiting(bench, stand, subs):
    """Abort each job of subs while every slot is held, and check that it completes aborted
    within ABORT_LIMIT and names no decoder."""
    for sub in subs:
        access = await bench.write(block.REG_ABORT, sub["job"])
        done = access["cycle"]
        await bench.wait_for(lambda: sub.get("completed") or bench.cycle - done > ABORT_LIMIT,
                             ABORT_LIMIT + 10, f"job {sub['job']}")
        if not sub.get("completed"):
            bench.error(f"job {sub['job']}, aborted while its read waited for a slot, had not "
                        f"completed {ABORT_LIMIT} cycles after the ABORT write")
            continue
        record = sub["record"].completion
        if record["status"] != STATUS_ABORTED or record["decoder"] != DECODER_NONE or \
                record["iterations"] or record["syndrome_weight"]:
            bench.error(f"job {sub['job']}, aborted while its read waited: status "
                        f"{STATUS_NAMES.get(record['status'])}, decoder {record['decoder']}, "
                        f"iterations {record['iterations']}, syndrome weight "
                        f"{record['syndrome_weight']}; expected aborted with no decode")
        bench.log.info("job %d aborted while waiting for a slot completed %d cycles after the "
                       "ABORT write", sub["job"], sub["record"].complete_cycle - done)


def check_served(bench, stand, order, aborted, renewed):
    """Each job of order requested its read once, in that order, and no aborted job requested
    any before its id was admitted again."""
    for sub in aborted:
        again = [stand.admitted[id(s["record"])] for s in renewed if s["job"] == sub["job"]]
        asked = stand.requests_for_id(sub["job"], before=again[0] if again else None)
        if asked:
            bench.error(f"job {sub['job']} was aborted while its read waited for a slot, and "
                        f"{len(asked)} sense requests followed, the first in cycle "
                        f"{asked[0]['cycle']}")
    firsts = []
    for sub in order:
        asked = stand.requests_of(sub["record"])
        packets = 3 if sub["start_step"] == block.STEP_SOFT else 1
        if len(asked) != packets:
            bench.error(f"job {sub['job']} (class {sub['job_class']}) requested {len(asked)} "
                        f"packets, expected {packets}")
        if asked:
            firsts.append((asked[0]["cycle"], sub["job"]))
    seen = [job for _, job in sorted(firsts)]
    if seen != [sub["job"] for sub in order]:
        bench.error(f"waiting reads served in the order {seen}, expected "
                    f"{[sub['job'] for sub in order]}")


def keep_record(bench):
    """Each submission keeps its model job, so that an id submitted again is told apart."""
    def note(sub, kind, job):
        if job is not None:
            sub["record"] = job
    bench.on_submit.append(note)


async def waiting_reads(dut, seed, waiting, aborted_ids, again=None):
    """Sixty-four host jobs hold every slot; the jobs of waiting (id, fields) are submitted and
    wait for a slot. 200 cycles later the jobs of aborted_ids are aborted, one by one, and must
    complete at once; then the held packets are released and the other waiting jobs are served,
    host jobs first, each class in order of submission. With again set, the first aborted id is
    submitted again with those fields in the cycle after its completion is seen."""
    profile = codes.get_profile("tiny")
    bench, stand = await start(dut, seed, {0: profile}, retry=RETRY)
    keep_record(bench)
    await stand.hold_slots(profile, 64)

    subs = {}
    for job, fields in waiting:
        subs[job] = bench.submit(job, bench.new_page(profile, rber=0.002), **fields)
    await bench.wait_for(lambda: all("record" in sub for sub in subs.values()), 2_000,
                         "the waiting jobs to be admitted")
    await bench.cycles(200)
    early = [r for r in bench.seq_model.requests if r["job"] in subs]
    if early:
        bench.error(f"jobs {sorted({r['job'] for r in early})} were granted a slot while every "
                    f"slot was held")

    renewed = []
    if again is not None:
        def resubmit(job, record):
            if job.id == aborted_ids[0] and not renewed:
                renewed.append(bench.submit(job.id, bench.new_page(profile, rber=0.002),
                                            urgent=True, **again))
        bench.on_completion.append(resubmit)
    aborted = [subs[job] for job in aborted_ids]
    await abort_waiting(bench, stand, aborted)
    await bench.cycles(200)
    if again is not None and not (renewed and "record" in renewed[0]):
        bench.error(f"job {aborted_ids[0]} was not admitted again before the held packets were "
                    f"released")

    stand.release_holders()
    if again is not None:
        await bench.wait_for(lambda: renewed and "record" in renewed[0], 20_000,
                             f"job {aborted_ids[0]} to be admitted again")
    served = [sub for job, sub in subs.items() if job not in aborted_ids] + renewed
    await bench.wait_subs(served, 20_000)
    # Host reads first, then background reads, each class in order of admission. A read of an id
    # submitted again in the class of its dropped read, while that read's entry is still queued,
    # takes over the entry and its place.
    queued = {sub["job"]: stand.admitted[id(sub["record"])] for sub in aborted}

    def place(sub):
        admitted = stand.admitted[id(sub["record"])]
        old = subs.get(sub["job"])
        if sub in renewed and (old["job_class"] == 0) == (sub["job_class"] == 0):
            admitted = queued[sub["job"]]
        return sub["job_class"] != 0, admitted
    order = sorted(served, key=place)
    check_served(bench, stand, order, aborted, renewed)
    await bench.finish()


@cocotb.test()
async def test_abort_first_read_waiting(dut):
    """A host job whose first read waits for a slot behind 64 held reads is aborted; it completes
    aborted at once with no decode and never requests its read."""
    await waiting_reads(dut, 1501, [(100, dict())], [100])


@cocotb.test()
async def test_abort_read_behind_others(dut):
    """Five host first reads wait for a slot; the second and the last are aborted, not being at
    the head of the host queue, and complete at once; the other three are served in order."""
    waiting = [(job, dict()) for job in range(100, 105)]
    await waiting_reads(dut, 1502, waiting, [101, 104])


@cocotb.test()
async def test_abort_background_read_waiting(dut):
    """Three background first reads and a host one wait for a slot; the second background read
    is aborted and completes at once; the host read is served first, then the two background
    reads in order."""
    waiting = [(100, dict(job_class=1)), (101, dict(job_class=2)), (102, dict(job_class=3)),
               (103, dict())]
    await waiting_reads(dut, 1503, waiting, [101])


@cocotb.test()
async def test_abort_first_reread_waiting(dut):
    """Jobs submitted at re-read steps wait for a slot with their first re-read, host and
    background; the second of each queue is aborted and completes at once."""
    waiting = [(100, dict()), (101, dict(retry_list=1, start_step=2)),
               (102, dict(job_class=2, retry_list=1, start_step=1)),
               (103, dict(job_class=3, retry_list=1, start_step=3))]
    await waiting_reads(dut, 1504, waiting, [101, 103])


@cocotb.test()
async def test_abort_then_same_id_background(dut):
    """A waiting host read is aborted and its id is submitted again at once as a background job,
    while other host and background reads still wait; the new job is served once, after the host
    reads and after the background read that was queued before it."""
    waiting = [(100, dict()), (101, dict()), (102, dict()), (103, dict(job_class=1))]
    await waiting_reads(dut, 1505, waiting, [101], again=dict(job_class=2))


@cocotb.test()
async def test_abort_then_same_id_host(dut):
    """A waiting host read is aborted and its id is submitted again at once as a host job; the
    new job's read takes over the dropped read's entry, which waits behind the head, so it is
    served once, in the dropped read's place and before the background read."""
    waiting = [(100, dict()), (101, dict()), (102, dict()), (103, dict(job_class=1))]
    await waiting_reads(dut, 1506, waiting, [101], again=dict())


@cocotb.test()
async def test_abort_gathering_without_slot(dut):
    """A host soft attempt that waits to gather its first slot behind 64 held reads is aborted;
    it completes aborted at once and senses nothing, and the host read queued behind it is
    served once the slots free."""
    waiting = [(100, dict(start_step=16)), (101, dict())]
    await waiting_reads(dut, 1507, waiting, [100])


@cocotb.test()
async def test_abort_gathering_behind_another(dut):
    """Two host soft attempts wait for their first slot behind 64 held reads, and the second,
    queued behind the gathering one, is aborted; it completes aborted at once and senses nothing,
    and the first gathers its three slots once the slots free."""
    waiting = [(100, dict(start_step=16)), (101, dict(start_step=16))]
    await waiting_reads(dut, 1508, waiting, [101])


async def completes_after_failure(bench, attempt, failed, what):
    """Whether the soft attempt completed within READ_ERROR_LIMIT cycles of the cycle in which
    its failed packet ended; an error if not."""
    await bench.wait_for(lambda: attempt.get("completed") or
                         bench.cycle - failed > READ_ERROR_LIMIT, READ_ERROR_LIMIT + 10,
                         "the soft attempt")
    if not attempt.get("completed"):
        bench.error(f"the soft attempt had not completed {READ_ERROR_LIMIT} cycles after its "
                    f"{what} ended in cycle {failed}")
        return False
    bench.log.info("the soft attempt completed %d cycles after its failed packet",
                   attempt["record"].complete_cycle - failed)
    return True


async def gathering_failure(dut, seed, fault, free=1, sense=0):
    """Host jobs hold all slots but free. A host soft attempt takes the free slots and requests
    their sensings, and sensing sense returns with the given fault after three host reads were
    queued behind it, while the others are held. The attempt must complete with a read error
    within READ_ERROR_LIMIT of that packet and sense no more. The queued host reads then take its
    freed slot one after another, 200 cycles later the attempt's held sensings are released, and
    200 cycles after that the other held packets."""
    tiny = codes.get_profile("tiny")
    mid = codes.get_profile("mid")
    bench, stand = await start(dut, seed, {0: tiny, 1: mid})
    keep_record(bench)
    await stand.hold_slots(tiny, 64 - free)

    stand.faults[100] = lambda request: [fault, Fault("hold")] if request["sense_idx"] == sense \
        else [Fault("hold")]
    attempt = bench.submit(100, bench.new_page(mid), profile=1, start_step=16)
    await bench.wait_for(lambda: len(bench.seq_model.held) == 64, 2_000,
                         f"the {free} sensings of the soft attempt")
    hosts = [bench.submit(job, bench.new_page(tiny, rber=0.002)) for job in (101, 102, 103)]
    await bench.wait_for(lambda: all("record" in sub for sub in hosts), 2_000,
                         "the host reads to be admitted")
    await bench.cycles(100)
    sensings = {r["sense_idx"]: r for r in stand.requests_for_id(100)}
    if sorted(sensings) != list(range(free)):
        bench.error(f"the soft attempt sensed {sorted(sensings)} with {free} slots free")
        raise AssertionError("\n".join(bench.errors))
    bench.seq_model.release(lambda packet: packet.request is sensings[sense])
    await bench.wait_for(lambda: stand.end_of(sensings[sense]) is not None, 1_000,
                         "the failed packet to end")
    failed = stand.end_of(sensings[sense])
    if await completes_after_failure(bench, attempt, failed, "failed packet"):
        if attempt["record"].completion["status"] != STATUS_READ_ERROR:
            bench.error(f"the soft attempt completed with status "
                        f"{STATUS_NAMES.get(attempt['record'].completion['status'])}, expected "
                        f"read error")
    await bench.wait_for(lambda: stand.requests_of(hosts[0]["record"]) or
                         bench.cycle - failed > GRANT_LIMIT, GRANT_LIMIT + 10,
                         "the first host read")
    first = stand.requests_of(hosts[0]["record"])
    if not first:
        bench.error(f"job 101 had no slot {GRANT_LIMIT} cycles after the failed packet of the "
                    f"soft attempt ended")
    elif first[0]["slot"] != sensings[sense]["slot"]:
        bench.error(f"job 101 read into slot {first[0]['slot']}, expected slot "
                    f"{sensings[sense]['slot']} of the failed sensing")
    else:
        bench.log.info("job 101 was granted a slot %d cycles after the failed packet ended",
                       first[0]["cycle"] - failed)

    # the host reads are not held, so they take the freed slot one after another
    await bench.wait_for(lambda: all(sub.get("completed") for sub in hosts) or
                         bench.cycle - failed > HOSTS_LIMIT, HOSTS_LIMIT + 10, "the host reads")
    waiting = [sub["job"] for sub in hosts if not sub.get("completed")]
    if waiting:
        bench.error(f"jobs {waiting} had not completed {HOSTS_LIMIT} cycles after the failed "
                    f"packet of the soft attempt, with its slot free")
    await bench.cycles(200)
    stand.faults.clear()
    bench.seq_model.release(lambda packet: packet.request["job"] == 100)
    await bench.cycles(200)

    stand.release_holders()
    await bench.wait_subs(hosts, 20_000)
    later = [r for r in stand.requests_for_id(100) if r["cycle"] >= failed]
    if later:
        bench.error(f"the soft attempt requested sensings {[r['sense_idx'] for r in later]} after "
                    f"its failed packet")
    granted = [job for _, job in sorted((r["cycle"], r["job"]) for r in bench.seq_model.requests
                                        if r["job"] >= 64)]
    if granted != [100] * free + [101, 102, 103]:
        bench.error(f"reads granted to jobs {granted} after the held ones, expected the soft "
                    f"attempt's {free} sensings, then 101, 102 and 103")
    bench.cover["soft attempt failed while gathering"] += 1
    await bench.finish()


@cocotb.test()
async def test_last_slot_sensing_failed(dut):
    """Sensing 0 of a soft attempt in the last slot returns with read_fail on its first beat."""
    await gathering_failure(dut, 1511, Fault("fail", 0))


@cocotb.test()
async def test_last_slot_sensing_short(dut):
    """Sensing 0 of a soft attempt in the last slot returns one beat short."""
    await gathering_failure(dut, 1512, Fault("short", 1))


@cocotb.test()
async def test_last_slot_sensing_long(dut):
    """Sensing 0 of a soft attempt in the last slot returns one beat long."""
    await gathering_failure(dut, 1513, Fault("long", 1))


async def failed_sensing(dut, seed, sense, fault):
    """Sixty-one host jobs hold 61 slots and a host soft attempt takes the other three. One of
    its sensings returns at once with the given fault, the other two SLOW_SENSINGS cycles after
    it. The attempt must complete with a read error within READ_ERROR_LIMIT of the failed packet.
    Three host reads submitted then, their packets held, must get its slots as the packets into
    them end: the first at once, the other two only after the slow packets, and all decode their
    own data once released."""
    tiny = codes.get_profile("tiny")
    mid = codes.get_profile("mid")
    bench, stand = await start(dut, seed, {0: tiny, 1: mid})
    keep_record(bench)
    await stand.hold_slots(tiny, 61)

    stand.faults[100] = lambda request: [fault] if request["sense_idx"] == sense else \
        [Fault("hold")]
    attempt = bench.submit(100, bench.new_page(mid), profile=1, start_step=16)
    await bench.wait_for(lambda: len(stand.requests_for_id(100)) == 3, 2_000,
                         "the three sensings of the soft attempt")
    sensings = {r["sense_idx"]: r for r in stand.requests_for_id(100)}
    await bench.wait_for(lambda: stand.end_of(sensings[sense]) is not None, 1_000,
                         f"sensing {sense} to end")
    failed = stand.end_of(sensings[sense])
    await completes_after_failure(bench, attempt, failed, f"failed sensing {sense}")

    for job in (101, 102, 103):
        stand.faults[job] = lambda request: [Fault("hold")]
    hosts = [bench.submit(job, bench.new_page(tiny, rber=0.002)) for job in (101, 102, 103)]
    await bench.wait_for(lambda: all("record" in sub for sub in hosts), 2_000,
                         "the host reads to be admitted")
    first = hosts[0]["record"]
    await bench.wait_for(lambda: stand.requests_of(first) or
                         bench.cycle - stand.admitted[id(first)] > GRANT_LIMIT,
                         GRANT_LIMIT + 10, "the first host read")
    if not stand.requests_of(first):
        bench.error(f"job 101 had no slot {GRANT_LIMIT} cycles after its admission, with the "
                    f"slot of the failed sensing free")
    elif stand.requests_of(first)[0]["slot"] != sensings[sense]["slot"]:
        bench.error(f"job 101 read into slot {stand.requests_of(first)[0]['slot']}, expected "
                    f"slot {sensings[sense]['slot']} of the failed sensing")

    await bench.wait_for(lambda: bench.cycle >= failed + SLOW_SENSINGS, SLOW_SENSINGS + 10,
                         "the slow sensings")
    early = [sub["job"] for sub in hosts[1:] if stand.requests_of(sub["record"])]
    if early:
        bench.error(f"jobs {early} were granted a slot while the slow sensings were outstanding")
    bench.seq_model.release(lambda packet: packet.request["job"] == 100)
    slow = [sensings[k] for k in range(3) if k != sense]
    await bench.wait_for(lambda: all(stand.end_of(r) is not None for r in slow), 1_000,
                         "the slow sensings to end")
    ends = sorted(stand.end_of(r) for r in slow)
    await bench.wait_for(lambda: all(stand.requests_of(sub["record"]) for sub in hosts) or
                         bench.cycle - ends[-1] > GRANT_LIMIT, GRANT_LIMIT + 10,
                         "the host reads to be granted")
    for sub, end in zip(hosts[1:], ends):
        asked = stand.requests_of(sub["record"])
        if asked:
            bench.log.info("job %d was granted a slot %d cycles after a slow sensing ended",
                           sub["job"], asked[0]["cycle"] - end)
        if asked and asked[0]["cycle"] - end > GRANT_LIMIT:
            bench.error(f"job {sub['job']} was granted a slot {asked[0]['cycle'] - end} cycles "
                        f"after a slow sensing ended, more than {GRANT_LIMIT}")
    slots = sorted(stand.requests_of(sub["record"])[0]["slot"] for sub in hosts[1:]
                   if stand.requests_of(sub["record"]))
    if slots != sorted(r["slot"] for r in slow):
        bench.error(f"jobs 102 and 103 read into slots {slots}, expected the slots "
                    f"{sorted(r['slot'] for r in slow)} of the slow sensings")
    stand.faults.clear()
    bench.seq_model.release(lambda packet: packet.request["job"] >= 100)
    await bench.wait_subs(hosts, 5_000)
    stand.release_holders()
    bench.cover["soft attempt failed with sensings outstanding"] += 1
    await bench.finish()


@cocotb.test()
async def test_failed_sensing_0(dut):
    """Sensing 0 of a soft attempt fails at once, sensings 1 and 2 return 1,500 cycles later."""
    await failed_sensing(dut, 1521, 0, Fault("fail", 0))


@cocotb.test()
async def test_failed_sensing_1(dut):
    """Sensing 1 of a soft attempt fails at once, sensings 0 and 2 return 1,500 cycles later."""
    await failed_sensing(dut, 1522, 1, Fault("fail", 0))


@cocotb.test()
async def test_failed_sensing_2(dut):
    """Sensing 2 of a soft attempt fails at once, sensings 0 and 1 return 1,500 cycles later."""
    await failed_sensing(dut, 1523, 2, Fault("fail", 0))


@cocotb.test()
async def test_short_sensing_1(dut):
    """Sensing 1 of a soft attempt returns one beat short at once, the others 1,500 cycles
    later."""
    await failed_sensing(dut, 1524, 1, Fault("short", 1))


@cocotb.test()
async def test_two_slots_sensing_failed(dut):
    """A soft attempt holds two slots and waits for its third; sensing 1 fails while sensing 0 is
    held, and the attempt must neither gather the third slot nor request sensing 2."""
    await gathering_failure(dut, 1514, Fault("fail", 0), free=2, sense=1)
