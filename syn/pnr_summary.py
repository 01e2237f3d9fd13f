#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
SETUP_CORNER = "WC"
HOLD_CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


# PARTNER CLOCK LATENCY OF THE SDC
def read_partner_latency(path):
    values = dict(
        re.findall(r"^set (partner_latency_min|partner_latency_max) ([0-9.]+)$", read_text(path), re.MULTILINE)
    )
    if set(values) != {"partner_latency_min", "partner_latency_max"}:
        raise ReportError(f"no partner latency range in {path}")
    return float(values["partner_latency_min"]), float(values["partner_latency_max"])


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


# DETAILED ROUTER VIOLATIONS
def count_violations(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox = |layer:|comment:)", text):
            raise ReportError(f"cannot parse {path}:{number}: {text}")
    return count


# AREA LINE OF THE FINAL REPORT
def read_utilization(path):
    found = re.findall(
        r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$",
        read_text(path),
        re.MULTILINE,
    )
    if not found:
        raise ReportError(f"no design area line in {path}")
    return float(found[-1][1])


# ANALYSES OF THE FINAL REPORT
# The flow's final report prints a line when it skips extraction or an IR-drop
# analysis and goes on, so the log is read for the result block of every net.
SUPPLY_NETS = ("VDD", "VSS")


def check_final_analyses(path):
    text = read_text(path)
    skipped = re.findall(r"^.*(?:is skipped|Falling back|not enabled).*$", text, re.MULTILINE)
    if skipped:
        raise ReportError(f"{path}: {skipped[0].strip()}")
    power_messages = re.findall(r"^\[(?:WARNING|ERROR) PSM-\d+\].*$", text, re.MULTILINE)
    if power_messages:
        raise ReportError(f"{path}: {power_messages[0].strip()}")
    drops = {}
    for net, block in re.findall(r"^Net\s+:\s+(\S+)\s*\n((?:(?!Net\s+:).*\n){1,8})", text, re.MULTILINE):
        match = re.search(r"^Worstcase IR drop:\s+([0-9.eE+-]+) V$", block, re.MULTILINE)
        if match:
            drops[net] = float(match.group(1))
    missing = [net for net in SUPPLY_NETS if net not in drops]
    if missing:
        raise ReportError(f"{path}: no IR-drop result for {', '.join(missing)}")
    return drops


# SLACK PER CORNER
def read_corners(path):
    lines = read_text(path).splitlines()
    if not lines or lines[0].split() != [
        "corner",
        "setup_ps",
        "hold_ps",
        "setup_tns_ps",
        "hold_tns_ps",
    ]:
        raise ReportError(f"no corner table header in {path}")
    corners = {}
    insertion = {}
    counts = {}
    for number, line in enumerate(lines[1:], 2):
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("unrouted_nets", "hold_buffers") and fields[1].isdigit():
            counts[fields[0]] = int(fields[1])
            continue
        if len(fields) == 8 and fields[0] == "insertion_ps":
            try:
                insertion[fields[1]] = [float(value) for value in fields[2:6]]
            except ValueError:
                raise ReportError(f"cannot parse {path}:{number}: {line}")
            continue
        if len(fields) != 5:
            raise ReportError(f"cannot parse {path}:{number}: {line}")
        try:
            corners[fields[0]] = [float(value) for value in fields[1:]]
        except ValueError:
            raise ReportError(f"cannot parse {path}:{number}: {line}")
    for corner in (SETUP_CORNER,) + HOLD_CORNERS:
        if corner not in corners:
            raise ReportError(f"no {corner} row in {path}")
    for corner in HOLD_CORNERS:
        if corner not in insertion:
            raise ReportError(f"no {corner} insertion delay in {path}")
    for name in ("unrouted_nets", "hold_buffers"):
        if name not in counts:
            raise ReportError(f"no {name} count in {path}")
    return corners, insertion, counts


# RUN TIME AND MEMORY
def read_usage(log_dir):
    seconds = 0.0
    peak_kb = 0
    pattern = re.compile(
        r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*"
        r"Peak memory: (\d+)KB"
    )
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    for log in logs:
        for match in pattern.finditer(log.read_text(errors="replace")):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    if not logs or seconds == 0.0:
        raise ReportError(f"no stage times in {log_dir}")
    return seconds, peak_kb


