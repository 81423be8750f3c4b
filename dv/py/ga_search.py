#!/usr/bin/env python3
"""Genetic search of the per-tap fractional widths"""

import argparse
import base64
import hashlib
import json
import lzma
import math
import multiprocessing
import os
import random
import sys
import time

import ga_eval as ge
import zr_link as zl

UPPER = 15
CHANNELS = ge.AWGN_POINTS + ge.TRACKING + ge.TRACK8
TARGET4_DB = 0.3
STATE_FORMAT = "zr-ga-state 1"

# Sources whose arithmetic a score depends on
FINGERPRINT_GLOBS = ("dv/model/*.c", "dv/model/*.h", "dv/model/*.py",
                     "dv/tests/cases/channels.txt", "rtl/include/zr_params.vh",
                     "rtl/include/zr_cfg.vh", "rtl/include/gen_tap_tables.py")
# Settings that a resumed search must share with the checkpoint
SEARCH_KEYS = ("population", "crossover", "elite", "mutation", "threshold", "penalty", "seed",
               "score", "lanes", "beats", "track8_threshold", "ber_gaps")


def log(text):
    print(text, flush=True)


class Search:
    """Population search with the cost and penalty of the hybrid-precision method."""

    def __init__(self, args, evaluator):
        self.args = args
        self.ev = evaluator
        self.rng = random.Random(args.seed)
        self.elites = math.ceil(args.elite * args.population)
        self.history = []
        self.finished = False
        self.generation = 0

    def cost(self, bw):
        return sum(bw)

    def fitness(self, bw, losses):
        """Total fractional bits plus the penalty of every constraint over the threshold."""
        return self.cost(bw) + self.args.penalty * excess(self.args, losses)

    def initial(self):
        """The reference table, then tables drawn between a random floor and the top."""
        population = [[UPPER] * ge.NCOEF]
        while len(population) < self.args.population:
            floor = self.rng.randint(0, UPPER - 1)
            population.append([self.rng.randint(floor, UPPER) for _ in range(ge.NCOEF)])
        return population

    def select(self, ranked, count):
        """Roulette wheel over rank-scaled fitness, weight 1 / sqrt(rank)."""
        weights = [1.0 / math.sqrt(rank + 1) for rank in range(len(ranked))]
        return self.rng.choices(ranked, weights=weights, k=count)

    def crossover(self, mother, father):
        """Swap the genes at equal positions, each with probability one half."""
        child_a = list(mother)
        child_b = list(father)
        for i in range(ge.NCOEF):
            if self.rng.random() < 0.5:
                child_a[i], child_b[i] = child_b[i], child_a[i]
        return child_a, child_b

    def mutate(self, child):
        if self.rng.random() < self.args.mutation:
            child[self.rng.randrange(ge.NCOEF)] = self.rng.randint(0, UPPER)
        return child

    def next_generation(self, ranked):
        """Elites, then children of roulette-selected pairs."""
        population = [list(bw) for bw in ranked[:self.elites]]
        while len(population) < self.args.population:
            mother, father = self.select(ranked, 2)
            if self.rng.random() < self.args.crossover:
                children = self.crossover(mother, father)
            else:
                children = (list(mother), list(father))
            for child in children:
                if len(population) < self.args.population:
                    population.append(self.mutate(child))
        return population

    def save(self, path, gen, population, best):
        """Write the checkpoint after a generation, so that a long search can resume."""
        state = {"format": STATE_FORMAT,
                 "generator": "dv/py/ga_search.py, rewritten after every generation",
                 "fingerprint": fingerprint(self.args),
                 "settings": {key: getattr(self.args, key) for key in SEARCH_KEYS},
                 "fast": self.args.fast_settings if self.args.score == "fast" else None,
                 "generations": self.args.generations,
                 "generation": gen,
                 "finished": self.finished,
                 "population": [genes(bw) for bw in population],
                 "best": None if best is None else {"bw": genes(best[1]),
                                                    "loss": losses_json(best[2])},
                 "rng": [self.rng.getstate()[0], list(self.rng.getstate()[1]),
                         self.rng.getstate()[2]],
                 "history": self.history,
                 "revalidated": getattr(self, "revalidated", []),
                 "cache": pack_cache(self.ev.cache)}
        os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
        with open(path + ".tmp", "w") as handle:
            json.dump(state, handle, separators=(",", ":"))
            handle.write("\n")
        os.replace(path + ".tmp", path)

    def load(self, path):
        """Take up a checkpoint that check_state accepts."""
        state = check_state(self.args, path, changed_ok=self.args.revalidate > 0)
        if state.get("changed"):
            self.revalidate(state)
        self.rng.setstate((state["rng"][0], tuple(state["rng"][1]), state["rng"][2]))
        self.ev.cache.update(unpack_cache(state["cache"]))
        self.history = state["history"]
        self.revalidated = getattr(self, "revalidated", state.get("revalidated", []))
        population = [from_genes(text) for text in state["population"]]
        best = None
        if state["best"] is not None:
            bw = from_genes(state["best"]["bw"])
            losses = losses_from_json(state["best"]["loss"])
            best = (self.fitness(bw, losses), bw, losses)
        return state["generation"], population, best

    def revalidate(self, state):
        """Resume across a change of the model sources only when the best tables of the
        checkpoint score the same on the changed model, to the last 1e-4 dB."""
        saved = unpack_cache(state["cache"])
        ranked = sorted(saved, key=lambda bw: (self.fitness(list(bw), saved[bw]), bw))
        tables = [list(bw) for bw in ranked[:self.args.revalidate]]
        losses, _ = self.ev.evaluate(tables)
        for bw, loss in zip(tables, losses):
            for name in CHANNELS:
                if round(loss[0][name] * 10000) != round(saved[tuple(bw)][0][name] * 10000):
                    raise SystemExit("ga: refusing to resume, the changed model (%s) scores "
                                     "table %s at %.4f dB on %s against %.4f dB in the "
                                     "checkpoint" % (", ".join(state["changed"]), genes(bw),
                                                     loss[0][name], name,
                                                     saved[tuple(bw)][0][name]))
        note = ("resumed at generation %d across a change of %s: the best %d tables of the "
                "checkpoint scored the same on every channel"
                % (state["generation"], ", ".join(state["changed"]), len(tables)))
        log("ga: " + note)
        state.setdefault("revalidated", [])
        self.revalidated = state["revalidated"] + [note]

    def run(self, state_path=None, resume=False):
        population = self.initial()
        best = None
        first = 0
        started = time.time()

        # Pick up a saved search where it stopped
        if resume:
            first, population, best = self.load(state_path)
            log("ga: resuming at generation %d from %s, %d tables in the cache"
                % (first, state_path, len(self.ev.cache)))

        self.generation = first
        self.finished = first >= self.args.generations
        for gen in range(first, self.args.generations):
            tic = time.time()
            cpu = getattr(self.ev, "cpu", 0.0)
            losses, fresh = self.ev.evaluate(population)
            cpu = (getattr(self.ev, "cpu", 0.0) - cpu) / max(fresh, 1)
            scored = sorted(
                ((self.fitness(bw, ls), bw, ls) for bw, ls in zip(population, losses)),
                key=lambda item: (item[0], item[1]))
            fit, bw, ls = scored[0]
            if best is None or fit < best[0]:
                best = (fit, list(bw), ls)
            elapsed = time.time() - tic
            self.history.append({"generation": gen, "best_fitness": round(fit, 4),
                                 "cost": self.cost(bw), "mean_loss": ls[1],
                                 "conv": ls[0]["conv"], "conv_qpsk": ls[0]["conv-qpsk"],
                                 "lanes8": worst8(ls[0]),
                                 "evaluated": fresh, "seconds": round(elapsed, 1)})
            log("ga: generation %d, best fitness %.2f (%d bits, AWGN loss %.3f dB, conv %.3f dB, "
                "conv-qpsk %.3f dB, 8 lanes %.3f dB), %d new tables, %.1f s, %.2f s of CPU time "
                "per table" % (gen, fit, self.cost(bw), ls[1], ls[0]["conv"], ls[0]["conv-qpsk"],
                               worst8(ls[0]), fresh, elapsed, cpu))
            self.generation = gen + 1
            self.finished = self.generation >= self.args.generations
            if not self.finished:
                population = self.next_generation([item[1] for item in scored])
            if state_path:
                self.save(state_path, self.generation, population, best)

            # Stop after a saved generation, so that --resume goes on from here
            if self.finished:
                continue
            if self.args.stop_at and time.time() >= self.args.stop_at:
                log("ga: stop time reached after %d of %d generations, the search is not "
                    "finished" % (self.generation, self.args.generations))
                break
            if self.args.stop_after and self.generation >= self.args.stop_after:
                log("ga: stopping after %d of %d generations as asked, the search is not "
                    "finished" % (self.generation, self.args.generations))
                break
        return best, time.time() - started


