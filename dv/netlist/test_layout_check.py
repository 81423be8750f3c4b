#!/usr/bin/env python3
"""Layout check tests on doctored runs."""

import os
import shutil
import subprocess
import sys
import tempfile
import unittest

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "syn", "pnr"))

import summary  # noqa: E402

CELLS = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7", "verilog", "stdcell")
RESET_SIM = os.path.join(ROOT, "syn", "pnr", "reset_sim.py")

REPORT = """slack WC setup 275.6 ps
slack WC hold 68.7 ps
slack BC setup 1231.7 ps
slack BC hold 34.6 ps
cells 25323 area 3012.7 um2
nets 25523 unrouted 0
supply VDD connected
supply VSS connected
"""

ROUTE_LOG = """[INFO DRT-0199]   Number of violations = 3.
[INFO DRT-0199]   Number of violations = 0.
[INFO DRT-0198] Complete detail routing.
"""

# A flop without reset whose data input is zero while the inputs are held
# at zero, so that one clock edge makes its output known
FLUSHED_FLOP = """module zr_probe (clk, rst_n, in_vld, out_vld);
 input clk;
 input rst_n;
 input in_vld;
 output out_vld;
 wire state_n;
 DFFHQNx1_ASAP7_75t_R state (.CLK(clk), .D(in_vld), .QN(state_n));
 INVx1_ASAP7_75t_R out (.A(state_n), .Y(out_vld));
endmodule
"""

RESET_FLOP = """module zr_probe (clk, rst_n, in_vld, out_vld);
 input clk;
 input rst_n;
 input in_vld;
 output out_vld;
 wire state_n;
 wire high;
 TIEHIx1_ASAP7_75t_R tie (.H(high));
 DFFASRHQNx1_ASAP7_75t_R state (.CLK(clk), .D(in_vld), .RESETN(rst_n), .SETN(high), .QN(state_n));
 INVx1_ASAP7_75t_R out (.A(state_n), .Y(out_vld));
endmodule
"""

# A parent that connects two bits to a four-bit port of its tile
PARENT = """module zr_parent (clk, rst_n, out_vld);
 input clk;
 input rst_n;
 output out_vld;
 wire [1:0] mode;
 TIELOx1_ASAP7_75t_R tie0 (.L(mode[0]));
 TIELOx1_ASAP7_75t_R tie1 (.L(mode[1]));
 zr_tile tile (.clk(clk), .rst_n(rst_n), .mode(mode), .out_vld(out_vld));
endmodule
"""

TILE = """module zr_tile (clk, rst_n, mode, out_vld);
 input clk;
 input rst_n;
 input [3:0] mode;
 output out_vld;
 wire state_n;
 wire high;
 TIEHIx1_ASAP7_75t_R tie (.H(high));
 DFFASRHQNx1_ASAP7_75t_R state (.CLK(clk), .D(mode[3]), .RESETN(rst_n), .SETN(high), .QN(state_n));
 INVx1_ASAP7_75t_R out (.A(state_n), .Y(out_vld));
endmodule
"""


def write(path, text):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(text)


class RunFolder:
    """A run folder with the files that summary.py reads."""

    def __init__(self, build, run, report=REPORT, route_log=ROUTE_LOG, top="zr_probe"):
        self.build, self.run, self.top = build, run, top
        self.base = os.path.join(build, run, "results", "asap7", run, "base")
        write(os.path.join(build, run, "config.txt"), "pnr-%s: %s at 4 lanes, ref tap table, commit 0000000\n"
              % (run, top))
        write(os.path.join(build, run, "reports", "asap7", run, "base", "6_check.rpt"), report)
        write(os.path.join(build, run, "logs", "asap7", run, "base", "5_2_route.log"), route_log)
        write(os.path.join(self.base, "6_final.odb"), "routed\n")
        for suffix in (".lef", "_WC.lib", "_BC.lib"):
            write(os.path.join(self.base, top + suffix), "abstract\n")

    def status(self, status_dir, steps, results):
        write(os.path.join(status_dir, self.run + ".txt"),
              "steps %s\n%s" % (" ".join(steps), "".join("%s %s\n" % pair for pair in results)))


