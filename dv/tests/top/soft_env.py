import collections

import numpy as np

from kyl_model import block, channel, encoder, soft

from bench import Bench
import kyl_cover

CTX_FREE = 0
CTX_LOADING = 1
CTX_LOADED = 2
CTX_RUNNING = 3
CTX_SUSPENDED = 4
CTX_UNLOADING = 5
CTX_NAMES = {0: "free", 1: "loading", 2: "loaded", 3: "running", 4: "suspended", 5: "unloading"}

# threshold-voltage channels of the soft tests: sigma, retention shift
CHANNELS = {
    "light": (0.22, 0.0),
    "medium": (0.26, 0.0),
    "heavy": (0.31, 0.0),
    "hopeless": (0.40, 0.0),
    "shifted": (0.12, 0.36),
}
# LLR map of each channel, by map index
MAP_OF = {"light": 0, "medium": 1, "heavy": 2, "hopeless": 2, "shifted": 3}
MAP_CHANNELS = {0: "light", 1: "medium", 2: "heavy", 3: "shifted"}


def offset_index(value):
    return value & 0xFF


_maps = {}


def measured_maps():
    """One measured LLR map per channel kind, from a channel of its own seed."""
    if not _maps:
        for index, kind in MAP_CHANNELS.items():
            sigma, shift = CHANNELS[kind]
            measured = soft.measured_map(channel.NandChannel(sigma=sigma, shift=shift, seed=900),
                                         cells=60000)
            _maps[index] = (measured.one_sense, measured.three_sense)
        for index in range(len(MAP_CHANNELS), 8):
            _maps[index] = _maps[0]
    return _maps


def llr_map(index):
    one, three = measured_maps()[index]
    return soft.LlrMap(one, three)


