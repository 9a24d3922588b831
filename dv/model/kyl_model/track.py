"""Read-level tracking engine of kyl_top, stepped once a cycle by the testbench."""

from dataclasses import dataclass

NUM_GROUPS = 256
ACC_MAX = 0xFFFF
COUNT_MAX = 0xFF

# a sample is checked in cycle e + 1 and added at the end of cycle e + 4
CHECK_DELAY = 1
ADD_DELAY = 4

# a register write applies to samples whose record enters this many cycles after it or later
CONFIG_DELAY = 4

# counters and IRQ_STATUS.TRACK hold an engine event from two cycles after it, and a read shows the
# first cycle of its access, so a read completing this many cycles after the event shows it
CHANGE_LAG = 3


def to_signed(value):
    value = int(value) & 0xFF
    return value - 256 if value >= 128 else value


def to_bits(value):
    return int(value) & 0xFF


@dataclass(frozen=True)
class TrackConfig:
    enable: bool = False
    polarity: bool = False
    window: int = 16
    fraction: int = 2
    floor: int = 8
    step: int = 1
    lower: int = -16
    upper: int = 16

    @classmethod
    def from_registers(cls, ctrl, window, fraction, floor, step, limits):
        return cls(enable=bool(ctrl & 1), polarity=bool(ctrl >> 1 & 1), window=window & 0xFF,
                   fraction=fraction & 0x1F, floor=floor & 0xFFFF, step=step & 0xF,
                   lower=to_signed(limits), upper=to_signed(limits >> 8))


def direction(a, b, config):
    """+1 up, -1 down or 0 for the accumulators of a group that has reached its window."""
    total = a + b
    if total < config.floor:
        return 0
    if 16 * (a - b) > config.fraction * total:
        move = 1
    elif 16 * (b - a) > config.fraction * total:
        move = -1
    else:
        return 0
    return -move if config.polarity else move


def moved(shift, move, config):
    """The shift after a decision; a shift at or past the limit in the direction of the move
    stays where it is, also one that firmware set outside the limits."""
    if move > 0 and shift < config.upper:
        return min(shift + config.step, config.upper)
    if move < 0 and shift > config.lower:
        return max(shift - config.step, config.lower)
    return shift


@dataclass
class Sample:
    entry: int
    group: int
    read_shift: int
    corr_0to1: int
    corr_1to0: int
    job: int = None
    config: TrackConfig = None
    outcome: str = None
    version: int = None
    decided: int = None
    shift_after: int = None


@dataclass
class Group:
    shift: int = 0
    fresh: bool = True
    a: int = 0
    b: int = 0
    count: int = 0
    dirty: bool = True
    version: int = 0

    def values(self):
        """(a, b, count) as a window read returns them."""
        return (0, 0, 0) if self.fresh else (self.a, self.b, self.count)


@dataclass
class Change:
    cycle: int
    group: int
    old: int
    new: int
    source: str


@dataclass
class Offer:
    group: int
    shift: int
    selected: int
    taken: int = None


