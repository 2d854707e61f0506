#!/usr/bin/env python3
# Coverage report

import argparse
import collections
import glob
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
STATEMENT_ARMS = {"if", "else", "elsif", "case", "default", "block"}


def fail(message):
    print(f"coverage: FAIL, {message}", flush=True)
    sys.exit(1)


def source_path(name):
    path = os.path.normpath(name).replace(os.sep, "/")
    while path.startswith("../"):
        path = path[3:]
    if "/dv/cover/" in "/" + path:
        path = path[path.index("dv/cover/"):]
    return path if path.startswith(("rtl/", "dv/cover/")) else None


def parse_ranges(text, line):
    if not text:
        return []
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        fail(f"no coverage data in {path}")
    points = collections.defaultdict(int)
    details = {}
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path} line {number} not understood: {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                fail(f"{path} line {number} has no file, line or type")
            source = source_path(fields["f"])
            if source is None:
                continue
            kind = fields["t"]
            if source.startswith("dv/") and kind not in ("user", "covergroup"):
                continue

            # Fold the instances of one source point together; a covergroup bin is named by
            # its covergroup, coverpoint and bin
            if kind == "covergroup":
                kind = "user"
                name = fields.get("h", "")
            else:
                name = fields.get("o", "")
            key = (source, int(fields["l"]), fields.get("n", ""), kind, name)
            points[key] += int(match.group(2))
            details[key] = parse_ranges(fields.get("S", ""), int(fields["l"]))
    return points, details


# Find lines between `ifndef SYNTHESIS and its `else or `endif
def synthesis_off_lines(path):
    stack = []
    hidden = set()
    with open(path) as source:
        for number, text in enumerate(source, 1):
            words = text.split()
            directive = words[0] if words else ""
            if directive in ("`ifdef", "`ifndef"):
                synthesis = len(words) > 1 and words[1] == "SYNTHESIS"
                stack.append((directive, synthesis))
            elif directive == "`else" and stack:
                directive_open, synthesis = stack[-1]
                flipped = "`ifdef" if directive_open == "`ifndef" else "`ifndef"
                stack[-1] = (flipped, synthesis)
            elif directive == "`endif" and stack:
                stack.pop()
            if any(kind == "`ifndef" and synthesis for kind, synthesis in stack):
                hidden.add(number)
    return hidden


def read_exclusions(path):
    rules = {}
    entries = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("synthesis-off "):
                rules["synthesis-off"] = text.split(None, 1)[1]
                continue
            match = re.match(r'^(\S+)\s+"([^"]+)"\s+(\S.*)$', text)
            if not match:
                fail(f"{path} line {number} needs a file, a quoted line text and a reason")
            entries.append({"file": match.group(1), "anchor": match.group(2),
                            "reason": match.group(3), "where": f"{path}:{number}"})
    return rules, entries


def locate(entry):
    if not os.path.isfile(entry["file"]):
        fail(f"{entry['where']}: {entry['file']} does not exist")
    found = [number for number, text in enumerate(open(entry["file"]), 1)
             if entry["anchor"] in text]
    if len(found) != 1:
        fail(f"{entry['where']}: \"{entry['anchor']}\" matches {len(found)} lines "
             f"of {entry['file']}, it must match exactly one")
    return found[0]


def unit_of(source):
    return source.split("/")[1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})"