def excess(args, losses):
    """Sum in dB by which a table breaks the constraints of the score.

    The average AWGN loss and the 52-lane tracking runs keep the threshold
    of target 1. Each 8-lane run keeps its own threshold against the
    reference formats. An AWGN point at which the reference formats meet
    target 4 (gap from ber_gaps) may lose only what is left of the 0.3 dB.
    """
    loss, mean = losses
    over = max(0.0, mean - args.threshold)
    for name in ge.TRACKING:
        over += max(0.0, loss[name] - args.threshold)
    for name in ge.TRACK8:
        over += max(0.0, loss[name] - args.track8_threshold)
    for name, gap in sorted(args.ber_gaps.items()):
        if gap <= TARGET4_DB:
            over += max(0.0, loss[name] - (TARGET4_DB - gap))
    return over


def worst8(loss):
    """Worst loss of the 8-lane runs, NaN for a score without them."""
    return max((loss[name] for name in ge.TRACK8 if name in loss), default=float("nan"))


def check_state(args, path, changed_ok=False):
    """Read a checkpoint and refuse one of other arithmetic or other settings. With
    changed_ok, a checkpoint of changed model sources is returned with the list of the
    changed files, for revalidate() to rescore."""
    if not os.path.exists(path):
        raise SystemExit("ga: no checkpoint %s to resume from" % path)
    with open(path) as handle:
        state = json.load(handle)
    if state.get("format") != STATE_FORMAT:
        raise SystemExit("ga: %s is not a checkpoint of this search" % path)
    mine = fingerprint(args)
    theirs = state["fingerprint"]
    if theirs["sha256"] != mine["sha256"]:
        changed = sorted(name for name in set(mine["files"]) | set(theirs["files"])
                         if mine["files"].get(name) != theirs["files"].get(name))
        if theirs["records"] != mine["records"]:
            raise SystemExit("ga: refusing to resume from %s, its record and score settings "
                             "differ" % path)
        if changed_ok:
            state["changed"] = changed
            return state
        raise SystemExit("ga: refusing to resume from %s, it was scored on other arithmetic "
                         "(changed: %s). Start a new search without --resume, or give --revalidate N."
                         % (path, ", ".join(changed)))
    settings = {key: getattr(args, key) for key in SEARCH_KEYS}
    if state["settings"] != settings:
        raise SystemExit("ga: refusing to resume from %s, its settings %s differ from %s"
                         % (path, state["settings"], settings))
    return state


