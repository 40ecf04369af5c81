#!/usr/bin/env python3
import argparse
import random
import re
import statistics
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

READ_TARGET = 2.0
WRITE_TARGET = 3.0
TRACK_TARGET = 3.0

# centring runs of four channels each, on the channels of SEED 2 (41 to 80)
CENTRING_SEED = 2
CENTRING_RUNS = 10

# field settings: eight Vref points with point 5 nominal, the nominal code kept
FIELD_ARGS = ["+VREF_COUNT=8", "+VREF_NOMINAL=5"]

# track_target channels, each rising and falling, with a drawn delay and phase
TRACK_CHANNELS = list(range(101, 125))
TRACK_DRAW_SEED = 5760
GRID = 8000

SCENARIO_TESTS = ["track_traffic_gap", "track_late_grant", "track_traffic_mix", "track_ramp_late"]
SCENARIO_CHANNELS = list(range(201, 207))


class Run:
    def __init__(self, name, test, args, label):
        self.name = name
        self.test = test
        self.args = args
        self.label = label
        self.verdict = "error"
        self.rows = []
        self.note = ""


def centring_runs(field):
    runs = []
    for part in range(CENTRING_RUNS):
        name = f"centring_{part}_seed{CENTRING_SEED}" + ("_field" if field else "")
        args = [f"+SEED={CENTRING_SEED}"] + (FIELD_ARGS if field else [])
        runs.append(Run(name, f"centring_{part}", args, "field settings" if field else "test settings"))
    return runs


# The first half covers every channel with alternating directions, so a sweep
# cut short still holds both.
def tracking_runs():
    runs = []
    for half in range(2):
        for index, channel in enumerate(TRACK_CHANNELS):
            direction = 1 if (index + half) % 2 == 0 else -1
            draw = random.Random(TRACK_DRAW_SEED * 1000 + 2 * channel + (direction > 0))
            delay = draw.randrange(0, GRID + 1)
            phase = draw.randrange(0, GRID)
            name = f"track_target_ch{channel}_{'up' if direction > 0 else 'down'}"
            args = [f"+CHANNEL={channel}", f"+RAMP_DIR={direction}", f"+RAMP_DELAY={delay}",
                    f"+RAMP_PHASE={phase}"]
            label = f"{'rising' if direction > 0 else 'falling'}, delay {delay}, phase {phase}"
            runs.append(Run(name, "track_target", args, label))
    return runs


def scenario_runs():
    runs = []
    for channel in SCENARIO_CHANNELS:
        for test in SCENARIO_TESTS:
            runs.append(Run(f"{test}_ch{channel}", test, [f"+CHANNEL={channel}"], test))
    return runs


SETS = {
    "centring": lambda: centring_runs(False),
    "centring-field": lambda: centring_runs(True),
    "tracking": tracking_runs,
    "scenarios": scenario_runs,
}


def verilator_seed(name):
    text = subprocess.run(["cksum"], input=name.encode(), capture_output=True, check=True).stdout
    return int(text.split()[0]) % 65521 + 1


def run_one(tb, folder, run, resume):
    log = folder / f"{run.name}.log"
    command = [str(tb), f"+TEST={run.test}", "+verilator+rand+reset+2",
               f"+verilator+seed+{verilator_seed(run.name)}",
               f"+verilator+coverage+file+{folder / (run.name + '.dat')}"] + run.args
    header = "# " + " ".join(command) + "\n"

    # a finished run of the same command on the same testbench is kept
    if resume and log.is_file() and log.stat().st_mtime > tb.stat().st_mtime:
        text = log.read_text()
        if text.startswith(header) and re.search(rf"^TEST {run.test} (PASSED|FAILED)", text, re.M):
            return log
    with open(log, "w") as out:
        out.write(header)
        out.flush()
        subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, check=False)
    return log


def number(pattern, text):
    found = re.search(pattern, text)
    if not found:
        raise ValueError(f"no match for {pattern}")
    return float(found.group(1))


