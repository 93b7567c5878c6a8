#!/usr/bin/env python3
"""Split the elaborated RTLIL of tpz_top into blocks for synthesis one at a time."""

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module \\(\S+)$")
CELL = re.compile(r"^(\s*cell )\\(\S+)( .*)$")
PORT = re.compile(r"^  wire .*\b(input|output|inout) \d+ ")
LIBRARY = re.compile(r"^attribute \\(blackbox|whitebox) ")
DOLLAR_NAME = re.compile(r"\$[^\s\\]+")


def read_modules(path):
    """Attribute lines and body of every module, in file order."""
    modules = {}
    library = set()
    attributes = []
    name = None
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    body = [line]
                    if any(LIBRARY.match(attribute) for attribute in attributes):
                        library.add(name)
                elif line.startswith("attribute "):
                    attributes.append(line)
                continue
            body.append(line)
            if line == "end\n":
                modules[name] = (attributes, body)
                attributes = []
                name = None
    return modules, library


def children(body, modules):
    for line in body:
        match = CELL.match(line)
        if match and match.group(2) in modules:
            yield match.group(2)


def block_text(name, module, modules, block_modules, rename):
    """Modules under one block, with the blocks below it left as ports only."""
    order = []
    stubs = []
    stack = [module]
    seen = set()
    while stack:
        current = stack.pop()
        if current in seen:
            continue
        seen.add(current)
        if current != module and current in block_modules:
            stubs.append(current)
            continue
        order.append(current)
        stack.extend(reversed(list(children(modules[current][1], modules))))

    def retype(line):
        match = CELL.match(line)
        if match and match.group(2) in rename:
            return f"{match.group(1)}\\{rename[match.group(2)]}{match.group(3)}\n"
        return line

    text = []
    for current in order:
        attributes, body = modules[current]
        text += attributes
        if current == module:
            text.append(f"module \\{name}\n")
            body = body[1:]
        text += [retype(line) for line in body]
    for stub in stubs:
        text.append("attribute \\blackbox 1\n")
        text.append(f"module \\{rename[stub]}\n")
        text += [line for line in modules[stub][1] if PORT.match(line)]
        text.append("end\n")
    return "".join(text)


def normalized(text, path):
    """Block text with its own path and the generated names numbered afresh."""
    text = text.replace(path, "BLOCK")
    numbers = {}
    return DOLLAR_NAME.sub(lambda match: numbers.setdefault(match.group(0), f"${len(numbers)}"),
                           text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rtlil", help="elaborated design of tpz_top")
    parser.add_argument("top", help="top module")
    parser.add_argument("output", help="folder for the block files and blocks.txt")
    parser.add_argument("blocks", nargs="*", help="instance paths below the top")
    args = parser.parse_args()

    modules, library = read_modules(args.rtlil)
    library_text = "".join("".join(modules[name][0] + modules[name][1]) for name in library)

    # Module of every block from the names slang gives (type$top.path)
    block_module = {}
    for path in args.blocks:
        suffix = f"${args.top}.{path}"
        found = [name for name in modules if name.endswith(suffix)]
        if len(found) != 1:
            sys.exit(f"split_blocks.py: no single module for instance {args.top}.{path}")
        block_module[path] = found[0]
    block_module[""] = args.top
    block_modules = set(block_module.values())

    # Deepest blocks first, so a block's children have their final names
    rename = {}
    earlier = {}
    manifest = []
    os.makedirs(args.output, exist_ok=True)
    for path in sorted(block_module, key=lambda path: -path.count(".") - bool(path)):
        module = block_module[path]
        if path:
            block_type = module.split("$")[0]
            name = block_type + "__" + re.sub(r"[.\[\]]", "_", path)
        else:
            block_type = name = args.top
        text = block_text(name, module, modules, block_modules, rename)
        key = normalized(text.replace(name, "NAME"), f"{args.top}.{path}")

        # Another instance of the same text takes the module already written
        same = earlier.get((block_type, key))
        if same:
            name = same
        else:
            earlier[(block_type, key)] = name
            with open(os.path.join(args.output, name + ".il"), "w") as handle:
                handle.write(text + library_text)
        rename[module] = name
        manifest.append(f"{path or '.'} {name}\n")

    with open(os.path.join(args.output, "blocks.txt"), "w") as handle:
        handle.writelines(manifest)


if __name__ == "__main__":
    main()
