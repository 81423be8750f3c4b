"""Closed-loop link of the channel model and the reference model"""

import ctypes
import math
import os
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import numpy as np  # noqa: E402
import zr_channel as zc  # noqa: E402
import zr_model  # noqa: E402

REGS_DOC = os.path.join(ROOT, "doc", "registers.rst")
TAPS_TEST = os.path.join(ROOT, "rtl", "include", "zr_taps_test.vh")
TAP_TABLES = {"prod": "zr_taps_prod.vh", "ref": "zr_taps_ref.vh", "test": "zr_taps_test.vh"}
COUNTERS = ("CNT_SLIP", "CNT_TAP_SAT", "CNT_TR_SAT")

# Hard bit positions on the FEC port
SIGN_X, AMP_X, SIGN_Y, AMP_Y = 1, 2, 4, 8


def log(text):
    print(text, flush=True)


def hard_to_levels(hard, fmt):
    """FEC hard bits [.., 4 bits] to integer levels, 16QAM or QPSK per symbol."""
    hard = np.asarray(hard)
    qam = np.asarray(fmt) == zc.QAM16

    def axis(sign, amp):
        mag = np.where(qam, np.where(hard & amp, 1, 3), 1)
        return np.where(hard & sign, -mag, mag)

    return axis(SIGN_X, AMP_X) + 1j * axis(SIGN_Y, AMP_Y)


