#!/usr/bin/env python3
# Merge and check RTL coverage

import argparse
import collections
import functools
import glob
import os
import re
import subprocess
import sys

import known_issues

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
POINT = re.compile(r"C '(.*)' (\d+)$")


def say(text):
    print(f"coverage: {text}", flush=True)


def is_rtl(path):
    if not path.startswith("rtl/") or not path.endswith(".sv"):
        return False
    if path.startswith("rtl/ram/models/"):
        return False
    return not re.search(r"_(checker|bind)\.sv$", path)


@functools.lru_cache(maxsize=None)
def source_lines(path):
    try:
        with open(os.path.join(ROOT, path), encoding="utf-8") as source:
            return source.read().split("\n")
    except OSError:
        return []


def source_line(path, line):
    lines = source_lines(path)
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def lines_of(span):
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def tool(arguments, errors):
    try:
        result = subprocess.run(arguments, capture_output=True, text=True)
    except OSError as error:
        errors.append(f"{arguments[0]} cannot run: {error}")
        return False
    if result.returncode != 0:
        errors.append(f"{' '.join(arguments[:2])} failed: {result.stderr.strip()[-400:]}")
    return result.returncode == 0


# Read the waivers as "path:line | text on that line | reason", or path:first-last for a range
def read_waivers(path, errors):
    waivers = []
    if not os.path.exists(path):
        errors.append(f"no waiver file {path}")
        return waivers
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", parts[0])
            if len(parts) != 3 or not match or not all(parts):
                errors.append(f"{path}:{number}: expected 'path:line | text | reason'")
                continue
            file, first = match.group(1), int(match.group(2))
            if parts[1] not in source_line(file, first):
                errors.append(f"{path}:{number}: {file}:{first} no longer reads '{parts[1]}'")
                continue
            waivers.append((file, first, int(match.group(3) or first)))
    return waivers


def waiver_of(waivers, path, line):
    for index, (file, first, last) in enumerate(waivers):
        if file == path and first <= line <= last:
            return index
    return None


# Keep the runs that passed, with file names made relative to the repository
def collect_runs(options, errors, notes):
    data_dir = os.path.join(options.build, "data")
    merge_dir = os.path.join(options.build, "merge")
    os.makedirs(merge_dir, exist_ok=True)
    for stale in os.listdir(merge_dir):
        os.remove(os.path.join(merge_dir, stale))
    known = known_issues.entries(options.known)

    merged = []
    owners = {}
    passed = 0
    for run in options.runs:
        kind, name = run.split("-", 1)
        label = f"{'units' if kind == 'unit' else 'top'}/{name}"
        stem = os.path.join(data_dir, run)
        if not os.path.exists(stem + ".rc"):
            errors.append(f"{label} did not run, see its build log")
            continue

        # A test that runs twice leaves its first run as RUN.PART.rc and RUN.PART.dat
        parts = sorted(path[:-3] for path in glob.glob(glob.escape(stem) + ".*.rc"))
        statuses = []
        for part in parts + [stem]:
            with open(part + ".rc") as code:
                statuses.append(code.read().strip())
        status = next((status for status in statuses if status != "0"), "0")
        if status != "0":
            text = f"{label} failed (exit {status}) and is not counted"
            reason = known_issues.excuse(known, label, [part + ".log" for part in parts + [stem]])
            if reason is None:
                notes.append(text + ", listed known issue")
            else:
                errors.append(text + f" ({reason}), see {os.path.relpath(stem)}.log")
            continue
        missing = [part for part in parts + [stem] if not os.path.exists(part + ".dat")]
        if missing:
            errors.append(f"{label} passed but wrote no coverage data ({os.path.relpath(missing[0])}.dat)")
            continue
        for part in parts + [stem]:
            target = os.path.join(merge_dir, os.path.basename(part) + ".dat")
            with open(part + ".dat", encoding="utf-8", errors="replace") as data, open(target, "w") as out:
                for text in data:
                    out.write(re.sub(r"\x01f\x02([^\x01']*)",
                                     lambda match: "\x01f\x02" + os.path.normpath(match.group(1)), text))
            merged.append(target)
            owners[target] = label
        passed += 1
    say(f"{passed} of {len(options.runs)} runs passed and are merged ({len(merged)} data files)")
    return merged, owners


# Sum each point over instances, so a statement counts once however often its module is placed
def read_points(merged):
    points = collections.Counter()
    cover = collections.Counter()
    with open(merged, encoding="utf-8", errors="replace") as data:
        for text in data:
            match = POINT.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            path, line, kind = fields.get("f", ""), int(fields.get("l", "0")), fields.get("t", "")
            if kind in ("line", "branch"):
                if is_rtl(path):
                    key = (path, line, fields.get("n", ""), kind, fields.get("o", ""), fields.get("S", ""))
                    points[key] += int(match.group(2))
            elif path.startswith(("dv/", "rtl/")):
                name = fields.get("o") if kind == "user" else fields.get("h", "")
                cover[(path, line, f"{kind} {name}")] += int(match.group(2))
    return points, cover


# Name the runs that hit each functional cover point
def cover_runs(owners):
    runs = collections.defaultdict(set)
    for path, label in owners.items():
        with open(path, encoding="utf-8", errors="replace") as data:
            for text in data:
                if "\x01t\x02line" in text or "\x01t\x02branch" in text:
                    continue
                match = POINT.match(text.rstrip("\n"))
                if not match or match.group(2) == "0":
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                path_name, kind = fields.get("f", ""), fields.get("t", "")
                if path_name.startswith(("dv/", "rtl/")):
                    name = fields.get("o") if kind == "user" else fields.get("h", "")
                    runs[(path_name, int(fields.get("l", "0")), f"{kind} {name}")].add(label)
    return runs