class SummaryTest(unittest.TestCase):
    """summary.py on doctored reports of one run."""

    def setUp(self):
        self.build = tempfile.mkdtemp(prefix="layout-check-")

    def tearDown(self):
        shutil.rmtree(self.build)

    def failures(self, report=REPORT, route_log=ROUTE_LOG, run="upd-coef"):
        RunFolder(self.build, run, report, route_log)
        return summary.summarize(self.build, run)[0]

    def test_clean_run_passes(self):
        self.assertEqual(self.failures(), [])

    def test_negative_slack_fails(self):
        failures = self.failures(REPORT.replace("slack BC hold 34.6", "slack BC hold -12.3"))
        self.assertIn("BC hold slack negative", failures)

    def test_slack_rounded_to_negative_zero_fails(self):
        failures = self.failures(REPORT.replace("slack WC hold 68.7", "slack WC hold -0.0"))
        self.assertIn("WC hold slack negative", failures)

    def test_repeated_slack_line_fails(self):
        report = REPORT.replace("slack WC setup 275.6 ps\n", "slack WC setup -40.2 ps\nslack WC setup 275.6 ps\n")
        with self.assertRaisesRegex(ValueError, "repeated line"):
            self.failures(report)

    def test_repeated_net_line_fails(self):
        report = REPORT.replace("nets 25523 unrouted 0\n", "nets 25523 unrouted 4\nnets 25523 unrouted 0\n")
        with self.assertRaisesRegex(ValueError, "repeated line"):
            self.failures(report)

    def test_missing_section_fails(self):
        for line in REPORT.splitlines(keepends=True):
            with self.subTest(line=line.strip()):
                with self.assertRaises(ValueError):
                    self.failures(REPORT.replace(line, ""))

    def test_unparsed_line_fails(self):
        with self.assertRaisesRegex(ValueError, "unparsed line"):
            self.failures(REPORT + "slack WC setup 12.0 ns\n")

    def test_unconstrained_corner_fails(self):
        with self.assertRaisesRegex(ValueError, "no constrained"):
            self.failures(REPORT.replace("slack BC setup 1231.7", "slack BC setup 10000000000000000000.0"))

    def test_unrouted_net_fails(self):
        self.assertIn("1 unrouted nets", self.failures(REPORT.replace("unrouted 0", "unrouted 1")))

    def test_supply_unconnected_fails(self):
        failures = self.failures(REPORT.replace("supply VSS connected", "supply VSS unconnected"))
        self.assertIn("VSS grid not connected", failures)

    def test_drc_violation_fails(self):
        log = ROUTE_LOG.replace("violations = 0.", "violations = 2.")
        self.assertIn("2 DRC violations", self.failures(route_log=log))

    def test_unfinished_routing_fails(self):
        with self.assertRaisesRegex(ValueError, "did not finish"):
            self.failures(route_log=ROUTE_LOG.replace("Complete detail routing", "Stopped"))

    def test_over_budget_fails(self):
        failures = self.failures(REPORT.replace("cells 25323", "cells 40001"), run="upd-reinit")
        self.assertIn("40001 cells above the budget of 40000", failures)

    def test_over_budget_allowed_by_readme_passes(self):
        self.assertEqual(self.failures(REPORT.replace("cells 25323", "cells 41816"), run="mon-snr"), [])


class GraphTest(unittest.TestCase):
    """The verdict of make pnr on doctored status files."""

    def setUp(self):
        self.build = tempfile.mkdtemp(prefix="layout-check-")
        self.status = os.path.join(self.build, "status")

    def tearDown(self):
        shutil.rmtree(self.build)

    def verdict(self, items):
        with open(os.devnull, "w") as null:
            stdout, sys.stdout = sys.stdout, null
            try:
                return summary.graph(self.build, self.status, items)
            finally:
                sys.stdout = stdout

    def test_tile_and_parent_pass(self):
        RunFolder(self.build, "upd-recip", top="zr_recip").status(
            self.status, ["layout", "abstract", "reset"], [("layout", "pass"), ("abstract", "pass"), ("reset", "pass")])
        RunFolder(self.build, "upd-reinit", top="zr_upd_reinit").status(
            self.status, ["layout", "abstract"], [("layout", "pass"), ("abstract", "pass")])
        self.assertEqual(self.verdict(["upd-recip", "upd-reinit=upd-recip"]), 0)

    def test_missing_abstract_fails(self):
        run = RunFolder(self.build, "upd-recip", top="zr_recip")
        run.status(self.status, ["layout", "abstract"], [("layout", "pass"), ("abstract", "pass")])
        os.remove(os.path.join(run.base, "zr_recip_BC.lib"))
        self.assertEqual(self.verdict(["upd-recip"]), 1)

    def test_stale_abstract_fails(self):
        run = RunFolder(self.build, "upd-recip", top="zr_recip")
        run.status(self.status, ["layout", "abstract"], [("layout", "pass"), ("abstract", "pass")])
        os.utime(os.path.join(run.base, "zr_recip.lef"), (0, 0))
        self.assertEqual(self.verdict(["upd-recip"]), 1)

    def test_failed_reset_fails(self):
        RunFolder(self.build, "upd-recip", top="zr_recip").status(
            self.status, ["layout", "abstract", "reset"], [("layout", "pass"), ("abstract", "pass"), ("reset", "fail")])
        self.assertEqual(self.verdict(["upd-recip"]), 1)

    def test_missing_reset_fails(self):
        RunFolder(self.build, "upd-recip", top="zr_recip").status(
            self.status, ["layout", "abstract", "reset"], [("layout", "pass"), ("abstract", "pass")])
        self.assertEqual(self.verdict(["upd-recip"]), 1)

    def test_failed_layout_with_passing_reports_fails(self):
        RunFolder(self.build, "upd-recip", top="zr_recip").status(self.status, ["layout"], [("layout", "fail")])
        self.assertEqual(self.verdict(["upd-recip"]), 1)

    def test_missing_run_fails(self):
        RunFolder(self.build, "upd-recip", top="zr_recip")
        self.assertEqual(self.verdict(["upd-recip"]), 1)


