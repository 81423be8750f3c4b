#!/usr/bin/env python3
"""Zaratite-DSP channel model wrapper and accuracy helpers"""

import argparse
import ctypes
import math
import os
import sys

# Keep OpenBLAS to one thread before NumPy loads it. Its thread pool makes the
# small least-squares solves here about a hundred times slower.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402
from scipy.optimize import brentq  # noqa: E402
from scipy.special import erfc  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFAULT_LIB = os.path.join(ROOT, "build", "chan", "libzr_chan.so")
DEFAULT_SET = os.path.join(ROOT, "dv", "tests", "cases", "channels.txt")

QPSK = 0
QAM16 = 1
NO_NOISE = 200.0
MAX_LANES = 52
MAX_SMPS = 2 * MAX_LANES
C_LIGHT = 299792458.0
LAMBDA = 1550e-9
D_SSMF = 17e-6

FORMATS = {"qpsk": QPSK, "16qam": QAM16}


# Channel set parser
def default_cfg():
    return {
        "name": "default",
        "fmt": QAM16,
        "fmt2": QAM16,
        "switch_sym": -1,
        "snr_db": NO_NOISE,
        "km": 0.0,
        "rot_hz": 0.0,
        "sop_deg": 0.0,
        "dgd_ps": 0.0,
        "foffset_hz": 0.0,
        "linewidth_hz": 0.0,
        "skew_x_ps": 0.0,
        "skew_y_ps": 0.0,
        "ppm": 0.0,
        "baud": 25e9,
        "rolloff": 0.1,
        "adc_rms": 40.0,
        "los_rms": 1.0,
        "seed": 1,
        "iq_gain_x_db": 0.0,
        "iq_gain_y_db": 0.0,
        "iq_phase_x_deg": 0.0,
        "iq_phase_y_deg": 0.0,
    }


def _real(text):
    return NO_NOISE if text == "inf" else float(text)


def set_field(cfg, key, value):
    """Set one field from text, as zr_chan_cfg_set() does."""
    if key == "name":
        if len(value) >= 32:
            raise ValueError("name too long: " + value)
        cfg["name"] = value
    elif key == "format":
        parts = value.split(">")
        if len(parts) > 2 or any(p not in FORMATS for p in parts):
            raise ValueError("bad format: " + value)
        cfg["fmt"] = FORMATS[parts[0]]
        cfg["fmt2"] = FORMATS[parts[-1]]
    elif key in ("switch_sym", "seed"):
        cfg[key] = int(value)
    elif key == "skew_ps":
        cfg["skew_x_ps"] = _real(value)
        cfg["skew_y_ps"] = -_real(value)
    elif key in ("iq_gain_db", "iq_phase_deg"):
        base = key.rsplit("_", 1)
        cfg[base[0] + "_x_" + base[1]] = _real(value)
        cfg[base[0] + "_y_" + base[1]] = _real(value)
    elif key in cfg and key != "name":
        cfg[key] = _real(value)
    else:
        raise ValueError("unknown field: " + key)


def load_set(path=DEFAULT_SET):
    """Read the channel set into a list of dictionaries."""
    header = None
    channels = []
    with open(path) as file:
        for lineno, line in enumerate(file, 1):
            words = line.split("#", 1)[0].split()
            if header is None:
                if words:
                    header = words
                continue
            if not words:
                continue
            if len(words) > len(header):
                raise ValueError("%s line %d: %d fields, header has %d"
                                 % (path, lineno, len(words), len(header)))
            cfg = default_cfg()
            for key, value in zip(header, words):
                set_field(cfg, key, value)
            channels.append(cfg)
    if header is None:
        raise ValueError(path + " has no header line")
    return channels


def find(name, path=DEFAULT_SET):
    for cfg in load_set(path):
        if cfg["name"] == name:
            return cfg
    raise KeyError("no channel %s in %s" % (name, path))


