import os
from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, ReadOnly

from kyl_bench import (DEC_HDR, DEC_RESULT, FILL_REQ, FILL_WORD, LLR_BITS, SOFT_LOAD,
                       SOFT_RETURN, FillLines, UnitBench, bits_to_words, join_lanes, split_lanes)
from kyl_model import channel, encoder, soft
from kyl_model.block import DECODER_SOFT

LANES = 256
CONTEXTS = 2

FREE, LOADING, LOADED, RUNNING, SUSPENDED, UNLOADING = range(6)
STATE_NAMES = ["free", "loading", "loaded", "running", "suspended", "unloading"]

# legal changes of a context state from one cycle to the next
NEXT_STATES = {
    FREE: {FREE, LOADING},
    LOADING: {LOADING, LOADED, RUNNING, UNLOADING, FREE},
    LOADED: {LOADED, RUNNING, UNLOADING, FREE},
    RUNNING: {RUNNING, SUSPENDED, UNLOADING},
    SUSPENDED: {SUSPENDED, RUNNING, UNLOADING, FREE},
    UNLOADING: {UNLOADING, FREE},
}

SUSPENDED_MAX = (1 << 32) - 1

INPUTS = ["load_valid", "load_ctx", "load_column", "load_llr", "load_last", "load_desc",
          "cancel_valid", "cancel_ctx", "fill_req_ready", "fill_word_valid", "fill_word",
          "commit_valid", "commit_profile", "commit_bank", "switch_valid", "switch_ctx",
          "yield_valid", "yield_ctx", "result_ready", "return_ready", "out_ready"]
OUTPUTS = ["load_ready", "fill_req_valid", "iteration_done", "result_valid", "return_valid",
           "out_valid"]

PORT_STRUCTS = {"load_desc": SOFT_LOAD, "fill_req": (FILL_REQ, CONTEXTS),
                "fill_word": FILL_WORD, "result": DEC_RESULT, "return_data": SOFT_RETURN,
                "out_hdr": DEC_HDR}


def iteration_estimate(profile):
    """Upper estimate of one pass in cycles, for watchdogs only."""
    return 2 * profile.soft_count + 4 * profile.mb + 64


class Job:
    def __init__(self, job, profile, llr, budget, desc, codeword=None, expected=None):
        self.job = job
        self.profile = profile
        self.llr = np.asarray(llr, dtype=np.int64)
        self.budget = budget
        self.codeword = codeword
        self.desc = desc
        self.expected = expected if expected is not None else \
            soft.decode_fixed(profile, self.llr, budget)
        # decode (result or output), return, cancel, either (decode or return)
        self.outcome = "decode"
        self.ctx = None
        self.iterations_seen = 0
        self.iteration_cycles = []
        self.load_started_at = None
        self.loaded_at = None
        self.started_at = None
        self.finished_at = None
        self.finished_how = None
        self.done = Event()

    @property
    def host(self):
        return self.desc["host"]

    def load_words(self, rng):
        """load_llr of every block column; lanes at and above Z hold random values."""
        z = self.profile.z
        words = []
        for column in range(self.profile.nb):
            values = list(self.llr[column * z:(column + 1) * z])
            values += [rng.getrandbits(LLR_BITS) for _ in range(LANES - z)]
            words.append(join_lanes(values, LLR_BITS))
        return words


