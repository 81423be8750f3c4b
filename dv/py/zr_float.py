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

# Weight of the outer 16QAM ring in the RDE error
OUTER_WEIGHT = 1.0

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
        "outer_weight": OUTER_WEIGHT,
        "r2": [p["ZR_RST_QAM_R2A"] / 16384.0, p["ZR_RST_QAM_R2B"] / 16384.0,
               p["ZR_RST_QAM_R2C"] / 16384.0],
        "thr": [p["ZR_RST_QAM_THR_LO"] / 16384.0, p["ZR_RST_QAM_THR_HI"] / 16384.0],
        "amp_shift": p["ZR_RST_AMP_SHIFT"],
        "amp_target": p["ZR_RST_AMP_QAM"] / 16384.0,
        "rung_beats": p["ZR_RST_RUNG_BEATS"],
        "msel": msel,
        "step": p["ZR_RST_STEP"],
        "start": p["ZR_RST_START_STEP"],
        "spike": p["ZR_RST_SPIKE"] / 32768.0,
        "latency": p["ZR_LAT_MIMO"] + p["ZR_LAT_ERR"] + p["ZR_LAT_UPD"] + p["ZR_LAT_DIST"],
        "foe_avg": p["ZR_RST_FOE_AVG"],
        "foe_alpha": p["ZR_RST_FOE_ALPHA"],
        "foe_delay": 32,
        "cpr_half": p["ZR_CPR_WIN_HALF"],
        "cpr_scored": CPR_SCORED,
        "cpr_clamp": CPR_CLAMP,
        "slip_thr": p["ZR_RST_SLIP_THR"],
    }


