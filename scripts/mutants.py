#!/usr/bin/env python3
"""Mutation testing of the unit RTL."""

import argparse
import concurrent.futures
import hashlib
import os
import queue
import random
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
READY = ROOT / "dv" / "mutants" / "ready.txt"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "kind", "operator", "file", "line", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2
WATCHDOG = re.compile(r"\bwatchdog\b", re.IGNORECASE)
CHECK_FAILED = re.compile(r"\bERROR\b|\bFAIL(ED)?\b|%Error|Assertion failed")
# A build stopped by the machine rather than by its code, such as a compiler killed for memory
BUILD_STOPPED = re.compile(
    r"Killed signal terminated program|internal compiler error: (Killed|Segmentation fault)|"
    r"virtual memory exhausted|[Cc]annot allocate memory|[Oo]ut of memory|std::bad_alloc|"
    r"Error 137|^Killed\b|: Killed\b|\d Killed\b",
    re.MULTILINE,
)
# Verdicts that load can give, so the row runs once more alone at the end with the full limit
RETRIED = ("timed-out", "build-stopped", "watchdog")

# Peak resident memory of a test build, for the gate that holds builds back. The largest
# single compile job peaks near 0.4 GiB, and a whole build of two jobs, summed over its
# processes, near 1.2 GiB for seq and 1.75 GiB for csyn. Half the machine is left to the
# proofs and the assertion run, which run beside the mutants in CI.
GIB = 1 << 30
BUILD_MEMORY_BASE = 0.3 * GIB
BUILD_MEMORY_JOB = 0.75 * GIB
BUILD_MEMORY_SHARE = 0.5
MEMORY_RESERVE = 2 * GIB

# Share of the faults per unit, as (control, datapath). The read path holds the
# first 30 rows; the write-path units add three each once their tests pass.
SHARES = {
    "ing": (2, 1),
    "dtd": (2, 1),
    "buf": (1, 2),
    "csyn": (1, 2),
    "kes": (1, 2),
    "chf": (1, 2),
    "row": (1, 2),
    "seq": (2, 1),
    "out": (2, 1),
    "csr": (2, 1),
    "enc": (1, 2),
    "fmt": (2, 1),
}
MIN_LOGIC_LINES = 50

CONTROL_NAMES = re.compile(
    r"(state|valid|ready|count|cnt|ptr|pointer|busy|done|start|last|full|empty|pending|"
    r"head|tail|phase|active|fire|stall|grant|req|ack|enable|credit|level|wait|turn|"
    r"first|open|close|flag|mode|\bsel\b|select|idle|load|take|hold|step)",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|typedef|import|module|endmodule|"
    r"parameter|localparam|genvar|function|endfunction|task|endtask|interface|modport|"
    r"for\b|`|end\b|endcase|begin|default\s*:?\s*begin|else\s*begin|\}|\)|\(|case)"
)
SKIP_WORDS = re.compile(r"\b(assert|assume|cover|property|sequence|disable|initial|final)\b|\$")
NUMBER = re.compile(r"(?<![\w'$.\[])(\d+)?'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$.\[])(\d+)(?![\w'])")


def log(message):
    print(message, flush=True)


# Source reading

def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def logic_lines(path):
    count = 0
    for raw in path.read_text().splitlines():
        text = strip_comment(raw).strip()
        if text and not text.startswith("/*") and not text.startswith("*"):
            count += 1
    return count


def unit_files(unit):
    folder = ROOT / "rtl" / unit
    return sorted(path for path in folder.glob("*.sv") if not re.search(r"checker|bind", path.name))


