import bisect

from kyl_model import block, soft

import codes
from sched_env import Traffic, sched_word0
from pool_env import (CTX_LOADED, CTX_LOADING, DEFAULT_MAP, PRODUCTION_ITERATION, SETTINGS_SETTLE,
                      SoftBench, busy_page, median)
from aging import ELECTION, Queue, age_bound, iteration_cycles, load_cycles, wait_bound

HOST_LIVE = 8
BACKGROUND_LIVE = 6
BUDGET = 30
WINDOW = 16

# the delivered share of the soft-pool document, and a short form on the Z = 128 code
LONG_FORM = dict(code="production", warm_up=512, iterations=2048)
SHORT_FORM = dict(code="mid", warm_up=128, iterations=512)

# preemption points of a protected core with both kinds of work that the model must have judged
LEAST_ALTERNATIONS = 20

ALL_CLASS_MASK = 0xF
HOST_ONLY = 0x1

# a commit reaches the scheduler within SETTINGS_SETTLE cycles, and a winner that entered the
# election trees before it leaves them 4 cycles later
MASK_SETTLE = SETTINGS_SETTLE + 4


def share_tolerance(iterations, code, iteration, cores=block.NUM_SOFT):
    """The bound of Kyllini-LDPC soft pool, section Delivered share, on |b - e N|, as a part of
    N, with g the passes against the credit that one job end can cost on this profile; the last
    term, the target held at 255 for a share of 128, is for two protectable cores only."""
    passes = 1 + (ELECTION + load_cycles(code)) // iteration
    bound = passes * (iterations / 30 + 4) + iterations / 120 + 5
    if cores >= block.NUM_SOFT:
        bound += iterations / 1024
    return bound / iterations


def two_sided(share, cores, quick_hosts):
    """Whether b / N is held within the tolerance on both sides. With hosts that converge at
    once, a core whose background context is unprotected, or whose target is 128 or less, runs
    it between two host jobs, so only the lower side holds."""
    if not quick_hosts:
        return True
    return block.core_target(share, cores) > 128 and \
        (cores < block.NUM_SOFT or share > block.ONE_CORE_SHARE)


def quick_page(bench, profile, die):
    """A clean page whose three-sense soft decode converges in its first iteration."""
    key = bench.new_page(profile, rber=0.0, die=die)
    x = bench.pages[key].x
    result = soft.decode_fixed(profile, soft.LlrMap(*DEFAULT_MAP).map_three(x, x, x), BUDGET)
    if not result.success or result.iterations != 1:
        raise AssertionError(f"a clean page decodes in {result.iterations} iterations, not one")
    return key


class Steady:
    """Cycles in which the steady load of Kyllini-LDPC soft pool, section Delivered share, is
    broken: no host job or no background job soft-eligible."""

    def __init__(self, probes):
        self.probes = probes
        self.no_host = []
        self.no_background = []
        probes.cycle_hooks.append(self.sample)

    def sample(self, cycle):
        probes = self.probes
        if not probes.eligible & ~probes.background_mask:
            self.no_host.append(cycle)
        if not probes.eligible & probes.background_mask:
            self.no_background.append(cycle)

    @staticmethod
    def count(cycles, low, high):
        return bisect.bisect_right(cycles, high) - bisect.bisect_left(cycles, low)

    def host_gaps(self, low, high):
        """Cycles of [low, high] with no host job soft-eligible, which the background wait's
        steady stream of host soft work excludes."""
        return self.count(self.no_host, low, high)


def soft_masks(host_only):
    """Class masks of every core, with the soft core host_only (0 or 1) kept to host work."""
    masks = [ALL_CLASS_MASK] * (block.NUM_HARD + block.NUM_SOFT)
    if host_only is not None:
        masks[block.NUM_HARD + host_only] = HOST_ONLY
    return masks