# Group uncovered lines into runs that skip only lines holding no statement
def runs(numbers, instrumented):
    groups = []
    for number in sorted(numbers):
        if groups and all(line not in instrumented for line in range(groups[-1][-1] + 1, number)):
            groups[-1].append(number)
        else:
            groups.append([number])
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file for the full list of uncovered lines and branches")
    parser.add_argument("--largest", type=int, default=5)
    args = parser.parse_args()

    points, details = read_points(args.data)
    if not points:
        fail(f"{args.data} holds no point in rtl/")
    rules, entries = read_exclusions(args.exclude)
    sources = sorted({key[0] for key in points if key[0].startswith("rtl/")})
    for source in sources:
        if not os.path.isfile(source):
            fail(f"{source} is in the data but not in the tree")

    # Name files whose logic no bench reached
    absent = []
    for source in sorted(glob.glob("rtl/*/*.sv")):
        if source not in sources and re.search(r"^\s*always", open(source).read(), re.M):
            absent.append(source)
            print(f"coverage: WARNING, {source} holds logic but is in no coverage data, "
                  "so it is missing from the figures")

    # Mark excluded points
    excluded = {}
    hidden = {}
    if "synthesis-off" in rules:
        hidden = {source: synthesis_off_lines(source) for source in sources}
    for key in points:
        if key[3] != "user" and key[1] in hidden.get(key[0], ()):
            excluded[key] = "synthesis-off"
    for entry in entries:
        line = locate(entry)
        matched = [key for key in points if key[0] == entry["file"] and key[1] == line]
        if not matched:
            fail(f"{entry['where']}: {entry['file']}:{line} carries no coverage point")
        for key in matched:
            excluded[key] = entry["where"]
            if points[key] and key[3] != "user":
                print(f"coverage: WARNING, excluded point {key[0]}:{key[1]} ({key[4]}) was hit "
                      f"{points[key]} times, check {entry['where']}")

    # Count lines, branches and cover points per unit
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = collections.defaultdict(list)
    missed_branches = collections.defaultdict(list)
    missed_covers = []
    dropped = collections.Counter()
    ignored = collections.Counter()
    for key, count in points.items():
        source, line, _, kind, comment = key
        if key in excluded:
            dropped[(unit_of(source), kind)] += 1
            continue
        if kind == "branch":
            tally = branches[unit_of(source)]
            tally[0] += count > 0
            tally[1] += 1
            if not count:
                missed_branches[source].append((line, comment))
        if kind == "user":
            covers[source].append((comment, line, count))
            if not count:
                missed_covers.append(f"{source}:{line} {comment}")
        if kind == "line" or (kind == "branch" and comment in STATEMENT_ARMS):
            held = details[key] or [line]
            for number in held:
                lines[source][number] = lines[source].get(number, False) or count > 0
        elif kind not in ("branch", "user"):
            ignored[kind] += 1

    for kind, number in sorted(ignored.items()):
        print(f"coverage: {number} points of type {kind} are not part of these figures")

    units = sorted({unit_of(source) for source in sources})
    unit_lines = {unit: [0, 0] for unit in units}
    for source, held in lines.items():
        tally = unit_lines[unit_of(source)]
        tally[0] += sum(held.values())
        tally[1] += len(held)

    # Print the table
    print(f"coverage: target {args.target:.0f}% of lines and of branches, "
          f"{len(entries)} listed exclusions plus synthesis-off blocks")
    print(f"{'unit':10} {'lines':>22} {'branches':>22} {'excluded':>10}")
    missed = [f"{len(absent)} files with no data"] if absent else []
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit in units:
        line_hit, line_all = unit_lines[unit]
        branch_hit, branch_all = branches[unit]
        for total, tally in ((total_lines, (line_hit, line_all)),
                             (total_branches, (branch_hit, branch_all))):
            total[0] += tally[0]
            total[1] += tally[1]
        marks = []
        if percent(line_hit, line_all) < args.target:
            marks.append("lines")
        if percent(branch_hit, branch_all) < args.target:
            marks.append("branches")
        if marks:
            missed.append(f"{unit} {' and '.join(marks)}")
        gone = sum(number for (name, _), number in dropped.items() if name == unit)
        print(f"{unit:10} {figure(line_hit, line_all):>22} {figure(branch_hit, branch_all):>22}"
              f" {gone:>10}{'  MISS' if marks else ''}")
    overall = [name for name, total in (("lines", total_lines), ("branches", total_branches))
               if percent(*total) < args.target]
    if overall:
        missed.append(f"overall {' and '.join(overall)}")
    print(f"{'overall':10} {figure(*total_lines):>22} {figure(*total_branches):>22}"
          f" {sum(dropped.values()):>10}{'  MISS' if overall else ''}")

    # List every cover point with its hit count; each must be hit
    hit = sum(1 for points_of in covers.values() for _, _, count in points_of if count)
    total = sum(len(points_of) for points_of in covers.values())
    print(f"coverage: cover points hit {hit} of {total}")
    for source in sorted(covers):
        for name, line, count in sorted(covers[source], key=lambda item: (item[1], item[0])):
            print(f"  {source}:{line} {name} {count}{'  MISS' if not count else ''}")
    if missed_covers:
        missed.append(f"{len(missed_covers)} cover points never hit")
    if not covers:
        missed.append("no cover point in the data")

    # Find the largest uncovered areas
    report = []
    print("coverage: largest uncovered areas per unit"
          + (f", full list in {args.uncovered}" if args.uncovered else ""))
    for unit in units:
        areas = []
        for source in sorted(s for s in lines if unit_of(s) == unit):
            held = lines[source]
            text = open(source).read().splitlines()
            for group in runs([n for n, hit in held.items() if not hit], held):
                size = sum(1 for n in group if n in held)
                first = text[group[0] - 1].strip()
                areas.append((size, source, group[0], group[-1], first))
        areas.sort(key=lambda area: (-area[0], area[1], area[2]))
        for size, source, first_line, last_line, first in areas[:args.largest]:
            print(f"  {unit:8} {source}:{first_line}-{last_line} {size} lines, {first[:60]}")
        report.append(f"== {unit}")
        for size, source, first_line, last_line, first in areas:
            report.append(f"lines {source}:{first_line}-{last_line} {size} lines, {first}")
        for source in sorted(s for s in missed_branches if unit_of(s) == unit):
            for line, comment in sorted(missed_branches[source]):
                report.append(f"branch {source}:{line} {comment} never taken")
    if args.uncovered:
        with open(args.uncovered, "w") as listing:
            listing.write("\n".join(report) + "\n")
            listing.write("== excluded points\n")
            for key, reason in sorted(excluded.items()):
                listing.write(f"{key[0]}:{key[1]} {key[3]} {key[4]} hit {points[key]}, {reason}\n")

    if missed:
        print(f"coverage: FAIL, {', '.join(missed)}")
        return 1
    print(f"coverage: every unit at or above {args.target:.0f}% of lines and branches, "
          f"every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