@unittest.skipUnless(shutil.which("iverilog") and os.path.isdir(CELLS), "needs iverilog and the ASAP7 cell models")
class ResetTest(unittest.TestCase):
    """reset_sim.py on small netlists of ASAP7 cells."""

    def setUp(self):
        self.work = tempfile.mkdtemp(prefix="reset-check-")

    def tearDown(self):
        shutil.rmtree(self.work)

    def reset(self, top, netlist, control, tiles=()):
        paths = []
        for index, text in enumerate([netlist] + list(tiles)):
            paths.append(os.path.join(self.work, "netlist%d.v" % index))
            write(paths[-1], text)
        command = [sys.executable, RESET_SIM, "--run", "probe", "--top", top, "--netlist", paths[0],
                   "--cells", CELLS, "--out", os.path.join(self.work, "out"), "--control"] + control
        if tiles:
            command += ["--tiles"] + paths[1:]
        return subprocess.run(command, capture_output=True, text=True)

    def test_reset_flop_passes(self):
        result = self.reset("zr_probe", RESET_FLOP, ["out_vld"])
        self.assertEqual(result.returncode, 0, result.stdout + result.stderr)

    def test_flop_without_reset_fails(self):
        result = self.reset("zr_probe", FLUSHED_FLOP, ["out_vld"])
        self.assertNotEqual(result.returncode, 0)
        self.assertIn("before the first edge: out_vld = x", result.stdout)

    def test_tile_port_width_mismatch_fails(self):
        result = self.reset("zr_parent", PARENT, ["out_vld"], tiles=[TILE])
        self.assertNotEqual(result.returncode, 0)
        self.assertIn("warnings from iverilog", result.stdout + result.stderr)


# Set LAYOUT_CHECK_RUN to a routed run folder, such as build/pnr/upd-recip,
# to test check.tcl on a copy of it
@unittest.skipUnless(os.environ.get("LAYOUT_CHECK_RUN") and shutil.which("openroad") and os.environ.get("FLOW_HOME"),
                     "needs LAYOUT_CHECK_RUN, openroad and FLOW_HOME")
class CheckTest(unittest.TestCase):
    """check.tcl on a routed run whose clock net lost its wire."""

    def test_unrouted_clock_net_fails(self):
        source = os.path.abspath(os.environ["LAYOUT_CHECK_RUN"])
        run = os.path.basename(source)
        build = tempfile.mkdtemp(prefix="layout-check-")
        try:
            shutil.copytree(source, os.path.join(build, run), symlinks=True)
            odb = os.path.join(build, run, "results", "asap7", run, "base", "6_final.odb")

            # Remove the wire of the first clock net
            script = os.path.join(build, "unroute.tcl")
            write(script, """read_db %s
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] eq "CLOCK" && [$net getWire] ne "NULL"} {
    puts "unrouting [$net getName]"
    odb::dbWire_destroy [$net getWire]
    break
  }
}
write_db %s
""" % (odb, odb))
            subprocess.run(["openroad", "-exit", "-no_init", "-no_splash", script], check=True,
                           capture_output=True, text=True)
            subprocess.run(["make", "--no-print-directory", "-C", ROOT, "pnr-check-%s" % run, "PNR_BUILD=%s" % build],
                           check=True, capture_output=True, text=True)
            failures = summary.summarize(build, run)[0]
            self.assertIn("1 unrouted nets", failures)
        finally:
            shutil.rmtree(build)


if __name__ == "__main__":
    unittest.main(verbosity=2)
