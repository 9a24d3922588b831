import collections
import math

from kyl_model import block
from kyl_model.channel import NandChannel, TRACKING_PAGE, offset_value, sigma_for_rber

TRACK_ENABLE = 1
TRACK_POLARITY = 2

# a mean of n reads lies within this many standard deviations of the channel's expectation
TOLERANCE_SIGMAS = 4.5


def delivered_shift(bench, group):
    """Shift of the group as the sequencers hold it, from the level-update port."""
    return bench.delivered_shift[group]


class DriftedGroups:
    """Tracking groups whose word lines drifted by whole level steps, and what the channel model
    expects of a first read of each at every level shift."""

    def __init__(self, drifts, rber=1e-3, seed=0, lower=-16, upper=16):
        self.sigma = sigma_for_rber(rber, page=TRACKING_PAGE)
        self.drifts = dict(drifts)
        self.seed = seed
        self.made = 0
        self.reference = {group: NandChannel(sigma=self.sigma, page=TRACKING_PAGE, drift=drift)
                          for group, drift in self.drifts.items()}
        self.best = {group: channel.best_shift(lower, upper)
                     for group, channel in self.reference.items()}
        self.means = {}

    def cells(self, group):
        """A new word line of the group, with cells of its own."""
        self.made += 1
        return NandChannel(sigma=self.sigma, page=TRACKING_PAGE, drift=self.drifts[group],
                           seed=self.seed * 7919 + self.made)

    def expected(self, group, shift, bits):
        """Mean corrections of a successful decode of a first read at the shift."""
        key = (group, shift, bits)
        if key not in self.means:
            self.means[key] = sum(self.reference[group].expected_corrections(bits, 0, shift))
        return self.means[key]

    def describe(self, bits):
        rows = []
        for group in sorted(self.drifts):
            best = self.best[group]
            rows.append(f"group {group} drift {self.drifts[group]:+d}: best shift {best:+d}, "
                        f"{self.expected(group, 0, bits):.1f} corrections a read at 0, "
                        f"{self.expected(group, best, bits):.1f} at the best shift")
        return "; ".join(rows)


def within_tolerance(mean, expected, count):
    """The mean of count reads against the channel's expectation, as Poisson counts."""
    return abs(mean - expected) <= TOLERANCE_SIGMAS * math.sqrt(expected / count) + 0.5


