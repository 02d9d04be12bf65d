#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


def sections(text, path):
    found = {}
    title = None
    for line in text.splitlines():
        if line.startswith("### "):
            title = line[4:].strip()
            found[title] = []
        elif title is not None:
            found[title].append(line)
    if not found:
        raise ReportError(f"{path}: no sections")
    return found


def section(found, title, path):
    if title not in found:
        raise ReportError(f"{path}: section '{title}' missing")
    return found[title]


def worst_path(lines, title, path):
    start = end = slack = None
    for line in lines:
        match = re.match(r"^Startpoint: (\S+)", line)
        if match and start is None:
            start = match.group(1)
        match = re.match(r"^Endpoint: (\S+)", line)
        if match and end is None:
            end = match.group(1)
        match = re.match(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)", line)
        if match and slack is None:
            slack = float(match.group(1))
    if None in (start, end, slack):
        raise ReportError(f"{path}: section '{title}' has no complete path")
    return start, end, slack


def failing_endpoints(lines, title, path):
    ends = []
    parsed = 0
    for line in lines:
        match = re.match(
            r"^(\S+)(?: \(\S+\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$", line
        )
        if match:
            parsed += 1
            if match.group(5) == "VIOLATED":
                ends.append((match.group(1), float(match.group(4))))
    if parsed == 0:
        raise ReportError(f"{path}: section '{title}' lists no endpoints")
    return ends


def area_figures(lines, path):
    for line in lines:
        match = re.match(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization", line)
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError(f"{path}: no design area line")


def cell_count(lines, path):
    """Cells without fillers and taps, which report_cell_usage counts too."""
    rows = {}
    for line in lines:
        if not line.strip() or line.startswith("Cell type report:"):
            continue
        match = re.match(r"^\s+(\S.*?)\s+(\d+)\s+(\d+\.\d+)$", line)
        if not match:
            raise ReportError(f"{path}: cannot read cell line '{line}'")
        rows[match.group(1)] = int(match.group(2))
    if "Total" not in rows:
        raise ReportError(f"{path}: no cell total line")
    return rows["Total"] - rows.get("Fill cell", 0) - rows.get("Tap cell", 0)


def unrouted_nets(lines, path):
    for line in lines:
        match = re.match(r"^unrouted nets (\d+)$", line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: no unrouted net count")


def drc_count(path):
    text = read(path)
    return sum(1 for line in text.splitlines() if line.startswith("violation type:"))


def run_time(log_dir):
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"{log_dir}: no step logs")
    total = 0.0
    for log in logs:
        if log.name.endswith(".tmp.log"):
            raise ReportError(f"{log}: step did not finish")
        for line in read(log).splitlines():
            match = re.match(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", line)
            if match:
                hours = int(match.group(1) or 0)
                total += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
                break
        else:
            raise ReportError(f"{log}: no elapsed time")
    return total


def design_of(work, platform):
    """The one design laid out under a flow folder."""
    found = sorted(path.name for path in (work / "reports" / platform).glob("*") if path.is_dir())
    if len(found) != 1:
        raise ReportError(f"{work}: {len(found)} designs under reports/{platform}, give --design")
    return found[0]


def main():
    parser = argparse.ArgumentParser(
        description="Prints the layout sign-off figures. Exits 2 on a missing report, "
        "section or line, and 1 on negative slack, a DRC violation or an unrouted net."
    )
    parser.add_argument("work", type=Path, help="WORK_HOME of the layout flow, one folder per design")
    parser.add_argument("--design", help="top module, found in the folder when left out")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    try:
        design = args.design or design_of(args.work, args.platform)
        tail = Path(args.platform) / design / args.variant
        reports = args.work / "reports" / tail
        logs = args.work / "logs" / tail

        signoff_path = reports / "6_signoff.rpt"
        found = sections(read(signoff_path), signoff_path)
        paths = {}
        failing = {}
        for corner in CORNERS:
            for check in ("setup", "hold"):
                title = f"{check} {corner}"
                paths[title] = worst_path(section(found, title, signoff_path), title, signoff_path)
                ends_title = f"{check} endpoints {corner}"
                ends = section(found, ends_title, signoff_path)
                failing[title] = failing_endpoints(ends, ends_title, signoff_path)
        for corner in CORNERS:
            for check in ("setup", "hold"):
                title = f"reset {check} {corner}"
                paths[title] = worst_path(section(found, title, signoff_path), title, signoff_path)
                failing[title] = []
        area, utilization = area_figures(section(found, "area", signoff_path), signoff_path)
        cells = cell_count(section(found, "cells", signoff_path), signoff_path)
        unrouted = unrouted_nets(section(found, "routing", signoff_path), signoff_path)
        drc = drc_count(reports / "5_route_drc.rpt")
        seconds = run_time(logs)
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    misses = []
    print(f"{'Figure':<22} {'Value':>12}  Worst path of {design}")
    for title, (start, end, slack) in paths.items():
        print(f"{title + ' slack':<22} {slack:>9.1f} ps  {start} -> {end}")
        if slack < 0:
            if failing[title]:
                misses.append(f"{title} slack {slack:.1f} ps, {len(failing[title])} of the 20 worst ends fail")
            else:
                misses.append(f"{title} slack {slack:.1f} ps")
    print(f"{'area':<22} {area:>9.0f} um2")
    print(f"{'utilization':<22} {utilization:>10.0f} %")
    print(f"{'cells without fill':<22} {cells:>12}")
    print(f"{'routed DRC violations':<22} {drc:>12}")
    print(f"{'unrouted nets':<22} {unrouted:>12}")
    print(f"{'layout run time':<22} {seconds / 60:>8.1f} min")
    if drc:
        misses.append(f"{drc} routed DRC violations")
    if unrouted:
        misses.append(f"{unrouted} nets without wires")
    for miss in misses:
        print(f"MISS {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
