#!/usr/bin/env python3
# usage: coverage_report.py MERGED_DAT EXCLUSIONS RUN_DAT...
import re
import shlex
import sys
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_FILE = re.compile(r"(^|/)rtl/[^/]+\.svh?$")
POINT = re.compile(r"C '(.*)' (\d+)")


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


# DATA FILES
# Every line must parse, and every point must name its file, line and type.
def read_points(path):
    points = []
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage-"):
                continue
            match = POINT.fullmatch(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            items = match.group(1).split("\x01")
            if items[0] != "":
                fail(f"{path}:{number}: unparsed point")
            fields = {}
            for item in items[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    fail(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            if not all(key in fields for key in ("f", "l", "t", "h")):
                fail(f"{path}:{number}: point without file, line, type or hierarchy")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path}: no coverage points")
    return points


def is_rtl(fields):
    return RTL_FILE.search(fields["f"]) is not None


# ASSERTION CODE
# Lines from the ASSERTIONS label to the end of a module, simulation-only
# blocks and the assertion macros are not product logic.
def assertion_lines(path):
    lines = set()
    in_checks = False
    depth = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        code = text.strip()
        if code.startswith("// ASSERTIONS"):
            in_checks = True
        if code.startswith("endmodule"):
            in_checks = False
        if code.startswith("`ifndef SYNTHESIS"):
            depth += 1
        if in_checks or depth or "`AMU_ASSERT" in code or "`AMU_COVER" in code:
            lines.add(number)
        if code.startswith("`endif") and depth:
            depth -= 1
    return lines


# EXCLUSIONS
# One per line: file, "text on the line", optional arm=<point comment>, reason.
def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        try:
            words = shlex.split(text)
        except ValueError as error:
            fail(f"{path}:{number}: {error}")
        arm = None
        if len(words) > 2 and words[2].startswith("arm="):
            arm = words.pop(2)[4:]
        if len(words) < 3:
            fail(f"{path}:{number}: an exclusion needs a file, a line text and a reason")
        source, pattern, reason = words[0], words[1], " ".join(words[2:])
        if not Path(source).is_file():
            fail(f"{path}:{number}: no file {source}")
        found = [
            line
            for line, code in enumerate(Path(source).read_text().splitlines(), 1)
            if pattern in code
        ]
        if len(found) != 1:
            fail(f"{path}:{number}: {pattern!r} is on {len(found)} lines of {source}, not one")
        exclusions.append(
            {"where": f"{path}:{number}", "file": source, "line": found[0], "arm": arm,
             "reason": reason, "points": 0, "hit": 0})
    return exclusions


def main():
    if len(sys.argv) < 4:
        fail("usage: coverage_report.py MERGED_DAT EXCLUSIONS RUN_DAT...")
    merged_path, exclusions_path, run_paths = sys.argv[1], sys.argv[2], sys.argv[3:]

    # Every run must have counted the product RTL.
    for run_path in run_paths:
        rtl_hits = sum(count for fields, count in read_points(run_path)
                       if is_rtl(fields) and fields["t"] == "line")
        if rtl_hits == 0:
            fail(f"{run_path}: no line of rtl/ counted")

    points = read_points(merged_path)
    exclusions = read_exclusions(exclusions_path)
    checks = {}

    # LINE AND BRANCH POINTS
    # A point is one statement block or branch arm of the source, summed over
    # every instance and every build.
    source_points = defaultdict(int)
    for fields, count in points:
        if is_rtl(fields) and fields["t"] in ("line", "branch"):
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                   fields.get("o", ""))
            source_points[key] += count

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0, "checks": 0})
    for (source, line, _column, kind, arm), count in sorted(source_points.items()):
        if source not in checks:
            if not Path(source).is_file():
                fail(f"no file {source} for its coverage points")
            checks[source] = assertion_lines(source)
        unit = units[Path(source).stem]
        if line in checks[source]:
            unit["checks"] += 1
            continue
        rule = next((exclusion for exclusion in exclusions
                     if exclusion["file"] == source and exclusion["line"] == line
                     and exclusion["arm"] in (None, arm)), None)
        if rule:
            rule["points"] += 1
            rule["hit"] += count > 0
            unit["excluded"] += 1
            continue
        unit[kind][1] += 1
        unit[kind][0] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<22} {'lines':>15} {'branches':>15} {'excluded':>9} {'checks':>7}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name, unit in sorted(units.items()):
        cells = []
        for kind in ("line", "branch"):
            hit, total = unit[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:>4}/{total:<4} {percent(hit, total):5.1f}%")
        print(f"{name:<22} {cells[0]:>15} {cells[1]:>15} {unit['excluded']:>9} {unit['checks']:>7}")
    line_percent = percent(*totals["line"])
    branch_percent = percent(*totals["branch"])
    print(f"{'total':<22} {totals['line'][0]:>4}/{totals['line'][1]:<4} {line_percent:5.1f}% "
          f"{totals['branch'][0]:>4}/{totals['branch'][1]:<4} {branch_percent:5.1f}%")

    errors = []
    for exclusion in exclusions:
        if exclusion["points"] == 0:
            errors.append(f"{exclusion['where']}: the exclusion matches no coverage point")
        elif exclusion["hit"]:
            print(f"coverage: note {exclusion['where']}: excluded point was hit "
                  f"({exclusion['file']}:{exclusion['line']})")
    if line_percent < LINE_TARGET:
        errors.append(f"line coverage {line_percent:.1f}% is under {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        errors.append(f"branch coverage {branch_percent:.1f}% is under {BRANCH_TARGET:.0f}%")

    # COVER POINTS
    # Each cover property of the top-level testbench is one point, named by
    # its hierarchy and summed over the builds that have it.
    covers = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "user" and fields["h"].startswith("amu_tb."):
            covers[fields["h"].replace("__DOT__", ".")] += count
    if not covers:
        errors.append("no cover point in the data")
    missed = sorted(name for name, count in covers.items() if count == 0)
    print(f"cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for name in missed:
        errors.append(f"cover point {name} not hit")

    for error in errors:
        print(f"coverage: FAIL {error}")
    if errors:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
