#!/usr/bin/env python3
# =============================================================================
# check_perf.py : throughput figures against their targets
# =============================================================================
import argparse
import json
import re
import sys

CYCLES_PER_EVENT_TARGET = 16.0
MIN_EVENTS = {"full": 100000, "pnr": 10000}


def figure(text, pattern):
    match = re.search(pattern, text, re.MULTILINE)
    return None if match is None else [float(g) for g in match.groups()]


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("summary")
    parser.add_argument("--min-events", type=int, default=None,
                        help="events the run must take; by default the "
                        "count of the recorded run at the case's size")
    args = parser.parse_args(argv[1:])
    with open(args.log) as handle:
        text = handle.read()
    with open(args.summary) as handle:
        summary = json.load(handle)
    min_events = args.min_events
    if min_events is None:
        min_events = MIN_EVENTS[summary["size"]]

    failures = []
    if "TEST PASSED" not in text or re.search(r"^%Error", text, re.MULTILINE):
        failures.append("the simulation did not pass")
    window = figure(text, r"^perf window (\d+) cycles, (\d+) events, (\d+) words, "
                          r"complete (\d+)")
    rate = figure(text, r"^perf cycles_per_event ([\d.]+)")
    work = figure(text, r"^perf image_reads (\d+), acc_increments (\d+)")
    if window is None or rate is None or work is None:
        failures.append("the performance monitor printed no figures")
    else:
        cycles, events, _, complete = window
        if not complete:
            failures.append("the window never closed on the last sweep beat")
        if events != summary["accepted"]:
            failures.append("%d events taken, model accepted %d"
                            % (events, summary["accepted"]))
        if events < min_events:
            failures.append("%d events is under the %d required"
                            % (events, min_events))
        if work[0] != summary["image_reads"]:
            failures.append("%d image reads, model %d"
                            % (work[0], summary["image_reads"]))
        if work[1] != summary["acc_increments"]:
            failures.append("%d increments, model %d"
                            % (work[1], summary["acc_increments"]))
        print("%s: %d cycles for %d events, %.3f cycles per event (target %.0f)"
              % (summary["name"], cycles, events, rate[0],
                 CYCLES_PER_EVENT_TARGET))
        if rate[0] > CYCLES_PER_EVENT_TARGET:
            failures.append("%.3f cycles per event misses the target of %.0f"
                            % (rate[0], CYCLES_PER_EVENT_TARGET))

    for failure in failures:
        print("FAIL " + failure)
    print("THROUGHPUT %s" % ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