class SoftCoreBench(UnitBench):
    """Drivers and monitors of one soft core, all stepped from one loop at the falling edge."""

    def __init__(self, dut, test_name, core_id=6, out_ready_rate=0.7, result_ready_rate=0.7,
                 return_ready_rate=0.7, fill_gap_rate=0.2, fill_noise_rate=0.2,
                 load_gap_rate=0.1, fill_ready_rate=0.6, fill_chain_rate=0.5):
        super().__init__(dut, test_name)
        self.core_id = core_id
        self.np_rng = np.random.default_rng(self.rng.getrandbits(32))
        self.out_ready_rate = out_ready_rate
        self.result_ready_rate = result_ready_rate
        self.return_ready_rate = return_ready_rate
        self.load_gap_rate = load_gap_rate
        self.banks = {}
        self.jobs = {}
        self.in_flight = set()
        self.all_done = Event()
        self.all_done.set()

        # load port
        self.load_queue = deque()
        self.load = None
        self.load_beat = None

        # fill bus, a line per context
        self.fill = FillLines(self, CONTEXTS, ready_rate=fill_ready_rate, gap_rate=fill_gap_rate,
                              noise_rate=fill_noise_rate, chain_rate=fill_chain_rate)

        # control
        self.commit_queue = deque()
        self.pulses = deque()

        # monitors
        self.out_beats = []
        self.out_hdr = None
        self.states = [FREE] * CONTEXTS
        self.running_history = deque([None] * 4, maxlen=4)
        self.iteration_pulses = []
        self.ctx_jobs = [None] * CONTEXTS
        self.pass_started = [None] * CONTEXTS
        self.suspended = [0] * CONTEXTS
        self.reported_suspended = []
        self.state_log = []
        self.watchers = []
        self.cancelled = {}
        self.last_switch = None
        self.trace_from = int(os.environ.get("KYL_TRACE_FROM", "0"))
        self.trace_until = int(os.environ.get("KYL_TRACE", "0"))

    # setup
    async def start(self, reset_cycles=4):
        self.drive_zero(INPUTS)
        self.start_clock()
        self.check_widths(PORT_STRUCTS)
        await self.hold_reset(reset_cycles)
        cocotb.start_soon(self.run())
        await self.cycles(2)
        self.check_reset_state()

    def check_reset_state(self):
        dut = self.dut
        states = self.read_states()
        if states != [FREE] * CONTEXTS:
            self.error(f"context states {self.state_text(states)} after reset")
        if int(dut.ctx_job.value) != 0 or int(dut.ctx_host.value) != 0:
            self.error("ctx_job or ctx_host not zero after reset")
        if not int(dut.idle.value):
            self.error("idle low after reset")

    async def reset(self, cycles=5):
        """Reset in mid-traffic: every job in flight is dropped and must leave no trace."""
        dut = self.dut
        self.in_reset = True
        for job_id in list(self.in_flight):
            job = self.jobs[job_id]
            job.finished_how = "reset"
            self.finish(job)
        self.load_queue.clear()
        self.load = None
        self.load_beat = None
        self.fill.reset()
        self.pulses.clear()
        self.held.clear()
        self.out_beats, self.out_hdr = [], None
        self.ctx_jobs = [None] * CONTEXTS
        self.suspended = [0] * CONTEXTS
        await FallingEdge(dut.clk)
        await self.hold_reset(cycles, OUTPUTS)
        await ReadOnly()
        self.states = self.read_states()
        self.in_reset = False
        await FallingEdge(dut.clk)
        await ReadOnly()
        self.check_reset_state()

    # profile store
    def write_bank(self, prof_index, bank, profile, gen):
        self.banks[(prof_index, bank)] = (profile, gen)

    def commit(self, prof_index, bank):
        self.commit_queue.append((prof_index, bank))

    # jobs
    def make_job(self, job_id, prof_index, bank, llr, budget, host, codeword=None, step=None):
        profile, gen = self.banks[(prof_index, bank)]
        desc = dict(job=job_id, slot=self.rng.randrange(64), profile=prof_index, bank=bank,
                    gen=gen, step=self.rng.randrange(17) if step is None else step,
                    host=int(host), iter_budget=budget, buf_addr=self.rng.getrandbits(58) << 6)
        return Job(job_id, profile, llr, budget, desc, codeword=codeword)

    def submit(self, job, ctx, abort_after=None):
        """Queue a load of job into ctx; abort_after stops the load after that many beats."""
        assert job.job not in self.in_flight, f"job {job.job} is already in flight"
        profile, gen = self.banks[(job.desc["profile"], job.desc["bank"])]
        assert profile is job.profile and gen == job.desc["gen"], "job does not match its bank"
        self.jobs[job.job] = job
        self.in_flight.add(job.job)
        self.all_done.clear()
        job.done.clear()
        job.ctx = ctx
        job.iterations_seen = 0
        job.iteration_cycles = []
        job.load_started_at = job.loaded_at = job.started_at = None
        job.finished_at = job.finished_how = None
        self.load_queue.append((job, ctx, abort_after))

    def finish(self, job, how=None):
        if how is not None:
            job.finished_how = how
        job.finished_at = self.cycle
        self.in_flight.discard(job.job)
        job.done.set()
        if not self.in_flight:
            self.all_done.set()

    # waiting, each with a cycle watchdog
    async def wait_job(self, job, limit_cycles):
        await self.wait_event(job.done, limit_cycles)

    async def wait_all(self, limit_cycles):
        await self.wait_event(self.all_done, limit_cycles)

    async def wait_until(self, condition, limit_cycles, what):
        for _ in range(limit_cycles):
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if condition():
                await FallingEdge(self.dut.clk)
                return
        raise AssertionError(f"watchdog: {what} not seen within {limit_cycles} cycles")

    async def wait_iterations(self, job, count, limit_cycles):
        await self.wait_until(lambda: job.iterations_seen >= count, limit_cycles,
                              f"iteration {count} of job {job.job}")

    def budget_cycles(self, jobs, margin=4000):
        total = 0
        for job in jobs:
            p = job.profile
            total += p.nb + 2 + len(p.soft_words()) + p.beats * 4
            total += (job.budget + 1) * iteration_estimate(p)
        return 2 * total + margin

    # control
    def pulse(self, name, ctx, cycles=1):
        """Pulse of switch, yield or cancel from the next cycle on, repeated over cycles."""
        for _ in range(cycles):
            self.pulses.append((name, ctx))

    # one loop for every driver and monitor
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                for name in INPUTS:
                    getattr(dut, name).value = 0
                continue
            self.drive_load()
            self.fill.drive()
            self.drive_commit()
            self.drive_control()
            readies = self.drive_readies()
            await ReadOnly()
            if self.in_reset:
                continue
            self.watch_load()
            self.fill.watch()
            self.watch_status()
            self.watch_result(readies["result_ready"])
            self.watch_return(readies["return_ready"])
            self.watch_output(readies["out_ready"])
            for watcher in list(self.watchers):
                watcher()
            if self.trace_from <= self.cycle <= self.trace_until:
                self.trace_cycle()

    def trace_cycle(self):
        dut = self.dut
        names = ["load_valid", "load_ready", "fill_req_valid", "fill_req_ready",
                 "fill_word_valid", "iteration_done", "result_valid", "result_ready",
                 "return_valid", "return_ready", "out_valid", "out_ready", "idle"]
        values = " ".join(f"{name}={int(getattr(dut, name).value)}" for name in names)
        self.info(f"trace {self.cycle}: {values} states {self.state_text(self.read_states())}")

    # load port
    def drive_load(self):
        dut = self.dut
        if self.load is None and self.load_queue:
            job, ctx, abort_after = self.load_queue[0]
            if self.states[ctx] == FREE:
                self.load_queue.popleft()
                self.load = dict(job=job, ctx=ctx, words=job.load_words(self.rng), index=0,
                                 abort_after=abort_after, desc=SOFT_LOAD.pack(job.desc))
                job.load_started_at = self.cycle
                # load_ctx is held from the cycle before the first column, as the generator does
                dut.load_valid.value = 0
                dut.load_ctx.value = ctx
                dut.load_column.value = self.rng.getrandbits(8)
                dut.load_last.value = self.rng.getrandbits(1)
                return
        load = self.load
        if load is None:
            dut.load_valid.value = 0
            dut.load_ctx.value = self.rng.getrandbits(1)
            dut.load_column.value = self.rng.getrandbits(8)
            dut.load_last.value = self.rng.getrandbits(1)
            return
        if load["abort_after"] is not None and load["index"] >= load["abort_after"]:
            # the load stops here and the test cancels the context
            dut.load_valid.value = 0
            load["job"].loaded_at = None
            self.load = None
            self.load_beat = None
            return
        if self.load_beat is None and self.rng.random() < self.load_gap_rate:
            dut.load_valid.value = 0
            dut.load_column.value = self.rng.getrandbits(8)
            return
        index = load["index"]
        last = index == len(load["words"]) - 1
        dut.load_valid.value = 1
        dut.load_ctx.value = load["ctx"]
        dut.load_column.value = index
        dut.load_llr.value = load["words"][index]
        dut.load_last.value = int(last)
        dut.load_desc.value = load["desc"]
        self.load_beat = index

    def watch_load(self):
        if self.load is None or self.load_beat is None:
            return
        if not int(self.dut.load_ready.value):
            return
        load = self.load
        job = load["job"]
        if load["index"] == 0:
            self.ctx_jobs[load["ctx"]] = job
            self.suspended[load["ctx"]] = 0
            self.fill.claim(load["ctx"], job.desc)
        load["index"] += 1
        self.load_beat = None
        if load["index"] == len(load["words"]):
            job.loaded_at = self.cycle
            self.load = None

    def loading(self, ctx):
        return self.load is not None and self.load["ctx"] == ctx and self.load["index"] > 0

    # commit broadcast
    def drive_commit(self):
        dut = self.dut
        if self.commit_queue:
            prof_index, bank = self.commit_queue.popleft()
            self.fill.commit(prof_index, bank)
            dut.commit_valid.value = 1
            dut.commit_profile.value = prof_index
            dut.commit_bank.value = bank
        else:
            dut.commit_valid.value = 0
            dut.commit_profile.value = self.rng.getrandbits(2)
            dut.commit_bank.value = self.rng.getrandbits(1)

    # switch, yield, cancel
    def drive_control(self):
        dut = self.dut
        names = {"switch": (dut.switch_valid, dut.switch_ctx),
                 "yield": (dut.yield_valid, dut.yield_ctx),
                 "cancel": (dut.cancel_valid, dut.cancel_ctx)}
        fired = {}
        while self.pulses and self.pulses[0][0] not in fired:
            name, ctx = self.pulses.popleft()
            fired[name] = ctx
        for name, (valid, target) in names.items():
            if name in fired:
                valid.value = 1
                target.value = fired[name]
            else:
                valid.value = 0
                target.value = self.rng.getrandbits(1)
        if "switch" in fired:
            self.last_switch = self.cycle
        if "cancel" in fired:
            ctx = fired["cancel"]
            job = self.ctx_jobs[ctx]
            if self.load is not None and self.load["ctx"] == ctx:
                self.error("test bug: cancel of a context whose load is still being sent")
            if job is not None and job.job in self.in_flight:
                self.cancelled[ctx] = (job, self.cycle)

    def drive_readies(self):
        dut = self.dut
        readies = {
            "result_ready": int(self.rng.random() < self.result_ready_rate),
            "return_ready": int(self.rng.random() < self.return_ready_rate),
            "out_ready": int(self.rng.random() < self.out_ready_rate),
        }
        for name, value in readies.items():
            getattr(dut, name).value = value
        return readies

    # status
    def read_states(self):
        return split_lanes(int(self.dut.ctx_state.value), CONTEXTS, 3)

    @staticmethod
    def state_text(states):
        return "/".join(STATE_NAMES[s] if s < len(STATE_NAMES) else f"bad {s}" for s in states)

    def watch_status(self):
        dut = self.dut
        states = self.read_states()
        jobs_word = int(dut.ctx_job.value)
        hosts_word = int(dut.ctx_host.value)
        for ctx, (before, now) in enumerate(zip(self.states, states)):
            if now >= len(STATE_NAMES):
                self.error(f"context {ctx} in undefined state {now}")
                continue
            if now not in NEXT_STATES[before]:
                self.error(f"context {ctx} went from {STATE_NAMES[before]} to {STATE_NAMES[now]}")
            if now != before:
                self.state_log.append((self.cycle, ctx, before, now))
            job = self.ctx_jobs[ctx]
            if now == RUNNING and before != RUNNING and job is not None:
                if job.started_at is None:
                    job.started_at = self.cycle
            if now not in (FREE, LOADING) and job is not None:
                seen_job = (jobs_word >> (7 * ctx)) & 0x7F
                seen_host = (hosts_word >> ctx) & 1
                if (seen_job, seen_host) != (job.job, job.host):
                    self.error(f"context {ctx}: ctx_job {seen_job} ctx_host {seen_host}, expected "
                               f"{job.job} {job.host}")
            if now == SUSPENDED:
                self.suspended[ctx] = min(self.suspended[ctx] + 1, SUSPENDED_MAX)
            if now == FREE and before != FREE:
                self.context_freed(ctx)
        running = [ctx for ctx, s in enumerate(states) if s == RUNNING]
        if len(running) > 1:
            self.error("both contexts running")
        if bool(int(dut.idle.value)) != all(s == FREE for s in states):
            self.error(f"idle {int(dut.idle.value)} with contexts {self.state_text(states)}")
        if int(dut.iteration_done.value):
            self.count_iteration(int(dut.iteration_host.value))
        self.running_history.append(running[0] if running else None)
        self.states = states

    def count_iteration(self, host):
        # the pass that ended ran in the context seen running one or two cycles before
        candidates = [self.running_history[-1], self.running_history[-2]]
        ctx = next((c for c in candidates if c is not None), None)
        self.iteration_pulses.append((self.cycle, ctx, host))
        if ctx is None:
            self.error("iteration_done while no context ran")
            return
        job = self.ctx_jobs[ctx]
        if job is None:
            return
        if host != job.host:
            self.error(f"iteration_host {host} for job {job.job} of class host={job.host}")
        job.iterations_seen += 1
        job.iteration_cycles.append(self.cycle)

    def context_freed(self, ctx):
        job = self.ctx_jobs[ctx]
        if job is not None and job.ctx != ctx:
            # handed back and queued again for the other context
            job = None
        cancelled = self.cancelled
        if ctx in cancelled and job is cancelled[ctx][0] and job.job in self.in_flight:
            job, when = cancelled.pop(ctx)
            if self.cycle - when > 2:
                self.error(f"context {ctx} freed {self.cycle - when} cycles after its cancel")
            if job.outcome != "cancel":
                self.error(f"job {job.job} freed by a cancel, expected {job.outcome}")
            self.finish(job, "cancel")
        elif job is not None and job.job in self.in_flight:
            self.error(f"context {ctx} of job {job.job} went free without a result, output, "
                       f"return or cancel")
            self.finish(job, "lost")

    # handshakes
    def watch_result(self, ready):
        dut = self.dut
        valid = int(dut.result_valid.value)
        word = int(dut.result.value) if valid else None
        if self.handshake("result", valid, word, ready):
            self.check_result(DEC_RESULT.unpack(word))

    def watch_return(self, ready):
        dut = self.dut
        valid = int(dut.return_valid.value)
        word = int(dut.return_data.value) if valid else None
        if self.handshake("return", valid, word, ready):
            self.check_return(SOFT_RETURN.unpack(word))

    def watch_output(self, ready):
        dut = self.dut
        valid = int(dut.out_valid.value)
        beat = None
        if valid:
            beat = (int(dut.out_data.value), int(dut.out_last.value), int(dut.out_hdr.value))
        if self.handshake("out", valid, beat, ready):
            self.take_beat(*beat)

    def job_in_flight(self, job_id, what):
        job = self.jobs.get(job_id)
        if job is None or job_id not in self.in_flight:
            self.error(f"{what} for job {job_id} that is not in flight")
            return None
        return job

    def check_iterations(self, job, count):
        if job.iterations_seen != count:
            self.error(f"job {job.job}: {job.iterations_seen} iteration_done pulses, expected "
                       f"{count}")

    def check_suspended(self, job, how, seen):
        """Cycles in which the job's context was seen suspended since its load."""
        want = self.suspended[job.ctx]
        self.reported_suspended.append((job.job, how, seen))
        if seen != want:
            self.error(f"job {job.job}: {how} reports {seen} suspended cycles, the context was "
                       f"suspended for {want}")

    def check_decode_allowed(self, job, how):
        if job.outcome not in ("decode", "either"):
            self.error(f"job {job.job}: {how}, expected {job.outcome}")

    def check_result(self, result):
        job = self.job_in_flight(result["job"], f"result {result}")
        if job is None:
            return
        self.check_decode_allowed(job, "result")
        expected = job.expected
        seen = (result["core"], result["success"], result["iterations"], result["syndrome_weight"])
        want = (self.core_id, 0, job.budget, expected.syndrome_weight)
        if expected.success:
            self.error(f"job {job.job}: result {result}, but the model succeeds after "
                       f"{expected.iterations} iterations")
        elif seen != want:
            self.error(f"job {job.job}: result (core, success, iterations, weight) {seen}, "
                       f"expected {want}")
        self.check_iterations(job, job.budget)
        self.check_suspended(job, "result", result["suspended"])
        self.finish(job, "result")

    def check_return(self, data):
        job = self.job_in_flight(data["job"], "return")
        if job is None:
            return
        if job.outcome not in ("return", "either"):
            self.error(f"job {job.job} handed back, expected {job.outcome}")
        self.check_suspended(job, "return", data["suspended"])
        self.finish(job, "return")

    def take_beat(self, data, last, hdr_word):
        hdr = DEC_HDR.unpack(hdr_word)
        if self.out_hdr is not None and hdr != self.out_hdr:
            self.error(f"out_hdr changed within a decode: {self.out_hdr} then {hdr}")
        self.out_hdr = hdr
        self.out_beats.append(data)
        job = self.jobs.get(hdr["job"])
        if job is None or hdr["job"] not in self.in_flight:
            self.error(f"output for job {hdr['job']} that is not in flight: {hdr}")
            self.out_beats, self.out_hdr = [], None
            return
        if len(self.out_beats) > job.profile.beats:
            self.error(f"job {job.job}: more than {job.profile.beats} output words")
        if last:
            self.check_output(job, hdr, self.out_beats)
            self.out_beats, self.out_hdr = [], None

    def check_output(self, job, hdr, words):
        expected = job.expected
        profile = job.profile
        self.check_decode_allowed(job, "output")
        if not expected.success:
            self.error(f"job {job.job}: decisions streamed, but the model fails after "
                       f"{expected.iterations} iterations with weight {expected.syndrome_weight}")
        want_hdr = dict(job.desc)
        for name in ("gen", "host", "iter_budget"):
            want_hdr.pop(name)
        want_hdr.update(core=self.core_id, decoder=DECODER_SOFT, iterations=expected.iterations)
        for name, value in want_hdr.items():
            if hdr[name] != value:
                self.error(f"job {job.job}: out_hdr.{name} {hdr[name]}, expected {value}")
        self.check_suspended(job, "out_hdr", hdr["suspended"])
        if len(words) != profile.beats:
            self.error(f"job {job.job}: {len(words)} output words, expected {profile.beats}")
        want = bits_to_words(expected.x, profile.beats)
        for index, (seen, wanted) in enumerate(zip(words, want)):
            if seen != wanted:
                wrong = bin(seen ^ wanted).count("1")
                self.error(f"job {job.job}: output word {index} differs from the model in "
                           f"{wrong} bits")
                break
        self.check_iterations(job, expected.iterations)
        self.finish(job, "output")

    # end of test
    async def settle(self, cycles=20):
        await self.cycles(cycles)
        await ReadOnly()
        if not int(self.dut.idle.value):
            self.error(f"core not idle after every job finished, contexts "
                       f"{self.state_text(self.read_states())}")
        for name in ("out_valid", "result_valid", "return_valid"):
            if int(getattr(self.dut, name).value):
                self.error(f"{name} high after every job finished")
        await FallingEdge(self.dut.clk)