def slot_lanes(lanes):
    """Lanes that feed the update, as zr_err picks them."""
    updates = min(8, lanes)
    if updates == 1:
        return [0]
    return [(2 * i * (lanes - 1) + (updates - 1)) // (2 * (updates - 1)) for i in range(updates)]


def slots_in_sum(updates, msel):
    """Slots that enter the gradient sum for m = 2^msel."""
    stride = max(1, updates >> msel)
    return np.arange(0, updates, stride)


def wrap(value, period):
    return (value + period / 2.0) % period - period / 2.0


# Positions of each group of four that the phase metric scores
CPR_SCORED = (0, 1, 2, 3)
CPR_CLAMP = 31 / 64.0
# Power limits of the middle 16QAM ring that zr_foe leaves out
FOE_RING = (0.375, 0.875)

# Lag of the fine pairs of zr_foe, and the coarse updates before it switches
FOE_LAG = 4
FOE_FINE_AFTER = 7
AMP_AVERAGE = 1.0 / 16.0
AMP_LIMIT = 0.5
AMP_DELAY = 4


class FloatRx:
    """Equalizer, frequency and phase recovery and slicer in double precision.

    The structure follows the block: L symbols per beat, taps updated once
    per beat from the update lanes, and an update reaching the filter a fixed
    number of beats after the beat it was computed from.
    """

    def __init__(self, lanes, settings=None):
        self.lanes = lanes
        self.set = dict(reset_settings(lanes), **(settings or {}))
        self.slots = np.array(slot_lanes(lanes))

    # 2x2 T/2 FIR with CMA, then RDE, amplitude loop, step ladder and SGD update
    def equalize(self, rx, beats, sent=None):
        lanes = self.lanes
        s = self.set
        updates = len(self.slots)
        log_u = updates.bit_length() - 1
        taps = np.zeros((4, NTAPS), dtype=np.complex128)
        taps[0, CENTRE] = taps[3, CENTRE] = s["spike"]
        pad = np.concatenate([np.zeros((2, CENTRE), dtype=np.complex128), rx], axis=1)
        rows = 2 * np.arange(lanes)[:, None] + 2 * CENTRE - np.arange(NTAPS)[None, :]
        used = slots_in_sum(updates, s["msel"])
        pending = collections.deque()
        events = sorted(s.get("events", []), key=lambda event: event[0])

        # keep the amplitude loop state per output and the history its pipeline reads
        power_mean = np.zeros(2)
        power_history = collections.deque([np.zeros(2)] * 2, maxlen=2)
        offset = np.zeros(2)
        offset_history = collections.deque([np.zeros(2)] * AMP_DELAY, maxlen=AMP_DELAY)
        self.amp_offset = np.zeros((beats, 2))

        z = np.zeros((2, beats * lanes), dtype=np.complex128)
        restart_beat = 0
        for b in range(beats):
            while pending and pending[0][0] <= b:
                taps += pending.popleft()[1]

            # apply the commits of this beat: new taps drop the updates in flight
            # and restart the ladders and the amplitude loop
            while events and events[0][0] <= b:
                _, name, value = events.pop(0)
                if name == "taps":
                    taps = np.array(value, dtype=np.complex128)
                    pending.clear()
                    restart_beat = b
                    offset = np.zeros(2)
                    power_mean = None
                elif name == "msel":
                    used = slots_in_sum(updates, value)

            window = pad[:, rows + 2 * lanes * b]
            zx = window[0] @ taps[0] + window[1] @ taps[1]
            zy = window[0] @ taps[2] + window[1] @ taps[3]
            z[0, b * lanes:(b + 1) * lanes] = zx
            z[1, b * lanes:(b + 1) * lanes] = zy

            # take the slot powers and the radius offset of four beats ago
            v = np.stack([zx[self.slots], zy[self.slots]])
            power = np.abs(v) ** 2
            radius_offset = offset_history[0]
            self.amp_offset[b] = radius_offset

            # integrate the moment error of the amplitude loop
            if s["amp_shift"]:
                moment = s["amp_target"] - 2.0 * power_history[0] ** 2 + np.mean(power ** 2, axis=1)
                offset = np.clip(offset + moment * 2.0 ** -s["amp_shift"], -AMP_LIMIT, AMP_LIMIT)
            else:
                offset = np.zeros(2)
            if power_mean is None:
                power_mean = np.mean(power, axis=1)
            power_mean = power_mean + (np.mean(power, axis=1) - power_mean) * AMP_AVERAGE
            power_history.append(power_mean)
            offset_history.append(offset)

            # pick the radius and form the blind error, the outer ring at its weight
            weight = np.ones(power.shape)
            if b - restart_beat < s["cma_beats"]:
                r2 = np.full(power.shape, s["cma_r2"])
            elif sent is not None:
                ring = np.abs(sent[:, b * lanes + self.slots]) ** 2
                r2 = np.where(ring < 4, s["r2"][0], np.where(ring < 12, s["r2"][1], s["r2"][2]))
                weight = np.where(ring < 12, 1.0, s["outer_weight"])
            else:
                r2 = np.where(power < s["thr"][0], s["r2"][0],
                              np.where(power < s["thr"][1], s["r2"][1], s["r2"][2]))
                weight = np.where(power < s["thr"][1], 1.0, s["outer_weight"])
            error = v * (r2 + radius_offset[:, None] - power) * weight

            # set the step from the ladder rung, scaled by 1/U whatever m is
            rung = min((b - restart_beat) // s["rung_beats"], 15) if s["rung_beats"] else 15
            mu = 2.0 ** -(log_u + min(s["start"] + rung, s["step"]))

            # queue the update for the beat that first uses it
            conj = np.conj(window[:, self.slots[used], :])
            delta = np.empty((4, NTAPS), dtype=np.complex128)
            for f in range(4):
                delta[f] = mu * (error[f >> 1, used] @ conj[f & 1])
            pending.append((b + s["latency"], delta))
        return z

    # Fourth-power frequency estimate with the gear and the NCO
    def frequency(self, z):
        lanes = self.lanes
        s = self.set
        beats = z.shape[1] // lanes
        block = 1 << s["foe_avg"]
        zb = z[:, :beats * lanes].reshape(2, beats, lanes)
        fourth = zb ** 4

        # leave the middle ring of 16QAM out of the pairs
        power = np.abs(zb) ** 2
        kept = (power < FOE_RING[0]) | (power >= FOE_RING[1])
        fourth = np.where(kept, fourth, 0.0)

        # coarse pairs of neighbours, then fine pairs FOE_LAG apart
        lag = FOE_LAG if lanes >= 8 else 2
        coarse = (fourth[:, :, 1:] * np.conj(fourth[:, :, :-1])).sum(axis=(0, 2))
        fine = (fourth[:, :, lag:] * np.conj(fourth[:, :, :-lag])).sum(axis=(0, 2))
        step = np.zeros(beats)
        freq = 0.0
        for n, first in enumerate(range(0, beats - block + 1, block)):
            gear = min(int(math.log2(n + 1)), 15)
            weight = 2.0 ** -min(s["foe_alpha"], gear)
            if n < FOE_FINE_AFTER:
                estimate = np.angle(coarse[first:first + block].sum()) / (2.0 * math.pi) / 4.0
                freq = wrap(freq + wrap(estimate - freq, 0.25) * weight, 0.25)
            else:
                estimate = np.angle(fine[first:first + block].sum()) / (2.0 * math.pi) / 4.0
                freq = wrap(freq + wrap(estimate - lag * freq, 0.25) / lag * weight, 0.25)
            start = first + block - 1 + s["foe_delay"]
            if start < beats:
                step[start:] = freq
        base = np.concatenate(([0.0], np.cumsum(lanes * step)[:-1]))
        phase = base[:, None] + np.arange(lanes)[None, :] * step[:, None]
        rot = np.exp(-2j * math.pi * phase).reshape(-1)
        self.foe_step = step
        return z[:, :beats * lanes] * rot[None, :]

    # Blind phase search over groups of four, window in symbols across beats
    def phase(self, y, fmt=zc.QAM16, reference=None):
        lanes = self.lanes
        per_beat = lanes // 4
        count = (y.shape[1] // lanes) * per_beat
        half = self.set["cpr_half"]
        test = np.exp(-2j * math.pi * np.arange(32) / 128.0)
        out = np.empty_like(y[:, :count * 4])
        slips = 0
        for p in range(2):
            groups = y[p, :count * 4].reshape(count, 4)
            scored = groups[:, list(self.set["cpr_scored"])]
            metric = np.empty((32, count))
            for t in range(32):
                v = scored * test[t]
                metric[t] = (self.axis_error(v.real, fmt, self.set["cpr_clamp"]) ** 2
                             + self.axis_error(v.imag, fmt, self.set["cpr_clamp"]) ** 2).sum(axis=1)

            # sum a centred window of groups, empty past either end of the run
            total = np.cumsum(np.pad(metric, ((0, 0), (half + 1, half))), axis=1)
            window = total[:, 2 * half + 1:] - total[:, :-(2 * half + 1)]
            best = np.argmin(window, axis=0)

            # unwrap by the shortest step
            delta = np.diff(best)
            carry = np.where(delta >= 16, -1, np.where(delta <= -17, 1, 0))
            quadrant = np.concatenate(([0], np.cumsum(carry))) % 4
            if reference is not None:
                # take the quadrant nearest the sent phase in place of the unwrap
                sent = reference[p, :count * 4:4]
                quadrant = np.round((sent - best) / 32.0).astype(np.int64) % 4
            theta = 32 * quadrant + best
            slips += self.count_slips(theta.reshape(-1, per_beat))
            out[p] = (groups * np.exp(-2j * math.pi * theta / 128.0)[:, None]).reshape(-1)
        self.slips = slips
        return out

    def count_slips(self, theta):
        """Departures of the unwrapped phase from a slow reference, per beat."""
        per_beat = theta.shape[1]
        limit = self.set["slip_thr"] / 2.0
        reference = float(theta[0, 0])
        rate = 0.0
        shift = 0
        pending = None
        slips = 0
        for b in range(theta.shape[0]):
            total = 0.0
            for g in range(1 if b == 0 else 0, per_beat):
                dev = wrap(theta[b, g] - reference - 32 * shift, 128.0)
                if abs(dev) >= limit:
                    slips += 1
                    shift += 1 if dev >= 0 else -1
                    dev += -32 if dev >= 0 else 32
                total += dev
            if pending is not None:
                reference += per_beat * rate / 4096.0 + pending / 32.0
                rate += pending
            pending = total
        return slips

    @staticmethod
    def axis_error(v, fmt, clamp):
        if fmt == zc.QPSK:
            e = v - np.where(v >= 0, 0.5625, -0.5625)
        else:
            e = np.where(v >= 1.0, v - 0.75,
                         np.where(v < -1.0, v + 0.75, np.mod(v, 0.5) - QAM_LEVEL))
        return np.clip(e, -clamp, clamp)

    @staticmethod
    def decide(y):
        """Hard bits in the order of the FEC port."""
        hard = np.zeros(y.shape, dtype=np.int64)
        hard |= np.where(y.real < 0, zl.SIGN_X, 0)
        hard |= np.where(np.abs(y.real) < 0.5, zl.AMP_X, 0)
        hard |= np.where(y.imag < 0, zl.SIGN_Y, 0)
        hard |= np.where(np.abs(y.imag) < 0.5, zl.AMP_Y, 0)
        return hard


def channel_samples(cfg, lanes, beats, phase=0.0):
    """ADC samples of a channel at a fixed sampling phase (in samples), taken
    to Q2.9 as zr_fe does (8 a / 512), with the transmitted levels and formats."""
    zc.library(os.environ.get("ZR_CHAN_LIB"))
    chan = zc.Channel(cfg, lanes)
    width = 2 * lanes
    samples = np.empty((4, (beats + 1) * width))
    tx = [[], []]
    fmts = []
    fetched = 0
    for b in range(beats + 1):
        samples[:, b * width:(b + 1) * width] = chan.beat(phase)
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
    return rx, [np.concatenate(t) for t in tx], np.concatenate(fmts)


def filter_windows(pad, first, count):
    """T/2 windows of both inputs for output symbols first to first + count,
    as the FIR reads them from the samples padded by CENTRE."""
    rows = 2 * np.arange(first, first + count)[:, None] + 2 * CENTRE - np.arange(NTAPS)[None, :]
    return np.concatenate([pad[0][rows], pad[1][rows]], axis=1)


def sent_levels(tx, total):
    """Sent levels of both polarizations by output index, zero past the end."""
    sent = np.zeros((2, total), dtype=np.complex128)
    for p in range(2):
        count = min(total, len(tx[p]))
        sent[p, :count] = tx[p][:count]
    return sent


def wiener(rx, tx, lanes, beats, train, chunk=65536):
    """Output of the MMSE 21-tap T/2 equalizer with the channel known.

    The taps are solved from the samples and the sent symbols of the first
    train symbols (their sample statistics), and applied to the whole run.
    The symbols are scaled to the 16QAM levels of the equalizer output.
    """
    total = beats * lanes
    gram = np.zeros((2 * NTAPS, 2 * NTAPS), dtype=np.complex128)
    cross = np.zeros((2 * NTAPS, 2), dtype=np.complex128)
    want = sent_levels(tx, total).T * QAM_LEVEL
    pad = np.concatenate([np.zeros((2, CENTRE), dtype=np.complex128), rx], axis=1)

    # accumulate the statistics past the start of the run
    for first in range(CENTRE, train, chunk):
        count = min(chunk, train - first)
        window = filter_windows(pad, first, count)
        gram += window.conj().T @ window
        cross += window.conj().T @ want[first:first + count]
    taps = np.linalg.solve(gram, cross)

    z = np.zeros((2, total), dtype=np.complex128)
    for first in range(0, total, chunk):
        count = min(chunk, total - first)
        z[:, first:first + count] = (filter_windows(pad, first, count) @ taps).T

    # scale to unit gain, so that the decisions see the nominal levels
    part = want[CENTRE:train].T
    gain = np.real(np.sum(z[:, CENTRE:train] * np.conj(part), axis=1)) / np.sum(np.abs(part) ** 2, axis=1)
    return z / gain[:, None]


def run_float(job):
    """Run the double-precision model on one channel, at sampling phase 0
    unless the job gives one.

    Returns the same fields as zr_link.run_channel, so the same scoring
    applies. The job can ask for the ring of the sent symbol in the RDE error
    (ring "genie") or for the MMSE equalizer in place of the blind one
    (equalizer "wiener"). With quadrant "genie" it also returns, under
    sent_quadrant, the decisions with the quadrant of the phase search taken
    from the sent symbols.
    """
    lanes = job["lanes"]
    beats = job["beats"]
    cfg = dict(zc.find(job["channel"]), **(job.get("overrides") or {}))
    rx, tx, fmt = channel_samples(cfg, lanes, beats, job.get("phase", 0.0))

    model = FloatRx(lanes, job.get("float_settings"))
    zl.log("float: %s at %d lanes, %d beats, %s" % (cfg["name"], lanes, beats, job.get("label", "blind")))
    if job.get("equalizer") == "wiener":
        z = wiener(rx, tx, lanes, beats, beats * lanes // 2)
    elif job.get("ring") == "genie":
        z = model.equalize(rx, beats, sent=sent_levels(tx, beats * lanes))
    else:
        z = model.equalize(rx, beats)
    derotated = model.frequency(z)

    n = min(derotated.shape[1], len(tx[0]) - 256)
    count = min(16384, n // 4)
    mapping = zl.align(z, tx, n - count - 256, count)
    ref, ref_fmt = zl.matched_tx(tx, fmt, mapping, n)
    y = model.phase(derotated)
    result = {"job": job, "cfg": cfg, "z": [zp[:n] for zp in z], "hard": model.decide(y[:, :n]),
              "out": y[:, :n], "ref": ref, "ref_fmt": ref_fmt, "mapping": mapping,
              "counters": {"slips": model.slips}, "commit_at": None}

    # score again with the quadrant of every group taken from the sent symbols
    if job.get("quadrant") == "genie":
        track = [zl.phase_track(derotated[p, :n], ref[p], 500) for p in range(2)]
        reference = np.zeros(derotated.shape)
        reference[:, :n] = np.stack([np.angle(t) for t in track]) * 64.0 / math.pi
        y = model.phase(derotated, reference=reference)
        result["sent_quadrant"] = dict(result, hard=model.decide(y[:, :n]), out=y[:, :n])
    return result
