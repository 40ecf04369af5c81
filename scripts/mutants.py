#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw UNIT COUNT TEST [SEED]          appends COUNT rows for UNIT to dv/mutants/mutants.tsv
locate                               finds each row's text again and updates its file and line
run [--jobs N] [--threads N] [--timeout S] [ID ...]
                                     applies each row to a copy of the tree and runs its test,
                                     or its equivalence proof where dv/mutants/proofs.tsv names one
"""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "context"]
WAIVER_LIMIT = 2

# fixed operator list: (class, pattern, replacement)
OPERATORS = [
    ("control", r"==", "!="),
    ("control", r"!=", "=="),
    ("control", r"&&", "||"),
    ("control", r"\|\|", "&&"),
    ("control", r"\bif \(", "if (!"),
    ("control", r"1'b1", "1'b0"),
    ("control", r"1'b0", "1'b1"),
    ("control", r"(?<![<>=!])<(?![<=])", "<="),
    ("control", r">=", ">"),
    ("data", r"(?<![+])\+(?![+:=])", "-"),
    ("data", r"(?<![-])-(?![-:=>])", "+"),
    ("data", r"<<", ">>"),
    ("data", r">>(?!>)", "<<"),
    ("data", r"\^", "|"),
    ("data", r"(?<![&])&(?![&])", "|"),
]

CONTROL_LINE = re.compile(r"\b(if|case|state|valid|ready|busy|done|req|ack|start|stop)\b")
SKIP_LINE = re.compile(r"^\s*(//|import|localparam|parameter|typedef|input|output|logic|module|endmodule|`)|!rst_n")

# a Verilator or C++ compile error, as opposed to a failing simulation
BUILD_ERROR = re.compile(r"%Error: (Exiting due to|make .*exited|Command Failed)|^\S+:\d+:\d+: (fatal )?error:", re.M)
# what a failing test prints: a failed count, a FAIL line, an assertion or a fatal
TEST_FAILURE = re.compile(r"\b[1-9]\d* failed\b|^FAIL\b|%Fatal|%Error: \S+\.sv:\d+", re.M)


def normal(text):
    return " ".join(text.split())


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != len(FIELDS):
                    sys.exit(f"mutants: unparsed table line: {text.rstrip()}")
                rows.append(dict(zip(FIELDS, fields)))
    return rows


def write_table(rows):
    by_id = {r["id"]: r for r in rows}
    with open(TABLE) as handle:
        lines = handle.readlines()
    for index, text in enumerate(lines):
        if text.startswith("#") or not text.strip():
            continue
        key = text.split("\t", 1)[0]
        if key in by_id:
            lines[index] = "\t".join(by_id[key][f] for f in FIELDS) + "\n"
    with open(TABLE, "w") as handle:
        handle.writelines(lines)


def read_rows(path, names):
    """Rows of a side table keyed by mutant id; a missing file is an error."""
    found = {}
    with open(path) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != len(names) + 1 or not all(f.strip() for f in fields):
                sys.exit(f"mutants: unparsed line in {os.path.relpath(path, ROOT)}: {text.rstrip()}")
            found[fields[0]] = dict(zip(names, fields[1:]))
    return found


def unit_files(unit):
    with open(os.path.join(ROOT, "rtl", "gly.f")) as handle:
        names = [line.split("#")[0].strip() for line in handle]
    return [n for n in names if re.match(rf"rtl/gly_{unit}(_[a-z0-9_]+)?\.sv$", n)]


def source_lines(name):
    with open(os.path.join(ROOT, name)) as handle:
        return handle.read().split("\n")


def context(lines, number):
    """The nearest code line above a line, which tells repeated lines apart."""
    for text in reversed(lines[: number - 1]):
        if text.strip() and not text.strip().startswith("//"):
            return normal(text)
    return ""


def locate(row):
    """Find the row's old text in its unit's files: (file, line, context) or an error word."""
    want = normal(row["old"])
    hits = []
    for name in unit_files(row["unit"]):
        lines = source_lines(name)
        for number, text in enumerate(lines, 1):
            if normal(text) == want:
                hits.append((name, number, context(lines, number)))
    if len(hits) == 1:
        return hits[0]
    if not hits:
        return "line-gone"

    # repeated text: the same line above it first, then the nearest to the recorded place
    near = [hit for hit in hits if hit[2] == row["context"]] or hits
    if len(near) == 1:
        return near[0]
    near = sorted((abs(hit[1] - int(row["line"])), hit) for hit in near if hit[0] == row["file"])
    if len(near) == 1 or (len(near) > 1 and near[0][0] < near[1][0]):
        return near[0][1]
    return "ambiguous"


def locate_all(rows):
    found = {}
    changed = False
    for row in rows:
        place = locate(row)
        found[row["id"]] = place
        if not isinstance(place, tuple):
            continue
        if place[:2] != (row["file"], int(row["line"])):
            print(f"mutant {row['id']} moved from {row['file']}:{row['line']} to {place[0]}:{place[1]}")
        if place != (row["file"], int(row["line"]), row["context"]):
            row["file"], row["line"], row["context"] = place[0], str(place[1]), place[2]
            changed = True
    if changed:
        write_table(rows)
    return found


def candidates(unit):
    found = []
    for name in unit_files(unit):
        lines = source_lines(name)
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            if SKIP_LINE.search(text) or not code.strip():
                continue
            for kind, pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    line_class = "control" if CONTROL_LINE.search(code) else "data"
                    found.append((name, number, line_class, text.rstrip("\n"), context(lines, number)))
                    break
    return found


def shuffled(items, seed):
    keys = "\n".join(f"{i}" for i in range(len(items)))
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    with open(os.path.join(WORK, "seed"), "wb") as handle:
        handle.write(source)
    order = subprocess.run(["shuf", f"--random-source={WORK}/seed"], input=keys,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def mutate(text, seed):
    code = text.split("//")[0]
    options = [op for op in OPERATORS if re.search(op[1], code)]
    kind, pattern, replacement = options[seed % len(options)]
    match = re.search(pattern, code)
    return text[: match.start()] + replacement + text[match.end():]


def draw(unit, count, test, seed):
    os.makedirs(WORK, exist_ok=True)
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    taken_text = {(r["unit"], normal(r["old"])) for r in rows}
    pool = [c for c in candidates(unit)
            if (c[0], str(c[1])) not in taken and (unit, normal(c[3])) not in taken_text]

    # the class split keeps the whole table at half control lines
    control_now = sum(1 for r in rows if r["class"] == "control")
    control_need = min(count, max(0, (len(rows) + count) // 2 - control_now))
    picked = []
    for want, need in (("control", control_need), ("data", count - control_need)):
        picked += [c for c in shuffled([c for c in pool if c[2] == want], seed)][:need]

    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("#" + "\t".join(FIELDS) + "\n")
        for name, number, line_class, text, above in picked:
            new = mutate(text, seed + number)
            handle.write("\t".join([str(next_id), unit, name, str(number), line_class,
                                    text.strip(), new.strip(), test, above]) + "\n")
            next_id += 1


def copy_tree(row):
    tree = os.path.join(WORK, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for part in ("rtl", "dv", "doc", "scripts", "Makefile"):
        source = os.path.join(ROOT, part)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, part))
        else:
            shutil.copy(source, tree)
    return tree


def apply(tree, row, place):
    path = os.path.join(tree, place[0])
    with open(path) as handle:
        lines = handle.read().split("\n")
    text = lines[place[1] - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[place[1] - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def descendants(pid):
    listing = subprocess.run(["ps", "-e", "-o", "pid=,ppid="], capture_output=True, text=True).stdout
    children = {}
    for text in listing.splitlines():
        child, parent = (int(x) for x in text.split())
        children.setdefault(parent, []).append(child)
    found = []
    todo = [pid]
    while todo:
        for child in children.get(todo.pop(), []):
            found.append(child)
            todo.append(child)
    return found


def command(args, cwd, env, timeout):
    """Run a command, ending it and every process below it at the time-out."""
    process = subprocess.Popen(args, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        out, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        for pid in [process.pid] + descendants(process.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        process.communicate()
        return None, ""
    return process.returncode, out


def build_logs(tree):
    text = ""
    for folder, _, names in os.walk(os.path.join(tree, "build")):
        for name in names:
            if name.endswith(".log"):
                with open(os.path.join(folder, name), errors="replace") as handle:
                    text += handle.read()
    return text


# make options of each kind of test: every build leaves out coverage, a
# train: row builds only the training tests, and unit:eye:default runs only
# the default configuration of the eye testbench. The train: rows are caught
# by the smoke test, which runs for seconds, so their build compiles at -O0.
TEST_KINDS = {
    "unit": ("unit-", ["UNIT_COVERAGE=0"]),
    "top": ("run-", ["COV_FLAGS="]),
    "train": ("run-", ["COV_FLAGS=", "CXX_OPT=OPT_FAST=-O0", "TB_OPTIONS=+define+GLY_TRAINING_ONLY"]),
}


def build_key(row, proofs):
    """Rows with the same key build the same testbench; a proof builds none."""
    if row["id"] in proofs:
        return None
    kind, _, *config = row["test"].split(":")
    return ":".join([kind, row["unit"]] + config) if kind == "unit" else kind


def run_test(tree, row, env, deadline):
    kind, names, *config = row["test"].split(":")
    if kind not in TEST_KINDS or len(config) > (kind == "unit"):
        return "error", row["test"]
    prefix, options = TEST_KINDS[kind]
    options = options + [f"UNIT_CONFIG={c}" for c in config]
    for name in names.split("+"):
        target = prefix + name
        label = ":".join([target] + config)
        left = deadline - time.monotonic()
        code, out = command(["make", "-s", "-C", tree, "BUILD=build", f"JOBS={env['OMP_NUM_THREADS']}",
                             *options, target], tree, env, max(1, left))
        with open(os.path.join(tree, "mutant.log"), "a") as handle:
            handle.write(f"make {target}: exit {code}\n{out}")
        if code is None:
            return "timeout", label
        if BUILD_ERROR.search(out) or BUILD_ERROR.search(build_logs(tree)):
            return "no-build", label
        log = os.path.join(tree, "build", "test", f"{name}.log")
        if prefix == "run-" and os.path.exists(log):
            with open(log, errors="replace") as handle:
                if f"unknown test {name}" in handle.read():
                    return "error", label
        if code != 0:
            return ("killed", label) if TEST_FAILURE.search(out) else ("error", label)
    return "survived", row["test"]


def mutated_unit(tree, row, folder):
    """The unit's files from the mutated copy, its modules renamed with a _mut suffix."""
    rename = re.compile(rf"\b(gly_{row['unit']}\w*)\b")
    os.makedirs(folder)
    for name in unit_files(row["unit"]):
        with open(os.path.join(tree, name)) as handle:
            text = handle.read()
        with open(os.path.join(folder, rename.sub(r"\1_mut", os.path.basename(name))), "w") as handle:
            handle.write(rename.sub(r"\1_mut", text))