class TrackedReads:
    """First reads of tracked jobs: the shift that the sequencer sensed each at, taken when the
    transfer-only request leaves, and the completions. Also follows the shifts delivered on the
    level-update port for each watched group, with the cycle of each change. When strict, a group
    must reach its best shift and stay within one step of it from then on."""

    def __init__(self, bench, groups, strict=True):
        self.bench = bench
        self.groups = groups
        self.strict = strict
        self.sensed = {}
        self.reads = collections.defaultdict(list)
        self.history = {group: [(bench.cycle, delivered_shift(bench, group))]
                        for group in groups.drifts}
        self.reached = {}
        self.distance = {group: abs(history[0][1] - groups.best[group])
                         for group, history in self.history.items()}
        self.strays = []
        self.failed = set()
        self.shifts_seen = {group: {delivered_shift(bench, group)} for group in groups.drifts}
        for group, shift in self.history.items():
            self.note(group, shift[0][1], bench.cycle)
        bench.on_request.append(self.request_seen)
        bench.on_completion.append(self.completed)
        bench.on_cycle.append(self.poll)

    def poll(self, cycle):
        for group, history in self.history.items():
            shift = delivered_shift(self.bench, group)
            if shift != history[-1][1]:
                history.append((cycle, shift))
                self.shifts_seen[group].add(shift)
                self.note(group, shift, cycle)

    def note(self, group, shift, cycle):
        best = self.groups.best[group]
        if group not in self.reached:
            if shift == best:
                self.reached[group] = cycle
            elif abs(shift - best) > self.distance[group] + 1 and self.strict:
                self.failed.add(group)
                self.bench.error(f"group {group}: shift {shift:+d} delivered, away from its best "
                                 f"shift {best:+d}, which lay {self.distance[group]} steps from "
                                 f"where it started")
        elif abs(shift - best) > 1:
            self.strays.append((group, shift, cycle))
            if self.strict:
                self.failed.add(group)
                self.bench.error(
                    f"group {group}: shift {shift:+d} delivered after it had reached its best "
                    f"shift {best:+d}")

    def request_seen(self, request, job):
        group = job.sub.get("track_group")
        if request["transfer_only"] and job.sub.get("track_en") and group in self.history:
            self.sensed[job.sub["tag"], job.id] = delivered_shift(self.bench, group)

    def completed(self, job, record):
        group = job.sub.get("track_group")
        if not job.sub.get("track_en") or group not in self.history:
            return
        sensed = self.sensed.pop((job.sub["tag"], job.id), None)
        first = record["status"] == block.STATUS_OK and record["final_step"] == 0
        self.reads[group].append(dict(
            cycle=self.bench.cycle, sensed=sensed, read_shift=offset_value(job.sub["read_shift"]),
            first=first, corrections=record["corr_0to1"] + record["corr_1to0"],
            bits=job.profile.n, after=group in self.reached and
            self.reached[group] <= job.admit_cycle))

    def settled(self, group):
        """First reads decoded at step 0, sensed within one step of the best shift after the
        group reached it, and submitted at the shift they were sensed at."""
        best = self.groups.best[group]
        return sum(1 for read in self.reads[group]
                   if read["first"] and read["after"] and read["sensed"] is not None
                   and read["sensed"] == read["read_shift"] and abs(read["sensed"] - best) <= 1)

    def corrections(self, group, shift, after=None):
        values = [read["corrections"] for read in self.reads[group]
                  if read["first"] and read["sensed"] == shift
                  and (after is None or read["after"] == after)]
        return values

    def check_corrections(self, bits, least=4):
        """Mean corrections of first reads at every shift seen against the channel model. Returns
        one line per group with the figures before and after convergence."""
        lines = []
        for group in sorted(self.groups.drifts):
            best = self.groups.best[group]
            for shift in sorted({read["sensed"] for read in self.reads[group]
                                 if read["sensed"] is not None}):
                values = self.corrections(group, shift)
                if len(values) < least:
                    continue
                mean = sum(values) / len(values)
                expected = self.groups.expected(group, shift, bits)
                if not within_tolerance(mean, expected, len(values)):
                    self.bench.error(f"group {group} (drift {self.groups.drifts[group]:+d}): "
                                     f"{mean:.1f} corrections a first read at shift {shift:+d} "
                                     f"over {len(values)} reads, the channel expects "
                                     f"{expected:.1f}")
            start = self.corrections(group, 0, after=False)
            end = self.corrections(group, best, after=True)
            expected_start = self.groups.expected(group, 0, bits)
            expected_end = self.groups.expected(group, best, bits)
            line = (f"group {group} drift {self.groups.drifts[group]:+d}: best {best:+d}, "
                    f"reached at cycle {self.reached.get(group)}, shifts delivered "
                    f"{[shift for _, shift in self.history[group]]}")
            if start:
                mean_start = sum(start) / len(start)
                line += (f", {mean_start:.1f} corrections a read at shift 0 over {len(start)} "
                         f"reads (channel {expected_start:.1f})")
            if end:
                mean_end = sum(end) / len(end)
                line += (f", {mean_end:.1f} at the best shift after reaching it over {len(end)} "
                         f"(channel {expected_end:.1f})")
                if start:
                    ratio = mean_end / mean_start
                    expected_ratio = expected_end / expected_start
                    spread = math.sqrt(1 / (expected_start * len(start)) +
                                       1 / (expected_end * len(end)))
                    line += f", ratio {ratio:.3f} (channel {expected_ratio:.3f})"
                    if self.strict and ratio > expected_ratio * (1 + TOLERANCE_SIGMAS * spread):
                        self.bench.error(f"group {group}: corrections did not fall by the "
                                         f"channel's ratio: {line}")
                if not within_tolerance(mean_end, expected_end, len(end)):
                    self.bench.error(f"group {group}: corrections at the best shift did not "
                                     f"fall to the channel's figure: {line}")
            elif self.strict:
                self.bench.error(f"group {group}: no first read sensed at its best shift "
                                 f"{best:+d} after it reached it")
            lines.append(line)
        return lines
