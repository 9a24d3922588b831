import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_PERIOD_NS = 2.5
NUM_SLOTS = 64
NUM_JOBS = 128
SLOT_W = 6
SEQ_MODULUS = 16

FREE, ARMED, HELD, PENDING = "free", "armed", "held", "release pending"


class SlotStates:
    """The state, class and owner of every slot, and the release and packet-end rules that both
    models of the allocator share."""

    def __init__(self, quota):
        self.quota = quota
        self.state = [FREE] * NUM_SLOTS
        self.background = [False] * NUM_SLOTS
        self.owner = [None] * NUM_SLOTS
        self.arms = [0] * NUM_SLOTS

    def free_slots(self):
        return [s for s in range(NUM_SLOTS) if self.state[s] == FREE]

    def background_count(self):
        return sum(1 for s in range(NUM_SLOTS) if self.background[s])

    def settle(self, end_slot, released):
        """A release frees a slot whose packet has ended, a packet end one released before."""
        for slot in released:
            if self.state[slot] == HELD or slot == end_slot:
                self.free(slot)
            else:
                self.state[slot] = PENDING
        if end_slot is not None and end_slot not in released:
            if self.state[end_slot] == PENDING:
                self.free(end_slot)
            else:
                self.state[end_slot] = HELD

    def free(self, slot):
        self.state[slot] = FREE
        self.background[slot] = False


class SlotModel(SlotStates):
    """Slot states, queues and counts of the allocator as the slots document gives them.

    A request accepted in one cycle can be granted from the next, host requests before
    background ones and background ones only below the quota, each on the lowest free slot.
    A release or a packet end changes a slot's state from the next cycle.
    """

    def __init__(self, quota):
        super().__init__(quota)
        self.host = deque()
        self.waiting = deque()

    def grant(self, cycle, room):
        """The request and slot of this cycle's grant, or None."""
        free = self.free_slots()
        if not room or not free:
            return None
        if self.host and self.host[0][1] < cycle:
            return self.host, free[0], False
        if self.waiting and self.waiting[0][1] < cycle and self.background_count() < self.quota:
            return self.waiting, free[0], True
        return None

    def step(self, grant, end_slot, released):
        """State of the next cycle after a grant, a packet end and a release in this one."""
        if grant is not None:
            queue, slot, background = grant
            job, _ = queue.popleft()
            self.state[slot] = ARMED
            self.background[slot] = background
            self.owner[slot] = job
            self.arms[slot] += 1
        self.settle(end_slot, released)


def pack_slots(slots):
    value = 0
    for index, slot in enumerate(slots):
        value |= slot << (SLOT_W * index)
    return value


