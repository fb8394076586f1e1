#!/usr/bin/env python3
"""Size estimate of icn_switch per top-level unit: flop bits and small-array bits after proc."""

import argparse
import json
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
FLOP_TYPES = ("$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
              "$sdffce", "$dffsr", "$dffsre")


def layout_params():
    params = []
    with open(os.path.join(ROOT, "syn", "layout_params")) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if len(words) == 2:
                params.append(words)
    return params


def elab_script(config, out_dir):
    overrides = ""
    if config == "layout":
        overrides = " ".join(f"-G {name}={value}" for name, value in layout_params())
    return f"""
read_verilog -lib rtl/macros/fakeram7_2048x39.v rtl/macros/fakeregfile_128x64.v
read_slang -f rtl/icn_switch.f --top icn_switch -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions {overrides}
setattr -unset init
hierarchy -top icn_switch
proc
opt_clean
tee -q -o {out_dir}/proc.json stat -json -width
write_rtlil {out_dir}/proc.rtlil
"""


def run_yosys(out_dir, name, text):
    path = os.path.join(out_dir, name + ".ys")
    with open(path, "w") as handle:
        handle.write(text)
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(out_dir, name + ".log"), path],
                            cwd=ROOT, env=env, stdout=subprocess.DEVNULL)
    if result.returncode != 0:
        sys.exit(f"yosys failed, see {out_dir}/{name}.log")


# Flop bits and memory bits of one module from a stat -width count
def own_bits(cells):
    flops = 0
    for name, count in cells.items():
        match = re.match(r"(\$\w+?)_(\d+)$", name)
        if match and match.group(1) in FLOP_TYPES:
            flops += int(match.group(2)) * count
        elif name.startswith("$_") and "DFF" in name:
            flops += count
    return flops


def totals(modules, top, measure):
    cache = {}

    def walk(name):
        if name in cache:
            return cache[name]
        info = modules[name]
        total = measure(info)
        for cell, count in info["num_cells_by_type"].items():
            if "\\" + cell in modules:
                total = [a + b * count for a, b in zip(total, walk("\\" + cell))]
        cache[name] = total
        return total

    return walk(top), walk


def unit_of(path):
    # one row per kind of unit, instances of a port counted together
    path = re.sub(r"\[\d+\]", "[*]", path)
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("config", choices=("full", "layout"))
    parser.add_argument("--build", default="build")
    parser.add_argument("--reuse", action="store_true", help="tabulate the last run again")
    args = parser.parse_args()

    out_dir = os.path.abspath(os.path.join(args.build, "size", args.config))
    os.makedirs(out_dir, exist_ok=True)
    if not args.reuse:
        run_yosys(out_dir, "elab", elab_script(args.config, out_dir))
    proc = json.load(open(os.path.join(out_dir, "proc.json")))["modules"]
    top = [name for name in proc if name.strip("\\") == "icn_switch"][0]

    def proc_measure(info):
        return [own_bits(info["num_cells_by_type"]), info.get("num_memory_bits", 0)]

    _, proc_walk = totals(proc, top, proc_measure)

    # top-level instances, grouped by path with port indices folded; the first instance of a
    # group stands for all of them in the gate count
    rows = {}
    for cell, count in proc[top]["num_cells_by_type"].items():
        if "\\" + cell not in proc:
            continue
        path = cell.split("icn_switch.", 1)[-1]
        row = rows.setdefault(unit_of(path), {"module": cell, "count": 0, "flops": 0,
                                              "memory": 0})
        flops, memory = proc_walk("\\" + cell)
        row["count"] += count
        row["flops"] += flops * count
        row["memory"] += memory * count

    print(f"{'unit':44} {'inst':>4} {'flop bits':>10} {'mem bits':>9}")
    total = [0, 0]
    for name, row in sorted(rows.items(), key=lambda item: -item[1]["flops"]):
        print(f"{name:44} {row['count']:4d} {row['flops']:10,d} {row['memory']:9,d}")
        total = [a + b for a, b in zip(total, (row["flops"], row["memory"]))]
    own_flops, own_memory = proc_measure(proc[top])
    print(f"{'top level':44} {'':4} {own_flops:10,d} {own_memory:9,d}")
    print(f"{'total':44} {'':4} {total[0] + own_flops:10,d} {total[1] + own_memory:9,d}")


if __name__ == "__main__":
    main()
