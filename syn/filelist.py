#!/usr/bin/env python3
"""Print the sources named by a Verilator-style .f file as absolute paths."""

import os
import sys


def expand(root, list_file, seen):
    with open(os.path.join(root, list_file)) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            index += 1
            yield from expand(root, words[index], seen)
        elif not word.startswith("-"):
            path = os.path.abspath(os.path.join(root, word))
            if path not in seen:
                seen.add(path)
                yield path
        index += 1


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: filelist.py RTL_ROOT LIST_FILE")
    root, list_file = sys.argv[1], sys.argv[2]
    print(" ".join(expand(root, list_file, set())))


if __name__ == "__main__":
    main()
