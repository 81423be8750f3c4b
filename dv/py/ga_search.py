#!/usr/bin/env python3
"""Genetic search of the per-tap fractional widths"""

import argparse
import json
import math
import multiprocessing
import os
import pickle
import random
import sys
import time

import ga_eval as ge
import zr_link as zl

UPPER = 15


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

    def cost(self, bw):
        return sum(bw)

    def fitness(self, bw, losses):
        """Total fractional bits plus the penalty of every constraint over the threshold."""
        loss, mean = losses
        over = max(0.0, mean - self.args.threshold)
        for name in ge.TRACKING:
            over += max(0.0, loss[name] - self.args.threshold)
        return self.cost(bw) + self.args.penalty * over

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

    def save(self, path, gen, population, best, stall):
        """Write the state after a generation, so that a long search can resume."""
        state = {"generation": gen, "population": population, "best": best, "stall": stall,
                 "rng": self.rng.getstate(), "cache": self.ev.cache, "history": self.history,
                 "args": vars(self.args)}
        with open(path + ".tmp", "wb") as handle:
            pickle.dump(state, handle)
        os.replace(path + ".tmp", path)

    def run(self, state_path=None, resume=False):
        population = self.initial()
        best = None
        stall = 0
        first = 0
        started = time.time()

        # Pick up a saved search where it stopped
        if resume and state_path and os.path.exists(state_path):
            with open(state_path, "rb") as handle:
                state = pickle.load(handle)
            first = state["generation"]
            population = state["population"]
            best = state["best"]
            stall = state["stall"]
            self.rng.setstate(state["rng"])
            self.ev.cache.update(state["cache"])
            self.history = state["history"]
            log("ga: resuming at generation %d from %s" % (first, state_path))
            if self.args.rescore:
                self.rescored_from = first
                self.ev.cache.clear()
                best = None
                stall = 0
                log("ga: the saved scores are dropped, and the population is scored afresh")

        for gen in range(first, self.args.generations):
            tic = time.time()
            losses, fresh = self.ev.evaluate(population)
            scored = sorted(
                ((self.fitness(bw, ls), bw, ls) for bw, ls in zip(population, losses)),
                key=lambda item: (item[0], item[1]))
            fit, bw, ls = scored[0]
            if best is None or fit < best[0] - self.args.tolerance:
                best = (fit, list(bw), ls)
                stall = 0
            else:
                stall += 1
            elapsed = time.time() - tic
            self.history.append({"generation": gen, "best_fitness": fit, "best_bw": list(bw),
                                 "mean_loss": ls[1], "evaluated": fresh, "seconds": elapsed})
            log("ga: generation %d, best fitness %.2f (%d bits, AWGN loss %.3f dB, conv %.3f dB, "
                "conv-qpsk %.3f dB), %d new tables, %.1f s"
                % (gen, fit, self.cost(bw), ls[1], ls[0]["conv"], ls[0]["conv-qpsk"],
                   fresh, elapsed))
            if stall >= self.args.stall:
                log("ga: no improvement for %d generations, stopping" % stall)
                break
            if gen + 1 < self.args.generations:
                population = self.next_generation([item[1] for item in scored])
                if state_path:
                    self.save(state_path, gen + 1, population, best, stall)

            # Save before a clock stop, so that --resume can go on from here
            if self.args.stop_at and time.time() >= self.args.stop_at:
                log("ga: stop time reached after %d generations, stopping" % (gen + 1))
                break
        return best, time.time() - started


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
    parser.add_argument("--stall", type=int, default=50,
                        help="generations without improvement that end the search")
    parser.add_argument("--tolerance", type=float, default=1e-6)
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
    parser.add_argument("--score", choices=("fast", "full"), default="fast",
                        help="replay of the equalizer over recorded streams, or whole-model runs")
    parser.add_argument("--fast", nargs="*", metavar="NAME=BEATS",
                        help="run lengths of the fast score, as in ga_eval.FAST_DEFAULTS")
    parser.add_argument("--lanes", type=int, help="lanes of the full score (8)")
    parser.add_argument("--beats", type=int, default=8000, help="beats per channel of the full score")
    parser.add_argument("--workers", type=int, default=ge.default_workers())
    parser.add_argument("--set", nargs="*", help="register settings REGISTER=value")
    parser.add_argument("--out", default="build/ga", help="folder of the result")
    parser.add_argument("--resume", action="store_true",
                        help="continue from ga_state.pkl in the output folder")
    parser.add_argument("--rescore", action="store_true",
                        help="on --resume, drop the saved scores and the best table")
    parser.add_argument("--smoke", action="store_true",
                        help="run twice, compare, and score the reference against itself")
    args = parser.parse_args(argv)
    if args.stop_at:
        hour, minute = (int(v) for v in args.stop_at.split(":"))
        now = time.time()
        day = now - now % 86400
        args.stop_at = day + 3600 * hour + 60 * minute

        # Take a stop time earlier in the day as the same time tomorrow
        if args.stop_at <= now:
            args.stop_at += 86400
    args.fast_settings = dict(ge.FAST_DEFAULTS)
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
        "conv-qpsk %.3f dB, %d tap saturations" % (mean, loss["conv"], loss["conv-qpsk"],
                                                    saturations))
    return {"bw": bw, "d": d, "fitness": fit, "cost": sum(bw),
            "loss": losses[0], "mean_loss": losses[1],
            "loss_range_runs": loss_full, "mean_loss_range_runs": mean_full,
            "loss_after_shift": loss, "mean_loss_after_shift": mean,
            "saturations_after_shift": saturations,
            "tap_min": tap_min, "tap_max": tap_max,
            "reference_snr": {k: v["snr"] for k, v in ev.reference.items()},
            "search_seconds": seconds}