class ShareScene:
    """Host and background soft attempts that keep both soft cores busy and a job of each kind
    soft-eligible, for measuring the delivered share over windows of iterations."""

    def __init__(self, bench, code, form, quick_hosts):
        self.bench = bench
        self.code = code
        self.form = form
        self.quick_hosts = quick_hosts
        self.probes = bench.probes
        self.queue = Queue(self.probes)
        self.steady = Steady(self.probes)
        self.pages = [busy_page(bench, code, die=die) for die in range(4)]
        self.host_pages = [quick_page(bench, code, die=4 + die) for die in range(4)] \
            if quick_hosts else self.pages
        self.hosts = Traffic(bench, ids=range(0, 40))
        self.background = Traffic(bench, ids=range(40, 128))
        self.running = True
        self.hosts.on_done.append(self.submit_host)
        self.background.on_done.append(self.submit_background)

    def submit_host(self, *_):
        if self.running:
            self.hosts.submit(self.bench.rng.choice(self.host_pages), profile=0, job_class=0,
                              start_step=16, iter_budget=BUDGET)

    def submit_background(self, *_):
        if self.running:
            self.background.submit(self.bench.rng.choice(self.pages), profile=0,
                                   job_class=self.bench.rng.choice([2, 3]), start_step=16,
                                   iter_budget=BUDGET)

    def start(self):
        # host work first, so that the first background waits already meet the steady stream
        for _ in range(HOST_LIVE):
            self.submit_host()
        for _ in range(BACKGROUND_LIVE):
            self.submit_background()

    def counted(self, taken):
        return sum(self.probes.class_iterations(taken))

    async def measure(self, share, cores, taken, name, host_only=None):
        """Wait out the warm-up after the table committed at cycle taken, measure b / N over the
        window against e for Q = cores and judge the background waits that began in it, and the
        placements on the soft core host_only since the commit."""
        bench, probes, form = self.bench, self.probes, self.form
        iteration = probes.iteration_limit
        span = form["warm_up"] + form["iterations"]
        await bench.wait_for(lambda: self.counted(taken) >= form["warm_up"],
                             form["warm_up"] * iteration,
                             f"{form['warm_up']} soft iterations after the table of {name} took "
                             f"effect")
        start = bench.cycle
        choices_before = dict(probes.choices)
        await bench.wait_for(lambda: self.counted(taken) >= span, form["iterations"] * iteration,
                             f"{form['iterations']} soft iterations in the window of {name}")
        end = bench.cycle
        no_host = self.steady.count(self.steady.no_host, start + 1, end)
        no_background = self.steady.count(self.steady.no_background, start + 1, end)

        in_window = [entry for entry in probes.iterations if start < entry[0] <= end]
        total = len(in_window)
        background_iterations = sum(1 for entry in in_window if not entry[4])
        measured = background_iterations / total if total else 0.0
        expected = block.expected_share(share, cores)
        lengths = probes.iteration_lengths()
        tolerance = share_tolerance(total, self.code, iteration_cycles(self.code), cores)
        judged = {outcome: count - choices_before.get(outcome, 0)
                  for outcome, count in probes.choices.items()}
        alternations = judged.get("alternating", 0)
        bench.log.info("%s: share %d/256, %d soft cores allowed background work, %s hosts on the "
                       "%s code: %d background of %d iterations in cycles %d to %d, delivered "
                       "%.3f, expected e = %.3f, tolerance %.3f; steady load broken in %d "
                       "(no host) and %d (no background) of %d cycles; iteration %d cycles, "
                       "median measured %d; preemption points in the window %s", name, share,
                       cores,
                       "one-iteration" if self.quick_hosts else "busy", form["code"],
                       background_iterations, total, start, end, measured, expected, tolerance,
                       no_host, no_background, end - start, iteration_cycles(self.code),
                       median(lengths, 0),
                       ", ".join(f"{k} {v}" for k, v in sorted(judged.items()) if v))
        error = measured - expected
        if not two_sided(share, cores, self.quick_hosts):
            if error < -tolerance:
                bench.error(f"{name}: delivered share {measured:.3f} below {expected:.3f} less "
                            f"{tolerance:.3f}")
        elif abs(error) > tolerance:
            bench.error(f"{name}: delivered share {measured:.3f} over {total} iterations, "
                        f"expected {expected:.3f} at share {share} with {cores} soft cores "
                        f"allowed background work, tolerance {tolerance:.3f}")
        if no_host or no_background:
            bench.error(f"{name}: scene not held: in {no_host} cycles no host job and in "
                        f"{no_background} no background job was soft-eligible")
        if share and alternations < LEAST_ALTERNATIONS:
            bench.error(f"{name}: only {alternations} preemption points of a protected core with "
                        f"host and background work were judged, at least {LEAST_ALTERNATIONS}")
        self.judge_waits(share, cores, taken, end)
        if host_only is not None:
            self.judge_mask(host_only, taken, end, name)
        return measured

    def judge_mask(self, core, taken, end, name):
        """No background job dispatched after the commit loads into a soft core whose class mask
        allows host work only. A job placed there before the commit may stay and end there."""
        probes = self.probes
        loads = [(cycle, job) for cycle, where, _, old, state, job, host in probes.transitions
                 if where == core and old == CTX_LOADING and state == CTX_LOADED and not host and
                 taken < cycle <= end]
        wrong = []
        for cycle, job in loads:
            falls = [when for when, level in probes.edges.get(job, []) if not level and
                     when <= cycle]
            if not falls or falls[-1] > taken + MASK_SETTLE:
                wrong.append((job, falls[-1] if falls else None, cycle))
        self.bench.log.info("%s: %d background loads on soft core %d after the commit, %d of "
                            "them dispatched after it", name, len(loads), core, len(wrong))
        if wrong:
            self.bench.error(f"{name}: background jobs (job, dispatch, loaded) {wrong[:4]} on "
                             f"soft core {core}, whose class mask allows host work only since "
                             f"cycle {taken}")

    def judge_waits(self, share, cores, taken, end):
        """The background wait of the soft-pool document, with both contexts' jobs ahead: the
        credit bound A where it is stated and a host job was soft-eligible in every cycle of the
        wait, else the age bound A_L. Every wait that began after the table took effect is judged
        when it ended by the window's end, or is past its bound then."""
        bench = self.bench
        slowest = iteration_cycles(self.code)
        worst = None
        judged = still_waiting = unsteady = 0
        kinds = set()
        for job, rise, dispatch, ahead in self.queue.waits(taken, end):
            bound, kind = wait_bound(self.code, slowest, share, WINDOW, ahead, resident=2,
                                     budget=BUDGET, shortest=1 if self.quick_hosts else BUDGET,
                                     longest=BUDGET, cores=cores)
            if dispatch is not None and dispatch > end:
                dispatch = None
            waited = (end if dispatch is None else dispatch) - rise
            # the credit bound needs host work in every cycle of the wait, the age bound none
            if kind == "A" and self.steady.host_gaps(rise, rise + waited):
                bound, kind = age_bound(self.code, slowest, ahead, BUDGET, BUDGET), "A_L"
                unsteady += 1
            if dispatch is None and waited <= bound:
                still_waiting += 1
                continue
            kinds.add(kind)
            judged += 1
            if worst is None or waited > worst[0]:
                worst = (waited, job, ahead, bound)
            if waited > bound:
                bench.error(f"background job {job} waited {waited} cycles for the soft pool "
                            f"with {ahead} background jobs ahead of it, bound {kind} {bound}")
        summary = (f"{judged} judged, {still_waiting} still waiting within their bound at the "
                   f"window's end, {unsteady} held to A_L for a cycle without host work")
        if worst is not None:
            bench.log.info("background waits against %s: %s; longest %d cycles (job %d, %d "
                           "ahead, bound %d); iteration at most %d cycles",
                           "/".join(sorted(kinds)), summary, *worst, slowest)
        else:
            bench.log.info("background waits: %s", summary)

    async def finish(self):
        # the jobs still live are aborted rather than decoded to the end, to keep the run short
        self.running = False
        self.bench.check_budgets(BUDGET)
        for job in sorted(self.hosts.live | self.background.live):
            if job in self.bench.model.jobs:
                await self.bench.write(block.REG_ABORT, job)
        await self.bench.finish()


