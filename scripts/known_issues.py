#!/usr/bin/env python3
"""List the checks named as known failures in doc/known_issues.rst.

An entry is a ``kind/name`` literal (units/NAME, top/NAME, formal/NAME, sim/NAME) in the
first cell of a table row, and mutant/ID for a surviving mutant row. A name that only appears in running text is not an
entry, so a passing mention cannot hide a failure.
"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT = ROOT / "doc" / "known_issues.rst"
ENTRY = re.compile(r"``([a-z]+)/([\w.-]+)``")
ROW_START = re.compile(r"^(\s*)\*\s+-\s+(.*)$")
CELL_START = re.compile(r"^\s*-\s")


def entries(path=DEFAULT):
    """Return the set of 'kind/name' entries; a missing file has none."""
    try:
        lines = Path(path).read_text(encoding="utf-8").splitlines()
    except OSError:
        return set()
    found = set()
    index = 0
    while index < len(lines):
        match = ROW_START.match(lines[index])
        index += 1
        if not match:
            continue

        # Gather the first cell, which may run over several lines
        cell = [match.group(2)]
        indent = len(match.group(1))
        while index < len(lines):
            line = lines[index]
            if not line.strip() or CELL_START.match(line) or ROW_START.match(line):
                break
            if len(line) - len(line.lstrip()) <= indent:
                break
            cell.append(line.strip())
            index += 1
        for kind, name in ENTRY.findall(" ".join(cell)):
            found.add(f"{kind}/{name}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--file", default=str(DEFAULT), help="known issues document")
    parser.add_argument("--kind", help="list only the names of this kind, one a line")
    parser.add_argument("--has", metavar="KIND/NAME", help="exit 0 when listed, 1 when not")
    arguments = parser.parse_args()
    listed = entries(arguments.file)
    if arguments.has:
        sys.exit(0 if arguments.has in listed else 1)
    for entry in sorted(listed):
        kind, name = entry.split("/", 1)
        if arguments.kind is None:
            print(entry)
        elif kind == arguments.kind:
            print(name)


if __name__ == "__main__":
    main()
