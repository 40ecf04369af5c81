#!/usr/bin/env python3
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN_ISSUES = os.path.join(ROOT, "doc", "known_issues.rst")

# A time-out, a bound checker and the command stream check fail the run in
# every test, so no bullet can waive them.
NEVER_WAIVED = re.compile(r"^chk_|^ref |watchdog after|bound checker failures|command stream errors")

# a stem in literal text, optionally bounded, and the separators between stems
STEM = r"``([^`]+)``(?: up to (\d+(?:\.\d+)?) steps?)?"
SEPARATOR = r"(?:,? and |, )"
STEMS = re.compile(rf"``[a-z0-9_]+`` fails on ({STEM}(?:{SEPARATOR}{STEM})*)")


# bullets of the failing tests: name and message stems, each with its bound
# in steps or None
def listed():
    with open(KNOWN_ISSUES, encoding="utf-8") as document:
        text = document.read()
    bullets = {}
    for item in re.findall(r"^\* (``[a-z0-9_]+`` fails.*?)(?=^\S|^\Z)", text, re.M | re.S):
        item = " ".join(item.split())
        name = re.match(r"``([a-z0-9_]+)``", item).group(1)
        stems = STEMS.match(item)
        found = re.findall(STEM, stems.group(1)) if stems else []
        bullets[name] = [(stem, float(bound) if bound else None) for stem, bound in found]
    return bullets


# A bounded stem must be followed by the figure in steps, as the tracking
# report prints it ("read error -3.05 at clock ..."). A line without that
# figure is not waived.
def over_bound(message, stem, bound):
    figures = re.findall(re.escape(stem) + r" (-?\d+\.\d+)\b", message)
    if not figures or len(figures) != message.count(stem):
        return f"no figure after ``{stem}``"
    worst = max(abs(float(figure)) for figure in figures)
    if worst > bound:
        return f"{worst:.2f} steps, above the bound of {bound:.2f}"
    return None


# reasons why a log is not the failure its bullet names, none if it is
def unwaived(name, log, stems):
    if not stems:
        return [f"the bullet of {name} names no message"]
    if not os.path.exists(log):
        return [f"no log {log}"]
    with open(log, encoding="utf-8", errors="replace") as text:
        lines = text.read().splitlines()
    end = [line for line in lines if re.fullmatch(rf"TEST {name} FAILED \((\d+) errors\)", line)]
    if not end:
        return [f"{name} did not reach its end line"]
    reasons = []
    printed = 0
    for line in lines:
        if "%Error" in line:
            reasons.append(line)
            continue
        found = re.search(r"\bERROR: (.*)", line)
        if not found:
            continue
        message = found.group(1)
        clock = re.fullmatch(r"(.*) \(clock \d+\)", message)
        if clock and line.startswith("ERROR: "):
            printed += 1
            message = clock.group(1)
        if NEVER_WAIVED.search(message) or not any(stem in message for stem, _ in stems):
            reasons.append(line)
            continue
        for stem, bound in stems:
            if bound is None or stem not in message:
                continue
            why = over_bound(message, stem, bound)
            if why:
                reasons.append(f"{line}  [{why}]")
                break
    errors = int(re.search(r"\((\d+) errors\)", end[-1]).group(1))
    if printed != errors:
        reasons.append(f"{errors} errors counted, {printed} printed")
    return reasons


def main():
    bullets = listed()
    if len(sys.argv) == 1:
        print(" ".join(bullets))
        return 0
    name, log = sys.argv[1:3]
    reasons = unwaived(name, log, bullets.get(name, []))
    for reason in reasons:
        print("  " + reason)
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main())
