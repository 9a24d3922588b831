import logging

import cocotb
from cocotb.types import LogicArray

from kyl_model import block

from pool_env import (CTX_FREE, CTX_LOADED, CTX_LOADING, CTX_RUNNING, JOB_BITS, SOFT_CORES,
                      MemoCodec, SoftProbes)
from sched_env import ALL_CLASSES

CTX_STATE_BITS = 3
STAMP_BITS = 32

BACKGROUND_RUNNING = 10
BACKGROUND_SENT_BACK = 84
HOST = 117


class Port:
    def __init__(self, width):
        self.width = width
        self.set(0)

    def set(self, word):
        self.value = LogicArray.from_unsigned(word, self.width)


class CorePorts:
    def __init__(self):
        self.ctx_state = Port(2 * CTX_STATE_BITS)
        self.ctx_job = Port(2 * JOB_BITS)
        self.ctx_host = Port(2)
        self.iteration_done = Port(1)
        self.iteration_host = Port(1)
        self.lanes = [(CTX_FREE, 0, 0), (CTX_FREE, 0, 0)]

    def show(self, ctx, state, job=0, host=0):
        self.lanes[ctx] = (state, job, host)
        self.ctx_state.set(sum(lane[0] << (CTX_STATE_BITS * index)
                               for index, lane in enumerate(self.lanes)))
        self.ctx_job.set(sum(lane[1] << (JOB_BITS * index)
                             for index, lane in enumerate(self.lanes)))
        self.ctx_host.set(sum(lane[2] << index for index, lane in enumerate(self.lanes)))


class Generate:
    def __init__(self):
        self.u_core = CorePorts()


class TopPorts:
    """The ports of kyl_top that the soft-pool monitor reads, driven by a scene."""

    def __init__(self):
        self._path = "scene"
        self.soft_eligible = Port(block.NUM_JOBS)
        self.soft_dispatch_valid = Port(1)
        self.soft_dispatch_job = Port(JOB_BITS)
        self.soft_dispatch_core = Port(1)
        self.soft_dispatch_ctx = Port(1)
        self.llr_return_valid = Port(1)
        self.llr_return_ready = Port(1)
        self.llr_return = Port(JOB_BITS + STAMP_BITS)
        self.cancel_req_valid = Port(1)
        self.cancel_req_core = Port(1)
        self.cancel_req_ctx = Port(1)
        # every core enabled and none draining, as after reset
        self.core_enabled = Port(block.NUM_CORES)
        self.core_enabled.set((1 << block.NUM_CORES) - 1)
        self.core_draining = Port(block.NUM_CORES)
        self.g_soft = None
        self.generates = [Generate() for _ in range(SOFT_CORES)]

    def _id(self, name, extended=False):
        return self.generates[int(name[len("g_soft["):-1])]

    def core(self, index):
        return self.generates[index].u_core


class SceneBench:
    """The parts of the testbench that the monitor reads, with no design behind them."""

    def __init__(self, log):
        self.dut = TopPorts()
        self.model = block.BlockModel(MemoCodec(), soft_cores=SOFT_CORES)
        self.mask_history = [(0, list(ALL_CLASSES))]
        self.errors = []
        self.log = log
        self.cycle = 0
        self.eligible = 0

    def error(self, message):
        self.errors.append(message)


