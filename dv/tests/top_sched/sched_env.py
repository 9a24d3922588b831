import bisect
import zlib
from dataclasses import dataclass

import numpy as np

from kyl_model import block, encoder, hard
from kyl_model.block import CLASS_HOST, READ_END_LATENCY, SCHED0, Value, sched_word1
from kyl_model.nand import Fault
from kyl_model.profile import Profile
from kyl_model.profile_gen import order_layers

import codes
from bench import Bench, Page

ALL_CLASSES = [0xF] * 8
NO_CLASSES = [0] * 8
HARD_CORES = 6
DRAIN_BIT = 0x4

# admission to the read request reaching the allocator, as an upper bound; the job table's event
# stage serves the read queue in rotation with the hard and soft event sources
READ_REQUEST_LATENCY = 48

# A job is eligible 8 cycles after its read's last beat at the earliest (Kyllini-LDPC job table and
# hard-pool scheduler, section Event pipeline). The latest cycle depends on the events around each
# read, so it has no constant and SchedBench.eligible_bounds derives it per read from the same
# section. A fixed allowance of 24 cycles was exceeded by 5 under load.
READ_TO_ELIGIBLE = 8
PRIORITY_SLACK = READ_TO_ELIGIBLE - READ_END_LATENCY

# read-done service of the event stage
READ_DONE_AT_HEAD = 5
READ_DONE_FOLLOWS = 2
STAGE_TO_ELIGIBLE = 3
SOFT_SOURCES = 12
CPL_PORT_DEPTH = 16

# a page that the hard decoder corrects only after several sweeps; a failed hard decode would go
# on to the soft pool and leave the hard cores idle
LONG = "long"
LONG_POOL = 8
LONG_SWEEPS = 4


def sched_word0(weights=(0, 0, 0, 0), aging_shift=4, soft_share=64, credit_window=16):
    return SCHED0.pack(aging_shift=aging_shift, credit_window=credit_window,
                       soft_share=soft_share, weight0=weights[0], weight1=weights[1],
                       weight2=weights[2], weight3=weights[3])


def masks_of(word1):
    return [(word1 >> (4 * core)) & 0xF for core in range(8)]


def history_value(history, cycle):
    """Value of a (cycle, value) history in force at a cycle."""
    index = bisect.bisect_right([c for c, _ in history], cycle) - 1
    return history[max(index, 0)][1]


def history_values(history, low, high):
    """Every value of a history in force at some cycle of [low, high]."""
    values = [history_value(history, low)]
    values += [value for cycle, value in history if low < cycle <= high]
    return values


# code variants

def shift_variant(base, number, columns=(0, 1, 2)):
    """The base code with other shifts on a few information columns; header and N unchanged."""
    if number == 0:
        return base
    base_matrix = []
    for row, col, shift in base.base:
        if col in columns:
            shift = (shift + 5 * number + 3 * row + col) % base.z
        base_matrix.append((row, col, shift))
    variant = Profile(z=base.z, mb=base.mb, nb=base.nb, kb=base.kb, user_bytes=base.user_bytes,
                      meta_bytes=base.meta_bytes, base=base_matrix, ms_offset=base.ms_offset,
                      bf_weight=base.bf_weight, sweep_limit=base.sweep_limit,
                      thresholds=base.thresholds, name=f"{base.name}_v{number}",
                      generated_by="shift_variant in dv/tests/top_sched/sched_env.py")
    variant.soft_list = order_layers(variant)
    variant.check()
    return variant


def length_variant(base, meta_bytes):
    """The base code with another metadata length, so one codeword can satisfy both CRCs."""
    variant = base.copy()
    variant.meta_bytes = meta_bytes
    variant.name = f"{base.name}_m{meta_bytes}"
    variant.check()
    return variant


def words_differing(old, new):
    """Table words of new that differ from old, old being None for an unknown bank."""
    old_words = dict(old.table_words()) if old is not None else {}
    return [(index, word) for index, word in new.table_words() if old_words.get(index) != word]


