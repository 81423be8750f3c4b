#!/usr/bin/env python3
"""Python wrapper of the Zaratite-DSP reference model library."""

import argparse
import ctypes
import os
import random
import re
import sys
from pathlib import Path

MAX_LANES = 52
MAX_SMPS = 2 * MAX_LANES
NCOEF = 84
NTAPS = 21


class ModelOut(ctypes.Structure):
    _fields_ = [
        ("fec_vld", ctypes.c_int),
        ("fec_idx", ctypes.c_uint64),
        ("hard", (ctypes.c_int * MAX_LANES) * 2),
        ("llr", ((ctypes.c_int * 4) * MAX_LANES) * 2),
        ("syn_phase", ctypes.c_int),
        ("syn_stb", ctypes.c_int),
        ("irq", ctypes.c_int),
        ("taps", (ctypes.c_int16 * 2) * NCOEF),
        ("taps_ep", ctypes.c_int),
    ]


AdcBeat = (ctypes.c_int8 * MAX_SMPS) * 4


class Sideband(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in
                ("vld", "cmt", "off", "scmt", "soff", "reacq", "pre")]


def default_lib():
    root = Path(__file__).resolve().parents[2]
    return str(root / "build" / "model" / "libzr_model.so")


def param_values(lanes):
    """Integer localparams of zr_params.vh at a lane count."""
    path = Path(__file__).resolve().parents[2] / "rtl" / "include" / "zr_params.vh"
    text = re.sub(r"//[^\n]*", "", path.read_text())
    values = {}
    for name, expr in re.findall(r"localparam\s+integer\s+(\w+)\s*=\s*([^;]+);", text):
        expr = " ".join(expr.split()).replace("`ZR_CFG_LANES", str(lanes)).replace("/", "//")
        try:
            values[name] = int(eval(expr, {}, dict(values)))
        except (NameError, SyntaxError):
            pass
    return values


def total_latency(lanes):
    """ZR_LAT_TOTAL of zr_params.vh at a lane count, which varies with ZR_LAT_CPR."""
    return param_values(lanes)["ZR_LAT_TOTAL"]


def read_tap_table(path):
    """Read ZR_TAP_BW and ZR_TAP_D from a tap-width include file."""
    text = Path(path).read_text()
    tables = {}
    for key in ("BW", "D"):
        body = re.search(r"ZR_TAP_%s\s*=\s*\{(.*?)\};" % key, text, re.S).group(1)
        body = re.sub(r"//[^\n]*", "", body)
        vals = [int(v) for v in re.findall(r"4'd(\d+)", body)]
        if len(vals) != NCOEF:
            raise ValueError("%s: ZR_TAP_%s has %d entries" % (path, key, len(vals)))
        # The concatenation lists coefficient 83 first
        tables[key] = list(reversed(vals))
    return tables["BW"], tables["D"]