def check_fresh(args):
    """Refuse to start over on an unfinished checkpoint of the same arithmetic."""
    if args.restart or not os.path.exists(args.state):
        return
    with open(args.state) as handle:
        state = json.load(handle)
    same = state.get("fingerprint", {}).get("sha256") == fingerprint(args)["sha256"]
    if same and not state.get("finished"):
        raise SystemExit("ga: %s holds an unfinished search at generation %d on this arithmetic, "
                         "give --resume to continue it or --restart to start over"
                         % (args.state, state["generation"]))


def genes(bw):
    """A table as one hexadecimal digit per coefficient."""
    return "".join("%x" % b for b in bw)


def from_genes(text):
    return [int(c, 16) for c in text]


def losses_json(losses):
    return {name: losses[0][name] for name in CHANNELS}


def losses_from_json(loss):
    loss = {name: loss[name] for name in CHANNELS}
    return loss, ge.mean_awgn(loss)


def pack_cache(cache):
    """Every scored table and its losses in 1e-4 dB, packed by column and compressed."""
    tables = list(cache)
    gene_bytes = bytes(b for bw in tables for b in bw)
    loss_bytes = b"".join(round(cache[bw][0][name] * 10000).to_bytes(4, "little", signed=True)
                          for name in CHANNELS for bw in tables)
    blob = lzma.compress(gene_bytes + loss_bytes, preset=9)
    return {"tables": len(tables), "channels": list(CHANNELS),
            "encoding": "xz of one byte per gene for every table, then for every channel "
                        "the loss of every table in 1e-4 dB as 32-bit little-endian integers, "
                        "in base64",
            "data": base64.b64encode(blob).decode("ascii")}