def decodes_as(profile, y, data):
    """True when the hard decode of y with this code ends ok with these data bytes."""
    result = hard.decode(profile, y)
    if not result.success:
        return False
    check = codes.Codec().check(profile, result.x, y)
    return bool(check.crc_ok) and check.data == data


@dataclass
class Decode:
    """One single-step job as seen at the ports."""
    job: object
    klass: int
    read_in: int
    wait: int
    complete: int
    busy_floor: int

    # the wait counts from the read's end, so the pick and the dispatch at the job table are exact
    @property
    def pick(self):
        return self.read_in + READ_END_LATENCY - 1 + self.wait

    @property
    def dispatch_low(self):
        return self.pick

    @property
    def dispatch_high(self):
        return self.pick + 1


class SchedBench(Bench):
    """The top-level bench with the histories and checks of the scheduling tests."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.enable_history = [(0, 0xFF)]
        self.mask_history = [(0, list(ALL_CLASSES))]
        self.quota_history = [(0, 48)]
        self.irq_edges = []
        self.irq_level = 0
        self.admitted = []
        self.lazy = {}
        self.page_faults = {}
        self.quota_checked = 0
        self.long_pages = {}
        self.submission_cycles = []
        self.cpl_stall_cycles = []
        self.ring_enabled = False
        self.host_first_counts = []
        self.on_submit.append(self.admission_seen)

    async def start(self):
        await super().start()
        self.seq_model.fault_for = self.faults_of
        self.on_request.append(self.quota_watch)

    # histories from the APB and the irq pin
    def apb_completed(self, access):
        super().apb_completed(access)
        if not access["write"] or access["slverr"]:
            return
        cycle, address, data = access["cycle"], access["addr"], access["wdata"]
        if address == block.REG_CTRL and data & 1:
            self.ring_enabled = True
        if address == block.REG_CORE_ENABLE:
            self.enable_history.append((cycle, data & 0xFF))
        elif address == block.REG_SLOT_QUOTA:
            self.quota_history.append((cycle, data & 0x7F))
        elif address == block.REG_COMMIT and data & 7 == block.TABLE_SCHED:
            table = self.model.tables[block.TABLE_SCHED]
            self.mask_history.append((cycle, masks_of(table.words[table.current][1])))

    def sample(self):
        super().sample()
        if self.high("cpl_valid") and not self.cpl_ready_now:
            self.cpl_stall_cycles.append(self.cycle)
        level = int(self.high("irq"))
        if level != self.irq_level:
            self.irq_edges.append((self.cycle, level))
            self.irq_level = level

    async def reset(self, *args, **kwargs):
        await super().reset(*args, **kwargs)
        self.enable_history.append((self.cycle, 0xFF))
        self.mask_history.append((self.cycle, list(ALL_CLASSES)))
        self.quota_history.append((self.cycle, 48))

    def page_at(self, profile, rate):
        """A page read at an error rate, or a long hard decode for LONG."""
        if rate == LONG:
            return self.long_page(profile)
        return self.new_page(profile, rber=rate)

    def long_page(self, profile):
        pool = self.long_pages.setdefault(profile.name, [])
        while len(pool) < LONG_POOL:
            user = self.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
            meta = self.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
            x = codes.encode(profile, user, meta)
            y = codes.flip_at_rate(x, 0.01, self.nprng)
            result = hard.decode(profile, y)
            if not result.success or result.sweeps < LONG_SWEEPS or \
                    not np.array_equal(result.x, x):
                continue
            key = (len(pool), self.next_page)
            self.next_page += 1
            self.pages[key] = Page(profile, x, user, meta, {(0, 0): y}, {"default": 0.0},
                                   seed=self.seed * 100003 + key[1])
            pool.append(key)
        return self.rng.choice(pool)

    def complete_submission(self, fields):
        # a failed hard decode goes on to the soft steps; one iteration keeps them short
        fields.setdefault("iter_budget", 1)
        return super().complete_submission(fields)

    # scheduling table and cores
    async def set_sched(self, word0=None, masks=None):
        table = self.model.tables[block.TABLE_SCHED]
        current = table.words[table.current]
        word0 = current[0] if word0 is None else word0
        word1 = current[1] if masks is None else sched_word1(masks)
        await self.load_sched(word0, word1)

    async def stall(self):
        await self.set_sched(masks=NO_CLASSES)

    async def release_all(self):
        await self.set_sched(masks=ALL_CLASSES)
        return self.apb_commit_cycles[-1]

    # pages built at admission from the code the job is bound to
    def lazy_page(self, make=None, faults=None):
        """A page key whose codeword is made when the job is admitted; make(job) returns
        (x, y, user, meta), by default a clean random codeword of the bound code."""
        key = (self.next_page % 256, self.next_page)
        self.next_page += 1
        self.lazy[key] = make or self.clean_codeword
        if faults:
            self.page_faults[key] = list(faults)
        return key

    def clean_codeword(self, job):
        profile = job.profile
        user = self.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
        meta = self.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
        x = codes.encode(profile, user, meta)
        return x, x.copy(), user, meta

    def admission_seen(self, sub, kind, job):
        self.submission_cycles.append(self.cycle)
        if job is not None and not hasattr(job, "completion"):
            job.completion = None
        if kind != "admitted":
            return
        self.admitted.append(job)
        key = (sub["die"], sub["page"])
        make = self.lazy.pop(key, None)
        if make is not None:
            x, y, user, meta = make(job)
            page = Page(job.profile, x, user, meta, {(0, 0): y}, {"default": 0.0},
                        seed=self.seed * 100003 + key[1])
            self.pages[key] = page

    def faults_of(self, request):
        return self.page_faults.pop((request["die"], request["page"]), [])

    def hold(self, page):
        self.page_faults[page] = [Fault("hold")]

    def release_pages(self, pages):
        pages = set(pages)
        self.seq_model.release(lambda packet: (packet.request["die"],
                                               packet.request["page"]) in pages)

    # background slots never reach the quota through a new grant
    def quota_watch(self, request, job):
        if job.host:
            return
        cycle = self.cycle
        outstanding = 0
        for slot, owner in self.open_slots.items():
            other = self.model.jobs.get(owner)
            if slot != request["slot"] and other is not None and not other.host:
                outstanding += 1
        quota = max(history_values(self.quota_history, cycle - 12, cycle))
        self.quota_checked += 1
        if outstanding >= quota:
            self.error(f"background job {job.id} got slot {request['slot']} while {outstanding} "
                       f"background packets were outstanding, quota {quota}")

    # ports-level view of single-step decodes
    def decodes(self, jobs=None, quiet=False):
        found = []
        for job in jobs if jobs is not None else self.admitted:
            record = job.completion
            if record is None or len(job.steps) != 1 or job.abort_requested:
                continue
            step = job.steps[0]
            if step.decode is None or step.read_in_cycle is None:
                continue
            # a soft decode of the same read adds its own wait, which no hard core saw
            if getattr(step, "soft", None) is not None:
                continue
            profile = job.profile
            result = step.decode
            if result.success:
                sweeps = max(0, result.sweeps - 1)
                floor = profile.beats + profile.hard_words * (1 + sweeps) + profile.beats
            else:
                floor = profile.beats + profile.hard_words * (1 + profile.sweep_limit)
            found.append(Decode(job, job.sub["job_class"], step.read_in_cycle,
                                record["wait_cycles"], job.complete_cycle, floor))
        for item in [] if quiet else found:
            if item.dispatch_low + item.busy_floor > item.complete:
                self.error(f"job {item.job.id}: read in at {item.read_in}, {item.wait} wait "
                           f"cycles and at least {item.busy_floor} cycles on a core do not fit "
                           f"before its completion at {item.complete}")
        return found

    # latest eligibility of every read from the port events
    def eligible_bounds(self):
        """The cycle from which each read's job is certainly eligible, keyed by the read's step
        record. Every cycle from the read-done event's earliest turn to its issue goes to another
        event, an earlier read-done event and its hand-over, a submission, or a cycle without
        completion-queue room, and each kind is counted from the port events around it."""
        if self.ring_enabled:
            self.error("the eligibility bound needs the completion ring disabled, and the ring "
                       "was enabled")
        never = float("inf")
        reads = []
        read_spans = []
        dispatch_spans = []
        out_spans = []
        for job in self.admitted:
            end = getattr(job, "complete_cycle", None) or never
            opened = job.admit_cycle
            requested = False
            for step in job.steps:
                if step.request_cycle is not None:
                    read_spans.append((opened, step.request_cycle))
                    requested = True
                if step.read_in_cycle is None:
                    continue
                reads.append((step.read_in_cycle, id(step)))
                opened = step.read_in_cycle
                for output in step.outputs:
                    if output.last_b_cycle is not None:
                        out_spans.append((output.last_b_cycle, end))
            if not requested:
                read_spans.append((opened, end))
        for item in self.decodes(quiet=True):
            first = item.job.steps[0].first_aw_cycle
            dispatch_spans.append((item.pick + 1, first if first is not None else item.complete))
        reads.sort()
        submissions = sorted(self.submission_cycles)
        completions = sorted(cycle for cycle, _ in self.completions)
        stalls = sorted(self.cpl_stall_cycles)
        soft_spans = [span for span in map(soft_span, self.admitted) if span is not None]
        abort_spans = [(job.admit_cycle, getattr(job, "complete_cycle", None) or never)
                       for job in self.admitted if job.abort_requested]

        def count(cycles, low, high):
            return bisect.bisect_right(cycles, high) - bisect.bisect_left(cycles, low)

        def overlaps(spans, low, high):
            return sum(1 for start, end in spans if start <= high and low <= end)

        latest = {}
        served = []
        for last_beat, key in reads:
            head = last_beat + READ_DONE_AT_HEAD
            bound = head
            while True:
                earlier = len(served) - bisect.bisect_left(served, head)
                rounds = earlier + 1
                tail = bound + 1 + CPL_PORT_DEPTH
                no_room = count(completions, head, bound) + count(completions, head + 1, tail) + \
                    count(stalls, head, bound)
                if count(stalls, head, tail):
                    no_room += CPL_PORT_DEPTH
                # a cycle without room may restart the rotation below the read-done source
                cap = rounds + no_room
                soft = overlaps(soft_spans, head, bound) > 0
                aborts = overlaps(abort_spans, head, bound) > 0
                others = overlaps(out_spans, head, bound)
                if soft:
                    others += 2 * cap + SOFT_SOURCES * rounds + no_room
                else:
                    others += min(cap, overlaps(dispatch_spans, head, bound))
                    others += min(cap, overlaps(read_spans, head, bound))
                if aborts:
                    others += cap
                widened = head + others + READ_DONE_FOLLOWS * earlier + \
                    count(submissions, head, bound) + no_room
                if widened <= bound:
                    break
                bound = widened
            bisect.insort(served, bound)
            latest[key] = bound + STAGE_TO_ELIGIBLE
        return latest

    def eligible_latest(self, item, bounds=None):
        bounds = bounds if bounds is not None else self.eligible_bounds()
        return bounds[id(item.job.steps[0])]

    def check_host_first(self, decodes, min_hosts=0, min_backgrounds=0):
        """No background pick for a core that allows host work while a host job is certainly
        eligible and not yet picked. Returns the violations; the judged counts are logged and
        kept in host_first_counts."""
        bounds = self.eligible_bounds()
        windows = []
        for host in decodes:
            if host.klass != CLASS_HOST:
                continue
            certain = self.eligible_latest(host, bounds)
            if certain < host.pick:
                windows.append((certain, host))
        violations = 0
        compared = 0
        during = 0
        for background in decodes:
            if background.klass == CLASS_HOST:
                continue
            pick = background.pick
            if self.background_only_cores(background.klass, pick - 2, pick + 2):
                continue
            if not windows:
                break
            compared += 1
            waiting = [(certain, host) for certain, host in windows
                       if host.read_in <= pick < host.pick]
            if waiting:
                during += 1
            guilty = next((host for certain, host in waiting if certain <= pick), None)
            if guilty is None:
                continue
            violations += 1
            if violations <= 5:
                self.error(f"background job {background.job.id} (class {background.klass}) was "
                           f"picked in cycle {pick} while host job {guilty.job.id}, certainly "
                           f"eligible from cycle {self.eligible_latest(guilty, bounds)}, waited "
                           f"for its pick in cycle {guilty.pick}")
        window_cycles = sum(host.pick - certain for certain, host in windows)
        self.log.info("host-first check: %d host jobs judged over %d cycles of certain "
                      "eligibility, %d background picks judged against them (%d while a judged "
                      "host job was in from its read), %d violations", len(windows),
                      window_cycles, compared, during, violations)
        self.host_first_counts.append((len(windows), window_cycles, compared, violations))
        if len(windows) < min_hosts:
            self.error(f"the host-first check judged {len(windows)} host jobs, fewer than "
                       f"{min_hosts}")
        if compared < min_backgrounds:
            self.error(f"the host-first check judged {compared} background picks, fewer than "
                       f"{min_backgrounds}")
        return violations

    def background_only_cores(self, klass, low, high):
        """Enabled cores whose mask allows the class and not host work at some time of
        [low, high]."""
        cores = set()
        for masks in history_values(self.mask_history, low, high):
            for enable in history_values(self.enable_history, low, high):
                for core in range(HARD_CORES):
                    if enable >> core & 1 and masks[core] >> klass & 1 and not masks[core] & 1:
                        cores.add(core)
        return cores

    def allowed_cores(self, klass, low, high):
        cores = set()
        for masks in history_values(self.mask_history, low, high):
            for enable in history_values(self.enable_history, low, high):
                for core in range(HARD_CORES):
                    if enable >> core & 1 and masks[core] >> klass & 1:
                        cores.add(core)
        return cores

    def check_occupancy(self, decodes):
        """Jobs that surely hold a hard core at one time must fit the cores that their class
        masks and the enables allowed at dispatch, two buffers to a core."""
        spans = []
        for item in decodes:
            start = item.dispatch_high
            end = item.dispatch_low + item.busy_floor
            if end <= start:
                continue
            low, high = item.dispatch_low - 2, item.dispatch_high + 2
            allowed = self.allowed_cores(item.klass, low, high)
            spans.append((start, end, item, allowed))
        spans.sort(key=lambda span: span[0])
        failures = 0
        active = []
        for start, end, item, allowed in spans:
            active = [span for span in active if span[1] > start]
            active.append((start, end, item, allowed))
            if not fits([span[3] for span in active]):
                failures += 1
                if failures <= 3:
                    listing = ", ".join(f"job {s[2].job.id} class {s[2].klass} cores "
                                        f"{sorted(s[3])}" for s in active)
                    self.error(f"at cycle {start} these jobs hold hard cores at once, more than "
                               f"their allowed cores can hold: {listing}")
        return len(spans)


def soft_span(job):
    """From the read whose hard decode failed, or whose data went to a soft core, to the job's
    completion; None for a job that never left the hard pool."""
    for step in job.steps:
        if step.read_in_cycle is None:
            continue
        failed = step.decode is not None and not step.decode.success
        if failed or step.soft is not None or step.step != 0 or len(step.outputs) > 1:
            end = getattr(job, "complete_cycle", None) or float("inf")
            return step.read_in_cycle, end
    return None


def fits(allowed_sets, capacity=2):
    """Bipartite matching of jobs to cores of the given capacity."""
    owner = {}

    def place(job, seen):
        for core in allowed_sets[job]:
            for buffer in range(capacity):
                slot = (core, buffer)
                if slot in seen:
                    continue
                seen.add(slot)
                if slot not in owner or place(owner[slot], seen):
                    owner[slot] = job
                    return True
        return False

    return all(place(job, set()) for job in range(len(allowed_sets)))


def double_crc_codeword(short, long, rng):
    """A codeword of the shared H whose data passes the CRC of both length variants; the long
    one covers the short one's data and CRC."""
    count = short.user_bytes + short.meta_bytes
    data = rng.integers(0, 256, count, dtype=np.uint8).tobytes()
    first = data + zlib.crc32(data).to_bytes(4, "little")
    second = first + zlib.crc32(first).to_bytes(4, "little")
    if len(first) != long.user_bytes + long.meta_bytes:
        raise ValueError("the long variant must cover the short one's data and CRC")
    bits = np.unpackbits(np.frombuffer(second, dtype=np.uint8), bitorder="little")
    info = np.zeros(short.k, dtype=np.uint8)
    info[:bits.size] = bits
    x = encoder.encode_info(short, info)
    if not encoder.check(long, x):
        raise AssertionError("length variants do not share H")
    return x, data[:short.user_bytes], data[short.user_bytes:]