class Model:
    """One instance of the bit-accurate model."""

    def __init__(self, lanes, bw=None, d=None, lib=None):
        self.handle = None
        self.lib = ctypes.CDLL(lib or os.environ.get("ZR_MODEL_LIB") or default_lib())
        self.lib.zr_model_new.restype = ctypes.c_void_p
        self.lib.zr_model_new.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_int),
                                          ctypes.POINTER(ctypes.c_int)]
        self.lib.zr_model_free.argtypes = [ctypes.c_void_p]
        self.lib.zr_model_reset.argtypes = [ctypes.c_void_p]
        self.lib.zr_model_apb.restype = ctypes.c_int
        self.lib.zr_model_apb.argtypes = [ctypes.c_void_p, ctypes.c_int, ctypes.c_uint32,
                                          ctypes.c_uint32, ctypes.c_uint32,
                                          ctypes.POINTER(ctypes.c_uint32)]
        self.lib.zr_model_probe_sb.argtypes = [ctypes.c_void_p, ctypes.c_char_p,
                                               ctypes.POINTER(Sideband)]
        self.lib.zr_model_probe_mimo.argtypes = [ctypes.c_void_p, ctypes.c_void_p,
                                                 ctypes.c_void_p]
        self.lib.zr_model_step.argtypes = [ctypes.c_void_p, ctypes.POINTER(AdcBeat),
                                           ctypes.POINTER(ModelOut)]
        bw = bw if bw is not None else [15] * NCOEF
        d = d if d is not None else [0] * NCOEF
        self.lanes = lanes
        self.handle = self.lib.zr_model_new(lanes, (ctypes.c_int * NCOEF)(*bw),
                                            (ctypes.c_int * NCOEF)(*d))
        if not self.handle:
            raise ValueError("model refused lanes=%d or the tap table" % lanes)
        self.out = ModelOut()
        self.adc = AdcBeat()

    def close(self):
        if self.handle:
            self.lib.zr_model_free(self.handle)
            self.handle = None

    def __del__(self):
        self.close()

    def reset(self):
        self.lib.zr_model_reset(self.handle)

    def write(self, addr, data, strb=0xF):
        """Complete a write at the next edge; returns PSLVERR."""
        rdata = ctypes.c_uint32()
        return self.lib.zr_model_apb(self.handle, 1, addr, data & 0xFFFFFFFF, strb,
                                     ctypes.byref(rdata))

    def read(self, addr):
        """Complete a read at the next edge; returns (PRDATA, PSLVERR)."""
        rdata = ctypes.c_uint32()
        err = self.lib.zr_model_apb(self.handle, 0, addr, 0, 0, ctypes.byref(rdata))
        return rdata.value, err

    def sideband(self, port):
        """Sideband that a port (csr, fe, tr, win, mimo, err, dmap) shows now."""
        sb = Sideband()
        if self.lib.zr_model_probe_sb(self.handle, port.encode(), ctypes.byref(sb)):
            raise ValueError("no port %s" % port)
        return sb

    def mimo(self):
        """Equalizer output [comp][lane], lane epochs and vld on the mimo_* ports."""
        z = ((ctypes.c_int * MAX_LANES) * 4)()
        ep = (ctypes.c_int * MAX_LANES)()
        vld = self.lib.zr_model_probe_mimo(self.handle, z, ep)
        lanes = self.lanes
        return [list(row)[:lanes] for row in z], list(ep)[:lanes], vld

    def step(self, adc=None):
        """One rising edge; adc is four sequences of 2L samples or None."""
        if adc is not None:
            for lane in range(4):
                row = self.adc[lane]
                for s, v in enumerate(adc[lane]):
                    row[s] = int(v)
        self.lib.zr_model_step(self.handle, ctypes.byref(self.adc), ctypes.byref(self.out))
        return self.out


# Register map as the self-test reads it from the register chapter

BORDER = re.compile(r"^=+( +=+)+\s*$")


def rst_tables(text):
    """Yield (first heading, headings, rows) of every simple table."""
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        if not BORDER.match(lines[i]):
            i += 1
            continue
        starts = [m.start() for m in re.finditer(r"=+", lines[i])]
        j = i + 1
        while j < len(lines) and not BORDER.match(lines[j]):
            j += 1
        k = j + 1
        while k < len(lines) and not BORDER.match(lines[k]):
            k += 1

        def cells(line):
            out = []
            for n, start in enumerate(starts):
                end = starts[n + 1] if n + 1 < len(starts) else len(line)
                out.append(line[start:end].strip())
            return out

        header = [" ".join(c) for c in zip(*[cells(x) for x in lines[i + 1:j]])]
        rows = []
        for line in lines[j + 1:k]:
            if not line.strip():
                continue
            row = cells(line)
            if row[0] == "" and rows:
                rows[-1] = [(a + " " + b).strip() for a, b in zip(rows[-1], row)]
            else:
                rows.append(row)
        yield header[0].strip(), [h.strip() for h in header], rows
        i = k + 1


