#!/usr/bin/env python3
"""Count the flip-flops behind each clock enable of amu_top for the testbench."""

import argparse
import collections
import json
import os
import re
import subprocess
import sys

FEATURES = [(0, 0), (0, 1), (1, 0), (1, 1)]
FLOP_TYPES = re.compile(r"^\$_?(a|s)?(l)?dff(e|sr|sre)?")
PROBE = "u_power_ctrl.unit_en_o"
SECTION = "Power and drain"


# ELABORATION
def elaborate(root, rtl_dir, build, fp_en, sync_en):
    os.makedirs(build, exist_ok=True)
    rtl_list = os.path.join(build, "rtl.f")
    with open(os.path.join(rtl_dir, "amu.f")) as src, open(rtl_list, "w") as dst:
        for line in src:
            line = line.strip()
            if line.startswith("+incdir+rtl"):
                dst.write("+incdir+" + rtl_dir + line[len("+incdir+rtl"):] + "\n")
            elif line.startswith("rtl/"):
                dst.write(os.path.join(rtl_dir, line[len("rtl/"):]) + "\n")
            elif line:
                dst.write(line + "\n")
    json_out = os.path.join(build, f"amu_top_{fp_en}{sync_en}.json")
    log = os.path.join(build, f"yosys_{fp_en}{sync_en}.log")
    script = [
        "read_verilog -sv " + os.path.join(root, "syn", "macros_blackbox.v"),
        f"read_slang -DSYNTHESIS -f {rtl_list} --top amu_top -G FP_EN={fp_en} -G SYNC_EN={sync_en}",
        "hierarchy -check -top amu_top",
        "proc",
        "opt_clean",
        # memory_collect keeps read registers as flops, unlike memory_dff
        "memory_collect",
        "write_json " + json_out,
    ]
    cmd = ["yosys", "-q", "-l", log]
    for step in script:
        cmd += ["-p", step]
    result = subprocess.run(cmd, capture_output=True, text=True)
    # a feature that the RTL refuses to build is left out of the table
    if result.returncode != 0 and re.search(r"\$error.*not built", open(log).read()):
        return None
    if result.returncode != 0:
        sys.exit(f"yosys failed for FP_EN={fp_en} SYNC_EN={sync_en}, see {log}\n{result.stderr}")
    with open(json_out) as f:
        return json.load(f)["modules"]["amu_top"]


def count_flops(top):
    """Flip-flop bits per hierarchical path, and the width of the enable probe."""
    bits = collections.Counter()
    for name, cell in top["cells"].items():
        kind = cell["type"]
        params = cell.get("parameters", {})
        if FLOP_TYPES.match(kind):
            path = name[len("$driver$"):] if name.startswith("$driver$") else name
            bits[path] += int(params.get("WIDTH", "1"), 2)
        # small arrays that are not RAM macros become flops
        elif kind == "$mem_v2":
            path = params["MEMID"].lstrip("\\")
            bits[path] += int(params["SIZE"], 2) * int(params["WIDTH"], 2)
        elif kind.startswith("$mem"):
            sys.exit(f"memory cell {name} of type {kind} left uncollected")
    probe = top["netnames"].get(PROBE)
    width = len(probe["bits"]) if probe else 0
    return bits, width


# ENABLE TABLE
def list_table_rows(text):
    rows = []
    row = None
    for line in text.splitlines():
        start = re.match(r"^\s*\* - ?(.*)$", line)
        cell = re.match(r"^\s+- ?(.*)$", line)
        if start:
            row = [start.group(1).strip()]
            rows.append(row)
        elif cell and row is not None:
            row.append(cell.group(1).strip())
        elif row is not None and line.strip() and line.startswith("       "):
            row[-1] += " " + line.strip()
        elif not line.strip():
            continue
        else:
            row = None
    return rows


def enable_table(doc):
    """(index or None for always on, [instance names]) for each row of the table."""
    with open(doc) as f:
        text = f.read()
    start = text.find(SECTION)
    if start < 0:
        sys.exit(f"no section '{SECTION}' in {doc}")
    end = re.search(r"\n[^\n]+\n-{4,}\n", text[start + len(SECTION) + 2:])
    section = text[start:start + len(SECTION) + 2 + end.start()] if end else text[start:]
    entries = []
    for table in section.split(".. list-table::")[1:]:
        rows = list_table_rows(table)
        if not rows:
            continue
        header = [cell.lower() for cell in rows[0]]
        index_col = next((i for i, c in enumerate(header) if re.search(r"enable|index", c)), None)
        names_col = next((i for i, c in enumerate(header) if "instance" in c), None)
        if index_col is None or names_col is None:
            continue
        for row in rows[1:]:
            if len(row) <= max(index_col, names_col):
                continue
            cell = row[index_col].strip("` ")
            if re.fullmatch(r"\d+", cell):
                index = int(cell)
            elif re.search(r"always", cell, re.IGNORECASE):
                index = None
            else:
                sys.exit(f"enable '{row[index_col]}' of the table in {doc} is not a number")
            names = re.findall(r"\b(?:g_\w+\.)?u_[A-Za-z0-9_.\[\]]*[A-Za-z0-9_\]]", row[names_col])
            if names:
                entries.append((index, names))
    if not entries:
        sys.exit(f"no list-table with enable and instance columns in section '{SECTION}' of {doc}")
    return entries


