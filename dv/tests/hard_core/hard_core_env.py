from collections import deque

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, ReadOnly

from kyl_bench import (BEAT_BITS, DEC_HDR, DEC_RESULT, FILL_REQ, FILL_WORD, HARD_LOAD,
                       FillResponder, UnitBench, bits_to_words)
import kyl_cover
from kyl_model import hard
from kyl_model.block import DECODER_HARD

INPUTS = ["load_valid", "load_data", "load_last", "load_desc", "fill_req_ready",
          "fill_word_valid", "fill_word", "commit_valid", "commit_profile", "commit_bank",
          "result_ready", "out_ready"]
RESET_LOW_OUTPUTS = ["load_ready", "fill_req_valid", "result_valid", "out_valid"]
PORT_STRUCTS = {"load_desc": HARD_LOAD, "fill_req": FILL_REQ, "fill_word": FILL_WORD,
                "result": DEC_RESULT, "out_hdr": DEC_HDR}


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


class HardCoreBench(UnitBench):
    def __init__(self, dut, test_name, core_id, out_ready_rate=0.7, result_ready_rate=0.7,
                 fill_gap_rate=0.2, fill_noise_rate=0.2, load_gap_rate=0.2):
        super().__init__(dut, test_name)
        self.core_id = core_id
        self.np_rng = np.random.default_rng(self.rng.getrandbits(32))
        self.out_ready_rate = out_ready_rate
        self.result_ready_rate = result_ready_rate
        self.load_gap_rate = load_gap_rate
        self.banks = {}
        self.fill = FillResponder(self, soft_list=False, gap_rate=fill_gap_rate,
                                  noise_rate=fill_noise_rate)
        self.load_queue = deque()
        self.jobs = {}
        self.pending = set()
        self.done = Event()
        self.commit_queue = deque()
        self.out_beats = []
        self.out_hdr = None
        self.epoch = 0
        self.last_z = None

    # setup
    async def start(self, reset_cycles=4):
        self.drive_zero(INPUTS)
        self.start_clock()
        self.check_widths(PORT_STRUCTS)
        await self.hold_reset(reset_cycles)
        for task in (self.count_cycles, self.drive_loads, self.serve_fills, self.drive_commits,
                     self.watch_results, self.watch_outputs):
            cocotb.start_soon(task())

    async def reset(self, cycles=5):
        """Reset in mid-traffic: jobs in flight are forgotten and must leave no output."""
        dut = self.dut
        self.epoch += 1
        self.in_reset = True
        self.load_queue.clear()
        self.fill.queue.clear()
        self.held.clear()
        for job_id in list(self.pending):
            self.jobs.pop(job_id, None)
        self.pending.clear()
        self.out_beats, self.out_hdr = [], None
        await FallingEdge(dut.clk)
        await self.hold_reset(cycles, RESET_LOW_OUTPUTS)
        self.in_reset = False

    # profile store
    def write_bank(self, prof_index, bank, profile, gen):
        self.banks[(prof_index, bank)] = (profile, gen)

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
            await self.wait_event(self.done, limit_cycles)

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
            if self.last_z is not None and job.profile.z != self.last_z:
                kyl_cover.hit("hard core: Z change between back-to-back jobs")
            self.last_z = job.profile.z
            beats = bits_to_words(job.read_bits, job.profile.beats, self.rng)
            dut.load_desc.value = HARD_LOAD.pack(job.desc)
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
        while True:
            await FallingEdge(self.dut.clk)
            self.fill.drive(idle=self.in_reset)
            if self.in_reset:
                continue
            await ReadOnly()
            if not self.in_reset:
                self.fill.watch()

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
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < self.result_ready_rate)
            dut.result_ready.value = ready
            await ReadOnly()
            if self.in_reset:
                continue
            valid = int(dut.result_valid.value)
            word = int(dut.result.value) if valid else None
            if self.handshake("result", valid, word, ready):
                self.check_result(DEC_RESULT.unpack(word))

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
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < self.out_ready_rate)
            dut.out_ready.value = ready
            await ReadOnly()
            if self.in_reset:
                continue
            valid = int(dut.out_valid.value)
            beat = None
            if valid:
                beat = (int(dut.out_data.value), int(dut.out_last.value), int(dut.out_hdr.value))
            if self.handshake("out", valid, beat, ready):
                self.take_beat(*beat)

    def take_beat(self, data, last, hdr_word):
        hdr = DEC_HDR.unpack(hdr_word)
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
        if not self.errors and job.expected is not None and job.expected.sweeps >= 2:
            kyl_cover.hit("hard decode of two sweeps or more, bit-exact")
            if any(len([word for word in job.profile.hard_list if word[0] == column]) == 2
                   for column in range(job.profile.kb)):
                kyl_cover.hit("hard decode with two-word columns, bit-exact")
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