def register_map(path, lanes):
    """Return {name: (address, reset value or None)} from the register chapter."""
    text = Path(path).read_text()
    regs = {}
    word_resets = {}
    for _, header, rows in rst_tables(text):
        if header[:2] == ["Register", "Reset"]:
            for name, value in rows:
                m = re.match(r"(0x[0-9A-Fa-f]+)(?: \((0x[0-9A-Fa-f]+) at (\d+) lanes\))?", value)
                word = int(m.group(1), 16)
                if m.group(2) and int(m.group(3)) == lanes:
                    word = int(m.group(2), 16)
                word_resets[name] = word
            continue
        if "Register" not in header:
            continue
        col = {h: n for n, h in enumerate(header)}
        reset_col = next((n for h, n in col.items() if h.startswith("Reset")), None)
        bits_col = col.get("Bits", col.get("Bit"))
        if bits_col is None:
            continue
        for row in rows:
            name = row[col["Register"]]
            if "Address" in col:
                addr = int(row[col["Address"]], 16)
            else:
                m = re.search(r"``%s`` (?:is )?at (0x[0-9A-Fa-f]+)" % name, text)
                if not m:
                    raise ValueError("no address for %s" % name)
                addr = int(m.group(1), 16)
            bits = row[bits_col]
            lsb = int(bits.split(":")[-1])
            reset = row[reset_col] if reset_col is not None else ""
            old = regs.get(name, (addr, 0))
            value = old[1]
            m = re.match(r"(0x[0-9A-Fa-f]+|\d+)\b", reset)
            if value is None or not m:
                value = None
            else:
                value |= int(m.group(1), 0) << lsb
            regs[name] = (addr, value)
    for name, word in word_resets.items():
        regs[name] = (regs[name][0], word)
    for name, addr in re.findall(r"``(\w+)`` at (0x[0-9A-Fa-f]+) is [^.]*reset value of 0", text):
        regs[name] = (int(addr, 16), 0)
    m = re.search(r"\b%d-lane\s+build\s+(?:reads\s+``CONFIG``\s+)?as\s+(0x[0-9A-Fa-f]+)" % lanes, text)
    if m and "CONFIG" in regs:
        regs["CONFIG"] = (regs["CONFIG"][0], int(m.group(1), 16))
    return regs


# Self-test

