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
PORT = re.compile(r"^\s*(?:input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*([\w$]+)\s*;")
INSTANCE = re.compile(r"^\s*([\w$]+)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[\w$]+)\s*\(")


def fail(message):
    print(f"equivalence plan: {message}")
    print("0 passed, 1 failed")
    sys.exit(1)


def elaborate(top, file_list, source, parameters=()):
    """Write the design with its hierarchy, each set of parameters under the name that synthesis gives it."""
    lib_dir = os.path.join(os.environ["FLOW_HOME"], "platforms/asap7/lib/NLDM")
    command = ["gatesyn", "elab", "--top", top, "--keep-hier", "-D", "KDB_MACROS"]
    for lib in CELL_LIBS:
        command += ["--lib", os.path.join(lib_dir, f"{lib}.lib")]
    for parameter in parameters:
        command += ["-G", parameter]
    command += ["-o", source, "-F", file_list]
    log_path = source + ".log"
    with open(log_path, "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not os.path.isfile(source):
        with open(log_path) as log:
            return None, "".join(log.readlines()[-20:])
    return source, ""


def module_texts(source):
    """Text of each module of an elaborated design, by name."""
    texts = {}
    name = None
    with open(source) as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    texts[name] = [line]
                continue
            texts[name].append(line)
            if END.match(line):
                name = None
    return {module: "".join(lines) for module, lines in texts.items()}


def below(module, children, boxes):
    """Modules that a step flattens: the module and all below it but the boxes."""
    found = {module}
    for child in children.get(module, []):
        if child in children and child not in boxes and child not in found:
            found |= below(child, children, boxes)
    return found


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
                    ports[name] = {}
                continue
            if END.match(line):
                name = None
                continue
            match = PORT.match(line)
            if match:
                high, low = (int(match.group(1)), int(match.group(2))) if match.group(1) else (0, 0)
                ports[name][match.group(3)] = (high, low)
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "inout", "wire",
                                                 "reg", "assign", "always", "initial"):
                children[name].append(match.group(1))
    return children, ports


def list_files(file_list):
    """Files of a file list, with nested -F lists relative to their own folder."""
    folder = os.path.dirname(file_list)
    files = []
    with open(file_list) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//") or line.startswith("#"):
                continue
            if line.startswith("-F "):
                files += list_files(os.path.join(folder, line[3:].strip()))
            else:
                files.append(os.path.join(folder, line))
    return files


def type_parameters(module, files, ports):
    """Type parameters of an RTL module, each as a vector of the width of a port of that type."""
    declaration = re.compile(r"^\s*module\s+" + re.escape(module) + r"\b")
    for path in files:
        with open(path) as handle:
            text = handle.read()
        if not any(declaration.match(line) for line in text.splitlines()):
            continue
        header = text[text.index("module " + module):]
        header = header[:header.index(");")]
        found = []
        for name in re.findall(r"parameter\s+type\s+(\w+)", header):
            port = re.search(r"(?:input|output)\s+" + name + r"\s+(\w+)", header)
            if port is None or port.group(1) not in ports:
                return None
            high, low = ports[port.group(1)]
            found.append(f"{name}=logic[{high - low}:0]")
        return found
    return None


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
    parser.add_argument("--param", action="append", default=[],
                        help="a parameter of the RTL modules that take it, NAME=VALUE")
    parser.add_argument("top")
    parser.add_argument("file_list")
    parser.add_argument("out")
    parser.add_argument("kept", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    file_list = os.path.abspath(args.file_list)
    print(f"equivalence plan: elaborating {args.top} with its hierarchy", file=sys.stderr)
    source, error = elaborate(args.top, file_list, os.path.join(args.out, f"{args.top}.sv"))
    if source is None:
        sys.stdout.write(error)
        fail(f"elaboration of {args.top} failed")
    hierarchy_list = os.path.abspath(os.path.join(args.out, f"{args.top}.f"))
    with open(hierarchy_list, "w") as handle:
        handle.write(os.path.abspath(source) + "\n")
    children, ports = read_modules(source)
    texts = module_texts(source)
    rtl_files = list_files(file_list)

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

    # Each step reads its reference from the RTL where it can, with arrays
    # named as synthesis names them, and else from the elaborated hierarchy.
    # The RTL serves a module that holds no box, since the reference cannot
    # hand a type parameter on to a box, and that has one set of parameters,
    # once the module elaborated alone gives the same text for all that the
    # step flattens. It is tried with the parameters that it takes, first
    # with the default types and then with each type parameter as a vector of
    # its port's width.
    from_rtl = 0
    for module in order + [args.top]:
        boxes = sorted(set(boxes_below(module, children, args.kept)))
        options = []
        if module == args.top:
            options.append("--no-control-rule")
        if "rst_n" not in ports[module]:
            options.append("--no-reset")
        for box in boxes:
            options += ["--box", box]
        golden = hierarchy_list
        if not boxes and "__" not in module:
            alone = os.path.join(args.out, f"alone_{module}.sv")
            taken = []
            for parameter in args.param:
                trial, _ = elaborate(module, file_list, alone, taken + [parameter])
                if trial is not None:
                    taken.append(parameter)
            types = type_parameters(module, rtl_files, ports[module])
            flattened = below(module, children, set(boxes))
            for trial_parameters in (taken, taken + (types or [])):
                trial, _ = elaborate(module, file_list, alone, trial_parameters)
                if trial is None:
                    continue
                alone_texts = module_texts(trial)
                if all(alone_texts.get(name) == texts[name] for name in flattened):
                    golden = file_list
                    options += ["--names", "flat"]
                    for parameter in trial_parameters:
                        options += ["--param", parameter]
                    from_rtl += 1
                    break
        print(module, golden, *options)
    print(f"equivalence plan: {len(order)} kept modules and the top, {from_rtl} of these steps "
          "with the reference from the RTL", file=sys.stderr)


if __name__ == "__main__":
    main()
