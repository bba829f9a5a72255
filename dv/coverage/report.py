#!/usr/bin/env python3
"""Line and branch coverage of the RTL from merged Verilator coverage data."""
import fnmatch
import os
import re
import sys

TARGET = 90.0


def points(path):
    """Coverage points of a Verilator data file, one per source place and kind."""
    found = {}
    with open(path) as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            place = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                     fields.get("o", ""))
            found[place] = found.get(place, 0) + int(count)
    return found


def cover_points(path):
    """Plan cover points: module, cover name, then the point's description."""
    wanted = []
    with open(path) as text:
        for line in text:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"coverage: cover point line not understood: {line}")
            wanted.append(parts)
    return wanted


def user_counts(path):
    """Hits of every user cover point, by module and cover name."""
    counts = {}
    with open(path) as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            if fields.get("t") != "user":
                continue
            module = fields.get("page", "").split("/", 1)[-1]
            name = (module, fields.get("o", ""))
            counts[name] = counts.get(name, 0) + int(count)
    return counts


def exclusions(path):
    """Rules: file pattern, a place, then the reason. The place is *, a line, a line range,
    or a quoted piece of source text with an optional +N for the lines after it, which
    keeps the rule on its statement when lines above it move."""
    rules = []
    with open(path) as text:
        for line in text:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r'(\S+)\s+(?:"([^"]+)"(?:\+(\d+))?|(\S+))\s+(\S.*)$', line)
            if not match:
                sys.exit(f"coverage: exclusion without a reason: {line}")
            pattern, anchor, after, lines, reason = match.groups()
            rules.append({"pattern": pattern, "anchor": anchor, "after": int(after or 0),
                          "lines": lines, "reason": reason, "points": 0})
    return rules


def excluded(rules, name, line_number, source):
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["pattern"]):
            continue
        if rule["anchor"] is not None:
            hit = any(rule["anchor"] in source[first - 1] and
                      first <= line_number <= first + rule["after"]
                      for first in range(max(1, line_number - rule["after"]),
                                         min(len(source), line_number) + 1))
        elif rule["lines"] == "*":
            hit = True
        else:
            low, _, high = rule["lines"].partition("-")
            hit = int(low) <= line_number <= int(high or low)
        if hit:
            rule["points"] += 1
            return True
    return False


def main():
    data, rules_path, rtl, plan_path = sys.argv[1:5]
    rtl = os.path.realpath(rtl)
    rules = exclusions(rules_path)
    per_file = {}
    missed = []
    skipped = 0
    sources = {}
    for (path, line, _, kind, what), count in sorted(points(data).items()):
        real = os.path.realpath(path)
        if not real.startswith(rtl + os.sep):
            continue
        name = os.path.relpath(real, os.path.dirname(rtl))
        if real not in sources:
            with open(real) as text:
                sources[real] = text.read().split("\n")
        if excluded(rules, name, line, sources[real]):
            skipped += 1
            continue
        if kind not in ("line", "branch"):
            continue
        entry = per_file.setdefault(name, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        if count > 0:
            entry[kind][0] += 1
        else:
            missed.append(f"{name}:{line} {kind} {what}")
    if not per_file:
        sys.exit("coverage: no RTL coverage points in the data")

    print("COVERAGE per file: file, lines hit/total, branches hit/total")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name, entry in sorted(per_file.items()):
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        print(f"COVERAGE_FILE {name} line={entry['line'][0]}/{entry['line'][1]}"
              f" branch={entry['branch'][0]}/{entry['branch'][1]}")
    print(f"COVERAGE_EXCLUDED points={skipped}")
    verdict = 0
    for rule in rules:
        place = f'"{rule["anchor"]}"+{rule["after"]}' if rule["anchor"] else rule["lines"]
        print(f"COVERAGE_EXCLUSION {rule['pattern']} {place} ({rule['points']} points): "
              f"{rule['reason']}")
        # a rule that matches nothing has lost its statement and must be looked at again
        if rule["points"] == 0:
            print(f"COVERAGE_EXCLUSION STALE {rule['pattern']} {place}")
            verdict = 1
    print(f"COVERAGE_MISSED points={len(missed)}")
    for place in missed:
        print(f"  {place}")
    counts = user_counts(data)
    plan = cover_points(plan_path)
    hit_points = 0
    for module, name, point in plan:
        key = (module, name)
        if key not in counts:
            print(f"COVER_POINT MISSING {module}.{name}: {point}")
            verdict = 1
        elif counts[key] == 0:
            print(f"COVER_POINT NOT HIT {module}.{name}: {point}")
            verdict = 1
        else:
            hit_points += 1
            print(f"COVER_POINT hit {counts[key]} {module}.{name}: {point}")
    print(f"COVERAGE_TOTAL cover points {hit_points} of {len(plan)} hit")
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        state = "met" if percent >= TARGET else "BELOW TARGET"
        print(f"COVERAGE_TOTAL {kind} {percent:.1f}% ({hit} of {total}) target {TARGET:.0f}% {state}")
        if total == 0 or percent < TARGET:
            verdict = 1
    return verdict


if __name__ == "__main__":
    sys.exit(main())