def condition_span(text):
    """Return the start and end of the parenthesised condition after 'if', or None."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return start, index + 1
    return None


def scan_lines(path):
    """Yield (line number, text, in reset branch) for statement lines outside assertions."""
    depth = 0
    reset_depth = None
    reset_next = False
    skip_depth = 0
    in_block_comment = False
    in_property = False
    in_enum = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in text:
            head, tail = text.split("/*", 1)
            if "*/" not in tail:
                in_block_comment = True
            text = head
        code = strip_comment(text)
        stripped = code.strip()

        # Leave out simulation-only regions and assertion bodies
        if re.match(r"`(ifndef|ifdef)\s+(SYNTHESIS|VERILATOR|FORMAL)", stripped) or "translate_off" in raw:
            skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif") or "translate_on" in raw:
                skip_depth -= 1
            continue
        if re.search(r"\b(property|sequence)\b", stripped) and not re.search(r"\bend(property|sequence)\b", stripped):
            in_property = True
        if in_property:
            if re.search(r"\bend(property|sequence)\b", stripped) or stripped.endswith(";"):
                in_property = False
            continue

        in_reset = reset_depth is not None or reset_next
        if reset_next and stripped:
            reset_next = False
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        depth -= closes
        if reset_depth is not None and depth <= reset_depth:
            reset_depth = None
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code) or re.search(r"\bif\s*\(\s*rst_n\s*==\s*1'b0\s*\)", code):
            if opens:
                reset_depth = depth
            else:
                reset_next = True
        depth += opens
        if re.search(r"\benum\b", stripped) and "}" not in stripped:
            in_enum = True
            continue
        if in_enum:
            in_enum = "}" not in stripped
            continue
        if stripped:
            yield number, raw, in_reset


# Fault operators, each returning the new line or None

def op_negate_condition(text, in_reset):
    span = condition_span(text)
    if not span or in_reset:
        return None
    start, end = span
    inner = text[start + 1 : end - 1].strip()
    if "rst_n" in inner:
        return None
    return text[:start] + "(!(" + inner + "))" + text[end:]


def op_and_or(text, in_reset):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def op_eq_ne(text, in_reset):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", text)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return text[: match.start()] + swapped + text[match.end() :]


def op_constant(text, in_reset):
    # skip constants inside selects, which would change widths
    masked = re.sub(r"\[[^\]]*\]", lambda match: " " * len(match.group(0)), text)
    for match in NUMBER.finditer(masked):
        if match.group(5) is not None:
            value = int(match.group(5))
            return text[: match.start()] + str(value + 1) + text[match.end() :]
        width, signed, base, digits = match.group(1), match.group(2), match.group(3).lower(), match.group(4)
        radix = {"d": 10, "h": 16, "b": 2}[base]
        try:
            value = int(digits.replace("_", ""), radix)
        except ValueError:
            continue
        limit = (1 << int(width)) if width else None
        value = value + 1 if limit is None or value + 1 < limit else value - 1
        digits_new = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        literal = f"{width or ''}'{signed}{base}{digits_new}"
        return text[: match.start()] + literal + text[match.end() :]
    return None


def op_drop_xor_term(text, in_reset):
    operand = r"~?(\([^()]*\)|[\w.]+(\([^()]*\))?(\[[^\]]*\])*)"
    match = re.search(r"\s*\^\s*" + operand, text)
    if not match or "^=" in text:
        return None
    return text[: match.start()] + text[match.end() :]


def op_invert_reset(text, in_reset):
    if not in_reset:
        return None
    match = re.search(r"(<=|=)\s*([^;]+);", text)
    if not match:
        return None
    value = match.group(2).strip()
    if value == "'0":
        new_value = "'1"
    elif value == "'1":
        new_value = "'0"
    elif re.fullmatch(r"(\d+)?'[sS]?[dDhHbB][0-9a-fA-F_]+|\d+", value):
        new_value = f"~({value})"
    else:
        return None
    return text[: match.start(2)] + new_value + text[match.end(2) :]


def op_stuck_handshake(text, in_reset):
    if in_reset:
        return None
    match = re.match(r"(\s*(assign\s+)?([\w.\[\]]*(valid|ready)[\w\[\]]*)\s*(<=|=)\s*)([^;]+);", text)
    if not match:
        return None
    if match.group(6).strip() in ("1'b1", "'1"):
        return None
    return match.group(1) + "1'b1;" + text[match.end() :]


def op_relational(text, in_reset):
    span = condition_span(text)
    if not span:
        return None
    start, end = span
    condition = text[start:end]
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", condition)
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    condition = condition[: match.start()] + swap + condition[match.end() :]
    return text[:start] + condition + text[end:]


def op_flip_bit(text, in_reset):
    if in_reset:
        return None
    match = re.match(r"(\s*(assign\s+)?[\w.\[\]:+\-]+\s*(<=|=)\s*)([^;]+);", text)
    if not match or "if" in text or "?" in match.group(4) or match.group(4).lstrip().startswith("'{"):
        return None
    return match.group(1) + "(" + match.group(4).strip() + ") ^ 1'b1;" + text[match.end() :]


CONTROL_OPERATORS = {
    "negate-condition": op_negate_condition,
    "and-or": op_and_or,
    "eq-ne": op_eq_ne,
    "constant-off-by-one": op_constant,
    "invert-reset": op_invert_reset,
    "stuck-handshake": op_stuck_handshake,
    "relational-boundary": op_relational,
}
DATAPATH_OPERATORS = {
    "drop-xor-term": op_drop_xor_term,
    "constant-off-by-one": op_constant,
    "eq-ne": op_eq_ne,
    "and-or": op_and_or,
    "flip-bit": op_flip_bit,
}


def classify(text, in_reset):
    code = strip_comment(text)
    if in_reset or re.search(r"\b(if|case|unique|priority)\b", code):
        return "control"
    target = re.split(r"<=|=", code, maxsplit=1)[0]
    if CONTROL_NAMES.search(target):
        return "control"
    return "datapath"


def candidates(path):
    """Yield (line, kind, text, applicable operators) for the mutable lines of one file."""
    for number, raw, in_reset in scan_lines(path):
        code = strip_comment(raw)
        stripped = code.strip()
        if not stripped or SKIP_LINE.match(stripped) or SKIP_WORDS.search(stripped):
            continue
        if not re.search(r"<=|=|\bif\s*\(", stripped):
            continue
        kind = classify(code, in_reset)
        operators = CONTROL_OPERATORS if kind == "control" else DATAPATH_OPERATORS
        usable = {}
        for name, operator in operators.items():
            mutated = operator(code, in_reset)
            if mutated is not None and mutated.strip() != stripped:
                usable[name] = mutated
        if usable:
            yield number, kind, raw, usable


# Table

def read_table():
    header, rows = [], []
    if not TABLE.exists():
        return header, rows
    for line in TABLE.read_text().splitlines():
        if line.startswith("#"):
            header.append(line)
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = list(header)
    lines.append("\t".join(COLUMNS))
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    TABLE.write_text("\n".join(lines) + "\n")


def ready_units():
    if not READY.exists():
        return []
    units = []
    for line in READY.read_text().splitlines():
        word = line.split("#", 1)[0].strip()
        if word:
            units.append(word)
    return units


def unit_test(unit):
    """The unit's own test, or the unit test that builds its RTL."""
    own = ROOT / "dv" / "unit" / unit / "tb.f"
    if own.exists():
        return f"test-unit-{unit}"
    for tb_list in sorted((ROOT / "dv" / "unit").glob("*/tb.f")):
        if f"rtl/{unit}/" in tb_list.read_text():
            return f"test-unit-{tb_list.parent.name}"
    return None


