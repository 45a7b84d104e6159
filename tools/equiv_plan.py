#!/usr/bin/env python3
"""Steps of the hierarchical equivalence chain."""

import argparse
import os
import re
import subprocess
import sys

CELL_LIBS = ("fakeram7_128x64", "fakeram7_2048x39")
MODULE = re.compile(r"^\s*module\s+([\w$]+)\s*[(;#]")
END = re.compile(r"^\s*endmodule\b")
PORT = re.compile(r"^\s*(?:input|output|inout)\b[^;]*?([\w$]+)\s*;")
INSTANCE = re.compile(r"^\s*([\w$]+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[\w$]+)\s*\(")


def fail(message):
    print(f"equivalence plan: {message}")
    print("0 passed, 1 failed")
    sys.exit(1)


def elaborate(top, file_list, out):
    """Write the design with its hierarchy, each set of parameters under the name that synthesis gives it."""
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms/asap7/lib/NLDM")
    source = os.path.join(out, f"{top}.sv")
    command = ["gatesyn", "elab", "--top", top, "--keep-hier", "-D", "KDB_MACROS"]
    for lib in CELL_LIBS:
        command += ["--lib", os.path.join(lib_dir, f"{lib}.lib")]
    command += ["-o", source, "-F", file_list]
    with open(os.path.join(out, "elab.log"), "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not os.path.isfile(source):
        with open(os.path.join(out, "elab.log")) as log:
            sys.stdout.write("".join(log.readlines()[-20:]))
        fail(f"elaboration of {top} failed with status {status}")
    with open(os.path.join(out, f"{top}.f"), "w") as handle:
        handle.write(os.path.abspath(source) + "\n")
    return source


def read_modules(source):
    """Children and port names of each module of the elaborated design."""
    children = {}
    ports = {}
    name = None
    with open(source) as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    children[name] = []
                    ports[name] = set()
                continue
            if END.match(line):
                name = None
                continue
            match = PORT.match(line)
            if match:
                ports[name].add(match.group(1))
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "inout", "wire",
                                                 "reg", "assign", "always", "initial"):
                children[name].append(match.group(1))
    return children, ports


def is_kept(module, kept):
    return any(module == name or module.startswith(name + "__") for name in kept)


def boxes_below(module, children, kept, seen=None):
    """Kept modules reached from a module through modules that are not kept."""
    seen = set() if seen is None else seen
    found = []
    for child in children.get(module, []):
        if child in seen or child not in children:
            continue
        seen.add(child)
        if is_kept(child, kept):
            found.append(child)
        else:
            found += boxes_below(child, children, kept, seen)
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("top")
    parser.add_argument("file_list")
    parser.add_argument("out")
    parser.add_argument("kept", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    print(f"equivalence plan: elaborating {args.top} with its hierarchy", file=sys.stderr)
    children, ports = read_modules(elaborate(args.top, args.file_list, args.out))

    # Check that every kept module is in the design
    for name in args.kept:
        if not any(is_kept(module, [name]) for module in children):
            fail(f"{name} is not in the elaborated design")

    # Order from the top down: each kept module once, then the top
    order = []
    pending = [args.top]
    while pending:
        module = pending.pop(0)
        for child in boxes_below(module, children, args.kept):
            if child not in order:
                order.append(child)
                pending.append(child)
    if not order:
        fail(f"no kept module below {args.top}")

    # Options of each step: its boxes, and no reset where the module has none
    for module in order + [args.top]:
        options = []
        if module == args.top:
            options.append("--no-control-rule")
        if "rst_n" not in ports[module]:
            options.append("--no-reset")
        for box in sorted(set(boxes_below(module, children, args.kept))):
            options += ["--box", box]
        print(module, *options)
    print(f"equivalence plan: {len(order)} kept modules and the top", file=sys.stderr)


if __name__ == "__main__":
    main()
