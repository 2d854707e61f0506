#!/usr/bin/env python3
"""Apply each drawn mutant to a copy of the tree and run its test."""
import csv
import os
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def run_one(row, build, jobs):
    mid = row["id"]
    work = Path(tempfile.mkdtemp(prefix=f"gk_mutant_{mid}_"))
    try:
        for part in ("rtl", "dv", "Makefile"):
            source = ROOT / part
            if source.is_dir():
                shutil.copytree(source, work / part, ignore=shutil.ignore_patterns("build"))
            else:
                shutil.copy(source, work / part)
        target = work / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        number = int(row["line"]) - 1
        if number >= len(lines) or lines[number].strip() != row["old"]:
            # Follow a line that moved; a line that is gone or now repeated leaves the table
            found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            if len(found) != 1:
                return mid, "line gone", ""
            number = found[0]
        indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        test = row["test"]
        unit = test.removeprefix("unit-")
        out = work / "build"
        build_cmd = ["make", "-s", "-C", str(work), f"BUILD={build}", f"OUT={out}",
                     f"VJOBS={jobs}", f"{out}/{build}/unit/{unit}/Vtb"]
        result = subprocess.run(build_cmd, capture_output=True, text=True)
        if result.returncode != 0:
            return mid, "build error", ""
        result = subprocess.run(["make", "-s", "-C", str(work), f"BUILD={build}", f"OUT={out}",
                                 f"VJOBS={jobs}", test], capture_output=True, text=True)
        log = result.stdout + result.stderr
        verdict = "survived" if result.returncode == 0 else "killed"
        tail = [l for l in log.splitlines() if "passed" in l or "Error" in l or "watchdog" in l]
        return mid, verdict, tail[-1][:120] if tail else ""
    finally:
        shutil.rmtree(work, ignore_errors=True)


def main():
    units = set(sys.argv[1].split(",")) if len(sys.argv) > 1 and sys.argv[1] else None
    build = os.environ.get("MUTANT_BUILD", "small")
    parallel = int(os.environ.get("MUTANT_PARALLEL", "4"))
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
        rows = [r for r in csv.DictReader(lines, delimiter="\t")
                if units is None or r["unit"] in units]
    print(f"mutants: {len(rows)} rows for units {sorted(units) if units else 'all'}")
    failed = 0
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        for mid, verdict, note in pool.map(lambda r: run_one(r, build, 2), rows):
            print(f"mutant {mid}: {verdict} {note}", flush=True)
            if verdict not in ("killed",):
                failed += 1
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