# ctypes binding
class ChanCfg(ctypes.Structure):
    _fields_ = [
        ("name", ctypes.c_char * 32),
        ("fmt", ctypes.c_int),
        ("fmt2", ctypes.c_int),
        ("switch_sym", ctypes.c_int64),
        ("snr_db", ctypes.c_double),
        ("km", ctypes.c_double),
        ("rot_hz", ctypes.c_double),
        ("sop_deg", ctypes.c_double),
        ("dgd_ps", ctypes.c_double),
        ("foffset_hz", ctypes.c_double),
        ("linewidth_hz", ctypes.c_double),
        ("skew_ps", ctypes.c_double * 2),
        ("ppm", ctypes.c_double),
        ("baud", ctypes.c_double),
        ("rolloff", ctypes.c_double),
        ("adc_rms", ctypes.c_double),
        ("los_rms", ctypes.c_double),
        ("seed", ctypes.c_uint64),
        ("iq_gain_db", ctypes.c_double * 2),
        ("iq_phase_deg", ctypes.c_double * 2),
    ]


def to_struct(cfg):
    out = ChanCfg()
    for key, _ in ChanCfg._fields_:
        if key == "name":
            out.name = cfg["name"].encode()
        elif key == "skew_ps":
            out.skew_ps[0] = cfg["skew_x_ps"]
            out.skew_ps[1] = cfg["skew_y_ps"]
        elif key in ("iq_gain_db", "iq_phase_deg"):
            base = key.rsplit("_", 1)
            getattr(out, key)[0] = cfg[base[0] + "_x_" + base[1]]
            getattr(out, key)[1] = cfg[base[0] + "_y_" + base[1]]
        else:
            setattr(out, key, cfg[key])
    return out


def from_struct(st):
    cfg = {}
    for key, _ in ChanCfg._fields_:
        if key == "name":
            cfg["name"] = st.name.decode()
        elif key == "skew_ps":
            cfg["skew_x_ps"] = st.skew_ps[0]
            cfg["skew_y_ps"] = st.skew_ps[1]
        elif key in ("iq_gain_db", "iq_phase_deg"):
            base = key.rsplit("_", 1)
            cfg[base[0] + "_x_" + base[1]] = getattr(st, key)[0]
            cfg[base[0] + "_y_" + base[1]] = getattr(st, key)[1]
        else:
            cfg[key] = getattr(st, key)
    return cfg


_lib = None