class Link:
    """One model run on one channel, with the synthesizer in the loop.

    Symbols of the equalizer output (mimo_*) and of the FEC port are kept by
    symbol index, and so are the transmitted levels of both polarizations.
    """

    def __init__(self, lanes, channel, bw=None, d=None, overrides=None):
        zc.library(os.environ.get("ZR_CHAN_LIB"))
        self.lanes = lanes
        self.cfg = dict(zc.find(channel), **(overrides or {}))
        self.model = zr_model.Model(lanes, bw, d)
        self.chan = zc.Channel(self.cfg, lanes)
        self.regs = {name: addr for name, (addr, _) in
                     zr_model.register_map(REGS_DOC, lanes).items()}
        self.cycle = 0
        self.synth_word = 0
        self.synth_phase = 0
        self.synth_due = []
        self.synth_delay = 8
        self.mimo_beats = 0
        self.z = []
        self.hard = []
        self.amp = []
        self.llr = []
        self.soft = []
        self.soft_on = False
        self.soft_buf = ((ctypes.c_int * zr_model.MAX_LANES) * 2 * 2)()
        self.model.lib.zr_model_probe_cpr.restype = ctypes.c_int
        self.model.lib.zr_model_probe_cpr.argtypes = [ctypes.c_void_p, ctypes.c_void_p]
        self.fec_first = None
        self.tx = [[], []]
        self.tx_fmt = []
        self.tx_count = 0
        self.started = time.time()
        self.model.reset()

    # One rising edge, with the channel beat at the current synthesizer phase
    def step(self):
        if self.cycle >= 3:
            while self.synth_due and self.synth_due[0][0] <= self.cycle:
                _, word = self.synth_due.pop(0)
                delta = (word - self.synth_word + 128) % 256 - 128
                self.synth_phase += delta
                self.synth_word = word
            self.chan.lib.zr_chan_beat(self.chan.handle, self.synth_phase / 256.0,
                                       ctypes.addressof(self.model.adc))
        out = self.model.step(None)
        self.cycle += 1
        if out.syn_stb:
            self.synth_due.append((self.cycle + self.synth_delay, out.syn_phase))

        # Keep the equalizer output and the FEC port
        z, _, vld = self.model.mimo()
        if vld:
            self.z.append(np.array(z, dtype=np.int32))
            self.mimo_beats += 1

        # Keep the symbols on cpr_*, the zr_dmap input
        if self.model.lib.zr_model_probe_cpr(self.model.handle, self.soft_buf):
            self.soft_on = True
        if self.soft_on:
            self.soft.append(np.ctypeslib.as_array(self.soft_buf)[:, :, :self.lanes].copy())
        if out.fec_vld:
            if self.fec_first is None:
                self.fec_first = out.fec_idx
            self.hard.append(np.ctypeslib.as_array(out.hard)[:, :self.lanes].copy())
            llr = np.ctypeslib.as_array(out.llr)[:, :self.lanes, :].astype(np.int8)
            self.llr.append(llr)
            self.amp.append(llr[:, :, 1::2].copy())
        return out

    def run(self, beats, report=0):
        for n in range(beats):
            self.step()
            if report and (n + 1) % report == 0:
                log("link: %s cycle %d, %d symbols out, %.0f s"
                    % (self.cfg["name"], self.cycle, self.symbols(), time.time() - self.started))
            if self.cycle % 256 == 0:
                self.fetch_tx()

    def symbols(self):
        return len(self.hard) * self.lanes

    def write(self, name, value):
        err = self.model.write(self.regs[name], value)
        self.step()
        if err:
            raise RuntimeError("write to %s refused" % name)

    def read(self, name):
        data, err = self.model.read(self.regs[name])
        self.step()
        if err:
            raise RuntimeError("read of %s refused" % name)
        return data

    def commit(self, settings, at=None):
        """Write settings {register: word} and commit them at symbol at (or NEXT)."""
        while self.cycle < 4:
            self.step()
        while self.read("STATUS") & 0x4:
            pass
        for name, value in settings.items():
            self.write(name, value)
        self.write("INT_STATUS", 0x1F)
        if at is None:
            self.write("CMT_CTRL", 0x9)
        else:
            self.write("CMT_IDX_LO", at & 0xFFFFFFFF)
            self.write("CMT_IDX_HI", at >> 32)
            self.write("CMT_CTRL", 0x1)
        index = self.read("CMT_IDX_LO")
        while not self.read("STATUS") & 0x8:
            pass
        if "TR_SYN" in settings:
            self.synth_delay = settings["TR_SYN"] & 0xFF
        return index

    # Transmitted levels, fetched while the channel still holds them
    def fetch_tx(self):
        first = self.tx_count
        last = int(self.chan.tx_pos()) - 64
        if last > first:
            x, y, fmt = self.chan.tx(first, last - first)
            self.tx[0].append(x)
            self.tx[1].append(y)
            self.tx_fmt.append(fmt)
            self.tx_count = last

    def arrays(self):
        """Equalizer output z[pol][k] (Q2.9 units), hard bits [pol][k], tx and formats."""
        self.fetch_tx()
        z = np.stack(self.z) if self.z else np.zeros((0, 4, self.lanes))
        z = z.astype(np.float64) / 512.0
        zx = (z[:, 0, :] + 1j * z[:, 1, :]).reshape(-1)
        zy = (z[:, 2, :] + 1j * z[:, 3, :]).reshape(-1)
        hard = np.stack(self.hard).transpose(1, 0, 2).reshape(2, -1)
        amp = np.stack(self.amp).transpose(1, 0, 2, 3).reshape(2, -1, 2)
        tx = [np.concatenate(t) for t in self.tx]
        fmt = np.concatenate(self.tx_fmt)
        self.rebuilt_symbols = output_symbols(hard, amp)
        self.llrs = np.stack(self.llr).transpose(1, 0, 2, 3).reshape(2, -1, 4)
        soft = np.stack(self.soft).astype(np.float64) / 512.0
        soft = (soft[:, :, 0, :] + 1j * soft[:, :, 1, :]).transpose(1, 0, 2).reshape(2, -1)
        self.out_symbols = soft[:, :hard.shape[1]]
        return [zx, zy], hard, tx, fmt

    def close(self):
        self.chan.close()
        self.model.close()


