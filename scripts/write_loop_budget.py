#!/usr/bin/env python3
import argparse
import math
import random

# tracking ramp and settings of the tracking tests
RAMP = 1.0 / 4000.0
GRID = 8000
GRANT_DELAY = 64
PERIOD = 2000
WAIT = 200
KI_SHIFT = 14
LEAD = 8000
GAIN = 64
COUNTS_PER_STEP = 4
BASE = 2000
SURE_RATE = 1 << 8
RATE_LIMIT = (1 << 19) - 1
DT_LIMIT = 65535

# program: clocks from the baseline, where the ramp starts, to the first settle
# measurement, sixteen rounds on the grid
SETTLE_START = 128000

# restart: clocks of tracking before the stop, clocks from the stop to the
# first settle measurement, the delay of a prompt grant and the interval of
# settle windows under prompt grants
TRACKED = 60000
SETTLE_ROUNDS = 146000
PROMPT_GRANT = 300
PROMPT_ROUND = 800

# restart after a stop over which the drift stopped: the ramp runs from
# hand-off to the stop, the stop lasts 40,000 to 70,000 clocks, and tracking
# after the restart has prompt grants
STILL_RAMP = 40000
STILL_STOP = (40000, 70000)
STILL_TRACK = 30000
PROMPT_GRID = 1000

# clocks from the oscillator start to the count and to the end of the measurement
RUN_MIDDLE = 66
MEASURE_END = 2 + 2 + WAIT + 40
AGE = WAIT // 2 + 42


class Loop:
    """One group of the write loop, in the integer arithmetic of gly_trk_osc."""

    def __init__(self, baseline, last_end, noise, rng):
        self.c0 = baseline
        self.y = baseline
        self.v = 0
        self.last_end = last_end
        self.noise = noise
        self.rng = rng
        self.hold = False
        self.relearn = False
        self.lead_on = False

    def restart(self):
        """A restart clears the rate and its first count only sets Y."""
        self.v = 0
        self.hold = True

    def measure(self, start, drift, settle_lead=None):
        """A count in tracking, or in settle with the window interval as its
        lead. The count after one without a rate takes its least shift from
        LEAD, and settle leads once such a count or a tracking count has
        followed the baseline."""
        count = BASE + math.floor(COUNTS_PER_STEP * drift(start + RUN_MIDDLE) + 0.5)
        if self.noise:
            count += self.rng.randint(-self.noise, self.noise)
        end = start + MEASURE_END
        dt = min(DT_LIMIT, end - self.last_end)
        hold = self.hold or dt >= DT_LIMIT
        if settle_lead is None:
            lead = LEAD
        else:
            lead = min(LEAD, settle_lead) if self.lead_on else 0
        if not hold:
            # a gap longer than 2^KI_SHIFT takes the power of two at or above it
            least = (LEAD - 1).bit_length() if self.relearn else KI_SHIFT
            shift = max(least, (dt - 1).bit_length())
            innovation = (count - self.y) * (1 << 20) - self.v * dt
            self.v = max(-RATE_LIMIT, min(RATE_LIMIT, self.v + (innovation >> shift)))
        self.relearn = hold
        if hold or settle_lead is None:
            self.lead_on = True
        self.hold = False
        self.y = count
        self.last_end = end
        number = (count - self.c0) * 16 + ((self.v * (lead + AGE)) >> 16)
        if abs(self.v) < SURE_RATE:
            bias = 1 << 11
        elif (self.v > 0) == (GAIN >= 0):
            bias = (1 << 12) - 1
        else:
            bias = 0
        return (number * GAIN + bias) >> 12, end, count


def track(loop, drift, reference, first_start, code, clocks, grid_phase, rng, ramp_start, sign,
          grid=GRID):
    events = [(t, 0) for t in range(first_start, clocks, PERIOD)]
    events += [(t + rng.randint(0, GRANT_DELAY), 1) for t in range(grid_phase, clocks, grid)]
    events.sort()
    target = code
    worst = 0.0
    sample = first_start
    first = None
    source = None
    for when, kind in events:
        while sample < when:
            worst = max(worst, abs(code - reference(sample)))
            sample += 50
        if kind == 0:
            target, end, count = loop.measure(when, drift)
            source = (end, count, loop.v)
            continue
        move = max(-2, min(2, target - code))
        code += move
        if first is None and when > ramp_start and abs(move) == 2:
            end, count, rate = source
            age = when - end + AGE
            phase = ((count - loop.c0) + rate * age / (1 << 20)) / COUNTS_PER_STEP
            first = ((code - reference(when)) * sign, (phase - reference(when)) * sign)
    return worst, first


def ramp_in_tracking(noise, seed, ramp_start, offset, sign):
    rng = random.Random(seed)

    def drift(t):
        return sign * RAMP * max(0, t - ramp_start) + offset

    loop = Loop(BASE, -DT_LIMIT, noise, rng)
    return track(loop, drift, drift, 0, 0, 100000, GRID, rng, ramp_start, sign)


