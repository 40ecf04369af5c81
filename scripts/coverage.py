#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

from known_fail import listed, unwaived

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
TEST_PLAN = os.path.join(ROOT, "doc", "test_plan.rst")
TARGET = 90.0
KINDS = ("line", "branch")

errors = []


def fail(message):
    errors.append(message)
    print("ERROR: " + message)


def relative(path):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path, ROOT)
    return path


# one point per source position, summed over every run and instance
def read_data(path, points, users):
    with open(path, encoding="utf-8") as data:
        lines = data.read().splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        fail(f"{path}: not a Verilator coverage file")
        return
    for number, text in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if not {"f", "l", "t"} <= fields.keys():
            fail(f"{path}:{number}: point without file, line or type")
            continue
        count = int(match.group(2))
        source = relative(fields["f"])
        kind = fields["t"]
        if kind == "user":
            users[fields.get("o", "")] += count
        elif kind in KINDS and source.startswith("rtl" + os.sep):
            key = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] += count


# an exclusion names its lines by number, by range or by a pattern on the line,
# and its kind of point, optionally with the arm (branch:if)
def read_exclusions():
    rules = []
    with open(EXCLUSIONS, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            cells = text.split("\t")
            if len(cells) != 4 or not all(cell.strip() for cell in cells):
                fail(f"exclusions line {number}: needs file, lines, kind and reason")
                continue
            source, lines, kind, reason = cells
            if kind.split(":")[0] not in KINDS or not os.path.exists(os.path.join(ROOT, source)):
                fail(f"exclusions line {number}: unknown file or kind")
                continue
            rules.append((number, source, lines, kind, reason))
    return rules


def excluded_by(rules, key, text):
    source, line, _, kind, comment = key
    for number, rule_source, lines, rule_kind, _ in rules:
        if rule_source != source or rule_kind not in (kind, f"{kind}:{comment}"):
            continue
        span = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
        if span and int(span.group(1)) <= line <= int(span.group(2) or span.group(1)):
            return number
        if not span and re.search(lines, text[source][line - 1]):
            return number
    return None


# cover point table of the test plan: name, cover property, tests
def read_cover_points():
    with open(TEST_PLAN, encoding="utf-8") as plan:
        text = plan.read()
    section = re.search(r"\nCover points\n-+\n(.*?)\n\S[^\n]*\n[-=~]+\n", text, re.S)
    if not section:
        fail("test plan has no cover point section")
        return []
    rows = re.split(r"\n   \* - ", section.group(1))[1:]
    table = []
    for row in rows:
        row = row.split("\n\n")[0]
        cells = [" ".join(cell.split()) for cell in re.split(r"\n     - ", row)]
        if len(cells) != 4:
            fail(f"cover point row not understood: {cells[0]}")
            continue
        table.append(cells)
    if not table or table[0][0] != "Cover point":
        fail("cover point table has no header row")
        return []
    return table[1:]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--known", default="")
    options = parser.parse_args()
    build = os.path.abspath(options.build)
    tests = options.tests.split()
    units = options.units.split()
    bullets = listed()
    known = {name for name in options.known.split()
             if not unwaived(name, os.path.join(build, "test", name + ".log"), bullets.get(name, []))}
    report = os.path.join(build, "coverage")
    os.makedirs(report, exist_ok=True)

    # data of the last test run, newer than the design
    stamp = os.path.join(build, "test", "coverage.stamp")
    if not os.path.exists(stamp):
        fail("no coverage data: run make test first")
        return
    started = os.path.getmtime(stamp)
    sources = [os.path.join(ROOT, line.split("#")[0].strip())
               for line in open(os.path.join(ROOT, "rtl", "gly.f"), encoding="utf-8")
               if line.split("#")[0].strip()]
    newer = [relative(path) for path in sources if os.path.getmtime(path) > started]
    if newer:
        fail("coverage data is older than " + ", ".join(newer))
    files = {}
    for test in tests:
        files[test] = [os.path.join(build, "test", test + ".dat")]
    for unit in units:
        found = glob.glob(os.path.join(build, "unit", unit, "**", "*.dat"), recursive=True)
        found = sorted(path for path in found if not path.endswith("__verFiles.dat"))
        files["unit " + unit] = found or [os.path.join(build, "unit", unit, "*.dat")]
    points = defaultdict(int)
    per_test = {}
    for name, paths in files.items():
        per_test[name] = defaultdict(int)
        for path in paths:
            if not os.path.exists(path):
                fail(f"missing coverage data of {name}: {relative(path)}")
            elif os.path.getmtime(path) < started:
                fail(f"stale coverage data of {name}: {relative(path)}")
            else:
                read_data(path, points, per_test[name])
    if not points:
        fail("no design coverage points read")
        return

    # exclusions
    rules = read_exclusions()
    used = defaultdict(int)
    kept = {}
    text = {}
    for source in {key[0] for key in points}:
        with open(os.path.join(ROOT, source), encoding="utf-8") as design:
            text[source] = design.read().splitlines()
    for key, count in points.items():
        number = excluded_by(rules, key, text)
        if number is None:
            kept[key] = count
            continue
        used[number] += 1
        if count:
            fail(f"excluded point {key[0]}:{key[1]} {key[3]} was hit {count} times "
                 f"(exclusion line {number})")
    with open(os.path.join(report, "exclusions.txt"), "w", encoding="utf-8") as out:
        for number, source, lines, kind, reason in rules:
            out.write(f"{source} {lines} ({kind}, {used[number]} points): {reason}\n")
            if not used[number]:
                fail(f"exclusion line {number} ({source} {lines}) matches no point")

    # figures per file and per unit
    totals = defaultdict(lambda: [0, 0])
    missed = []
    for key, count in sorted(kept.items()):
        source, line, column, kind, comment = key
        unit = os.path.basename(source)[4:-3].split("_")[0]
        for group in (("file", source), ("unit", unit), ("all", "")):
            totals[group + (kind,)][1] += 1
            totals[group + (kind,)][0] += 1 if count else 0
        if not count:
            missed.append(f"{source}:{line}.{column} {kind} {comment}")
    with open(os.path.join(report, "missed.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(missed) + "\n")

    lines = ["unit        lines              branches"]
    names = sorted({group[1] for group in totals if group[0] == "unit"})
    for name in names + ["total"]:
        group = ("all", "") if name == "total" else ("unit", name)
        cells = []
        for kind in KINDS:
            hit, total = totals[group + (kind,)]
            cells.append(f"{percent(hit, total):5.1f}% {hit:5d}/{total:<5d}")
        lines.append(f"{name:<11} {cells[0]}  {cells[1]}")
    lines.append("")
    lines.append("file                          lines    branches")
    for source in sorted({group[1] for group in totals if group[0] == "file"}):
        cells = [f"{percent(*totals[('file', source, kind)]):5.1f}%" for kind in KINDS]
        lines.append(f"{source:<29} {cells[0]}   {cells[1]}")
    with open(os.path.join(report, "summary.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines[:len(names) + 2]))

    # same figures from verilator_coverage on the kept points
    merged = os.path.join(report, "rtl.dat")
    with open(merged, "w", encoding="utf-8") as out:
        out.write("# SystemC::Coverage-3\n")
        for (source, line, column, kind, comment), count in sorted(kept.items()):
            fields = [("f", source), ("l", str(line)), ("n", column), ("t", kind),
                      ("page", "v_" + kind), ("o", comment)]
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
            out.write(f"C '{key}' {count}\n")
    tool = subprocess.run(["verilator_coverage", "--report", "summary", merged],
                          capture_output=True, text=True, cwd=ROOT)
    for kind in KINDS:
        hit, total = totals[("all", "", kind)]
        match = re.search(rf"^\s*{kind}\s*: [\d.]+% \(\s*(\d+)/\s*(\d+)\)", tool.stdout, re.M)
        if tool.returncode or not match:
            fail(f"verilator_coverage gave no {kind} summary")
        elif (int(match.group(1)), int(match.group(2))) != (hit, total):
            fail(f"verilator_coverage counts {kind} {match.group(1)}/{match.group(2)}, "
                 f"this report {hit}/{total}")
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(report, "annotated"), merged],
                   capture_output=True, cwd=ROOT)

    # cover points of the test plan, reached in each test that must reach them
    print("")
    cover_lines = []
    # A listed test that failed on the messages of its bullet alone is not asked
    # for an every-test cover point and is named in the report. A listed test
    # that passed, or failed on anything else, is asked like any other.
    for point, label, _, needed in read_cover_points():
        label = label.strip("`")
        names = [name for name in tests if name not in known] if needed == "every test" \
            else re.findall(r"``([a-z0-9_]+)``", needed)
        unknown = [name for name in names if name not in per_test]
        if not names or unknown:
            fail(f"cover point {point}: tests {needed} not in the run")
            continue
        short = [name for name in names if not per_test[name].get(label)]
        if label not in set().union(*(per_test[name].keys() for name in names)):
            fail(f"cover point {point}: property {label} not found in the data")
        state = "hit" if not short else "MISSED in " + " ".join(short)
        reached = len(names) - len(short)
        left = sorted(name for name in tests if name in known) if needed == "every test" else []
        left_text = f", listed failures left out: {' '.join(left)}" if left else ""
        cover_lines.append(f"{point} ({label}, {reached} of {len(names)} tests{left_text}): {state}")
        if short:
            fail(f"cover point {point} missed in {' '.join(short)}")
    with open(os.path.join(report, "cover_points.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(cover_lines) + "\n")
    print("\n".join(cover_lines))

    for kind in KINDS:
        hit, total = totals[("all", "", kind)]
        if percent(hit, total) < TARGET:
            fail(f"{kind} coverage {percent(hit, total):.1f}% is below {TARGET:.0f}%")


if __name__ == "__main__":
    main()
    print(f"coverage: {0 if errors else 1} passed, {1 if errors else 0} failed")
    sys.exit(1 if errors else 0)