class Traffic:
    """Job ids handed out to submissions and taken back when their completion is seen."""

    def __init__(self, bench, ids=range(block.NUM_JOBS)):
        self.bench = bench
        self.free = list(ids)
        self.live = set()
        self.on_done = []
        bench.on_completion.append(self.completed)

    def submit(self, page, **fields):
        if not self.free:
            return None
        job = self.free.pop(self.bench.rng.randrange(len(self.free)))
        self.live.add(job)
        self.bench.submit(job, page, **fields)
        return job

    def completed(self, job, record):
        if job.id not in self.live:
            return
        self.live.discard(job.id)
        self.free.append(job.id)
        for hook in self.on_done:
            hook(job, record)


def engine_cycles(profile, failed=True, sweeps=0):
    """Fewest cycles one decode keeps a hard core's engine busy."""
    return profile.hard_words * (1 + (profile.sweep_limit if failed else sweeps))


def slowest_clean_decode(profile):
    """Generous upper bound of a clean decode on one core, load to the end of its output; the
    pipeline fill and the output path are not given cycle by cycle, so 64 cycles cover them."""
    return 2 * profile.beats + profile.hard_words + 64


# bank swaps

REFCOUNT_NONZERO = Value(choices=set(range(1, 256)), reason="a held job is bound to the bank")
RETRY_OFFSETS = [{1: [12, 24], 2: [77]}, {1: [13], 2: [78, 79, 80]}, {1: [14, 15, 16], 2: [81]}]