def unpack_cache(packed):
    if packed["channels"] != list(CHANNELS):
        raise SystemExit("ga: the checkpoint's cache holds other channels")
    count = packed["tables"]
    blob = lzma.decompress(base64.b64decode(packed["data"]))
    gene_bytes = blob[:count * ge.NCOEF]
    loss_bytes = blob[count * ge.NCOEF:]
    if len(loss_bytes) != 4 * count * len(CHANNELS):
        raise SystemExit("ga: the checkpoint's cache is cut short")
    cache = {}
    for t in range(count):
        bw = tuple(gene_bytes[t * ge.NCOEF:(t + 1) * ge.NCOEF])
        loss = {}
        for c, name in enumerate(CHANNELS):
            at = 4 * (c * count + t)
            loss[name] = int.from_bytes(loss_bytes[at:at + 4], "little", signed=True) / 10000
        cache[bw] = (loss, ge.mean_awgn(loss))
    return cache


def fingerprint(args):
    """Hash of the model sources, the parameter headers, the tap-table generator and
    the settings of the records and the score."""
    import glob
    files = {}
    for pattern in FINGERPRINT_GLOBS:
        for path in sorted(glob.glob(os.path.join(zl.ROOT, pattern))):
            with open(path, "rb") as handle:
                files[os.path.relpath(path, zl.ROOT)] = hashlib.sha256(handle.read()).hexdigest()
    records = {"score": args.score, "lanes": args.lanes, "beats": args.beats,
               "fast": args.fast_settings if args.score == "fast" else None}
    text = json.dumps({"files": files, "records": records}, sort_keys=True)
    return {"sha256": hashlib.sha256(text.encode()).hexdigest(), "files": files,
            "records": records}


