"""Tap-width candidate evaluation over the reference model"""

import ctypes
import os
import pickle

import numpy as np

import zr_link as zl

NCOEF = 84
NTAPS = 21
REFERENCE_BW = [15] * NCOEF
AWGN_POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TRACKING = ("conv", "conv-qpsk")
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
        """SNR loss per channel and the average over the five AWGN points."""
        loss = {r["channel"]: self.reference[r["channel"]]["snr"] - r["snr"] for r in results}
        if not all(np.isfinite(value) for value in loss.values()):
            raise RuntimeError("an SNR loss is not finite: %s" % loss)
        mean = sum(loss[name] for name in AWGN_POINTS) / len(AWGN_POINTS)
        return loss, mean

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
    "conv_beats": 5500,
    "conv_from": 3000,
    "qpsk_warm": 6000,
    "qpsk_lead": 400,
    "qpsk_after": 2500,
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
                  "settings": {"MODE": 0}})
    for spec in specs:
        spec["lanes"] = lanes
        spec["settle"] = fast["settle"]
    return specs


def capture(spec):
    """Run the whole model with the reference table and record the equalizer inputs.

    warm: cold run of warm beats, then a preload of the reference taps of
    that moment with settings, and the record from the preload on. cold:
    the record from reset. switch: as warm with MODE = 0, then MODE = 1
    committed on the switch symbol.
    """
    lanes = spec["lanes"]
    link = EvalLink(lanes, spec["channel"], REFERENCE_BW, [0] * NCOEF, spec.get("overrides"))
    if spec["kind"] == "cold":
        link.run(2)
        link.start_recording(spec["beats"] + 1)
        link.run(spec["beats"])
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
            first = spec["switch"] + 64 * lanes
        link.run(link.rec_cycle + spec["beats"] - link.cycle)
    link.fetch_tx()
    tx = [np.concatenate(t) for t in link.tx]
    fmt = np.concatenate(link.tx_fmt)
    link.model.lib.zr_eval_sing_count.argtypes = [ctypes.c_void_p, ctypes.c_int]
    sing = link.model.lib.zr_eval_sing_count(link.rec_base, link.rec_count)
    out = {"channel": spec["channel"], "rec": link.rec[:link.rec_count * link.rec_size].copy(),
           "count": link.rec_count, "rec_cycle": link.rec_cycle, "first": first,
           "tx": tx, "fmt": fmt, "cfg": link.cfg, "lanes": lanes, "sing": sing}
    link.close()
    return out


_records = {}


def load_records(path):
    """Records of a fast evaluation, read once per worker process."""
    if path not in _records:
        with open(path, "rb") as handle:
            _records[path] = pickle.load(handle)
    return _records[path]


def replay(lib, record, bw, d, peaks=False):
    """Equalizer output of one table over one recorded stream."""
    lanes = record["lanes"]
    count = record["count"]
    z = np.zeros((count, 4, lanes), dtype=np.int16)
    beats = np.zeros(count, dtype=np.int64)
    tap_min = np.full(2 * NCOEF, 1 << 16, dtype=np.int32)
    tap_max = np.full(2 * NCOEF, -(1 << 16), dtype=np.int32)
    sat = ctypes.c_int64()
    int84 = ctypes.c_int * NCOEF
    rec = record["rec"]
    stored = lib.zr_eval_run(lanes, int84(*bw), int84(*d), rec.ctypes.data, count,
                             z.ctypes.data, beats.ctypes.data, count,
                             tap_min.ctypes.data if peaks else None,
                             tap_max.ctypes.data if peaks else None, ctypes.byref(sat))
    if stored < 0:
        raise RuntimeError("zr_eval_run refused the table")
    return z[:stored], beats[:stored], tap_min, tap_max, sat.value


def eval_lib():
    lib = ctypes.CDLL(os.environ.get("ZR_MODEL_LIB") or zl.zr_model.default_lib())
    lib.zr_eval_run.restype = ctypes.c_int
    lib.zr_eval_run.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p,
                                ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p, ctypes.c_int,
                                ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p]
    return lib


