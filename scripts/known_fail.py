#!/usr/bin/env python3
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN_ISSUES = os.path.join(ROOT, "doc", "known_issues.rst")

# A time-out, a bound checker and the command stream check fail the run in
# every test, so no bullet can waive them.
NEVER_WAIVED = re.compile(r"^chk_|^ref |watchdog after|bound checker failures|command stream errors")


# bullets of the failing tests: name and message stems
def listed():
    with open(KNOWN_ISSUES, encoding="utf-8") as document:
        text = document.read()
    bullets = {}
    for item in re.findall(r"^\* (``[a-z0-9_]+`` fails.*?)(?=^\S|^\Z)", text, re.M | re.S):
        item = " ".join(item.split())
        name = re.match(r"``([a-z0-9_]+)``", item).group(1)
        stems = re.match(r"``[a-z0-9_]+`` fails on ((?:``[^`]+``(?:,? and |, )?)+)", item)
        bullets[name] = re.findall(r"``([^`]+)``", stems.group(1)) if stems else []
    return bullets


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
        if NEVER_WAIVED.search(message) or not any(stem in message for stem in stems):
            reasons.append(line)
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
