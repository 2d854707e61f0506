#!/usr/bin/env python3
"""Prove the PDK's combinational Verilog cell models equal to their liberty functions."""
import argparse
import re
import subprocess
import sys

MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--models", nargs="+", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    # List every cell that the models define
    cells = []
    for path in args.models:
        with open(path) as text:
            cells += MODULE.findall(text.read())
    if not cells:
        sys.exit("cell_equiv: FAIL no cell models found")

    # Compare each cell on its own, so that a failure names its cell
    lines = [f"read_liberty {' '.join(args.liberty)}", "design -stash gold",
             f"read_verilog {' '.join(args.models)}", "design -stash gate"]
    for cell in cells:
        lines += ["design -reset", f"log cell_equiv: checking {cell}",
                  f"design -copy-from gold -as gold {cell}",
                  f"design -copy-from gate -as gate {cell}",
                  "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_simple",
                  "equiv_status -assert"]
    script = f"{args.work}/cell_equiv.ys"
    with open(script, "w") as out:
        out.write("\n".join(lines) + "\n")

    print(f"cell_equiv: comparing {len(cells)} cell models with the liberty functions", flush=True)
    log = f"{args.work}/cell_equiv.log"
    result = subprocess.run(["yosys", "-q", "-l", log, script], capture_output=True, text=True)
    proved = 0
    last = "none"
    with open(log) as text:
        for line in text:
            if line.startswith("cell_equiv: checking"):
                last = line.split()[-1]
            if "Equivalence successfully proven" in line:
                proved += 1
    if result.returncode != 0 or proved != len(cells):
        print(result.stderr.strip()[-2000:])
        sys.exit(f"cell_equiv: FAIL at {last}, {proved} of {len(cells)} cells proved, see {log}")
    print(f"cell_equiv: PASS {proved} of {len(cells)} cells proved equal")


if __name__ == "__main__":
    main()