# Drawing

def seeded_stream(seed, path):
    """Write a byte stream for shuf --random-source, fixed by the seed."""
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(items, seed, label):
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random-{seed}-{label}.bin"
    seeded_stream(f"{seed}:{label}", source)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    source.unlink()
    return [line for line in result.stdout.splitlines() if line]


def changed_lines(base):
    """Map each RTL file to the line numbers added or changed since the base revision."""
    result = subprocess.run(
        ["git", "diff", "--unified=0", "--no-color", base, "--", "rtl"],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    lines = {}
    current = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            name = text[4:]
            current = name[2:] if name.startswith("b/") else None
            continue
        match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and current:
            first = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            lines.setdefault(current, set()).update(range(first, first + count))
    return lines


def draw(arguments):
    header, rows = read_table()
    if not header:
        header = [
            "# Mutants: deliberate one-line bugs, planted in the unit RTL to test the tests.",
            "# scripts/mutants.py run applies each to a copy of the tree, never to the product.",
            "# A row leaves only if its mutant does not build or its line is gone; later draws only add rows.",
        ]
    taken_units = {row["unit"] for row in rows}
    taken_lines = {(row["file"], row["old"]) for row in rows}
    # Never reuse the number of a row that left the table
    retired = [int(number) for line in header for number in re.findall(r"\bM(\d+)\b", line)]
    next_id = 1 + max([int(row["id"][1:]) for row in rows] + retired, default=0)
    units = arguments.units or list(SHARES)
    changed = changed_lines(arguments.changed_since) if arguments.changed_since else None
    added = []
    for unit in units:
        if unit not in SHARES:
            log(f"draw: {unit} is not a unit with a share")
            continue
        if unit in taken_units and not arguments.again and changed is None:
            log(f"draw: {unit} already has rows, skipped")
            continue
        files = unit_files(unit)
        size = sum(logic_lines(path) for path in files)
        if size <= MIN_LOGIC_LINES:
            log(f"draw: {unit} has {size} lines of logic, too few, skipped")
            continue
        test = unit_test(unit)
        if test is None:
            log(f"draw: {unit} has no unit test yet, skipped")
            continue

        # Pool the mutable lines by kind
        pools = {"control": {}, "datapath": {}}
        for path in files:
            relative = path.relative_to(ROOT).as_posix()
            for number, kind, raw, usable in candidates(path):
                if (relative, raw.strip()) in taken_lines:
                    continue
                if changed is not None and number not in changed.get(relative, set()):
                    continue
                pools[kind][f"{relative}:{number}"] = (raw, usable)

        if not any(pools.values()):
            log(f"draw: {unit} has no changed line to draw from, skipped")
            continue

        # Draw each share with a seeded shuf
        control_share, datapath_share = SHARES[unit]
        wanted = {"control": control_share, "datapath": datapath_share}
        picks = {}
        for kind in ("control", "datapath"):
            order = shuffled(sorted(pools[kind]), arguments.seed, f"{unit}-{kind}")
            picks[kind] = order[: wanted[kind]]
        for kind, other in (("control", "datapath"), ("datapath", "control")):
            short = wanted[kind] - len(picks[kind])
            if short > 0:
                spare = [key for key in shuffled(sorted(pools[other]), arguments.seed, f"{unit}-{other}")
                         if key not in picks[other]]
                log(f"draw: {unit} has {short} {kind} lines too few, taking {other} lines")
                picks[other] += spare[:short]

        for kind in ("control", "datapath"):
            for key in picks[kind]:
                relative, number = key.rsplit(":", 1)
                raw, usable = pools[kind][key]
                chooser = random.Random(f"{arguments.seed}:{key}")
                specific = sorted(name for name in usable if name != "flip-bit")
                operator = chooser.choice(specific or sorted(usable))
                indent = raw[: len(raw) - len(raw.lstrip())]
                new = usable[operator].strip()
                row = {
                    "id": f"M{next_id:02d}",
                    "unit": unit,
                    "kind": kind,
                    "operator": operator,
                    "file": relative,
                    "line": number,
                    "old": raw.strip(),
                    "new": new,
                    "test": test,
                    "waiver": "",
                }
                assert indent + new != raw
                next_id += 1
                rows.append(row)
                added.append(row)
                log(f"draw: {row['id']} {unit} {kind} {operator} {relative}:{number}")
        scope = f", lines changed since {arguments.changed_since}" if changed is not None else ""
        header.append(f"# draw seed {arguments.seed}: {unit}{scope}, shuf --random-source from the seed")

    if added and not arguments.dry_run:
        write_table(header, rows)
    log(f"draw: {len(added)} rows {'would be ' if arguments.dry_run else ''}added, {len(rows)} in the table")


# Running

def locate(row, root):
    """Find the row's line in a tree: the recorded line, else the nearest line with that text."""
    path = root / row["file"]
    if not path.exists():
        return None, None
    lines = path.read_text().splitlines(keepends=True)
    recorded = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if strip_comment(text).strip() == strip_comment(row["old"]).strip()]
    if not matches:
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return lines, None
    return lines, min(matches, key=lambda index: abs(index - recorded))


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    subprocess.run(
        ["rsync", "-a", "--exclude", "/build", "--exclude", "/.git", f"{ROOT}/", f"{target}/"],
        check=True,
    )