class SelfTest:
    def __init__(self, args, lanes, taps=None):
        self.lanes = lanes
        self.bw, self.d = read_tap_table(taps) if taps else ([15] * NCOEF, [0] * NCOEF)
        self.table = Path(taps).name if taps else "reference"
        self.model = Model(lanes, self.bw, self.d, lib=args.lib)
        self.rng = random.Random(1)
        self.cycle = 0
        self.failures = 0
        self.next_idx = 0
        self.quiet = True
        self.first_vld = None
        self.regs = register_map(args.regs, lanes)
        self.addr = {name: a for name, (a, _) in self.regs.items()}

    def check(self, cond, what):
        if not cond:
            self.failures += 1
            print("selftest: FAIL %s (cycle %d)" % (what, self.cycle))

    def adc(self):
        n = 2 * self.lanes
        if self.quiet:
            return [[0] * n for _ in range(4)]
        return [[self.rng.randint(-60, 60) for _ in range(n)] for _ in range(4)]

    def step(self, count=1):
        for _ in range(count):
            out = self.model.step(self.adc())
            self.cycle += 1
            if out.fec_vld:
                if self.first_vld is None:
                    self.first_vld = self.cycle
                    first = total_latency(self.lanes) + 3
                    self.check(self.cycle == first,
                               "fec_vld rose at cycle %d, not %d" % (self.cycle, first))
                self.check(out.fec_idx == self.next_idx,
                           "fec_idx %d, expected %d" % (out.fec_idx, self.next_idx))
                self.next_idx = out.fec_idx + self.lanes
                for pol in range(2):
                    for j in range(self.lanes):
                        self.check(0 <= out.hard[pol][j] < 16, "hard bits out of range")
                        for b in range(4):
                            self.check(-31 <= out.llr[pol][j][b] <= 31, "LLR out of range")
            elif self.next_idx:
                self.check(False, "fec_vld fell after it rose")
        return out

    def read(self, name, offset=0):
        data, err = self.model.read(self.addr[name] + offset)
        self.step()
        return data, err

    def write(self, name, value, strb=0xF, offset=0):
        err = self.model.write(self.addr[name] + offset, value, strb)
        self.step()
        return err

    def run(self):
        m = self.model
        print("selftest: model at %d lanes, %s tap table, %d registers in the map"
              % (self.lanes, self.table, len(self.regs)))

        # reset release
        m.reset()
        for _ in range(3):
            self.check(m.write(self.addr["INT_ENABLE"], 1) == 0, "write refused during reset")
            self.step()
        data, _ = self.read("INT_ENABLE")
        self.check(data == 0, "a write before pready rose took effect")

        # reset values
        print("selftest: checking reset values")
        checked = 0
        for name, (addr, value) in sorted(self.regs.items()):
            if value is None or name.startswith("INDEX"):
                continue
            data, err = self.read(name)
            self.check(err == 0, "read of %s refused" % name)
            self.check(data == value, "%s reads 0x%08x, reset 0x%08x" % (name, data, value))
            checked += 1
        print("selftest: %d reset values checked" % checked)

        # input index and refusals
        lo, _ = m.read(self.addr["INDEX_LO"])
        self.step()
        self.check(lo == self.lanes * (self.cycle - 3),
                   "INDEX_LO %d at cycle %d" % (lo, self.cycle))
        _, err = self.read("ID", 0x8)
        self.check(err == 1, "unmapped read accepted")
        self.check(self.write("ID", 0) == 1, "write to ID accepted")
        self.check(self.write("MODE", 0) == 0, "write to MODE refused")
        data, _ = self.read("MODE")
        self.check(data == 0, "MODE readback")
        if self.lanes == 4:
            self.check(self.write("UPD_CTRL", 0x603) == 1, "MSEL 3 accepted at 4 lanes")

        # snapshot of the reset taps
        print("selftest: snapshot and tap window")
        seq, _ = self.read("SNAP_SEQ")
        self.write("CMD", 2)
        self.step(2)
        seq2, _ = self.read("SNAP_SEQ")
        self.check(seq2 == seq + 1, "SNAP_SEQ did not advance")
        centre, _ = self.read("ID", 0x800 + 4 * 10)
        self.check(centre == 24576, "snapshot centre tap 0x%x" % centre)

        self.host_saturation()

        # commit with a tap preload
        print("selftest: preload commit")
        self.write("INT_ENABLE", 1)
        for c in range(84):
            self.write("ID", (c * 300) & 0x7FFF, offset=0x800 + 4 * c)
        index, _ = self.read("INDEX_LO")
        self.write("CMT_IDX_LO", index + 3 * self.lanes)
        self.write("CMT_IDX_HI", 0)
        self.check(self.write("CMT_CTRL", 0x5) == 1, "arm accepted with S too close")
        status, _ = self.read("STATUS")
        self.check(status & 0x10, "ARM_REFUSED not set")
        self.write("INT_STATUS", 0x1F)
        index, _ = self.read("INDEX_LO")
        s = index + 6 * self.lanes + 5
        self.write("CMT_IDX_LO", s)
        self.check(self.write("CMT_CTRL", 0x5) == 0, "arm refused")
        self.check(self.write("MODE", 1) == 1, "shadow write accepted while locked")
        done_at = None
        for _ in range(200):
            status, _ = self.read("STATUS")
            if status & 0x8:
                done_at = self.cycle
                break
        self.check(done_at is not None, "commit never completed")
        out = self.step()
        self.check(out.irq == 1, "irq low after the commit completed")
        want = self.stored(5, 1500)
        self.check(out.taps[5][0] == want, "tap 5 is %d after the preload, expected %d"
                   % (out.taps[5][0], want))
        print("selftest: commit at S=%d done at cycle %s" % (s, done_at))
        self.preload_lanes()

        # commits at several lane offsets
        for off in sorted({0, 1, 7 % self.lanes, self.lanes - 1}):
            self.commit_at(off)
        self.commit_next()
        self.cancel()
        self.loss_of_signal()
        self.reacquire()

        # random traffic
        print("selftest: random traffic")
        self.quiet = False
        for _ in range(300):
            self.step()
        self.check(self.next_idx > 0, "fec_vld never rose")
        print("selftest: %d cycles, last index %d, %d failures at %d lanes"
              % (self.cycle, self.next_idx - self.lanes, self.failures, self.lanes))


    def stored(self, c, value):
        """Host value in Q0.15 as the tap register stores it."""
        shift = 15 - self.bw[c]
        if shift:
            value = (value + (1 << (shift - 1)) - (value < 0)) >> shift
        limit = 1 << (self.bw[c] - self.d[c])
        return max(-limit, min(limit - 1, value))

    def host_saturation(self):
        """A host write beyond a tap's stored width saturates and is counted."""
        c = min(range(NCOEF), key=lambda i: 1 + self.bw[i] - self.d[i])
        before, _ = self.read("CNT_TAP_SAT")
        self.write("ID", 0x7FFF7FFF, offset=0x800 + 4 * c)
        shift = 15 - self.bw[c]
        rounded = (0x7FFF + (1 << shift >> 1)) >> shift
        sat = 2 if self.stored(c, 0x7FFF) != rounded else 0
        self.step(3)
        after, _ = self.read("CNT_TAP_SAT")
        self.check(after - before == sat, "CNT_TAP_SAT moved by %d, expected %d"
                   % (after - before, sat))
        print("selftest: host write to coefficient %d counted %d saturations" % (c, after - before))

    def wait_unlocked(self):
        for _ in range(100):
            status, _ = self.read("STATUS")
            if not status & 0x4:
                return
        self.check(False, "bank stays locked")

    def commit_at(self, off):
        """Arm a commit at lane offset off and follow its markers."""
        self.wait_unlocked()
        self.write("INT_STATUS", 0x1F)
        index, _ = self.read("INDEX_LO")
        s = index + 5 * self.lanes + off
        self.write("CMT_IDX_LO", s)
        self.check(self.write("CMT_CTRL", 1) == 0, "arm at offset %d refused" % off)
        p = 2 * s - 14
        seen = {}
        for _ in range(80):
            self.step()
            sb = self.model.sideband("csr")
            beat = self.cycle - 3
            if sb.cmt:
                seen["cmt"] = (beat, sb.off, self.cycle)
            if sb.scmt:
                seen["scmt"] = (beat, sb.soff)
            if self.model.sideband("dmap").cmt:
                seen["dmap"] = self.cycle
            if "dmap" in seen:
                break
        L = self.lanes
        self.check(seen.get("cmt", (0, 0))[:2] == (s // L, s % L),
                   "cmt marker %s for S=%d" % (seen.get("cmt"), s))
        self.check(seen.get("scmt") == (p // (2 * L), p % (2 * L)),
                   "scmt marker %s for P=%d" % (seen.get("scmt"), p))
        self.check(seen.get("dmap", 0) - seen.get("cmt", (0, 0, 0))[2] == total_latency(L),
                   "marker took %s cycles to zr_dmap" % (seen.get("dmap", 0) - seen.get("cmt", (0, 0, 0))[2]))
        status, _ = self.read("STATUS")
        self.check(status & 0xF == 0x6, "STATUS 0x%x in the completion cycle" % status)
        status, _ = self.read("STATUS")
        self.check(status & 0xF == 0x8, "STATUS 0x%x after the commit" % status)
        print("selftest: commit at offset %d: markers %s" % (off, seen))

    def preload_lanes(self):
        """A preload at a mid-beat S reaches lanes j with Lb + j >= S only."""
        self.wait_unlocked()
        off = min(5, self.lanes - 1)
        index, _ = self.read("INDEX_LO")
        s = index + 6 * self.lanes + off
        self.write("CMT_IDX_LO", s)
        self.check(self.write("CMT_CTRL", 0x5) == 0, "preload arm refused")
        old = self.step().taps_ep
        checked = 0
        for _ in range(60):
            self.step()
            if not self.model.sideband("mimo").cmt:
                continue
            _, ep, _ = self.model.mimo()
            want = [old if j < off else (old + 1) % 32 for j in range(self.lanes)]
            self.check(ep == want, "lane epochs %s on the preload beat, expected %s" % (ep, want))
            self.step()
            _, ep, _ = self.model.mimo()
            self.check(ep == [(old + 1) % 32] * self.lanes, "lane epochs %s after the preload beat" % ep)
            checked = 1
            break
        self.check(checked, "preload beat never reached zr_mimo")
        print("selftest: preload at offset %d switched lanes %d and up" % (off, off))

    def commit_next(self):
        self.wait_unlocked()
        index, _ = self.read("INDEX_LO")
        self.check(self.write("CMT_CTRL", 0x9) == 0, "NEXT arm refused")
        s, _ = self.read("CMT_IDX_LO")
        self.check(s == index + 4 * self.lanes, "NEXT commit index %d, input index %d" % (s, index))
        self.wait_unlocked()

    def cancel(self):
        self.check(self.write("CMT_CTRL", 2) == 1, "cancel without a commit accepted")
        status, _ = self.read("STATUS")
        self.check(status & 0x20, "CANCEL_REFUSED not set")
        index, _ = self.read("INDEX_LO")
        self.write("CMT_IDX_LO", index + 50 * self.lanes)
        self.write("INT_STATUS", 0x1F)
        self.check(self.write("CMT_CTRL", 1) == 0, "far arm refused")
        self.check(self.write("CMT_CTRL", 3) == 1, "arm with cancel accepted")
        self.check(self.write("CMT_CTRL", 2) == 0, "cancel refused")
        status, _ = self.read("STATUS")
        self.check(status & 0x27 == 0, "STATUS 0x%x after a cancel" % status)
        pending, _ = self.read("INT_STATUS")
        self.check(pending & 0x2, "CMT_FAIL not set by the cancel")
        print("selftest: cancel checked")

    def loss_of_signal(self):
        """The quiet input since reset holds loss of signal, noise releases it."""
        status, _ = self.read("STATUS")
        self.check(status & 0x1000, "no loss of signal on a quiet input")
        self.quiet = False
        self.step(300)
        status, _ = self.read("STATUS")
        self.check(not status & 0x1000, "loss of signal held on a noisy input")
        count, _ = self.read("CNT_LOS_LO")
        self.check(count == 1, "CNT_LOS_LO %d after one loss of signal" % count)
        print("selftest: loss of signal checked")

    def reacquire(self):
        ep = self.step().taps_ep
        self.write("CMD", 1)
        at = None
        for _ in range(30):
            out = self.step()
            if at is None and self.model.sideband("csr").reacq:
                at = self.cycle
            if out.taps_ep != ep:
                break
        # zr_upd writes the event ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 1
        # cycles after csr_sb, and the taps show it a cycle later
        p = param_values(4)
        want = p["ZR_LAT_FE"] + p["ZR_LAT_TR"] + p["ZR_LAT_WIN"] - p["ZR_LAT_DIST"]
        self.check(at is not None and self.cycle - at == want,
                   "reacquisition reached the taps after %s cycles" % (None if at is None else self.cycle - at))
        self.check(out.taps_ep == (ep + 1) % 32, "epoch %d after a reacquisition" % out.taps_ep)
        print("selftest: reacquisition checked")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--selftest", action="store_true", help="run the self-test")
    parser.add_argument("--lib", default=None, help="path of libzr_model.so")
    parser.add_argument("--lanes", type=int, nargs="+", default=[8])
    parser.add_argument("--regs", default="doc/registers.rst", help="register chapter")
    parser.add_argument("--taps", default=None, help="tap-width include for an extra run at 8 lanes")
    args = parser.parse_args()
    if not args.selftest:
        parser.print_help()
        return 0
    failures = 0
    for lanes in args.lanes:
        test = SelfTest(args, lanes)
        test.run()
        failures += test.failures
    if args.taps:
        test = SelfTest(args, 8, args.taps)
        test.run()
        failures += test.failures
    if failures:
        print("TEST FAIL model-selftest: %d failures" % failures)
        return 1
    print("TEST PASS model-selftest")
    return 0


if __name__ == "__main__":
    sys.exit(main())