async def start(dut, quota):
    # written at once, ahead of the first evaluation of the start state
    dut.rst_n.set(Immediate(0))
    dut.clk.set(Immediate(0))
    for name in ("intake_valid", "intake_job", "intake_background", "intake_three",
                 "intake_holds_slot", "intake_slot", "abort_mark", "release_valid",
                 "release_count", "release_slots", "end_valid", "end_slot", "end_error",
                 "issue_room"):
        getattr(dut, name).value = 0
    dut.quota.value = quota
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def release_traffic(dut, rng, quota, cycles):
    """Random single-slot requests, packet ends and releases of one to three slots, with
    releases aimed at held slots, at armed slots and at the slot whose packet ends in the same
    cycle; returns how often each release case was met."""
    model = SlotModel(quota)
    seen = Counter()
    idle_jobs = deque(range(NUM_JOBS))
    await start(dut, quota)

    for cycle in range(cycles):
        await FallingEdge(dut.clk)

        # a new request of an idle job
        request = None
        if idle_jobs and rng.random() < 0.5:
            request = (idle_jobs.popleft(), rng.random() < 0.4)
        dut.intake_valid.value = int(request is not None)
        dut.intake_job.value = request[0] if request else 0
        dut.intake_background.value = int(request[1]) if request else 0

        room = rng.random() < 0.9
        dut.issue_room.value = int(room)

        # one packet end, of a slot with a packet outstanding
        busy = [s for s in range(NUM_SLOTS) if model.state[s] in (ARMED, PENDING)]
        end_slot = rng.choice(busy) if busy and rng.random() < 0.45 else None
        dut.end_valid.value = int(end_slot is not None)
        dut.end_slot.value = end_slot if end_slot is not None else 0

        # a release of slots that are held or armed, at times the slot whose packet ends now
        held = [s for s in range(NUM_SLOTS) if model.state[s] in (HELD, ARMED)]
        released = []
        if held and rng.random() < 0.3:
            count = rng.randint(1, min(3, len(held)))
            released = rng.sample(held, count)
            if end_slot is not None and model.state[end_slot] == ARMED and rng.random() < 0.5:
                released[0] = end_slot
                released = list(dict.fromkeys(released))
        dut.release_valid.value = int(bool(released))
        dut.release_count.value = len(released)
        dut.release_slots.value = pack_slots(released)

        await ReadOnly()
        assert int(dut.intake_ready.value) == 1, \
            f"cycle {cycle}: intake_ready low out of reset"
        free = model.free_slots()
        assert int(dut.free_count.value) == len(free), \
            f"cycle {cycle}: free count {int(dut.free_count.value)}, expected {len(free)}"
        assert int(dut.background_count.value) == model.background_count(), \
            f"cycle {cycle}: background count {int(dut.background_count.value)}, " \
            f"expected {model.background_count()}"
        if end_slot is not None:
            assert int(dut.end_job.value) == model.owner[end_slot], \
                f"cycle {cycle}: end of slot {end_slot} names job {int(dut.end_job.value)}, " \
                f"expected {model.owner[end_slot]}"

        grant = model.grant(cycle, room)
        assert int(dut.issue_valid.value) == int(grant is not None), \
            f"cycle {cycle}: issue_valid {int(dut.issue_valid.value)}, expected " \
            f"{int(grant is not None)} with {len(free)} free slots"
        if grant is not None:
            queue, slot, _ = grant
            assert int(dut.issue_slot.value) == slot, \
                f"cycle {cycle}: grant of slot {int(dut.issue_slot.value)}, lowest free {slot}"
            assert int(dut.issue_job.value) == queue[0][0], \
                f"cycle {cycle}: grant to job {int(dut.issue_job.value)}, expected {queue[0][0]}"
            assert int(dut.issue_seq.value) == (model.arms[slot] + 1) % SEQ_MODULUS, \
                f"cycle {cycle}: slot {slot} armed with sequence {int(dut.issue_seq.value)}"

        for slot in released:
            if slot == end_slot:
                seen["release in the cycle of the packet end"] += 1
            elif model.state[slot] == ARMED:
                seen["release with the packet outstanding"] += 1
            else:
                seen["release of a held slot"] += 1
        if end_slot is not None and model.state[end_slot] == PENDING:
            seen["packet end of a release-pending slot"] += 1
        seen[f"release of {len(released)} slots"] += 1

        if request is not None:
            (model.waiting if request[1] else model.host).append((request[0], cycle))
        for slot in released:
            if model.state[slot] != FREE:
                idle_jobs.append(model.owner[slot])
        model.step(grant, end_slot, released)

    await FallingEdge(dut.clk)
    return seen


@cocotb.test()
async def test_release_rules(dut):
    """Releases of held slots, of slots whose packet is outstanding and of slots whose packet
    ends in the same cycle free each slot in the cycle that the slots document gives, the counts
    and grants follow, and the intake is ready in every cycle out of reset."""
    rng = random.Random(f"{cocotb.RANDOM_SEED}:release_rules")
    seen = await release_traffic(dut, rng, quota=24, cycles=6000)
    dut._log.info("release cases: %s", dict(seen))
    for case in ("release of a held slot", "release with the packet outstanding",
                 "release in the cycle of the packet end", "packet end of a release-pending slot",
                 "release of 2 slots", "release of 3 slots"):
        assert seen[case] >= 20, f"{case}: {seen[case]} times"


GATHER_SENSES = 3