def smoke(args, pool):
    """Two runs with one seed must agree, and the reference must lose nothing."""
    ok = True
    if args.score == "fast":
        bw, d = zl.zr_model.read_tap_table(zl.TAPS_TEST)
        count, differ, sat, full_sat = ge.replay_check(args.lanes, args.beats, bw, d)
        log("ga-smoke: replay of the test table against the whole model, %d beats on mimo_*, "
            "%d differ, tap saturations %d and %d" % (count, differ, sat, full_sat))
        if count == 0 or differ or sat != full_sat:
            log("ga-smoke: FAIL the equalizer replay does not match the whole model")
            ok = False
    runs = []
    for attempt in range(2):
        ev = make_evaluator(args, pool)
        ev.start()
        search = Search(args, ev)
        best, seconds = search.run()
        runs.append((best, search.history, ev))
        log("ga-smoke: run %d took %.1f s, %d channel runs" % (attempt + 1, seconds, ev.runs))
    first, second = ([dict(h, seconds=0) for h in run[1]] for run in runs)
    if first != second or runs[0][0][:2] != runs[1][0][:2]:
        log("ga-smoke: FAIL the two runs with seed %d differ" % args.seed)
        ok = False
    else:
        log("ga-smoke: both runs with seed %d gave the same generations" % args.seed)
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
        best, seconds = search.run(os.path.join(args.out, "ga_state.pkl"), args.resume)
        runs = ev.runs
        result = finish(args, ev, best, seconds)
        result["settings"] = vars(args)
        result["generations_run"] = len(search.history)
        result["rescored_from"] = getattr(search, "rescored_from", None)
        result["tables_scored"] = len(ev.cache)
        result["channel_runs"] = runs
        log("ga: %d generations, %d tables scored, %d channel runs in the search"
            % (result["generations_run"], result["tables_scored"], runs))
        os.makedirs(args.out, exist_ok=True)
        path = os.path.join(args.out, "ga_best.json")
        with open(path, "w") as handle:
            json.dump(result, handle, indent=1)
        log("ga: search took %.1f s, %d channel runs, result in %s" % (seconds, ev.runs, path))
    finally:
        if pool is not None:
            pool.close()
            pool.join()
    return 0


if __name__ == "__main__":
    sys.exit(main())
