"""Double-precision model of the equalizer, carrier recovery and decisions"""

import collections
import math
import os
import re

import numpy as np

import zr_link as zl

zc = zl.zc

NTAPS = 21
CENTRE = 10
INCLUDE = os.path.join(zl.ROOT, "rtl", "include")

# Axis levels of 16QAM and the QPSK level at the equalizer output
QAM_LEVEL = 0.25
QPSK_LEVEL = 0.559


def localparams(*names):
    """Integer localparams of the include files, by name."""
    values = {}
    pattern = re.compile(r"localparam\s+integer\s+(\w+)\s*=\s*(-?\d+)\s*;")
    for name in names:
        with open(os.path.join(INCLUDE, name)) as file:
            for match in pattern.finditer(file.read()):
                values[match.group(1)] = int(match.group(2))
    return values


def reset_settings(lanes):
    """Reset settings of the block in the units of this model."""
    p = localparams("zr_cfg.vh", "zr_params.vh")
    updates = min(8, lanes)
    msel = 3 if updates >= 8 else 2 if updates >= 4 else 1
    return {
        "cma_beats": p["ZR_RST_CMA_BEATS"],
        "cma_r2": p["ZR_RST_CMA_R2"] / 16384.0,
        "r2": [p["ZR_RST_QAM_R2A"] / 16384.0, p["ZR_RST_QAM_R2B"] / 16384.0,
               p["ZR_RST_QAM_R2C"] / 16384.0],
        "thr": [p["ZR_RST_QAM_THR_LO"] / 16384.0, p["ZR_RST_QAM_THR_HI"] / 16384.0],
        "msel": msel,
        "step": p["ZR_RST_STEP"],
        "spike": p["ZR_RST_SPIKE"] / 32768.0,
        "latency": p["ZR_LAT_MIMO"] + p["ZR_LAT_ERR"] + p["ZR_LAT_UPD"] + p["ZR_LAT_DIST"],
        "foe_avg": p["ZR_RST_FOE_AVG"],
        "foe_alpha": p["ZR_RST_FOE_ALPHA"],
        "foe_delay": 29,
        "slip_thr": p["ZR_RST_SLIP_THR"],
    }