class TrackModel:
    """Cycle numbers are those of the testbench: a transfer seen at a rising edge belongs to the
    cycle that edge ends, and "the end of cycle c" is that edge. The testbench calls begin(c),
    reports the events of cycle c, then calls end_of_cycle()."""

    def __init__(self):
        self.reset(0)

    def reset(self, cycle=0):
        self.now = cycle
        self.groups = [Group() for _ in range(NUM_GROUPS)]
        self.configs = [(None, TrackConfig())]
        self.arriving = []
        self.pipeline = []
        self.firmware = []
        self.events = {"samples": [], "stale": [], "changes": []}
        self.samples = []
        self.changes = []
        self.history = [[(cycle, 0, (0, 0, 0))] for _ in range(NUM_GROUPS)]
        self.last_offered = NUM_GROUPS - 1
        self.offers = []
        self.offer = None
        self.changed_last = {}
        self.irq_set = False
        self.free_order = []

    # configuration
    def configure(self, config):
        """A write of an engine register completed in the current cycle."""
        self.configs.append((self.now, config))

    def config_for(self, entry):
        """The configuration of a sample whose record entered in cycle entry. Writes that
        completed 4 or more cycles before apply; a write closer than that, or one during the
        sample's flight, may apply either way, and is noted in free_order."""
        chosen = self.configs[0][1]
        for written, config in self.configs:
            if written is None or written <= entry - CONFIG_DELAY:
                chosen = config
            elif written <= entry + ADD_DELAY and config != chosen:
                self.free_order.append((entry, written))
        return chosen

    @property
    def config(self):
        return self.configs[-1][1]

    # events of the current cycle
    def begin(self, cycle):
        self.now = cycle

    def shift_of(self, group):
        """The shift that the group holds in the current cycle."""
        return self.groups[group].shift

    def firmware_write(self, group, shift):
        """A TRACK_SHIFT write completed in the current cycle."""
        self.firmware.append((group, to_signed(shift)))

    def completion(self, entry, group, read_shift, corr_0to1, corr_1to0, job=None):
        """A record that is a sample (status ok, track_en set, final step 0) entered the
        completion queue in cycle entry. Must be given by the end of cycle entry + 1."""
        if entry + CHECK_DELAY < self.now:
            raise ValueError(f"sample of cycle {entry} reported in cycle {self.now}, after its "
                             f"check")
        if self.arriving and self.arriving[-1].entry >= entry or \
                self.pipeline and self.pipeline[-1].entry >= entry:
            raise ValueError(f"two samples entered in cycle {entry}, or out of order")
        sample = Sample(entry, group, to_signed(read_shift), corr_0to1, corr_1to0, job)
        self.arriving.append(sample)
        self.samples.append(sample)
        return sample

    # the end of the current cycle
    def end_of_cycle(self):
        cycle = self.now
        changed = {}

        def touch(group):
            if group not in changed:
                state = self.groups[group]
                changed[group] = (state.shift, state.dirty)

        for sample in [s for s in self.arriving if s.entry + CHECK_DELAY == cycle]:
            self.arriving.remove(sample)
            sample.config = self.config_for(sample.entry)
            state = self.groups[sample.group]
            if not sample.config.enable:
                sample.outcome = "ignored"
            elif sample.read_shift != state.shift:
                self.stale(sample, cycle)
            else:
                sample.version = state.version
                self.pipeline.append(sample)

        written = {group for group, _ in self.firmware}
        due = [s for s in self.pipeline if s.entry + ADD_DELAY == cycle]
        for sample in due:
            self.pipeline.remove(sample)
            state = self.groups[sample.group]
            if state.version != sample.version:
                # seen at the earliest in the cycle after the first change that made it stale
                self.stale(sample, cycle, earliest=sample.entry + CHECK_DELAY + 1)
                continue
            if sample.group in written:
                self.stale(sample, cycle)
                continue
            self.add(sample, cycle, touch)

        for group, shift in self.firmware:
            touch(group)
            state = self.groups[group]
            self.changes.append(Change(cycle, group, state.shift, shift, "firmware"))
            state.shift = shift
            self.make_fresh(state)
        self.firmware = []

        for group in changed:
            self.note_history(group, cycle + 1)
        for sample in due:
            if sample.outcome == "added" and sample.group not in changed:
                self.note_history(sample.group, cycle + 1)
        self.changed_last = changed
        self.now = cycle + 1

    def stale(self, sample, cycle, earliest=None):
        sample.outcome = "stale"
        self.events["stale"].append((cycle if earliest is None else earliest, cycle))

    def add(self, sample, cycle, touch):
        config = sample.config
        state = self.groups[sample.group]
        a, b, count = state.values()
        state.fresh = False
        state.a = min(a + sample.corr_0to1, ACC_MAX)
        state.b = min(b + sample.corr_1to0, ACC_MAX)
        state.count = min(count + 1, COUNT_MAX)
        sample.outcome = "added"
        self.events["samples"].append((cycle, cycle))
        # a count past a lowered window still decides
        if state.count < config.window:
            return
        move = direction(state.a, state.b, config)
        sample.decided = move
        shift = moved(state.shift, move, config)
        if shift == state.shift:
            state.a = state.b = state.count = 0
            return
        touch(sample.group)
        self.changes.append(Change(cycle, sample.group, state.shift, shift, "engine"))
        self.events["changes"].append((cycle, cycle))
        self.irq_set = True
        sample.shift_after = shift
        state.shift = shift
        self.make_fresh(state)

    def make_fresh(self, state):
        state.fresh = True
        state.a = state.b = state.count = 0
        state.dirty = True
        state.version += 1

    def note_history(self, group, from_cycle):
        state = self.groups[group]
        self.history[group].append((from_cycle, state.shift, state.values()))

    # queries
    def held(self, group, cycle):
        """(shift, (a, b, count)) that the group held in a cycle already ended or current."""
        entry = self.history[group][0]
        for item in self.history[group]:
            if item[0] > cycle:
                break
            entry = item
        return entry[1], entry[2]

    def in_flight(self):
        return bool(self.arriving or self.pipeline or self.firmware)

    def dirty_groups(self):
        return [g for g, state in enumerate(self.groups) if state.dirty]

    def counter_window(self, name, cycle, lag=CHANGE_LAG):
        """(low, high) of a clear-on-read counter read that completes in cycle. An event is kept
        as the first and last cycle in which it may happen; it shows at most lag cycles after it
        happens, and never in its own cycle."""
        events = self.events[name]
        low = sum(1 for _, latest in events if latest + lag <= cycle)
        high = sum(1 for earliest, _ in events if earliest < cycle)
        return low, high

    def counter_taken(self, name, value, cycle, lag=CHANGE_LAG):
        """A read of the counter returned value; the events it showed, earliest first, are taken
        off."""
        low, high = self.counter_window(name, cycle, lag)
        taken = max(low, min(high, value))
        self.events[name].sort()
        del self.events[name][:taken]
        return low <= value <= high

    def recent_change(self, cycle, lag=CHANGE_LAG):
        """True when a read completing in cycle may or may not show IRQ_STATUS.TRACK of an engine
        change, which shows at most lag cycles after it, as the counters do."""
        return any(c.cycle < cycle < c.cycle + lag for c in self.changes if c.source == "engine")

    # level-update port
    def state_before_last_end(self, group):
        """(shift, dirty) of a group in the cycle whose end was processed last."""
        if group in self.changed_last:
            return self.changed_last[group]
        state = self.groups[group]
        return state.shift, state.dirty

    def expected_offer(self):
        """(group, shift) that an offer selected in the last ended cycle must carry, or None when
        no group was dirty then."""
        for step in range(1, NUM_GROUPS + 1):
            group = (self.last_offered + step) % NUM_GROUPS
            shift, dirty = self.state_before_last_end(group)
            if dirty:
                return group, shift
        return None

    def offer_started(self, group, shift):
        """An offer is first seen in the current cycle, so it was selected in the cycle before;
        its dirty mark was cleared at that cycle's end unless a change then marked it again.
        Returns what was expected."""
        expected = self.expected_offer()
        selected = self.now - 1
        self.offer = Offer(group, to_signed(shift), selected)
        self.offers.append(self.offer)
        self.last_offered = group
        if group not in self.changed_last:
            self.groups[group].dirty = False
        return expected

    def offer_taken(self):
        if self.offer is not None:
            self.offer.taken = self.now
        self.offer = None
