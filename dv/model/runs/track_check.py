"""Checks of the tracking model against the cycle rules and arithmetic of the interface
document, on sample sequences that the ports cannot make."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from kyl_model import block  # noqa: E402

results = []


def check(name, condition, detail=""):
    results.append((name, bool(condition)))
    print(f"{'pass' if condition else 'FAIL'} {name}{': ' + detail if detail else ''}")


def run(events, cycles=40, window=1, step=1):
    """A run from reset: events maps a cycle to calls on the block model, made before the end of
    that cycle. Returns the block model."""
    model = block.BlockModel(None)
    model.apply_write(block.REG_TRACK_WINDOW, window)
    model.apply_write(block.REG_TRACK_STEP, step)
    model.apply_write(block.REG_TRACK_CTRL, 1)
    for cycle in range(10, 10 + cycles):
        model.track.begin(cycle)
        for event in events.get(cycle, []):
            event(model)
        model.track_end_of_cycle()
    return model


def sample(entry, group, corr_0to1, corr_1to0, read_shift=0):
    return lambda model: model.track.completion(entry, group, read_shift, corr_0to1, corr_1to0)


def shift_write(group, value):
    def write(model):
        model.apply_write(block.REG_TRACK_GROUP, group)
        model.apply_write(block.REG_TRACK_SHIFT, value & 0xFF)
    return write


def check_burst():
    model = run({21: [sample(20, 4, 6, 2)], 22: [sample(21, 4, 6, 2)]})
    outcomes = [s.outcome for s in model.track.samples]
    check("of two samples of a group in consecutive cycles at window 1 the second is stale",
          outcomes == ["added", "stale"] and model.track.shift_of(4) == 1,
          f"{outcomes}, shift {model.track.shift_of(4)}")


def check_firmware_writes():
    wrong = []
    for value in (0, -5):
        for offset in range(-3, 7):
            events = {21: [sample(20, 4, 6, 2)]}
            events.setdefault(20 + offset, []).append(shift_write(4, value))
            model = run(events)
            outcome = model.track.samples[0].outcome
            expected = "stale" if 1 <= offset <= 4 or (offset <= 0 and value) else "added"
            if outcome != expected:
                wrong.append((value, offset, outcome))
    check("a shift write from 3 cycles before to 6 after a sample's entry", not wrong, f"{wrong}")


def check_saturation():
    events = {21 + k: [sample(20 + k, 9, 60000, 59000 if k < 2 else 1)] for k in range(4)}
    values = run(events, window=255).track.groups[9].values()
    check("both accumulators saturate at 65,535", values == (65535, 65535, 4), f"{values}")
    events = {21 + k: [sample(20 + k, 9, 60000, 1000)] for k in range(3)}
    check("a decision on a saturated accumulator and a sum of 17 bits moves the shift",
          run(events, window=3).track.shift_of(9) == 1)


def check_offers():
    model = run({21: [shift_write(7, 3)], 23: [shift_write(7, 4)]}, cycles=20)
    track = model.track
    check("after reset the first offer is group 0 with shift 0", track.expected_offer() == (0, 0))
    for group in range(7):
        track.offer_started(group, 0)
    check("a group changed twice before its offer is sent once with its last shift",
          track.expected_offer() == (7, 4), f"{track.expected_offer()}")


def main():
    check_burst()
    check_firmware_writes()
    check_saturation()
    check_offers()
    failed = sum(1 for _, ok in results if not ok)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
