#!/usr/bin/env python3
"""Flatten .f file lists for the synthesis flow."""
import argparse
import sys
from pathlib import Path


def expand(listing, files, incdirs):
    base = listing.parent
    for number, raw in enumerate(listing.read_text().splitlines(), 1):
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F") or line.startswith("-f"):
            expand((base / line[2:].strip()).resolve(), files, incdirs)
        elif line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                if folder:
                    incdirs.append(str((base / folder).resolve()))
        elif line.startswith(("+", "-")):
            sys.exit(f"flist: {listing}:{number}: option not supported: {line}")
        else:
            path = (base / line).resolve()
            if not path.is_file():
                sys.exit(f"flist: {listing}:{number}: missing file {path}")
            files.append(str(path))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["files", "incdirs"])
    parser.add_argument("lists", nargs="+", type=Path)
    args = parser.parse_args()

    files, incdirs = [], []
    for listing in args.lists:
        if not listing.is_file():
            sys.exit(f"flist: missing list {listing}")
        expand(listing.resolve(), files, incdirs)

    # Keep the first occurrence so packages stay ahead of their users
    chosen = files if args.kind == "files" else incdirs
    print(" ".join(dict.fromkeys(chosen)))


if __name__ == "__main__":
    main()
