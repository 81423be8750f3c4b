"""Tap-width candidate evaluation over the reference model"""

import ctypes
import os

import numpy as np

import zr_link as zl

NCOEF = 84
NTAPS = 21
REFERENCE_BW = [15] * NCOEF
AWGN_POINTS = ("awgn-10", "awgn-12", "awgn-14", "awgn-16", "awgn-18")
TRACKING = ("conv", "conv-qpsk")
BLOCK = 512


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
        if self.peaks:
            np.maximum(self.tap_max, self.tap_view, out=self.tap_max)
            np.minimum(self.tap_min, self.tap_view, out=self.tap_min)
        return out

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