class QueueModel(SlotStates):
    """The four request queues, the slot states, drops and cancels of the allocator as the slots
    document gives them, cycle by cycle.

    An intake is (job, background, three) for a read that holds no slot, or (job, background,
    False, slot) for a re-read. Reads that have requested no packet wait as one entry per job,
    queue and class, which the job's next read of that queue and class takes over. A waiting read
    of a job whose mark was seen is never granted and is dropped through a pick register, lowest
    job first, in a cycle without a packet end or the cancel of a gathering request that holds
    slots. A failed packet into a slot of the gathering request stops it in the cycle the packet
    ends.
    """

    def __init__(self, quota):
        super().__init__(quota)
        self.gathering = [False] * NUM_SLOTS
        self.queues = {"host": deque(), "background": deque()}
        self.waiting = {"host": set(), "background": set(), "reread": set()}
        self.gather = deque()
        self.gather_waiting = {}
        self.reread = deque()
        self.gather_known = False
        self.gather_marked = False
        self.taken = 0
        self.drop_due = set()
        self.pick = None

    @staticmethod
    def kind(intake):
        """The queue an intake joins."""
        if intake is None:
            return None
        if len(intake) > 3 and intake[3] is not None:
            return "reread"
        if intake[2]:
            return "gather"
        return "background" if intake[1] else "host"

    def all_waiting(self):
        return self.waiting["host"] | self.waiting["background"] | self.waiting["reread"] | \
            set(self.gather_waiting)

    def evaluate(self, intake, room, end):
        """This cycle's decision: grant, cancel and the queue heads that leave."""
        free = self.free_slots()
        below = self.background_count() < self.quota
        head = self.gather[0] if self.gather else None
        kind = self.kind(intake)
        decision = {"pick": None, "slot": None, "cancel": None, "dead": [], "head": head,
                    "takeover_head": False}

        head_waits = head is not None and self.gather_waiting.get(head[0]) == head[1]
        decision["takeover_head"] = head is not None and kind == "gather" and \
            (intake[0], intake[1]) == head
        gather_live = head is not None and (self.taken > 0 or head_waits)
        if head is not None and self.taken == 0 and not head_waits and \
                not decision["takeover_head"]:
            decision["dead"].append("gather")
        gather_cancel = head is not None and self.taken > 0 and self.gather_known and \
            self.gather_marked and end is None
        gather_failed = end is not None and end[1] and self.gathering[end[0]]
        drop = self.pick is not None and end is None and not gather_cancel
        gather_go = gather_live and self.gather_known and not self.gather_marked and \
            not gather_failed and bool(free) and (not head[1] or below)
        singles_open = head is None or (head[1] and not below)

        reread_go = False
        if self.reread:
            job = self.reread[0][0]
            if job in self.waiting["reread"]:
                reread_go = job not in self.drop_due
            else:
                decision["dead"].append("reread")

        ready = {}
        for name in ("host", "background"):
            queue = self.queues[name]
            job = queue[0] if queue else None
            live = job is not None and job in self.waiting[name]
            if job is not None and not live and not (kind == name and intake[0] == job):
                decision["dead"].append(name)
            ready[name] = live and job not in self.drop_due and bool(free) and singles_open \
                and (name == "host" or (below and not self.queues["host"]))

        if room:
            if self.reread:
                if reread_go:
                    decision["pick"] = "reread"
            elif gather_go:
                decision["pick"] = "gather"
            elif ready["host"]:
                decision["pick"] = "host"
            elif ready["background"]:
                decision["pick"] = "background"
        pick = decision["pick"]
        if pick == "reread":
            decision["job"], decision["slot"], decision["sense"] = *self.reread[0], 0
        elif pick == "gather":
            decision["job"], decision["slot"], decision["sense"] = head[0], free[0], self.taken
        elif pick is not None:
            decision["job"], decision["slot"], decision["sense"] = \
                self.queues[pick][0], free[0], 0

        if gather_failed or gather_cancel:
            decision["cancel"] = (head[0], self.taken, GATHER_SENSES - self.taken,
                                  "failed" if gather_failed else "gather")
        elif drop:
            job = self.pick
            if job in self.waiting["reread"]:
                decision["cancel"] = (job, 1, 1, "reread")
            elif job in self.gather_waiting:
                decision["cancel"] = (job, 0, GATHER_SENSES, "three")
            else:
                decision["cancel"] = (job, 0, 1, "single")
        decision["drop_held"] = self.pick is not None and not drop
        return decision

    def advance(self, decision, intake, end, released, marks):
        """State of the next cycle after this cycle's decision and inputs."""
        pick = decision["pick"]
        cancel = decision["cancel"]
        dropped = cancel[0] if cancel is not None and cancel[3] in \
            ("single", "three", "reread") else None
        kind = self.kind(intake)
        head = decision["head"]

        # drop pick and marked waiting reads
        open_due = set(self.drop_due)
        open_due.discard(dropped)
        if self.pick is None or dropped is not None:
            self.pick = min(open_due) if open_due else None
        for name in ("host", "background", "reread"):
            if pick == name:
                self.waiting[name].discard(decision["job"])
            self.waiting[name].discard(dropped)
        if pick == "gather":
            self.gather_waiting.pop(head[0], None)
        self.gather_waiting.pop(dropped, None)
        if kind in ("host", "background", "reread"):
            self.waiting[kind].add(intake[0])
        elif kind == "gather":
            self.gather_waiting[intake[0]] = intake[1]
        self.drop_due = self.all_waiting() & set(marks)

        # queues, one entry per job, queue and class
        for name in ("host", "background"):
            queue = self.queues[name]
            taken_over = kind == name and intake[0] in queue
            if pick == name or name in decision["dead"]:
                queue.popleft()
            if kind == name and not taken_over:
                queue.append(intake[0])
        if pick == "reread" or "reread" in decision["dead"]:
            self.reread.popleft()
        if kind == "reread":
            self.reread.append((intake[0], intake[3]))

        gather_pop = (pick == "gather" and self.taken == GATHER_SENSES - 1) or \
            "gather" in decision["dead"] or \
            (cancel is not None and cancel[3] in ("gather", "failed"))
        self.gather_known = head is not None and not gather_pop and \
            not decision["takeover_head"]
        self.gather_marked = head is not None and head[0] in marks
        taken_over = kind == "gather" and (intake[0], intake[1]) in self.gather
        if pick == "gather":
            self.gathering[decision["slot"]] = True
            self.taken += 1
        if gather_pop:
            self.gather.popleft()
            self.taken = 0
            self.gathering = [False] * NUM_SLOTS
        if kind == "gather" and not taken_over:
            self.gather.append((intake[0], intake[1]))

        # slots
        end_slot = end[0] if end is not None else None
        if pick is not None:
            slot = decision["slot"]
            self.state[slot] = ARMED
            if pick != "reread":
                self.background[slot] = pick == "background" or (pick == "gather" and head[1])
                self.owner[slot] = decision["job"]
            self.arms[slot] += 1
        self.settle(end_slot, released)


