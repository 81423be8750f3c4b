"""Tap-width candidate evaluation over the reference model"""

import ctypes
import os
import pickle
import time

import numpy as np

import zr_link as zl

NCOEF = 84
NTAPS = 21
REFERENCE_BW = [15] * NCOEF
AWGN_POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TRACKING = ("conv", "conv-qpsk")
# 8-lane runs of the top-level tests, scored against their output SNR floor
TRACK8 = ("conv-8", "conv-8-early", "rot-fast-8", "conv-qpsk-8")
BLOCK = 512
TAP_WINDOW = 0x800


def rec_size(lib):
    lib.zr_eval_rec_size.restype = ctypes.c_size_t
    return int(lib.zr_eval_rec_size())


class EvalLink(zl.Link):
    """Link that keeps only the equalizer output and, if asked, the tap range."""

    def __init__(self, lanes, channel, bw, d, overrides=None, peaks=False):
        super().__init__(lanes, channel, bw, d, overrides)
        self.z_buf = ((ctypes.c_int * zl.zr_model.MAX_LANES) * 4)()
        self.ep_buf = (ctypes.c_int * zl.zr_model.MAX_LANES)()
        self.z_view = np.ctypeslib.as_array(self.z_buf)
        self.peaks = peaks
        self.tap_max = np.full((NCOEF, 2), -(1 << 16), dtype=np.int32)
        self.tap_min = np.full((NCOEF, 2), 1 << 16, dtype=np.int32)
        self.tap_view = np.ctypeslib.as_array(self.model.out.taps)
        self.probe = self.model.lib.zr_model_probe_mimo
        self.beat_fn = self.chan.lib.zr_chan_beat
        self.step_fn = self.model.lib.zr_model_step
        self.adc_addr = ctypes.addressof(self.model.adc)
        self.adc_ref = ctypes.byref(self.model.adc)
        self.out_ref = ctypes.byref(self.model.out)
        self.rec = None
        self.rec_count = 0
        self.capture_fn = self.model.lib.zr_eval_capture
        self.capture_fn.argtypes = [ctypes.c_void_p, ctypes.c_void_p]
        self.rec_size = rec_size(self.model.lib)

    def step(self):
        if self.cycle >= 3:
            while self.synth_due and self.synth_due[0][0] <= self.cycle:
                _, word = self.synth_due.pop(0)
                self.synth_phase += (word - self.synth_word + 128) % 256 - 128
                self.synth_word = word
            self.beat_fn(self.chan.handle, self.synth_phase / 256.0, self.adc_addr)
        self.step_fn(self.model.handle, self.adc_ref, self.out_ref)
        out = self.model.out
        self.cycle += 1
        if out.syn_stb:
            self.synth_due.append((self.cycle + self.synth_delay, out.syn_phase))
        if self.probe(self.model.handle, self.z_buf, self.ep_buf):
            self.z.append(self.z_view[:, :self.lanes].copy())
        if self.rec is not None:
            self.record()
        if self.peaks:
            np.maximum(self.tap_max, self.tap_view, out=self.tap_max)
            np.minimum(self.tap_min, self.tap_view, out=self.tap_min)
        return out

    def start_recording(self, cycles):
        """Keep the equalizer loop inputs of the next cycles, starting with the current ports."""
        self.rec = np.zeros(cycles * self.rec_size, dtype=np.uint8)
        self.rec_base = self.rec.ctypes.data
        self.rec_count = 0
        self.rec_cycle = self.cycle
        self.record()

    def record(self):
        if self.rec_count * self.rec_size < len(self.rec):
            self.capture_fn(self.model.handle, self.rec_base + self.rec_count * self.rec_size)
            self.rec_count += 1

    def preload(self, settings):
        """Write the current tap register to the preload and commit it with settings."""
        while self.cycle < 4:
            self.step()
        while self.read("STATUS") & 0x4:
            pass
        taps = np.ctypeslib.as_array(self.model.out.taps).astype(np.int64)
        for c in range(NCOEF):
            word = (int(taps[c][0]) & 0xFFFF) | ((int(taps[c][1]) & 0xFFFF) << 16)
            if self.model.write(TAP_WINDOW + 4 * c, word):
                raise RuntimeError("tap preload write refused")
            self.step()
        for name, value in settings.items():
            self.write(name, value)
        self.write("INT_STATUS", 0x1F)
        self.write("CMT_CTRL", 0xD)
        index = self.read("CMT_IDX_LO")
        while not self.read("STATUS") & 0x8:
            pass
        return index

    def equalizer(self):
        """Equalizer output per polarization and the transmitted levels so far."""
        self.fetch_tx()
        z = np.stack(self.z).astype(np.float64) / 512.0
        zx = (z[:, 0, :] + 1j * z[:, 1, :]).reshape(-1)
        zy = (z[:, 2, :] + 1j * z[:, 3, :]).reshape(-1)
        tx = [np.concatenate(t) for t in self.tx]
        return [zx, zy], tx, np.concatenate(self.tx_fmt)


