import os
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, with_timeout

from kyl_model import hard
from kyl_model.profile import Profile

CLOCK_PERIOD_NS = 2.5
BEAT_BITS = 512
DECODER_HARD = 1

# packed structs of kyl_pkg, first field most significant
LOAD_FIELDS = [("job", 7), ("slot", 6), ("profile", 2), ("bank", 1), ("gen", 8), ("step", 5),
               ("buf_addr", 64)]
FILL_REQ_FIELDS = [("profile", 2), ("bank", 1), ("soft_list", 1), ("host", 1)]
FILL_WORD_FIELDS = [("dest", 3), ("index", 10), ("last", 1), ("data", 72)]
RESULT_FIELDS = [("job", 7), ("core", 3), ("success", 1), ("iterations", 5),
                 ("syndrome_weight", 13), ("suspended", 32)]
HDR_FIELDS = [("job", 7), ("core", 3), ("slot", 6), ("profile", 2), ("bank", 1), ("step", 5),
              ("decoder", 2), ("iterations", 5), ("suspended", 32), ("buf_addr", 64)]

INPUTS = ["load_valid", "load_data", "load_last", "load_desc", "fill_req_ready",
          "fill_word_valid", "fill_word", "commit_valid", "commit_profile", "commit_bank",
          "result_ready", "out_ready"]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    shift = sum(width for _, width in fields)
    for name, width in fields:
        shift -= width
        values[name] = (word >> shift) & ((1 << width) - 1)
    return values


def bits_to_words(bits, count, rng=None):
    """Beats of a bit vector, bit 512 k + i in bit i of beat k; fill past the end at random."""
    padded = np.zeros(count * BEAT_BITS, dtype=np.uint8)
    padded[:bits.size] = bits
    if rng is not None:
        tail = count * BEAT_BITS - bits.size
        padded[bits.size:] = [rng.getrandbits(1) for _ in range(tail)]
    packed = np.packbits(padded, bitorder="little").tobytes()
    return [int.from_bytes(packed[64 * k:64 * (k + 1)], "little") for k in range(count)]


def load_profile(name):
    root = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cases", "profiles")
    return Profile.load(os.path.join(root, f"{name}.json"))


class Job:
    def __init__(self, job, profile, read_bits, slot, prof_index, bank, gen, step, buf_addr,
                 codeword=None, undefined=False):
        self.job = job
        self.profile = profile
        self.read_bits = np.asarray(read_bits, dtype=np.uint8)
        self.codeword = codeword
        self.desc = dict(job=job, slot=slot, profile=prof_index, bank=bank, gen=gen, step=step,
                         buf_addr=buf_addr)
        # a list that breaks the list rules may decode to anything, but must end
        self.undefined = undefined
        self.expected = None if undefined else hard.decode(profile, self.read_bits)
        self.loaded_at = None
        self.first_out_at = None
        self.load_started_at = None
        self.finished_at = None
        self.checked = False


