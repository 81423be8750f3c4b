#!/usr/bin/env python3
"""Map the identical instances of a kept module onto one module."""

import re
import sys

AUTO_ID = re.compile(r"\$(\d+)(?=[\s\[_\"]|$)")


def normalize(text):
    # Number the automatic names of one module in their order of appearance
    numbers = {}

    def renumber(match):
        return "$n%d" % numbers.setdefault(match.group(1), len(numbers))

    return AUTO_ID.sub(renumber, text)


def split_modules(text):
    # Cut an RTLIL file into the text outside modules and one block per module
    head = []
    blocks = {}
    order = []
    pending = []
    current = None
    for line in text.splitlines(keepends=True):
        if current is None:
            if line.startswith("attribute "):
                pending.append(line)
            elif line.startswith("module "):
                current = line.split()[1]
                blocks[current] = pending + [line]
                order.append(current)
                pending = []
            else:
                head.extend(pending + [line])
                pending = []
        else:
            blocks[current].append(line)
            if line.rstrip("\n") == "end":
                current = None
    return head + pending, blocks, order


def subtree(blocks, path):
    # Every module elaborated under one instance path carries that path in its name
    return sorted(name for name in blocks if name.endswith("$" + path) or ("$" + path + ".") in name)


def main():
    if len(sys.argv) < 3:
        print("usage: dedupe.py CHECKPOINT PREFIX...")
        return 1
    checkpoint = sys.argv[1]
    with open(checkpoint) as handle:
        head, blocks, order = split_modules(handle.read())

    renames = {}
    for prefix in sys.argv[2:]:
        names = sorted(name for name in blocks if name.startswith("\\" + prefix + "$"))
        if len(names) < 2:
            continue
        base = names[0]
        base_path = base.split("$", 1)[1]
        base_text = [normalize("".join(blocks[name])) for name in subtree(blocks, base_path)]
        for name in names[1:]:
            path = name.split("$", 1)[1]
            modules = subtree(blocks, path)
            text = [normalize("".join(blocks[module]).replace(path, base_path)) for module in modules]
            # Compare the whole subtree with the instance path of the first copy
            if text != base_text:
                print("dedupe: %s differs from %s, kept apart" % (path, base_path))
                continue
            print("dedupe: %s is identical to %s and maps onto it" % (path, base_path))
            for module in modules:
                del blocks[module]
            renames[name] = base

    # Point the instances of every removed copy at the first copy
    with open(checkpoint, "w") as handle:
        handle.write("".join(head))
        for name in order:
            if name not in blocks:
                continue
            for line in blocks[name]:
                fields = line.split()
                if len(fields) == 3 and fields[0] == "cell" and fields[1] in renames:
                    line = line.replace(fields[1], renames[fields[1]], 1)
                handle.write(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
