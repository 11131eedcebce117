#!/usr/bin/env python3
import re
import sys
from pathlib import Path

SYNTH_CELL_LIMIT = 45000
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def parse_signoff(path):
    slack = {}
    nets = cells = None
    unrouted = []
    for line in read(path).splitlines():
        if m := re.fullmatch(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+) "
                             r"endpoints (\d+) failing (\d+)", line):
            slack[(m[1], m[2])] = (float(m[3]), float(m[4]), int(m[6]))
        elif m := re.fullmatch(r"nets signal (\d+) unrouted (\d+)", line):
            nets = (int(m[1]), int(m[2]))
        elif m := re.fullmatch(r"unrouted (\S+)", line):
            unrouted.append(m[1])
        elif m := re.fullmatch(r"cells std (\d+) macros (\d+) area ([\d.]+) core ([\d.]+) "
                               r"utilization ([\d.]+)", line):
            cells = (int(m[1]), int(m[2]), float(m[3]), float(m[5]))
        else:
            raise ReportError(f"{path}: line not understood: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no routed net count")
    if cells is None:
        raise ReportError(f"{path}: no cell count")
    return slack, nets, cells


def parse_drc(report_path, log_path):
    # The router's last count in its log must agree with its violation report.
    counts = re.findall(r"Number of violations = (\d+)", read(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the detailed router")
    logged = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", read(report_path), re.MULTILINE))
    if logged != listed:
        raise ReportError(f"router log gives {logged} violations but {report_path} lists {listed}")
    return logged


def parse_synth_cells(path):
    text = read(path)
    hierarchy = text.split("=== design hierarchy ===")
    if len(hierarchy) != 2:
        raise ReportError(f"{path}: no design hierarchy section")
    m = re.search(r"^\s+(\d+)\s+\S+\s+cells$", hierarchy[1], re.MULTILINE)
    if not m:
        raise ReportError(f"{path}: no total cell count")
    return int(m[1])


def parse_peak_memory(log_dir):
    peaks = []
    for log in sorted(log_dir.glob("[1-6]_*.log")):
        peaks += [int(kb) for kb in re.findall(r"Peak memory: (\d+)KB", log.read_text(errors="replace"))]
    if not peaks:
        raise ReportError(f"{log_dir}: no peak memory in the step logs")
    return max(peaks) / 1024 / 1024


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py WORK_HOME")
    base = Path(sys.argv[1])
    reports = base / "reports/asap7/amu/base"
    logs = base / "logs/asap7/amu/base"
    try:
        slack, (nets, unrouted), (std_cells, macros, area, utilization) = \
            parse_signoff(reports / "amu_signoff.rpt")
        drc = parse_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
        synth_cells = parse_synth_cells(reports / "synth_stat.txt")
        peak_gb = parse_peak_memory(logs)
    # Exit 1 when a figure cannot be read, 2 when one misses its target
    except ReportError as err:
        print(f"pnr_report: {err}", file=sys.stderr)
        sys.exit(1)

    rows = [
        ("cells after synthesis", f"{synth_cells:,}", f"at most {SYNTH_CELL_LIMIT:,}",
         synth_cells <= SYNTH_CELL_LIMIT),
        ("signal nets routed", f"{nets - unrouted:,} of {nets:,}", "all", unrouted == 0),
        ("router DRC violations", f"{drc}", "0", drc == 0),
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst, total, failing = slack[(corner, check)]
            rows.append((f"{check} worst slack and TNS at {corner} (ps)",
                         f"{worst:.1f} and {total:.1f} ({failing} failing endpoints)",
                         "no negative slack", worst >= 0))
    rows += [
        ("cells after layout", f"{std_cells:,} standard cells and {macros} macros", "", True),
        ("cell area", f"{area:,.1f} um2", "", True),
        ("utilization", f"{utilization:.1f} %", "", True),
        ("peak memory of a flow step", f"{peak_gb:.1f} GB", "", True),
    ]

    print("| figure | measured | required | result |")
    print("|---|---|---|---|")
    for name, value, required, ok in rows:
        result = ("pass" if ok else "FAIL") if required else ""
        print(f"| {name} | {value} | {required} | {result} |")
    sys.exit(0 if all(ok for *_, ok in rows) else 2)


if __name__ == "__main__":
    main()