def output_symbols(hard, amp):
    """16QAM symbols rebuilt from the hard signs and the amplitude LLRs.

    At the reset LLR scale (LLR_SCALE = 32) the amplitude LLR of an axis is
    floor(|X| / 16 - 15.5) for the Q2.9 integer X on cpr_*, so |x| comes back
    to within 1/64 up to 1.45. QPSK symbols carry no amplitude LLR.
    """
    mag = (16.0 * amp.astype(np.float64) + 256.0) / 512.0
    re = np.where(hard & SIGN_X, -mag[..., 0], mag[..., 0])
    im = np.where(hard & SIGN_Y, -mag[..., 1], mag[..., 1])
    return re + 1j * im


def tap_table(name):
    """Tap widths (bw, d) of a named table of rtl/include, or of a file."""
    path = os.path.join(ROOT, "rtl", "include", TAP_TABLES.get(name, name))
    return zr_model.read_tap_table(path)


# Alignment of the output with the transmitted symbols
def align(z, tx, first, count, max_delay=200, sub=64):
    """Find (tx pol, delay) per output pol so that z[p][k] matches tx[q][k - delay].

    Sub-blocks are combined without phase, so laser phase noise does not
    spoil the search.
    """
    result = []
    for p in range(2):
        best = None
        seg = z[p][first:first + count]
        nsub = count // sub
        seg = seg[:nsub * sub].reshape(nsub, sub)
        for q in range(2):
            for delay in range(-max_delay, max_delay + 1):
                lo = first - delay
                if lo < 0 or lo + nsub * sub > len(tx[q]):
                    continue
                ref = tx[q][lo:lo + nsub * sub].reshape(nsub, sub)
                metric = np.sum(np.abs(np.sum(seg * np.conj(ref), axis=1)))
                if best is None or metric > best[0]:
                    best = (metric, q, delay)
        if best is None:
            raise RuntimeError("no transmitted symbols to align with")
        result.append(best[1:])
    return result


def remove_offset(z, cfg, first, count):
    """Take the carrier frequency offset off the equalizer output.

    zr_foe acts after mimo_*, so on a channel with a frequency offset the
    equalizer output still turns by up to 0.08 turn per symbol, which spoils
    both the alignment and the data-aided phase window. The offset is
    estimated blind from the fourth power over symbols first to
    first + count, common to both polarizations, and removed from every
    symbol. Channels without an offset are returned as they are.
    """
    if cfg["foffset_hz"] == 0:
        return z, None
    total = 0.0
    for zp in z:
        seg = zp[first:first + count] ** 4
        total = total + np.sum(seg[1:] * np.conj(seg[:-1]))
    offset = float(np.angle(total)) / (2.0 * math.pi) / 4.0
    turn = np.exp(-2j * math.pi * offset * np.arange(len(z[0])))
    return [zp * turn[:len(zp)] for zp in z], offset


def matched_tx(tx, fmt, mapping, length):
    """Transmitted levels and formats lined up with output index k (format -1 where none)."""
    out = []
    fmts = []
    for q, delay in mapping:
        ref = np.zeros(length, dtype=np.complex128)
        ref_fmt = np.full(length, -1)
        lo = max(0, delay)
        hi = min(length, len(tx[q]) + delay)
        ref[lo:hi] = tx[q][lo - delay:hi - delay]
        ref_fmt[lo:hi] = fmt[lo - delay:hi - delay]
        out.append(ref)
        fmts.append(ref_fmt)
    return out, fmts


def phase_track(z, ref, half):
    """Data-aided carrier phase: angle of the centred sum of z conj(ref)."""
    prod = z * np.conj(ref)
    csum = np.concatenate(([0], np.cumsum(prod)))
    k = np.arange(len(z))
    lo = np.clip(k - half, 0, len(z))
    hi = np.clip(k + half + 1, 0, len(z))
    return np.exp(1j * np.angle(csum[hi] - csum[lo]))


