#!/usr/bin/env python3
"""Draw the mutant table: RTL lines picked once with shuf, one fault each."""
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED_FILE = ROOT / "dv" / "mutants" / "draw_seed.txt"
PER_KIND = 15

# Units and the test that runs against each unit's mutants
UNITS = {
    "ingress": "unit-ingress",
    "admit": "unit-admit",
    "bufmgr": "unit-bufmgr",
    "reorder": "unit-reorder",
    "qmgr": "unit-qmgr",
    "sched": "unit-sched",
    "egress": "unit-egress",
    "csr": "unit-csr",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<=(?!=)", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1(?![\w')])", "+ 2"),
    (r"- 1(?![\w')])", "- 2"),
    (r"(?<![\w'])1'b1\b", "1'b0"),
    (r"(?<![\w'])1'b0\b", "1'b1"),
    (r"(?<![+\w(])\+(?![+\d])", "-"),
    (r"(?<![=!<>])!(?!=)", ""),
    (r"~", ""),
]

# A nonblocking assignment at the start of a statement is not an operator
ASSIGN = re.compile(r"^(\s*[\w.\[\]:+\-' ]+?\s*)<=")
RESET = re.compile(r"\brst_ni\b")
CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|full|empty|afull|done|en|slot|stall|"
                     r"grant|req|pop|push|last|first|hit|match|eligible|commit)\w*\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|"
                  r"logic|end|begin|else\s*$|\.|\)|\()")


def operator_text(code):
    """Return the line with a leading nonblocking assignment masked out."""
    match = ASSIGN.match(code)
    if match:
        return code[:match.end() - 2] + "  " + code[match.end():]
    return code


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            text = path.read_text().splitlines()
            in_assert = False
            for number, line in enumerate(text, 1):
                code = line.split("//")[0]
                if "GK_ASSERT" in code or "GK_COVER" in code or "`ifndef SYNTHESIS" in code:
                    continue
                if not code.strip() or SKIP.match(code) or RESET.search(code):
                    continue
                if mutate(line) is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((unit, str(path.relative_to(ROOT)), number, kind, line))
    return rows


def mutate(line):
    code, sep, comment = line.partition("//")
    masked = operator_text(code)
    for op, new in OPERATORS:
        match = re.search(op, masked)
        if match:
            mutated = code[:match.start()] + new + code[match.end():]
            return mutated + sep + comment
    return None


def shuf(items, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    Path("/tmp/gk_mutant_seed").write_bytes(source)
    listing = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/gk_mutant_seed"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def read_table():
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def add_rows(seed, dry_run):
    """Draw the rows that bring each kind back to its share of the first draw.

    Every row after the first draw replaced one gone row of its kind, so a kind needs as many new
    rows as it has fewer than PER_KIND rows whose line is still in the tree. Gone rows stay in the
    table and are never drawn for twice.
    """
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import run  # pylint: disable=import-outside-toplevel

    table = read_table()
    commits = run.drawn_commits()
    if not commits:
        print("draw: git blame of the table failed, so gone rows cannot be told from moved ones")
        return 1

    # Find the rows whose line is gone
    gone = {r["id"] for r in table if run.locate(ROOT, r, commits.get(r["id"])) is None}
    for row in table:
        if row["id"] in gone:
            print(f"draw: row {row['id']} ({row['kind']}, {row['file']}) is gone")

    # Draw each kind's shortfall from lines no row has used
    taken = {(r["unit"], r["old"]) for r in table}
    rows = [r for r in candidates() if (r[0], r[4].strip()) not in taken]
    keyed = {f"{r[1]}:{r[2]}": r for r in rows}
    round_number = sum(1 for r in table if int(r["id"]) > 2 * PER_KIND) + 1
    added = []
    for kind in ("control", "data"):
        live = sum(1 for r in table if r["kind"] == kind and r["id"] not in gone)
        need = max(PER_KIND - live, 0)
        print(f"draw: {live} {kind} rows in the tree, {need} to draw")
        if not need:
            continue
        keys = [k for k, r in keyed.items() if r[3] == kind]
        for key in shuf(keys, need, f"{seed}-add{round_number}-{kind}"):
            unit, path, number, kind_, line = keyed[key]
            new = mutate(line)
            added.append([len(table) + len(added) + 1, unit, path, number, kind_, line.strip(),
                          new.strip() if new else "", UNITS[unit]])

    # Report, and write only outside a dry run
    for row in added:
        print(f"draw: row {row[0]} ({row[4]}) at {row[2]}:{row[3]}: {row[5]} -> {row[6]}")
    if dry_run:
        print(f"draw: dry run, {TABLE.relative_to(ROOT)} left unchanged")
        return 0
    if not added:
        print("draw: nothing to add")
        return 0
    with TABLE.open("a", newline="") as handle:
        csv.writer(handle, delimiter="\t", lineterminator="\n").writerows(added)
    print(f"draw: added {len(added)} rows to {TABLE.relative_to(ROOT)}")
    return 0


def main():
    if TABLE.exists():
        if sys.argv[1:2] == ["--add"] and sys.argv[2:] in ([], ["--dry-run"]):
            return add_rows(SEED_FILE.read_text().strip(), sys.argv[2:] == ["--dry-run"])
        print(f"{TABLE.name} exists; the draw is done once and rows are only added "
              "(--add, --add --dry-run)")
        return 1
    seed = SEED_FILE.read_text().strip()
    rows = candidates()
    keyed = {f"{r[1]}:{r[2]}": r for r in rows}
    table = []
    for kind in ("control", "data"):
        keys = [k for k, r in keyed.items() if r[3] == kind]
        print(f"draw: {len(keys)} {kind} lines")
        for key in shuf(keys, PER_KIND, f"{seed}-{kind}"):
            unit, path, number, kind_, line = keyed[key]
            new = mutate(line)
            table.append([len(table) + 1, unit, path, number, kind_, line.strip(),
                          new.strip() if new else "", UNITS[unit]])
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs (mutants): each row is applied to a copy of the tree, "
                     "never to the product, and must be caught by its test\n")
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "kind", "old", "new", "test"])
        writer.writerows(table)
    print(f"draw: wrote {len(table)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
