#!/usr/bin/env python3
"""Run one synthesis under a time and memory limit and sample its memory."""

import argparse
import os
import re
import signal
import subprocess
import sys
import time

PASS_LINE = re.compile(rb"^(?:\[[0-9. ]+\] )?[0-9.]+ Executing (\S+)")


def tree_rss_mb(root):
    # Sum the resident memory of a process and all of its descendants
    children = {}
    rss = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % entry) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            children.setdefault(int(fields[1]), []).append(int(entry))
            rss[int(entry)] = int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
        except (OSError, IndexError, ValueError):
            continue
    total = 0
    stack = [root]
    while stack:
        pid = stack.pop()
        total += rss.get(pid, 0)
        stack.extend(children.get(pid, []))
    return total / (1 << 20)


def last_pass(log, state):
    # Read the new part of the log and keep the name of the latest pass
    try:
        with open(log, "rb") as handle:
            handle.seek(state["offset"])
            data = handle.read()
    except OSError:
        return state["pass"]
    state["offset"] += len(data)
    for line in data.splitlines():
        match = PASS_LINE.match(line.strip())
        if match:
            state["pass"] = match.group(1).decode(errors="replace")
    return state["pass"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit-s", type=int, required=True)
    parser.add_argument("--limit-mb", type=int, required=True)
    parser.add_argument("--period-s", type=float, default=10.0)
    parser.add_argument("--log", required=True)
    parser.add_argument("--samples", required=True)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command

    # Start the run in its own process group so that a limit stops all of it
    with open(args.log, "wb") as log:
        child = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    start = time.time()
    state = {"offset": 0, "pass": "start"}
    peak = 0.0
    reason = None
    with open(args.samples, "w") as samples:
        samples.write("elapsed_s rss_mb pass\n")
        while child.poll() is None:
            time.sleep(args.period_s)
            elapsed = time.time() - start
            rss = tree_rss_mb(child.pid)
            peak = max(peak, rss)
            samples.write("%d %d %s\n" % (elapsed, rss, last_pass(args.log, state)))
            samples.flush()
            if rss > args.limit_mb:
                reason = "memory %d MB over the limit of %d MB" % (rss, args.limit_mb)
            elif elapsed > args.limit_s:
                reason = "time %d s over the limit of %d s" % (elapsed, args.limit_s)
            if reason:
                os.killpg(child.pid, signal.SIGKILL)
                child.wait()
                break

    elapsed = time.time() - start
    print("watch: %d s, peak %d MB, last pass %s" % (elapsed, peak, last_pass(args.log, state)))
    if reason:
        print("watch: stopped, " + reason)
        return 1

    # Name a signal from outside, such as the kernel's out-of-memory killer
    if child.returncode < 0:
        print("watch: killed by signal %d from outside the run" % -child.returncode)
        return 1
    if child.returncode:
        print("watch: ended with exit status %d" % child.returncode)
    return child.returncode


if __name__ == "__main__":
    sys.exit(main())