class HardCoreBench:
    def __init__(self, dut, test_name, core_id, out_ready_rate=0.7, result_ready_rate=0.7,
                 fill_gap_rate=0.2, fill_noise_rate=0.2, load_gap_rate=0.2):
        self.dut = dut
        self.core_id = core_id
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{test_name}")
        self.np_rng = np.random.default_rng(self.rng.getrandbits(32))
        self.out_ready_rate = out_ready_rate
        self.result_ready_rate = result_ready_rate
        self.fill_gap_rate = fill_gap_rate
        self.fill_noise_rate = fill_noise_rate
        self.load_gap_rate = load_gap_rate
        self.cycle = 0
        self.errors = []
        self.banks = {}
        self.fill_requests = []
        self.fill_queue = deque()
        self.load_queue = deque()
        self.jobs = {}
        self.pending = set()
        self.done = Event()
        self.commit_queue = deque()
        self.out_beats = []
        self.out_hdr = None
        self.epoch = 0
        self.in_reset = False

    # setup
    async def start(self, reset_cycles=4):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for task in (self.count_cycles, self.drive_loads, self.serve_fills, self.drive_commits,
                     self.watch_results, self.watch_outputs):
            cocotb.start_soon(task())

    async def reset(self, cycles=5):
        """Reset in mid-traffic: jobs in flight are forgotten and must leave no output."""
        dut = self.dut
        self.epoch += 1
        self.in_reset = True
        self.load_queue.clear()
        self.fill_queue.clear()
        for job_id in list(self.pending):
            self.jobs.pop(job_id, None)
        self.pending.clear()
        self.out_beats, self.out_hdr = [], None
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await ReadOnly()
            for name in ("load_ready", "fill_req_valid", "result_valid", "out_valid"):
                if int(getattr(dut, name).value):
                    self.error(f"{name} high during reset")
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.dut._log.error(message)
        self.errors.append(message)

    # profile store
    def write_bank(self, prof_index, bank, profile, gen):
        self.banks[(prof_index, bank)] = (profile, gen)

    def store_words(self, profile):
        hdr0, hdr1 = profile.header_words()
        words = [(0, hdr0), (1, hdr1)]
        words += [(512 + i, w) for i, w in enumerate(profile.hard_words_packed())]
        return words

    def commit(self, prof_index, bank):
        self.commit_queue.append((prof_index, bank))

    # jobs
    def submit(self, job):
        assert job.job not in self.pending, f"job {job.job} is already in flight"
        profile, gen = self.banks[(job.desc["profile"], job.desc["bank"])]
        assert profile is job.profile and gen == job.desc["gen"], "job does not match its bank"
        self.jobs[job.job] = job
        self.pending.add(job.job)
        self.done.clear()
        self.load_queue.append(job)

    def make_job(self, job_id, prof_index, bank, read_bits, codeword=None, step=None,
                 undefined=False):
        profile, gen = self.banks[(prof_index, bank)]
        return Job(job_id, profile, read_bits, slot=self.rng.randrange(64), prof_index=prof_index,
                   bank=bank, gen=gen, step=self.rng.randrange(16) if step is None else step,
                   buf_addr=self.rng.getrandbits(58) << 6, codeword=codeword, undefined=undefined)

    async def wait_all(self, limit_cycles):
        """Cycle watchdog: every submitted job must be checked within limit_cycles."""
        if self.pending:
            await with_timeout(self.done.wait(), limit_cycles * CLOCK_PERIOD_NS, "ns")

    def budget(self, jobs, factor=4, margin=2000):
        """Generous cycle bound for a set of jobs decoded one after another."""
        total = 0
        for job in jobs:
            p = job.profile
            words = p.hard_words
            total += (2 + words) + p.beats + words * (p.sweep_limit + 1) + p.beats
            total += hard.landing_delay(p.hard_list)
            total += p.m // 64
        return factor * total + margin

    # cycle counter
    async def count_cycles(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1

    # load port
    async def drive_loads(self):
        dut = self.dut
        free_seen = False
        while True:
            await FallingEdge(dut.clk)
            if not self.load_queue or not free_seen or self.in_reset:
                dut.load_valid.value = 0
                await ReadOnly()
                free_seen = bool(int(dut.core_free.value))
                continue
            job = self.load_queue.popleft()
            beats = bits_to_words(job.read_bits, job.profile.beats, self.rng)
            dut.load_desc.value = pack(LOAD_FIELDS, job.desc)
            index = 0
            job.load_started_at = self.cycle
            epoch = self.epoch
            while index < len(beats) and epoch == self.epoch:
                if self.rng.random() < self.load_gap_rate:
                    dut.load_valid.value = 0
                    dut.load_data.value = self.rng.getrandbits(BEAT_BITS)
                    dut.load_last.value = self.rng.getrandbits(1)
                    await ReadOnly()
                    await FallingEdge(dut.clk)
                    continue
                dut.load_valid.value = 1
                dut.load_data.value = beats[index]
                dut.load_last.value = int(index == len(beats) - 1)
                await ReadOnly()
                taken = bool(int(dut.load_ready.value))
                await FallingEdge(dut.clk)
                if taken:
                    index += 1
            job.loaded_at = self.cycle
            dut.load_valid.value = 0
            dut.load_last.value = 0
            # the scheduler sees the status of the core again only after the load
            for _ in range(2):
                await ReadOnly()
                await FallingEdge(dut.clk)
            await ReadOnly()
            free_seen = bool(int(dut.core_free.value))

    # fill bus
    async def serve_fills(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.fill_req_ready.value = int(self.rng.random() < 0.6)
            if self.in_reset:
                dut.fill_word_valid.value = 0
                continue
            if self.fill_queue and self.rng.random() >= self.fill_gap_rate:
                index, data, last = self.fill_queue.popleft()
                dut.fill_word_valid.value = 1
                dut.fill_word.value = pack(FILL_WORD_FIELDS, dict(dest=self.core_id, index=index,
                                                                  last=last, data=data))
            elif self.rng.random() < self.fill_noise_rate:
                other = self.rng.choice([d for d in range(8) if d != self.core_id])
                dut.fill_word_valid.value = 1
                dut.fill_word.value = pack(FILL_WORD_FIELDS, dict(
                    dest=other, index=self.rng.getrandbits(10), last=self.rng.getrandbits(1),
                    data=self.rng.getrandbits(72)))
            else:
                dut.fill_word_valid.value = 0
                dut.fill_word.value = pack(FILL_WORD_FIELDS, dict(
                    dest=self.core_id, index=self.rng.getrandbits(10), last=1,
                    data=self.rng.getrandbits(72)))
            await ReadOnly()
            if self.in_reset:
                continue
            if int(dut.fill_req_valid.value) and int(dut.fill_req_ready.value):
                request = unpack(FILL_REQ_FIELDS, int(dut.fill_req.value))
                self.fill_requests.append((self.cycle, request))
                key = (request["profile"], request["bank"])
                if request["soft_list"]:
                    self.error(f"hard core asked for a soft list: {request}")
                if key not in self.banks:
                    self.error(f"fill request for an unwritten bank {key}")
                    continue
                words = self.store_words(self.banks[key][0])
                for position, (index, data) in enumerate(words):
                    self.fill_queue.append((index, data, int(position == len(words) - 1)))

    # commit broadcast
    async def drive_commits(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.commit_queue:
                prof_index, bank = self.commit_queue.popleft()
                dut.commit_valid.value = 1
                dut.commit_profile.value = prof_index
                dut.commit_bank.value = bank
            else:
                dut.commit_valid.value = 0
                dut.commit_profile.value = self.rng.getrandbits(2)
                dut.commit_bank.value = self.rng.getrandbits(1)

    # failed decodes
    async def watch_results(self):
        dut = self.dut
        held = None
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < self.result_ready_rate)
            dut.result_ready.value = ready
            await ReadOnly()
            if self.in_reset:
                held = None
                continue
            valid = int(dut.result_valid.value)
            word = int(dut.result.value) if valid else None
            if held is not None:
                if not valid:
                    self.error("result_valid dropped before result_ready")
                elif word != held:
                    self.error("result changed while result_valid waited")
            held = None
            if valid and not ready:
                held = word
            if valid and ready:
                self.check_result(unpack(RESULT_FIELDS, word))

    def check_result(self, result):
        job = self.jobs.get(result["job"])
        if job is None or result["job"] not in self.pending:
            self.error(f"result for job {result['job']} that is not in flight: {result}")
            return
        if job.undefined:
            if result["core"] != self.core_id or result["success"]:
                self.error(f"job {job.job}: result {result} with a wrong core or success set")
            self.finish(job)
            return
        expected = job.expected
        seen = (result["success"], result["iterations"], result["syndrome_weight"], result["core"])
        want = (0, expected.sweeps, expected.syndrome_weight, self.core_id)
        if expected.success:
            self.error(f"job {job.job}: result {result} for a decode the model finishes with "
                       f"success after {expected.sweeps} sweeps")
        elif seen != want:
            self.error(f"job {job.job}: result (success, sweeps, weight, core) {seen}, "
                       f"expected {want}")
        self.finish(job)

    # decisions
    async def watch_outputs(self):
        dut = self.dut
        held = None
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < self.out_ready_rate)
            dut.out_ready.value = ready
            await ReadOnly()
            if self.in_reset:
                held = None
                continue
            valid = int(dut.out_valid.value)
            beat = None
            if valid:
                beat = (int(dut.out_data.value), int(dut.out_last.value), int(dut.out_hdr.value))
            if held is not None:
                if not valid:
                    self.error("out_valid dropped before out_ready")
                elif beat != held:
                    self.error("output beat changed while out_valid waited")
            held = None
            if valid and not ready:
                held = beat
            if valid and ready:
                self.take_beat(*beat)

    def take_beat(self, data, last, hdr_word):
        hdr = unpack(HDR_FIELDS, hdr_word)
        if self.out_hdr is not None and hdr != self.out_hdr:
            self.error(f"out_hdr changed within a decode: {self.out_hdr} then {hdr}")
        self.out_hdr = hdr
        self.out_beats.append(data)
        job = self.jobs.get(hdr["job"])
        if job is not None and job.first_out_at is None:
            job.first_out_at = self.cycle
        if job is None or hdr["job"] not in self.pending:
            self.error(f"output for job {hdr['job']} that is not in flight: {hdr}")
            self.out_beats, self.out_hdr = [], None
            return
        if len(self.out_beats) > job.profile.beats:
            self.error(f"job {job.job}: more than {job.profile.beats} output beats")
        if last:
            self.check_output(job, hdr, self.out_beats)
            self.out_beats, self.out_hdr = [], None

    def check_output(self, job, hdr, beats):
        expected = job.expected
        profile = job.profile
        if job.undefined:
            if hdr["core"] != self.core_id or len(beats) != profile.beats:
                self.error(f"job {job.job}: {len(beats)} beats from core {hdr['core']}")
            self.finish(job)
            return
        if not expected.success:
            self.error(f"job {job.job}: decisions streamed, but the model fails after "
                       f"{expected.sweeps} sweeps with syndrome weight {expected.syndrome_weight}")
        want_hdr = dict(job.desc)
        want_hdr.pop("gen")
        want_hdr.update(core=self.core_id, decoder=DECODER_HARD, iterations=expected.sweeps)
        for name, value in want_hdr.items():
            if hdr[name] != value:
                self.error(f"job {job.job}: out_hdr.{name} {hdr[name]}, expected {value}")
        if len(beats) != profile.beats:
            self.error(f"job {job.job}: {len(beats)} output beats, expected {profile.beats}")
        want = bits_to_words(expected.x, profile.beats)
        tail = profile.n - BEAT_BITS * (profile.beats - 1)
        for index, (seen, wanted) in enumerate(zip(beats, want)):
            mask = (1 << BEAT_BITS) - 1 if index < profile.beats - 1 else (1 << tail) - 1
            if (seen ^ wanted) & mask:
                wrong = bin((seen ^ wanted) & mask).count("1")
                self.error(f"job {job.job}: output beat {index} differs from the model in "
                           f"{wrong} bits")
                break
        self.finish(job)

    def finish(self, job):
        job.finished_at = self.cycle
        job.checked = True
        self.pending.discard(job.job)
        if not self.pending:
            self.done.set()

    # end of test
    async def settle(self, cycles=20):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        await ReadOnly()
        if not int(self.dut.idle.value):
            self.error("core not idle after every job finished")
        if int(self.dut.out_valid.value) or int(self.dut.result_valid.value):
            self.error("output or result offered after every job finished")

    def report(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