def build_env():
    """Share compiled objects between the trees when ccache is installed."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        env["CCACHE_BASEDIR"] = str(WORK)
        env["CCACHE_NOHASHDIR"] = "1"
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return env


# Selected builds

SELECT = "sam_mutant_pkg::selected"
SELECT_PACKAGE = """package sam_mutant_pkg;
  function automatic int read_selected();
    int value = 0;
    void'($value$plusargs("mutant=%d", value));
    return value;
  endfunction
  int selected = read_selected();
endpackage
"""


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def assignment_at(code, begin):
    """Index and length of the first assignment operator outside brackets from begin, or None."""
    depth = 0
    for index in range(begin, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            if code.startswith("<=", index) and code[index - 1] != "<":
                return index, 2
            if char == "=" and code[index - 1] not in "=!<>" and not code.startswith("==", index):
                return index, 1
    return None


def selectable_spans(code):
    """Yield the spans of a line that a selected change may replace whole: the inside of the if
    condition, the right-hand side of the assignment, then each parenthesised group, innermost
    first."""
    span = condition_span(code)
    after = 0
    if span:
        yield span[0] + 1, span[1] - 1
        after = span[1]
    found = assignment_at(code, after)
    end = code.rfind(";")
    if found and end > found[0]:
        yield found[0] + found[1], end
    opens = []
    groups = []
    for index, char in enumerate(code):
        if char == "(":
            opens.append(index)
        elif char == ")" and opens:
            start = opens.pop()
            groups.append((index - start, start + 1, index))
    for _, start, stop in sorted(groups):
        yield start, stop


def selected_line(old, new, select):
    """The old line with the new line's change taken only while the select holds, or None.

    The change must lie inside one balanced span that both lines share the text around.
    """
    old_code = strip_comment(old).strip()
    new_code = strip_comment(new).strip()
    for start, end in selectable_spans(old_code):
        tail = len(old_code) - end
        if new_code[:start] != old_code[:start] or new_code[len(new_code) - tail:] != old_code[end:]:
            continue
        old_part = old_code[start:end].strip()
        new_part = new_code[start:len(new_code) - tail].strip()
        if not old_part or not new_part or not balanced(old_part) or not balanced(new_part):
            continue
        head = old_code[:start]
        space = " " if head.endswith("=") else ""
        return f"{head}{space}({SELECT} == {select}) ? ({new_part}) : ({old_part}){old_code[end:]}"
    return None


class Slots:
    """One copy of the tree per worker, kept for the whole run.

    Each row changes one line in its worker's copy and puts it back afterwards. The copies keep
    their builds, and ccache then compiles again only the generated files that the row changed.
    """

    def __init__(self, count):
        self.free = queue.Queue()
        for index in range(count):
            tree = WORK / f"slot-{index}"
            copy_tree(tree)
            self.free.put(tree)

    def take(self):
        return self.free.get()

    def give(self, tree):
        self.free.put(tree)


def memory_figure(name):
    """One figure of /proc/meminfo in bytes, or None where there is none."""
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith(name + ":"):
                return int(line.split()[1]) * 1024
    except OSError:
        pass
    return None


class BuildGate:
    """Hold test builds back while memory is short.

    At most limit builds run at once, and a build starts beside others only while the machine
    has the build's peak and a reserve available. A build always starts when none runs.
    """

    def __init__(self, jobs, parallel):
        self.need = BUILD_MEMORY_BASE + jobs * BUILD_MEMORY_JOB
        total = memory_figure("MemTotal")
        self.limit = parallel if total is None else max(1, min(parallel, int(total * BUILD_MEMORY_SHARE // self.need)))
        self.running = 0
        self.held = 0
        self.condition = threading.Condition()

    def room(self):
        if self.running == 0:
            return True
        if self.running >= self.limit:
            return False
        available = memory_figure("MemAvailable")
        return available is None or available >= self.need + MEMORY_RESERVE

    def __enter__(self):
        with self.condition:
            if not self.room():
                self.held += 1
            while not self.room():
                self.condition.wait(timeout=2)
            self.running += 1
        return self

    def __exit__(self, *_):
        with self.condition:
            self.running -= 1
            self.condition.notify_all()


def run_step(command, timeout):
    """Run one make step; returns the exit code, the output, the CPU seconds and whether it timed out."""
    # Run in a session of its own, so that a time-out ends the simulator too. The process is
    # reaped with wait4, which gives the CPU time of the step.
    process = subprocess.Popen(
        command,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
        env=build_env(),
    )
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(max(1.0, timeout), stop)
    timer.start()
    output = process.stdout.read()
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    return os.waitstatus_to_exitcode(status), output, usage.ru_utime + usage.ru_stime, expired.is_set()


def run_verdict(code, output, expired):
    if expired:
        return "timed-out"
    if code == 0:
        return "passed"
    # A hang caught only by the watchdog is no kill, a check that failed before it is one
    hang = WATCHDOG.search(output)
    if hang and not CHECK_FAILED.search(output, 0, hang.start()):
        return "watchdog"
    return "failed"


def make_command(tree, jobs, cxx_opt, extra=()):
    command = ["make", "-C", str(tree), "--no-print-directory", f"JOBS={jobs}", "SEED=1", *extra]
    if cxx_opt:
        command.append(f"MUTANT_CXX_OPT={cxx_opt}")
    return command


def run_test(tree, test, jobs, timeout, cxx_opt, gate, extra=()):
    """Build and run one test in a tree; returns a verdict, wall and CPU seconds and the output tail.

    The limit counts from the start of the build, and the time the build waits for memory is
    not counted.
    """
    unit = test.removeprefix("test-unit-")
    unit_dir = tree / "build" / "mutant" / unit
    (unit_dir / "Vtb").unlink(missing_ok=True)
    make = make_command(tree, jobs, cxx_opt, extra)

    # Build
    with gate:
        start = time.time()
        code, output, cpu, expired = run_step(make + [f"mutant-build-{unit}"], timeout)
    seconds = time.time() - start
    if expired:
        return "timed-out", seconds, cpu, "stopped at the limit while building"
    if code != 0 or not (unit_dir / "Vtb").exists():
        log_path = unit_dir / "build.log"
        build_log = log_path.read_text(errors="replace") if log_path.exists() else ""
        stopped = BUILD_STOPPED.search(output) or BUILD_STOPPED.search(build_log)
        tail = "\n".join(output.splitlines()[-12:])
        return ("build-stopped" if stopped else "no-build"), seconds, cpu, tail

    # Run
    code, run_output, run_cpu, expired = run_step(make + [f"mutant-run-{unit}"], timeout - seconds)
    output += run_output
    cpu += run_cpu
    seconds = time.time() - start
    tail = "\n".join(output.splitlines()[-6:])
    return run_verdict(code, run_output, expired), seconds, cpu, tail


def line_frame(lines, index):
    original = lines[index]
    indent = original[: len(original) - len(original.lstrip())]
    ending = "\n" if original.endswith("\n") else ""
    return indent, ending


def run_mutant(slots, row, jobs, timeout, keep, cxx_opt, gate):
    """Build one row's mutant on its own and run its test."""
    tree = slots.take()
    try:
        lines, index = locate(row, tree)
        if index is None:
            return row, "gone", 0.0, 0.0, ""
        path = tree / row["file"]
        original_text = path.read_text()
        indent, ending = line_frame(lines, index)
        lines[index] = indent + row["new"] + ending
        path.write_text("".join(lines))
        try:
            outcome, seconds, cpu, tail = run_test(tree, row["test"], jobs, timeout, cxx_opt, gate)
            if keep:
                kept = WORK / row["id"]
                if kept.exists():
                    shutil.rmtree(kept)
                shutil.copytree(tree, kept, symlinks=True)
        finally:
            path.write_text(original_text)
    finally:
        slots.give(tree)
    verdict = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    return row, verdict, seconds, cpu, tail


