#!/usr/bin/env python3
# ============================================================================
# unit_gates.py : generic gate counts of the RA slice and SRAM collar
# ============================================================================

import json
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFINES = ROOT / "rtl" / "include" / "smb_defs.vh"

SHAPES = ["A", "B"]
GEOMETRY = ["DATA_W", "SPARE_IO", "SPARE_ROWS", "ADDR_W", "ROW_BITS", "COL_BITS",
            "IO_IDX_W", "MACRO_W"]

# top module, extra parameters as {parameter: define suffix}
UNITS = [
    ("smb_ra_slice", {"CELLS": "RA_CELLS"}),
    ("smb_collar_sram", {}),
]


# ----------------------------------------------------------------------------
# Shape parameters
# ----------------------------------------------------------------------------
# A define is a number or a sum of other defines, such as
# SMB_A_ADDR_W = (`SMB_A_ROW_BITS + `SMB_A_COL_BITS).
def read_defines():
    values = {}
    sums = {}
    for line in DEFINES.read_text().splitlines():
        match = re.match(r"`define\s+(SMB_\w+)\s+(\d+)\s*$", line)
        if match:
            values.setdefault(match.group(1), int(match.group(2)))
            continue
        match = re.match(r"`define\s+(SMB_\w+)\s+\(\s*(`SMB_\w+(?:\s*\+\s*`SMB_\w+)*)\s*\)\s*$", line)
        if match:
            sums.setdefault(match.group(1), re.findall(r"`(SMB_\w+)", match.group(2)))
    for name, terms in sums.items():
        if all(term in values for term in terms):
            values[name] = sum(values[term] for term in terms)
    return values


def parameters(defines, shape, extra):
    names = {name: name for name in GEOMETRY}
    names.update(extra)
    values = {}
    for parameter, suffix in names.items():
        define = f"SMB_{shape}_{suffix}"
        if define not in defines:
            raise SystemExit(f"{DEFINES.relative_to(ROOT)} defines no {define}")
        values[parameter] = defines[define]
    return values


# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# The slang front end keeps every instance as its own module, named
# <module>$<top>.<instance path>, and synth leaves the hierarchy in place.
# The second count has every flop legalized to a plain D flop with its enable
# and synchronous reset in gates, because ASAP7 has no flop with either.
def synthesize(out, top, shape, values):
    stem = out / f"{top}_{shape}"
    overrides = " ".join(f"-G {name}={value}" for name, value in values.items())
    script = (f"read_slang --keep-hierarchy -I rtl/include -y rtl {overrides} "
              f"--top {top} rtl/{top}.v; "
              f"synth -top {top}; "
              f"tee -q -o {stem}.json stat -json; "
              f"dfflegalize -cell $_DFF_P_ x; "
              f"opt_clean; "
              f"tee -q -o {stem}_plain.json stat -json")
    done = subprocess.run(["yosys", "-q", "-l", f"{stem}.log", "-p", script],
                          cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    if done.returncode != 0:
        raise SystemExit(f"yosys failed on {top} shape {shape}, see {stem}.log")

    generic = json.loads(Path(f"{stem}.json").read_text())["modules"]
    plain = json.loads(Path(f"{stem}_plain.json").read_text())["modules"]
    rows = []
    for name, stat in generic.items():
        module = name.lstrip("\\").split("$", 1)[0]
        flops = sum(count for kind, count in stat["num_cells_by_type"].items()
                    if "DFF" in kind)
        rows.append((module, stat["num_cells"], flops, plain[name]["num_cells"]))
    if top not in [row[0] for row in rows]:
        raise SystemExit(f"{stem}.json holds no module {top}")
    return rows


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} <output folder>", file=sys.stderr)
        return 2
    out = Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    defines = read_defines()

    jobs = [(top, shape, parameters(defines, shape, extra))
            for top, extra in UNITS for shape in SHAPES]
    with ThreadPoolExecutor(max_workers=4) as pool:
        results = list(pool.map(lambda job: synthesize(out, *job), jobs))

    print(f"{'shape':<6} {'top':<18} {'module':<18} {'cells':>7} {'flops':>7} "
          f"{'plain-flop cells':>16}")
    for (top, shape, _), rows in zip(jobs, results):
        rows = sorted(rows, key=lambda row: row[0] != top)
        rows.append(("total", *(sum(row[column] for row in rows) for column in (1, 2, 3))))
        for module, cells, flops, plain in rows:
            print(f"{shape:<6} {top:<18} {module:<18} {cells:>7} {flops:>7} {plain:>16}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