class SwappedProfile:
    """One profile slot whose two banks take turns at holding code variants."""

    def __init__(self, bench, index, variants):
        self.bench = bench
        self.index = index
        self.variants = variants
        self.held = [None, None]
        self.swaps = 0

    @property
    def current(self):
        return self.bench.model.tables[self.index].current

    async def load(self, lock, variant, commit=True):
        """Write the shadow bank with a variant once its references are gone."""
        bank = 1 - self.current
        await self.bench.wait_bank_free(self.index, bank, limit=20_000)
        async with lock:
            old = self.variants[self.held[bank]] if self.held[bank] is not None else None
            words = words_differing(old, self.variants[variant])
            await self.bench.write_table(self.index, bank, words)
            self.held[bank] = variant
        if commit:
            await self.bench.write(block.REG_COMMIT, self.index)
            self.swaps += 1

    def other_variants(self, profile):
        mine = profile.hard_words_packed()
        return [v for v in self.variants if v.hard_words_packed() != mine]


def discriminating_page(bench, slot, failing_first=False):
    """Make a page for the code the job is bound to that no other variant decodes ok; with
    failing_first the first read is beyond repair and the re-reads are clean."""
    def make(job):
        profile = job.profile
        for _ in range(20):
            user = bench.nprng.integers(0, 256, profile.user_bytes, dtype=np.uint8).tobytes()
            meta = bench.nprng.integers(0, 256, profile.meta_bytes, dtype=np.uint8).tobytes()
            x = codes.encode(profile, user, meta)
            y = codes.flip_at_rate(x, 0.08 if failing_first else 0.002, bench.nprng)
            clean = x if failing_first else y
            if not decodes_as(profile, clean, user + meta):
                continue
            if any(decodes_as(other, clean, user + meta)
                   for other in slot.other_variants(profile)):
                continue
            return x, y, user, meta
        known = any(v.hard_words_packed() == profile.hard_words_packed() for v in slot.variants)
        raise AssertionError(f"job {job.id}: no page in 20 tries that only its own code decodes; "
                             f"its bank holds {'a' if known else 'no'} known variant")
    return make