def block_snr(z, ref, half, block):
    """Error-vector SNR per block of symbols, after data-aided phase and a gain per block."""
    rot = z * np.conj(phase_track(z, ref, half))
    nblk = len(z) // block
    rot = rot[:nblk * block].reshape(nblk, block)
    ref = ref[:nblk * block].reshape(nblk, block)
    gain = np.real(np.sum(rot * np.conj(ref), axis=1)) / np.sum(np.abs(ref) ** 2, axis=1)
    err = np.sum(np.abs(rot / gain[:, None] - ref) ** 2, axis=1)
    return np.sum(np.abs(ref) ** 2, axis=1), err


def snr_db(signal, error):
    return 10.0 * math.log10(np.sum(signal) / max(np.sum(error), 1e-30))


def phase_half_window(cfg):
    """Half-width of the data-aided phase window: short under phase noise."""
    return 10 if cfg["linewidth_hz"] > 0 or cfg["foffset_hz"] != 0 else 500


def bit_errors(hard, ref_levels, ref_fmt, block):
    """Bit errors and bits of FEC hard bits per block, with the quadrant per block."""
    got = zc.gray_bits(hard_to_levels(hard, ref_fmt))
    nblk = len(hard) // block
    errors = np.zeros(nblk, dtype=np.int64)
    bits = np.zeros(nblk, dtype=np.int64)
    turns = np.zeros(nblk, dtype=np.int64)
    for b in range(nblk):
        sl = slice(b * block, (b + 1) * block)
        used = np.ones((4, block), dtype=bool)
        used[[1, 3], :] = ref_fmt[sl] == zc.QAM16
        best = None
        for turn in range(4):
            want = zc.gray_bits(ref_levels[sl] * (1j) ** turn)
            count = int(np.sum((got[:, sl] != want) & used))
            if best is None or count < best[0]:
                best = (count, turn)
        errors[b], turns[b] = best
        bits[b] = int(np.sum(used))
    return errors, bits, turns


# Shared run and report helpers
def parse_settings(items):
    """REGISTER=value words into {register: word}."""
    settings = {}
    for item in items or []:
        name, value = item.split("=")
        settings[name] = int(value, 0)
    return settings


def describe(settings):
    if not settings:
        return "reset settings"
    return ", ".join("%s=0x%X" % item for item in sorted(settings.items()))