def resolve(entries, bits):
    """Map each listed instance path to its enable."""
    known = set()
    for path in bits:
        parts = path.split(".")
        for n in range(1, len(parts)):
            known.add(".".join(parts[:n]))
    prefixes = {}
    for index, names in entries:
        for name in names:
            # an instance in a generate block is absent from builds without its feature
            if name not in known and name.startswith("g_"):
                continue
            if name not in known:
                # a sub-instance named beside its parent, as in "u_a (with u_b)"
                if any(p.startswith(other + ".") and p.endswith("." + name)
                       for other in names if other in known for p in known):
                    continue
                sys.exit(f"instance {name} of the enable table is not in the elaborated design")
            if name in prefixes and prefixes[name] != index:
                sys.exit(f"instance {name} listed under two enables")
            prefixes[name] = index
    return prefixes


def assign(bits, prefixes):
    per_enable = collections.Counter()
    always_on = collections.Counter()
    for path, n in bits.items():
        parts = path.split(".")
        owner = None
        for k in range(len(parts) - 1, 0, -1):
            prefix = ".".join(parts[:k])
            if prefix in prefixes:
                owner = prefix
                break
        # flops under no listed instance stay clocked, so they count as always on
        if owner is None or prefixes[owner] is None:
            always_on[owner if owner else (parts[0] if len(parts) > 1 else "amu_top")] += n
        else:
            per_enable[prefixes[owner]] += n
    return per_enable, always_on


# OUTPUT
def write_table(out, command, results, width):
    lines = [f"// Generated by scripts/flop_count.py, do not edit: {command}", ""]
    lines.append("// FLOP COUNTS")
    if width:
        lines.append(f"`define AMU_TB_UNIT_EN_W {width}")
    lines.append(f"localparam int unsigned FLOP_ENABLES = {width};")
    lines.append("")
    lines.append("function bit flops_known(bit fp_en, bit sync_en);")
    lines.append("  case ({fp_en, sync_en})")
    for fp, sy in results:
        lines.append(f"    2'b{fp}{sy}: return 1'b1;")
    lines.append("    default: return 1'b0;")
    lines.append("  endcase")
    lines.append("endfunction")
    lines.append("")
    lines.append("function int unsigned flops_always_on(bit fp_en, bit sync_en);")
    lines.append("  case ({fp_en, sync_en})")
    for (fp, sy), (per_enable, always_on) in results.items():
        lines.append(f"    2'b{fp}{sy}: return {sum(always_on.values())};")
    lines.append("    default: return 0;")
    lines.append("  endcase")
    lines.append("endfunction")
    lines.append("")
    lines.append("function int unsigned flops_of_enable(bit fp_en, bit sync_en, int unsigned index);")
    lines.append("  case ({fp_en, sync_en})")
    for (fp, sy), (per_enable, always_on) in results.items():
        lines.append(f"    2'b{fp}{sy}:")
        lines.append("    case (index)")
        for index in sorted(per_enable):
            lines.append(f"      {index}: return {per_enable[index]};")
        lines.append("      default: return 0;")
        lines.append("    endcase")
    lines.append("    default: return 0;")
    lines.append("  endcase")
    lines.append("endfunction")
    lines.append("")
    lines.append("function string flops_always_on_parts(bit fp_en, bit sync_en);")
    lines.append("  case ({fp_en, sync_en})")
    for (fp, sy), (per_enable, always_on) in results.items():
        text = ", ".join(f"{name} {n}" for name, n in sorted(always_on.items()))
        lines.append(f'    2\'b{fp}{sy}: return "{text}";')
    lines.append('    default: return "";')
    lines.append("  endcase")
    lines.append("endfunction")
    with open(out, "w") as f:
        f.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tb/amu_tb_flops.svh")
    parser.add_argument("--doc", default="doc/design.rst")
    parser.add_argument("--build-dir", default="build/flops")
    parser.add_argument("--rtl-dir", default="rtl", help="a copy of rtl/ to count instead")
    args = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    command = "python3 scripts/flop_count.py " + " ".join(sys.argv[1:])

    results = {}
    widths = set()
    entries = None
    for fp_en, sync_en in FEATURES:
        top = elaborate(root, os.path.join(root, args.rtl_dir), os.path.join(root, args.build_dir),
                        fp_en, sync_en)
        if top is None:
            print(f"FP_EN={fp_en} SYNC_EN={sync_en}: not built, left out")
            continue
        bits, width = count_flops(top)
        widths.add(width)
        if width:
            if entries is None:
                entries = enable_table(os.path.join(root, args.doc))
            prefixes = resolve(entries, bits)
            per_enable, always_on = assign(bits, prefixes)
            bad = [i for i in per_enable if i >= width]
            if bad:
                sys.exit(f"enable index {bad[0]} outside unit_en_o of width {width}")
        else:
            per_enable, always_on = collections.Counter(), collections.Counter({"amu_top": sum(bits.values())})
        results[(fp_en, sync_en)] = (per_enable, always_on)
        total = sum(bits.values())
        print(f"FP_EN={fp_en} SYNC_EN={sync_en}: {total} flops, {sum(always_on.values())} always on, "
              + ", ".join(f"enable {i} {n}" for i, n in sorted(per_enable.items())))
        for name, n in sorted(always_on.items()):
            print(f"  always on: {name} {n}")
    if not results:
        sys.exit("no feature build of amu_top elaborates")
    if len(widths) != 1:
        sys.exit(f"unit_en_o width differs between feature builds: {sorted(widths)}")
    width = widths.pop()
    if not width:
        print(f"no {PROBE} in the elaborated design, every flop counted as always on")
    write_table(os.path.join(root, args.out), command, results, width)


if __name__ == "__main__":
    main()