def arguments(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--population", type=int, default=50)
    parser.add_argument("--generations", type=int, default=500)
    parser.add_argument("--crossover", type=float, default=0.8)
    parser.add_argument("--elite", type=float, default=0.05, help="fraction of the population")
    parser.add_argument("--mutation", type=float, default=0.2,
                        help="probability that a child gets one random gene")
    parser.add_argument("--threshold", type=float, default=0.4, help="SNR loss threshold in dB")
    parser.add_argument("--penalty", type=float, default=1000.0, help="penalty factor, bits per dB")
    parser.add_argument("--track8-threshold", type=float, default=0.3,
                        help="SNR loss threshold of the 8-lane runs, worse polarization, in dB")
    parser.add_argument("--ber-gaps", nargs="*", metavar="POINT=GAP",
                        help="BER gap in dB of the reference formats at each AWGN point, "
                             "from make measure-ber MEASURE_TABLE=ref")
    parser.add_argument("--guard", type=int, default=0,
                        help="sign bits kept above the measured tap range")
    parser.add_argument("--range-lanes", type=int, default=52,
                        help="lanes of the tap range and check runs")
    parser.add_argument("--range-beats", type=int, default=40000,
                        help="beats per channel of the tap range and check runs, "
                        "0 for replays of the fast score's records")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stop-at", metavar="HH:MM",
                        help="end the search after the generation that passes this UTC time")
    parser.add_argument("--stop-after", type=int, metavar="GENERATION",
                        help="end the search after this generation, to resume it later")
    parser.add_argument("--score", choices=("fast", "full"), default="fast",
                        help="replay of the equalizer over recorded streams, or whole-model runs")
    parser.add_argument("--fast", nargs="*", metavar="NAME=BEATS",
                        help="run lengths of the fast score, as in ga_eval.FAST_DEFAULTS")
    parser.add_argument("--lanes", type=int, help="lanes of the full score (8)")
    parser.add_argument("--beats", type=int, default=8000, help="beats per channel of the full score")
    parser.add_argument("--workers", type=int, default=ge.default_workers())
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--out", default="build/ga", help="folder of the result")
    parser.add_argument("--state", help="checkpoint, ga_state.json in the output folder by default")
    parser.add_argument("--resume", action="store_true", help="continue from the checkpoint")
    parser.add_argument("--revalidate", type=int, default=0, metavar="N",
                        help="resume across a change of the model sources when the N best "
                             "tables of the checkpoint score the same on the changed model")
    parser.add_argument("--restart", action="store_true",
                        help="start over on an unfinished checkpoint of the same arithmetic")
    parser.add_argument("--pick", metavar="GENES",
                        help="finish with this table of the search instead of its best, one "
                             "that the search scored within every constraint")
    parser.add_argument("--smoke", action="store_true",
                        help="replay checks, a stopped and resumed search, a refused checkpoint")
    parser.add_argument("--subset-beats", type=int, default=1200,
                        help="beats of the 52-lane replay check of the smoke test")
    args = parser.parse_args(argv)
    if args.stop_at:
        hour, minute = (int(v) for v in args.stop_at.split(":"))
        now = time.time()
        day = now - now % 86400
        args.stop_at = day + 3600 * hour + 60 * minute

        # Take a stop time earlier in the day as the same time tomorrow
        if args.stop_at <= now:
            args.stop_at += 86400
    args.state = args.state or os.path.join(args.out, "ga_state.json")
    args.ber_gaps = {name: float(gap) for name, gap in
                     (item.split("=") for item in args.ber_gaps or [])}
    for name in args.ber_gaps:
        if name not in ge.AWGN_POINTS:
            parser.error("no AWGN point %s" % name)
    args.fast_settings = dict(ge.FAST_DEFAULTS, **ge.SCORE_DEFAULTS)
    for item in args.fast or []:
        name, value = item.split("=")
        if name not in args.fast_settings:
            parser.error("no fast setting %s" % name)
        args.fast_settings[name] = int(value)
    if args.lanes is None:
        args.lanes = args.fast_settings["lanes"] if args.score == "fast" else 8
    args.fast_settings["lanes"] = args.lanes
    return args


def make_evaluator(args, pool):
    """Evaluator of the chosen score, with its records in place."""
    if args.score == "full":
        return ge.Evaluator(args.lanes, args.beats, args.workers, zl.parse_settings(args.set), pool)
    if args.set:
        raise RuntimeError("the fast score runs at the reset settings, --set needs --score full")
    os.makedirs(args.out, exist_ok=True)
    ev = ge.FastEvaluator(args.fast_settings, args.workers, args.out, pool)
    tic = time.time()
    fresh = ev.capture_all()
    log("ga: %s the records of the fast score in %s, %.1f s"
        % ("wrote" if fresh else "reused", ev.path, time.time() - tic))
    records = ge.load_records(ev.path)
    for spec in ev.specs:
        record = records[spec["channel"]]
        log("ga: record %-9s %d cycles from cycle %d, %d singularity requests"
            % (spec["channel"], record["count"], record["rec_cycle"], record["sing"]))

    # Drop the records here, only the workers replay them
    ge.drop_records(ev.path)
    return ev