async def share_bench(dut, seed, long, phases):
    form = LONG_FORM if long else SHORT_FORM
    code = codes.get_profile(form["code"])
    iteration = PRODUCTION_ITERATION if form["code"] == "production" else 300
    span = form["warm_up"] + form["iterations"]
    max_cycles = 20_000 + phases * span * iteration
    bench = SoftBench(dut, seed=seed, max_cycles=max_cycles, cpl_ready=1.0, sreq_ready=1.0,
                      latency=(0, 8), axis_pause=0.0, sub_gap=0.0)
    await bench.start()
    await bench.setup({0: code}, epoch=0x21)
    bench.probes.iteration_limit = iteration
    return bench, code, form


async def share_run(dut, share, seed, long, quick_hosts=False, host_only=None):
    """The delivered share at one share, with the soft core host_only kept to host work."""
    bench, code, form = await share_bench(dut, seed, long, phases=1)
    scene = ShareScene(bench, code, form, quick_hosts)
    await bench.set_sched(word0=sched_word0(soft_share=share, credit_window=WINDOW),
                          masks=soft_masks(host_only))
    taken = bench.apb_commit_cycles[-1]
    scene.start()
    cores = block.NUM_SOFT - (host_only is not None)
    name = f"soft_share_{'quick_' if quick_hosts else ''}{share}" + \
        (f"_core{host_only}_host" if host_only is not None else "")
    await scene.measure(share, cores, taken, name, host_only)
    bench.probes.dump(name)
    await scene.finish()


async def share_mask_swaps(dut, share, seed, long, phases):
    """The delivered share of each phase of a run whose scheduling-table commits change the
    soft cores that may take background work under traffic; phases lists the host-only soft
    core of each phase, or None."""
    bench, code, form = await share_bench(dut, seed, long, phases=len(phases))
    scene = ShareScene(bench, code, form, quick_hosts=False)
    word0 = sched_word0(soft_share=share, credit_window=WINDOW)
    results = []
    for index, host_only in enumerate(phases):
        await bench.set_sched(word0=word0, masks=soft_masks(host_only))
        taken = bench.apb_commit_cycles[-1]
        if index == 0:
            scene.start()
        cores = block.NUM_SOFT - (host_only is not None)
        kept = "no core" if host_only is None else f"core {host_only}"
        name = f"phase {index} ({kept} kept to host work)"
        measured = await scene.measure(share, cores, taken, name, host_only)
        results.append((name, cores, measured))
    bench.log.info("share %d by phase: %s", share,
                   "; ".join(f"{name} {measured:.3f} of expected "
                             f"{block.expected_share(share, cores):.3f}"
                             for name, cores, measured in results))
    bench.probes.dump(f"soft_share_swaps_{share}")
    await scene.finish()
