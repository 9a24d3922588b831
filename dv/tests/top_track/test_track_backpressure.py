import cocotb

from kyl_model import block
from kyl_model.track import ACC_MAX, COUNT_MAX

from bench import Bench
from track_env import TrackEnv

GROUPS = [70, 71, 72, 73]
WINDOW = 4
ROUNDS = 6
JOBS_PER_ROUND = 24
CORRECTIONS = [(6, 2), (2, 6), (4, 4), (5, 3), (0, 9)]


class Tally:
    """What the accumulation rules give for one group from its samples in record order. The
    fraction of 16 never moves a shift, so a decision only clears the group."""

    def __init__(self):
        self.shift = 0
        self.a = self.b = self.count = 0
        self.added = self.stale = 0

    def sample(self, read_shift, corr):
        if read_shift != self.shift:
            self.stale += 1
            return
        self.added += 1
        self.a = min(self.a + corr[0], ACC_MAX)
        self.b = min(self.b + corr[1], ACC_MAX)
        self.count = min(self.count + 1, COUNT_MAX)
        if self.count >= WINDOW:
            self.a = self.b = self.count = 0

    def written(self, shift):
        self.shift = shift
        self.a = self.b = self.count = 0


@cocotb.test()
async def test_samples_under_completion_backpressure(dut):
    """Tracked bursts with the completion port ready in a third of the cycles and the ring on
    with eight entries, so that records wait in the queue. Shifts change only by TRACK_SHIFT
    writes between bursts, with the queue empty and no sample in flight, so the cycle in which a
    record entered decides nothing. Every sample, stale sample, window read, counter and level
    update must match the model exactly, and the model the rules worked out in the test."""
    bench = Bench(dut, seed=1801, max_cycles=200_000, cpl_ready=0.3, sub_gap=0.2,
                       sreq_ready=0.8, axis_pause=0.05, axi_pause=0.1, latency=(0, 40),
                       lvl_ready=0.5, track_exact=False)
    await bench.start()
    env = TrackEnv(bench)
    await env.setup(window=WINDOW, fraction=16, step=1)
    await bench.enable_ring(8)

    waited = [0]

    def queue_watch(cycle):
        if bench.high("cpl_valid") and not bench.cpl_ready_now:
            waited[0] += 1
    bench.on_cycle.append(queue_watch)

    tallies = {group: Tally() for group in GROUPS}
    old_shift = {group: 0 for group in GROUPS}
    sent = {}
    for round_number in range(ROUNDS):
        subs = []
        for _ in range(JOBS_PER_ROUND):
            group = bench.rng.choice(GROUPS)
            corr = bench.rng.choice(CORRECTIONS)
            kind = bench.rng.random()
            if kind < 0.2:
                read_shift = old_shift[group]
            elif kind < 0.3:
                read_shift = bench.rng.randrange(-128, 128)
            else:
                read_shift = bench.delivered_shift[group]
            track_en = int(bench.rng.random() >= 0.1)
            sub = env.submit(group, corr=corr, read_shift=read_shift, track_en=track_en)
            sent[id(sub)] = (group, read_shift, corr, track_en)
            subs.append(sub)
        await env.settle(limit=40_000)
        env.require_ok(subs)

        # the rules in record order
        ours = [job for _, job in bench.completions[-len(subs):]]
        if {id(job.sub) for job in ours} != {id(sub) for sub in subs}:
            bench.error(f"round {round_number}: the last {len(subs)} completions are not the "
                        f"round's jobs")
        for job in ours:
            group, read_shift, corr, track_en = sent[id(job.sub)]
            if track_en:
                tallies[group].sample(read_shift, corr)
        for group in GROUPS:
            tally = tallies[group]
            samples = env.samples(group)
            added = sum(1 for s in samples if s.outcome == "added")
            stale = sum(1 for s in samples if s.outcome == "stale")
            if (added, stale) != (tally.added, tally.stale):
                bench.error(f"round {round_number}, group {group}: the model has {added} samples "
                            f"added and {stale} stale, the rules give {tally.added} and "
                            f"{tally.stale}")
            model = (env.track.shift_of(group), *env.track.groups[group].values())
            expected = (tally.shift, tally.a, tally.b, tally.count)
            if model != expected:
                bench.error(f"round {round_number}, group {group}: the model holds {model}, "
                            f"the rules give {expected}")
        await env.check_groups(GROUPS)
        await env.check_counters()

        # new shifts only while nothing is in flight
        if bench.model.jobs or env.track.in_flight():
            bench.error(f"round {round_number}: a job or a sample is in flight at the shift "
                        f"writes")
        for group in bench.rng.sample(GROUPS, 2):
            shift = tallies[group].shift if bench.rng.random() < 0.25 else \
                bench.rng.randrange(-20, 21)
            old_shift[group] = tallies[group].shift
            await bench.write(block.REG_TRACK_GROUP, group)
            await bench.write(block.REG_TRACK_SHIFT, shift & 0xFF)
            tallies[group].written(shift)
        await bench.levels_settled()
        await bench.cycles(8)

    totals = [sum(getattr(t, name) for t in tallies.values()) for name in ("added", "stale")]
    bench.log.info("%d samples added, %d stale, %d cycles with a record held at the port, %d "
                   "ring records", totals[0], totals[1], waited[0], len(bench.ring_records))
    if not waited[0] or not bench.ring_records or not all(totals):
        bench.error("the run held no record at the port, wrote no ring entry, or had no sample "
                    "added or stale")
    else:
        bench.cover["tracking samples under completion backpressure"] += 1
    await bench.finish()