# A line is covered when every point that spans it was hit, so the innermost branch decides
def tally(points, waived):
    files = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    spans = collections.defaultdict(list)
    for (path, _, _, kind, _, span), count in points.items():
        for line in lines_of(span):
            spans[(path, line)].append(count)
        if kind == "branch":
            files[path][2] += count > 0
            files[path][3] += 1
    for (path, _), counts in spans.items():
        files[path][0] += min(counts) > 0
        files[path][1] += 1
    for path, count in waived.items():
        files[path][4] = count
    for folder, _, names in os.walk("rtl"):
        for name in names:
            path = os.path.join(folder, name)
            if is_rtl(path):
                files.setdefault(path, [0] * 5)
    return files


def row(name, figures):
    return (f"{name:40} {figures[0]:5}/{figures[1]:<5}{percent(figures[0], figures[1])} "
            f"{figures[2]:5}/{figures[3]:<5}{percent(figures[2], figures[3])} {figures[4]:6}")


def write_report(files, points, cover, waivers, errors, runs):
    header = f"{'':40} {'lines':>17} {'branches':>17} {'waived':>6}"
    report = ["RTL file" + header[8:]]
    units = collections.defaultdict(lambda: [0] * 5)
    for path, figures in sorted(files.items()):
        units[path.split("/")[1]] = [a + b for a, b in zip(units[path.split("/")[1]], figures)]
        report.append(row(path, figures) if any(figures) else f"{path:40} {'no points':>17}")
    total = [sum(column) for column in zip(*units.values())]

    # sum per unit
    report += ["", "unit" + header[4:]]
    report += [row(unit, figures) for unit, figures in sorted(units.items()) if any(figures)]
    report.append(row("all RTL", total))

    # list what was missed
    report += ["", "uncovered points"]
    for path, line, _, kind, name, _ in sorted(key for key, count in points.items() if count == 0):
        report.append(f"  {path}:{line} {kind} {name}: {source_line(path, line)[:60]}")

    # list the functional cover points
    report.append("")
    if not cover:
        report.append("functional cover points: none in the testbench, the checkers or the RTL")
    else:
        report.append("functional cover points (hits)")
    missed = []
    for (path, line, name), count in sorted(cover.items()):
        waived = count == 0 and waiver_of(waivers, path, line) is not None
        report.append(f"  {path}:{line} {name}: {count}{' (waived)' if waived else ''}")
        if count == 0 and not waived:
            missed.append(f"{name} ({path}:{line})")
            errors.append(f"cover point {name} was never hit ({path}:{line})")

    # name the cover points that no run hit
    report += ["", f"functional cover points not hit: {len(missed)} of {len(cover)}"]
    report += [f"  {point}" for point in missed]

    # A test that hits a point alone must keep hitting it when it is shortened
    alone = sorted((sorted(runs[key])[0], key) for key, count in cover.items()
                   if count > 0 and len(runs.get(key, ())) == 1)
    report += ["", f"functional cover points hit by one run only: {len(alone)}"]
    report += [f"  {run}: {name} ({path}:{line})" for run, (path, line, name) in alone]
    return report, total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("runs", nargs="+")
    options = parser.parse_args()
    os.chdir(ROOT)
    errors = []
    notes = []

    # merge with verilator_coverage
    inputs, owners = collect_runs(options, errors, notes)
    merged = os.path.join(options.build, "coverage.dat")
    annotated = os.path.join(options.build, "annotated")
    if not inputs:
        errors.append("no coverage data")
        return finish(errors, notes)
    if not tool(["verilator_coverage", "--write", merged] + inputs, errors):
        return finish(errors, notes)
    tool(["verilator_coverage", "--annotate", annotated, merged], errors)
    points, cover = read_points(merged)

    # drop the waived points
    waivers = read_waivers(options.waivers, errors)
    used = set()
    waived = collections.Counter()
    for key in list(points):
        index = waiver_of(waivers, key[0], key[1])
        if index is not None:
            used.add(index)
            waived[key[0]] += 1
            del points[key]
    # count the waivers of cover points as used
    for path, line, _ in cover:
        index = waiver_of(waivers, path, line)
        if index is not None:
            used.add(index)
    for index, (file, first, last) in enumerate(waivers):
        if index not in used:
            lines = f"{first}-{last}" if last > first else f"{first}"
            notes.append(f"waiver {file}:{lines} matches no point")

    # report per file and unit
    report, total = write_report(tally(points, waived), points, cover, waivers, errors,
                                 cover_runs(owners))
    with open(os.path.join(options.build, "report.txt"), "w") as out:
        out.write("\n".join(report) + "\n")
    print("\n".join(report), flush=True)
    say(f"report in {os.path.relpath(options.build)}/report.txt, "
        f"annotated sources in {os.path.relpath(annotated)}")

    # check the goal
    for name, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        rate = 100.0 * hit / count if count else 0.0
        say(f"RTL {name} coverage {rate:.1f}% ({hit}/{count}), goal {options.goal:g}%")
        if rate < options.goal:
            errors.append(f"{name} coverage {rate:.1f}% is below {options.goal:g}%")
    return finish(errors, notes)


def finish(errors, notes):
    for note in notes:
        say(note)
    for error in errors:
        say("FAIL: " + error)
    say("failed" if errors else "passed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
