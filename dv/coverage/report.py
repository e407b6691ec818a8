#!/usr/bin/env python3
"""Merges the coverage data of a make coverage run and checks it against the targets."""
import argparse
import collections
import os
import re
import subprocess
import sys

TARGET = 90.0


def parse_points(path):
    """Points of a Verilator coverage file, as dicts of their keys with a count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                keys[key] = value
            keys["count"] = int(match.group(2))
            points.append(keys)
    return points


def point_lines(point):
    """Source lines a line or branch point stands for (its S key, else its own line)."""
    spec = point.get("S", "") or point.get("l", "")
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part.isdigit():
            lines.add(int(part))
    return lines


def read_exclusions(path, rtl):
    """Rows of FILE LINES KIND TEXT | REASON, where the text must still be on the first line."""
    rows = []
    problems = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            head, bar, reason = line.partition("|")
            fields = head.split(None, 3)
            if not bar or len(fields) < 4 or not reason.strip():
                problems.append(f"{path}:{number}: expected FILE LINES KIND TEXT | REASON")
                continue
            name, span, kind, text = fields
            if span == "file":
                low, high = 1, 1 << 30
            else:
                low, _, high = span.partition("-")
                low, high = int(low), int(high or low)
            source = os.path.join(rtl, name)
            try:
                with open(source) as src:
                    source_lines = src.read().splitlines()
            except OSError:
                problems.append(f"{path}:{number}: no file {source}")
                continue
            if low > len(source_lines) or text.strip() not in source_lines[low - 1]:
                problems.append(f"{path}:{number}: '{text.strip()}' is no longer on {name} line {low}")
                continue
            rows.append((name, low, high, kind))
    return rows, problems


def excluded(rows, name, line, comment):
    for file_name, low, high, kind in rows:
        if file_name == name and low <= line <= high and kind in ("all", comment):
            return True
    return False


def listed_cover_points(known):
    """Cover points named in literal quotes under the known issues' missed cover points heading."""
    lines = known.splitlines()
    names = set()
    inside = False
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and re.fullmatch(r"([-=~^])\1{3,}", lines[number + 1].strip())
        if underline:
            inside = line.strip().lower() == "missed cover points"
            continue
        if inside:
            names.update(re.findall(r"``(c_\w+)``", line))
    return names


def is_branch(point):
    return point.get("t") == "branch" or (point.get("t") == "line" and point.get("o") == "case")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--known", required=True)
    args = parser.parse_args()
    failures = []

    # Every run of the list must have left its data
    with open(os.path.join(args.build, "runs.txt")) as handle:
        expected = [line.strip() for line in handle if line.strip()]
    missing = [path for path in expected if not os.path.exists(path)]
    for path in missing:
        failures.append(f"missed run: no coverage data {path}")
    present = [path for path in expected if os.path.exists(path)]
    if not present:
        print("coverage: no runs to merge")
        return 1

    merged = os.path.join(args.build, "merged.dat")
    merge = subprocess.run(["verilator_coverage", "--write", merged] + present, capture_output=True, text=True)
    if merge.returncode != 0 or not os.path.exists(merged):
        print("coverage: verilator_coverage failed to merge\n" + merge.stdout + merge.stderr)
        return 1
    points = parse_points(merged)
    if not points:
        print(f"coverage: no points parsed from {merged}")
        return 1
    with open(args.known) as handle:
        known = handle.read()
    exclusions, problems = read_exclusions(args.exclude, args.rtl)
    failures += problems

    # Line and branch points of rtl/, merged over instances
    rtl_files = sorted(f for f in os.listdir(args.rtl) if f.endswith(".v"))
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    user_hits = {}
    excluded_lines = collections.Counter()
    excluded_branches = collections.Counter()
    for point in points:
        kind = point.get("t")
        if kind == "user":
            if os.path.basename(point.get("f", "")) != "mtoe_cover.sv":
                continue
            name = point.get("h", "").split(".")[-1]
            user_hits[name] = user_hits.get(name, 0) + point["count"]
            continue
        source = point.get("f", "")
        name = os.path.basename(source)
        if os.path.basename(os.path.dirname(source)) != "rtl" or name not in rtl_files:
            continue
        if kind not in ("line", "branch"):
            continue
        comment = point.get("o", "")
        for line in point_lines(point):
            if excluded(exclusions, name, line, comment):
                excluded_lines[name] += 1
                continue
            line_hits[name][line] = line_hits[name].get(line, False) or point["count"] > 0
        if is_branch(point):
            key = (point.get("l"), point.get("n"), comment)
            if excluded(exclusions, name, int(point.get("l", "0")), comment):
                excluded_branches[name] += 1
                continue
            branch_hits[name][key] = branch_hits[name].get(key, False) or point["count"] > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':28} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    totals = [0, 0, 0, 0]
    for name in rtl_files:
        lines = line_hits.get(name, {})
        branches = branch_hits.get(name, {})
        if not lines and not branches:
            if any(rule[0] == name and rule[2] == 1 << 30 for rule in exclusions):
                print(f"{name:28} {'excluded':>15}")
            else:
                failures.append(f"no coverage points in {name}")
            continue
        counts = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{name:28} {counts[0]:>7}/{counts[1]:<7} {percent(counts[0], counts[1]):6.1f}% "
              f"{counts[2]:>7}/{counts[3]:<7} {percent(counts[2], counts[3]):7.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':28} {totals[0]:>7}/{totals[1]:<7} {line_total:6.1f}% "
          f"{totals[2]:>7}/{totals[3]:<7} {branch_total:7.1f}%")
    print(f"excluded: {sum(excluded_lines.values())} line entries and {sum(excluded_branches.values())} "
          f"branch points by {len(exclusions)} rules")

    # A figure under target passes only when the known issues carry it
    for label, figure in (("line", line_total), ("branch", branch_total)):
        text = f"{figure:.1f} %"
        if figure >= TARGET:
            print(f"{label} coverage {text}: target {TARGET:.0f} % met")
        elif re.search(rf"{label} coverage[^.]*{re.escape(text)}", known, re.I):
            print(f"{label} coverage {text}: target {TARGET:.0f} % MISSED, listed in the known issues")
        else:
            failures.append(f"{label} coverage {text} is below {TARGET:.0f} % and not in the known issues")

    # Cover points
    if not user_hits:
        failures.append("no cover points in the data")
    missed = sorted(name for name, count in user_hits.items() if count == 0)
    for name in sorted(user_hits):
        print(f"cover {name:36} {'hit' if user_hits[name] else 'MISSED'} {user_hits[name]}")
    print(f"cover points: {len(user_hits) - len(missed)} of {len(user_hits)} hit")
    listed = listed_cover_points(known)
    for name in missed:
        if name in listed:
            print(f"cover {name} missed, listed in the known issues")
        else:
            failures.append(f"cover point {name} missed and not in the known issues")
    for name in sorted(listed):
        if name not in user_hits:
            failures.append(f"cover point {name} is listed as missed in the known issues but does not exist")
        elif user_hits[name]:
            failures.append(f"cover point {name} is hit but still listed as missed in the known issues")

    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'FAIL' if failures else 'PASS'} over {len(present)} of {len(expected)} runs")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