async def swap_loop(bench, lock, slot, swaps, pins):
    """Rewrite the shadow bank, check the refusals of both banks, commit, repeat."""
    for _ in range(swaps):
        following = (slot.held[slot.current] + 1) % len(slot.variants)
        await slot.load(lock, following, commit=False)

        # a held job keeps a reference on the bank that is about to stop being current
        page = bench.lazy_page(discriminating_page(bench, slot))
        bench.hold(page)
        pin = pins.submit(page, profile=slot.index, job_class=bench.rng.choice([0, 3]))
        if pin is None:
            await bench.cycles(50)
            continue
        await bench.wait_for(lambda: any(p.request["job"] == pin for p in bench.seq_model.held),
                             10_000, f"pin job {pin} to request its data")
        old = slot.current
        async with lock:
            await bench.write(block.REG_TBL_ADDR, (slot.index << 16) | (old << 12) | 512)
            await bench.write(block.REG_TBL_DATA2, 0, expect="refused")
            await bench.write(block.REG_COMMIT, slot.index)
            slot.swaps += 1
            await bench.write(block.REG_TBL_ADDR, (slot.index << 16) | (old << 12) | 513)
            await bench.write(block.REG_TBL_DATA2, 0, expect="refused")
            await bench.read(block.REG_TBL_ADDR)
            await bench.read(block.REG_REFCOUNT, expect=REFCOUNT_NONZERO)
            await bench.read(block.REG_BANK_STATUS)
        bench.release_pages([page])
        await bench.cycles(bench.rng.randint(0, 150))


