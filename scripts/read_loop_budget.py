#!/usr/bin/env python3
import argparse

import numpy as np

# tracking ramp, grant grid and traffic of the tracking tests
RAMP = 1.0 / 4000.0
GRID = 8000
TICK = 16
BURSTS = 0.04
QUIET = 48000

# a settle round reads for ROUND clocks after its window, and a prompt window
# comes PROMPT clocks after the pass
ROUND = 600
PROMPT = 200

# a saturated collection of a settle round puts the centre at least this many
# steps from its code, the drift of one round on the grant grid
SETTLE_REACH = 2.0


def run(args, rng, phase, sign):
    """Lanes of one build under a ramp that starts phase clocks after a grant."""
    groups = args.groups
    lanes = groups * args.group_bits
    group_of = np.arange(lanes) // args.group_bits
    votes = 1 << args.votes
    lead = args.lead + args.interval // 2
    kp = 2.0 ** -args.kp_shift
    kr = 2.0 ** -(args.kr_shift + 8)
    dir_min = args.dir_min / 16.0
    gain = args.det_gain / 16.0
    start = QUIET + phase
    clocks = start + args.clocks

    def centre(t):
        return args.offset + sign * RAMP * max(0, t - start)

    # state handed over on the centre with the settle noise
    phase_est = centre(0) + rng.normal(0.0, args.handoff_noise, lanes)
    rate = np.zeros(groups)
    code = np.floor(phase_est + 0.5)
    target = code.copy()
    fill = np.zeros(lanes)
    diff = np.zeros(lanes)
    middle = np.zeros(lanes)
    last_pass = 0
    pass_phase = phase_est.copy()
    pass_ahead = np.zeros(lanes)
    quiet = []
    worst = np.zeros(lanes)
    terms = None
    for t in range(0, clocks, TICK):
        c = centre(t)
        if t % GRID == 0:
            move = np.clip(target - code, -2, 2)
            moved = move != 0
            code = code + move
            fill[moved] = 0
            diff[moved] = 0
            if terms is None and t > start:
                # terms of the first window after the start, in the ramp's direction
                terms = {
                    "lag": sign * (centre(t) - pass_phase),
                    "lead": sign * pass_ahead,
                    "rounding": sign * (target - pass_phase - pass_ahead),
                    "move": sign * move,
                }
        if t >= QUIET:
            worst = np.maximum(worst, np.abs(code - c))

        # bursts of the tick, each with one jitter draw for all its transitions
        count = rng.poisson(BURSTS * TICK, lanes)
        for j in range(int(count.max())):
            live = (count > j) & (fill < votes)
            edges = rng.binomial(16, 0.5, lanes)
            jitter = rng.uniform(-args.jitter, args.jitter, lanes)
            up = np.where(c - code + jitter > 0, 1, -1)
            half = live & (fill < votes / 2) & (fill + edges >= votes / 2)
            middle[half] = t
            fill = fill + np.where(live, edges, 0)
            diff = diff + np.where(live, up * edges, 0)

        if t % args.interval == 0 and t > 0:
            dt = t - last_pass
            last_pass = t
            predicted = phase_est + rate[group_of] * dt
            full = fill >= votes
            measured = code + diff * gain / votes
            innovation = np.where(full, measured - predicted + rate[group_of] * (t - middle), 0.0)
            if args.one_sided:
                saturated = 8 * np.abs(diff) >= 7 * fill
                innovation = np.where(saturated & (diff > 0), np.maximum(innovation, 0.0), innovation)
                innovation = np.where(saturated & (diff < 0), np.minimum(innovation, 0.0), innovation)
            phase_est = predicted + kp * innovation
            n = np.bincount(group_of, weights=full, minlength=groups)
            total = np.bincount(group_of, weights=innovation, minlength=groups)
            rate = rate + np.where(n > 0, total / np.maximum(n, 1), 0.0) * kr
            fill[full] = 0
            diff[full] = 0
            if QUIET // 2 < t < start:
                quiet.append(phase_est - c)
            ahead = rate[group_of] * lead
            pass_phase = phase_est
            pass_ahead = ahead
            value = phase_est + ahead
            target = np.where(ahead >= dir_min, np.ceil(value),
                              np.where(ahead <= -dir_min, np.floor(value), np.floor(value + 0.5)))
    terms["noise"] = 3.0 * float(np.std(np.concatenate(quiet)))
    return worst, terms