def select_number(row):
    return int(row["id"].lstrip("M"))


def plan_selected(rows):
    """Split a test's rows into those that one selected build holds and those built one by one.

    Returns the edits of the selected build, as {file: {line index: text}}, and the two lists.
    """
    edits = {}
    held, alone = [], []
    for row in rows:
        lines, index = locate(row, ROOT)
        file_edits = edits.setdefault(row["file"], {})
        if index is None:
            alone.append(row)
            continue

        # Join the lines that follow while the change needs them, such as a condition or a
        # right-hand side that goes on, and leave the joined lines empty to keep the numbering
        text = None
        span = 0
        old_text, new_text = strip_comment(lines[index]).strip(), row["new"]
        while text is None and span < 8 and index + span < len(lines):
            if span:
                following = strip_comment(lines[index + span]).strip()
                old_text += " " + following
                new_text += " " + following
            text = selected_line(old_text, new_text, select_number(row))
            span += 1
        taken = range(index, index + span)
        if text is None or any(line in file_edits for line in taken):
            alone.append(row)
            continue
        indent, ending = line_frame(lines, index)
        file_edits[index] = indent + text.strip() + ending
        for line in taken[1:]:
            file_edits[line] = "\n"
        held.append(row)
    return {name: lines for name, lines in edits.items() if lines}, held, alone