class Scene:
    def __init__(self, log):
        self.bench = SceneBench(log)
        self.top = self.bench.dut
        self.probes = SoftProbes(self.bench)
        self.probes.background_mask = 1 << BACKGROUND_RUNNING | 1 << BACKGROUND_SENT_BACK

    def eligible(self, job, level):
        if level:
            self.bench.eligible |= 1 << job
        else:
            self.bench.eligible &= ~(1 << job)
        self.top.soft_eligible.set(self.bench.eligible)

    def dispatch(self, job, core, ctx):
        self.top.soft_dispatch_valid.set(1)
        self.top.soft_dispatch_job.set(job)
        self.top.soft_dispatch_core.set(core)
        self.top.soft_dispatch_ctx.set(ctx)

    def hand_back(self, job):
        self.top.llr_return_valid.set(1)
        self.top.llr_return_ready.set(1)
        self.top.llr_return.set(job << STAMP_BITS)

    def cancel_request(self, core, ctx):
        self.top.cancel_req_valid.set(1)
        self.top.cancel_req_core.set(core)
        self.top.cancel_req_ctx.set(ctx)

    def run(self, events, last, kind="S3"):
        """Sample every cycle up to last, applying each cycle's events first. The dispatch and
        return ports hold for one cycle, and a job's soft_eligible bit falls in the cycle after
        its dispatch and rises in the cycle after its return."""
        for cycle in range(1, last + 1):
            self.bench.cycle = cycle
            for event in events.get(cycle, []):
                event(self)
            self.probes.sample(cycle)
            for port in (self.top.soft_dispatch_valid, self.top.llr_return_valid,
                         self.top.llr_return_ready, self.top.cancel_req_valid):
                port.set(0)
        return [error for error in self.bench.errors if error.startswith(kind)]


def placement_scene(log, background_dispatch, host_core, hand_back=True):
    """Soft core 0 runs a background job in context 0, and host job 117 is dispatched in cycle
    20 to soft core host_core, context 1, and loads from cycle 40 to 60. Background job 84 is
    dispatched to soft core 1 in the cycle given, if any, and the host job's launch cancels its
    load before the core shows it, so the generator hands it back in cycle 30."""
    events = {
        1: [lambda s: s.core(0).show(0, CTX_RUNNING, BACKGROUND_RUNNING),
            lambda s: s.eligible(HOST, 1)],
        20: [lambda s: s.dispatch(HOST, host_core, 1)],
        21: [lambda s: s.eligible(HOST, 0)],
        40: [lambda s: s.core(host_core).show(1, CTX_LOADING, HOST, 1)],
        60: [lambda s: s.core(host_core).show(1, CTX_LOADED, HOST, 1)],
    }
    if background_dispatch is not None:
        events.setdefault(1, []).append(lambda s: s.eligible(BACKGROUND_SENT_BACK, 1))
        events.setdefault(background_dispatch, []).append(
            lambda s: s.dispatch(BACKGROUND_SENT_BACK, 1, 0))
        events.setdefault(background_dispatch + 1, []).append(
            lambda s: s.eligible(BACKGROUND_SENT_BACK, 0))
        if hand_back:
            events.setdefault(30, []).append(lambda s: s.hand_back(BACKGROUND_SENT_BACK))
            events.setdefault(31, []).append(lambda s: s.eligible(BACKGROUND_SENT_BACK, 1))
    scene = Scene(log)
    scene.core = scene.top.core
    faults = scene.run(events, 80)
    return faults, scene


def add(events, cycle, *actions):
    events.setdefault(cycle, []).extend(actions)


def background_load(events, start, end=None, shown=True):
    """Background job 84 dispatched to soft core 1 context 0 in cycle start. With shown the core
    shows its load from start + 5, and with end the load ends cancelled there and the generator
    hands the job back two cycles later, so it is soft-eligible again a cycle after that."""
    job = BACKGROUND_SENT_BACK
    add(events, start, lambda s: s.dispatch(job, 1, 0))
    add(events, start + 1, lambda s: s.eligible(job, 0))
    if shown:
        add(events, start + 5, lambda s: s.core(1).show(0, CTX_LOADING, job))
    if end is not None:
        if shown:
            add(events, end, lambda s: s.core(1).show(0, CTX_FREE))
        add(events, end + 2, lambda s: s.hand_back(job))
        add(events, end + 3, lambda s: s.eligible(job, 1))