def summarize(unit, work):
    log_dir = work / "logs" / PLATFORM / unit / VARIANT
    report_dir = work / "reports" / PLATFORM / unit / VARIANT
    finish = log_dir / "6_report.json"

    row = {"unit": unit}
    row["cells"] = int(read_metric(finish, "finish__design__instance__count__stdcell"))
    row["core"] = float(read_metric(finish, "finish__design__core__area"))
    row["util"] = read_utilization(log_dir / "6_report.log")
    row["ir_drop"] = check_final_analyses(log_dir / "6_report.log")
    row["drc"] = count_violations(report_dir / "5_route_drc.rpt")
    drc_metric = int(read_metric(log_dir / "5_2_route.json", "detailedroute__route__drc_errors"))
    if drc_metric != row["drc"]:
        raise ReportError(
            f"{unit}: {row['drc']} violations in the router report, {drc_metric} in its metrics"
        )

    corners, insertion, counts = read_corners(report_dir / "6_corners.rpt")
    row["unrouted"] = counts["unrouted_nets"]
    row["hold_buffers"] = counts["hold_buffers"]
    row["insertion"] = insertion[SETUP_CORNER]
    row["setup_wc"] = corners[SETUP_CORNER][0]
    row["setup_bc"] = corners["BC"][0]
    row["hold_wc"] = corners["WC"][1]
    row["hold_bc"] = corners["BC"][1]

    # Whole-design worst slack from the flow's own metrics, as a cross-check
    flow_setup = float(read_metric(finish, "finish__timing__setup__ws"))
    flow_hold = float(read_metric(finish, "finish__timing__hold__ws"))
    own_setup = min(row["setup_wc"], row["setup_bc"])
    own_hold = min(row["hold_wc"], row["hold_bc"])
    if abs(flow_setup - own_setup) > 1.0 or abs(flow_hold - own_hold) > 1.0:
        raise ReportError(
            f"{unit}: corner slacks {own_setup:.1f}/{own_hold:.1f} ps disagree "
            f"with the flow's {flow_setup:.1f}/{flow_hold:.1f} ps"
        )

    row["seconds"], row["peak_kb"] = read_usage(log_dir)
    row["pass"] = (
        row["unrouted"] == 0
        and row["drc"] == 0
        and min(own_setup, own_hold) >= 0.0
    )
    return row


def main(arguments):
    if not arguments:
        print("usage: pnr_summary.py UNIT=WORK_HOME ...", file=sys.stderr)
        return 2

    header = (
        f"{'unit':<18} {'cells':>7} {'core_um2':>9} {'util_%':>6} "
        f"{'setup_WC':>9} {'setup_BC':>9} {'hold_WC':>8} {'hold_BC':>8} "
        f"{'drc':>5} {'unrouted':>8} {'clock_WC_ps':>23} {'hold_buf':>8} {'ir_mV':>6} "
        f"{'hours':>6} {'peak_GB':>7}  result"
    )
    rows = []
    errors = []
    for argument in arguments:
        unit, _, work = argument.partition("=")
        try:
            rows.append(summarize(unit, Path(work)))
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            errors.append(f"{unit}: {error}")

    print(header)
    for row in rows:
        print(
            f"{row['unit']:<18} {row['cells']:>7} {row['core']:>9.0f} {row['util']:>6.1f} "
            f"{row['setup_wc']:>9.1f} {row['setup_bc']:>9.1f} "
            f"{row['hold_wc']:>8.1f} {row['hold_bc']:>8.1f} "
            f"{row['drc']:>5} {row['unrouted']:>8} "
            f"{'/'.join(f'{value:.0f}' for value in row['insertion']):>23} {row['hold_buffers']:>8} "
            f"{max(row['ir_drop'].values()) * 1000:>6.2f} "
            f"{row['seconds'] / 3600:>6.2f} {row['peak_kb'] / 1048576:>7.2f}  "
            f"{'pass' if row['pass'] else 'FAIL'}"
        )

    # The range must bracket every unit's median insertion delay to flip-flops
    try:
        latency_min, latency_max = read_partner_latency(Path(__file__).parent / "constraint.sdc")
        medians = [row["insertion"][1] for row in rows]
        if medians:
            print(
                f"partner latency {latency_min:.0f} to {latency_max:.0f} ps, "
                f"unit medians {min(medians):.0f} to {max(medians):.0f} ps at {SETUP_CORNER}"
            )
            if min(medians) < latency_min or max(medians) > latency_max:
                errors.append("the partner latency range does not bracket the median insertion delays")
    except ReportError as error:
        errors.append(str(error))

    for error in errors:
        print(f"error: {error}", file=sys.stderr)

    if errors or not all(row["pass"] for row in rows):
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
