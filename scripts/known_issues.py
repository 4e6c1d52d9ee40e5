#!/usr/bin/env python3
"""Read the known failures of doc/known_issues.rst and judge a failed test's log against them.

An entry is a ``kind/name`` literal (units/NAME, top/NAME, sim/NAME, formal/NAME, mutant/ID) in
the first cell of a table row. A name that only appears in running text is not an entry, so a
passing mention cannot hide a failure. A test's entry names its failing checks in the second cell,
each as a literal that matches the whole failure message, with * for any text. A failed test is
excused only when its log closes with its verdict line, every failure behind that verdict is
printed, and each printed failure matches a named check.
"""

import argparse
import fnmatch
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DEFAULT = ROOT / "doc" / "known_issues.rst"
ENTRY = re.compile(r"``([a-z]+)/([\w.-]+)``")
LITERAL = re.compile(r"``(.+?)``")
ROW_START = re.compile(r"^(\s*)\*\s+-\s+(.*)$")
CELL_START = re.compile(r"^(\s*)-\s+(.*)$")

# failure lines of the top-level testbench, the bound checkers and the unit testbenches
FAILURE = re.compile(r"^\[\d+\] FAIL (.*)$|^ASSERTION at time \d+: (.*)$|^\S+: ERROR cycle \d+: (.*)$")
VERDICT = re.compile(r"^\S+: \d+ passed, (\d+) failed$")
NEVER_EXCUSED = re.compile(r"not printed|watchdog|stopped after the limit|Segmentation fault|core dumped|Killed")


def rows(lines):
    """Yield the cells of each list-table row, each cell as one line of text."""
    index = 0
    while index < len(lines):
        match = ROW_START.match(lines[index])
        index += 1
        if not match:
            continue
        indent = len(match.group(1))
        cells = [[match.group(2)]]
        while index < len(lines):
            line = lines[index]
            if ROW_START.match(line) or (line.strip() and len(line) - len(line.lstrip()) <= indent):
                break
            cell = CELL_START.match(line)
            if cell and len(cell.group(1)) == indent + 2:
                cells.append([cell.group(2)])
            elif line.strip():
                cells[-1].append(line.strip())
            index += 1
        yield [" ".join(cell) for cell in cells]


def entries(path=DEFAULT):
    """Return {'kind/name': [named checks]}; a missing file has none."""
    try:
        lines = Path(path).read_text(encoding="utf-8").splitlines()
    except OSError:
        return {}
    found = {}
    for cells in rows(lines):
        names = ENTRY.findall(cells[0])
        checks = LITERAL.findall(cells[1]) if len(cells) > 1 else []
        for kind, name in names:
            found[f"{kind}/{name}"] = checks if kind != "mutant" else []
    return found


def unexcused(checks, text):
    """Return why a failed log is not excused by the named checks, or None when it is."""
    if not checks or any(not check.replace("*", "").strip() for check in checks):
        return "the entry names no failing check, or one of nothing but *"
    lines = text.splitlines()
    verdicts = [int(match.group(1)) for match in map(VERDICT.match, lines) if match]
    if not verdicts or verdicts[-1] == 0:
        return "no failing verdict line, so the test did not end by its own checks"
    for line in lines:
        if NEVER_EXCUSED.search(line):
            return f"'{line.strip()}'"
    failures = [next(group for group in match.groups() if group is not None)
                for match in map(FAILURE.match, lines) if match]
    if len(failures) != sum(verdicts):
        return f"{len(failures)} failure lines for {sum(verdicts)} failures in the verdicts"
    for failure in failures:
        if not any(fnmatch.fnmatchcase(failure, check) for check in checks):
            return f"failure not named in the entry: '{failure}'"
    return None


def excuse(listed, name, logs):
    """Return why the failure of a listed test in these logs is not excused, or None when it is."""
    if name not in listed:
        return "not listed"
    if not logs:
        return "no log given"
    try:
        text = "".join(Path(log).read_text(encoding="utf-8", errors="replace") for log in logs)
    except OSError as error:
        return f"no log {error.filename}"
    return unexcused(listed[name], text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--file", default=str(DEFAULT), help="known issues document")
    parser.add_argument("--kind", help="list only the names of this kind, one a line")
    parser.add_argument("--has", metavar="KIND/NAME", help="exit 0 when listed, 1 when not")
    parser.add_argument("--excuses", nargs="+", metavar=("KIND/NAME", "LOG"),
                        help="exit 0 when the entry names every failure of the logs, 1 when not")
    arguments = parser.parse_args()
    listed = entries(arguments.file)
    if arguments.has:
        sys.exit(0 if arguments.has in listed else 1)
    if arguments.excuses:
        reason = excuse(listed, arguments.excuses[0], arguments.excuses[1:])
        if reason:
            print(f"{arguments.excuses[0]}: not excused, {reason}")
        sys.exit(1 if reason else 0)
    for entry in sorted(listed):
        kind, name = entry.split("/", 1)
        if arguments.kind is None:
            print(entry)
        elif kind == arguments.kind:
            print(name)


if __name__ == "__main__":
    main()
