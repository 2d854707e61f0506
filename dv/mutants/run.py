#!/usr/bin/env python3
"""Mutant runner"""
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.tsv"
RESULTS = HERE / "results.tsv"

# Wall-clock limits in seconds
BUILD_LIMIT = int(os.environ.get("MUTANT_BUILD_LIMIT", "1200"))
RUN_LIMIT = int(os.environ.get("MUTANT_RUN_LIMIT", "900"))

# Lines that name the failing check, most specific first
FAILURE = re.compile(r"FAIL|ERROR|watchdog|Assertion", re.IGNORECASE)

# Rows that leave the table rather than count
REMOVED = ("build error", "line gone")


def read_tsv(path):
    if not path.exists():
        return []
    with path.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in ("rtl", "dv", "include", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, work / part, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy(source, work / part)


def apply(work, row):
    """Replace the row's line in the copy; return False when the line is gone."""
    target = work / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Follow a line that moved; a line that is gone or now repeated leaves the table
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return False
        number = found[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def build_and_run(work, unit, build, jobs):
    """Return (status, message) with status pass, fail, build error or time-out."""
    out = work / "build"
    common = ["make", "-s", "-C", str(work), f"BUILD={build}", f"OUT={out}", f"VJOBS={jobs}"]
    try:
        result = subprocess.run(common + [f"{out}/{build}/unit/{unit}/Vtb"],
                                capture_output=True, text=True, timeout=BUILD_LIMIT)
    except subprocess.TimeoutExpired:
        return "build time-out", f"build ran past {BUILD_LIMIT} s"
    if result.returncode != 0:
        errors = [l for l in (result.stdout + result.stderr).splitlines() if "%Error" in l]
        return "build error", errors[0][:160] if errors else "build failed"

    # Run the bench directly so a hung simulation can be stopped
    log = out / build / "unit" / unit / "run.log"
    command = [str(out / build / "unit" / unit / "Vtb"), "+verilator+rand+reset+2",
               "+verilator+seed+1"]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=RUN_LIMIT)
    except subprocess.TimeoutExpired:
        return "run time-out", f"run ran past {RUN_LIMIT} s"
    text = result.stdout + result.stderr
    log.write_text(text)
    summary = [l for l in text.splitlines() if re.search(r"\d+ passed, \d+ failed", l)]
    clean = (result.returncode == 0 and summary and " 0 failed" in summary[-1])
    if clean:
        return "pass", summary[-1].strip()
    failures = [l.strip() for l in text.splitlines()
                if FAILURE.search(l) and not re.search(r"\d+ passed, \d+ failed", l)]
    if failures:
        return "fail", failures[0][:160]
    return "fail", (summary[-1].strip() if summary else f"exit code {result.returncode}")[:160]


def run_baseline(unit, build, jobs, base):
    work = base / f"baseline_{unit}"
    copy_tree(work)
    status, message = build_and_run(work, unit, build, jobs)
    shutil.rmtree(work, ignore_errors=True)
    return unit, status, message


def run_mutant(row, build, jobs, base, keep):
    work = base / f"mutant_{row['id']}"
    copy_tree(work)
    if not apply(work, row):
        shutil.rmtree(work, ignore_errors=True)
        return row, "line gone", "", 0.0
    start = time.monotonic()
    status, message = build_and_run(work, row["test"].removeprefix("unit-"), build, jobs)
    elapsed = time.monotonic() - start
    verdict = {"pass": "survived", "fail": "killed"}.get(status, status)
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return row, verdict, message, elapsed


def prove(mid, build):
    """Check one row against the unmutated unit with eqy, assertions compiled out."""
    row = next(r for r in read_tsv(TABLE) if r["id"] == mid)
    unit = row["unit"]
    base = Path(os.environ.get("MUTANT_OUT", ROOT / "build" / "mutants")).resolve()
    work = base / f"eqy_{mid}"
    gate = work / "gate"
    gate.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(gate / "rtl", ignore_errors=True)
    shutil.copytree(ROOT / "rtl", gate / "rtl")
    if not apply(gate, row):
        print(f"eqy {mid}: line gone")
        return 1

    # Read both trees at the chosen build
    text = (ROOT / "Makefile").read_text()
    found = re.search(rf"^BUILD_DEFS_{build} :=(.*)$", text, re.MULTILINE)
    defines = found.group(1).replace("+define+", "-D ").strip() if found else ""
    sections = []
    for name, tree in (("gold", ROOT), ("gate", gate)):
        sections.append(f"[{name}]\n"
                        f"read_slang -D SYNTHESIS {defines} -F {tree}/rtl/common/common.f "
                        f"-F {tree}/rtl/{unit}/{unit}.f --top gk_{unit}\n"
                        f"prep -top gk_{unit}\n"
                        f"async2sync\n")
    # Merge into one partition, since per-net partitions number in the thousands
    sections.append("[collect *]\ngroup *\n")
    sections.append("[strategy sat]\nuse sat\n")
    config = work / f"mutant_{mid}.eqy"
    config.write_text("\n".join(sections))
    print(f"eqy {mid}: gk_{unit} at build {build}, gold rtl/ against {row['new']}", flush=True)
    result = subprocess.run(["eqy", "-f", "-j", "1", "-d", f"mutant_{mid}", config.name], cwd=work)
    verdict = "equivalent" if result.returncode == 0 else "not proved"
    print(f"eqy {mid}: {verdict}")
    return result.returncode


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--eqy":
        return prove(sys.argv[2], os.environ.get("MUTANT_BUILD", "small"))
    units = set(sys.argv[1].split(",")) if len(sys.argv) > 1 and sys.argv[1] else None
    build = os.environ.get("MUTANT_BUILD", "small")
    parallel = min(int(os.environ.get("MUTANT_PARALLEL", "4")), 4)
    jobs = os.environ.get("VJOBS", "2")
    keep = os.environ.get("MUTANT_KEEP", "0") == "1"
    base = Path(os.environ.get("MUTANT_OUT", ROOT / "build" / "mutants")).resolve()
    base.mkdir(parents=True, exist_ok=True)

    rows = [r for r in read_tsv(TABLE) if units is None or r["unit"] in units]
    if os.environ.get("MUTANT_IDS"):
        wanted = set(os.environ["MUTANT_IDS"].split(","))
        rows = [r for r in rows if r["id"] in wanted]
    waived = {w["id"]: w for w in read_tsv(WAIVERS)}
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 are allowed")
        return 1
    tested = sorted({r["test"].removeprefix("unit-") for r in rows})
    print(f"mutants: {len(rows)} rows on {', '.join(tested)}, build {build}", flush=True)

    # Run the benches unmutated alongside the rows, since a kill on a failing bench means nothing
    results = []
    broken = set()
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        # Skip the unmutated runs only when rerunning chosen rows by hand
        skip = os.environ.get("MUTANT_IDS") and os.environ.get("MUTANT_NO_BASELINE") == "1"
        baselines = [] if skip else [pool.submit(run_baseline, u, build, jobs, base)
                                     for u in tested]
        mutants = [pool.submit(run_mutant, r, build, jobs, base, keep) for r in rows]
        for future in baselines:
            unit, status, message = future.result()
            print(f"baseline {unit}: {status} {message}", flush=True)
            if status != "pass":
                broken.add(unit)
        for future in mutants:
            row, verdict, message, elapsed = future.result()
            if verdict == "survived" and row["id"] in waived:
                verdict = "waived"
                message = waived[row["id"]]["reason"]
            print(f"mutant {row['id']} ({row['unit']}): {verdict} {message}", flush=True)
            results.append([row["id"], row["unit"], row["test"], verdict, f"{elapsed:.0f}",
                            message])
    if broken:
        print(f"mutants: baseline fails on {', '.join(sorted(broken))}, no verdict is possible")
        return 1

    # Record the verdicts
    results.sort(key=lambda r: int(r[0]))
    if units is None and not os.environ.get("MUTANT_IDS"):
        with RESULTS.open("w", newline="") as handle:
            handle.write(f"# Written by dv/mutants/run.py at build {build}\n")
            writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
            writer.writerow(["id", "unit", "test", "verdict", "seconds", "message"])
            writer.writerows(results)

    counts = {}
    for result in results:
        counts[result[3]] = counts.get(result[3], 0) + 1
    print("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())))
    for result in results:
        if result[3] in REMOVED:
            print(f"mutant {result[0]}: {result[3]}, the row leaves the table")
    bad = [r for r in results if r[3] not in ("killed", "waived") + REMOVED]
    for result in bad:
        print(f"mutant {result[0]}: {result[3]}, neither killed nor waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