def run_baseline(slots, test, jobs, timeout, cxx_opt, gate, edits=None):
    """Run a test on the product, or on its selected build with no row selected.

    A selected build holds every row of the test that it can, each behind its own select value,
    and is copied out so that the rows run from it without a build of their own.
    """
    tree = slots.take()
    originals = {}
    extra = ()
    try:
        if edits:
            package = tree / "build" / "mutant" / "sam_mutant_pkg.sv"
            package.parent.mkdir(parents=True, exist_ok=True)
            package.write_text(SELECT_PACKAGE)
            extra = ("MUTANT_VL_FILES=build/mutant/sam_mutant_pkg.sv",)
            for name, changes in edits.items():
                path = tree / name
                originals[path] = path.read_text()
                lines = originals[path].splitlines(keepends=True)
                for index, text in changes.items():
                    lines[index] = text
                path.write_text("".join(lines))
        try:
            outcome, seconds, cpu, tail = run_test(tree, test, jobs, timeout, cxx_opt, gate, extra)
            if edits and outcome == "passed":
                unit = test.removeprefix("test-unit-")
                target = WORK / "selected" / unit
                target.mkdir(parents=True, exist_ok=True)
                shutil.copy2(tree / "build" / "mutant" / unit / "Vtb", target / "Vtb")
        finally:
            for path, text in originals.items():
                path.write_text(text)
    finally:
        slots.give(tree)
    return test, outcome, seconds, cpu, tail


def run_selected(row, timeout, cxx_opt):
    """Run a row's test on the selected build with the row selected."""
    unit = row["test"].removeprefix("test-unit-")
    folder = WORK / "selected" / unit
    extra = (f"MUTANT_RUN_DIR={folder}", f"MUTANT_RUN_FLAGS=+mutant={select_number(row)}")
    start = time.time()
    code, output, cpu, expired = run_step(make_command(ROOT, 1, cxx_opt, extra) + [f"mutant-run-{unit}"], timeout)
    seconds = time.time() - start
    outcome = run_verdict(code, output, expired)
    verdict = {"passed": "survived", "failed": "killed"}.get(outcome, outcome)
    return row, verdict, seconds, cpu, "\n".join(output.splitlines()[-6:])


def known_issue(name):
    """True when doc/known_issues.rst lists the check as a known failure."""
    result = subprocess.run(
        [sys.executable, str(ROOT / "scripts" / "known_issues.py"), "--has", name],
        capture_output=True,
    )
    return result.returncode == 0


