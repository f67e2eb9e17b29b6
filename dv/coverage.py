#!/usr/bin/env python3
# =============================================================================
# coverage.py : merged line, branch and cover point report
# =============================================================================
"""Usage: dv/coverage.py TARGET EXCLUSIONS COVER_POINTS REPORT DAT... -- TEST_LOG...

Exits non-zero when the line or branch figure of rtl/ is below TARGET percent,
when a required cover point was not reached, or when an input cannot be read.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KINDS = ("line", "branch")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Coverage points
# -----------------------------------------------------------------------------
def read_points(files):
    """Points of rtl/ outside the checkers, merged over instances and runs."""
    points = defaultdict(int)
    for name in files:
        path = Path(name)
        if not path.is_file():
            fail(f"{name} is missing")
        for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text)
            if not match:
                fail(f"{name}:{number}: unparsed line")
            fields = dict(
                item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if "f" not in fields or "l" not in fields:
                fail(f"{name}:{number}: point without file or line")
            kind = fields.get("t") or fields.get("page", "").split("/")[0].removeprefix("v_")
            source = Path(fields["f"])
            if not source.is_absolute():
                source = (path.parent / source).resolve()
            try:
                relative = source.resolve().relative_to(ROOT).as_posix()
            except ValueError:
                continue
            if not relative.startswith("rtl/") or relative.startswith("rtl/check/"):
                continue
            if kind not in KINDS:
                continue
            key = (relative, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                   fields.get("S", ""))
            points[key] += int(match.group(2))
    return points


# -----------------------------------------------------------------------------
# Exclusions: file, exact line text, reason
# -----------------------------------------------------------------------------
def read_exclusions(name):
    rules = []
    for number, text in enumerate(Path(name).read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            fail(f"{name}:{number}: needs a file, a line text and a reason, tab-separated")
        rules.append({"file": fields[0], "text": fields[1].strip(), "reason": fields[2],
                      "where": f"{name}:{number}", "used": 0})
    return rules


def source_line(cache, relative, line):
    if relative not in cache:
        cache[relative] = (ROOT / relative).read_text(errors="replace").splitlines()
    lines = cache[relative]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


# -----------------------------------------------------------------------------
# Cover points of the test plan: name, then a reason where it is not required
# -----------------------------------------------------------------------------
def read_cover_plan(name):
    plan = {}
    for number, text in enumerate(Path(name).read_text().splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if len(fields) > 2:
            fail(f"{name}:{number}: more than a name and a reason")
        plan[fields[0].strip()] = fields[1].strip() if len(fields) == 2 else ""
    return plan


def read_cover_hits(logs):
    hits = defaultdict(int)
    for name in logs:
        path = Path(name)
        if not path.is_file():
            fail(f"{name} is missing, so the cover points cannot be merged (make test writes it)")
        for text in path.read_text(errors="replace").splitlines():
            match = re.match(r"^COVER (.*\S)\s+(\d+)$", text)
            if match:
                hits[match.group(1)] += int(match.group(2))
    return hits


def main():
    arguments = sys.argv[1:]
    if "--" not in arguments or len(arguments) < 6:
        fail(__doc__.strip())
    split = arguments.index("--")
    target = float(arguments[0])
    exclusions = read_exclusions(arguments[1])
    plan = read_cover_plan(arguments[2])
    report = Path(arguments[3])
    dat_files = arguments[4:split]
    logs = arguments[split + 1:]

    points = read_points(dat_files)
    if not points:
        fail("no coverage points of rtl/ were read")

    cache = {}
    totals = defaultdict(lambda: {kind: [0, 0, 0] for kind in KINDS})
    missed = []
    for (relative, kind, line, _, comment, _), count in sorted(points.items()):
        text = source_line(cache, relative, line)
        rule = next((r for r in exclusions
                     if r["file"] == relative and r["text"] in (text, "*")), None)
        entry = totals[relative][kind]
        if rule:
            rule["used"] += 1
            entry[2] += 1
            continue
        entry[1] += 1
        if count > 0:
            entry[0] += 1
        else:
            missed.append(f"{relative}:{line} {kind} {comment}: {text}")

    # Per file
    lines = [f"{'file':44} {'line':>16} {'branch':>16} {'excluded':>8}"]
    whole = {kind: [0, 0] for kind in KINDS}
    for relative in sorted(totals):
        cells = []
        for kind in KINDS:
            hit, total, _ = totals[relative][kind]
            whole[kind][0] += hit
            whole[kind][1] += total
            cells.append(f"{hit:5}/{total:<5} {100.0 * hit / total if total else 100.0:5.1f}%")
        excluded = sum(totals[relative][kind][2] for kind in KINDS)
        lines.append(f"{relative:44} {cells[0]:>16} {cells[1]:>16} {excluded:8}")

    figures = {kind: 100.0 * hit / total if total else 0.0 for kind, (hit, total) in whole.items()}
    lines.append("")
    for kind in KINDS:
        hit, total = whole[kind]
        lines.append(f"{kind} coverage of rtl/: {hit} of {total} points, "
                     f"{figures[kind]:.1f}% (target {target:.0f}%)")

    # Cover points
    hits = read_cover_hits(logs)
    lines.append("")
    lines.append("cover points of the test plan, merged over the suite:")
    unreached = []
    for name, reason in plan.items():
        count = hits.get(name, 0)
        if count:
            lines.append(f"  {count:8}  {name}")
        elif reason:
            lines.append(f"  {'waived':>8}  {name} ({reason})")
        else:
            lines.append(f"  {0:8}  {name}")
            unreached.append(name)
    for name in sorted(set(hits) - set(plan)):
        lines.append(f"  {hits[name]:8}  {name} (not in the plan)")

    unused = [rule["where"] for rule in exclusions if rule["used"] == 0]

    report.parent.mkdir(parents=True, exist_ok=True)
    report.write_text("\n".join(lines + [""] + ["missed:"] + missed) + "\n")
    print("\n".join(lines))
    print(f"\n{len(missed)} points missed, listed in {report}")

    problems = []
    for kind in KINDS:
        if figures[kind] < target:
            problems.append(f"{kind} coverage {figures[kind]:.1f}% is below {target:.0f}%")
    if unreached:
        problems.append(f"{len(unreached)} cover points not reached")
    if unused:
        problems.append(f"exclusions that match no point: {' '.join(unused)}")
    for problem in problems:
        print(f"coverage: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
