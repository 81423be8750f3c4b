#!/usr/bin/env python3
"""Coverage report"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

FLOOR = 90.0
EXCLUDE_SECTION = "Coverage exclusions"


def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def read_dat(path):
    points = []
    with open(path, encoding="latin-1") as dat:
        for line in dat:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if match:
                points.append((parse_point(match.group(1)), int(match.group(2))))
            elif line.strip() and not line.startswith("#"):
                raise ValueError(f"{path}: unparsed line {line[:60]!r}")
    return points


def read_exclusions(plan):
    # rows of the exclusion table name a line (file:N), a range (file:N-M) or a
    # constant function (file:name()), followed by the reason
    rows = []
    lines = plan.read_text().splitlines()
    if EXCLUDE_SECTION not in lines:
        raise ValueError(f"{plan}: no section {EXCLUDE_SECTION}")
    start = lines.index(EXCLUDE_SECTION) + 2
    for number in range(start, len(lines)):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if following and set(following) <= set("=-~^") and len(following) >= len(lines[number]) > 0:
            break
        match = re.search(r"(rtl/\S+\.vh?):(?:(\d+)(?:-(\d+))?|(\w+)\(\))(?=\s|$)", lines[number])
        if match:
            path, first, last, function = match.groups()
            if function:
                rows.append((path, function, None, None))
            else:
                rows.append((path, match.group(0).split(":")[1], int(first), int(last or first)))
    return rows


def function_ranges(path):
    # line range of every function of a source file, numbered from 1
    ranges = {}
    lines = pathlib.Path(path).read_text().splitlines()
    name = None
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        match = re.match(r"\s*function\b[^;(]*?(\w+)\s*[;(]", code)
        if match:
            name, first = match.group(1), number
        elif re.match(r"\s*endfunction\b", code) and name:
            ranges[name] = (first, number)
            name = None
    return ranges, lines


def include_users(path):
    # RTL files that include a header, which call its functions as their own
    name = pathlib.Path(path).name
    pattern = re.compile(rf'^\s*`include\s+"{re.escape(name)}"', re.M)
    return sorted(str(source) for source in pathlib.Path("rtl").rglob("*.v")
                  if pattern.search(source.read_text()))


def resolve_exclusions(rows):
    # turn the rows into line ranges, and check that each excluded function
    # is called only where a constant is declared or from another one of them
    ranges = []
    problems = []
    functions = collections.defaultdict(list)
    for path, label, first, last in rows:
        if first is None:
            functions[path].append(label)
        else:
            ranges.append((path, label, first, last))
    for path, names in functions.items():
        if not pathlib.Path(path).is_file():
            problems.append(f"{path} does not exist")
            continue
        found, _ = function_ranges(path)
        for name in names:
            if name not in found:
                problems.append(f"{path} has no function {name}")
                continue
            ranges.append((path, f"{name}()", *found[name]))
        # the functions of a header are checked in every file that includes it
        callers = [path]
        if path.endswith(".vh"):
            callers += include_users(path)
            if len(callers) == 1:
                problems.append(f"{path} is included by no RTL file")
        for caller in callers:
            found_here, lines = function_ranges(caller)
            bodies = [found_here[name] for name in functions.get(caller, []) if name in found_here]
            if caller == path:
                bodies = [found[name] for name in names if name in found]
            for name in names:
                for number, text in enumerate(lines, 1):
                    code = text.split("//")[0]
                    if not re.search(rf"\b{name}\s*\(", code):
                        continue
                    if caller == path and name in found and found[name][0] <= number <= found[name][1]:
                        continue
                    if re.match(r"\s*(localparam|parameter)\b", code):
                        continue
                    if any(first <= number <= last for first, last in bodies):
                        continue
                    problems.append(f"{caller}:{number} calls {name} outside a constant declaration")
    return ranges, problems


def module_units():
    # unit folder of every RTL module, for the points of include files
    units = {}
    for source in pathlib.Path("rtl").rglob("*.v"):
        for name in re.findall(r"^\s*module\s+(\w+)", source.read_text(), re.M):
            units[name] = source.parts[1]
    return units


def tb_tests(results):
    # every test whose log shows a top-level bench run must have left a data file
    names = []
    for log in sorted(results.glob("*.log")):
        if log.stem.startswith("mutant-"):
            continue
        with open(log, errors="replace") as text:
            if any(line.startswith("tb: test ") for line in text):
                names.append(log.stem)
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    parser.add_argument("--gaps", action="store_true", help="list every missed point")
    args = parser.parse_args()
    build = pathlib.Path(args.build)
    cov_dir = build / "cov"
    ok = True

    # check that every bench run left its data
    expected = tb_tests(build / "results")
    if not expected:
        print("coverage: FAIL no top-level bench run found in", build / "results")
        return 1
    missing = [name for name in expected if not (cov_dir / f"{name}.dat").is_file()]
    for name in missing:
        print(f"coverage: FAIL missing data file of {name}")
    ok &= not missing
    files = sorted(cov_dir.glob("*.dat"))
    files = [path for path in files if path.name != "merged.dat"]
    print(f"coverage: merging {len(files)} data files of {len(expected)} bench runs")

    # merge with verilator_coverage
    merged = cov_dir / "merged.dat"
    run = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                         capture_output=True, text=True)
    if run.returncode != 0 or not merged.is_file():
        print("coverage: FAIL verilator_coverage could not merge:", run.stderr.strip()[-400:])
        return 1

    # fold the instances of each point together. A point of an include file
    # counts for the unit of the module that includes it.
    units = module_units()
    hits = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    for fields, count in read_dat(merged):
        if fields.get("t") == "covergroup":
            bins[fields.get("h", "?")] += count
            continue
        if fields.get("t") not in ("line", "branch") or not fields.get("f", "").startswith("rtl/"):
            continue
        unit = fields["f"].split("/")[1]
        if unit == "include":
            # Verilator names a parameter variant of a module with a __P suffix
            module = re.sub(r"__P\d+$", "", fields.get("page", "").split("/")[-1])
            unit = units.get(module, unit)
        key = (fields["f"], int(fields["l"]), fields.get("n", "0"), fields["t"], fields.get("o", ""), unit)
        hits[key] += count
    if not hits:
        print("coverage: FAIL no RTL line point in the data")
        return 1
    ranges, problems = resolve_exclusions(read_exclusions(pathlib.Path(args.plan)))
    for problem in problems:
        print(f"coverage: FAIL exclusion: {problem}")
        ok = False
    used = collections.Counter()
    excluded = 0

    # count lines and branches per unit, with and without the exclusions
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    plain = collections.defaultdict(lambda: [0, 0, 0, 0])
    gaps = collections.defaultdict(list)
    for (path, line, column, type_, kind, unit), count in sorted(hits.items()):
        # a branch is an arm of an if or ?: (branch points) or a case item (line points)
        branch = type_ == "branch" or kind == "case"
        rows = [row for row in ranges if row[0] == path and row[2] <= line <= row[3]]
        for row in rows:
            used[row] += 1
        excluded += bool(rows)
        # code that ran in simulation is no candidate for an exclusion
        if rows and count:
            print(f"coverage: FAIL excluded point {path}:{line} ran {count} times")
            ok = False
        for table in (plain, totals) if not rows else (plain,):
            for name in (unit, "all"):
                if type_ == "line":
                    table[name][0] += 1
                    table[name][1] += count > 0
                if branch:
                    table[name][2] += 1
                    table[name][3] += count > 0
        if count == 0 and not rows:
            point = f"{line}{'(' + kind + ')' if branch else ''}"
            if point not in gaps[path]:
                gaps[path].append(point)
    for row in ranges:
        if not used[row]:
            print(f"coverage: FAIL exclusion {row[0]}:{row[1]} matches no point")
            ok = False

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"coverage: {'unit':8} {'lines':>15} {'branches':>15}   without exclusions")
    for unit in sorted(plain, key=lambda name: (name == "all", name)):
        lines, lines_hit, branches, branches_hit = totals[unit]
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branches)
        low = line_pct < FLOOR or branch_pct < FLOOR
        raw = plain[unit]
        print(f"coverage: {unit:8} {lines_hit:5}/{lines:<5} {line_pct:5.1f}% "
              f"{branches_hit:5}/{branches:<5} {branch_pct:5.1f}%   "
              f"{percent(raw[1], raw[0]):5.1f}% {percent(raw[3], raw[2]):5.1f}%"
              f"{'  below ' + str(FLOOR) + '%' if low else ''}")
        ok &= not low
    print(f"coverage: {excluded} points excluded by {len(ranges)} rows of the test plan")

    # list what was missed, file by file
    for path in sorted(gaps):
        points = gaps[path]
        shown = " ".join(points if args.gaps else points[:12])
        more = "" if args.gaps or len(points) <= 12 else f" and {len(points) - 12} more"
        print(f"coverage: missed {path}: {shown}{more}")
    # cover points of the test plan, a bin never hit is listed and does not fail
    if not bins:
        print("coverage: FAIL no covergroup bin in the data")
        ok = False
    for name in sorted(bins):
        print(f"coverage: bin {name:40} {bins[name]}{'' if bins[name] else '  never hit'}")
    print(f"coverage: {sum(1 for count in bins.values() if count)} of {len(bins)} bins hit")
    print(f"coverage: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