async def retry_loop(bench, lock, swaps, offsets):
    for number in range(swaps):
        table = bench.model.tables[block.TABLE_RETRY]
        await bench.wait_bank_free(block.TABLE_RETRY, 1 - table.current, limit=20_000)
        async with lock:
            await bench.load_retry(offsets[number % len(offsets)])
        await bench.cycles(bench.rng.randint(200, 600))


# drains

class Drains:
    """Drains of hard cores through CORE_ENABLE, judged from CORE_STATUS, IRQ_STATUS and irq."""

    def __init__(self, bench, profile):
        self.bench = bench
        # both buffers of a core, each a load and a failed decode, then the output path
        self.bound = 2 * (profile.beats + engine_cycles(profile)) + 2 * profile.beats + 200
        self.seen_draining = 0
        self.durations = []

    @property
    def enable(self):
        return self.bench.model.regs[block.REG_CORE_ENABLE]

    async def status(self):
        value = await self.bench.read(block.REG_CORE_STATUS, check=False)
        return value, self.bench.apb_log[-1]["cycle"]

    async def set_enable(self, value):
        await self.bench.write(block.REG_CORE_ENABLE, value)
        return self.bench.apb_log[-1]["cycle"]

    def judge(self, value, cycle, draining_cores):
        """Every enabled core is online and not draining; a draining core is online and
        draining, or offline and not draining."""
        for core in range(8):
            online = value >> core & 1
            draining = value >> (8 + core) & 1
            if self.enable >> core & 1:
                if not online or draining:
                    self.bench.error(f"cycle {cycle}: enabled core {core} reads online {online} "
                                     f"draining {draining}")
            elif core in draining_cores:
                if online != draining:
                    self.bench.error(f"cycle {cycle}: disabled core {core} reads online {online} "
                                     f"draining {draining}")
            elif online or draining:
                self.bench.error(f"cycle {cycle}: core {core}, offline before, reads online "
                                 f"{online} draining {draining}")

    def irq_rise(self, after):
        return next((cycle for cycle, level in self.bench.irq_edges
                     if level and cycle > after), None)

    async def drain(self, cores, cancel=False):
        """Clear the enable bits of some hard cores, follow them to offline (or set them again
        while they drain), and return with the cores enabled again."""
        bench = self.bench
        mask = sum(1 << core for core in cores)
        cleared = await self.set_enable(self.enable & ~mask)
        pending = set(cores)
        draining_reads = {core: [] for core in cores}
        offline_reads = {}
        while pending:
            value, cycle = await self.status()
            self.judge(value, cycle, pending)
            for core in list(pending):
                if value >> core & 1:
                    draining_reads[core].append(cycle)
                else:
                    offline_reads[core] = cycle
                    pending.discard(core)
            if cancel and pending:
                break
            if pending and cycle - cleared > self.bound:
                bench.error(f"cores {sorted(pending)} still draining {cycle - cleared} cycles "
                            f"after their enable cleared, bound {self.bound}")
                break
            await bench.cycles(bench.rng.randint(0, 6))

        if any(draining_reads.values()):
            self.seen_draining += 1
        if cancel and pending:
            restored = await self.set_enable(self.enable | mask)
            value, cycle = await self.status()
            self.judge(value, cycle, set())
            await bench.cycles(4)
            last_draining = max((c for reads in draining_reads.values() for c in reads))
            rise = self.irq_rise(cleared)
            if rise is not None and (rise < last_draining - 1 or rise > restored + 1):
                bench.error(f"DRAIN interrupt at cycle {rise} for a drain cancelled at cycle "
                            f"{restored}, the core read draining at {last_draining}")
            if rise is not None:
                await self.clear_irq()
            return

        # the first core to go offline raises DRAIN between its last draining read and its
        # first offline read
        first_offline = min(offline_reads.values())
        rise = self.irq_rise(cleared)
        if rise is None or rise > first_offline + 1:
            bench.error(f"core offline by cycle {first_offline}, DRAIN interrupt at {rise}")
        elif not any(rise >= max(draining_reads[core], default=cleared) - 1 and
                     rise <= offline_reads[core] + 1 for core in cores):
            bench.error(f"DRAIN interrupt at cycle {rise} fits no core's change to offline: "
                        f"draining reads {draining_reads}, offline reads {offline_reads}")
        self.durations.append(max(offline_reads.values()) - cleared)
        status = await bench.read(block.REG_IRQ_STATUS, check=False)
        if not status & DRAIN_BIT:
            bench.error(f"IRQ_STATUS {status:#x} without DRAIN after a drain")
        await self.clear_irq()
        await self.set_enable(self.enable | mask)
        value, cycle = await self.status()
        self.judge(value, cycle, set())

    async def clear_irq(self):
        await self.bench.write(block.REG_IRQ_STATUS, DRAIN_BIT)
        await self.bench.cycles(2)
        if self.bench.high("irq"):
            self.bench.error("irq stays high after DRAIN was cleared")
