#!/usr/bin/env python3
"""Apply a mutant to a copied file by its exact old text"""

import os
import sys


def main():
    path = sys.argv[1]
    old, new = os.environ["OLD"], os.environ["NEW"]
    with open(path) as handle:
        text = handle.read()

    # Refuse a row whose text is missing or not unique
    count = text.count(old)
    if count != 1:
        print(f"mutant: old text found {count} times in {path}, expected once")
        return 1
    with open(path, "w") as handle:
        handle.write(text.replace(old, new))
    return 0


if __name__ == "__main__":
    sys.exit(main())
