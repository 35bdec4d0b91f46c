#!/usr/bin/env python3
# Merges the modules of an RTLIL file that differ only in their name and in Yosys-generated
# identifiers. read_slang --keep-hierarchy emits one module per instance, so that without this
# every FMA lane would be mapped on its own.

import argparse
import collections
import re
import sys

PRIVATE_NAME = re.compile(r"(?<=\s)\$\S+")


def split_modules(lines):
    header = []
    modules = collections.OrderedDict()
    pending = []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("module "):
                name = line.split()[1]
                current = (name, pending + [line])
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            else:
                header.extend(pending)
                pending = []
                header.append(line)
        else:
            current[1].append(line)
            if line.rstrip("\n") == "end":
                modules[current[0]] = current[1]
                current = None
    if current is not None or pending:
        sys.exit("dedup: unterminated module")
    return header, modules


def children(body, modules):
    found = []
    for line in body:
        fields = line.split()
        if len(fields) == 3 and fields[0] == "cell" and fields[1] in modules:
            found.append(fields[1])
    return found


def rename_cells(body, names):
    renamed = []
    for line in body:
        fields = line.split()
        if len(fields) == 3 and fields[0] == "cell" and fields[1] in names:
            line = line.replace(f"cell {fields[1]} ", f"cell {names[fields[1]]} ", 1)
        renamed.append(line)
    return renamed


def shape(body):
    numbering = {}

    def number(match):
        return "$" + str(numbering.setdefault(match.group(0), len(numbering)))

    lines = [line for line in body if not line.lstrip().startswith("module ")]
    return "".join(PRIVATE_NAME.sub(number, line) for line in lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    arguments = parser.parse_args()

    with open(arguments.source, encoding="utf-8") as handle:
        header, modules = split_modules(handle.readlines())

    # children before parents
    order = []
    state = {}

    def visit(name):
        if state.get(name) == "done":
            return
        if state.get(name) == "open":
            sys.exit(f"dedup: recursive instance of {name}")
        state[name] = "open"
        for child in children(modules[name], modules):
            visit(child)
        state[name] = "done"
        order.append(name)

    for name in modules:
        visit(name)

    # one representative per shape, named after the source module
    replacement = {}
    representative = {}
    variants = collections.defaultdict(list)
    for name in order:
        body = rename_cells(modules[name], replacement)
        modules[name] = body
        key = shape(body)
        if key in representative:
            replacement[name] = representative[key]
        else:
            representative[key] = name
            variants[name.split("$")[0]].append(name)

    final = {}
    taken = {name for name in modules if "$" not in name}
    for base, names in variants.items():
        if len(names) == 1 and "$" in names[0] and base not in taken:
            final[names[0]] = base
        else:
            for index, name in enumerate(names):
                candidate = f"{base}_{index}"
                final[name] = candidate if "$" in name and candidate not in taken else name
    for name, target in list(replacement.items()):
        replacement[name] = final[target]
    replacement.update({name: target for name, target in final.items() if name != target})

    with open(arguments.target, "w", encoding="utf-8") as handle:
        handle.writelines(header)
        for name in order:
            if name in modules and name not in representative.values():
                continue
            body = rename_cells(modules[name], replacement)
            if name in replacement:
                body = [
                    line.replace(f"module {name}", f"module {replacement[name]}", 1)
                    if line.startswith("module ")
                    else line
                    for line in body
                ]
            handle.writelines(body)

    kept = len(representative)
    print(f"dedup: {len(modules)} modules, {kept} kept")


if __name__ == "__main__":
    main()