def settle(args, rng, ramp, grants, rounds, start_offset, start_rate, frac=0.0):
    """Settle rounds under a ramp, each round applied in full at its window.

    Each phase starts at its code. A program's settle starts with the rate at
    0, a restart with the rate of tracking before the stop, and its codes
    start ahead of the centre by the lead they had at the stop, less the drift
    during the stop. The centre lies frac of a step above a whole code at the
    start. A round reads for ROUND clocks after its window and then runs its
    pass. Its window comes right after the pass with prompt grants, or at the
    next slot of the grant grid. The rounds that hold the rate leave it
    unchanged and the next one starts it from 0. A round leads its targets by
    the clocks since the previous pass, at most the tracking lead, while it
    holds the rate, and by the tracking lead after that, and a saturated
    collection takes the centre at least SETTLE_REACH steps from its code.
    After the rounds come args.tails passes with the tracking lead, one after
    each oscillator set, each applied in full at its window. Each of them
    reads for ROUND clocks after the previous window and takes those votes by
    the rules of a tracking pass, or, with args.blind_tail, takes no
    measurement.

    Returns the codes at hand-off against the centre that the last pass aimed
    at, the rates against the ramp, and the codes against the centre at the
    window that applies them, which tracking keeps when it is below two steps.
    """
    groups = args.groups
    lanes = groups * args.group_bits
    group_of = np.arange(lanes) // args.group_bits
    gain = args.det_gain / 16.0
    dir_min = args.dir_min / 16.0
    draws = (1 << args.votes) // 8
    hold = rounds // 4
    tracking_lead = float(args.lead + args.interval // 2)

    def targets(phase_est, ahead):
        value = phase_est + ahead
        return np.where(ahead >= dir_min, np.ceil(value),
                        np.where(ahead <= -dir_min, np.floor(value), np.floor(value + 0.5)))

    def centre(t):
        return frac + ramp * t

    def innovation_of(code, predicted, rate_now, window, t, reach):
        # one collection per lane from the reads after the window
        middle = window + ROUND / 2
        jitter = rng.uniform(-args.jitter, args.jitter, (draws, lanes))
        share = np.where(centre(middle) - code + jitter > 0, 1.0, -1.0).mean(axis=0)
        innovation = code + share * gain - predicted + rate_now[group_of] * (t - middle)
        if args.one_sided:
            saturated = np.abs(share) >= 7.0 / 8.0
            innovation = innovation + np.where(saturated, np.sign(share) * reach, 0.0)
            innovation = np.where(saturated & (share > 0), np.maximum(innovation, 0.0), innovation)
            innovation = np.where(saturated & (share < 0), np.minimum(innovation, 0.0), innovation)
        return innovation

    def next_window(t):
        return (t // grants + 1) * grants if grants else t + PROMPT

    rate = np.full(groups, start_rate)
    code = np.floor(frac + start_offset + rng.uniform(0.0, 1.0, lanes))
    phase_est = code.copy()
    window = 0.0
    last_pass = 0.0
    for k in range(rounds + args.tails):
        t = window + ROUND
        if k == hold:
            rate[:] = 0.0
        dt = t - last_pass
        predicted = phase_est + rate[group_of] * dt
        last_pass = t
        if k >= rounds and args.blind_tail:
            innovation = np.zeros(lanes)
        else:
            reach = max(0.0, SETTLE_REACH - gain) if k < rounds else 0.0
            innovation = innovation_of(code, predicted, rate, window, t, reach)
        phase_est = predicted + innovation * 2.0 ** -args.kp_shift
        if k >= hold:
            total = np.bincount(group_of, weights=innovation, minlength=groups)
            rate = rate + total / args.group_bits * 2.0 ** -(args.kr_shift + 8)
        code = targets(phase_est, rate[group_of] * (min(dt, tracking_lead) if k < hold else tracking_lead))
        window = next_window(t)
    offset = code - centre(last_pass + tracking_lead)
    return offset, rate / RAMP, code - centre(window)


def handoff_sweep(args, rng):
    """Restarts under the ramp on the grant grid over many drawn channels.

    The codes start 6 steps behind to 1 step ahead of the centre (the lead at
    the stop less a stop of up to about 28,000 clocks), the centre lies
    anywhere between two codes and tracking's rate before the stop is 0.85 to
    1 times the ramp's. Tracking moves a code two steps a window, the drift of
    a grant interval, so a code that its hand-off window leaves more than one
    step behind the centre lies more than three steps behind before the next
    window, and one more than three steps ahead misses at once.
    """
    channel = argparse.Namespace(**vars(args))
    channel.groups = 2 * args.groups
    low = high = 0
    frozen_all = []
    for _ in range(args.handoff):
        start = rng.uniform(-6.0, 1.0)
        frac = rng.uniform(0.0, 1.0)
        start_rate = rng.uniform(0.85, 1.0) * RAMP
        _, _, frozen = settle(channel, rng, RAMP, GRID, 16, start, start_rate, frac)
        frozen_all.append(frozen)
        low += bool(np.any(frozen < -1.0))
        high += bool(np.any(frozen > 3.0))
    frozen_all = np.concatenate(frozen_all)
    tail = "blind passes" if args.blind_tail else "measured passes"
    print(f"{args.handoff} restarts of {channel.groups * args.group_bits} lanes under the ramp on the grid, "
          f"{args.tails} {tail} after the rounds: codes at the hand-off window {frozen_all.mean():+.2f} "
          f"(sd {frozen_all.std():.2f}, {frozen_all.min():+.2f} to {frozen_all.max():+.2f}) from the centre, "
          f"{low} restarts with a code over one step behind, {high} with one over three steps ahead")


def main():
    parser = argparse.ArgumentParser(description="read tracking loop under the tracking ramp")
    parser.add_argument("--interval", type=int, default=1024)
    parser.add_argument("--votes", type=int, default=8)
    parser.add_argument("--kp-shift", type=int, default=1)
    parser.add_argument("--kr-shift", type=int, default=7)
    parser.add_argument("--det-gain", type=int, default=48)
    parser.add_argument("--dir-min", type=int, default=4)
    parser.add_argument("--jitter", type=float, default=3.0)
    parser.add_argument("--two-sided", dest="one_sided", action="store_false",
                        help="saturated collections are taken at face value with innovations "
                        "of either sign")
    parser.add_argument("--lead", type=int, default=8000)
    parser.add_argument("--groups", type=int, default=20)
    parser.add_argument("--group-bits", type=int, default=4)
    parser.add_argument("--phases", type=int, default=4)
    parser.add_argument("--clocks", type=int, default=40000)
    parser.add_argument("--offsets", type=float, nargs="+", default=[0.0, 0.5, 0.75])
    parser.add_argument("--handoff-noise", type=float, default=0.3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--settle", action="store_true",
                        help="settle and restart under the ramp instead of tracking")
    parser.add_argument("--stop", type=int, default=65535,
                        help="clocks of a stop under the ramp before a restart")
    parser.add_argument("--tails", type=int, default=2,
                        help="passes after the settle rounds, one per oscillator set")
    parser.add_argument("--blind-tail", action="store_true",
                        help="the passes after the settle rounds take no measurement")
    parser.add_argument("--handoff", type=int, default=0,
                        help="restarts under the ramp on the grid over this many drawn channels")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.handoff:
        handoff_sweep(args, rng)
        return
    if args.settle:
        # A restart's codes start about two steps ahead of the centre, the lead
        # that they had under the ramp at the stop, less the drift of the stop,
        # and its rate is the ramp's.
        stopped = RAMP * args.stop
        cases = [("settle under the ramp", RAMP, 0, 16, 4.0, 0.0),
                 ("settle under the ramp", RAMP, GRID, 16, 4.0, 0.0),
                 ("settle under the ramp", RAMP, 0, 16, 0.0, 0.0),
                 ("settle under the ramp", RAMP, GRID, 16, 0.0, 0.0),
                 ("restart, drift stopped", 0.0, 0, 16, 2.0, RAMP),
                 ("restart, drift stopped", 0.0, GRID, 16, 2.0, RAMP),
                 ("restart under the ramp", RAMP, 0, 16, 2.0, RAMP),
                 ("restart under the ramp", RAMP, GRID, 16, 2.0, RAMP),
                 ("restart under the ramp", RAMP, 0, 16, 2.0 - stopped, RAMP),
                 ("restart under the ramp", RAMP, GRID, 16, 2.0 - stopped, RAMP)]
        for name, ramp, grants, rounds, start_offset, start_rate in cases:
            offset, rate, _ = settle(args, rng, ramp, grants, rounds, start_offset, start_rate)
            windows = f"grants every {grants}" if grants else "prompt grants"
            print(f"{name}, {rounds} rounds, {windows}, from {start_offset:+.1f} steps: "
                  f"codes {offset.mean():+.2f} ({offset.min():+.2f} to {offset.max():+.2f}) "
                  f"from the centre at the lead, rate {rate.mean():.2f} of the ramp")
        return
    worst_all = 0.0
    budget = []
    over = 0
    lanes = 0
    for k in range(args.phases):
        for sign in (1, -1):
            for offset in args.offsets:
                args.offset = offset
                phase = (k * GRID) // args.phases + TICK * int(rng.integers(0, 4))
                worst, terms = run(args, rng, phase, sign)
                if phase < GRID // args.phases:
                    budget.append(terms)
                worst_all = max(worst_all, float(worst.max()))
                over += int(np.sum(worst > 3.0))
                lanes += worst.size
                print(f"phase {phase:5d} sign {sign:+d} offset {offset:.2f}: worst {worst.max():.2f}, "
                      f"over 3 {np.sum(worst > 3.0)}")
    print(f"worst {worst_all:.2f} steps, {over} of {lanes} lanes over 3")

    # budget of the first window after a ramp that starts just after a window
    def mean(key):
        return float(np.mean([np.mean(b[key]) for b in budget]))
    print(f"first window: phase lag {mean('lag'):.2f}, lead from the rate {mean('lead'):.2f}, "
          f"rounding {mean('rounding'):+.2f}, three sigma of phase noise {mean('noise'):.2f}, "
          f"share of codes moved two steps {mean('move') / 2:.2f}")


if __name__ == "__main__":
    main()
