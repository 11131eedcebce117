#!/usr/bin/env python3
import re
import sys
from pathlib import Path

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
    # A hierarchical run gives the total after the hierarchy, a flat run once
    text = read(path).split("=== design hierarchy ===")[-1]
    m = re.search(r"^\s+(\d+)\s+\S+\s+cells$", text, re.MULTILINE)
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


def unit_row(name, base):
    reports = base / "reports/asap7/amu/base"
    logs = base / "logs/asap7/amu/base"
    slack, (nets, unrouted), (std_cells, macros, area, utilization) = \
        parse_signoff(reports / "amu_signoff.rpt")
    drc = parse_drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    synth_cells = parse_synth_cells(reports / "synth_stat.txt")
    peak_gb = parse_peak_memory(logs)
    timing = [slack[(corner, check)] for corner in CORNERS for check in ("setup", "hold")]
    passed = unrouted == 0 and drc == 0 and all(worst >= 0 for worst, _, _ in timing)
    cells = [f"{name}", f"{synth_cells:,}", f"{std_cells:,} + {macros}",
             f"{nets - unrouted:,} of {nets:,}", f"{drc}"]
    cells += [f"{worst:.1f} / {total:.1f}" for worst, total, _ in timing]
    cells += [f"{area:,.0f}", f"{utilization:.1f}", f"{peak_gb:.1f}", "pass" if passed else "FAIL"]
    return cells, passed


def main():
    units = [arg.split("=", 1) for arg in sys.argv[1:]]
    if not units or any(len(unit) != 2 for unit in units):
        sys.exit("usage: pnr_report.py UNIT=WORK_HOME ...")
    rows = []
    failed = []
    for name, base in units:
        try:
            row, passed = unit_row(name, Path(base))
        # Exit 1 when a figure cannot be read, 2 when one misses its target
        except ReportError as err:
            print(f"pnr_report: {name}: {err}", file=sys.stderr)
            sys.exit(1)
        rows.append(row)
        if not passed:
            failed.append(name)

    header = ["unit", "cells after synthesis", "cells + macros after layout", "nets routed",
              "DRC", "setup WC (ps)", "hold WC (ps)", "setup BC (ps)", "hold BC (ps)",
              "area (um2)", "utilization (%)", "peak memory (GB)", "result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    for row in rows:
        print("| " + " | ".join(row) + " |")
    print("\nSlack is given as worst slack / total negative slack.")
    sys.exit(2 if failed else 0)


if __name__ == "__main__":
    main()
