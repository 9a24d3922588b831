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


class SlotModel:
    """Slot states, queues and counts of the allocator as the slots document gives them.

    A request accepted in one cycle can be granted from the next, host requests before
    background ones and background ones only below the quota, each on the lowest free slot.
    A release or a packet end changes a slot's state from the next cycle.
    """

    def __init__(self, quota):
        self.quota = quota
        self.state = [FREE] * NUM_SLOTS
        self.background = [False] * NUM_SLOTS
        self.owner = [None] * NUM_SLOTS
        self.arms = [0] * NUM_SLOTS
        self.host = deque()
        self.waiting = deque()

    def free_slots(self):
        return [s for s in range(NUM_SLOTS) if self.state[s] == FREE]

    def background_count(self):
        return sum(1 for s in range(NUM_SLOTS) if self.background[s])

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
                 "release_count", "release_slots", "end_valid", "end_slot", "issue_room"):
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