def plan(lanes, beats):
    """Channels of one evaluation with their run length and scored window in beats."""
    jobs = []
    for name in AWGN_POINTS:
        jobs.append({"channel": name, "beats": beats, "score_from": beats // 2})
    jobs.append({"channel": "conv", "beats": beats, "score_from": beats // 4})
    switch = (beats // 2) * lanes
    jobs.append({"channel": "conv-qpsk", "beats": beats, "score_from": beats // 2 + 64,
                 "overrides": {"switch_sym": switch}, "switch": switch})
    for job in jobs:
        job["lanes"] = lanes
    return jobs


def run_job(job):
    """Run one channel with one tap table and return its equalizer SNR.

    job holds lanes, channel, beats, score_from, bw, d and optionally
    overrides, switch (symbol of the QPSK-to-16QAM commit), settings, mapping
    and peaks.
    """
    lanes = job["lanes"]
    link = EvalLink(lanes, job["channel"], job["bw"], job["d"], job.get("overrides"),
                    job.get("peaks", False))
    if job.get("settings"):
        link.commit(job["settings"])
    commit_at = None
    if "switch" in job:
        link.commit({"MODE": 0})
        link.run(job["switch"] // lanes - 16 - link.cycle)
        commit_at = job["switch"] + job.get("delay", 0)
        link.commit({"MODE": 1}, at=commit_at)
    link.run(job["beats"] - link.cycle)
    counters = {"CNT_TAP_SAT": link.read("CNT_TAP_SAT")}
    z, tx, fmt = link.equalizer()
    peaks = (link.tap_min.tolist(), link.tap_max.tolist()) if job.get("peaks") else None
    link.close()

    # Line up with the transmitted symbols near the known mapping
    n = min(len(z[0]), len(tx[0]) - 256)
    count = min(8192, n // 4)
    mapping = job.get("mapping")
    if mapping is None:
        mapping = zl.align(z, tx, n - count - 256, count)
    else:
        near = zl.align(z, tx, n - count - 256, count, max_delay=8)
        mapping = [tuple(m) for m in near]
    ref, ref_fmt = zl.matched_tx(tx, fmt, mapping, n)

    # Score the window, both polarizations together
    first = job["score_from"] * lanes
    if commit_at is not None:
        first = max(first, commit_at + 64 * lanes)
    signal = error = 0.0
    for p in range(2):
        zp = z[p][first:n]
        fp = ref_fmt[p][first:n]
        rp = zl.zc.normalize(ref[p][first:n], np.maximum(fp, 0))
        s, e = zl.block_snr(zp, rp, zl.phase_half_window(link.cfg), BLOCK)
        signal = signal + np.sum(s)
        error = error + np.sum(e)
    snr = 10.0 * np.log10(signal / max(error, 1e-30))
    return {"channel": job["channel"], "snr": float(snr), "mapping": mapping,
            "symbols": n - first, "counters": counters, "peaks": peaks}


class Evaluator:
    """Scores tap-width tables against the reference table, with a cache."""

    def __init__(self, lanes, beats, workers, settings=None, pool=None):
        self.lanes = lanes
        self.beats = beats
        self.workers = workers
        self.settings = settings or {}
        self.jobs = plan(lanes, beats)
        self.cache = {}
        self.pool = pool
        self.reference = None
        self.runs = 0

    def map(self, jobs):
        self.runs += len(jobs)
        if self.pool is None:
            return [run_job(job) for job in jobs]
        return self.pool.map(run_job, jobs, chunksize=1)

    def expand(self, bw, d=None, peaks=False):
        d = d if d is not None else [0] * NCOEF
        out = []
        for job in self.jobs:
            full = dict(job, bw=list(bw), d=list(d), settings=self.settings, peaks=peaks)
            if self.reference is not None:
                full["mapping"] = self.reference[job["channel"]]["mapping"]
            out.append(full)
        return out

    def start(self):
        """Run the reference table once and keep its SNR and mapping per channel."""
        results = self.map(self.expand(REFERENCE_BW))
        self.reference = {r["channel"]: r for r in results}
        return self.reference

    def losses(self, results):
        """SNR loss per channel and the average over the five AWGN points, rounded to
        1e-4 dB, so that a checkpoint holds them exactly."""
        loss = {r["channel"]: self.reference[r["channel"]]["snr"] - r["snr"] for r in results}
        if not all(np.isfinite(value) for value in loss.values()):
            raise RuntimeError("an SNR loss is not finite: %s" % loss)
        loss = {name: round(value, 4) for name, value in loss.items()}
        return loss, mean_awgn(loss)

    def evaluate(self, population):
        """Losses of every table in the population, running only unseen ones."""
        todo = []
        for bw in population:
            key = tuple(bw)
            if key not in self.cache and key not in todo:
                todo.append(key)
        jobs = [job for key in todo for job in self.expand(key)]
        results = self.map(jobs)
        per = len(self.jobs)
        for i, key in enumerate(todo):
            self.cache[key] = self.losses(results[i * per:(i + 1) * per])
        return [self.cache[tuple(bw)] for bw in population], len(todo)


def mean_awgn(loss):
    return round(sum(loss[name] for name in AWGN_POINTS) / len(AWGN_POINTS), 4)


def redundant_bits(bw, tap_min, tap_max, guard=0):
    """Sign bits that every coefficient can drop, from its range under adaptation,
    less guard bits kept as margin."""
    d = []
    for c in range(NCOEF):
        low = min(tap_min[c])
        high = max(tap_max[c])
        bits = 0
        while bits < bw[c]:
            top = 1 << (bw[c] - bits - 1)
            if high > top - 1 or low < -top:
                break
            bits += 1
        d.append(max(0, bits - guard))
    return d


def default_workers():
    return max(1, min(3, os.cpu_count() or 1))


# Equalizer-only evaluation over recorded streams
#
# The front end and the timing loop do not depend on the tap table, so the
# inputs of the equalizer loop are recorded once per channel from a run of
# the whole model with the reference table, and every candidate replays
# only zr_win, zr_mimo, zr_err and zr_upd over them in C.

FAST_DEFAULTS = {
    "lanes": 52,
    "awgn_warm": 0,
    "warm_beats": 8000,
    "awgn_beats": 40000,
    "awgn_from": 20000,
    "settle": 300,
    "conv_beats": 40000,
    "conv_from": 20000,
    "qpsk_warm": 6000,
    "qpsk_lead": 400,
    "qpsk_after": 34000,
    "qpsk_from": 64,
    "track8_window": 1024,
    "conv8_beats": 8000,
    "conv8_early": 5200,
    "rot8_beats": 6000,
    "qpsk8_switch": 5120,
    "qpsk8_after": 5200,
}

# Ladder of the AWGN points after the warm start: RDE and the final step at once
WARM_LADDER = {"ERR_CMA_BEATS": 0, "ERR_LADDER": 0}


def fast_plan(fast):
    """Capture specification of every channel of the fast score."""
    lanes = fast["lanes"]
    specs = []
    for name in AWGN_POINTS:
        if fast["awgn_warm"]:
            specs.append({"channel": name, "kind": "warm", "warm": fast["warm_beats"],
                          "beats": fast["awgn_beats"], "settings": WARM_LADDER})
        else:
            specs.append({"channel": name, "kind": "cold", "beats": fast["awgn_beats"],
                          "score_from": fast["awgn_from"]})
    specs.append({"channel": "conv", "kind": "cold", "beats": fast["conv_beats"],
                  "score_from": fast["conv_from"]})
    switch = fast["qpsk_warm"] * lanes
    specs.append({"channel": "conv-qpsk", "kind": "switch", "warm": fast["qpsk_warm"] -
                  fast["qpsk_lead"], "beats": fast["qpsk_lead"] + fast["qpsk_after"],
                  "overrides": {"switch_sym": switch}, "switch": switch,
                  "score_from": fast["qpsk_from"], "settings": {"MODE": 0}})
    for spec in specs:
        spec["lanes"] = lanes
        spec["settle"] = fast["settle"]

    # Add the 8-lane runs, each scored on its last window per polarization
    window = fast["track8_window"]
    switch = fast["qpsk8_switch"] * 8
    qpsk_beats = fast["qpsk8_switch"] + fast["qpsk8_after"]
    specs.append({"channel": "conv-8", "chan": "conv", "kind": "cold",
                  "beats": fast["conv8_beats"], "score_from": fast["conv8_beats"] - window})
    specs.append({"channel": "conv-8-early", "chan": "conv", "kind": "cold",
                  "beats": fast["conv8_early"], "score_from": fast["conv8_early"] - window})
    specs.append({"channel": "rot-fast-8", "chan": "rot-fast", "kind": "cold",
                  "beats": fast["rot8_beats"], "score_from": fast["rot8_beats"] - window})
    specs.append({"channel": "conv-qpsk-8", "chan": "conv-qpsk", "kind": "cold-switch",
                  "beats": qpsk_beats, "score_from": qpsk_beats - window, "switch": switch,
                  "overrides": {"switch_sym": switch}})
    for spec in specs[-len(TRACK8):]:
        spec["lanes"] = 8
        spec["settle"] = 0
        spec["per_pol"] = True
    return specs


def capture(spec):
    """Run the whole model with the reference table and record the equalizer inputs.

    warm: cold run of warm beats, then a preload of the reference taps of
    that moment with settings, and the record from the preload on. cold:
    the record from reset. switch: as warm with MODE = 0, then MODE = 1
    committed on the switch symbol.
    """
    lanes = spec["lanes"]
    link = EvalLink(lanes, spec.get("chan", spec["channel"]), REFERENCE_BW, [0] * NCOEF,
                    spec.get("overrides"))
    if spec["kind"] == "cold":
        link.run(2)
        link.start_recording(spec["beats"] + 1)
        link.run(spec["beats"])
        first = spec["score_from"] * lanes
    elif spec["kind"] == "cold-switch":
        # Start cold in QPSK and commit 16QAM on the switch symbol, as lock-format does
        link.run(2)
        link.start_recording(spec["beats"] + 1)
        link.commit({"MODE": 0})
        lead = spec["switch"] - 4 * lanes * 16
        link.run(max(0, lead // lanes - link.cycle))
        z, tx, _ = link.equalizer()
        count = min(8192, len(z[0]) // 2)
        delay = zl.align(z, tx, len(z[0]) - count - 256, count, max_delay=64)[0][1]
        link.commit({"MODE": 1}, at=spec["switch"] + delay)
        link.run(link.rec_cycle + spec["beats"] - link.cycle)
        first = spec["score_from"] * lanes
    else:
        if spec["kind"] == "switch":
            link.commit({"MODE": 0})
        link.run(spec["warm"] - link.cycle)
        link.start_recording(spec["beats"] + 1)
        index = link.preload(spec["settings"])
        first = index + spec["settle"] * lanes
        if spec["kind"] == "switch":
            link.run(spec["switch"] // lanes - 16 - link.cycle)
            link.commit({"MODE": 1}, at=spec["switch"])
            first = spec["switch"] + spec["score_from"] * lanes
        link.run(link.rec_cycle + spec["beats"] - link.cycle)
    link.fetch_tx()
    tx = [np.concatenate(t) for t in link.tx]
    fmt = np.concatenate(link.tx_fmt)
    link.model.lib.zr_eval_sing_count.argtypes = [ctypes.c_void_p, ctypes.c_int]
    sing = link.model.lib.zr_eval_sing_count(link.rec_base, link.rec_count)
    out = {"channel": spec["channel"], "rec": link.rec[:link.rec_count * link.rec_size].copy(),
           "count": link.rec_count, "rec_cycle": link.rec_cycle, "first": first,
           "tx": tx, "fmt": fmt, "cfg": link.cfg, "lanes": lanes, "sing": sing,
           "per_pol": spec.get("per_pol", False)}
    link.close()
    return out


_records = {}


def load_records(path):
    """Records of a fast evaluation, read once per worker process."""
    if path not in _records:
        with open(path, "rb") as handle:
            _records[path] = pickle.load(handle)
    return _records[path]


def drop_records(path):
    _records.pop(path, None)


def replay(lib, record, bw, d, peaks=False, full=None):
    """Equalizer output of one table over one recorded stream.

    full marks by beat number the beats that are filtered on every lane and
    returned, None marks them all.
    """
    lanes = record["lanes"]
    count = record["count"]
    rows = count if full is None else int(np.count_nonzero(full))
    z = np.zeros((rows, 4, lanes), dtype=np.int16)
    beats = np.zeros(rows, dtype=np.int64)
    tap_min = np.full(2 * NCOEF, 1 << 16, dtype=np.int32)
    tap_max = np.full(2 * NCOEF, -(1 << 16), dtype=np.int32)
    sat = ctypes.c_int64()
    int84 = ctypes.c_int * NCOEF
    rec = record["rec"]
    mask = None if full is None else np.ascontiguousarray(full, dtype=np.uint8)
    stored = lib.zr_eval_run(lanes, int84(*bw), int84(*d), rec.ctypes.data, count,
                             None if mask is None else mask.ctypes.data,
                             0 if mask is None else len(mask),
                             z.ctypes.data, beats.ctypes.data, rows,
                             tap_min.ctypes.data if peaks else None,
                             tap_max.ctypes.data if peaks else None, ctypes.byref(sat))
    if stored < 0:
        raise RuntimeError("zr_eval_run refused the table")
    return z[:stored], beats[:stored], tap_min, tap_max, sat.value


def eval_lib():
    lib = ctypes.CDLL(os.environ.get("ZR_MODEL_LIB") or zl.zr_model.default_lib())
    lib.zr_eval_run.restype = ctypes.c_int
    lib.zr_eval_run.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p,
                                ctypes.c_int, ctypes.c_void_p, ctypes.c_int, ctypes.c_void_p,
                                ctypes.c_void_p, ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p,
                                ctypes.c_void_p]
    return lib


def score_plan(record, beats, group, stride):
    """Scored blocks of a channel, from the valid beats of a replay on every lane.

    The window runs from the record's first scored symbol to the end of the
    output, in blocks of BLOCK symbols. With stride 1 every block is scored.
    Otherwise the blocks are taken in groups of group blocks, one group in
    stride, the last group of the window always among them. Symbols count
    from the first valid beat. Each group keeps the span of the phase window
    around it, clipped to the window as the whole-window score clips it.
    """
    lanes = record["lanes"]
    if len(beats) == 0:
        raise RuntimeError("no valid beat on mimo_*")
    if np.any(np.diff(beats) != 1):
        raise RuntimeError("the valid beats on mimo_* are not consecutive")
    b0 = int(beats[0])
    n = min(len(beats) * lanes, len(record["tx"][0]) - b0 * lanes - 256)
    first = max(0, record["first"] - b0 * lanes)
    half = zl.phase_half_window(record["cfg"])
    nblk = (n - first) // BLOCK
    count = min(8192, n // 4)
    if stride <= 1:
        groups = [(first, first + nblk * BLOCK, first, n)]
        align = (n - count - 256, count)
    else:
        span = group * BLOCK
        ngroups = nblk // group
        if ngroups == 0:
            raise RuntimeError("the window of %s holds no group of %d blocks"
                               % (record["channel"], group))
        groups = []
        for g in range(ngroups):
            if (ngroups - 1 - g) % stride:
                continue
            lo = first + g * span
            hi = lo + span
            groups.append((lo, hi, max(first, lo - half), min(n, hi + half)))
        count = min(count, span)
        align = (groups[-1][1] - count, count)
    return {"b0": b0, "beats": len(beats), "n": n, "first": first, "groups": groups,
            "align": align}


def plan_mask(plan, lanes):
    """Beats, by number, that the score of a plan reads."""
    b0 = plan["b0"]
    full = np.zeros(b0 + plan["beats"], dtype=np.uint8)
    spans = [(lo, hi) for _, _, lo, hi in plan["groups"]]
    spans.append((plan["align"][0], plan["align"][0] + plan["align"][1]))
    for lo, hi in spans:
        full[b0 + lo // lanes:b0 + (hi - 1) // lanes + 1] = 1
    return full


def block_sums(z, ref, half, first, last, block):
    """Signal and error power of the blocks from first to last, as zl.block_snr
    gives them for a segment that starts at first, with the phase of the whole span."""
    rot = z * np.conj(zl.phase_track(z, ref, half))
    rot = rot[first:last].reshape(-1, block)
    ref = ref[first:last].reshape(-1, block)
    power = np.sum(np.abs(ref) ** 2, axis=1)
    gain = np.real(np.sum(rot * np.conj(ref), axis=1)) / power

    # Score a block without signal at 0 dB, because a table whose taps pass
    # nothing gives a gain of 0 and would otherwise divide by it
    live = gain != 0.0
    safe = np.where(live, gain, 1.0)
    err = np.sum(np.abs(rot / safe[:, None] - ref) ** 2, axis=1)
    err = np.where(live, err, power)
    return np.sum(power), np.sum(err)


def segment(z, beats, plan, lanes, lo, hi):
    """Output symbols lo to hi of both polarizations, from the returned beats."""
    head = plan["b0"] + lo // lanes
    tail = plan["b0"] + (hi - 1) // lanes
    row = int(np.searchsorted(beats, head))
    rows = tail - head + 1
    if row + rows > len(beats) or beats[row] != head or beats[row + rows - 1] != tail:
        raise RuntimeError("the replay did not return beats %d to %d" % (head, tail))
    part = z[row:row + rows].astype(np.float64) / 512.0
    skip = lo - (head - plan["b0"]) * lanes
    return [(part[:, 2 * p, :] + 1j * part[:, 2 * p + 1, :]).reshape(-1)[skip:skip + hi - lo]
            for p in range(2)]


def matched_range(tx, fmt, mapping, lo, hi):
    """zl.matched_tx for output symbols lo to hi only."""
    out = []
    fmts = []
    for q, delay in mapping:
        index = np.arange(lo, hi) - delay
        inside = (index >= 0) & (index < len(tx[q]))
        index = np.where(inside, index, 0)
        out.append(np.where(inside, tx[q][index], 0))
        fmts.append(np.where(inside, fmt[index], -1))
    return out, fmts


def score(record, plan, z, beats, mapping=None):
    """Equalizer SNR of a replay over the scored blocks of its plan, both polarizations.

    With a plan of stride 1 this is the whole-window score of zl.block_snr.
    """
    lanes = record["lanes"]
    s0 = plan["b0"] * lanes
    tx = [t[s0:] for t in record["tx"]]
    fmt = record["fmt"][s0:]

    # Line up with the transmitted symbols near the known mapping
    start, count = plan["align"]
    reach = 200 if mapping is None else 8
    seg = segment(z, beats, plan, lanes, start, start + count)
    lead = min(reach, start)
    pad = [np.concatenate((np.zeros(lead, dtype=np.complex128), part)) for part in seg]
    shifted = [t[start - lead:] for t in tx]
    found = zl.align(pad, shifted, lead, count, max_delay=reach)
    if mapping is not None:
        found = [tuple(m) for m in found]
    mapping = found

    # Score the groups, both polarizations together, or the worse of the two
    half = zl.phase_half_window(record["cfg"])
    signal = np.zeros(2)
    error = np.zeros(2)
    symbols = 0
    for first, last, lo, hi in plan["groups"]:
        zs = segment(z, beats, plan, lanes, lo, hi)
        ref, ref_fmt = matched_range(tx, fmt, mapping, lo, hi)
        for p in range(2):
            rp = zl.zc.normalize(ref[p], np.maximum(ref_fmt[p], 0))
            s, e = block_sums(zs[p], rp, half, first - lo, last - lo, BLOCK)
            signal[p] += s
            error[p] += e
        symbols += last - first
    if record.get("per_pol"):
        snr = min(10.0 * np.log10(signal / np.maximum(error, 1e-30)))
    else:
        snr = 10.0 * np.log10(signal.sum() / max(error.sum(), 1e-30))
    return float(snr), mapping, symbols


_lib = None


def replay_channel(record, bw, d, peaks=False, plan=None, mapping=None, group=1, stride=1):
    """Replay and score one table over one channel. Without a plan, every beat
    is filtered on every lane and the plan is made from the replay."""
    global _lib
    if _lib is None:
        _lib = eval_lib()
    full = None if plan is None else plan_mask(plan, record["lanes"])
    z, beats, tap_min, tap_max, sat = replay(_lib, record, bw, d, peaks, full)
    if plan is None:
        plan = score_plan(record, beats, group, stride)
    snr, mapping, symbols = score(record, plan, z, beats, mapping)
    peaks_out = None
    if peaks:
        peaks_out = (tap_min.reshape(NCOEF, 2).tolist(), tap_max.reshape(NCOEF, 2).tolist())
    return {"channel": record["channel"], "snr": snr, "mapping": mapping, "symbols": symbols,
            "counters": {"CNT_TAP_SAT": sat}, "peaks": peaks_out, "plan": plan}, z, beats


def reference_job(job):
    """Replay the reference table of one channel on every lane, score the whole
    window, and make the plan of the sampled score from it."""
    record = load_records(job["records"])[job["channel"]]
    whole, z, beats = replay_channel(record, REFERENCE_BW, [0] * NCOEF)
    plan = score_plan(record, beats, job["group"], job["stride"])
    snr, mapping, symbols = score(record, plan, z, beats, whole["mapping"])
    return dict(whole, snr=snr, symbols=symbols, plan=plan, snr_window=whole["snr"],
                mapping=mapping)


def fast_table(job):
    """Replay one table over every channel of the fast score, in one process."""
    records = load_records(job["records"])
    out = []
    for channel, reference in job["reference"].items():
        tic = time.process_time()
        plan = reference["plan"] if job.get("sampled", True) else None
        result, _, _ = replay_channel(records[channel], job["bw"], job["d"], job.get("peaks"),
                                      plan, reference["mapping"])
        del result["plan"]
        result["cpu"] = time.process_time() - tic
        out.append(result)
    return out


SCORE_DEFAULTS = {"awgn_group": 16, "awgn_stride": 4}


class FastEvaluator(Evaluator):
    """Scores tables by replaying the equalizer over recorded streams at the product's lanes."""

    def __init__(self, fast, workers, out, pool=None):
        super().__init__(fast["lanes"], 0, workers, None, pool)
        self.fast = dict(SCORE_DEFAULTS, **fast)
        self.specs = fast_plan(self.fast)
        self.jobs = [{"channel": spec["channel"]} for spec in self.specs]
        self.path = os.path.join(out, "ga_records.pkl")
        self.sampled = True
        self.cpu = 0.0

    def record_key(self):
        return sorted(item for item in self.fast.items() if item[0] not in SCORE_DEFAULTS)

    def capture_all(self):
        """Record every channel once, in parallel, unless a record of these settings exists."""
        key = self.record_key()
        if os.path.exists(self.path):
            with open(self.path, "rb") as handle:
                old = pickle.load(handle)
            if old.get("key") == key:
                return False
        records = self.pool.map(capture, self.specs, chunksize=1) if self.pool else \
            [capture(spec) for spec in self.specs]
        data = {r["channel"]: r for r in records}
        data["key"] = key
        with open(self.path + ".tmp", "wb") as handle:
            pickle.dump(data, handle, protocol=pickle.HIGHEST_PROTOCOL)
        os.replace(self.path + ".tmp", self.path)
        return True

    def stride(self, channel):
        if channel in TRACK8:
            return 1, 1
        return self.fast["awgn_group"], self.fast["awgn_stride"]

    def start(self):
        """Replay the reference table on every lane, and keep its SNR, mapping and plan."""
        jobs = [dict(zip(("group", "stride"), self.stride(job["channel"])),
                     channel=job["channel"], records=self.path) for job in self.jobs]
        self.runs += len(jobs)
        results = self.pool.map(reference_job, jobs, chunksize=1) if self.pool else \
            [reference_job(job) for job in jobs]
        self.reference = {r["channel"]: r for r in results}
        return self.reference

    def map(self, jobs):
        self.runs += len(jobs) * len(self.jobs)
        if self.pool is None:
            tables = [fast_table(job) for job in jobs]
        else:
            tables = self.pool.map(fast_table, jobs, chunksize=1)
        return [result for table in tables for result in table]

    def expand(self, bw, d=None, peaks=False):
        d = d if d is not None else [0] * NCOEF
        reference = {job["channel"]: {"plan": self.reference[job["channel"]]["plan"],
                                      "mapping": self.reference[job["channel"]]["mapping"]}
                     for job in self.jobs}
        return [{"records": self.path, "bw": list(bw), "d": list(d), "peaks": peaks,
                 "reference": reference, "sampled": self.sampled}]

    def losses(self, results):
        """Losses against the reference's whole window when the sampling is off."""
        if self.sampled:
            return super().losses(results)
        reference = self.reference
        self.reference = {k: dict(v, snr=v["snr_window"]) for k, v in reference.items()}
        try:
            return super().losses(results)
        finally:
            self.reference = reference

    def evaluate(self, population):
        """Losses of every table in the population, one job per channel of an unseen table."""
        todo = []
        for bw in population:
            key = tuple(bw)
            if key not in self.cache and key not in todo:
                todo.append(key)
        # Give every channel of a table its own job, so that the workers stay
        # busy to the end of a generation with few new tables
        jobs = [dict(job, reference={channel: reference})
                for key in todo for job in self.expand(key)
                for channel, reference in job["reference"].items()]
        self.runs += len(jobs)
        results = self.pool.map(fast_table, jobs, chunksize=1) if self.pool else \
            [fast_table(job) for job in jobs]
        results = [result for table in results for result in table]
        self.cpu += sum(r["cpu"] for r in results)
        per = len(self.jobs)
        for i, key in enumerate(todo):
            self.cache[key] = self.losses(results[i * per:(i + 1) * per])
        return [self.cache[tuple(bw)] for bw in population], len(todo)


def replay_check(lanes, beats, bw, d, channel="conv"):
    """Replay a table over a cold record and compare with the whole model run with it.

    A second replay filters every lane only on alternate runs of 16 beats and
    must return exactly those beats of the first, with the same tap range and
    saturations. Returns the number of beats compared, the number that differ
    in either comparison, the tap saturations of the replay and of the whole
    model, and whether the sampled replay agreed.
    """
    spec = {"channel": channel, "kind": "cold", "beats": beats, "score_from": 0,
            "lanes": lanes, "settle": 0}
    record = capture(spec)
    lib = eval_lib()
    z, beat_numbers, tap_min, tap_max, sat = replay(lib, record, bw, d, peaks=True)
    link = EvalLink(lanes, channel, bw, d)
    link.run(beats + 2)
    full = np.stack(link.z).astype(np.int16)
    full_sat = link.read("CNT_TAP_SAT")
    link.close()
    count = min(len(full), len(z))
    differ = int(np.count_nonzero(np.any(full[:count] != z[:count], axis=(1, 2))))

    # Replay again on the update lanes outside the marked beats
    mask = np.zeros(int(beat_numbers[-1]) + 1, dtype=np.uint8)
    mask[(np.arange(len(mask)) // 16) % 2 == 0] = 1
    part, part_beats, part_min, part_max, part_sat = replay(lib, record, bw, d, True, mask)
    keep = mask[beat_numbers] == 1
    same = (np.array_equal(part_beats, beat_numbers[keep]) and np.array_equal(part, z[keep])
            and np.array_equal(part_min, tap_min) and np.array_equal(part_max, tap_max)
            and part_sat == sat and len(part) > 0)
    return count, differ, sat, full_sat, same