class QueueBench:
    """Drives the allocator one cycle at a time and checks every output against QueueModel."""

    def __init__(self, dut, quota):
        self.dut = dut
        self.model = QueueModel(quota)
        self.cycle = 0

    async def step(self, intake=None, room=True, end=None, released=(), marks=frozenset()):
        dut, model = self.dut, self.model
        await FallingEdge(dut.clk)
        reread = QueueModel.kind(intake) == "reread"
        dut.intake_valid.value = int(intake is not None)
        dut.intake_job.value = intake[0] if intake else 0
        dut.intake_background.value = int(intake[1]) if intake else 0
        dut.intake_three.value = int(intake[2]) if intake else 0
        dut.intake_holds_slot.value = int(reread)
        dut.intake_slot.value = intake[3] if reread else 0
        dut.issue_room.value = int(room)
        dut.end_valid.value = int(end is not None)
        dut.end_slot.value = end[0] if end else 0
        dut.end_error.value = int(end[1]) if end else 0
        dut.release_valid.value = int(bool(released))
        dut.release_count.value = len(released)
        dut.release_slots.value = pack_slots(released)
        dut.abort_mark.value = sum(1 << job for job in marks)

        await ReadOnly()
        where = f"cycle {self.cycle}"
        decision = model.evaluate(intake, room, end)
        assert int(dut.free_count.value) == len(model.free_slots()), \
            f"{where}: free count {int(dut.free_count.value)}, expected {len(model.free_slots())}"
        assert int(dut.background_count.value) == model.background_count(), \
            f"{where}: background count {int(dut.background_count.value)}, expected " \
            f"{model.background_count()}"
        if end is not None:
            assert int(dut.end_job.value) == model.owner[end[0]], \
                f"{where}: end of slot {end[0]} names job {int(dut.end_job.value)}"
        granted = decision["pick"] is not None
        issued = (int(dut.issue_job.value), int(dut.issue_slot.value),
                  int(dut.issue_sense_idx.value)) if int(dut.issue_valid.value) else None
        expected = (decision["job"], decision["slot"], decision["sense"]) if granted else None
        assert issued == expected, f"{where}: issue {issued}, expected {expected}"
        if granted:
            assert int(dut.issue_seq.value) == (model.arms[decision["slot"]] + 1) % SEQ_MODULUS, \
                f"{where}: slot {decision['slot']} armed with sequence {int(dut.issue_seq.value)}"
        cancel = (int(dut.cancel_job.value), int(dut.cancel_taken.value),
                  int(dut.cancel_dropped.value)) if int(dut.cancel_valid.value) else None
        expected = decision["cancel"][:3] if decision["cancel"] is not None else None
        assert cancel == expected, f"{where}: cancel {cancel}, expected {expected}"

        model.advance(decision, intake, end, released, marks)
        self.cycle += 1
        return decision


