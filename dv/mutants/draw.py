#!/usr/bin/env python3
"""Draw the mutant table from the RTL units."""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.txt"
SEED = "zaratite-mutants"
PER_CLASS = 15

# Units with RTL, and the cheapest unit test that exercises each file
UNIT_TEST = {
    "cpr": "cpr-l4",
    "csr": "csr-regs",
    "dmap": "dmap-l4",
    "err": "err-l4",
    "fe": "fe-l4",
    "foe": "foe-l4",
    "mimo": "mimo-l4-test",
    "tr": "tr-l4",
    "upd": "upd-l4-test",
    "win": "win-l4",
}
FILE_TEST = {
    "rtl/csr/zr_csr_seq.v": "csr-commit-l4",
    "rtl/foe/zr_cordic.v": "foe-cordic",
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


def seeded_bytes():
    """Return a fixed byte stream for shuf --random-source."""
    path = ROOT / "build" / "mutants" / "random.bin"
    path.parent.mkdir(parents=True, exist_ok=True)
    stream = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", "pass:" + SEED, "-nosalt", "-pbkdf2"],
        input=bytes(1 << 20), capture_output=True, check=True).stdout
    path.write_bytes(stream)
    return path


def candidates():
    """List every usable line as (class, unit, file, line number, operator, old, new)."""
    found = []
    for unit in sorted(UNIT_TEST):
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            rel = path.relative_to(ROOT).as_posix()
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


def shuffle(lines, source):
    """Shuffle with shuf and the fixed random source, keeping the first PER_CLASS."""
    result = subprocess.run(["shuf", "-n", str(PER_CLASS), "--random-source", str(source)],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def main():
    source = seeded_bytes()
    pool = candidates()
    print(f"draw: {len(pool)} candidate lines")
    rows = []
    for kind in ("control", "datapath"):
        keys = [f"{c[2]}:{c[3]}" for c in pool if c[0] == kind]
        print(f"draw: {len(keys)} {kind} lines, drawing {PER_CLASS}")
        for key in shuffle(keys, source):
            rows.append(next(c for c in pool if f"{c[2]}:{c[3]}" == key))
    with TABLE.open("w") as table:
        table.write(
            "# Mutant table. These are deliberate test bugs. Each row is applied to a\n"
            "# copy of the tree by make test-mutant-NN, never as a switch in the\n"
            "# product, and passes when its test fails.\n"
            "# Drawn by dv/mutants/draw.py. Columns, separated by tabs:\n"
            "# id, class, unit, file, operator, test, old text, new text\n")
        for index, (kind, unit, rel, _, name, old, new) in enumerate(rows, 1):
            test = FILE_TEST.get(rel, UNIT_TEST[unit])
            table.write("\t".join([f"{index:02d}", kind, unit, rel, name, test, old, new]) + "\n")
            print(f"draw: {index:02d} {kind:8} {rel} ({name})")
    print(f"draw: wrote {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