def library(path=None):
    """Load libzr_chan.so once and declare its functions."""
    global _lib
    if _lib is not None:
        return _lib
    lib = ctypes.CDLL(path or os.environ.get("ZR_CHAN_LIB", DEFAULT_LIB))
    ptr = ctypes.c_void_p
    lib.zr_chan_cfg_size.restype = ctypes.c_int
    lib.zr_chan_set_load.argtypes = [ctypes.c_char_p, ctypes.POINTER(ChanCfg), ctypes.c_int]
    lib.zr_chan_set_load.restype = ctypes.c_int
    lib.zr_chan_new.argtypes = [ctypes.POINTER(ChanCfg), ctypes.c_int]
    lib.zr_chan_new.restype = ptr
    lib.zr_chan_free.argtypes = [ptr]
    lib.zr_chan_beat.argtypes = [ptr, ctypes.c_double, ctypes.c_void_p]
    lib.zr_chan_skip.argtypes = [ptr, ctypes.c_int64]
    lib.zr_chan_set_los.argtypes = [ptr, ctypes.c_int]
    lib.zr_chan_set_switch.argtypes = [ptr, ctypes.c_int, ctypes.c_int64]
    lib.zr_chan_set_switch.restype = ctypes.c_int
    lib.zr_chan_beats.argtypes = [ptr]
    lib.zr_chan_beats.restype = ctypes.c_int64
    lib.zr_chan_tx_pos.argtypes = [ptr]
    lib.zr_chan_tx_pos.restype = ctypes.c_double
    lib.zr_chan_scale.argtypes = [ptr]
    lib.zr_chan_scale.restype = ctypes.c_double
    lib.zr_chan_tx.argtypes = [ptr, ctypes.c_int64, ctypes.c_int,
                               ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
    lib.zr_chan_tx.restype = ctypes.c_int
    lib.zr_chan_tx_hard.argtypes = [ptr, ctypes.c_int64, ctypes.c_int, ctypes.c_int]
    lib.zr_chan_tx_hard.restype = ctypes.c_int
    if lib.zr_chan_cfg_size() != ctypes.sizeof(ChanCfg):
        raise RuntimeError("zr_chan_cfg layout differs from ChanCfg")
    _lib = lib
    return lib


def load_set_c(path=DEFAULT_SET):
    """Read the channel set with the C parser."""
    lib = library()
    table = (ChanCfg * 64)()
    n = lib.zr_chan_set_load(path.encode(), table, 64)
    if n < 0:
        raise ValueError("C parser refused " + path)
    return [from_struct(table[i]) for i in range(n)]


class Channel:
    """One channel instance producing ADC beats of 2 x lanes samples."""

    def __init__(self, cfg, lanes):
        self.lib = library()
        self.cfg = dict(cfg)
        self.lanes = lanes
        self._struct = to_struct(cfg)
        self.handle = self.lib.zr_chan_new(ctypes.byref(self._struct), lanes)
        if not self.handle:
            raise RuntimeError("zr_chan_new refused " + cfg["name"])
        self._buf = np.zeros((4, MAX_SMPS), dtype=np.int8)

    def close(self):
        if self.handle:
            self.lib.zr_chan_free(self.handle)
            self.handle = None

    def __del__(self):
        self.close()

    def beat(self, phase=0.0):
        """Next beat as an int8 array [lane XI, XQ, YI, YQ][sample]."""
        self.lib.zr_chan_beat(self.handle, phase, self._buf.ctypes.data)
        return self._buf[:, :2 * self.lanes].copy()

    def beats(self, count, phase=0.0):
        """count beats joined into complex streams x and y at 2 samples per symbol."""
        out = np.empty((4, count * 2 * self.lanes), dtype=np.int8)
        width = 2 * self.lanes
        for b in range(count):
            self.lib.zr_chan_beat(self.handle, phase, self._buf.ctypes.data)
            out[:, b * width:(b + 1) * width] = self._buf[:, :width]
        samples = out.astype(np.float64)
        return samples[0] + 1j * samples[1], samples[2] + 1j * samples[3]

    def skip(self, count):
        self.lib.zr_chan_skip(self.handle, count)

    def set_los(self, los):
        self.lib.zr_chan_set_los(self.handle, 1 if los else 0)

    def set_switch(self, fmt, k):
        return self.lib.zr_chan_set_switch(self.handle, fmt, k) == 0

    def tx_pos(self):
        return self.lib.zr_chan_tx_pos(self.handle)

    def scale(self):
        return self.lib.zr_chan_scale(self.handle)

    def tx(self, first, count):
        """Transmitted levels of symbols first .. first+count-1: (x, y, fmt)."""
        level_i = ctypes.c_int()
        level_q = ctypes.c_int()
        sym = np.zeros((2, count), dtype=np.complex128)
        fmt = np.zeros(count, dtype=np.int8)
        for n in range(count):
            for pol in range(2):
                f = self.lib.zr_chan_tx(self.handle, first + n, pol,
                                        ctypes.byref(level_i), ctypes.byref(level_q))
                if f < 0:
                    raise IndexError("symbol %d is not in the history" % (first + n))
                sym[pol, n] = level_i.value + 1j * level_q.value
                fmt[n] = f
        return sym[0], sym[1], fmt


# Double-precision receiver helpers
def rrc_amplitude(f, rolloff):
    """Root-raised-cosine amplitude, f in units of the baud rate."""
    af = np.abs(f)
    lo = 0.5 * (1.0 - rolloff)
    hi = 0.5 * (1.0 + rolloff)
    amp = np.where(af <= lo, 1.0, 0.0)
    edge = (af > lo) & (af < hi)
    amp[edge] = np.cos(np.pi / (2.0 * rolloff) * (af[edge] - lo))
    return amp


def matched_filter(x, rolloff=0.1, km=0.0, baud=25e9, sps=2):
    """RRC matched filter with optional dispersion compensation, circular."""
    n = len(x)
    f = np.fft.fftfreq(n, d=1.0 / sps)
    spectrum = np.fft.fft(x) * rrc_amplitude(f, rolloff)
    if km:
        phase = math.pi * D_SSMF * km * 1e3 * LAMBDA ** 2 / C_LIGHT * (f * baud) ** 2
        spectrum *= np.exp(-1j * phase)
    return np.fft.ifft(spectrum)


def normalize(levels, fmt):
    """Integer levels to unit average power per polarization."""
    scale = np.where(np.asarray(fmt) == QAM16, 1.0 / math.sqrt(10.0), 1.0 / math.sqrt(2.0))
    return levels * scale


def resolve_quadrant(rx, tx):
    """Rotate rx by the multiple of 90 degrees that best matches tx."""
    best = max(range(4), key=lambda r: np.real(np.vdot(tx, rx * (1j) ** -r)))
    return rx * (1j) ** -best, best


def measure_snr(rx, tx):
    """SNR in dB of rx against the transmitted symbols tx, after quadrant resolution."""
    rx, _ = resolve_quadrant(np.asarray(rx), np.asarray(tx))
    gain = np.vdot(tx, rx) / np.vdot(tx, tx)
    err = rx / gain - tx
    return 10.0 * math.log10(np.sum(np.abs(tx) ** 2) / np.sum(np.abs(err) ** 2))


def decide(rx, fmt):
    """Nearest integer levels of unit-power symbols."""
    fmt = np.asarray(fmt)

    def axis(v, is_qam):
        qam = np.clip(2.0 * np.floor(v * math.sqrt(10.0) / 2.0) + 1.0, -3.0, 3.0)
        qpsk = np.where(v >= 0.0, 1.0, -1.0)
        return np.where(is_qam, qam, qpsk)

    is_qam = fmt == QAM16
    return axis(rx.real, is_qam) + 1j * axis(rx.imag, is_qam)


def gray_bits(levels):
    """Gray bits per axis: -3 -> 00, -1 -> 01, 1 -> 11, 3 -> 10; QPSK uses the first."""
    def axis(v):
        return np.stack([(v > 0).astype(int), (np.abs(v) < 2).astype(int)])
    return np.concatenate([axis(levels.real), axis(levels.imag)])


def count_bit_errors(rx, tx_levels, fmt):
    """Bit errors and bits of rx (unit power, gain corrected) against tx levels."""
    fmt = np.asarray(fmt)
    got = gray_bits(decide(rx, fmt))
    want = gray_bits(tx_levels)
    used = np.ones_like(got, dtype=bool)
    used[[1, 3], :] = fmt == QAM16
    return int(np.sum((got != want) & used)), int(np.sum(used))


def measure_ber(rx, tx_levels, fmt):
    """BER of rx against transmitted levels after quadrant resolution and gain."""
    tx = normalize(tx_levels, fmt)
    rx, _ = resolve_quadrant(np.asarray(rx), tx)
    gain = np.vdot(tx, rx) / np.vdot(tx, tx)
    errors, bits = count_bit_errors(rx / gain, tx_levels, fmt)
    return errors / bits, errors, bits


def ber_16qam(snr_db):
    """Closed-form Gray 16QAM BER in AWGN at Es/N0 = snr_db."""
    x = np.sqrt(10.0 ** (np.asarray(snr_db) / 10.0) / 10.0)
    return (3.0 * erfc(x) + 2.0 * erfc(3.0 * x) - erfc(5.0 * x)) / 8.0


def ber_qpsk(snr_db):
    """Closed-form Gray QPSK BER in AWGN at Es/N0 = snr_db."""
    return 0.5 * erfc(np.sqrt(10.0 ** (np.asarray(snr_db) / 10.0) / 2.0))


def snr_for_ber_16qam(ber):
    """Es/N0 in dB at which the closed-form 16QAM curve gives ber."""
    return brentq(lambda s: ber_16qam(s) - ber, -10.0, 40.0)


def widely_linear_snr(rx2, tx, taps=9, block=2000):
    """SNR in dB after a data-aided widely linear 2x2 FIR at 2 samples per
    symbol, fitted per block of symbols. rx2 holds both polarizations."""
    half = taps // 2
    n = len(tx[0])
    signal = error = 0.0
    for start in range(half, n - half - block + 1, block):
        rows = 2 * np.arange(start, start + block)
        cols = []
        for pol in range(2):
            for d in range(-half, half + 1):
                cols.append(rx2[pol][rows + d])
                cols.append(np.conj(rx2[pol][rows + d]))
        a = np.stack(cols, axis=1)
        gram = a.conj().T @ a
        for pol in range(2):
            want = tx[pol][start:start + block]
            coef = np.linalg.solve(gram, a.conj().T @ want)
            error += np.sum(np.abs(a @ coef - want) ** 2)
            signal += np.sum(np.abs(want) ** 2)
    return 10.0 * math.log10(signal / error)


def align(rx, tx, max_delay):
    """Integer delay d and quadrant with rx[n] best matching tx[n - d]."""
    best = None
    n = len(rx) - 2 * max_delay
    for d in range(-max_delay, max_delay + 1):
        seg_rx = rx[max_delay:max_delay + n]
        seg_tx = tx[max_delay - d:max_delay - d + n]
        corr = abs(np.vdot(seg_tx, seg_rx))
        if best is None or corr > best[0]:
            best = (corr, d)
    return best[1]


# Sanity test
class Sanity:
    def __init__(self, set_path):
        self.set_path = set_path
        self.failures = 0

    def check(self, ok, what):
        print("chan-sanity: %-58s %s" % (what, "ok" if ok else "FAILED"), flush=True)
        if not ok:
            self.failures += 1

    def receive(self, name, symbols, lanes=8, km=None):
        """Run a channel, matched-filter it and return rx, tx levels and format per pol."""
        cfg = find(name, self.set_path)
        chan = Channel(cfg, lanes)
        beats = -(-symbols // lanes)
        x, y = chan.beats(beats)
        comp_km = cfg["km"] if km is None else km
        rx = [matched_filter(s, cfg["rolloff"], comp_km, cfg["baud"])[0::2] for s in (x, y)]
        tx_x, tx_y, fmts = chan.tx(0, len(rx[0]))
        tx = [tx_x, tx_y]
        chan.close()

        # Drop the ends, where the circular filter wraps
        edge = 200
        keep = slice(edge, len(rx[0]) - edge)
        return ([r[keep] for r in rx], [t[keep] for t in tx], fmts[keep])

    def offset_check(self, cfg, symbols=8000, block=64):
        """Derotate by the set offset, track phase on known symbols, return SNR and residual."""
        chan = Channel(cfg, 8)
        x, _ = chan.beats(-(-symbols // 8))
        t = np.arange(len(x)) / (2.0 * cfg["baud"])
        x = x * np.exp(-2j * math.pi * cfg["foffset_hz"] * t)
        rx = matched_filter(x, cfg["rolloff"], cfg["km"], cfg["baud"])[0::2]
        tx, _, fmt = chan.tx(0, len(rx))
        chan.close()
        nblk = (len(rx) - 400) // block
        rx = rx[200:200 + nblk * block]
        tx = normalize(tx[200:200 + nblk * block], fmt[200:200 + nblk * block])
        corr = np.sum((rx * np.conj(tx)).reshape(nblk, block), axis=1)
        residual = np.angle(np.sum(corr[1:] * np.conj(corr[:-1]))) / block
        rx = rx * np.repeat(np.exp(-1j * np.angle(corr)), block)
        return measure_snr(rx, tx), residual / (2.0 * math.pi) * cfg["baud"]

    def run(self):
        print("chan-sanity: channel set " + os.path.relpath(self.set_path, ROOT), flush=True)

        # Both parsers must read the same set
        py_set = load_set(self.set_path)
        c_set = load_set_c(self.set_path)
        same = len(py_set) == len(c_set) and all(
            all(p[k] == c[k] for k in p) for p, c in zip(py_set, c_set))
        print("chan-sanity: %d channels read by Python, %d by C" % (len(py_set), len(c_set)))
        self.check(same, "Python and C parsers agree on every field")

        # Clean channels recover every symbol
        for name, floor_db in (("ideal", 30.0), ("ideal-qpsk", 30.0)):
            rx, tx, fmt = self.receive(name, 8000)
            for pol in range(2):
                txn = normalize(tx[pol], fmt)
                snr = measure_snr(rx[pol], txn)
                ber, errors, bits = measure_ber(rx[pol], tx[pol], fmt)
                print("chan-sanity: %s pol %d: SNR %.2f dB, %d of %d bits wrong"
                      % (name, pol, snr, errors, bits), flush=True)
                self.check(snr > floor_db and errors == 0,
                           "%s pol %d recovers the symbols" % (name, pol))

        # Dispersion needs its compensation
        rx, tx, fmt = self.receive("cd-20km", 8000, km=0.0)
        snr_raw = measure_snr(rx[0], normalize(tx[0], fmt))
        rx, tx, fmt = self.receive("cd-20km", 8000)
        for pol in range(2):
            snr = measure_snr(rx[pol], normalize(tx[pol], fmt))
            ber, errors, bits = measure_ber(rx[pol], tx[pol], fmt)
            print("chan-sanity: cd-20km pol %d: %.2f dB uncompensated, %.2f dB compensated, "
                  "%d bits wrong" % (pol, snr_raw, snr, errors), flush=True)
            self.check(snr_raw < 15.0 and snr > 30.0 and errors == 0,
                       "cd-20km pol %d recovered by compensation" % pol)

        # AWGN points hit their SNR and the closed-form BER
        for name in ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18"):
            target = find(name, self.set_path)["snr_db"]
            rx, tx, fmt = self.receive(name, 40000)
            snr = 0.5 * sum(10.0 ** (measure_snr(rx[p], normalize(tx[p], fmt)) / 10.0)
                            for p in range(2))
            snr = 10.0 * math.log10(snr)
            errors = bits = 0
            for pol in range(2):
                _, e, b = measure_ber(rx[pol], tx[pol], fmt)
                errors += e
                bits += b
            ber = errors / bits
            ber_db = snr_for_ber_16qam(ber) if errors else float("inf")
            print("chan-sanity: %s: SNR %.3f dB, BER %.3e (%d errors), curve %.3e, "
                  "BER-equivalent %.2f dB" % (name, snr, ber, errors, ber_16qam(target), ber_db),
                  flush=True)
            self.check(abs(snr - target) <= 0.2, "%s SNR within 0.2 dB of %g dB" % (name, target))
            if errors >= 100:
                self.check(abs(ber_db - target) <= 0.3,
                           "%s BER within 0.3 dB of the closed-form curve" % name)

        # Polarization, DGD and skew are undone by a widely linear 2x2 equalizer
        for name, override in (("pol-mix", {}), ("skew-5ps", {}), ("rot-fast", {"linewidth_hz": 0.0})):
            cfg = dict(find(name, self.set_path), **override)
            chan = Channel(cfg, 8)
            x, y = chan.beats(40000 // 8)
            rx2 = [matched_filter(s, cfg["rolloff"], cfg["km"], cfg["baud"]) for s in (x, y)]
            rx = [r[0::2] for r in rx2]
            tx_x, tx_y, fmt = chan.tx(0, len(rx[0]))
            chan.close()
            tx = [normalize(tx_x, fmt), normalize(tx_y, fmt)]
            plain = 0.5 * (measure_snr(rx[0], tx[0]) + measure_snr(rx[1], tx[1]))
            snr = widely_linear_snr(rx2, tx)
            print("chan-sanity: %s: SNR %.2f dB per polarization, %.2f dB after a 2x2 "
                  "widely linear equalizer" % (name, plain, snr), flush=True)
            self.check(abs(snr - cfg["snr_db"]) <= 0.3,
                       "%s equalized to within 0.3 dB of %g dB" % (name, cfg["snr_db"]))

        # Frequency offset turns the constellation at the set rate
        for name in ("foe-p2g", "foe-m2g"):
            cfg = find(name, self.set_path)
            snr, residual = self.offset_check(cfg)
            print("chan-sanity: %s: derotated by the set offset, SNR %.2f dB, residual %.3f MHz"
                  % (name, snr, residual / 1e6), flush=True)
            self.check(snr > cfg["snr_db"] - 0.5 and abs(residual) < 5e6,
                       "%s turns at %g GHz" % (name, cfg["foffset_hz"] / 1e9))

        if self.failures:
            print("TEST FAIL: %d checks failed" % self.failures)
            return 1
        print("TEST PASS")
        return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default=None, help="path of libzr_chan.so")
    parser.add_argument("--set", default=DEFAULT_SET, help="channel set file")
    parser.add_argument("--sanity", action="store_true", help="run the sanity test")
    parser.add_argument("--list", action="store_true", help="print the channel set")
    args = parser.parse_args()
    library(args.lib)
    if args.list:
        for cfg in load_set(args.set):
            print(cfg)
    if args.sanity:
        return Sanity(os.path.abspath(args.set)).run()
    return 0


if __name__ == "__main__":
    sys.exit(main())