def describe_score(args):
    if args.score == "full":
        return "whole-model runs at %d lanes, %d beats per channel" % (args.lanes, args.beats)
    return "equalizer replay at %d lanes, %s" % (
        args.lanes, ", ".join("%s %d" % item for item in sorted(args.fast_settings.items())
                              if item[0] != "lanes"))


def finish(args, ev, best, seconds):
    """Redundant bits of the best table from its range under adaptation, then a check run."""
    fit, bw, losses = best
    log("ga: best table %d fractional bits, fitness %.2f, average AWGN loss %.3f dB"
        % (sum(bw), fit, losses[1]))

    # Measure the tap range on runs of their own length and lane count
    if args.score == "fast" and args.range_beats == 0:
        log("ga: tap range and check runs replayed over the records of the fast score")
    else:
        if args.score == "fast" or (args.range_lanes, args.range_beats) != (args.lanes,
                                                                            args.beats):
            ev = ge.Evaluator(args.range_lanes, args.range_beats, args.workers,
                              zl.parse_settings(args.set), ev.pool)
            ev.start()
        log("ga: tap range and check runs at %d lanes, %d beats per channel"
            % (args.range_lanes, args.range_beats))
    results = ev.map(ev.expand(bw, peaks=True))
    loss_full, mean_full = ev.losses(results)
    log("ga: before the shift, average AWGN loss %.3f dB, conv %.3f dB, conv-qpsk %.3f dB"
        % (mean_full, loss_full["conv"], loss_full["conv-qpsk"]))
    tap_min = [[min(r["peaks"][0][c][p] for r in results) for p in range(2)]
               for c in range(ge.NCOEF)]
    tap_max = [[max(r["peaks"][1][c][p] for r in results) for p in range(2)]
               for c in range(ge.NCOEF)]
    d = ge.redundant_bits(bw, tap_min, tap_max, args.guard)
    log("ga: %d redundant bits removed, stored bits %d (reference %d)"
        % (sum(d), sum(1 + b - r for b, r in zip(bw, d)), 16 * ge.NCOEF))
    check = ev.map(ev.expand(bw, d))
    loss, mean = ev.losses(check)
    saturations = sum(r["counters"]["CNT_TAP_SAT"] for r in check)
    log("ga: with the redundant bits removed, average AWGN loss %.3f dB, conv %.3f dB, "
        "conv-qpsk %.3f dB, 8 lanes %.3f dB, %d tap saturations"
        % (mean, loss["conv"], loss["conv-qpsk"], worst8(loss), saturations))
    log("ga: losses by channel %s" % ", ".join("%s %.3f" % (name, loss[name]) for name in CHANNELS
                                                if name in loss))
    return {"bw": bw, "d": d, "fitness": fit, "cost": sum(bw),
            "loss": losses[0], "mean_loss": losses[1],
            "loss_range_runs": loss_full, "mean_loss_range_runs": mean_full,
            "loss_after_shift": loss, "mean_loss_after_shift": mean,
            "saturations_after_shift": saturations,
            "tap_min": tap_min, "tap_max": tap_max,
            "reference_snr": {k: v["snr"] for k, v in ev.reference.items()},
            "search_seconds": seconds}