def ramp_through_settle(noise, seed, grid_phase, offset, sign, prompt):
    rng = random.Random(seed)

    def drift(t):
        return sign * RAMP * (t + SETTLE_START) + offset

    def reference(t):
        return drift(t) - drift(-SETTLE_START)

    def grant(t):
        if prompt:
            return t + PROMPT_GRANT
        return t + (grid_phase - t) % GRID + rng.randint(0, GRANT_DELAY)

    # the baseline just before the ramp, then the two settle measurements, each
    # applied in full at the next grant
    loop = Loop(BASE + math.floor(COUNTS_PER_STEP * drift(-SETTLE_START) + 0.5), -SETTLE_START,
                noise, rng)
    start = grant(0) + PROMPT_GRANT
    for _ in range(2):
        code, end, _ = loop.measure(start, drift, PROMPT_ROUND if prompt else GRID)
        start = grant(end) + PROMPT_GRANT
    return track(loop, drift, reference, start, code, start + 100000, grid_phase, rng, start, sign)


def restart_under_ramp(noise, seed, grid_phase, offset, sign, prompt):
    rng = random.Random(seed)

    def drift(t):
        return sign * RAMP * (t + TRACKED) + offset

    def reference(t):
        return drift(t) - drift(-TRACKED)

    def grant(t):
        if prompt:
            return t + PROMPT_GRANT
        return t + (grid_phase - t) % GRID + rng.randint(0, GRANT_DELAY)

    # tracking up to the stop, then settle rounds and two measurements, each
    # applied in full at the next grant and led by the window interval
    loop = Loop(BASE + math.floor(COUNTS_PER_STEP * drift(-TRACKED) + 0.5), -TRACKED, noise, rng)
    for start in range(-TRACKED, 0, PERIOD):
        loop.measure(start, drift)
    start = grant(SETTLE_ROUNDS) + PROMPT_GRANT
    loop.restart()
    for _ in range(2):
        code, end, _ = loop.measure(start, drift, PROMPT_ROUND if prompt else GRID)
        start = grant(end) + PROMPT_GRANT
    return track(loop, drift, reference, start, code, start + 60000, grid_phase, rng, start, sign)


def restart_after_still(noise, seed, grid_phase, offset, sign):
    rng = random.Random(seed)

    def drift(t):
        return sign * RAMP * min(max(0, t + STILL_RAMP), STILL_RAMP) + offset

    def reference(t):
        return drift(t) - drift(-STILL_RAMP)

    loop = Loop(BASE + math.floor(COUNTS_PER_STEP * drift(-STILL_RAMP) + 0.5), -STILL_RAMP, noise,
                rng)
    for start in range(-STILL_RAMP, 0, PERIOD):
        loop.measure(start, drift)
    start = rng.randint(*STILL_STOP)
    loop.restart()
    for _ in range(2):
        code, end, _ = loop.measure(start, drift, PROMPT_ROUND)
        start = end + PROMPT_GRANT + PROMPT_GRANT
    return track(loop, drift, reference, start, code, start + STILL_TRACK,
                 start + grid_phase % PROMPT_GRID, rng, start, sign, PROMPT_GRID)


def sweep(case, noise):
    worst = 0.0
    lead = None
    lag = [None, None]
    for phase in range(0, GRID, 125):
        for eighth in range(8):
            for sign in (1, -1):
                if case == "tracking":
                    error, first = ramp_in_tracking(noise, phase, 20000 + phase, eighth / 8.0, sign)
                elif case.startswith("settle"):
                    error, first = ramp_through_settle(noise, phase, phase, eighth / 8.0, sign,
                                                       case == "settle, prompt grants")
                elif case == "restart after the drift stopped":
                    error, first = restart_after_still(noise, phase, phase, eighth / 8.0, sign)
                else:
                    error, first = restart_under_ramp(noise, phase, phase, eighth / 8.0, sign,
                                                      case == "restart, prompt grants")
                worst = max(worst, error)
                if first is None:
                    continue
                lead = first[0] if lead is None else min(lead, first[0])
                lag[0] = first[1] if lag[0] is None else min(lag[0], first[1])
                lag[1] = first[1] if lag[1] is None else max(lag[1], first[1])
    return worst, lead, lag


def main():
    parser = argparse.ArgumentParser(description="write loop under the tracking ramp")
    parser.add_argument("--noise", type=int, default=0, help="oscillator count noise, +-counts")
    args = parser.parse_args()
    for case in ("tracking", "settle", "settle, prompt grants", "restart",
                 "restart, prompt grants", "restart after the drift stopped"):
        worst, lead, lag = sweep(case, args.noise)
        if lead is None:
            print(f"ramp {case}: worst write error {worst:.2f} steps, no window moved a code by two")
            continue
        print(f"ramp {case}: worst write error {worst:.2f} steps, offset after the first full "
              f"window {lead:.2f}, phase error there {lag[0]:.2f} to {lag[1]:.2f}")


if __name__ == "__main__":
    main()
