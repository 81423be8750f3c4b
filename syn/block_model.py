#!/usr/bin/env python3
"""Write a Liberty timing model of a tile for a parent run that black-boxes it."""

import argparse
import json
import sys


def read_ports(path, module):
    # Take the port directions and widths of the elaborated module
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    names = [name for name in modules if name == module or name.startswith(module + "$")]
    if len(names) != 1:
        sys.exit("block_model: %d modules named %s in %s" % (len(names), module, path))
    ports = modules[names[0]]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def read_io(path):
    fields = {}
    with open(path) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            fields[key] = value
    for key in ("setup_ps", "cap_ff"):
        if key not in fields:
            sys.exit("block_model: %s missing in %s" % (key, path))
    return float(fields["setup_ps"]), float(fields["cap_ff"])


def pin_body(direction, timed, setup_ps, cap_ff, clock):
    lines = ["    direction : %s;" % direction]
    if direction == "input":
        lines.append("    capacitance : %.4f;" % (cap_ff if timed else 0.5))
    if timed:
        lines += [
            "    timing () {",
            '      related_pin : "%s";' % clock,
            "      timing_type : setup_rising;",
            '      rise_constraint (scalar) { values ("%.1f"); }' % setup_ps,
            '      fall_constraint (scalar) { values ("%.1f"); }' % setup_ps,
            "    }",
        ]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ports", required=True, help="Yosys JSON of the elaborated tile")
    parser.add_argument("--module", required=True)
    parser.add_argument("--io", required=True, help="setup and load read from the timed tile")
    parser.add_argument("--timed", nargs="+", required=True, help="inputs checked against clk")
    parser.add_argument("--fanout", type=int, default=1, help="tiles behind each timed input")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    ports = read_ports(args.ports, args.module)
    setup_ps, cap_ff = read_io(args.io)
    missing = set(args.timed) - {name for name, _, _ in ports}
    if missing:
        sys.exit("block_model: no port %s on %s" % (", ".join(sorted(missing)), args.module))

    # Write the header and one bus type per width
    out = [
        "library (%s_model) {" % args.module,
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        "  capacitive_load_unit (1, ff);",
        '  pulling_resistance_unit : "1kohm";',
        "  nom_voltage : 0.63;",
        "  nom_temperature : 100;",
        "  nom_process : 1;",
    ]
    for width in sorted({width for _, _, width in ports if width > 1}):
        out += [
            "  type (bus%d) {" % width,
            "    base_type : array;",
            "    data_type : bit;",
            "    bit_width : %d;" % width,
            "    bit_from : %d;" % (width - 1),
            "    bit_to : 0;",
            "    downto : true;",
            "  }",
        ]

    # Write the cell, with a setup check on the timed inputs only
    out += ["  cell (%s) {" % args.module, "    area : 0;"]
    for name, direction, width in ports:
        timed = name in args.timed
        body = pin_body(direction, timed, setup_ps, cap_ff * args.fanout, args.clock)
        if name == args.clock:
            body.append("    clock : true;")
        if width > 1:
            out += ["    bus (%s) {" % name, "    bus_type : bus%d;" % width]
        else:
            out.append("    pin (%s) {" % name)
        out += ["  " + line for line in body] + ["    }"]
    out += ["  }", "}"]

    with open(args.out, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(
        "block_model: %s with a setup of %.1f ps and %.2f fF on %s"
        % (args.module, setup_ps, cap_ff * args.fanout, ", ".join(args.timed))
    )


if __name__ == "__main__":
    main()