# stimulus

def codeword(bench, profile):
    x, _, _ = encoder.random_codeword(profile, bench.np_rng)
    return x


def one_sense_llr(bench, profile, x, rber, magnitude=None):
    """Read bits through a binary symmetric channel and the one-sense map."""
    magnitude = magnitude or bench.rng.randint(3, 15)
    llr_map = soft.LlrMap([magnitude, -magnitude], [0] * 8)
    y = channel.bsc(x, rber, bench.np_rng) if rber > 0 else x.copy()
    return llr_map.map_one(y)


def three_sense_llr(bench, profile, x, rber, llr_map=None):
    """Three sensings of cells holding x, through a measured or given three-sense map."""
    nand = channel.NandChannel(sigma=channel.sigma_for_rber(rber),
                               seed=bench.rng.getrandbits(31))
    if llr_map is None:
        llr_map = soft.measured_map(nand, scale=bench.rng.choice([1.5, 2.0, 3.0]), cells=20000,
                                    seed=bench.rng.getrandbits(31))
    nand.program(x)
    reads = nand.soft_reads()
    return llr_map.map_three(*reads)


def gaussian_llr(bench, x, sigma, scale=1.5):
    received = 1.0 - 2.0 * x + sigma * bench.np_rng.standard_normal(x.size)
    return soft.quantize_llr(2.0 * received / sigma ** 2, scale)
