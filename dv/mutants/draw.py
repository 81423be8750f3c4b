#!/usr/bin/env python3
"""Append a labelled draw of mutant rows from the RTL of some units."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.txt"
FIRST_SEED = "zaratite-mutants"

# Units, the files of each, and the cheapest unit test of the unit. A file
# belongs to the first unit that lists it, so reinit comes before upd and the
# dual-path files before the rest of zr_fe and zr_tr.
UNITS = {
    "cpr": (["rtl/cpr/*.v"], "cpr-l4"),
    "csr": (["rtl/csr/*.v"], "csr-regs"),
    "dmap": (["rtl/dmap/*.v"], "dmap-l4"),
    "err": (["rtl/err/*.v"], "err-l4"),
    "fe": (["rtl/fe/*.v"], "fe-l4"),
    "fe-dual": (["rtl/fe/zr_fe_dual*.v", "rtl/common/zr_dual_track.v"], "fe-l4"),
    "foe": (["rtl/foe/*.v"], "foe-l4"),
    "mimo": (["rtl/mimo/*.v"], "mimo-l4-test"),
    "mon": (["rtl/mon/*.v", "rtl/common/zr_recip.v"], "mon-l4"),
    "reinit": (["rtl/upd/zr_upd_reinit*.v"], "upd-reinit-l4-test"),
    "tr": (["rtl/tr/*.v"], "tr-l4"),
    "tr-dual": (["rtl/tr/zr_tr_dual*.v"], "tr-l4"),
    "upd": (["rtl/upd/*.v"], "upd-l4-test"),
    "win": (["rtl/win/*.v"], "win-l4"),
}
FILE_TEST = {
    "rtl/common/zr_recip.v": "mon-recip",
    "rtl/csr/zr_csr_seq.v": "csr-commit-l4",
    "rtl/foe/zr_cordic.v": "foe-cordic",
    "rtl/include/zr_farrow.vh": "tr-l4",
    "rtl/include/zr_params.vh": "fe-l4",
    "rtl/include/zr_reinit.vh": "upd-reinit-l4-test",
    "rtl/include/zr_sat_fn.vh": "fe-l4",
    "rtl/include/zr_slot_fn.vh": "err-l4",
    "rtl/include/zr_sum_fn.vh": "fe-l4",
    "rtl/include/zr_taps_fn.vh": "mimo-l4-test",
}

# File groups, drawn across units. A group also takes the bodies of functions
# that run in the logic, and lines with a replication width, whose width is
# hidden from the fault operators. A row of a group names the unit of its file,
# or include for a header.
GROUPS = {
    "dual": ["rtl/common/zr_dual_track.v", "rtl/fe/zr_fe_dual*.v"],
    "include": [
        "rtl/include/zr_farrow.vh",
        "rtl/include/zr_params.vh",
        "rtl/include/zr_reinit.vh",
        "rtl/include/zr_sat_fn.vh",
        "rtl/include/zr_slot_fn.vh",
        "rtl/include/zr_sum_fn.vh",
        "rtl/include/zr_taps_fn.vh",
    ],
    "split": [
        "rtl/cpr/zr_cpr_search_group.v",
        "rtl/cpr/zr_cpr_search_sum.v",
        "rtl/foe/zr_foe_est_pair.v",
        "rtl/foe/zr_foe_est_smp.v",
        "rtl/mimo/zr_mimo_group.v",
        "rtl/mon/zr_mon_sing_lane.v",
        "rtl/tr/zr_tr_dual_slot.v",
        "rtl/tr/zr_tr_farrow_pair.v",
        "rtl/upd/zr_upd_reinit_sat.v",
        "rtl/upd/zr_upd_reinit_tap.v",
        "rtl/win/zr_win_comp.v",
        "rtl/win/zr_win_lane.v",
        "rtl/win/zr_win_pick.v",
    ],
}

# Skip generated tables, declarations and port lists
SKIP_FILES = {"rtl/foe/zr_sincos_table.v"}
SKIP_LINE = re.compile(
    r"^\s*(//|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b|localparam\b|"
    r"parameter\b|module\b|endmodule\b|function\b|endfunction\b|`|\.|\)|end\b|begin\b|"
    r"else\s*begin\s*$|endcase\b|endgenerate\b|generate\b|default\b)"
)
CONTROL = re.compile(
    r"\bif\s*\(|\?|==|!=|&&|\|\||vld|valid|_sb|state|cnt|count|hold|cmt|commit|epoch|"
    r"_ep\b|flag|lock|busy|done|arm|reacq|freeze|mode|stb|irq|ready|psel|penable|"
    r"pslverr|rst|wait|ovf|sat\b|_en\b"
)
ARITH = re.compile(r"[\w\]\)] [+\-*^] [\w(\[{]|>>>|<<<")


# Fault operators, each returning the new line or None
def invert_condition(line):
    m = re.search(r"\bif \((.*)\) begin\s*$", line)
    if not m:
        return None
    return line[: m.start(1)] + "!(" + m.group(1) + ")" + line[m.end(1):]


def swap_add_sub(line):
    m = re.search(r"(?<=[\w\]\)]) ([+-]) (?=[\w(\[{])", line)
    if not m:
        return None
    op = "-" if m.group(1) == "+" else "+"
    return line[: m.start(1)] + op + line[m.end(1):]


def off_by_one(line):
    m = re.search(r"(\d+)'d(\d+)", line)
    if m:
        width, value = int(m.group(1)), int(m.group(2))
        new = value + 1 if value + 1 < (1 << width) else value - 1
        return line[: m.start(2)] + str(new) + line[m.end(2):]
    m = re.search(r"(?<=[-+*<>=(, ] )(\d+)(?=[ ;),\]])", line)
    if m and "'" not in line[max(0, m.start() - 2):m.start()]:
        return line[: m.start(1)] + str(int(m.group(1)) + 1) + line[m.end(1):]
    return None


def drop_term(line):
    m = re.search(r" [+-] ([A-Za-z_][\w.]*(\[[^\]]*\])?)(?=[;)])", line)
    if not m:
        return None
    return line[: m.start()] + line[m.end():]


def swap_reset_value(line):
    if "<=" not in line:
        return None
    for old, new in (("1'b0;", "1'b1;"), ("1'b1;", "1'b0;"), ("'0;", "'1;"), ("{1'b0}};", "{1'b1}};")):
        if line.rstrip().endswith(old):
            return line.rstrip()[: -len(old)] + new
    return None


def change_comparison(line):
    for old, new in ((" == ", " != "), (" != ", " == "), (" >= ", " > "), (" > ", " >= "),
                     (" < ", " <= ")):
        position = line.find(old)
        if position < 0:
            continue
        return line[:position] + new + line[position + len(old):]
    return None


OPERATORS = [
    ("invert condition", invert_condition),
    ("swap + and -", swap_add_sub),
    ("off by one", off_by_one),
    ("drop a term", drop_term),
    ("swap reset value", swap_reset_value),
    ("change comparison", change_comparison),
]


def seed_of(label):
    """Return the seed string of a draw."""
    return FIRST_SEED if label == "1" else f"{FIRST_SEED}-draw-{label}"


def seeded_bytes(seed):
    """Return a fixed byte stream for shuf --random-source."""
    path = ROOT / "build" / "mutants" / "random.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    stream = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", "pass:" + seed, "-nosalt", "-pbkdf2"],
        input=bytes(1 << 20), capture_output=True, check=True).stdout
    path.write_bytes(stream)
    return path


def unit_files():
    """Map every unit to its sorted files, each file in one unit only."""
    owner = {}
    first = ("reinit", "fe-dual", "tr-dual")
    for unit in first + tuple(sorted(set(UNITS) - set(first))):
        for pattern in UNITS[unit][0]:
            for path in ROOT.glob(pattern):
                owner.setdefault(path.relative_to(ROOT).as_posix(), unit)
    return {unit: sorted(f for f, u in owner.items() if u == unit) for unit in UNITS}


def statement_context(text):
    """Give each line the function it lies in, or "decl" inside a constant declaration."""
    context = []
    function = None
    in_decl = False
    for line in text.splitlines():
        m = re.match(r"\s*function\s+(?:automatic\s+)?(?:signed\s+)?(?:\[[^\]]*\]\s*)?(?:integer\s+)?(\w+)", line)
        if m:
            function = m.group(1)
        if re.match(r"\s*(localparam|parameter)\b", line):
            in_decl = True
        context.append("decl" if in_decl else function)
        if in_decl and ";" in line.split("//")[0]:
            in_decl = False
        if re.match(r"\s*endfunction\b", line):
            function = None
    return context


def run_time_functions():
    """Name the functions of the RTL that some logic calls, not only constants."""
    texts = {}
    for path in sorted(ROOT.glob("rtl/**/*.v")) + sorted(ROOT.glob("rtl/**/*.vh")):
        texts[path] = path.read_text()
    defined = set()
    calls = []
    for text in texts.values():
        context = statement_context(text)
        for number, line in enumerate(text.splitlines()):
            m = re.match(r"\s*function\b.*?(\w+)\s*;", line)
            if m:
                defined.add(m.group(1))
                continue
            code = line.split("//")[0]
            for name in re.findall(r"\b(\w+)\s*\(", code):
                calls.append((name, context[number]))
    live = set()
    changed = True
    while changed:
        changed = False
        for name, where in calls:
            if name in defined and name not in live and where != "decl" \
                    and (where is None or where in live):
                live.add(name)
                changed = True
    return live


def mask_widths(line):
    """Hide replication widths from the operators, returning the line and the hidden parts."""
    hidden = []

    def hide(m):
        hidden.append(m.group(2))
        return m.group(1) + chr(0xE000 + len(hidden) - 1) + m.group(3)

    pattern = re.compile(r"(^\s*|\{\s*)(\([^{}]*\)|\w+)(\s*\{)")
    return pattern.sub(hide, line), hidden


def unmask(line, hidden):
    """Put the hidden replication widths back."""
    for index, part in enumerate(hidden):
        line = line.replace(chr(0xE000 + index), part)
    return line


def group_candidates(groups):
    """List the usable lines of file groups with the filter of group draws."""
    found = []
    owner = {f: u for u, files in unit_files().items() for f in files}
    live = run_time_functions()
    for group in sorted(groups):
        files = sorted({p.relative_to(ROOT).as_posix() for pattern in GROUPS[group]
                        for p in ROOT.glob(pattern)})
        for rel in files:
            unit = "include" if rel.endswith(".vh") else owner[rel]
            text = (ROOT / rel).read_text()
            context = statement_context(text)
            for number, line in enumerate(text.splitlines(), 1):
                where = context[number - 1]
                if where == "decl" or (where is not None and where not in live):
                    continue
                if re.match(r"\s*for\s*\(", line):
                    continue
                if not line.strip() or SKIP_LINE.match(line) or "verilator" in line:
                    continue
                old = line.strip()
                if text.count(old) != 1:
                    continue
                masked, hidden = mask_widths(old)
                if CONTROL.search(masked):
                    kind = "control"
                elif ARITH.search(masked):
                    kind = "datapath"
                else:
                    continue
                for shift in range(len(OPERATORS)):
                    name, operator = OPERATORS[(number + shift) % len(OPERATORS)]
                    new = operator(masked)
                    if new and new != masked:
                        found.append((kind, unit, rel, number, name, old, unmask(new, hidden)))
                        break
    return found


def candidates(units):
    """List every usable line as (class, unit, file, line number, operator, old, new)."""
    found = []
    files = unit_files()
    for unit in sorted(units):
        for rel in files[unit]:
            path = ROOT / rel
            if rel in SKIP_FILES:
                continue
            text = path.read_text()
            in_function = False
            for number, line in enumerate(text.splitlines(), 1):
                # Skip elaboration-time functions, loop headers and widths
                if re.match(r"\s*function\b", line):
                    in_function = True
                if re.match(r"\s*endfunction\b", line):
                    in_function = False
                    continue
                if in_function or re.match(r"\s*for\s*\(", line) or "{(" in line:
                    continue
                if not line.strip() or SKIP_LINE.match(line) or "verilator" in line:
                    continue
                old = line.strip()
                if text.count(old) != 1:
                    continue
                if CONTROL.search(old):
                    kind = "control"
                elif ARITH.search(old):
                    kind = "datapath"
                else:
                    continue
                for shift in range(len(OPERATORS)):
                    name, operator = OPERATORS[(number + shift) % len(OPERATORS)]
                    new = operator(old)
                    if new and new != old:
                        found.append((kind, unit, rel, number, name, old, new))
                        break
    return found


def shuffle(lines, source, count):
    """Shuffle with shuf and the fixed random source, keeping the first count."""
    result = subprocess.run(["shuf", "-n", str(count), "--random-source", str(source)],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def drawn_labels():
    """Return the draw labels found in the table."""
    labels = set()
    for line in TABLE.read_text().splitlines():
        m = re.match(r"# Draw (\S+):", line)
        if m:
            labels.add(m.group(1))
    return labels


def last_id():
    """Return the highest row id in the table."""
    ids = [int(line.split("\t", 1)[0]) for line in TABLE.read_text().splitlines()
           if re.match(r"\d+\t", line)]
    return max(ids, default=0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draw", required=True, help="label of the new draw")
    parser.add_argument("--units", required=True, help="units to draw from, separated by spaces")
    parser.add_argument("--per-class", type=int, default=10,
                        help="control lines and datapath lines drawn each")
    args = parser.parse_args()

    # Refuse a label that was drawn before
    label = args.draw
    units = args.units.split()
    unknown = [u for u in units if u not in UNITS and u not in GROUPS]
    if unknown:
        print(f"draw: unknown units {' '.join(unknown)}")
        return 1
    if label in drawn_labels() or label == "1":
        print(f"draw: draw {label} is already in {TABLE.relative_to(ROOT)}, give a new label")
        return 1

    # Build the pool and shuffle each class
    seed = seed_of(label)
    source = seeded_bytes(seed)
    pool = candidates([u for u in units if u in UNITS])
    pool += group_candidates([u for u in units if u in GROUPS])
    print(f"draw: draw {label}, seed {seed}, units {' '.join(sorted(units))}")
    print(f"draw: {len(pool)} candidate lines")
    rows = []
    for kind in ("control", "datapath"):
        keys = [f"{c[2]}:{c[3]}" for c in pool if c[0] == kind]
        print(f"draw: {len(keys)} {kind} lines, drawing {args.per_class}")
        for key in shuffle(keys, source, args.per_class):
            rows.append(next(c for c in pool if f"{c[2]}:{c[3]}" == key))

    # Append the rows below a label line, after the last id
    first = last_id() + 1
    with TABLE.open("a") as table:
        table.write(f"# Draw {label}: seed {seed}, units {' '.join(sorted(units))}, "
                    f"{args.per_class} control and {args.per_class} datapath lines\n")
        for index, (kind, unit, rel, _, name, old, new) in enumerate(rows, first):
            test = FILE_TEST.get(rel) or UNITS[unit][1]
            table.write("\t".join([f"{index:02d}", kind, unit, rel, name, test, old, new]) + "\n")
            print(f"draw: {index:02d} {kind:8} {rel} ({name})")
    print(f"draw: appended {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