# One row per channel or case: label, read, write, worst lanes if known, and
# whether it is over target. The tracking tests count their lanes over target
# themselves, because a figure printed as 3.00 can lie above 3.
def parse(run, text):
    verdict = re.search(rf"^TEST {run.test} (PASSED|FAILED)", text, re.M)
    if not verdict:
        raise ValueError("no verdict line")
    run.verdict = verdict.group(1).lower()
    rows = []
    if run.test.startswith("centring_"):
        lanes = {channel: f"read {read}, write {write}" for channel, read, write in re.findall(
            r"^centring: channel (\d+): worst read at (rank \d+ lane \d+) \S+, "
            r"write at (rank \d+ lane \d+) \S+$", text, re.M)}
        for channel, read, write in re.findall(
                r"^centring: channel (\d+): L .*?, worst read (-?[\d.]+), write (-?[\d.]+),", text, re.M):
            if channel not in lanes:
                raise ValueError(f"channel {channel} has no worst-lane line")
            over = abs(float(read)) > READ_TARGET or abs(float(write)) > WRITE_TARGET
            rows.append((f"channel {channel}", float(read), float(write), lanes[channel], over))
        if len(rows) != 4:
            raise ValueError(f"{len(rows)} channels found, 4 expected")
    elif run.test == "track_target":
        summary = re.search(r"^SUMMARY track_target: (.*)$", text, re.M)
        if not summary:
            raise ValueError("no summary line")
        if not re.search(r"^track_target: ramp direction", text, re.M):
            raise ValueError("the ramp placement was not printed")
        rows.append((run.label, number(r"worst read error (-?[\d.]+)", summary.group(1)),
                     number(r"worst write error (-?[\d.]+)", summary.group(1)), "",
                     number(r"(\d+) lanes over", summary.group(1)) > 0))
    elif run.test == "track_ramp_late":
        cases = re.findall(r" phase (\d+) (rising|falling), read (-?[\d.]+) write (-?[\d.]+) "
                           r"\((\d+) over", text)
        if len(cases) != 4:
            raise ValueError(f"{len(cases)} ramp cases found, 4 expected")
        for phase, direction, read, write, over in cases:
            rows.append((f"phase {phase} {direction}", float(read), float(write), "", int(over) > 0))
    else:
        summary = re.search(rf"^SUMMARY {run.test}: (.*)$", text, re.M)
        if not summary:
            raise ValueError("no summary line")
        rows.append((run.test, number(r"worst read (-?[\d.]+)", summary.group(1)),
                     number(r"write (-?[\d.]+), \d+ over", summary.group(1)), "",
                     number(r"write -?[\d.]+, (\d+) over", summary.group(1)) > 0))
    run.rows = rows


def figures(values):
    magnitudes = sorted(abs(value) for value in values)
    return magnitudes[0], statistics.median(magnitudes), magnitudes[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("set", choices=sorted(SETS))
    parser.add_argument("--tb", default="build/tb/gly_tb")
    parser.add_argument("--build", default="build")
    parser.add_argument("--parallel", type=int, default=2)
    parser.add_argument("--runs", type=int, default=0, help="first runs of the set only")
    parser.add_argument("--report", action="store_true", help="read the logs of an earlier sweep")
    parser.add_argument("--resume", action="store_true", help="keep finished runs of the same command")
    options = parser.parse_args()

    runs = SETS[options.set]()
    if options.runs > 0:
        runs = runs[:options.runs]
    folder = Path(options.build) / "sweep" / options.set
    folder.mkdir(parents=True, exist_ok=True)
    tb = Path(options.tb).resolve()
    if not options.report and not tb.is_file():
        print(f"sweep: no testbench at {tb}")
        return 1

    if options.report:
        logs = [folder / f"{run.name}.log" for run in runs]
    else:
        with ThreadPoolExecutor(max_workers=options.parallel) as pool:
            logs = list(pool.map(lambda run: run_one(tb, folder, run, options.resume), runs))

    failed = 0
    centring = options.set.startswith("centring")
    read_limit = READ_TARGET if centring else TRACK_TARGET
    write_limit = WRITE_TARGET if centring else TRACK_TARGET
    groups = {}
    print(f"{'run':40} {'verdict':8} {'case':36} {'read':>7} {'write':>7}  worst lanes")
    for run, log in zip(runs, logs):
        try:
            parse(run, log.read_text())
        except (OSError, ValueError) as problem:
            failed += 1
            print(f"{run.name:40} {'error':8} {problem}")
            continue
        for label, read, write, lanes, _ in run.rows:
            print(f"{run.name:40} {run.verdict:8} {label:36} {read:7.2f} {write:7.2f}  {lanes}")
        key = run.test if not centring else run.label
        if run.test == "track_target":
            key = "track_target " + run.label.split(",")[0]
        groups.setdefault(key, []).append(run)

    print()
    print(f"{'scenario':30} {'runs':>4} {'cases':>5}  {'read min/median/worst':>22}  "
          f"{'write min/median/worst':>22}  {'over':>4}")
    for key, members in groups.items():
        rows = [row for run in members for row in run.rows]
        read = figures([row[1] for row in rows])
        write = figures([row[2] for row in rows])
        over = sum(1 for row in rows if row[4])
        print(f"{key:30} {len(members):4} {len(rows):5}  {read[0]:6.2f} {read[1]:6.2f} {read[2]:7.2f}  "
              f"{write[0]:6.2f} {write[1]:6.2f} {write[2]:7.2f}  {over:4}")
    print(f"Cases over target (read {read_limit}, write {write_limit} fine steps) are counted per "
          f"row. Runs without figures: {failed}.")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