async def fill_slots(bench, jobs, background=False):
    """One single-slot request a cycle for each job, granted as it arrives."""
    for job in jobs:
        await bench.step(intake=(job, background, False))
    await bench.step()


@cocotb.test()
async def test_abort_of_waiting_reads(dut):
    """Single-slot reads that wait for a slot, at the head and deep in the host and background
    queues, are never requested once their job's mark is seen, and each is cancelled with no slot
    taken, lowest job first. Ids cancelled this way are submitted again while the cancelled
    entries still wait, at the head and deep, in the same class and in the other: each new read
    is granted exactly once and in its class, and every cancelled entry that no read took over
    leaves its queue without a slot."""
    bench = QueueBench(dut, quota=24)
    await start(dut, 24)
    holders = list(range(NUM_SLOTS))
    await fill_slots(bench, holders)
    assert not bench.model.free_slots()

    for job in (64, 65, 66, 67):
        await bench.step(intake=(job, False, False))
    for job in (68, 69, 70):
        await bench.step(intake=(job, True, False))

    # 64 is submitted again as a host read in the cycle after its cancel, while its entry heads
    # the queue
    marks = {64, 66, 67, 68, 69}
    cancels = []
    intake = None
    for _ in range(12):
        decision = await bench.step(intake=intake, marks=frozenset(marks))
        intake = None
        if decision["cancel"] is not None:
            job = decision["cancel"][0]
            cancels.append(job)
            marks.discard(job)
            if job == 64:
                intake = (64, False, False)
    assert cancels == [64, 66, 67, 68, 69], f"cancels {cancels}"
    assert list(bench.model.queues["host"]) == [64, 65, 66, 67], "entries left the host queue"

    # 66 again as a host read deep in the queue, 67 as a background read while its host entry
    # waits, 68 as a host read and 69 as a background read after their entries left
    for job, in_background in ((66, False), (67, True), (68, False), (69, True)):
        await bench.step(intake=(job, in_background, False))

    # free two slots a cycle and collect the grants
    grants = []
    order = deque(holders)
    while order or bench.model.queues["host"] or bench.model.queues["background"]:
        end = (order[0], False) if order else None
        released = [order.popleft()] if order else []
        if order and released:
            released.append(order.popleft())
        decision = await bench.step(end=end, released=released)
        if decision["pick"] is not None:
            grants.append((decision["job"], decision["pick"]))
        assert bench.cycle < 1000, "queues never drained"
    assert grants == [(64, "host"), (65, "host"), (66, "host"), (68, "host"),
                      (70, "background"), (67, "background"), (69, "background")], \
        f"grants {grants}"


@cocotb.test()
async def test_cancel_beside_gathering_cancel(dut):
    """A waiting single-slot read whose cancel meets the cancel of an aborted gathering request
    goes in the next cycle without a packet end, and each cancel names its job once."""
    bench = QueueBench(dut, quota=24)
    await start(dut, 24)
    await fill_slots(bench, range(NUM_SLOTS - 1))
    await bench.step(intake=(100, False, True))
    await bench.step(intake=(101, True, False))
    for _ in range(4):
        await bench.step()
    assert bench.model.taken == 1, "gathering request holds no slot"

    # 101 marked first, 100 one cycle later, a packet end in the cycle after they meet
    marks = {101}
    seen = []
    for offset in range(8):
        if offset == 1:
            marks = {100, 101}
        end = (5, False) if offset == 3 else None
        decision = await bench.step(end=end, marks=marks)
        if decision["cancel"] is not None:
            seen.append((offset, decision["cancel"][0], decision["cancel"][3]))
        if offset == 2:
            assert decision["drop_held"], "the single cancel did not meet the gathering one"
    assert seen == [(2, 100, "gather"), (4, 101, "single")], f"cancels {seen}"


