#!/usr/bin/env python3
"""Top-level test runner.

A test passes when its log has "TEST <name> PASSED" and, for captured tests, the
egress capture checks clean. Tests in the known-issues file do not fail the suite.
"""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

CAPTURED = {"drops", "jumbo", "regress", "loop_traffic"}


def load_known(path):
    known = {}
    if path and os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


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
        return job, False, f"no simulator at {binary}", 0.0, []
    with open(log, "w") as f:
        try:
            rc = subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT,
                                timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return job, False, f"wall-clock limit of {args.timeout} s", time.time() - start, []
    text = open(log).read().splitlines()
    figures = [line for line in text if line.startswith("FIGURE")]
    passed = any(line.strip() == f"TEST {test} PASSED" for line in text)
    detail = next((line for line in text if line.startswith(f"TEST {test}")), "no result line")
    if rc != 0 and passed:
        passed, detail = False, f"exit code {rc}"
    if passed and test in CAPTURED:
        check = subprocess.run([sys.executable, args.checker, prefix + "_ingress.pcap",
                                prefix + "_egress.pcap"], capture_output=True, text=True)
        with open(log, "a") as f:
            f.write(check.stdout + check.stderr)
        if check.returncode != 0:
            passed, detail = False, "egress capture check failed"
        else:
            detail += ", " + check.stdout.strip().splitlines()[-1]
    if not passed:
        errors = [line for line in text if "ERROR" in line or "%Error" in line][:3]
        detail = "; ".join([detail] + errors)
    return job, passed, detail, time.time() - start, figures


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
            job, ok, detail, seconds, figures = future.result()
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
                known_failed += 1
                status = f"KNOWN FAILURE ({known[listed[0]]})"
            else:
                failed += 1
                status = "FAIL"
            print(f"{status:5} {job} in {seconds:.1f} s: {detail}", flush=True)
    print(f"run_tests: {known_failed} known failures, wall time {time.time() - start:.1f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
