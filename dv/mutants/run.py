#!/usr/bin/env python3
import argparse
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
OPEN = ROOT / "dv" / "mutants" / "open.tsv"
TREE = ["rtl", "dv", "sw", "syn", "Makefile"]
MAX_WAIVERS = 2


def read_tsv(path, text=None):
    text = path.read_text() if text is None else text
    lines = [line for line in text.splitlines() if line and not line.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:]]


def read_waivers():
    waivers = {}
    for row in read_tsv(WAIVERS):
        if not row.get("reason", "").strip():
            sys.exit(f"waiver {row['id']} has no reason")
        waivers[row["id"]] = row["reason"]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


# Every row to be run must already be committed, without its status.
def check_committed(rows):
    name = TABLE.relative_to(ROOT).as_posix()
    shown = subprocess.run(["git", "-C", str(ROOT), "show", f"HEAD:{name}"],
                           capture_output=True, text=True)
    if shown.returncode != 0:
        sys.exit("the mutant table must be committed before any run")
    committed = {row["id"]: dict(row, status="") for row in read_tsv(TABLE, shown.stdout)}
    for row in rows:
        if committed.get(row["id"]) != dict(row, status=""):
            sys.exit(f"{row['id']} differs from the committed table, commit it before the run")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in TREE:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, dest / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, dest / name)


def apply(dest, row):
    path = dest / row["file"]
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    source = lines[number - 1]
    lines[number - 1] = source[:len(source) - len(source.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return True


# A test binary in the build folder means Verilator and the C++ compile
# succeeded, so a failing make after that is a failing test.
def built(build):
    for path in build.rglob("*"):
        if path.is_file() and os.access(path, os.X_OK):
            with open(path, "rb") as handle:
                if handle.read(4) == b"\x7fELF":
                    return True
    return False


# A counterexample of a prove or bmc task kills. A failed induction step
# gives no trace and a failed cover task breaks no property, so neither
# kills, and a task that left no status has not decided.
def formal_outcome(build):
    tasks = []
    for config in (build / "formal").glob("*/config.sby"):
        status = config.parent / "status"
        word = status.read_text().split()[0] if status.exists() else "UNKNOWN"
        cover = any(line.split() == ["mode", "cover"] for line in config.read_text().splitlines())
        tasks.append((word, cover))
    if not tasks or any(word == "ERROR" for word, _ in tasks):
        return "no build"
    if any(word == "FAIL" and not cover for word, cover in tasks):
        return "killed"
    if all(word == "PASS" for word, _ in tasks):
        return "survived"
    return "undecided"


def run_mutant(row, build_root, timeout):
    dest = build_root / "mutants" / row["id"]
    copy_tree(dest)
    if not apply(dest, row):
        return "line gone"

    build = dest / "build"
    log = dest / "make.log"
    command = ["make", "-C", str(dest), row["test"], f"BUILD={build}", "JOBS=2"]
    with open(log, "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"

    if row["test"].startswith("formal-"):
        return formal_outcome(build)
    if not built(build):
        return "no build"
    return "killed" if status != 0 else "survived"


def record(results):
    lines = TABLE.read_text().splitlines()
    columns = next(line for line in lines if not line.startswith("#")).split("\t")
    for n, line in enumerate(lines):
        fields = line.split("\t")
        if line.startswith("#") or fields[0] not in results:
            continue
        fields[columns.index("status")] = results[fields[0]]
        lines[n] = "\t".join(fields)
    TABLE.write_text("\n".join(lines) + "\n")


def read_open():
    # Survivors that still need a test or a proof. They are known issues, not
    # waivers, and stay listed in the known-issues document until closed.
    survivors = {}
    for row in read_tsv(OPEN):
        if not row["reason"].strip():
            sys.exit(f"open survivor {row['id']} has no reason")
        survivors[row["id"]] = row["reason"]
    return survivors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows when empty")
    parser.add_argument("--unit", action="append", default=[], help="rows of this unit only")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per mutant")
    parser.add_argument("--record", action="store_true", help="write results to the status column")
    args = parser.parse_args()

    rows = read_tsv(TABLE)
    waivers = read_waivers()
    open_survivors = read_open()
    known = {row["id"] for row in rows}
    for name in list(waivers) + list(open_survivors) + args.ids:
        if name not in known:
            sys.exit(f"unknown mutant {name}")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]

    check_committed(rows)
    build_root = args.build.resolve()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, build_root, args.timeout), rows))
    results = {row["id"]: outcome for row, outcome in zip(rows, outcomes)}

    # SUMMARY
    # A time-out or an undecided proof is no kill, so it fails the run like a
    # survivor.
    summary = build_root / "mutants" / "summary.tsv"
    summary.parent.mkdir(parents=True, exist_ok=True)
    with open(summary, "w") as table:
        table.write("id\tresult\n")
        for name, result in results.items():
            table.write(f"{name}\t{result}\n")
    if args.record:
        record(results)

    failed = []
    for row in rows:
        result = results[row["id"]]
        waived = row["id"] in waivers
        listed = row["id"] in open_survivors
        note = " (waived)" if waived else " (known issue)" if listed else ""
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result}{note}")
        if result in ("survived", "timeout", "undecided") and listed:
            print(f"KNOWN ISSUE {row['id']} survives: {open_survivors[row['id']]}")
        elif result in ("survived", "timeout", "undecided") and not waived:
            failed.append(row["id"])
        if result in ("no build", "line gone"):
            print(f"{row['id']}: {result}, the row must leave the table")
            failed.append(row["id"])
    counts = {result: outcomes.count(result) for result in sorted(set(outcomes))}
    print("mutants: " + ", ".join(f"{count} {result}" for result, count in counts.items()))
    if failed:
        print("not killed: " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