def picked(search, text):
    """A table of the search's cache that meets every constraint of its score."""
    bw = from_genes(text)
    if len(bw) != ge.NCOEF or tuple(bw) not in search.ev.cache:
        raise SystemExit("ga: --pick names a table that the search did not score")
    losses = search.ev.cache[tuple(bw)]
    fit = search.fitness(bw, losses)
    if fit != search.cost(bw):
        raise SystemExit("ga: --pick names a table over the loss threshold (fitness %.2f)" % fit)
    log("ga: picked table %s, %d fractional bits, average AWGN loss %.3f dB, conv %.3f dB, "
        "conv-qpsk %.3f dB, 8 lanes %.3f dB" % (text, sum(bw), losses[1], losses[0]["conv"],
                                                 losses[0]["conv-qpsk"], worst8(losses[0])))
    return fit, bw, losses


def smoke(args, pool):
    """Replay checks, then a search that is stopped and resumed must equal one that
    runs through, a changed model must be refused, and the reference must lose nothing."""
    ok = True
    if args.score == "fast":
        bw, d = zl.zr_model.read_tap_table(zl.TAPS_TEST)
        for lanes, beats in ((args.lanes, args.beats), (52, args.subset_beats)):
            count, differ, sat, full_sat, same = ge.replay_check(lanes, beats, bw, d)
            log("ga-smoke: replay of the test table at %d lanes against the whole model, "
                "%d beats on mimo_*, %d differ, tap saturations %d and %d, replay on the "
                "update lanes between marked beats %s"
                % (lanes, count, differ, sat, full_sat, "equal" if same else "DIFFERENT"))
            if count == 0 or differ or sat != full_sat or not same:
                log("ga-smoke: FAIL the equalizer replay does not match the whole model")
                ok = False

    # Run through, then stop after one generation and resume
    runs = []
    generations = args.generations
    for attempt, stops in enumerate(([generations], [1, generations])):
        state = os.path.join(args.out, "ga_state_%d.json" % attempt)
        if os.path.exists(state):
            os.remove(state)
        for index, stop in enumerate(stops):
            args.stop_after = stop
            ev = make_evaluator(args, pool)
            ev.start()
            search = Search(args, ev)
            best, seconds = search.run(state, resume=index > 0)
            log("ga-smoke: run %d to generation %d took %.1f s, %d channel runs, finished %s"
                % (attempt + 1, stop, seconds, ev.runs, search.finished))
            with open(state) as handle:
                saved = json.load(handle)
            if saved["finished"] != (stop == generations) or saved["generation"] != stop:
                log("ga-smoke: FAIL the checkpoint after generation %d reads finished %s"
                    % (stop, saved["finished"]))
                ok = False
        runs.append((best, search.history, ev, state))
    args.stop_after = None
    first, second = ([dict(h, seconds=0) for h in run[1]] for run in runs)
    if first != second or runs[0][0][:2] != runs[1][0][:2]:
        log("ga-smoke: FAIL the resumed search differs from the one that ran through")
        ok = False
    else:
        log("ga-smoke: the resumed search gave the same generations as the one that ran through")

    # Refuse a checkpoint of other arithmetic
    with open(runs[1][3]) as handle:
        saved = json.load(handle)
    saved["fingerprint"]["sha256"] = "0" * 64
    saved["fingerprint"]["files"]["dv/model/zr_model_err.c"] = "0" * 64
    changed = os.path.join(args.out, "ga_state_changed.json")
    with open(changed, "w") as handle:
        json.dump(saved, handle)
    try:
        check_state(args, changed)
        log("ga-smoke: FAIL a checkpoint of another zr_err was taken up")
        ok = False
    except SystemExit as refusal:
        log("ga-smoke: a checkpoint of another zr_err is refused: %s" % refusal)

    # Refuse to start over on an unfinished search
    with open(runs[1][3]) as handle:
        saved = json.load(handle)
    saved["finished"] = False
    unfinished = os.path.join(args.out, "ga_state_unfinished.json")
    with open(unfinished, "w") as handle:
        json.dump(saved, handle)
    fresh = argparse.Namespace(**dict(vars(args), state=unfinished, restart=False))
    try:
        check_fresh(fresh)
        log("ga-smoke: FAIL a new search would overwrite an unfinished checkpoint")
        ok = False
    except SystemExit as refusal:
        log("ga-smoke: a new search on an unfinished checkpoint is refused: %s" % refusal)

    ev = runs[0][2]
    ev.cache.clear()
    (losses,), _ = ev.evaluate([[UPPER] * ge.NCOEF])
    loss, mean = losses
    log("ga-smoke: reference against itself, losses %s dB"
        % ", ".join("%s %.3f" % item for item in sorted(loss.items())))
    if any(value != 0.0 for value in loss.values()):
        log("ga-smoke: FAIL the reference table does not score zero loss against itself")
        ok = False
    if not all(math.isfinite(r["snr"]) for r in ev.reference.values()):
        log("ga-smoke: FAIL the reference SNR is not finite")
        ok = False
    print("TEST PASS ga-smoke" if ok else "TEST FAIL ga-smoke", flush=True)
    return 0 if ok else 1


