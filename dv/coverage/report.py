#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys
from pathlib import Path

LIMIT = 90.0
COVER_FILE = "dv/coverage/rpa_cover.sv"
ARM_KINDS = {"if", "elsif", "else", "case"}
POINT = re.compile(r"^C '(.*)' (\d+)$")


ROOT = Path(__file__).resolve().parents[2]


# The shipped RTL is what the synthesis file list names, so checkers, their
# models and the macro models stay out of the figures.
def list_files(list_file):
    files = []
    for entry in list_file.read_text().split():
        if entry == "-F":
            continue
        path = list_file.parent / entry
        files += list_files(path) if entry.endswith(".f") else [path.resolve().relative_to(ROOT).as_posix()]
    return files


SHIPPED = set(list_files(ROOT / "rtl" / "rpa.f"))


def shipped(path):
    return path in SHIPPED


def line_set(text):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, root):
    points = []
    with open(path, encoding="utf-8") as data:
        for row in data:
            match = POINT.match(row.rstrip("\n"))
            if not match:
                continue
            keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:])
            name = keys.get("f", "")
            if os.path.isabs(name):
                name = os.path.relpath(name, root)
            keys["f"] = os.path.normpath(name)
            points.append((keys, int(match.group(2))))
    return points


def read_exclusions(path):
    exclusions = collections.defaultdict(list)
    errors = []
    with open(path, encoding="utf-8") as text:
        for number, row in enumerate(text, 1):
            row = row.split("#", 1)[0].strip()
            if not row:
                continue
            fields = row.split(None, 2)
            if len(fields) < 3 or len(fields[2].split()) < 4 or not re.fullmatch(r"\d+(-\d+)?", fields[1]):
                errors.append(f"{path}:{number}: needs a file, a line or range and a reason")
                continue
            first, _, last = fields[1].partition("-")
            exclusions[fields[0]].append([int(first), int(last or first), fields[2], number, 0])
    return exclusions, errors


def excluded(exclusions, name, line):
    for entry in exclusions.get(name, []):
        if entry[0] <= line <= entry[1]:
            return entry
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="coverage report of the shipped RTL")
    parser.add_argument("data", help="merged coverage.dat")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--output", help="copy of the report")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    points = read_points(args.data, root)
    exclusions, problems = read_exclusions(args.exclusions)

    # Same source point in several instances or builds counts once, hit if
    # any of them hit it.
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    covers = collections.defaultdict(int)
    cross_bins = collections.defaultdict(set)
    for keys, count in points:
        name = keys["f"]
        kind = keys.get("t")
        if name == COVER_FILE and kind == "user":
            covers[keys["o"]] += count
        elif name == COVER_FILE and kind == "covergroup":
            covers[keys["h"]] += count
            if "Cb" in keys:
                group = keys["h"].split(".")[0]
                cross_bins[group].update(keys["Cb"].split(","))
        elif shipped(name) and kind in ("line", "branch"):
            arm = kind == "branch" or keys.get("o") in ARM_KINDS
            if arm:
                branches[name][(int(keys["l"]), keys["n"], keys["o"])] += count
            if keys.get("o") not in ("cond_then", "cond_else"):
                for line in line_set(keys.get("S")):
                    lines[name][line] += count

    # Bins of a coverpoint that feeds a cross are implied by the cross.
    for name in list(covers):
        group, _, rest = name.partition(".")
        parts = rest.split(".")
        if len(parts) == 2 and parts[0].startswith("cp_") and parts[1] in cross_bins.get(group, ()):
            del covers[name]

    # An exclusion removes the unhit points in its range and leaves hit ones
    # counted, so one if line can lose its dead arm and keep the live one.
    for name in exclusions:
        if not os.path.exists(os.path.join(root, name)):
            problems.append(f"exclusion names a missing file {name}")
    rows = []
    uncovered = []
    total = [0, 0, 0, 0]
    raw = [sum(count > 0 for points in lines.values() for count in points.values()),
           sum(len(points) for points in lines.values()),
           sum(count > 0 for points in branches.values() for count in points.values()),
           sum(len(points) for points in branches.values())]
    for name in sorted(set(lines) | set(branches)):
        line_hit = line_total = branch_hit = branch_total = 0
        for line, count in lines[name].items():
            entry = excluded(exclusions, name, line)
            if entry and not count:
                entry[4] += 1
                continue
            line_total += 1
            line_hit += count > 0
            if not count:
                uncovered.append((name, line))
        for (line, _, _), count in branches[name].items():
            entry = excluded(exclusions, name, line)
            if entry and not count:
                entry[4] += 1
                continue
            branch_total += 1
            branch_hit += count > 0
        rows.append((name, line_hit, line_total, branch_hit, branch_total))
        total = [a + b for a, b in zip(total, rows[-1][1:])]
    for name, entries in exclusions.items():
        for entry in entries:
            if entry[4] == 0:
                problems.append(f"{args.exclusions}:{entry[3]} matches no unhit point of {name}")

    report = []
    report.append("Line and branch coverage of the shipped RTL (branch = if, else and case arms and ?: arms)")
    report.append(f"{'file':<46} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6}")
    rows.sort(key=lambda row: (min(percent(row[1], row[2]), percent(row[3], row[4])), row[0]))
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(f"{name:<46} {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):6.1f} "
                      f"{branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    report.append(f"{'total':<46} {total[0]:>5}/{total[1]:<5} {line_pct:6.1f} "
                  f"{total[2]:>5}/{total[3]:<5} {branch_pct:6.1f}")
    report.append(f"{'before exclusions':<46} {raw[0]:>5}/{raw[1]:<5} {percent(raw[0], raw[1]):6.1f} "
                  f"{raw[2]:>5}/{raw[3]:<5} {percent(raw[2], raw[3]):6.1f}")
    applied = [entry for entries in exclusions.values() for entry in entries]
    report.append(f"{len(applied)} exclusions removed {sum(entry[4] for entry in applied)} unhit points")

    # Largest runs of uncovered lines
    regions = []
    for name, line in sorted(uncovered):
        if regions and regions[-1][0] == name and line - regions[-1][2] <= 2:
            regions[-1][2] = line
            regions[-1][3] += 1
        else:
            regions.append([name, line, line, 1])
    regions.sort(key=lambda region: -region[3])
    report.append("")
    report.append("Largest uncovered regions")
    for name, first, last, count in regions[:15]:
        report.append(f"  {name}:{first}-{last} ({count} lines)")

    report.append("")
    report.append("Cover points")
    unhit = [name for name, count in covers.items() if count == 0]
    for name in sorted(covers):
        report.append(f"  {name:<60} {covers[name]:>8}")
    if not covers:
        problems.append("no cover point found in the coverage data")

    failed = bool(problems) or bool(unhit) or line_pct < LIMIT or branch_pct < LIMIT
    report.append("")
    for problem in problems:
        report.append(f"ERROR {problem}")
    for name in sorted(unhit):
        report.append(f"UNHIT {name}")
    report.append(f"line {line_pct:.1f}% branch {branch_pct:.1f}% (limit {LIMIT:.0f}%), "
                  f"{len(covers) - len(unhit)} of {len(covers)} cover points hit: "
                  f"{'FAILED' if failed else 'PASSED'}")

    text = "\n".join(report) + "\n"
    sys.stdout.write(text)
    if args.output:
        with open(args.output, "w", encoding="utf-8") as output:
            output.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