def score(record, z, beats, mapping=None):
    """Equalizer SNR of a replay over its scored window, both polarizations."""
    lanes = record["lanes"]
    if len(beats) == 0:
        raise RuntimeError("no valid beat on mimo_*")
    if np.any(np.diff(beats) != 1):
        raise RuntimeError("the valid beats on mimo_* are not consecutive")
    s0 = int(beats[0]) * lanes
    zf = z.astype(np.float64) / 512.0
    zs = [(zf[:, 0, :] + 1j * zf[:, 1, :]).reshape(-1),
          (zf[:, 2, :] + 1j * zf[:, 3, :]).reshape(-1)]
    tx = [t[s0:] for t in record["tx"]]
    fmt = record["fmt"][s0:]

    # Line up with the transmitted symbols near the known mapping
    n = min(len(zs[0]), len(tx[0]) - 256)
    count = min(8192, n // 4)
    if mapping is None:
        mapping = zl.align(zs, tx, n - count - 256, count)
    else:
        near = zl.align(zs, tx, n - count - 256, count, max_delay=8)
        mapping = [tuple(m) for m in near]
    ref, ref_fmt = zl.matched_tx(tx, fmt, mapping, n)

    first = max(0, record["first"] - s0)
    signal = error = 0.0
    for p in range(2):
        zp = zs[p][first:n]
        fp = ref_fmt[p][first:n]
        rp = zl.zc.normalize(ref[p][first:n], np.maximum(fp, 0))
        s, e = zl.block_snr(zp, rp, zl.phase_half_window(record["cfg"]), BLOCK)
        signal = signal + np.sum(s)
        error = error + np.sum(e)
    snr = 10.0 * np.log10(signal / max(error, 1e-30))
    return float(snr), mapping, n - first


_lib = None


def fast_job(job):
    """Replay one table over one channel's record and score it."""
    global _lib
    if _lib is None:
        _lib = eval_lib()
    record = load_records(job["records"])[job["channel"]]
    z, beats, tap_min, tap_max, sat = replay(_lib, record, job["bw"], job["d"],
                                                      job.get("peaks", False))
    snr, mapping, symbols = score(record, z, beats, job.get("mapping"))
    peaks = None
    if job.get("peaks"):
        peaks = (tap_min.reshape(NCOEF, 2).tolist(), tap_max.reshape(NCOEF, 2).tolist())
    return {"channel": job["channel"], "snr": snr, "mapping": mapping, "symbols": symbols,
            "counters": {"CNT_TAP_SAT": sat}, "peaks": peaks}


class FastEvaluator(Evaluator):
    """Scores tables by replaying the equalizer over recorded streams at the product's lanes."""

    def __init__(self, fast, workers, out, pool=None):
        super().__init__(fast["lanes"], 0, workers, None, pool)
        self.fast = dict(fast)
        self.specs = fast_plan(self.fast)
        self.jobs = [{"channel": spec["channel"]} for spec in self.specs]
        self.path = os.path.join(out, "ga_records.pkl")

    def capture_all(self):
        """Record every channel once, in parallel, unless a record of these settings exists."""
        key = sorted(self.fast.items())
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

    def map(self, jobs):
        self.runs += len(jobs)
        if self.pool is None:
            return [fast_job(job) for job in jobs]
        return self.pool.map(fast_job, jobs, chunksize=1)

    def expand(self, bw, d=None, peaks=False):
        d = d if d is not None else [0] * NCOEF
        out = []
        for job in self.jobs:
            full = {"channel": job["channel"], "records": self.path, "bw": list(bw),
                    "d": list(d), "peaks": peaks}
            if self.reference is not None:
                full["mapping"] = self.reference[job["channel"]]["mapping"]
            out.append(full)
        return out


def replay_check(lanes, beats, bw, d, channel="conv"):
    """Replay a table over a cold record and compare with the whole model run with it.

    Returns the number of beats compared, the number that differ and the
    tap saturations of both runs.
    """
    spec = {"channel": channel, "kind": "cold", "beats": beats, "score_from": 0,
            "lanes": lanes, "settle": 0}
    record = capture(spec)
    z, _, _, _, sat = replay(eval_lib(), record, bw, d)
    link = EvalLink(lanes, channel, bw, d)
    link.run(beats + 2)
    full = np.stack(link.z).astype(np.int16)
    full_sat = link.read("CNT_TAP_SAT")
    link.close()
    count = min(len(full), len(z))
    differ = int(np.count_nonzero(np.any(full[:count] != z[:count], axis=(1, 2))))
    return count, differ, sat, full_sat
