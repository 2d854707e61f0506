#!/usr/bin/env python3
"""Top-level test runner.

A test passes when its log has "TEST <name> PASSED" and, for captured tests, the
egress capture checks clean. A test in the known-issues file fails as a known
failure only when it misses the figure checks its entry names and nothing else.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CAPTURED = {"drops", "jumbo", "regress", "loop_traffic"}
CHECK_NAMES = re.compile(r"^[a-z][a-z0-9_]*(,[a-z][a-z0-9_]*)*$")
RESULT = re.compile(r"^RESULT (\S+): (ended normally|stopped by the watchdog), (\d+) other errors, "
                    r"figure checks: (.*), missed: (.*)$")
SIMULATOR_ERROR = re.compile(r"%(Error|Fatal)")


def load_known(path):
    """Entries by key, each with the figure checks it excuses and its reasons."""
    known = {}
    if not path or not os.path.exists(path):
        return known
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or not CHECK_NAMES.match(fields[1]):
            sys.exit(f"run_tests: {path} line {number} names no figure check: {line[:80]}")
        checks, reasons = known.setdefault(fields[0], (set(), []))
        checks.update(fields[1].split(","))
        reasons.append(fields[2])
    return known


def parse_result(text, test):
    """Ending, other errors, figure checks made and missed, or None without a result line."""
    for line in text:
        match = RESULT.match(line.strip())
        if match and match.group(1) == test:
            made = set(match.group(4).split()) - {"none"}
            missed = set(match.group(5).split()) - {"none"}
            return match.group(2) == "ended normally", int(match.group(3)), made, missed
    return None


def run_one(job, args):
    build, test = job.split(":")
    folder = os.path.join(args.out, build)
    binary = os.path.join(folder, "Vtb_top")
    log = os.path.join(folder, f"{test}.log")
    cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}", f"+TEST={test}",
           f"+CASES={args.cases}"]
    prefix = os.path.join(folder, test)
    if test in CAPTURED:
        cmd.append(f"+CAPTURE={prefix}")
    start = time.time()
    if not os.path.exists(binary):
        return job, False, f"no simulator at {binary}", 0.0, [], None
    with open(log, "w") as f:
        try:
            rc = subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT,
                                timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return job, False, f"wall-clock limit of {args.timeout} s", time.time() - start, [], None
    text = open(log).read().splitlines()
    figures = [line for line in text if line.startswith("FIGURE")]
    passed = any(line.strip() == f"TEST {test} PASSED" for line in text)
    detail = next((line for line in text if line.startswith(f"TEST {test}")), "no result line")
    result = parse_result(text, test)

    # Treat a nonzero exit or a simulator error as a design assertion, never a figure miss
    stopped = [line.strip() for line in text if SIMULATOR_ERROR.search(line)]
    if rc != 0 or stopped:
        passed, result = False, None
        detail = "; ".join([detail] + ([f"exit code {rc}"] if rc else []) + stopped[:2])
    if passed and test in CAPTURED:
        check = subprocess.run([sys.executable, args.checker, prefix + "_ingress.pcap",
                                prefix + "_egress.pcap"], capture_output=True, text=True)
        with open(log, "a") as f:
            f.write(check.stdout + check.stderr)
        if check.returncode != 0:
            passed, result, detail = False, None, "egress capture check failed"
        else:
            detail += ", " + check.stdout.strip().splitlines()[-1]
    if not passed:
        errors = [line for line in text if "ERROR" in line or "MISS" in line][:3]
        detail = "; ".join([detail] + errors)
    return job, passed, detail, time.time() - start, figures, result


def known_verdict(result, excused):
    """Reason a listed test's failure is more than the misses its entry excuses, or None."""
    if result is None:
        return "no result line or the simulator stopped"
    ended, others, made, missed = result
    if not ended:
        return "did not end normally"
    if others:
        return f"{others} errors beside the figure checks"
    if not missed:
        return "failed with no figure check missed"
    if excused - made:
        return f"listed for {','.join(sorted(excused - made))}, which the test does not check"
    if missed - excused:
        return f"missed {','.join(sorted(missed - excused))}, which the list does not name"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("jobs", nargs="+", help="BUILD:TEST")
    parser.add_argument("--out", default="build/tb")
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--checker", default=os.path.join(os.path.dirname(__file__),
                                                          "check_egress.py"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("-j", "--jobs-parallel", type=int, default=2)
    args = parser.parse_args()

    known = load_known(args.known)
    passed = failed = known_failed = 0
    start = time.time()
    print(f"run_tests: {len(args.jobs)} tests, seed {args.seed}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs_parallel) as pool:
        futures = [pool.submit(run_one, job, args) for job in args.jobs]
        for future in concurrent.futures.as_completed(futures):
            job, ok, detail, seconds, figures, result = future.result()
            test = job.split(":")[1]
            listed = [key for key in (f"{job}@{args.seed}", f"{test}@{args.seed}", job, test) if key in known]
            for line in figures:
                print(f"  {job}: {line}", flush=True)
            if ok:
                passed += 1
                status = "PASS"
                if listed:
                    status = "PASS (listed as a known issue, remove it from the list)"
            elif listed:
                excused, reasons = known[listed[0]]
                reason = known_verdict(result, excused)
                if reason is None:
                    known_failed += 1
                    status = f"KNOWN FAILURE (missed {','.join(sorted(result[3]))}: {reasons[0]})"
                else:
                    failed += 1
                    status = f"FAIL (listed for {','.join(sorted(excused))}, but {reason})"
            else:
                failed += 1
                status = "FAIL"
            print(f"{status:5} {job} in {seconds:.1f} s: {detail}", flush=True)
    print(f"run_tests: {known_failed} known failures, wall time {time.time() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