def proof_status(work, script, code, out):
    """The tool's own verdict word; a pass needs exit 0 as well."""
    if script.endswith(".eqy"):
        found = [w for w in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT") if os.path.exists(os.path.join(work, "run", w))]
        status = (found or ["ERROR"])[0]
    elif script.endswith(".sby"):
        path = os.path.join(work, os.path.splitext(os.path.basename(script))[0], "status")
        with open(path) if os.path.exists(path) else open(os.devnull) as handle:
            status = (handle.read().split() or ["ERROR"])[0]
    else:
        proven = re.search(r"Of those cells \d+ are proven and (\d+) are unproven", out)
        if proven and proven.group(1) == "0" and "Equivalence successfully proven!" in out:
            status = "PASS"
        else:
            status = "FAIL" if proven else "ERROR"
    return status if code == 0 or status != "PASS" else "ERROR"


def run_proof(tree, row, script, env, deadline):
    """Gold is the tree's rtl, gate the mutated copy: whole for eqy, renamed unit files otherwise."""
    source = os.path.join(ROOT, script)
    if not os.path.exists(source):
        return "no-proof", script
    work = os.path.join(tree, "proof")
    os.makedirs(work)
    os.symlink(os.path.join(ROOT, "rtl"), os.path.join(work, "gold"))
    threads = env["OMP_NUM_THREADS"]
    if script.endswith(".eqy"):
        os.symlink(os.path.join(tree, "rtl"), os.path.join(work, "gate"))
        shutil.copy(source, work)
        args = ["eqy", "-f", "-j", threads, "-d", "run", os.path.basename(script)]
    elif script.endswith(".sby"):
        mutated_unit(tree, row, os.path.join(work, "gate"))
        for name in os.listdir(os.path.dirname(source)):
            if name.endswith(".sv") or name == os.path.basename(script):
                shutil.copy(os.path.join(os.path.dirname(source), name), work)
        args = ["sby", "-f", "-j", threads, os.path.basename(script)]
    elif script.endswith(".ys"):
        mutated_unit(tree, row, os.path.join(work, "gate"))
        args = ["yosys", "-l", "proof.log", "-s", source]
    else:
        return "no-proof", script
    code, out = command(args, work, env, max(1, deadline - time.monotonic()))
    with open(os.path.join(tree, "mutant.log"), "a") as handle:
        handle.write(f"{args[0]} {script}: exit {code}\n{out}")
    if code is None:
        return "timeout", script
    status = proof_status(work, script, code, out)
    return ("equivalent", script) if status == "PASS" else (f"proof-{status.lower()}", script)


def run_one(row, place, proof, threads, timeout):
    start = time.monotonic()
    if not isinstance(place, tuple):
        return row, place, "", 0.0
    tree = copy_tree(row)
    apply(tree, row, place)
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    env.update(OMP_NUM_THREADS=str(threads), TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    deadline = start + timeout
    if proof:
        verdict, what = run_proof(tree, row, proof["proof"], env, deadline)
    else:
        verdict, what = run_test(tree, row, env, deadline)
    return row, verdict, what, time.monotonic() - start


def memory_jobs(requested):
    """Caps the parallel jobs at one per 3 GB of available memory."""
    with open("/proc/meminfo") as handle:
        fields = dict(line.split(":", 1) for line in handle)
    available = int(fields["MemAvailable"].split()[0]) // (1024 * 1024)
    return max(1, min(requested, available // 3))


def run(argv):
    parser = argparse.ArgumentParser(prog="mutants.py run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--threads", type=int, default=0)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("ids", nargs="*")
    options = parser.parse_args(argv)

    all_rows = read_table()
    proofs = read_rows(PROOFS, ["proof", "reason"])
    waivers = read_rows(WAIVERS, ["reason"])
    if not all_rows:
        print("mutants: 0 passed, 1 failed (empty table)")
        return 1
    if len(waivers) > WAIVER_LIMIT:
        print(f"mutants: 0 passed, 1 failed (more than {WAIVER_LIMIT} waivers)")
        return 1
    ids = {r["id"] for r in all_rows}
    stray = sorted((set(proofs) | set(waivers)) - ids) + sorted(set(proofs) & set(waivers))
    if stray:
        print(f"mutants: 0 passed, 1 failed (proof or waiver of no row, or both for one row: {' '.join(stray)})")
        return 1
    places = locate_all(all_rows)
    rows = [r for r in all_rows if not options.ids or r["id"] in options.ids]
    if len(rows) != len(options.ids or rows):
        print("mutants: 0 passed, 1 failed (unknown row)")
        return 1

    units = sorted({r["unit"] for r in all_rows})
    control = sum(1 for r in all_rows if r["class"] == "control")
    print(f"table: {len(all_rows)} rows, {len(units)} units ({' '.join(units)}),"
          f" {control} control, {len(all_rows) - control} data,"
          f" {len(proofs)} with an equivalence proof, {len(waivers)} waived")

    # Rows that build the same testbench share its compiled C++ through ccache,
    # so the first row of each build runs ahead of the others and they start
    # when it ends. Top-level builds are the longest and start first.
    top = lambda r: not r["test"].startswith("unit:") and r["id"] not in proofs
    rows.sort(key=lambda r: (not top(r), int(r["id"])))
    first = {}
    waiting = {}
    for r in rows:
        key = build_key(r, proofs)
        if key in first:
            waiting[key].append(r)
        elif key:
            first[key] = r["id"]
            waiting[key] = []
    cores = os.cpu_count() or 1
    jobs = memory_jobs(options.jobs)
    threads = options.threads or max(1, cores // jobs)
    tops = len({build_key(r, proofs) for r in rows if top(r)})
    top_threads = options.threads or max(threads, cores // max(1, min(jobs, tops)))
    os.makedirs(WORK, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    start = time.monotonic()
    results = []
    with ThreadPoolExecutor(jobs) as pool:
        submit = lambda r: pool.submit(run_one, r, places[r["id"]], proofs.get(r["id"]),
                                       top_threads if top(r) else threads, options.timeout)
        pending = {submit(r) for r in rows if first.get(build_key(r, proofs), r["id"]) == r["id"]}
        while pending:
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                row, verdict, what, seconds = future.result()
                results.append((int(row["id"]), row, verdict, what, seconds))
                if first.get(build_key(row, proofs)) == row["id"]:
                    pending |= {submit(r) for r in waiting.pop(build_key(row, proofs), [])}
    results.sort(key=lambda item: item[0])

    # a compile that failed beside other builds may have run out of memory, so
    # it is built once more alone, and the second verdict stands
    for index, (key, row, verdict, what, seconds) in enumerate(results):
        if verdict == "no-build":
            print(f"mutant {key}: no build beside other jobs, built again alone")
            row, verdict, what, again = run_one(row, places[row["id"]], proofs.get(row["id"]),
                                                cores, options.timeout)
            results[index] = (key, row, verdict, what, seconds + again)

    counts = {"killed": 0, "proved equivalent": 0, "waived": 0, "failed": 0}
    for _, row, verdict, what, seconds in sorted(results, key=lambda item: item[0]):
        note = ""
        if verdict == "equivalent":
            verdict = "proved equivalent"
            note = f" ({proofs[row['id']]['reason']})"
        elif verdict == "survived" and row["id"] in waivers:
            verdict = "waived"
            note = f" ({waivers[row['id']]['reason']})"
        counts[verdict if verdict in counts else "failed"] += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['class']}"
              f" {verdict} by {what or '-'}, {seconds:.0f} s{note}")
        if verdict == "no-build":
            with open(os.path.join(WORK, row["id"], "mutant.log"), errors="replace") as handle:
                errors = [t for t in handle.read().splitlines() if BUILD_ERROR.search(t) or "rror" in t]
            print("\n".join(f"  {t}" for t in errors[:8]))
    print(f"mutants: wall-clock {time.monotonic() - start:.0f} s with {jobs} jobs,"
          f" {top_threads} compile threads for a top-level row and {threads} for others")
    print(f"mutants: {counts['killed']} killed, {counts['proved equivalent']} proved equivalent,"
          f" {counts['waived']} waived, {counts['failed']} neither")
    passed = len(results) - counts["failed"]
    print(f"mutants: {passed} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], int(sys.argv[5]) if len(sys.argv) > 5 else 1)
    elif len(sys.argv) == 2 and sys.argv[1] == "locate":
        places = locate_all(read_table())
        bad = [k for k, v in places.items() if not isinstance(v, tuple)]
        for key in bad:
            print(f"mutant {key} {places[key]}")
        sys.exit(1 if bad else 0)
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print(__doc__)
        sys.exit(2)
