#!/usr/bin/env python3
"""Check that the mutant rows of the regression still apply."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.txt"
UNITS = ("cpr", "csr", "dmap", "err", "fe", "foe", "mimo", "mon", "tr", "upd", "win")

# Draw units that take part of a unit's files
PARENT = {"fe-dual": "fe", "tr-dual": "tr", "reinit": "upd"}


def main():
    ids = sys.argv[1:]
    if not ids:
        print("mutant-rows: no rows given")
        print("TEST FAIL: mutant-rows")
        return 1

    # Read the table
    rows = {}
    for line in TABLE.read_text().splitlines():
        if re.match(r"\d+\t", line):
            fields = line.split("\t")
            if len(fields) != 8:
                print(f"mutant-rows: row {fields[0]} has {len(fields)} columns, expected 8")
                print("TEST FAIL: mutant-rows")
                return 1
            rows[fields[0]] = fields

    # Check each row of the regression against its file
    failed = 0
    covered = {}
    for row_id in ids:
        if row_id not in rows:
            print(f"mutant-rows: {row_id} is not in the table")
            failed += 1
            continue
        _, _, unit, rel, _, test, old, _ = rows[row_id]
        path = ROOT / rel
        count = path.read_text().count(old) if path.is_file() else 0
        if count != 1:
            print(f"mutant-rows: {row_id} ({rel}) drawn text found {count} times, expected once")
            failed += 1
            continue
        print(f"mutant-rows: {row_id} applies to {rel}, test {test}")
        covered.setdefault(PARENT.get(unit, unit), []).append(row_id)

    # Every unit needs rows in the regression
    for unit in UNITS:
        if unit in covered:
            print(f"mutant-rows: zr_{unit} has {len(covered[unit])} rows")
        else:
            print(f"mutant-rows: zr_{unit} has no row that applies")
            failed += 1

    for unit in sorted(set(covered) - set(UNITS)):
        print(f"mutant-rows: {unit} files have {len(covered[unit])} rows")

    if failed:
        print(f"TEST FAIL: mutant-rows, {failed} problems")
        return 1
    print(f"TEST PASS: mutant-rows, {len(ids)} rows apply")
    return 0


if __name__ == "__main__":
    sys.exit(main())
