#!/usr/bin/env python3
"""Concurrent assertions of the Poppy assertion run, from slang's elaborated design.

Reads the AST that ``slang --ast-json --ast-json-source-info`` wrote for the file
lists of the run, elaborated without --top so that every module that no other
module instantiates or binds becomes a top of its own. The instances under the
testbench top run in the simulation, the other tops are compiled but never run.

Lists every concurrent assertion (assert, assume) whose property uses one of
the sequence operators that Verilator does not check (``or``, ``within``, goto
repetition ``[->N]`` and nonconsecutive repetition ``[=N]``), with its file,
line, module, label and instance count under the testbench, and names every
module with concurrent assertions that is compiled but has no instance under
the testbench. Exits 1 when an assertion with such an operator has no instance
under the testbench, or when the AST cannot be read.
"""

import argparse
import json
import sys
from collections import defaultdict

# assertion-expression nodes of slang's AST: binary sequence and property
# operators, and the repetition of a simple sequence
OPERATORS = {"Or": "or", "Within": "within"}
REPETITIONS = {"GoTo": "[->N]", "Nonconsecutive": "[=N]"}


def symbol_name(reference):
    """'ADDRESS name' in slang's JSON, or None."""
    if not isinstance(reference, str) or " " not in reference:
        return None
    return reference.split(" ", 1)[1]


def operators_of(node, found):
    """Collect the operators in a property, named properties and sequences included."""
    if isinstance(node, dict):
        kind = node.get("kind")
        if kind == "Binary" and node.get("op") in OPERATORS:
            found.add(OPERATORS[node["op"]])
        repetition = node.get("repetition")
        if isinstance(repetition, dict) and repetition.get("kind") in REPETITIONS:
            found.add(REPETITIONS[repetition["kind"]])
        for value in node.values():
            operators_of(value, found)
    elif isinstance(node, list):
        for value in node:
            operators_of(value, found)


class Scan:
    def __init__(self, run_top):
        self.run_top = run_top
        # (file, line, module, label, assertion kind) -> operators, instance paths run and not run
        self.assertions = {}
        self.paths = defaultdict(lambda: {"run": [], "idle": []})
        self.modules_run = set()
        self.modules_idle = set()
        self.bodies = {}

    def gather(self, node):
        """Index every instance body by its address."""
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and "addr" in node:
                self.bodies[str(node["addr"])] = node
            for value in node.values():
                self.gather(value)
        elif isinstance(node, list):
            for value in node:
                self.gather(value)

    def walk(self, node, path, module, label, running):
        if isinstance(node, dict):
            if node.get("isUninstantiated"):
                return
            kind = node.get("kind")
            if kind == "Instance":
                body = node.get("body", {})
                if isinstance(body, str):
                    # slang writes a body shared by equal instances once, and its address elsewhere
                    body = self.bodies.get(body.split(" ", 1)[0], {})
                name = node.get("name", "")
                definition = symbol_name(body.get("definition")) or name
                (self.modules_run if running else self.modules_idle).add(definition)
                self.walk(body.get("members", []), f"{path}.{name}" if path else name, definition, None, running)
                return
            if kind in ("GenerateBlock", "GenerateBlockArray") and node.get("name"):
                self.walk(node.get("members", []), f"{path}.{node['name']}", module, label, running)
                return
            if kind == "Block" and symbol_name(node.get("block")):
                label = symbol_name(node.get("block"))
            if kind == "ConcurrentAssertion" and node.get("assertionKind") in ("Assert", "Assume"):
                found = set()
                operators_of(node.get("propertySpec"), found)
                key = (node.get("source_file_start", "?"), node.get("source_line_start", 0), module,
                       label or "(unnamed)", node["assertionKind"].lower())
                self.assertions[key] = found
                self.paths[key]["run" if running else "idle"].append(path)
                return
            for value in node.values():
                self.walk(value, path, module, label, running)
        elif isinstance(node, list):
            for value in node:
                self.walk(value, path, module, label, running)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ast", help="AST JSON written by slang")
    parser.add_argument("--top", default="tb", help="the top that the simulation runs")
    parser.add_argument("--table", help="write the operator assertions here, tab-separated")
    arguments = parser.parse_args()

    try:
        with open(arguments.ast, encoding="utf-8") as handle:
            design = json.load(handle)["design"]
    except (OSError, ValueError, KeyError) as error:
        print(f"scan: FAILED, cannot read {arguments.ast}: {error}")
        return 1

    scan = Scan(arguments.top)
    tops = [member for member in design.get("members", []) if member.get("kind") == "Instance"]
    if not any(top.get("name") == arguments.top for top in tops):
        print(f"scan: FAILED, no top {arguments.top} in the elaborated design")
        return 1
    scan.gather(design)
    for top in tops:
        scan.walk(top, "", None, None, top.get("name") == arguments.top)

    run = [key for key in scan.assertions if scan.paths[key]["run"]]
    instances = sum(len(scan.paths[key]["run"]) for key in run)
    modules = sorted({key[2] for key in run})
    print(f"scan: {len(run)} concurrent assertions in {len(modules)} modules run under {arguments.top}, "
          f"{instances} instances")

    # modules with assertions that are compiled but never run under the testbench
    idle = defaultdict(int)
    for key in scan.assertions:
        if not scan.paths[key]["run"]:
            idle[key[2]] += 1
    for module in sorted(idle):
        print(f"scan: compiled, not run under {arguments.top}: {module} ({idle[module]} assertions, "
              f"no instance or bind in the top-level hierarchy)")

    failed = 0
    rows = []
    for key in sorted(scan.assertions):
        operators = scan.assertions[key]
        if not operators:
            continue
        source, line, module, label, kind = key
        count = len(scan.paths[key]["run"])
        rows.append((source, line, module, label, " ".join(sorted(operators)), count))
        verdict = "run" if count else "NOT RUN"
        failed += 0 if count else 1
        print(f"scan: {source}:{line} {module}.{label} uses {', '.join(sorted(operators))}: "
              f"{verdict}, {count} instances under {arguments.top}")
    if not rows:
        print("scan: no assertion uses or, within, [->N] or [=N]")
    if arguments.table:
        with open(arguments.table, "w", encoding="utf-8") as handle:
            handle.write("file\tline\tmodule\tassertion\toperators\tinstances\n")
            for row in rows:
                handle.write("\t".join(str(field) for field in row) + "\n")
    if failed:
        print(f"scan: FAILED, {failed} assertions with these operators do not run under {arguments.top}")
        return 1
    print("scan: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
