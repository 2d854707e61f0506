#!/usr/bin/env python3
"""Mutant runner"""
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.tsv"
RESULTS = HERE / "results.tsv"

# Wall-clock limits in seconds
BUILD_LIMIT = int(os.environ.get("MUTANT_BUILD_LIMIT", "1200"))
RUN_LIMIT = int(os.environ.get("MUTANT_RUN_LIMIT", "900"))
LOG_LINES = 20000
PROOF_LIMIT = int(os.environ.get("MUTANT_PROOF_LIMIT", "1500"))

# Take the first failure line of the bench (ERROR, FAIL, watchdog) or of the simulator (%Error,
# %Fatal, failed assertions among them). Match only at the start of a line, after the optional
# time stamp, because the benches' statistics lines name error figures as well.
FAILURE = re.compile(r"^(\[\d+\] )?(ERROR\b|FAIL\b|%Error|%Fatal|watchdog expired)")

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
    for part in ("rtl", "dv", "formal", "include", "Makefile"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, work / part, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy(source, work / part)


# Lines either side of a row's line that pick one of several occurrences of its text
CONTEXT = 6


def drawn_commits():
    """Map each row id to the commit that wrote its row, from git blame of the table."""
    try:
        result = subprocess.run(["git", "-C", str(ROOT), "blame", "-l", "-s", "--",
                                 str(TABLE.relative_to(ROOT))],
                                capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError):
        return {}
    commits = {}
    for text in result.stdout.splitlines():
        commit, _, rest = text.partition(" ")
        content = rest.split(") ", 1)[1] if ") " in rest else ""
        field = content.split("\t", 1)[0]
        if field.isdigit() and not commit.startswith("0000"):
            commits[field] = commit
    return commits


def drawn_window(row, commit):
    """Return the lines around the row's line in the file as it was when the row was drawn."""
    if not commit:
        return None
    try:
        text = subprocess.run(["git", "-C", str(ROOT), "show", f"{commit}:{row['file']}"],
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None
    lines = [line.strip() for line in text.splitlines()]
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number] != row["old"]:
        return None
    return lines[max(0, number - CONTEXT):number], lines[number + 1:number + 1 + CONTEXT]


def locate(tree, row, commit):
    """Find the row's line in a tree; return (path, index, how) or None when it is gone.

    Every line of the row's unit folder whose text equals the old text is a candidate, so a
    line is followed when it moves within its file or to another file of the unit. One
    candidate is taken as it is. Among several, the one whose six lines above and six below
    best match the lines around the row's line in the file as drawn (difflib ratio) is taken,
    then the one in the drawn file, then the one nearest the drawn line number.
    """
    drawn = tree / row["file"]
    files = sorted((tree / "rtl" / row["unit"]).glob("*.sv"))
    if drawn.exists() and drawn not in files:
        files.insert(0, drawn)
    found = []
    for path in files:
        lines = path.read_text().splitlines()
        for index, text in enumerate(lines):
            if text.strip() == row["old"]:
                found.append((path, index, lines))
    if not found:
        return None
    if len(found) == 1:
        path, index, _ = found[0]
        return path, index, "only occurrence"
    window = drawn_window(row, commit)
    if window is None:
        return None
    above, below = window

    def score(candidate):
        path, index, lines = candidate
        near = [line.strip() for line in lines[max(0, index - CONTEXT):index]]
        after = [line.strip() for line in lines[index + 1:index + 1 + CONTEXT]]
        ratio = difflib.SequenceMatcher(None, above + ["@"] + below,
                                        near + ["@"] + after, autojunk=False).ratio()
        return (-ratio, path != drawn, abs(index + 1 - int(row["line"])))

    best = min(found, key=score)
    return best[0], best[1], f"best context of {len(found)} occurrences"


def apply(work, row, commit):
    """Replace the row's line in the copy; return where it was applied, or None when gone."""
    place = locate(work, row, commit)
    if place is None:
        return None
    path, number, how = place
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return f"{path.relative_to(work)}:{number + 1} ({how})"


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
    # Read the output as it comes and keep only its head in the log, because a mutant can make
    # a bench report an error in every cycle, which held in memory stopped a CI run
    summary = []
    failure = None
    kept = 0
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace")
        timer = threading.Timer(RUN_LIMIT, process.kill)
        timer.start()
        for line in process.stdout:
            if kept < LOG_LINES:
                handle.write(line)
                kept += 1
            if re.search(r"\d+ passed, \d+ failed", line):
                summary.append(line.strip())
            elif failure is None and FAILURE.search(line):
                failure = line.strip()
        returncode = process.wait()
        timed_out = not timer.is_alive()
        timer.cancel()
        if kept >= LOG_LINES:
            handle.write(f"(log cut after {LOG_LINES} lines)\n")
    if timed_out:
        return "run time-out", f"run ran past {RUN_LIMIT} s"
    clean = (returncode == 0 and summary and " 0 failed" in summary[-1])
    if clean:
        return "pass", summary[-1]
    if failure:
        return "fail", failure[:160]
    return "fail", (summary[-1] if summary else f"exit code {returncode}")[:160]


def run_baseline(unit, build, jobs, base):
    work = base / f"baseline_{unit}"
    copy_tree(work)
    status, message = build_and_run(work, unit, build, jobs)
    shutil.rmtree(work, ignore_errors=True)
    return unit, status, message


def run_mutant(row, commit, build, jobs, base, keep):
    work = base / f"mutant_{row['id']}"
    copy_tree(work)
    where = apply(work, row, commit)
    if where is None:
        shutil.rmtree(work, ignore_errors=True)
        return row, "line gone", "", "", 0.0
    print(f"mutant {row['id']} ({row['unit']}): applied at {where}", flush=True)
    start = time.monotonic()
    status, message = build_and_run(work, row["test"].removeprefix("unit-"), build, jobs)
    elapsed = time.monotonic() - start
    verdict = {"pass": "survived", "fail": "killed"}.get(status, status)
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return row, verdict, message, where, elapsed


def modules_in(path):
    return re.findall(r"^module\s+(\w+)", path.read_text(), re.MULTILINE)


def prove(mid, build, quiet=False):
    """Prove one row equivalent to the unmutated design with eqy, assertions compiled out.

    The module that holds the mutated line is read as the top, and every other module of its
    unit and of rtl/common is a black box. Those modules are the same text in both trees, so
    their instances are matched by name and only the mutated module is compared. Undefined
    values and the initial values of registers are set to zero in both designs, because eqy
    otherwise merges every net that an unknown value can reach into one partition too large
    to prove.
    """
    row = next(r for r in read_tsv(TABLE) if r["id"] == mid)
    unit = row["unit"]
    commits = drawn_commits()
    base = Path(os.environ.get("MUTANT_OUT", ROOT / "build" / "mutants")).resolve()
    work = base / f"eqy_{mid}"
    gate = work / "gate"
    gate.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(gate / "rtl", ignore_errors=True)
    shutil.copytree(ROOT / "rtl", gate / "rtl")
    # rtl/common/common.f lists the RAM macro models from dv/macros
    shutil.rmtree(gate / "dv", ignore_errors=True)
    shutil.copytree(ROOT / "dv" / "macros", gate / "dv" / "macros")
    where = apply(gate, row, commits.get(mid))
    if where is None:
        print(f"eqy {mid}: line gone", flush=True)
        return 1
    mutated = gate / where.split(":")[0]
    top = modules_in(mutated)[0]
    boxes = sorted({name for path in list((ROOT / "rtl" / unit).glob("*.sv"))
                    + list((ROOT / "rtl" / "common").glob("*.sv"))
                    for name in modules_in(path) if name != top})

    # Read both trees at the chosen build
    text = (ROOT / "Makefile").read_text()
    found = re.search(rf"^BUILD_DEFS_{build} :=(.*)$", text, re.MULTILINE)
    defines = found.group(1).replace("+define+", "-D ").strip() if found else ""
    boxed = " ".join(f"--blackboxed-module {name}" for name in boxes)
    sections = []
    for name, tree in (("gold", ROOT), ("gate", gate)):
        sections.append(f"[{name}]\n"
                        f"read_slang -D SYNTHESIS {defines} -F {tree}/rtl/common/common.f "
                        f"-F {tree}/rtl/{unit}/{unit}.f --top {top} {boxed}\n"
                        f"prep -top {top}\n"
                        f"setundef -zero -init\n")
    # Keep each multi-bit signal in one partition, since eqy otherwise proves every bit of the
    # wide context rows and FIFOs on its own
    names = work / "names.il"
    script = sections[0].split("\n", 1)[1] + f"write_rtlil {names}\n"
    subprocess.run(["yosys", "-q", "-p", script.replace("\n", "; ")], cwd=work, check=True,
                   capture_output=True)
    wide = []
    module = None
    for line in names.read_text().splitlines():
        words = line.split()
        if words[:1] == ["module"]:
            module = words[1]
        elif module == f"\\{top}" and words[:2] == ["wire", "width"] and int(words[2]) > 1:
            if words[-1].startswith("\\"):
                wide.append(words[-1][1:])
    # Leave the signals a waiver names unmatched, so they are compared through what they feed
    waiver = next((w for w in read_tsv(WAIVERS) if w["id"] == mid), {})
    unmatched = (waiver.get("unmatched") or "").split()
    if unmatched:
        sections.append("[match *]\n" + "".join(f"gold-nomatch {name}\n" for name in unmatched))
    sections.append("[collect *]\n" + "".join(f"group {name}\n" for name in sorted(wide)
                                              if name not in unmatched))
    sections.append("[strategy sat]\nuse sat\n")
    config = work / f"mutant_{mid}.eqy"
    config.write_text("\n".join(sections))
    print(f"eqy {mid}: {top} at build {build}, applied at {where}, black boxes {', '.join(boxes)}",
          flush=True)
    jobs = os.environ.get("VJOBS", "2")
    log = work / "eqy.log"
    start = time.monotonic()
    with log.open("w") as handle:
        try:
            result = subprocess.run(["eqy", "-f", "-j", jobs, "-d", f"mutant_{mid}", config.name],
                                    cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=PROOF_LIMIT)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = 1
            handle.write(f"eqy ran past {PROOF_LIMIT} s\n")
    text = log.read_text()
    if not quiet:
        print(text, end="")
    passed = code == 0 and "DONE (PASS" in text
    verdict = "equivalent" if passed else "not proved"
    print(f"eqy {mid}: {verdict} in {time.monotonic() - start:.0f} s, log in {log}", flush=True)
    return 0 if passed else 1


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
        # Build the benches with the most rows first, since their rows wait for them
        rows_of = {u: sum(r["test"].removeprefix("unit-") == u for r in rows) for u in tested}
        baselines = [] if skip else [pool.submit(run_baseline, u, build, jobs, base)
                                     for u in sorted(tested, key=lambda u: -rows_of[u])]
        # Rerun the equivalence proof of every waived row, since a waiver holds only while it passes
        proofs = {r["id"]: pool.submit(prove, r["id"], build, True) for r in rows
                  if r["id"] in waived and waived[r["id"]].get("proof", "none") != "none"}
        commits = drawn_commits()
        mutants = []

        # Queue a unit's rows once its unmutated bench is built, so that with ccache they reuse
        # its objects and compile only the mutated module
        def queue_rows(unit):
            mutants.extend(pool.submit(run_mutant, r, commits.get(r["id"]), build, jobs, base, keep)
                           for r in rows if r["test"].removeprefix("unit-") == unit)

        if skip:
            for unit in tested:
                queue_rows(unit)
        for future in as_completed(baselines):
            unit, status, message = future.result()
            print(f"baseline {unit}: {status} {message}", flush=True)
            if status != "pass":
                broken.add(unit)
            queue_rows(unit)
        for future in mutants:
            row, verdict, message, where, elapsed = future.result()
            if verdict == "survived" and row["id"] in waived:
                # A waiver holds only while its equivalence proof still passes, or by its reason
                # alone where it names no proof
                if row["id"] not in proofs or proofs[row["id"]].result() == 0:
                    verdict = "waived"
                    message = waived[row["id"]]["reason"]
                else:
                    message = "waived, but its eqy proof no longer passes"
            print(f"mutant {row['id']} ({row['unit']}): {verdict} {message}", flush=True)
            results.append([row["id"], row["unit"], row["test"], verdict, f"{elapsed:.0f}",
                            where.split(" (")[0], message])
    if broken:
        print(f"mutants: baseline fails on {', '.join(sorted(broken))}, no verdict is possible")
        return 1

    # Record the verdicts, replacing the rows that ran and keeping the others
    fields = ["id", "unit", "test", "verdict", "seconds", "applied", "message"]
    kept = {r["id"]: [r.get(f) or "" for f in fields] for r in read_tsv(RESULTS)}
    kept.update({r[0]: r for r in results})
    with RESULTS.open("w", newline="") as handle:
        handle.write(f"# Written by dv/mutants/run.py at build {build}, the latest verdict of each row\n")
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        writer.writerow(fields)
        writer.writerows(sorted(kept.values(), key=lambda r: int(r[0])))
    results.sort(key=lambda r: int(r[0]))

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