def kept_scene(log, second, shown_first=True):
    """Background job 84 is dispatched, and its load is cancelled without a cancel request, so
    its mark is set, also when the core took no column of it (shown_first false). It is
    dispatched again in cycle 30, and second names what its second load
    meets: 'cancel' ends it cancelled with no request, 'request' with a cancel request of the
    scheduler, and 'finished' lets it finish before a third load is cancelled without one."""
    events = {1: [lambda s: s.eligible(BACKGROUND_SENT_BACK, 1)]}
    background_load(events, 4, 20, shown=shown_first)
    if second == "request":
        add(events, 40, lambda s: s.cancel_request(1, 0))
    if second == "finished":
        background_load(events, 30)
        add(events, 45, lambda s: s.core(1).show(0, CTX_LOADED, BACKGROUND_SENT_BACK))
        # the core hands the job back, so it is eligible again and placed once more
        add(events, 50, lambda s: s.core(1).show(0, CTX_FREE))
        add(events, 51, lambda s: s.eligible(BACKGROUND_SENT_BACK, 1))
        background_load(events, 60, 75)
    else:
        background_load(events, 30, 45)
    scene = Scene(log)
    scene.core = scene.top.core
    faults = scene.run(events, 90, kind="kept")
    return faults, scene


def check_scenes(log):
    """Run the scenes and return what went against expectation."""
    wrong = []

    faults, scene = placement_scene(log, background_dispatch=10, host_core=0)
    if faults:
        wrong.append(f"a host job placed beside running background work while a dispatch "
                     f"held the other core failed: {faults}")
    if [note[1:] for note in scene.probes.reserved_placements] != \
            [(HOST, 0, 1, [BACKGROUND_SENT_BACK])]:
        wrong.append(f"the placement that only the reservation made right was not noted: "
                     f"{scene.probes.reserved_placements}")
    if scene.probes.reservations.held:
        wrong.append(f"reservations left after the load and the return: "
                     f"{scene.probes.reservations.held}")
    other = [error for error in scene.bench.errors if not error.startswith("S3")]
    if other:
        wrong.append(f"other checks fired on the recorded scene: {other}")

    faults, _ = placement_scene(log, background_dispatch=None, host_core=0)
    if len(faults) != 1 or "at its dispatch" not in faults[0]:
        wrong.append(f"a host job placed beside running background work while the other core "
                     f"was idle was not failed once at its dispatch: {faults}")

    faults, _ = placement_scene(log, background_dispatch=22, host_core=0)
    if len(faults) != 1:
        wrong.append(f"a dispatch to the idle core after the host job's own hid the wrong "
                     f"placement: {faults}")

    faults, _ = placement_scene(log, background_dispatch=None, host_core=1)
    if faults:
        wrong.append(f"a host job placed on the idle core failed: {faults}")

    faults, scene = placement_scene(log, background_dispatch=10, host_core=0, hand_back=False)
    if faults or BACKGROUND_SENT_BACK not in [job for job, _ in
                                              scene.probes.reservations.held.values()]:
        wrong.append(f"a reservation without a return did not hold: {faults}, "
                     f"{scene.probes.reservations.held}")

    for second, shown_first in (("cancel", True), ("cancel", False)):
        faults, scene = kept_scene(log, second, shown_first)
        if len(faults) != 1:
            wrong.append(f"a second cancel of a background job with no finished load between, "
                         f"the first {'shown' if shown_first else 'not shown'} at the core, was "
                         f"not failed once: {faults} ({scene.probes.kept.summary()})")
    for second, what in (("request", "with a cancel request"),
                         ("finished", "after a finished load")):
        faults, scene = kept_scene(log, second)
        other = [error for error in scene.bench.errors if not error.startswith("kept")]
        if faults or other:
            wrong.append(f"a second cancel {what} failed: {faults + other} "
                         f"({scene.probes.kept.summary()})")
    return wrong


@cocotb.test()
async def test_placement_monitor(dut):
    """The placement check of the soft-pool monitor, fed scenes without the design: the recorded
    case of a host job placed beside running background work while a background load dispatched
    to the other core was cancelled before that core showed it passes, and the same placement
    with the other core idle, or taken only after the host job's dispatch, fails. The kept-load
    check fails a background job whose load is cancelled twice with no finished load between and
    no cancel request for the second, and passes the second cancel when the scheduler requested
    it or a load of the job finished in between."""
    log = logging.getLogger("cocotb.scene")
    wrong = check_scenes(log)
    assert not wrong, "\n".join(wrong)