def judge(rows, selected, results, failing_tests, first_verdicts):
    """Return the reasons that fail the run, then a line for each row that fails it."""
    problems = []
    unwaived = [row["id"] for row in selected if not row["waiver"] and results[row["id"]] != "killed"]
    listed = [row_id for row_id in unwaived if results[row_id] == "survived" and known_issue(f"mutant/{row_id}")]
    if listed:
        log("mutants: survivors listed as known issues: " + " ".join(listed))
    unwaived = [row_id for row_id in unwaived if row_id not in listed]
    if unwaived:
        problems.append("not killed and not waived: " + " ".join(unwaived))
    stale = [row["id"] for row in selected if row["waiver"] and results[row["id"]] != "survived"]
    if stale:
        problems.append("waived but not a plain survivor, check the waiver: " + " ".join(stale))
    waivers = [row["id"] for row in rows if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers, at most {MAX_WAIVERS}: " + " ".join(waivers))
    broken = [row["id"] for row in selected if results[row["id"]] in ("no-build", "gone")]
    if broken:
        problems.append("rows that do not build or whose line is gone (prune them): " + " ".join(broken))
    if failing_tests:
        problems.append("tests failing without a mutant: " + " ".join(sorted(failing_tests)))

    # Name each failing row with its verdicts
    named = set(unwaived) | set(stale) | set(broken)
    for row in selected:
        if row["id"] not in named:
            continue
        verdict = results[row["id"]]
        first = first_verdicts.get(row["id"])
        again = f", {first} at the first attempt and {verdict} alone" if first else ""
        problems.append(f"{row['id']} not killed: {verdict}{again}, {row['unit']} {row['operator']} "
                        f"{row['file']}:{row['line']}, {row['test']}")
    return problems


def run(arguments):
    started = time.time()
    _, rows = read_table()
    ready = ready_units()
    selected = [row for row in rows if row["unit"] in ready]
    if arguments.ids:
        selected = [row for row in rows if row["id"] in arguments.ids]
    log(f"mutants: units ready: {' '.join(ready) or 'none'}; {len(selected)} of {len(rows)} rows to run")
    if not selected:
        return 0
    WORK.mkdir(parents=True, exist_ok=True)
    parallel = max(1, arguments.parallel)
    jobs = max(1, arguments.jobs)
    busy = 0.0
    gate = BuildGate(jobs, parallel)
    log(f"mutants: {parallel} workers, {jobs} compile jobs each, at most {gate.limit} builds at once "
        f"({gate.need / GIB:.1f} GiB each)")
    slots = Slots(parallel)

    # Plan one selected build per test, unless every row is to build on its own
    tests = sorted({row["test"] for row in selected})
    plans = {}
    for test in tests:
        rows_of_test = [row for row in selected if row["test"] == test]
        if arguments.plain or arguments.keep:
            plans[test] = ({}, [], rows_of_test)
        else:
            plans[test] = plan_selected(rows_of_test)
        edits, held, alone = plans[test]
        log(f"mutants: {test}: {len(held)} of {len(held) + len(alone)} rows in one selected build"
            + (f" ({' '.join(row['id'] for row in alone)})" if alone and held else ""))

    # Each test must pass first, on its selected build with no row selected or on the product,
    # and its time sets the limit of its rows. The baselines go first. A test's rows are ready
    # once its baseline has passed, and a free worker takes the ready row of the slowest test, so
    # no worker waits for the slowest baseline and the long runs do not come last.
    failing_tests = set()
    results = {}
    first_verdicts = {}
    retries = []
    baseline_tries = {}
    queue = [(float("inf"), index, "baseline", name) for index, name in enumerate(tests)]
    order = len(queue)
    done = 0

    def report(row, verdict, seconds, cpu, tail, attempt):
        waiver = f" (waived: {row['waiver']})" if row["waiver"] and verdict != "killed" else ""
        log(f"mutant {row['id']} {row['unit']} {row['operator']} {row['file']}:{row['line']}{attempt}: "
            f"{verdict} ({seconds:.0f} s, {cpu:.0f} s CPU, {done} done at {time.time() - started:.0f} s)"
            f"{waiver}")
        if verdict in ("no-build", "build-stopped", "watchdog", "timed-out") and (arguments.verbose or attempt):
            log(tail)

    def start(pool, role, item):
        if role == "baseline":
            edits = plans[item][0]
            return pool.submit(run_baseline, slots, item, jobs, arguments.timeout, arguments.cxx_opt, gate, edits)
        row, limit = item
        if role == "selected":
            return pool.submit(run_selected, row, limit, arguments.cxx_opt)
        return pool.submit(run_mutant, slots, row, jobs, limit, arguments.keep, arguments.cxx_opt, gate)

    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        running = {}
        while queue or running:
            while queue and len(running) < parallel:
                queue.sort(key=lambda task: (-task[0], task[1]))
                _, _, role, item = queue.pop(0)
                running[start(pool, role, item)] = role
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                role = running.pop(future)
                if role == "baseline":
                    test, outcome, seconds, cpu, tail = future.result()
                    edits, held, alone = plans[test]
                    busy += seconds
                    kind = "selected build" if edits else "product"
                    baseline_tries[test] = baseline_tries.get(test, 0) + 1
                    log(f"mutants: baseline {test} on the {kind}: {outcome} ({seconds:.0f} s, {cpu:.0f} s CPU)")
                    if outcome in RETRIED and baseline_tries[test] == 1:
                        log(tail)
                        log(f"mutants: baseline {test} runs once more")
                        queue.append((float("inf"), -1, "baseline", test))
                        continue
                    if outcome != "passed" and edits:
                        # Build every row on its own when the selected build fails
                        log(tail)
                        log(f"mutants: the selected build of {test} did not pass, its rows build on their own")
                        plans[test] = ({}, [], held + alone)
                        baseline_tries[test] = 0
                        queue.append((float("inf"), -1, "baseline", test))
                        continue
                    if outcome != "passed":
                        failing_tests.add(test)
                        log(tail)
                        continue
                    limit = min(arguments.timeout, max(arguments.min_timeout, arguments.timeout_factor * seconds))
                    for row in selected:
                        if row["test"] == test:
                            queue.append((seconds, order, "selected" if row in held else "mutant", (row, limit)))
                            order += 1
                    continue
                row, verdict, seconds, cpu, tail = future.result()
                busy += seconds
                if verdict in RETRIED:
                    first_verdicts[row["id"]] = verdict
                    retries.append((role, row))
                    report(row, verdict, seconds, cpu, tail, ", first attempt")
                    log(f"mutant {row['id']} runs again alone at the end, with the full limit of "
                        f"{arguments.timeout:.0f} s")
                    continue
                done += 1
                results[row["id"]] = verdict
                report(row, verdict, seconds, cpu, tail, "")

    # Run each row that timed out, was stopped by the watchdog or whose build was stopped once
    # more, with no other row beside it, and keep its second verdict
    for role, row in retries:
        if role == "selected":
            row, verdict, seconds, cpu, tail = run_selected(row, arguments.timeout, arguments.cxx_opt)
        else:
            row, verdict, seconds, cpu, tail = run_mutant(
                slots, row, jobs, arguments.timeout, arguments.keep, arguments.cxx_opt, gate)
        busy += seconds
        done += 1
        results[row["id"]] = verdict
        report(row, verdict, seconds, cpu, tail, ", again alone")
    for row in selected:
        if row["test"] in failing_tests:
            results[row["id"]] = "baseline-fails"

    # Record and judge
    record = WORK / "results.tsv"
    with open(record, "w") as handle:
        for row in selected:
            handle.write(f"{row['id']}\t{results[row['id']]}\t{first_verdicts.get(row['id'], '')}\n")
    counts = {}
    for verdict in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items()))
    waived = [row["id"] for row in selected if row["waiver"] and results[row["id"]] == "survived"]
    log(f"mutants: {summary} of {len(selected)}; {len(waived)} survivors waived; "
        f"{len(retries)} rows run again alone")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    log(f"mutants: {time.time() - started:.0f} s wall clock, {busy:.0f} s of test time and "
        f"{usage.ru_utime + usage.ru_stime:.0f} s of CPU time on {parallel} workers of {jobs} jobs; "
        f"{gate.held} builds held back for memory")
    problems = judge(rows, selected, results, failing_tests, first_verdicts)
    for problem in problems:
        log(f"mutants: {problem}")
    log("mutants: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


def apply(arguments):
    """Write one row's mutated file, for a proof of equivalence beside the product."""
    _, rows = read_table()
    row = next((row for row in rows if row["id"] == arguments.id), None)
    if row is None:
        log(f"apply: no row {arguments.id}")
        return 1
    lines, index = locate(row, ROOT)
    if index is None:
        log(f"apply: {row['id']} line gone from {row['file']}")
        return 1
    original = lines[index]
    indent = original[: len(original) - len(original.lstrip())]
    lines[index] = indent + row["new"] + ("\n" if original.endswith("\n") else "")
    out = Path(arguments.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("".join(lines))
    log(f"apply: {row['id']} {row['file']}:{index + 1} written to {out}")
    return 0


def prune(arguments):
    """Drop rows whose line is gone, and rows that the last run found not to build."""
    header, rows = read_table()
    no_build = set()
    record = WORK / "results.tsv"
    if record.exists():
        for line in record.read_text().splitlines():
            identifier, verdict = line.split("\t")[:2]
            if verdict == "no-build":
                no_build.add(identifier)
    kept = []
    for row in rows:
        _, index = locate(row, ROOT)
        if index is None:
            log(f"prune: {row['id']} line gone from {row['file']}")
        elif row["id"] in no_build:
            log(f"prune: {row['id']} does not build")
        else:
            kept.append(row)
    if len(kept) != len(rows):
        write_table(header, kept)
    log(f"prune: {len(rows) - len(kept)} rows removed, {len(kept)} kept")


def show(arguments):
    _, rows = read_table()
    ready = set(ready_units())
    for row in rows:
        _, index = locate(row, ROOT)
        where = f"line {index + 1}" if index is not None else "line gone"
        mark = "ready" if row["unit"] in ready else "waiting"
        log(f"{row['id']} {row['unit']:5} {row['kind']:8} {row['operator']:20} {row['file']} {where} ({mark})")
        log(f"    - {row['old']}")
        log(f"    + {row['new']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for units that have none")
    draw_parser.add_argument("units", nargs="*")
    draw_parser.add_argument("--seed", type=int, default=20)
    draw_parser.add_argument("--again", action="store_true", help="draw a unit that already has rows")
    draw_parser.add_argument("--dry-run", action="store_true", help="print the draw, leave the table")
    draw_parser.add_argument("--changed-since", metavar="REV",
                             help="draw only from lines added or changed since REV, also in units with rows")
    run_parser = commands.add_parser("run", help="run the rows of the ready units")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--parallel", type=int, default=os.cpu_count() or 2, help="mutants at once")
    run_parser.add_argument("--jobs", type=int, default=2, help="compile jobs of each test build")
    run_parser.add_argument("--timeout", type=float, default=1200, help="most wall-clock seconds per test")
    run_parser.add_argument("--min-timeout", type=float, default=300, help="least wall-clock seconds per test")
    run_parser.add_argument("--timeout-factor", type=float, default=4,
                            help="limit of a mutant's test as a multiple of its baseline time")
    run_parser.add_argument("--cxx-opt", help="C++ optimization of the test builds, as make variables "
                            "(MUTANT_CXX_OPT of the Makefile by default)")
    run_parser.add_argument("--keep", action="store_true", help="keep the mutated trees (builds every row on its own)")
    run_parser.add_argument("--plain", action="store_true", help="build every row on its own, with no selected build")
    run_parser.add_argument("--verbose", action="store_true")
    apply_parser = commands.add_parser("apply", help="write one row's mutated file")
    apply_parser.add_argument("id")
    apply_parser.add_argument("out")
    commands.add_parser("prune", help="drop rows that do not build or whose line is gone")
    commands.add_parser("show", help="list the rows and where their lines are")
    arguments = parser.parse_args()
    handlers = {"draw": draw, "run": run, "apply": apply, "prune": prune, "show": show}
    sys.exit(handlers[arguments.command](arguments) or 0)


if __name__ == "__main__":
    main()