def main(argv=None):
    args = arguments(argv)
    log("ga: population %d, %d generations, crossover %.2f, %d elites, mutation %.2f, "
        "threshold %.2f dB, penalty %.0f per dB, seed %d"
        % (args.population, args.generations, args.crossover,
           math.ceil(args.elite * args.population), args.mutation, args.threshold,
           args.penalty, args.seed))
    log("ga: %s, %d worker processes, %s"
        % (describe_score(args), args.workers, zl.describe(zl.parse_settings(args.set))))
    pool = multiprocessing.Pool(args.workers) if args.workers > 1 else None
    try:
        if args.smoke:
            return smoke(args, pool)
        if args.resume:
            check_state(args, args.state, changed_ok=args.revalidate > 0)
        else:
            check_fresh(args)
        ev = make_evaluator(args, pool)
        tic = time.time()
        reference = ev.start()
        for name, result in reference.items():
            log("ga: reference %-9s equalizer SNR %.2f dB, mapping %s"
                % (name, result["snr"], result["mapping"]))
        if reference["conv-qpsk"]["mapping"][0][1] != 0:
            raise RuntimeError("conv-qpsk is delayed, the format commit would miss the switch")
        log("ga: reference runs took %.1f s" % (time.time() - tic))
        os.makedirs(args.out, exist_ok=True)
        search = Search(args, ev)
        best, seconds = search.run(args.state, args.resume)
        runs = ev.runs
        if search.finished:
            log("ga: the search finished all %d generations" % args.generations)
        else:
            log("ga: the search stopped after %d of %d generations and is NOT finished, "
                "the table below is the best so far" % (search.generation, args.generations))
        searched = best
        if args.pick:
            best = picked(search, args.pick)
        result = finish(args, ev, best, seconds)
        if args.pick:
            result["search_best"] = {"bw": searched[1], "cost": sum(searched[1]),
                                     "fitness": searched[0], "loss": searched[2][0],
                                     "mean_loss": searched[2][1]}
        result["settings"] = {key: value for key, value in vars(args).items()
                              if key != "stop_at"}
        result["finished"] = search.finished
        result["generations"] = args.generations
        result["generations_run"] = search.generation
        result["tables_scored"] = len(ev.cache)
        result["channel_runs"] = runs
        result["search_seconds_all_runs"] = round(sum(h["seconds"] for h in search.history), 1)
        log("ga: %d of %d generations, %d tables scored, %d channel runs in this run"
            % (search.generation, args.generations, result["tables_scored"], runs))
        os.makedirs(args.out, exist_ok=True)
        path = os.path.join(args.out, "ga_best.json")
        with open(path, "w") as handle:
            json.dump(result, handle, indent=1)
        log("ga: this run took %.1f s, %d channel runs, result in %s" % (seconds, ev.runs, path))
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    return 0


if __name__ == "__main__":
    sys.exit(main())