def run_channel(job):
    """Run one channel and return its aligned symbols.

    job holds lanes, channel, beats, settings and optionally bw, d (or a
    table name), overrides and counters_at, the beat at which the counters
    are read once more besides the end of the run.
    """
    bw, d = job.get("bw"), job.get("d")
    if job.get("table"):
        bw, d = tap_table(job["table"])
    link = Link(job["lanes"], job["channel"], bw, d, job.get("overrides"))
    label = "%s at %d lanes" % (job["channel"], job["lanes"])
    if job.get("settings"):
        index = link.commit(job["settings"])
        log("link: %s, settings committed at symbol %d" % (label, index))
    switch = link.cfg["switch_sym"] if link.cfg["fmt"] != link.cfg["fmt2"] else -1
    commit_at = None
    if switch >= 0:
        # Find the delay on the first format, then commit at the switch
        lead = switch - 4 * job["lanes"] * 16
        link.run(max(0, lead // job["lanes"] - link.cycle))
        z, _, tx, fmt = link.arrays()
        count = min(8192, len(z[0]) // 2)
        mapping = align(z, tx, len(z[0]) - count - 256, count, max_delay=64)
        delay = mapping[0][1]
        commit_at = switch + delay
        link.commit({"MODE": 1}, at=commit_at)
        log("link: %s, format commit at symbol %d (delay %d)" % (label, commit_at, delay))
    report = max(1, job["beats"] // 8)
    counters_mid = None
    if job.get("counters_at"):
        link.run(max(0, job["counters_at"] - link.cycle), report=report)
        counters_mid = {name: link.read(name) for name in COUNTERS}
        counters_mid["STATUS"] = link.read("STATUS")
    link.run(job["beats"] - link.cycle, report=report)
    counters = {name: link.read(name) for name in COUNTERS}
    counters["STATUS"] = link.read("STATUS")
    z, hard, tx, fmt = link.arrays()
    out = link.out_symbols
    llr = link.llrs
    cfg = link.cfg
    link.close()

    # Line the transmitted symbols up with the output
    n = min(len(z[0]), len(hard[0]), len(tx[0]) - 256)
    count = min(16384, n // 4)
    z, offset = remove_offset(z, cfg, n // 2, n - n // 2)
    if offset is not None:
        log("link: %s, offset left on mimo_* %.4f turn per symbol (%.1f MHz), removed before scoring"
            % (label, offset, offset * cfg["baud"] / 1e6))
    mapping = align(z, tx, n - count - 256, count)
    ref, ref_fmt = matched_tx(tx, fmt, mapping, n)
    return {"job": job, "cfg": cfg, "z": [zp[:n] for zp in z], "hard": hard[:, :n],
            "out": out[:, :n], "llr": llr[:, :n],
            "ref": ref, "ref_fmt": ref_fmt, "mapping": mapping, "counters": counters, "counters_mid": counters_mid,
            "commit_at": commit_at}


def snr_blocks(result, block):
    """Equalizer SNR: signal and error power per block, summed over both polarizations.

    The frequency offset of the channel has been taken off z by run_channel.
    """
    signal = error = 0.0
    for p in range(2):
        fmt = np.maximum(result["ref_fmt"][p], 0)
        ref = zc.normalize(result["ref"][p], fmt)
        s, e = block_snr(result["z"][p], ref, phase_half_window(result["cfg"]), block)
        signal = signal + s
        error = error + e
    return signal, error


def output_snr_blocks(result, block):
    """Output SNR at the FEC port: signal and error power per block."""
    return output_blocks(result, block)[:2]


def output_blocks(result, block, sub=64):
    """Output SNR at the FEC port per block: quadrant per sub-block of sub
    symbols, a real gain per block, no phase correction. Blocks that hold a
    QPSK symbol read as NaN. Also returns the quadrant changes per block."""
    signal = error = turns = 0.0
    for p in range(2):
        fmt = result["ref_fmt"][p]
        nblk = len(fmt) // block
        size = nblk * block
        out = result["out"][p][:size].reshape(-1, sub)
        ref = zc.normalize(result["ref"][p][:size], np.maximum(fmt[:size], 0)).reshape(-1, sub)
        corr = np.stack([np.real(np.sum(out * np.conj(ref * (1j) ** t), axis=1)) for t in range(4)])
        turn = np.argmax(corr, axis=0)
        ref = ref * ((1j) ** turn)[:, None]
        changes = np.concatenate(([0], np.diff(turn) != 0)).reshape(nblk, -1).sum(axis=1)
        out = out.reshape(nblk, block)
        ref = ref.reshape(nblk, block)
        power = np.sum(np.abs(ref) ** 2, axis=1)
        gain = np.real(np.sum(out * np.conj(ref), axis=1)) / power
        with np.errstate(invalid="ignore", divide="ignore"):
            err = np.sum(np.abs(out / gain[:, None] - ref) ** 2, axis=1)
        qam = np.all(fmt[:size].reshape(nblk, block) == zc.QAM16, axis=1)
        signal = signal + power
        error = error + np.where(qam & (gain > 0), err, np.nan)
        turns = turns + changes
    return signal, error, turns


def run_all(jobs, workers=None):
    """Run jobs in parallel worker processes."""
    return run_all_with(run_channel, jobs, workers)


def run_all_with(function, jobs, workers=None):
    """Run function on every job in parallel worker processes."""
    import multiprocessing
    workers = workers or min(len(jobs), int(os.environ.get("MEASURE_JOBS", 0)) or os.cpu_count() or 1)
    if workers <= 1:
        return [function(job) for job in jobs]
    with multiprocessing.Pool(workers) as pool:
        return pool.map(function, jobs)


def lanes_beats(lanes, symbols):
    return -(-symbols // lanes)