class SoftBench(Bench):
    """The top bench with the soft contexts watched through their probes."""

    def __init__(self, dut, *args, watch=False, **kwargs):
        super().__init__(dut, *args, **kwargs)
        self.watch = watch
        self.contexts = {}
        self.context_log = []
        self.context_hooks = []
        self.pages_of = {}
        self.cover_states = {}

    async def start(self):
        await super().start()
        if not self.soft_cores:
            self.error("the build has no soft pool: soft_eligible is not in kyl_top")

    async def setup_soft(self, profiles, retry=None, ring=False):
        await self.setup(profiles, retry=retry, ring=ring)
        await self.load_llr(measured_maps())

    # pages
    def nand_page(self, profile, kind, seed, user=None, meta=None):
        sigma, shift = CHANNELS[kind]
        cells = channel.NandChannel(sigma=sigma, shift=shift, seed=seed)
        key = self.new_page(profile, cells=cells, user=user, meta=meta)
        self.pages_of[key] = kind
        return key

    def ladder_of(self, profile, key, offsets, budget=10, map_index=None):
        """Outcome of each ladder step on a stored page: for every read step (hard ok, one-sense
        ok), and for the soft attempt three-sense ok, each by the model's decoders. With offsets
        None only the soft attempt is decoded."""
        page = self.pages[key]
        kind = self.pages_of[key]
        llrs = llr_map(MAP_OF[kind] if map_index is None else map_index)
        steps = []
        for offset in [] if offsets is None else [0] + list(offsets):
            y = page.read(dict(offset_idx=offset, sense_idx=0))
            hard_result = self.codec.decode(profile, y)
            hard_ok = hard_result.success and self.codec.check(profile, hard_result.x, y).crc_ok
            soft_result = self.codec.soft_decode(profile, llrs.map_one(y), budget)
            soft_ok = soft_result.success and \
                self.codec.check(profile, soft_result.x, y).crc_ok
            steps.append((hard_ok, soft_ok))
        reads = [page.read(dict(offset_idx=0, sense_idx=k)) for k in range(3)]
        three = self.codec.soft_decode(profile, llrs.map_three(*reads), budget)
        three_ok = three.success and self.codec.check(profile, three.x, reads[0]).crc_ok
        return steps, three_ok, three

    def find_page(self, profile, kind, want, offsets=(), budget=10, tries=12, seed=0):
        """A page of the channel kind whose ladder outcome passes want(steps, three_ok, three)."""
        for attempt in range(tries):
            key = self.nand_page(profile, kind, seed=seed * 1000 + attempt)
            if want(*self.ladder_of(profile, key, offsets, budget)):
                return key
            del self.pages[key]
        raise AssertionError(f"no {kind} page of {profile.name} in {tries} tries gives the "
                             f"wanted ladder")

    # probes
    def soft_probe(self, core):
        return self.dut.g_soft[core].u_core

    def sample_contexts(self):
        states = {}
        for core in range(self.soft_cores):
            unit = self.soft_probe(core)
            state = split_array(unit.ctx_state, 2, 3)
            job = split_array(unit.ctx_job, 2, 7)
            host = split_array(unit.ctx_host, 2, 1)
            for ctx in range(2):
                states[(core, ctx)] = (state[ctx], job[ctx], host[ctx])
        return states

    async def watch_contexts(self):
        from cocotb.triggers import RisingEdge
        while True:
            await RisingEdge(self.dut.clk)
            if self.in_reset:
                continue
            try:
                states = self.sample_contexts()
            except (AttributeError, ValueError) as exc:
                self.error(f"soft context probes unreadable: {exc!r}")
                return
            if states != self.contexts:
                self.contexts = states
                self.context_log.append((self.cycle, states))
                self.note_contexts(states)
                kyl_cover.context_samples(self, states, self.cover_states)
                for hook in list(self.context_hooks):
                    hook(states)

    def note_contexts(self, states):
        for core in range(self.soft_cores):
            busy = [states[(core, ctx)] for ctx in range(2) if states[(core, ctx)][0] != CTX_FREE]
            for state, _, _ in busy:
                self.cover[f"soft core {core} context {CTX_NAMES.get(state, state)}"] += 1
            if len(busy) == 2:
                self.cover["both contexts of a soft core hold jobs"] += 1
                sizes = {self.z_of(job) for _, job, _ in busy}
                if None not in sizes and len(sizes) == 2:
                    self.cover["two contexts of one soft core with different Z"] += 1
        running = [core for core in range(self.soft_cores)
                   if any(states[(core, ctx)][0] == CTX_RUNNING for ctx in range(2))]
        if len(running) == self.soft_cores:
            self.cover["every soft core running"] += 1

    def z_of(self, job_id):
        job = self.model.jobs.get(job_id)
        return None if job is None or job.profile is None else job.profile.z

    def context_of(self, job_id):
        """(core, ctx, state) of the context that holds the job, or None."""
        for (core, ctx), (state, job, _) in self.contexts.items():
            if state != CTX_FREE and job == job_id:
                return core, ctx, state
        return None

    async def start_watch(self):
        import cocotb
        if self.soft_cores:
            cocotb.start_soon(self.watch_contexts())

    def cycles_in(self, job_id, state):
        """Cycles in which a context held the job in the given state, from the probe log."""
        total = 0
        log = self.context_log + [(self.cycle, None)]
        for (start, states), (end, _) in zip(log, log[1:]):
            if any(s == state and job == job_id for s, job, _ in states.values()):
                total += end - start
        return total

    def runs_on(self):
        """Per soft core, the jobs that ran on it in order of their first run."""
        seen = collections.defaultdict(list)
        for _, states in self.context_log:
            for (core, _), (state, job, _) in states.items():
                if state == CTX_RUNNING and job not in seen[core]:
                    seen[core].append(job)
        return seen


def split_array(handle, count, width):
    """Elements of a probe that may be an unpacked array or a packed vector, element 0 lowest."""
    try:
        return [int(handle[index].value) for index in range(count)]
    except (IndexError, TypeError, AttributeError, KeyError):
        value = handle.value.to_unsigned()
        return [(value >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def new_data(rng, profile):
    user = rng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
    meta = rng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
    return user, meta, encoder.encode(profile, user, meta)


def sched_word0(soft_share=64, credit_window=16):
    return block.SCHED0.pack(aging_shift=4, credit_window=credit_window, soft_share=soft_share)
