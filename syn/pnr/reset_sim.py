#!/usr/bin/env python3
"""Simulate a laid-out netlist out of reset from X and check its control outputs."""

import argparse
import glob
import os
import re
import subprocess
import sys

PERIOD_PS = 2080
RESET_CYCLES = 8
RUN_CYCLES = 8


def read_ports(netlist, top):
    """Return (direction, width, name) of every port of the top module."""
    with open(netlist) as handle:
        text = handle.read()
    match = re.search(r"^module\s+%s\b(.*?)^endmodule" % re.escape(top), text, re.S | re.M)
    if not match:
        sys.exit("reset: module %s not found in %s" % (top, netlist))
    ports = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?([\w\[\]\.$]+)\s*;", match.group(1), re.M):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        ports.append((direction, width, name))
    return ports


def testbench(top, ports, control):
    lines = ["`timescale 1ps / 1ps", "module reset_tb;"]
    for direction, width, name in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append("  %s [%d:0] %s;" % (kind, width - 1, name))
    lines.append("  %s dut (" % top)
    lines.append(",\n".join("    .%s(%s)" % (name, name) for _, _, name in ports))
    lines.append("  );")

    # Hold every data input at zero and the reset low, then release it
    inputs = [name for direction, _, name in ports if direction == "input" and name not in ("clk", "rst_n")]
    lines.append("  integer cycle;")
    lines.append("  integer unknown;")
    lines.append("  initial begin")
    lines.append("    clk = 0;")
    lines.append("    rst_n = 0;")
    for name in inputs:
        lines.append("    %s = 0;" % name)
    lines.append("    unknown = 0;")

    # Check the outputs in reset before the first clock edge, since the
    # reset is asserted asynchronously and a clock would flush a flop
    # without reset
    lines.append("    #%d;" % (PERIOD_PS // 2))
    for name in control:
        lines.append("    if (^%s === 1'bx) begin" % name)
        lines.append('      $display("reset: before the first edge: %s = %%b", %s);' % (name, name))
        lines.append("      unknown = unknown + 1;")
        lines.append("    end")
    lines.append("    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % (RESET_CYCLES + RUN_CYCLES))
    lines.append("      #%d clk = 1;" % (PERIOD_PS // 2))
    lines.append("      #%d clk = 0;" % (PERIOD_PS // 2))
    lines.append("      if (cycle == %d) rst_n = 1;" % (RESET_CYCLES - 1))
    for name in control:
        lines.append("      if (^%s === 1'bx) begin" % name)
        lines.append('        $display("reset: cycle %%0d: %s = %%b", cycle, %s);' % (name, name))
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append('    if (unknown == 0) $display("reset: PASS");')
    lines.append('    else $display("reset: FAIL, %0d unknown control outputs over the cycles", unknown);')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--control", nargs="+", required=True)
    parser.add_argument("--tiles", nargs="*", default=[])
    args = parser.parse_args()

    # Check the routed netlists of the run and of its tiles
    for netlist in [args.netlist] + args.tiles:
        if not os.path.isfile(netlist):
            sys.exit("reset-%s: FAIL, no routed netlist %s" % (args.run, netlist))
    models = sorted(glob.glob(os.path.join(args.cells, "asap7sc7p5t_*_RVT_TT_*.v")))
    if len(models) != 5:
        sys.exit("reset-%s: FAIL, expected 5 RVT cell model files, found %d" % (args.run, len(models)))
    ports = read_ports(args.netlist, args.top)
    outputs = [name for direction, _, name in ports if direction == "output"]
    control = outputs if args.control == ["all"] else args.control
    missing = [name for name in control if name not in outputs]
    if missing:
        sys.exit("reset-%s: FAIL, no output %s in the netlist" % (args.run, " ".join(missing)))

    # Build and run the testbench
    os.makedirs(args.out, exist_ok=True)
    bench = os.path.join(args.out, "reset_tb.v")
    with open(bench, "w") as handle:
        handle.write(testbench(args.top, ports, control))
    print("reset-%s: %d ports, %d tile netlists, checking %d control outputs"
          % (args.run, len(ports), len(args.tiles), len(control)))
    image = os.path.join(args.out, "reset.vvp")
    build = subprocess.run(["iverilog", "-g2012", "-o", image, bench, args.netlist] + args.tiles + models,
                           capture_output=True, text=True)
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        sys.exit("reset-%s: FAIL, iverilog could not build the netlist" % args.run)

    # Refuse a warning on the netlists, such as a tile port of another width
    # than its parent connects, which iverilog pads or cuts and still builds
    warnings = [line for line in (build.stdout + build.stderr).splitlines()
                if "warning" in line.lower() and not line.startswith(args.cells)]
    if warnings:
        print("\n".join(warnings[:20]))
        sys.exit("reset-%s: FAIL, %d warnings from iverilog" % (args.run, len(warnings)))
    sim = subprocess.run(["vvp", "-n", image], capture_output=True, text=True)
    with open(os.path.join(args.out, "reset.log"), "w") as handle:
        handle.write(sim.stdout + sim.stderr)
    lines = [line for line in sim.stdout.splitlines() if line.startswith("reset:")]
    for line in lines[:20]:
        print(line.replace("reset:", "reset-%s:" % args.run, 1))
    if sim.returncode != 0 or not lines or lines[-1] != "reset: PASS":
        sys.exit("reset-%s: FAIL" % args.run)


if __name__ == "__main__":
    main()