@cocotb.test()
async def test_failed_gathering(dut):
    """A failed packet into a slot of the gathering request stops it in the cycle the packet
    ends, with the slots it holds, also in a cycle with a free slot; a failed packet of another
    job does not; and the next gathering request then gathers."""
    bench = QueueBench(dut, quota=24)
    await start(dut, 24)
    await fill_slots(bench, range(NUM_SLOTS - 2))
    await bench.step(intake=(100, False, True))
    await bench.step(intake=(101, False, True))
    for _ in range(4):
        await bench.step()
    assert bench.model.taken == 2

    # a failure of another job's packet, then a free slot and the failure of sensing 0
    await bench.step(end=(3, True))
    await bench.step(released=[3])
    decision = await bench.step(end=(NUM_SLOTS - 2, True))
    assert decision["cancel"] == (100, 2, 1, "failed"), f"cancel {decision['cancel']}"
    assert decision["pick"] is None, "gathering request granted beside its failed packet"
    decision = await bench.step()
    assert decision["pick"] is None, "slot granted to a request that waits a cycle as head"
    decision = await bench.step()
    assert (decision["pick"], decision.get("job")) == ("gather", 101)

    # a failure with one slot taken
    for slot in (4, 5):
        await bench.step(end=(slot, False), released=[slot])
    for _ in range(3):
        await bench.step()
    await bench.step(intake=(102, True, True))
    for _ in range(4):
        await bench.step()
    assert bench.model.gather[0][0] == 102 and bench.model.taken == 0
    await bench.step(end=(6, False), released=[6])
    for _ in range(2):
        await bench.step()
    assert bench.model.taken == 1
    slot = next(s for s in range(NUM_SLOTS) if bench.model.gathering[s])
    decision = await bench.step(end=(slot, True))
    assert decision["cancel"] == (102, 1, 2, "failed"), f"cancel {decision['cancel']}"


@cocotb.test()
async def test_abort_of_waiting_soft_attempt_and_reread(dut):
    """A soft attempt that waits behind the gathering request, and a re-read that waits for room
    in the sense request FIFO, are dropped once their job's mark is seen, without a slot freeing
    and without room: the soft attempt with no slot taken and all three sensings dropped, the
    re-read with the slot it holds. The ids of two dropped soft attempts are submitted again while
    their entries still wait, one in the same class, which takes over its entry and place, and one
    in the other class, which joins the queue's end while its old entry leaves without a slot."""
    bench = QueueBench(dut, quota=24)
    await start(dut, 24)
    await fill_slots(bench, range(NUM_SLOTS - 2))
    for job in (100, 101, 102, 103):
        await bench.step(intake=(job, False, True))
    for _ in range(4):
        await bench.step()
    assert bench.model.taken == 2
    assert [entry[0] for entry in bench.model.gather] == [100, 101, 102, 103]

    seen = []
    for _ in range(6):
        decision = await bench.step(marks={101, 103})
        if decision["cancel"] is not None:
            seen.append(decision["cancel"])
    assert seen == [(101, 0, GATHER_SENSES, "three"), (103, 0, GATHER_SENSES, "three")], \
        f"cancels {seen}"
    await bench.step(intake=(101, False, True))
    await bench.step(intake=(103, True, True))
    assert bench.model.gather == deque([(100, False), (101, False), (102, False), (103, False),
                                        (103, True)])

    # a re-read of job 7 waits for room and is dropped with its slot
    await bench.step(end=(7, False))
    await bench.step(intake=(7, False, False, 7), room=False)
    seen = []
    for _ in range(6):
        decision = await bench.step(room=False, marks={7})
        if decision["cancel"] is not None:
            seen.append(decision["cancel"])
        seen += decision["dead"]
    assert seen == [(7, 1, 1, "reread"), "reread"], f"cancels and dead entries {seen}"
    decision = await bench.step(released=[7])
    assert decision["pick"] is None

    # free slots and collect the gathering grants
    grants = []
    for slot in range(NUM_SLOTS - 2):
        if slot == 7:
            continue
        decision = await bench.step(end=(slot, False), released=[slot])
        if decision["pick"] is not None:
            grants.append((decision["job"], decision["pick"]))
    for _ in range(8):
        decision = await bench.step()
        if decision["pick"] is not None:
            grants.append((decision["job"], decision["pick"]))
    assert [job for job, _ in grants] == [100, 101, 101, 101, 102, 102, 102, 103, 103, 103], \
        f"grants {grants}"