def slot_lanes(lanes):
    """Lanes that feed the update, as zr_err picks them."""
    updates = min(8, lanes)
    if updates == 1:
        return [0]
    return [(2 * i * (lanes - 1) + (updates - 1)) // (2 * (updates - 1)) for i in range(updates)]


class FloatRx:
    """Equalizer, frequency and phase recovery and slicer in double precision.

    The structure follows the block: L symbols per beat, taps updated once
    per beat from the update lanes, and an update reaching the filter a fixed
    number of beats after the beat it was computed from.
    """

    def __init__(self, lanes, settings=None):
        self.lanes = lanes
        self.set = dict(reset_settings(lanes), **(settings or {}))
        self.slots = slot_lanes(lanes)

    # 2x2 T/2 FIR with CMA, then RDE, and the SGD update
    def equalize(self, rx, beats):
        lanes = self.lanes
        s = self.set
        taps = np.zeros((4, NTAPS), dtype=np.complex128)
        taps[0, CENTRE] = taps[3, CENTRE] = s["spike"]
        pad = np.concatenate([np.zeros((2, CENTRE), dtype=np.complex128), rx], axis=1)
        rows = 2 * np.arange(lanes)[:, None] + 2 * CENTRE - np.arange(NTAPS)[None, :]
        stride = max(1, len(self.slots) >> s["msel"])
        use = range(0, len(self.slots), stride)
        lanes_used = np.array([self.slots[i] for i in use])
        mu = 2.0 ** -(s["msel"] + s["step"])
        pending = collections.deque()
        events = sorted(s.get("events", []), key=lambda event: event[0])
        z = np.zeros((2, beats * lanes), dtype=np.complex128)
        for b in range(beats):
            while pending and pending[0][0] <= b:
                taps += pending.popleft()[1]

            # apply the commits of this beat: new taps drop the updates in flight
            while events and events[0][0] <= b:
                _, name, value = events.pop(0)
                if name == "taps":
                    taps = np.array(value, dtype=np.complex128)
                    pending.clear()
                elif name == "msel":
                    stride = max(1, len(self.slots) >> value)
                    lanes_used = np.array(self.slots[::stride])
                    mu = 2.0 ** -(value + s["step"])
            window = pad[:, rows + 2 * lanes * b]
            zx = window[0] @ taps[0] + window[1] @ taps[1]
            zy = window[0] @ taps[2] + window[1] @ taps[3]
            z[0, b * lanes:(b + 1) * lanes] = zx
            z[1, b * lanes:(b + 1) * lanes] = zy

            # compute the blind error on the update lanes
            error = []
            for out in (zx, zy):
                v = out[lanes_used]
                power = np.abs(v) ** 2
                if b < s["cma_beats"]:
                    r2 = s["cma_r2"]
                else:
                    r2 = np.where(power < s["thr"][0], s["r2"][0],
                                  np.where(power < s["thr"][1], s["r2"][1], s["r2"][2]))
                error.append(v * (r2 - power))

            # queue the update for the beat that first uses it
            conj = np.conj(window[:, lanes_used, :])
            delta = np.empty((4, NTAPS), dtype=np.complex128)
            for f in range(4):
                delta[f] = mu * (error[f >> 1] @ conj[f & 1])
            pending.append((b + s["latency"], delta))
        return z

    # Fourth-power frequency estimate and NCO
    def frequency(self, z):
        lanes = self.lanes
        s = self.set
        beats = z.shape[1] // lanes
        block = 1 << s["foe_avg"]
        zb = z[:, :beats * lanes].reshape(2, beats, lanes)
        fourth = zb ** 4
        pairs = np.arange(0, lanes - 1, 4)
        w = fourth[:, :, pairs + 1] * np.conj(fourth[:, :, pairs])
        per_beat = w.sum(axis=(0, 2))
        step = np.zeros(beats)
        freq = 0.0
        for first in range(0, beats - block + 1, block):
            angle = np.angle(per_beat[first:first + block].sum()) / (2.0 * math.pi) / 4.0
            freq += (angle - freq) * 2.0 ** -s["foe_alpha"]
            start = first + block - 1 + s["foe_delay"]
            if start < beats:
                step[start:] = freq
        base = np.concatenate(([0.0], np.cumsum(lanes * step)[:-1]))
        phase = base[:, None] + np.arange(lanes)[None, :] * step[:, None]
        rot = np.exp(-2j * math.pi * phase).reshape(-1)
        self.foe_step = step
        return z[:, :beats * lanes] * rot[None, :]

    # Blind phase search with 32 test phases and block unwrap
    def phase(self, y, fmt=zc.QAM16):
        lanes = self.lanes
        sub = lanes // 4
        count = y.shape[1] // sub
        test = np.exp(-2j * math.pi * np.arange(32) / 128.0)
        stride = 1 if lanes <= 8 else 2
        out = np.empty_like(y[:, :count * sub])
        slips = 0
        for p in range(2):
            blocks = y[p, :count * sub].reshape(count, sub)
            scored = blocks[:, ::stride]
            metric = np.empty((32, count))
            for t in range(32):
                v = scored * test[t]
                metric[t] = (self.axis_error(v.real, fmt) ** 2
                             + self.axis_error(v.imag, fmt) ** 2).sum(axis=1)
            padded = np.pad(metric, ((0, 0), (2, 2)))
            window = sum(padded[:, i:i + count] for i in range(5))
            best = np.argmin(window, axis=0)
            delta = np.diff(best)
            carry = np.where(delta >= 16, -1, np.where(delta <= -17, 1, 0))
            step = delta + 32 * carry
            slips += int(np.count_nonzero(2 * np.abs(step) >= self.set["slip_thr"]))
            quadrant = np.concatenate(([0], np.cumsum(carry))) % 4
            theta = 32 * quadrant + best
            out[p] = (blocks * np.exp(-2j * math.pi * theta / 128.0)[:, None]).reshape(-1)
        self.slips = slips
        return out

    @staticmethod
    def axis_error(v, fmt):
        if fmt == zc.QPSK:
            e = v - np.where(v >= 0, 0.5625, -0.5625)
        else:
            e = np.where(v >= 0.5, v - 0.75,
                         np.where(v < -0.5, v + 0.75, np.mod(v, 0.5) - QAM_LEVEL))
        return np.clip(e, -31 / 64.0, 31 / 64.0)

    @staticmethod
    def decide(y):
        """Hard bits in the order of the FEC port."""
        hard = np.zeros(y.shape, dtype=np.int64)
        hard |= np.where(y.real < 0, zl.SIGN_X, 0)
        hard |= np.where(np.abs(y.real) < 0.5, zl.AMP_X, 0)
        hard |= np.where(y.imag < 0, zl.SIGN_Y, 0)
        hard |= np.where(np.abs(y.imag) < 0.5, zl.AMP_Y, 0)
        return hard


def run_float(job):
    """Run the double-precision model on one channel, sampled at phase 0.

    Returns the same fields as zr_link.run_channel, so the same scoring
    applies. The ADC samples are taken to Q2.9 as zr_fe does (8 a / 512).
    """
    zc.library(os.environ.get("ZR_CHAN_LIB"))
    lanes = job["lanes"]
    beats = job["beats"]
    cfg = dict(zc.find(job["channel"]), **(job.get("overrides") or {}))
    chan = zc.Channel(cfg, lanes)
    width = 2 * lanes
    samples = np.empty((4, (beats + 1) * width))
    tx = [[], []]
    fmts = []
    fetched = 0
    for b in range(beats + 1):
        samples[:, b * width:(b + 1) * width] = chan.beat(0.0)
        if b % 256 == 255 or b == beats:
            last = int(chan.tx_pos()) - 64
            if last > fetched:
                x, y, fmt = chan.tx(fetched, last - fetched)
                tx[0].append(x)
                tx[1].append(y)
                fmts.append(fmt)
                fetched = last
    chan.close()
    rx = np.stack([samples[0] + 1j * samples[1], samples[2] + 1j * samples[3]]) / 64.0

    model = FloatRx(lanes, job.get("float_settings"))
    zl.log("float: %s at %d lanes, %d beats" % (cfg["name"], lanes, beats))
    z = model.equalize(rx, beats)
    y = model.phase(model.frequency(z))
    tx = [np.concatenate(t) for t in tx]
    fmt = np.concatenate(fmts)

    n = min(y.shape[1], len(tx[0]) - 256)
    count = min(16384, n // 4)
    mapping = zl.align(z, tx, n - count - 256, count)
    ref, ref_fmt = zl.matched_tx(tx, fmt, mapping, n)
    return {"job": job, "cfg": cfg, "z": [zp[:n] for zp in z], "hard": model.decide(y[:, :n]),
            "out": y[:, :n], "ref": ref, "ref_fmt": ref_fmt, "mapping": mapping,
            "counters": {"slips": model.slips}, "commit_at": None}