class Read:
    """One read request of a job, as the job table and ingest around the allocator see it."""

    def __init__(self, job, background, three, slot=None):
        self.job = job
        self.background = background
        self.three = three
        self.reread = slot is not None
        self.slots = [] if slot is None else [slot]
        self.issued = 0
        self.outstanding = set()
        self.stopped = False
        self.ended = False

    def intake(self):
        if self.reread:
            return (self.job, self.background, False, self.slots[0])
        return (self.job, self.background, self.three)

    def complete(self):
        return not self.outstanding and \
            (self.stopped or self.issued == (GATHER_SENSES if self.three else 1))


@cocotb.test()
async def test_abort_and_failure_traffic(dut):
    """20,000 cycles of single-slot, gathering and re-read requests of both classes, in phases
    that hold packets back and phases that end them, with abort marks on live reads, failed
    packets, and ids submitted again soon after their reads were dropped. Every output agrees
    with the model in every cycle, no read is granted once its job's mark is seen or after it
    ended, and each case below is met."""
    rng = random.Random(f"{cocotb.RANDOM_SEED}:abort_traffic")
    quota = 24
    bench = QueueBench(dut, quota)
    model = bench.model
    await start(dut, quota)
    seen = Counter()
    idle = deque(range(NUM_JOBS))
    reads = {}
    rereads = deque()
    slot_read = [None] * NUM_SLOTS
    marks = set()
    marked_at = {}
    finishing = []
    again = {}

    def end_read(read, cycle):
        read.ended = True
        if not read.three and not read.stopped and rng.random() < 0.3:
            rereads.append(Read(read.job, read.background, False, read.slots[0]))
            return
        finishing.append((cycle + rng.choice((1, 1, 2, 5, 12)), read))

    for cycle in range(20000):
        holding = (cycle // 500) % 2 == 0

        # completions whose time has come, one release a cycle
        released = []
        finishing.sort(key=lambda item: item[0])
        for item in list(finishing):
            due, read = item
            if due > cycle or (read.slots and released):
                continue
            finishing.remove(item)
            released = list(read.slots)
            marks.discard(read.job)
            del reads[read.job]
            if rng.random() < 0.6:
                idle.appendleft(read.job)
            else:
                idle.append(read.job)

        intake = None
        if rereads and rng.random() < 0.5:
            read = rereads.popleft()
            reads[read.job] = read
            intake = read.intake()
        elif idle and rng.random() < 0.35:
            job = idle.popleft()
            if job in again and rng.random() < 0.7:
                read = Read(job, again.pop(job), True)
            else:
                read = Read(job, rng.random() < 0.4, rng.random() < 0.2)
            reads[job] = read
            intake = read.intake()
            kind = QueueModel.kind(intake)
            if kind == "gather":
                if (job, read.background) in model.gather:
                    at_head = model.gather[0] == (job, read.background)
                    seen[f"gather entry taken over {'at the head' if at_head else 'deep'}"] += 1
                if (job, not read.background) in model.gather:
                    seen["gather read in the other class beside a dropped entry"] += 1
            else:
                other = "host" if kind == "background" else "background"
                if job in model.queues[kind]:
                    at_head = model.queues[kind][0] == job
                    seen[f"entry taken over {'at the head' if at_head else 'deep'}"] += 1
                if job in model.queues[other]:
                    seen["read in the other class beside a dropped entry"] += 1

        if reads and rng.random() < 0.05:
            heads = [queue[0] for queue in model.queues.values() if queue]
            heads += [queue[0][0] for queue in (model.gather, model.reread) if queue]
            heads = [head for head in heads if head in reads]
            job = rng.choice(heads) if heads and rng.random() < 0.4 else rng.choice(sorted(reads))
            if job not in marks:
                marks.add(job)
                marked_at[job] = cycle

        end = None
        busy = [s for s in range(NUM_SLOTS) if model.state[s] in (ARMED, PENDING)]
        gathering = [s for s in busy if model.gathering[s]]
        if gathering and rng.random() < 0.05:
            end = (rng.choice(gathering), rng.random() < 0.5)
        elif busy and rng.random() < (0.06 if holding else 0.6):
            end = (rng.choice(busy), rng.random() < 0.12)

        positions = {name: list(model.queues[name]) for name in ("host", "background")}
        positions["gather"] = [entry[0] for entry in model.gather]
        room = rng.random() < (0.9 if cycle % 3000 > 200 else 0.1)
        decision = await bench.step(intake=intake, room=room, end=end, released=released,
                                    marks=frozenset(marks))

        for name in decision["dead"]:
            seen[f"dropped {name} entry left its queue"] += 1
        if decision["drop_held"]:
            if end is not None:
                seen["drop held by a packet end"] += 1
            elif decision["cancel"] is not None and decision["cancel"][3] == "gather":
                seen["drop held by a gathering cancel"] += 1

        if decision["pick"] is not None:
            read = reads[decision["job"]]
            assert not read.ended, f"cycle {cycle}: grant to job {read.job} after its read ended"
            assert read.job not in marks or marked_at[read.job] >= cycle - 1, \
                f"cycle {cycle}: grant to job {read.job} marked since cycle {marked_at[read.job]}"
            if not read.reread:
                read.slots.append(decision["slot"])
            read.issued += 1
            read.outstanding.add(decision["slot"])
            slot_read[decision["slot"]] = read

        if decision["cancel"] is not None:
            job, taken, _, kind = decision["cancel"]
            read = reads[job]
            assert not read.ended, f"cycle {cycle}: cancel of job {job} after its read ended"
            read.stopped = True
            if kind == "single":
                name = "background" if read.background else "host"
                where = "at the head" if positions[name][0] == job else "deep"
                seen[f"{name} read dropped {where}"] += 1
                end_read(read, cycle)
            elif kind == "three":
                where = "at the head" if positions["gather"][0] == job else "deep"
                seen[f"soft attempt dropped {where}"] += 1
                again[job] = read.background
                end_read(read, cycle)
            elif kind == "reread":
                seen["re-read dropped"] += 1
                end_read(read, cycle)
            elif kind == "failed":
                seen[f"gathering stopped by a failure with {taken} slots"] += 1
            elif read.complete():
                end_read(read, cycle)

        if end is not None:
            read = slot_read[end[0]]
            read.outstanding.discard(end[0])
            if read.ended:
                seen["packet end after its read ended"] += 1
            elif end[1]:
                if read.three and len(read.slots) == GATHER_SENSES:
                    seen["soft attempt failed after gathering"] += 1
                read.stopped = True
                end_read(read, cycle)
            elif read.complete():
                end_read(read, cycle)

    dut._log.info("cases: %s", dict(seen))
    for case, least in (("host read dropped at the head", 20),
                        ("host read dropped deep", 20),
                        ("background read dropped at the head", 20),
                        ("background read dropped deep", 20),
                        ("soft attempt dropped at the head", 5),
                        ("soft attempt dropped deep", 5),
                        ("re-read dropped", 5),
                        ("dropped host entry left its queue", 10),
                        ("dropped background entry left its queue", 10),
                        ("dropped gather entry left its queue", 5),
                        ("dropped reread entry left its queue", 5),
                        ("entry taken over at the head", 2),
                        ("entry taken over deep", 5),
                        ("read in the other class beside a dropped entry", 5),
                        ("gather entry taken over deep", 2),
                        ("gather entry taken over at the head", 1),
                        ("drop held by a packet end", 10),
                        ("drop held by a gathering cancel", 1),
                        ("gathering stopped by a failure with 1 slots", 10),
                        ("gathering stopped by a failure with 2 slots", 10),
                        ("soft attempt failed after gathering", 10),
                        ("packet end after its read ended", 20)):
        assert seen[case] >= least, f"{case}: {seen[case]} times"
